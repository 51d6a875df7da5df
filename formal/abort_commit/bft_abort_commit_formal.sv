// =============================================================================
// bft_abort_commit_formal.sv : abort proof harness with a reduced L1
// =============================================================================

module bft_abort_commit_formal
  import bft_pkg::*;
#(
  parameter int unsigned NumLines = 4,
  parameter int unsigned LineBits = 2
) (
  input logic                clk_i,
  input logic                rst_ni,
  input core_id_t            core_id_i,
  input cfg_t                cfg_i,

  // Core port and neighbours of the engine
  input logic                cp_begin_valid_i,
  input logic                cp_commit_valid_i,
  input logic                cp_abort_valid_i,
  input abort_req_t          cp_abort_i,
  input logic                cp_restart_done_i,
  input logic                l1_capacity_i,
  input logic                l2_capacity_i,
  input logic                sb_tx_empty_i,
  input logic                l1m_tx_pending_i,
  input logic                l2m_tx_pending_i,
  input logic                l1m_fills_pending_i,
  input logic                l2m_fills_pending_i,
  input logic                sb_own_pending_i,
  input logic                l1m_stalled_i,
  input logic                snp_decide_valid_i,
  input decide_req_t         snp_decide_i,
  input logic                l2m_nack_valid_i,
  input nack_info_t          l2m_nack_i,

  // Reduced L1 traffic
  input logic                fill_valid_i,
  input logic [LineBits-1:0] fill_line_i,
  input logic                evict_valid_i,
  input logic [LineBits-1:0] evict_line_i,
  input logic                load_valid_i,
  input logic [LineBits-1:0] load_line_i,
  input logic                store_valid_i,
  input logic [LineBits-1:0] store_line_i,
  input logic                store_tx_i,
  input epoch_t              store_epoch_i
);

  // ===========================================================================
  // Conflict resolution unit and engine
  // ===========================================================================

  logic         begin_ready;
  logic         decide_ready;
  decide_rsp_t  decide_rsp;
  logic         nack_ready;
  logic         commit_valid;
  logic         commit_ready;
  logic         abort_valid;
  logic         abort_ready;
  abort_cause_e abort_cause;
  logic         end_valid;
  tx_end_t      end_info;
  tx_state_t    tx_state;
  logic         nack_sent;
  logic         nack_received;

  logic         cp_commit_ready;
  logic         commit_done_valid;
  logic         commit_done_ok;
  logic         cp_abort_ready;
  logic         notice_valid;
  abort_req_t   notice;
  logic         restart_valid;
  gang_t        gang;
  logic         count_commit;
  logic         count_abort;
  abort_cause_e count_cause;

  bft_cru u_cru (
    .clk_i                   (clk_i),
    .rst_ni                  (rst_ni),
    .core_id_i               (core_id_i),
    .cfg_i                   (cfg_i),
    .cp_cru_begin_valid_i    (cp_begin_valid_i),
    .cru_cp_begin_ready_o    (begin_ready),
    .snp_cru_decide_valid_i  (snp_decide_valid_i),
    .cru_snp_decide_ready_o  (decide_ready),
    .snp_cru_decide_i        (snp_decide_i),
    .cru_snp_decide_o        (decide_rsp),
    .l2m_cru_nack_valid_i    (l2m_nack_valid_i),
    .cru_l2m_nack_ready_o    (nack_ready),
    .l2m_cru_nack_i          (l2m_nack_i),
    .l2m_cru_nack_pending_i  (1'b0),
    .l1m_cru_stalled_i       (l1m_stalled_i),
    .ac_cru_commit_valid_i   (commit_valid),
    .cru_ac_commit_ready_o   (commit_ready),
    .ac_cru_abort_valid_i    (abort_valid),
    .cru_ac_abort_ready_o    (abort_ready),
    .ac_cru_abort_cause_i    (abort_cause),
    .cru_ac_end_valid_o      (end_valid),
    .cru_ac_end_o            (end_info),
    .tx_state_o              (tx_state),
    .cru_apb_nack_sent_o     (nack_sent),
    .cru_apb_nack_received_o (nack_received)
  );

  bft_abort_commit u_abort_commit (
    .clk_i                     (clk_i),
    .rst_ni                    (rst_ni),
    .cp_ac_commit_valid_i      (cp_commit_valid_i),
    .ac_cp_commit_ready_o      (cp_commit_ready),
    .ac_cp_commit_done_valid_o (commit_done_valid),
    .ac_cp_commit_done_ok_o    (commit_done_ok),
    .cp_ac_abort_valid_i       (cp_abort_valid_i),
    .ac_cp_abort_ready_o       (cp_abort_ready),
    .cp_ac_abort_i             (cp_abort_i),
    .ac_cp_abort_valid_o       (notice_valid),
    .ac_cp_abort_o             (notice),
    .ac_cp_restart_valid_o     (restart_valid),
    .cp_ac_restart_done_i      (cp_restart_done_i),
    .l1_ac_capacity_i          (l1_capacity_i),
    .l2_ac_capacity_i          (l2_capacity_i),
    .sb_ac_tx_empty_i          (sb_tx_empty_i),
    .l1m_ac_tx_pending_i       (l1m_tx_pending_i),
    .l2m_ac_tx_pending_i       (l2m_tx_pending_i),
    .l1m_ac_fills_pending_i    (l1m_fills_pending_i),
    .l2m_ac_fills_pending_i    (l2m_fills_pending_i),
    .sb_ac_own_pending_i       (sb_own_pending_i),
    .ac_cru_commit_valid_o     (commit_valid),
    .cru_ac_commit_ready_i     (commit_ready),
    .ac_cru_abort_valid_o      (abort_valid),
    .cru_ac_abort_ready_i      (abort_ready),
    .ac_cru_abort_cause_o      (abort_cause),
    .cru_ac_end_valid_i        (end_valid),
    .cru_ac_end_i              (end_info),
    .tx_state_i                (tx_state),
    .ac_gang_o                 (gang),
    .ac_apb_commit_o           (count_commit),
    .ac_apb_abort_o            (count_abort),
    .ac_apb_abort_cause_o      (count_cause)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assume property (@(posedge clk_i) started_q || !rst_ni);

  // The core port sends no BEGIN between an abort and the restart handshake
  logic restart_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_pending_q <= 1'b0;
    end else if (gang.abort_clear) begin
      restart_pending_q <= 1'b1;
    end else if (restart_valid && cp_restart_done_i) begin
      restart_pending_q <= 1'b0;
    end
  end

  assume property (@(posedge clk_i) !(restart_pending_q && cp_begin_valid_i));

  // Abort requests from the core port carry its own causes only
  assume property (@(posedge clk_i)
    !cp_abort_valid_i || (cp_abort_i.cause == CauseExplicit)
    || (cp_abort_i.cause == CauseNesting));

  // ===========================================================================
  // Reduced L1: state, R, W and a speculative-data flag per line
  // ===========================================================================

  logic [NumLines-1:0] line_valid_q;
  logic [NumLines-1:0] line_read_q;
  logic [NumLines-1:0] line_write_q;
  logic [NumLines-1:0] line_speculative_q;

  logic store_current;

  // A store writes speculatively when it belongs to the running epoch or
  // lands on a line that is already in the write set
  assign store_current = tx_state.active && store_tx_i && (store_epoch_i == tx_state.epoch);

  for (genvar line = 0; line < NumLines; line++) begin : gen_line
    logic fill_hit;
    logic evict_hit;
    logic load_hit;
    logic store_hit;
    logic store_speculative;

    assign fill_hit          = fill_valid_i && (fill_line_i == LineBits'(line))
                            && !line_valid_q[line];
    assign evict_hit         = evict_valid_i && (evict_line_i == LineBits'(line))
                            && !line_write_q[line];
    assign load_hit          = load_valid_i && (load_line_i == LineBits'(line))
                            && line_valid_q[line] && tx_state.active;
    assign store_hit         = store_valid_i && (store_line_i == LineBits'(line))
                            && line_valid_q[line];
    assign store_speculative = store_current || (line_write_q[line] && tx_state.active);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        line_valid_q[line]       <= 1'b0;
        line_read_q[line]        <= 1'b0;
        line_write_q[line]       <= 1'b0;
        line_speculative_q[line] <= 1'b0;
      end else if (gang.abort_clear) begin
        line_valid_q[line]       <= line_valid_q[line] && !line_write_q[line];
        line_read_q[line]        <= 1'b0;
        line_write_q[line]       <= 1'b0;
        line_speculative_q[line] <= 1'b0;
      end else if (gang.commit_clear) begin
        line_read_q[line]        <= 1'b0;
        line_write_q[line]       <= 1'b0;
        line_speculative_q[line] <= 1'b0;
      end else if (fill_hit) begin
        line_valid_q[line]       <= 1'b1;
        line_read_q[line]        <= 1'b0;
        line_write_q[line]       <= 1'b0;
        line_speculative_q[line] <= 1'b0;
      end else if (evict_hit) begin
        line_valid_q[line]       <= 1'b0;
        line_read_q[line]        <= 1'b0;
        line_speculative_q[line] <= 1'b0;
      end else begin
        if (load_hit) begin
          line_read_q[line] <= 1'b1;
        end
        if (store_hit) begin
          line_write_q[line]       <= store_speculative;
          line_speculative_q[line] <= store_speculative;
        end
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic aborted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aborted_q <= 1'b0;
    end else begin
      aborted_q <= gang.abort_clear;
    end
  end

  logic written_valid;
  logic speculative_visible;

  assign written_valid       = |(line_valid_q & line_write_q);
  assign speculative_visible = |(line_valid_q & line_speculative_q);

  // After the gang abort no line with W is valid and no speculative write is readable
  abort_leaves_no_write : assert property (@(posedge clk_i)
    !(rst_ni && aborted_q) || !written_valid);

  abort_leaves_no_speculative_data : assert property (@(posedge clk_i)
    !(rst_ni && aborted_q) || !speculative_visible);

  // Speculative data lives only in write-set lines of a running transaction
  speculative_only_in_write_set : assert property (@(posedge clk_i)
    !rst_ni || ((line_speculative_q & line_valid_q & ~line_write_q) == '0));

  no_write_set_outside_tx : assert property (@(posedge clk_i)
    !rst_ni || tx_state.active || !written_valid);

  restart_after_clean_abort : assert property (@(posedge clk_i)
    !(rst_ni && restart_valid) || !speculative_visible);

  // The restart is first offered only once no request of the ended epoch waits
  // for its answer in either cache
  logic restart_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_valid_q <= 1'b0;
    end else begin
      restart_valid_q <= restart_valid;
    end
  end

  restart_after_fills : assert property (@(posedge clk_i)
    !(rst_ni && restart_valid && !restart_valid_q)
    || (!l1m_fills_pending_i && !l2m_fills_pending_i && !sb_own_pending_i));

  gang_with_every_end : assert property (@(posedge clk_i)
    !rst_ni || (end_valid == (gang.abort_clear || gang.commit_clear)));

  // ===========================================================================
  // Reachability
  // ===========================================================================

  abort_with_written_line : cover property (@(posedge clk_i)
    rst_ni && gang.abort_clear && written_valid);

  store_in_abort_cycle : cover property (@(posedge clk_i)
    rst_ni && gang.abort_clear && store_valid_i && store_current);

  commit_of_written_line : cover property (@(posedge clk_i)
    rst_ni && gang.commit_clear && written_valid);

endmodule
