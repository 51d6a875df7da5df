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

  logic [Width-1:0]         mem [Depth];
  logic                     read_q;
  logic [Width-1:0]         read_data_q;
  logic [Width-1:0]         noise;

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

  // A read of the row written on the same edge returns the old contents
  always_ff @(posedge rclk) begin
    read_q <= ren_in;
    if (ren_in) begin
      read_data_q <= mem[raddr_in];
    end
  end

  // Read data is valid only in the cycle after the read. In the other cycles
  // it is unknown, and under two-state simulation a new random word, so that
  // a reader relying on held data fails under both simulators.
`ifdef VERILATOR
  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word;
    word = '0;
    for (int unsigned part = 0; part < Width; part += 32) begin
      word = (word << 32) | Width'($urandom);
    end
    return word;
  endfunction

  always_ff @(posedge rclk) begin
    noise <= random_word();
  end
`else
  assign noise = 'x;
`endif

  assign rdata_out = read_q ? read_data_q : noise;

endmodule
