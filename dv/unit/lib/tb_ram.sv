// =============================================================================
// tb_ram.sv : RAM wrapper views on the shapes of the design
// =============================================================================

module tb_ram;
  import bft_pkg::*;

  localparam int unsigned NumPairs = 9;

  logic        clk;
  logic        done [NumPairs];
  int unsigned errors [NumPairs];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // L1 data bank, layout and full size
  tb_ram_1r1w_pair #(
    .Depth     (2 * L1SetsLayout),
    .Width     (L1Ways * WordWidth),
    .MaskWidth (L1Ways * ByteMaskWidth)
  ) u_l1_data_layout (
    .clk_i    (clk),
    .done_o   (done[0]),
    .errors_o (errors[0])
  );

  tb_ram_1r1w_pair #(
    .Depth     (2 * L1SetsFull),
    .Width     (L1Ways * WordWidth),
    .MaskWidth (L1Ways * ByteMaskWidth)
  ) u_l1_data_full (
    .clk_i    (clk),
    .done_o   (done[1]),
    .errors_o (errors[1])
  );

  // L1 and L2 tags at layout size
  tb_ram_1r1w_pair #(
    .Depth     (L1SetsLayout),
    .Width     (L1Ways * (LineAddrWidth - 5)),
    .MaskWidth (L1Ways)
  ) u_l1_tags (
    .clk_i    (clk),
    .done_o   (done[2]),
    .errors_o (errors[2])
  );

  tb_ram_1r1w_pair #(
    .Depth     (L2SetsLayout),
    .Width     (L2Ways * (LineAddrWidth - 7 + 6)),
    .MaskWidth (L2Ways)
  ) u_l2_tags (
    .clk_i    (clk),
    .done_o   (done[3]),
    .errors_o (errors[3])
  );

  // L2 data, one beat per row, layout and full size
  tb_ram_1rw_pair #(
    .Depth (L2SetsLayout * L2Ways),
    .Width (BeatWidth)
  ) u_l2_data_layout (
    .clk_i    (clk),
    .done_o   (done[4]),
    .errors_o (errors[4])
  );

  tb_ram_1rw_pair #(
    .Depth (L2SetsFull * L2Ways),
    .Width (BeatWidth)
  ) u_l2_data_full (
    .clk_i    (clk),
    .done_o   (done[5]),
    .errors_o (errors[5])
  );

  // Partial tiles and the flop path
  tb_ram_1r1w_pair #(
    .Depth     (200),
    .Width     (40),
    .MaskWidth (1)
  ) u_odd_1r1w (
    .clk_i    (clk),
    .done_o   (done[6]),
    .errors_o (errors[6])
  );

  tb_ram_1rw_pair #(
    .Depth (300),
    .Width (20)
  ) u_odd_1rw (
    .clk_i    (clk),
    .done_o   (done[7]),
    .errors_o (errors[7])
  );

  tb_ram_1r1w_pair #(
    .Depth     (16),
    .Width     (64),
    .MaskWidth (8)
  ) u_flops (
    .clk_i    (clk),
    .done_o   (done[8]),
    .errors_o (errors[8])
  );

  initial begin
    int unsigned total;

    wait (done.and() == 1'b1);
    total = errors.sum();
    if (total == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "%0d checks failed", total);
    end
  end

  initial begin
    repeat (100000) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule
