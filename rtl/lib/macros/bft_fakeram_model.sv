// =============================================================================
// bft_fakeram_model.sv : single-port RAM macro simulation model
// =============================================================================

module bft_fakeram_model #(
  parameter int unsigned Depth = 256,
  parameter int unsigned Width = 64,
  localparam int unsigned AddrWidth = $clog2(Depth)
) (
  input  logic                 clk,
  input  logic                 ce_in,
  input  logic                 we_in,
  input  logic [AddrWidth-1:0] addr_in,
  input  logic [Width-1:0]     wd_in,
  output logic [Width-1:0]     rd_out
);

  logic [Width-1:0] mem [Depth];

  // Read data is held until the next read, as a macro output latch would
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end
  end

endmodule
