// =============================================================================
// bft_fifo_chk.sv : assertions for the flop FIFO
// =============================================================================

module bft_fifo_chk #(
  parameter int unsigned Width = 8,
  parameter int unsigned Depth = 4,
  localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
  input logic                  clk_i,
  input logic                  rst_ni,
  input logic                  flush_i,
  input logic                  in_valid_i,
  input logic                  in_ready_o,
  input logic [Width-1:0]      in_data_i,
  input logic                  out_valid_o,
  input logic                  out_ready_i,
  input logic [Width-1:0]      out_data_o,
  input logic [CountWidth-1:0] count_o
);

  // ===========================================================================
  // Shadow queue
  // ===========================================================================

  logic             push;
  logic             pop;
  logic [Width-1:0] shadow [$];
  int unsigned      shadow_count_q;

  assign push = in_valid_i && in_ready_o;
  assign pop  = out_valid_o && out_ready_i;

  // The popped word is compared here, before the queue moves, because a
  // concurrent assertion would sample the queue after this block updates it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow.delete();
      shadow_count_q <= 0;
    end else if (flush_i) begin
      shadow.delete();
      shadow_count_q <= 0;
    end else begin
      if (pop && (shadow.size() != 0)) begin
        data_in_order : assert (out_data_o == shadow[0])
        else $error("FIFO output differs from the word pushed");
        void'(shadow.pop_front());
      end
      if (push) begin
        shadow.push_back(in_data_i);
      end
      shadow_count_q <= shadow.size();
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  no_push_when_full : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (count_o == CountWidth'(Depth)) |-> !in_ready_o);

  no_pop_when_empty : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (count_o == '0) |-> !out_valid_o);

  count_in_range : assert property (@(posedge clk_i) disable iff (!rst_ni)
    count_o <= CountWidth'(Depth));

  count_matches : assert property (@(posedge clk_i) disable iff (!rst_ni)
    int'(count_o) == shadow_count_q);

  pop_has_entry : assert property (@(posedge clk_i) disable iff (!rst_ni)
    pop |-> shadow_count_q != 0);

  output_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i && !flush_i |=> out_valid_o && $stable(out_data_o));

endmodule

bind bft_fifo bft_fifo_chk #(
  .Width (Width),
  .Depth (Depth)
) u_bft_fifo_chk (.*);
