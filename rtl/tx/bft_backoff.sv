// =============================================================================
// bft_backoff.sv : retry delay and progress counters
// =============================================================================

module bft_backoff
  import bft_pkg::*;
(
  input  logic      clk_i,
  input  logic      rst_ni,
  input  cfg_t      cfg_i,
  input  tx_state_t tx_state_i,

  // Transaction end
  input  logic      cru_bo_end_valid_i,
  input  tx_end_t   cru_bo_end_i,

  // Delay for the Nack of this cycle, by the growth step of its miss
  input  backoff_step_t l1m_bo_step_i,
  output backoff_t  bo_l1m_delay_o,

  // Counter pulses
  output logic      bo_apb_stall_cycle_o,
  output logic      bo_apb_futile_valid_o,
  output logic [CounterWidth-1:0] bo_apb_futile_cycles_o
);

  // ===========================================================================
  // Random source
  // ===========================================================================

  // A 32-bit Galois LFSR advanced 16 steps a cycle. The wider state lets a
  // 16-bit draw take the value zero, and the multi-step advance keeps draws of
  // neighbouring cycles from being shifted copies of each other.
  localparam int unsigned   RandomWidth = 32;
  localparam int unsigned   RandomSteps = 16;
  localparam logic [31:0]   RandomTaps  = 32'h8020_0003;
  localparam logic [31:0]   RandomSeed  = 32'h1D87_2B41;

  logic [RandomWidth-1:0] random_q;
  logic [RandomWidth-1:0] random_d;

  always_comb begin
    random_d = random_q;
    for (int unsigned step = 0; step < RandomSteps; step++) begin
      random_d = random_d[0] ? ((random_d >> 1) ^ RandomTaps) : (random_d >> 1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      random_q <= RandomSeed;
    end else begin
      random_q <= random_d;
    end
  end

  // ===========================================================================
  // Bounds
  // ===========================================================================

  // Bounds are taken straight from the register block, so a new bound applies
  // to the very next Nack. Step s covers the span shifted right by three minus s.
  backoff_t span;
  backoff_t mask;
  backoff_t step_span [BackoffSteps];
  backoff_t step_mask [BackoffSteps];

  always_comb begin
    span = (cfg_i.backoff_max > cfg_i.backoff_min) ? cfg_i.backoff_max - cfg_i.backoff_min : '0;

    // Smear the span down to the next power of two minus one
    mask = span;
    for (int unsigned shift = 1; shift < BackoffWidth; shift = shift * 2) begin
      mask = mask | (mask >> shift);
    end

    for (int unsigned step = 0; step < BackoffSteps; step++) begin
      step_span[step] = span >> (BackoffSteps - 1 - step);
      step_mask[step] = mask >> (BackoffSteps - 1 - step);
    end
  end

  // ===========================================================================
  // Draw
  // ===========================================================================

  // Each step keeps its own offset. A masked draw above the step's span is
  // rejected and the previous offset kept. Each draw is accepted with
  // probability at least one half, so the held offset is uniform over the span.
  // After a bound change the held offset can lie above the new span until the
  // next accepted draw, and it is folded into range.
  backoff_t draw       [BackoffSteps];
  backoff_t offset_q   [BackoffSteps];
  backoff_t offset_fit [BackoffSteps];
  backoff_t step_delay [BackoffSteps];

  for (genvar step = 0; step < BackoffSteps; step++) begin : gen_step
    assign draw[step] = random_q[BackoffWidth-1:0] & step_mask[step];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        offset_q[step] <= '0;
      end else if (draw[step] <= step_span[step]) begin
        offset_q[step] <= draw[step];
      end
    end

    assign offset_fit[step] = (offset_q[step] <= step_span[step])
                              ? offset_q[step]
                              : offset_q[step] & (step_mask[step] >> 1);

    assign step_delay[step] = cfg_i.backoff_min + offset_fit[step];
  end

  // The step arrives late, with the Nack, so it only selects a finished sum
  assign bo_l1m_delay_o = step_delay[l1m_bo_step_i];

  // ===========================================================================
  // Stall and futile-stall counts
  // ===========================================================================

  localparam logic [CounterWidth-1:0] CountMax = '1;

  logic                    stall_now;
  logic                    stall_cycle_q;
  logic [CounterWidth-1:0] stall_count_q;
  logic [CounterWidth-1:0] stall_count_d;
  logic                    futile_valid_q;
  logic [CounterWidth-1:0] futile_cycles_q;

  assign stall_now = tx_state_i.active && tx_state_i.stalled;

  // Count of this transaction, including the cycle of its end
  assign stall_count_d = (stall_now && (stall_count_q != CountMax)) ? stall_count_q + 1'b1
                                                                    : stall_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_cycle_q <= 1'b0;
      stall_count_q <= '0;
    end else begin
      stall_cycle_q <= stall_now;
      stall_count_q <= cru_bo_end_valid_i ? '0 : stall_count_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      futile_valid_q  <= 1'b0;
      futile_cycles_q <= '0;
    end else begin
      futile_valid_q <= cru_bo_end_valid_i && (cru_bo_end_i.kind == EndAbort);
      if (cru_bo_end_valid_i) begin
        futile_cycles_q <= stall_count_d;
      end
    end
  end

  assign bo_apb_stall_cycle_o   = stall_cycle_q;
  assign bo_apb_futile_valid_o  = futile_valid_q;
  assign bo_apb_futile_cycles_o = futile_cycles_q;

  // Remaining fields are used elsewhere
  logic unused_inputs;
  assign unused_inputs = ^{cfg_i.chain_policy, cfg_i.init_level,
                           tx_state_i.epoch, tx_state_i.level, tx_state_i.chain_policy,
                           tx_state_i.init_level, tx_state_i.sig_enable, cru_bo_end_i.cause,
                           random_q[RandomWidth-1:BackoffWidth]};

endmodule
