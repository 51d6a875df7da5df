// =============================================================================
// bft_ram_1r1w.sv : one-read one-write RAM wrapper with write mask
// =============================================================================

module bft_ram_1r1w
  import bft_pkg::RamFlopMaxBits;
#(
  parameter int unsigned Depth     = 64,
  parameter int unsigned Width     = 32,
  parameter int unsigned MaskWidth = 1,
  parameter bit          HoldData  = 1'b1,
`ifdef BFT_ASAP7_MACROS
  parameter bit          UseMacros = 1'b1,
`else
  parameter bit          UseMacros = 1'b0,
`endif
  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1,
  localparam int unsigned SliceWidth = Width / MaskWidth
) (
  input  logic                 clk_i,
  input  logic                 rd_en_i,
  input  logic [AddrWidth-1:0] rd_addr_i,
  output logic [Width-1:0]     rd_data_o,
  input  logic                 wr_en_i,
  input  logic [AddrWidth-1:0] wr_addr_i,
  input  logic [Width-1:0]     wr_data_i,
  input  logic [MaskWidth-1:0] wr_mask_i
);

  // ===========================================================================
  // Macro choice
  // ===========================================================================

  // Every 1R1W array goes on the register-file macros, which have a bit mask
  // and tile to any depth, so no copy or banking of single-port macros is
  // needed. Footprints are in 0.1 um with the 2 um placement halo.
  localparam int unsigned NumKinds = 3;

  function automatic int unsigned kind_rows(int unsigned kind);
    unique case (kind)
      0:       return 128;
      1:       return 64;
      default: return 32;
    endcase
  endfunction

  function automatic int unsigned kind_width(int unsigned kind);
    unique case (kind)
      0:       return 64;
      1:       return 64;
      default: return 46;
    endcase
  endfunction

  function automatic int unsigned kind_area(int unsigned kind);
    unique case (kind)
      0:       return 124 * 376;
      1:       return 124 * 320;
      default: return 101 * 208;
    endcase
  endfunction

  function automatic int unsigned kind_count(int unsigned kind);
    return ((Depth + kind_rows(kind) - 1) / kind_rows(kind)) *
           ((Width + kind_width(kind) - 1) / kind_width(kind));
  endfunction

  function automatic int unsigned best_kind();
    int unsigned best;
    best = 0;
    for (int unsigned kind = 1; kind < NumKinds; kind++) begin
      if (kind_count(kind) * kind_area(kind) < kind_count(best) * kind_area(best)) begin
        best = kind;
      end
    end
    return best;
  endfunction

  if (UseMacros && (Depth * Width > RamFlopMaxBits)) begin : gen_macros

    // =========================================================================
    // Macro tiles
    // =========================================================================

    localparam int unsigned Kind           = best_kind();
    localparam int unsigned MacroRows      = kind_rows(Kind);
    localparam int unsigned MacroWidth     = kind_width(Kind);
    localparam int unsigned MacroAddrWidth = $clog2(MacroRows);
    localparam int unsigned RowTiles       = (Depth + MacroRows - 1) / MacroRows;
    localparam int unsigned ColTiles       = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowWidth       = (RowTiles > 1) ? $clog2(RowTiles) : 1;
    localparam int unsigned FullAddrWidth  = MacroAddrWidth + RowWidth;
    localparam int unsigned PadWidth       = ColTiles * MacroWidth;

    logic [FullAddrWidth-1:0]  rd_full_addr;
    logic [FullAddrWidth-1:0]  wr_full_addr;
    logic [MacroAddrWidth-1:0] rd_macro_addr;
    logic [MacroAddrWidth-1:0] wr_macro_addr;
    logic [RowWidth-1:0]       rd_row;
    logic [RowWidth-1:0]       wr_row;
    logic [Width-1:0]          macro_rdata;
    logic [PadWidth-1:0]       wr_data_padded;
    logic [PadWidth-1:0]       wr_bit_mask;
    logic [PadWidth-1:0]       row_rdata [RowTiles];

    assign rd_full_addr   = FullAddrWidth'(rd_addr_i);
    assign wr_full_addr   = FullAddrWidth'(wr_addr_i);
    assign rd_macro_addr  = rd_full_addr[MacroAddrWidth-1:0];
    assign wr_macro_addr  = wr_full_addr[MacroAddrWidth-1:0];
    assign rd_row         = (RowTiles > 1) ? rd_full_addr[FullAddrWidth-1:MacroAddrWidth] : '0;
    assign wr_row         = (RowTiles > 1) ? wr_full_addr[FullAddrWidth-1:MacroAddrWidth] : '0;
    assign wr_data_padded = PadWidth'(wr_data_i);

    // Mask slices spread to bits, padding bits never written
    for (genvar bit_index = 0; bit_index < PadWidth; bit_index++) begin : gen_mask
      if (bit_index < Width) begin : gen_used
        assign wr_bit_mask[bit_index] = wr_mask_i[bit_index / SliceWidth];
      end else begin : gen_pad
        assign wr_bit_mask[bit_index] = 1'b0;
      end
    end

    // Row of the read selects the macro outputs
    if (RowTiles > 1) begin : gen_row_select
      logic [RowWidth-1:0] read_row_q;

      always_ff @(posedge clk_i) begin
        if (rd_en_i) begin
          read_row_q <= rd_row;
        end
      end

      assign macro_rdata = row_rdata[read_row_q][Width-1:0];
    end else begin : gen_one_row
      assign macro_rdata = row_rdata[0][Width-1:0];
    end

    // The macros drive read data only in the cycle after the read, so a
    // hold register keeps it for readers that take it later
    if (HoldData) begin : gen_hold
      logic             read_q;
      logic [Width-1:0] hold_q;

      always_ff @(posedge clk_i) begin
        read_q <= rd_en_i;
        if (read_q) begin
          hold_q <= macro_rdata;
        end
      end

      assign rd_data_o = read_q ? macro_rdata : hold_q;
    end else begin : gen_direct
      assign rd_data_o = macro_rdata;
    end

    for (genvar row_tile = 0; row_tile < RowTiles; row_tile++) begin : gen_row
      logic read_enable;
      logic write_enable;

      assign read_enable  = rd_en_i && (rd_row == RowWidth'(row_tile));
      assign write_enable = wr_en_i && (wr_row == RowWidth'(row_tile));

      for (genvar col_tile = 0; col_tile < ColTiles; col_tile++) begin : gen_col
        logic [MacroWidth-1:0] wdata;
        logic [MacroWidth-1:0] wmask;
        logic [MacroWidth-1:0] rdata;

        assign wdata = wr_data_padded[col_tile*MacroWidth +: MacroWidth];
        assign wmask = wr_bit_mask[col_tile*MacroWidth +: MacroWidth];
        assign row_rdata[row_tile][col_tile*MacroWidth +: MacroWidth] = rdata;

        if (Kind == 0) begin : gen_128x64
          fakeregfile_128x64 u_macro (
            .rclk      (clk_i),
            .wclk      (clk_i),
            .ren_in    (read_enable),
            .wen_in    (write_enable),
            .raddr_in  (rd_macro_addr),
            .waddr_in  (wr_macro_addr),
            .wdata_in  (wdata),
            .wmask_in  (wmask),
            .rdata_out (rdata)
          );
        end else if (Kind == 1) begin : gen_64x64
          fakeregfile_64x64 u_macro (
            .rclk      (clk_i),
            .wclk      (clk_i),
            .ren_in    (read_enable),
            .wen_in    (write_enable),
            .raddr_in  (rd_macro_addr),
            .waddr_in  (wr_macro_addr),
            .wdata_in  (wdata),
            .wmask_in  (wmask),
            .rdata_out (rdata)
          );
        end else begin : gen_32x46
          fakeregfile_32x46 u_macro (
            .rclk      (clk_i),
            .wclk      (clk_i),
            .ren_in    (read_enable),
            .wen_in    (write_enable),
            .raddr_in  (rd_macro_addr),
            .waddr_in  (wr_macro_addr),
            .wdata_in  (wdata),
            .wmask_in  (wmask),
            .rdata_out (rdata)
          );
        end
      end
    end

  end else begin : gen_flops

    // =========================================================================
    // Behavioural model
    // =========================================================================

    // A read of the address written in the same cycle returns the old data
    logic [Width-1:0] mem_q [Depth];
    logic [Width-1:0] rd_data_q;

    always_ff @(posedge clk_i) begin
      if (wr_en_i) begin
        for (int unsigned slice = 0; slice < MaskWidth; slice++) begin
          if (wr_mask_i[slice]) begin
            mem_q[wr_addr_i][slice*SliceWidth +: SliceWidth] <= wr_data_i[slice*SliceWidth +: SliceWidth];
          end
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
        rd_data_q <= mem_q[rd_addr_i];
      end
    end

    assign rd_data_o = rd_data_q;

  end

endmodule
