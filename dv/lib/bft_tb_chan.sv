// =============================================================================
// bft_tb_chan.sv : one fabric channel with random delay and backpressure
// =============================================================================

module bft_tb_chan
  import bft_pkg::*;
  import bft_tb_pkg::*;
#(
  parameter int unsigned Depth = 8
) (
  input  logic      clk_i,
  input  logic      rst_ni,

  input  logic      in_valid_i,
  output logic      in_ready_o,
  input  fab_flit_t in_flit_i,

  output logic      out_valid_o,
  input  logic      out_ready_i,
  output fab_flit_t out_flit_o
);

  typedef struct {
    fab_flit_t       flit;
    longint unsigned due;
  } entry_t;

  entry_t queue[$];

  // A first beat leaves only with its second beat queued
  function automatic bit head_ready();
    if (queue.size() == 0) return 0;
    if (queue[0].due > cycle) return 0;
    if (two_flit(queue[0].flit.hdr.msg) && !queue[0].flit.hdr.beat) return queue.size() > 1;
    return 1;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue.delete();
      in_ready_o  <= 1'b0;
      out_valid_o <= 1'b0;
      out_flit_o  <= '0;
    end else begin
      bit          sent_first;
      int unsigned delay;

      // Input side
      if (in_valid_i && in_ready_o) begin
        entry_t entry;
        delay      = (max_delay_net == 0) ? 0 : $urandom_range(max_delay_net, 0);
        entry.flit = in_flit_i;
        entry.due  = cycle + delay;
        queue.push_back(entry);
      end
      in_ready_o <= ($urandom_range(99, 0) >= stall_pct_net) && (queue.size() < Depth);

      // Output side: the second beat follows its first with no gap
      sent_first = 0;
      if (out_valid_o && out_ready_i) begin
        sent_first = two_flit(queue[0].flit.hdr.msg) && !queue[0].flit.hdr.beat;
        void'(queue.pop_front());
      end
      if (out_valid_o && !out_ready_i) begin
        out_valid_o <= 1'b1;
      end else if (sent_first || (head_ready() && $urandom_range(99, 0) >= stall_pct_net)) begin
        out_valid_o <= 1'b1;
        out_flit_o  <= queue[0].flit;
      end else begin
        out_valid_o <= 1'b0;
      end
    end
  end

endmodule
