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

  logic [Width-1:0]         mem [Depth];
  logic                     read_q;
  logic [Width-1:0]         read_data_q;
  logic [Width-1:0]         noise;

  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
    read_q <= ce_in && !we_in;
    if (ce_in && !we_in) begin
      read_data_q <= mem[addr_in];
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

  always_ff @(posedge clk) begin
    noise <= random_word();
  end
`else
  assign noise = 'x;
`endif

  assign rd_out = read_q ? read_data_q : noise;

endmodule
