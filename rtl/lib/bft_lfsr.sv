// =============================================================================
// bft_lfsr.sv : Galois LFSR, 16 bits
// =============================================================================

module bft_lfsr #(
  parameter logic [15:0] Seed = 16'hACE1
) (
  input  logic        clk_i,
  input  logic        rst_ni,
  input  logic        en_i,
  output logic [15:0] value_o
);

  // Taps 16, 14, 13, 11: maximal length
  localparam logic [15:0] Taps = 16'hB400;

  logic [15:0] state_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= Seed;
    end else if (en_i) begin
      state_q <= state_q[0] ? ((state_q >> 1) ^ Taps) : (state_q >> 1);
    end
  end

  assign value_o = state_q;

endmodule
