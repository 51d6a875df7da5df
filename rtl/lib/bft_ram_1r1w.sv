// =============================================================================
// bft_ram_1r1w.sv : one-read one-write RAM wrapper with write mask
// =============================================================================

module bft_ram_1r1w #(
  parameter int unsigned Depth     = 64,
  parameter int unsigned Width     = 32,
  parameter int unsigned MaskWidth = 1,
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

  // Behavioural model: a read of the address written in the same cycle returns the old data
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

endmodule
