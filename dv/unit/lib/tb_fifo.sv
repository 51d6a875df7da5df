// =============================================================================
// tb_fifo.sv : FIFO depths under random traffic and resets
// =============================================================================

module tb_fifo;

  logic        clk;
  logic        rst_n;
  logic        flush;
  int unsigned push_rate;
  int unsigned pop_rate;
  int unsigned errors [4];
  int unsigned pops [4];
  int unsigned full_cycles [4];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  tb_fifo_lane #(.Depth (1)) u_depth1 (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .flush_i       (flush),
    .push_rate_i   (push_rate),
    .pop_rate_i    (pop_rate),
    .errors_o      (errors[0]),
    .pops_o        (pops[0]),
    .full_cycles_o (full_cycles[0])
  );

  tb_fifo_lane #(.Depth (2)) u_depth2 (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .flush_i       (flush),
    .push_rate_i   (push_rate),
    .pop_rate_i    (pop_rate),
    .errors_o      (errors[1]),
    .pops_o        (pops[1]),
    .full_cycles_o (full_cycles[1])
  );

  tb_fifo_lane #(.Depth (3)) u_depth3 (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .flush_i       (flush),
    .push_rate_i   (push_rate),
    .pop_rate_i    (pop_rate),
    .errors_o      (errors[2]),
    .pops_o        (pops[2]),
    .full_cycles_o (full_cycles[2])
  );

  tb_fifo_lane #(.Depth (8), .Width (40)) u_depth8 (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .flush_i       (flush),
    .push_rate_i   (push_rate),
    .pop_rate_i    (pop_rate),
    .errors_o      (errors[3]),
    .pops_o        (pops[3]),
    .full_cycles_o (full_cycles[3])
  );

  initial begin
    int unsigned seed;
    int unsigned total_errors;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n     = 1'b0;
    flush     = 1'b0;
    push_rate = 50;
    pop_rate  = 50;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    for (int unsigned phase = 0; phase < 40; phase++) begin
      push_rate <= $urandom_range(100, 10);
      pop_rate  <= $urandom_range(100, 10);
      for (int unsigned step = 0; step < 500; step++) begin
        @(posedge clk);
        flush <= (($urandom % 200) == 0);
      end

      // Reset in mid-traffic, released on a clock edge
      if ((phase % 10) == 9) begin
        #2 rst_n = 1'b0;
        repeat (2) @(posedge clk);
        rst_n <= 1'b1;
      end
    end
    flush <= 1'b0;
    repeat (3) @(posedge clk);

    total_errors = 0;
    foreach (errors[lane]) begin
      total_errors += errors[lane];
      $display("lane %0d: %0d pops, %0d cycles full", lane, pops[lane], full_cycles[lane]);
      if ((pops[lane] == 0) || (full_cycles[lane] == 0)) begin
        total_errors++;
        $error("lane %0d was not driven to full and back", lane);
      end
    end
    if (total_errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "%0d checks failed", total_errors);
    end
  end

  initial begin
    repeat (100000) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule
