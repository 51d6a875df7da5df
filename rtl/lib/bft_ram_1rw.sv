// =============================================================================
// bft_ram_1rw.sv : single-port RAM wrapper
// =============================================================================

module bft_ram_1rw
  import bft_pkg::RamFlopMaxBits;
#(
  parameter int unsigned Depth = 64,
  parameter int unsigned Width = 32,
  parameter bit          HoldData = 1'b1,
`ifdef BFT_ASAP7_MACROS
  parameter bit          UseMacros = 1'b1,
`else
  parameter bit          UseMacros = 1'b0,
`endif
  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic                 clk_i,
  input  logic                 req_i,
  input  logic                 we_i,
  input  logic [AddrWidth-1:0] addr_i,
  input  logic [Width-1:0]     wdata_i,
  output logic [Width-1:0]     rdata_o
);

  // ===========================================================================
  // Macro choice
  // ===========================================================================

  // Single-port ASAP7 macros, rows, width and footprint in 0.1 um with the
  // 2 um placement halo on every side
  localparam int unsigned NumKinds = 7;

  function automatic int unsigned kind_rows(int unsigned kind);
    unique case (kind)
      0:       return 256;
      1:       return 64;
      2:       return 2048;
      3:       return 128;
      4:       return 256;
      5:       return 256;
      default: return 256;
    endcase
  endfunction

  function automatic int unsigned kind_width(int unsigned kind);
    unique case (kind)
      0:       return 256;
      1:       return 256;
      2:       return 39;
      3:       return 64;
      4:       return 32;
      5:       return 64;
      default: return 128;
    endcase
  endfunction

  function automatic int unsigned kind_area(int unsigned kind);
    unique case (kind)
      0:       return 373 * 880;
      1:       return 373 * 508;
      2:       return 244 * 1706;
      3:       return 208 * 256;
      4:       return 124 * 460;
      5:       return 208 * 460;
      default: return 208 * 880;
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

    logic [FullAddrWidth-1:0]  full_addr;
    logic [MacroAddrWidth-1:0] macro_addr;
    logic [RowWidth-1:0]       row;
    logic [Width-1:0]          macro_rdata;
    logic [PadWidth-1:0]       wdata_padded;
    logic [PadWidth-1:0]       row_rdata [RowTiles];

    assign full_addr    = FullAddrWidth'(addr_i);
    assign macro_addr   = full_addr[MacroAddrWidth-1:0];
    assign row          = (RowTiles > 1) ? full_addr[FullAddrWidth-1:MacroAddrWidth] : '0;
    assign wdata_padded = PadWidth'(wdata_i);

    // Row of the read selects the macro outputs
    if (RowTiles > 1) begin : gen_row_select
      logic [RowWidth-1:0] read_row_q;

      always_ff @(posedge clk_i) begin
        if (req_i && !we_i) begin
          read_row_q <= row;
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
        read_q <= req_i && !we_i;
        if (read_q) begin
          hold_q <= macro_rdata;
        end
      end

      assign rdata_o = read_q ? macro_rdata : hold_q;
    end else begin : gen_direct
      assign rdata_o = macro_rdata;
    end

    for (genvar row_tile = 0; row_tile < RowTiles; row_tile++) begin : gen_row
      logic chip_enable;

      assign chip_enable = req_i && (row == RowWidth'(row_tile));

      for (genvar col_tile = 0; col_tile < ColTiles; col_tile++) begin : gen_col
        logic [MacroWidth-1:0] wd;
        logic [MacroWidth-1:0] rd;

        assign wd = wdata_padded[col_tile*MacroWidth +: MacroWidth];
        assign row_rdata[row_tile][col_tile*MacroWidth +: MacroWidth] = rd;

        if (Kind == 0) begin : gen_256x256
          fakeram7_256x256 u_macro (
            .clk     (clk_i),
            .ce_in   (chip_enable),
            .we_in   (we_i),
            .addr_in (macro_addr),
            .wd_in   (wd),
            .rd_out  (rd)
          );
        end else if (Kind == 1) begin : gen_64x256
          fakeram7_64x256 u_macro (
            .clk     (clk_i),
            .ce_in   (chip_enable),
            .we_in   (we_i),
            .addr_in (macro_addr),
            .wd_in   (wd),
            .rd_out  (rd)
          );
        end else if (Kind == 2) begin : gen_2048x39
          fakeram7_2048x39 u_macro (
            .clk     (clk_i),
            .ce_in   (chip_enable),
            .we_in   (we_i),
            .addr_in (macro_addr),
            .wd_in   (wd),
            .rd_out  (rd)
          );
        end else if (Kind == 3) begin : gen_128x64
          fakeram7_128x64 u_macro (
            .clk     (clk_i),
            .ce_in   (chip_enable),
            .we_in   (we_i),
            .addr_in (macro_addr),
            .wd_in   (wd),
            .rd_out  (rd)
          );
        end else if (Kind == 4) begin : gen_256x32
          fakeram7_256x32 u_macro (
            .clk     (clk_i),
            .ce_in   (chip_enable),
            .we_in   (we_i),
            .addr_in (macro_addr),
            .wd_in   (wd),
            .rd_out  (rd)
          );
        end else if (Kind == 5) begin : gen_256x64
          fakeram_256x64 u_macro (
            .clk     (clk_i),
            .ce_in   (chip_enable),
            .we_in   (we_i),
            .addr_in (macro_addr),
            .wd_in   (wd),
            .rd_out  (rd)
          );
        end else begin : gen_256x128
          fakeram_256x128 u_macro (
            .clk     (clk_i),
            .ce_in   (chip_enable),
            .we_in   (we_i),
            .addr_in (macro_addr),
            .wd_in   (wd),
            .rd_out  (rd)
          );
        end
      end
    end

  end else begin : gen_flops

    // =========================================================================
    // Behavioural model
    // =========================================================================

    // Read data one cycle after the request, write-first not defined
    logic [Width-1:0] mem_q [Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        rdata_q <= mem_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;

  end

endmodule
