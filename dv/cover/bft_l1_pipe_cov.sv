// =============================================================================
// bft_l1_pipe_cov.sv : load queue, drain and probe cover points
// =============================================================================

module bft_l1_pipe_cov
  import bft_pkg::*;
  import bft_cover_pkg::*;
(
  input  logic clk_i,
  input  logic rst_ni,
  input  logic load_queue_full,
  input  logic push_probed,
  input  logic drain_held,
  input  logic load_counted,
  input  logic tx_load_outside,
  input  logic plain_store_write
);

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (load_queue_full) begin
        cover_groups::events.sample(EventLoadQueueFull);
      end
      if (push_probed) begin
        cover_groups::race.sample(RaceDr3);
      end
      if (drain_held) begin
        cover_groups::race.sample(RaceSr1);
      end
      if (tx_load_outside) begin
        cover_groups::events.sample(EventTxLoadOutside);
      end
      if (plain_store_write) begin
        cover_groups::events.sample(EventPlainStoreWrite);
      end
      if (load_counted) begin
        cover_groups::race.sample(RaceDr7);
      end
    end
  end

endmodule

// Load queue of one port full, and a transactional load outside a transaction
bind bft_l1_ldq bft_l1_pipe_cov u_bft_l1_ldq_cov (
  .clk_i           (clk_i),
  .rst_ni          (rst_ni),
  .load_queue_full (valid_q == '1),
  .push_probed     (1'b0),
  .drain_held      (1'b0),
  .load_counted    (1'b0),
  .tx_load_outside (core_l1_ld_valid_i && l1_core_ld_ready_o && core_l1_ld_i.tx && !tx_active_i),
  .plain_store_write (1'b0)
);

// Probe action on a line with a clean-copy push pending, a drain held at its
// permission check by a probe, and a plain store written into a W line
bind bft_l1_drain bft_l1_pipe_cov u_bft_l1_drain_cov (
  .clk_i           (clk_i),
  .rst_ni          (rst_ni),
  .load_queue_full (1'b0),
  .push_probed     (push_busy_o && act_valid_i && (act_set_i == push_set_q)
                    && (act_way_i == push_way_q)),
  .drain_held      (d1_valid_q && d1_hold_i),
  .load_counted    (1'b0),
  .tx_load_outside (1'b0),
  .plain_store_write (d1_valid_q && (decision == DecWrite) && !d1_req_q.tx && hit_write_set
                      && tx_active_i)
);

// Probe look that counts a load in the pipeline as R set
bind bft_l1_probe bft_l1_pipe_cov u_bft_l1_probe_cov (
  .clk_i           (clk_i),
  .rst_ni          (rst_ni),
  .load_queue_full (1'b0),
  .push_probed     (1'b0),
  .drain_held      (1'b0),
  .load_counted    (l1_snp_look_valid_o && look_pending_read_i),
  .tx_load_outside (1'b0),
  .plain_store_write (1'b0)
);
