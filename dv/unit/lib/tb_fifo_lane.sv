// =============================================================================
// tb_fifo_lane.sv : one FIFO under random traffic
// =============================================================================

module tb_fifo_lane #(
  parameter int unsigned Depth = 4,
  parameter int unsigned Width = 12
) (
  input  logic        clk_i,
  input  logic        rst_ni,
  input  logic        flush_i,
  input  int unsigned push_rate_i,
  input  int unsigned pop_rate_i,
  output int unsigned errors_o,
  output int unsigned pops_o,
  output int unsigned full_cycles_o
);

  localparam int unsigned CountWidth = $clog2(Depth + 1);

  logic                  in_valid;
  logic                  in_ready;
  logic [Width-1:0]      in_data;
  logic                  out_valid;
  logic                  out_ready;
  logic [Width-1:0]      out_data;
  logic [CountWidth-1:0] count;

  bft_fifo #(
    .Width (Width),
    .Depth (Depth)
  ) u_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (flush_i),
    .in_valid_i  (in_valid),
    .in_ready_o  (in_ready),
    .in_data_i   (in_data),
    .out_valid_o (out_valid),
    .out_ready_i (out_ready),
    .out_data_o  (out_data),
    .count_o     (count)
  );

  logic [Width-1:0] expected [$];

  initial begin
    errors_o      = 0;
    pops_o        = 0;
    full_cycles_o = 0;
  end

  // Driver and scoreboard
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected.delete();
      in_valid  <= 1'b0;
      in_data   <= '0;
      out_ready <= 1'b0;
    end else begin
      if (count != CountWidth'(expected.size())) begin
        errors_o++;
        $error("depth %0d: count %0d, expected %0d", Depth, count, expected.size());
      end
      if (count == CountWidth'(Depth)) full_cycles_o++;

      if (flush_i) begin
        expected.delete();
      end else begin
        if (out_valid && out_ready) begin
          if ((expected.size() == 0) || (out_data !== expected[0])) begin
            errors_o++;
            $error("depth %0d: popped %0h out of order", Depth, out_data);
          end else begin
            void'(expected.pop_front());
          end
          pops_o++;
        end
        if (in_valid && in_ready) begin
          expected.push_back(in_data);
        end
      end

      // Valid held with its data until accepted
      if (!in_valid || in_ready || flush_i) begin
        in_valid <= (($urandom % 100) < push_rate_i);
        in_data  <= Width'($urandom);
      end
      out_ready <= (($urandom % 100) < pop_rate_i);
    end
  end

endmodule
