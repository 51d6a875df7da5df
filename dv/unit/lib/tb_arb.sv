// =============================================================================
// tb_arb.sv : round-robin and fixed-priority arbiters against models
// =============================================================================

module tb_arb;

  localparam int unsigned Num = 5;

  logic           clk;
  logic           rst_n;
  logic [Num-1:0] req;
  logic           advance;
  logic [Num-1:0] rr_gnt;
  logic [Num-1:0] fp_gnt;
  logic [0:0]     single_req;
  logic [0:0]     single_gnt;

  bft_rr_arb #(
    .Num (Num)
  ) u_rr_arb (
    .clk_i     (clk),
    .rst_ni    (rst_n),
    .req_i     (req),
    .advance_i (advance),
    .gnt_o     (rr_gnt)
  );

  bft_fp_arb #(
    .Num (Num)
  ) u_fp_arb (
    .req_i (req),
    .gnt_o (fp_gnt)
  );

  bft_rr_arb #(
    .Num (1)
  ) u_rr_single (
    .clk_i     (clk),
    .rst_ni    (rst_n),
    .req_i     (single_req),
    .advance_i (advance),
    .gnt_o     (single_gnt)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ===========================================================================
  // Models
  // ===========================================================================

  int unsigned errors;
  int unsigned last;
  int unsigned grants [Num];

  function automatic logic [Num-1:0] rr_model(logic [Num-1:0] request, int unsigned previous);
    for (int unsigned offset = 1; offset <= Num; offset++) begin
      int unsigned index;
      index = (previous + offset) % Num;
      if (request[index]) return Num'(1) << index;
    end
    return '0;
  endfunction

  function automatic logic [Num-1:0] fp_model(logic [Num-1:0] request);
    for (int unsigned index = 0; index < Num; index++) begin
      if (request[index]) return Num'(1) << index;
    end
    return '0;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last = Num - 1;
    end else begin
      if (rr_gnt !== rr_model(req, last)) begin
        errors++;
        $error("round-robin grant %b for requests %b after %0d", rr_gnt, req, last);
      end
      if (fp_gnt !== fp_model(req)) begin
        errors++;
        $error("fixed-priority grant %b for requests %b", fp_gnt, req);
      end
      if (single_gnt !== single_req) begin
        errors++;
        $error("single requester grant");
      end
      if (advance && (rr_gnt != '0)) begin
        for (int unsigned index = 0; index < Num; index++) begin
          if (rr_gnt[index]) begin
            last = index;
            grants[index]++;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  initial begin
    int unsigned seed;
    int unsigned density;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors     = 0;
    rst_n      = 1'b0;
    req        = '0;
    advance    = 1'b0;
    single_req = '0;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;

    for (int unsigned step = 0; step < 20000; step++) begin
      if ((step % 1000) == 0) density = $urandom_range(100, 5);
      @(posedge clk);
      for (int unsigned index = 0; index < Num; index++) begin
        req[index] <= (($urandom % 100) < density);
      end
      single_req <= $urandom;
      advance    <= (($urandom % 100) < 70);

      // Reset in mid-traffic
      if ((step % 7000) == 6999) begin
        #2 rst_n = 1'b0;
        @(posedge clk);
        rst_n <= 1'b1;
      end
    end

    foreach (grants[index]) begin
      if (grants[index] == 0) begin
        errors++;
        $error("requester %0d never granted", index);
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
    repeat (50000) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule
