// =============================================================================
// tb_rst_sync.sv : reset synchronizer assert and release timing
// =============================================================================

module tb_rst_sync;

  logic clk;
  logic rst_n;
  logic sync2_n;
  logic sync3_n;

  bft_rst_sync #(
    .Stages (2)
  ) u_sync2 (
    .clk_i  (clk),
    .rst_ni (rst_n),
    .rst_no (sync2_n)
  );

  bft_rst_sync #(
    .Stages (3)
  ) u_sync3 (
    .clk_i  (clk),
    .rst_ni (rst_n),
    .rst_no (sync3_n)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int unsigned errors;

  initial begin
    int unsigned seed;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    rst_n  = 1'b0;
    #1;
    if (sync2_n !== 1'b0 || sync3_n !== 1'b0) begin
      errors++;
      $error("outputs not in reset");
    end

    for (int unsigned trial = 0; trial < 200; trial++) begin
      // Release at a random point between edges
      repeat ($urandom_range(3, 1)) @(posedge clk);
      #($urandom_range(8, 1));
      rst_n = 1'b1;
      for (int unsigned edge_count = 1; edge_count <= 4; edge_count++) begin
        @(posedge clk);
        #1;
        if (sync2_n !== (edge_count >= 2)) begin
          errors++;
          $error("trial %0d: two-stage output %b after %0d edges", trial, sync2_n, edge_count);
        end
        if (sync3_n !== (edge_count >= 3)) begin
          errors++;
          $error("trial %0d: three-stage output %b after %0d edges", trial, sync3_n, edge_count);
        end
      end

      // Assert asynchronously, away from the clock edge
      repeat ($urandom_range(5, 0)) @(posedge clk);
      #($urandom_range(8, 2));
      rst_n = 1'b0;
      #1;
      if (sync2_n !== 1'b0 || sync3_n !== 1'b0) begin
        errors++;
        $error("trial %0d: reset not asserted at once", trial);
      end
    end

    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "%0d checks failed", errors);
    end
  end

  initial begin
    repeat (5000) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule
