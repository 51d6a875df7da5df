// =============================================================================
// tb_backoff.sv : backoff delay spread and progress counters
// =============================================================================

module tb_backoff;
  import bft_pkg::*;

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic                    clk;
  logic                    rst_n;
  cfg_t                    cfg;
  tx_state_t               tx_state;
  logic                    end_valid;
  tx_end_t                 tx_end;
  backoff_step_t           step;
  backoff_t                delay;
  logic                    stall_cycle;
  logic                    futile_valid;
  logic [CounterWidth-1:0] futile_cycles;

  bft_backoff u_dut (
    .clk_i                  (clk),
    .rst_ni                 (rst_n),
    .cfg_i                  (cfg),
    .tx_state_i             (tx_state),
    .cru_bo_end_valid_i     (end_valid),
    .cru_bo_end_i           (tx_end),
    .l1m_bo_step_i          (step),
    .bo_l1m_delay_o         (delay),
    .bo_apb_stall_cycle_o   (stall_cycle),
    .bo_apb_futile_valid_o  (futile_valid),
    .bo_apb_futile_cycles_o (futile_cycles)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int unsigned errors;
  int unsigned cycle;

  function automatic void fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (cycle > 8000000) $fatal(1, "watchdog expired");
  end

  // ===========================================================================
  // Delay spread
  // ===========================================================================

  // Range of each growth step: the span of the bounds divided by 8, 4, 2 or 1
  function automatic int unsigned step_high(int unsigned low, int unsigned high_cfg,
                                            int unsigned at_step);
    int unsigned span;
    span = (high_cfg > low) ? high_cfg - low : 0;
    return low + (span >> (BackoffSteps - 1 - at_step));
  endfunction

  // Every cycle, whatever the step and the bounds of that cycle
  always @(posedge clk) begin
    if (rst_n) begin
      if ((delay < cfg.backoff_min) || (delay > step_high(cfg.backoff_min, cfg.backoff_max, step))) begin
        fail($sformatf("step %0d: delay %0d outside [%0d, %0d]", step, delay, cfg.backoff_min,
                       step_high(cfg.backoff_min, cfg.backoff_max, step)));
      end
    end
  end

  int unsigned histogram [int unsigned];
  int unsigned coarse [16];

  task automatic check_step(int unsigned low, int unsigned high_cfg, int unsigned at_step,
                            int unsigned samples);
    int unsigned high;
    int unsigned span;
    int unsigned seen_low;
    int unsigned seen_high;
    longint unsigned sum;
    real mean;
    real expected;

    high = step_high(low, high_cfg, at_step);
    span = high - low;
    histogram.delete();
    foreach (coarse[bucket]) coarse[bucket] = 0;
    seen_low  = 'hFFFF_FFFF;
    seen_high = 0;
    sum       = 0;

    cfg.backoff_min <= backoff_t'(low);
    cfg.backoff_max <= backoff_t'(high_cfg);
    step            <= backoff_step_t'(at_step);

    // Bounds hold from the first cycle after the change

    for (int unsigned sample = 0; sample < samples; sample++) begin
      @(posedge clk);
      if (span < 1024) histogram[delay - low]++;
      coarse[((delay - low) * 16) / (span + 1)]++;
      if (delay < seen_low) seen_low = delay;
      if (delay > seen_high) seen_high = delay;
      sum += delay;
    end

    // Every value of a small span, each near its share
    if (span < 1024) begin
      expected = real'(samples) / real'(span + 1);
      for (int unsigned value = 0; value <= span; value++) begin
        if (!histogram.exists(value)) begin
          fail($sformatf("bounds [%0d, %0d] step %0d: offset %0d never drawn", low, high_cfg,
                         at_step, value));
        end else if ((real'(histogram[value]) < 0.7 * expected) ||
                     (real'(histogram[value]) > 1.3 * expected)) begin
          fail($sformatf("bounds [%0d, %0d] step %0d: offset %0d drawn %0d times, expected about %0.0f",
                         low, high_cfg, at_step, value, histogram[value], expected));
        end
      end
    end

    // Wide spans: ends reached, mean and coarse buckets
    if (span >= 1024) begin
      mean = real'(sum) / real'(samples);
      if ((seen_low - low) > span / 256 || (high - seen_high) > span / 256) begin
        fail($sformatf("bounds [%0d, %0d] step %0d: drawn only in [%0d, %0d]", low, high_cfg,
                       at_step, seen_low, seen_high));
      end
      if ((mean < low + 0.49 * span) || (mean > low + 0.51 * span)) begin
        fail($sformatf("bounds [%0d, %0d] step %0d: mean %0.1f", low, high_cfg, at_step, mean));
      end
      for (int bucket = 0; bucket < 16; bucket++) begin
        if ((coarse[bucket] < samples / 16 * 9 / 10) || (coarse[bucket] > samples / 16 * 11 / 10)) begin
          fail($sformatf("bounds [%0d, %0d] step %0d: bucket %0d has %0d of %0d", low, high_cfg,
                         at_step, bucket, coarse[bucket], samples));
        end
      end
    end
    $display("bounds [%0d, %0d] step %0d: range [%0d, %0d], %0d samples in [%0d, %0d]", low,
             high_cfg, at_step, low, high, samples, seen_low, seen_high);
  endtask

  // Each step of one pair of bounds, samples scaled to the step's range
  task automatic check_bounds(int unsigned low, int unsigned high_cfg, int unsigned samples);
    for (int unsigned at_step = 0; at_step < BackoffSteps; at_step++) begin
      int unsigned share;
      share = samples >> (BackoffSteps - 1 - at_step);
      check_step(low, high_cfg, at_step, (share < 400) ? 400 : share);
    end
  endtask

  // Steps changed every cycle, as Nacks of entries at different counts arrive
  task automatic check_mixed_steps(int unsigned low, int unsigned high_cfg, int unsigned samples);
    int unsigned top [BackoffSteps];
    cfg.backoff_min <= backoff_t'(low);
    cfg.backoff_max <= backoff_t'(high_cfg);
    foreach (top[index]) top[index] = 0;
    for (int unsigned sample = 0; sample < samples; sample++) begin
      step <= backoff_step_t'($urandom);
      @(posedge clk);
      if (delay - low > top[step]) top[step] = delay - low;
    end
    for (int unsigned at_step = 0; at_step < BackoffSteps; at_step++) begin
      if (top[at_step] != step_high(low, high_cfg, at_step) - low) begin
        fail($sformatf("bounds [%0d, %0d] mixed steps: step %0d reached offset %0d of %0d", low,
                       high_cfg, at_step, top[at_step], step_high(low, high_cfg, at_step) - low));
      end
    end
  endtask

  // ===========================================================================
  // Counters
  // ===========================================================================

  int unsigned stall_expected_q;
  int unsigned tx_stalls;
  logic        futile_expected;
  int unsigned futile_value;
  int unsigned aborts_seen;
  int unsigned commits_seen;
  int unsigned stall_pulses;

  // Reference model of the pulses, one cycle behind the inputs
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_expected_q = 0;
      tx_stalls        = 0;
      futile_expected  = 1'b0;
      futile_value     = 0;
    end else begin
      if (stall_cycle !== stall_expected_q[0]) fail("stall pulse");
      if (futile_valid !== futile_expected) fail("futile pulse");
      if (futile_expected && (futile_cycles != futile_value)) begin
        fail($sformatf("futile cycles %0d, expected %0d", futile_cycles, futile_value));
      end
      if (stall_cycle) stall_pulses++;

      stall_expected_q = tx_state.active && tx_state.stalled;
      if (tx_state.active && tx_state.stalled) tx_stalls++;
      futile_expected = end_valid && (tx_end.kind == EndAbort);
      if (end_valid) begin
        futile_value = tx_stalls;
        tx_stalls    = 0;
        if (tx_end.kind == EndAbort) aborts_seen++;
        else commits_seen++;
      end
    end
  end

  task automatic run_transactions(int unsigned count, int unsigned reset_after);
    for (int unsigned tx = 0; tx < count; tx++) begin
      int unsigned length;
      int unsigned stall_rate;

      if (tx == reset_after) begin
        // Reset in the middle of a stalled transaction
        tx_state <= '{active: 1'b1, stalled: 1'b1, default: '0};
        repeat (5) @(posedge clk);
        rst_n <= 1'b0;
        repeat (2) @(posedge clk);
        tx_state <= '0;
        rst_n    <= 1'b1;
        @(posedge clk);
      end

      length     = $urandom_range(60, 1);
      stall_rate = $urandom_range(100, 0);
      for (int unsigned step = 0; step < length; step++) begin
        tx_state  <= '{active: 1'b1, stalled: (($urandom % 100) < stall_rate), default: '0};
        end_valid <= (step == length - 1);
        tx_end    <= '{kind: ($urandom % 2) ? EndAbort : EndCommit, cause: CauseConflictTx};
        @(posedge clk);
      end
      tx_state  <= '{active: 1'b0, stalled: ($urandom % 2), default: '0};
      end_valid <= 1'b0;
      repeat ($urandom_range(3, 1)) @(posedge clk);
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    int unsigned seed;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors    = 0;
    cycle     = 0;
    rst_n     = 1'b0;
    cfg       = '{chain_policy: 1'b1, init_level: 6'd32, backoff_min: 16'd4, backoff_max: 16'd64};
    tx_state  = '0;
    end_valid = 1'b0;
    tx_end    = '0;
    step      = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // Bounds at their limits
    check_bounds(0, 0, 200);
    check_bounds(7, 7, 200);
    check_bounds(20, 3, 200);
    check_bounds(16'hFFFF, 16'hFFFF, 200);
    check_bounds(16'hFFFF, 0, 200);
    check_bounds(0, 1, 2000);
    check_bounds(4, 64, 61 * 400);
    check_bounds(1000, 1100, 101 * 400);
    check_bounds(300, 555, 256 * 400);
    check_bounds(0, 16'h8000, 1 << 18);
    check_bounds(0, 16'hFFFF, 1 << 20);
    check_mixed_steps(4, 64, 4000);
    check_mixed_steps(100, 1123, 40000);

    // Counters, with a reset inside
    run_transactions(600, 300);
    if ((aborts_seen == 0) || (commits_seen == 0) || (stall_pulses == 0)) begin
      fail("counter traffic incomplete");
    end
    $display("transactions: %0d aborted, %0d committed, %0d stall pulses", aborts_seen,
             commits_seen, stall_pulses);

    repeat (3) @(posedge clk);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "%0d checks failed", errors);
    end
  end

endmodule
