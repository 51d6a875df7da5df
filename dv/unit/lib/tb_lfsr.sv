// =============================================================================
// tb_lfsr.sv : LFSR sequence, period and hold
// =============================================================================

module tb_lfsr;

  localparam logic [15:0] Seed = 16'hACE1;
  localparam logic [15:0] Taps = 16'hB400;

  logic        clk;
  logic        rst_n;
  logic        enable;
  logic [15:0] value;

  bft_lfsr #(
    .Seed (Seed)
  ) u_lfsr (
    .clk_i   (clk),
    .rst_ni  (rst_n),
    .en_i    (enable),
    .value_o (value)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int unsigned errors;
  logic [15:0] model;
  bit          seen [65536];

  function automatic logic [15:0] step_model(logic [15:0] state);
    return state[0] ? ((state >> 1) ^ Taps) : (state >> 1);
  endfunction

  initial begin
    int unsigned seed;
    int unsigned period;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    rst_n  = 1'b0;
    enable = 1'b0;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    if (value !== Seed) begin
      errors++;
      $error("value after reset %h", value);
    end

    // Random enable against the model, with a reset inside
    model = Seed;
    for (int unsigned step = 0; step < 5000; step++) begin
      enable <= $urandom;
      @(posedge clk);
      if (enable) model = step_model(model);
      #1;
      if (value !== model) begin
        errors++;
        $error("step %0d: value %h, expected %h", step, value, model);
      end
      if (step == 2500) begin
        rst_n = 1'b0;
        #1;
        if (value !== Seed) begin
          errors++;
          $error("value in reset %h", value);
        end
        model = Seed;
        @(negedge clk);
        rst_n = 1'b1;
      end
    end

    // Full period from the seed, every nonzero value once
    rst_n = 1'b0;
    @(negedge clk);
    rst_n  = 1'b1;
    enable = 1'b1;
    period = 0;
    do begin
      if (seen[value]) begin
        errors++;
        $error("value %h repeated after %0d steps", value, period);
        break;
      end
      seen[value] = 1'b1;
      @(negedge clk);
      period++;
    end while (value != Seed);
    if ((period != 65535) || seen[0]) begin
      errors++;
      $error("period %0d", period);
    end

    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "%0d checks failed", errors);
    end
  end

  initial begin
    repeat (100000) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule
