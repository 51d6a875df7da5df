// =============================================================================
// bft_fakeregfile_model.sv : 1R1W register file macro simulation model
// =============================================================================

module bft_fakeregfile_model #(
  parameter int unsigned Depth = 64,
  parameter int unsigned Width = 64,
  localparam int unsigned AddrWidth = $clog2(Depth)
) (
  input  logic                 rclk,
  input  logic                 wclk,
  input  logic                 ren_in,
  input  logic                 wen_in,
  input  logic [AddrWidth-1:0] raddr_in,
  input  logic [AddrWidth-1:0] waddr_in,
  input  logic [Width-1:0]     wdata_in,
  input  logic [Width-1:0]     wmask_in,
  output logic [Width-1:0]     rdata_out
);

  logic [Width-1:0] mem [Depth];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

  // A read of the row written on the same edge returns the old contents
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

endmodule
