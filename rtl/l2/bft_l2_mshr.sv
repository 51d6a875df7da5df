// =============================================================================
// bft_l2_mshr.sv : L2 MSHR request entries, line match and look-up
// =============================================================================

module bft_l2_mshr
  import bft_pkg::*;
  import bft_l2_mshr_pkg::*;
(
  input  logic            clk_i,
  input  logic            rst_ni,
  input  logic            init_done_i,
  input  core_id_t        core_id_i,
  input  tx_state_t       tx_state_i,

  // Fabric REQ and DAT
  output logic            l2m_fab_req_valid_o,
  input  logic            fab_l2m_req_ready_i,
  output fab_flit_t       l2m_fab_req_o,
  input  logic            fab_l2m_dat_valid_i,
  output logic            l2m_fab_dat_ready_o,
  input  fab_flit_t       fab_l2m_dat_i,

  // Allocation and line match from the L2 pipeline
  input  logic            l2p_l2m_alloc_valid_i,
  output logic            l2m_l2p_alloc_ready_o,
  input  l2_alloc_t       l2p_l2m_alloc_i,
  input  line_addr_t      l2p_l2m_match_line_i,
  output l2m_match_t      l2m_l2p_match_o,
  output req_vec_t        l2m_l2p_fill_wait_o,
  output line_addr_t [L2MshrEntries-1:0] l2m_l2p_fill_line_o,

  // Fills to the L2 pipeline
  output logic            l2m_l2p_fill_valid_o,
  input  logic            l2p_l2m_fill_ready_i,
  output l2_fill_t        l2m_l2p_fill_o,
  input  logic            l2p_l2m_fill_done_valid_i,
  input  l2_mshr_idx_t    l2p_l2m_fill_done_i,

  // Writebacks from the L2 pipeline
  input  logic            l2p_l2m_wb_valid_i,
  output logic            l2m_l2p_wb_ready_o,
  input  wb_req_t         l2p_l2m_wb_i,

  // Snoop handler look-up and CompAck
  input  logic            snp_l2m_look_valid_i,
  input  line_addr_t      snp_l2m_look_line_i,
  output l2m_look_rsp_t   l2m_snp_look_o,
  output logic            l2m_snp_compack_valid_o,
  input  logic            snp_l2m_compack_ready_i,
  output line_addr_t      l2m_snp_compack_o,

  // Received Nacks to the conflict resolution unit
  output logic            l2m_cru_nack_valid_o,
  input  logic            cru_l2m_nack_ready_i,
  output nack_info_t      l2m_cru_nack_o,
  output logic            l2m_cru_nack_pending_o,

  // L1 request answered by the fabric, and whether by Data or Grant
  output logic            l2m_l1m_answered_valid_o,
  output l1_mshr_idx_t    l2m_l1m_answered_o,
  output logic            l2m_l1m_answered_grant_o,

  // Status
  output logic            l2m_ac_tx_pending_o,
  output logic            l2m_ac_fills_pending_o
);

  // ===========================================================================
  // Entry state
  // ===========================================================================

  req_phase_e req_phase_q      [L2MshrEntries];
  req_entry_t req_entry_q      [L2MshrEntries];
  l2_fill_kind_e req_kind_q    [L2MshrEntries];
  mesi_e      req_state_q      [L2MshrEntries];
  logic       req_cru_q        [L2MshrEntries];
  logic       req_handoff_q    [L2MshrEntries];
  logic       req_current_q    [L2MshrEntries];
  logic       req_ended_q      [L2MshrEntries];
  nacker_t    req_nacker_q     [L2MshrEntries];
  logic       req_block_q      [L2MshrEntries];
  wb_idx_t    req_block_idx_q  [L2MshrEntries];
  req_vec_t   req_reserve_q;

  // ===========================================================================
  // Entry decode
  // ===========================================================================

  req_vec_t req_free;
  req_vec_t req_send;
  req_vec_t req_full;
  req_vec_t req_ack;
  req_vec_t req_cru;
  req_vec_t req_handoff;
  req_vec_t req_open;
  req_vec_t req_match;
  req_vec_t req_look;
  req_vec_t req_dat_hit;
  req_vec_t req_tx_current;
  req_vec_t req_unanswered;
  req_vec_t req_tx_ended;
  req_vec_t req_live;
  logic     tx_active;
  epoch_t   epoch_last_q;
  epoch_t   epoch_ended;
  logic     epoch_change;

  fab_hdr_t dat_hdr;

  assign dat_hdr = fab_l2m_dat_i.hdr;
  assign tx_active = tx_state_i.active;

  // An entry counts for the current epoch only until the epoch first changes,
  // and for the ended epoch only until the next change, so an entry still open
  // 256 epochs later cannot match again
  assign epoch_change = (tx_state_i.epoch != epoch_last_q);
  assign epoch_ended  = tx_state_i.epoch - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_last_q <= '0;
    end else begin
      epoch_last_q <= tx_state_i.epoch;
    end
  end

  always_comb begin
    for (int i = 0; i < L2MshrEntries; i++) begin
      req_free[i]    = (req_phase_q[i] == ReqFree);
      req_full[i]    = (req_phase_q[i] == ReqFull);
      req_ack[i]     = (req_phase_q[i] == ReqAck);
      req_cru[i]     = req_cru_q[i];
      req_live[i]    = req_current_q[i] && !epoch_change;
      req_handoff[i] = req_handoff_q[i] && req_live[i];
      req_open[i]    = (req_phase_q[i] != ReqFree) && (req_phase_q[i] != ReqAck)
                       && (req_phase_q[i] != ReqAckOut) && (req_phase_q[i] != ReqDone);
      // A block ends a cycle after its Put leaves, which keeps the writeback
      // phase read off the send pick
      req_send[i]    = (req_phase_q[i] == ReqSend) && !req_block_q[i];
      req_match[i]   = !req_free[i] && (req_entry_q[i].line == l2p_l2m_match_line_i);
      req_look[i]    = req_open[i] && (req_entry_q[i].line == snp_l2m_look_line_i);
      req_dat_hit[i] = ((req_phase_q[i] == ReqWait) || (req_phase_q[i] == ReqRecv))
                       && (req_entry_q[i].line == dat_hdr.addr);
      req_tx_current[i] = req_open[i] && req_entry_q[i].tx && req_live[i];
      req_unanswered[i] = (req_phase_q[i] == ReqSend) || (req_phase_q[i] == ReqWait)
                          || (req_phase_q[i] == ReqRecv);
      req_tx_ended[i]   = req_unanswered[i] && (epoch_change ? req_current_q[i] && req_entry_q[i].tx
                                                         : req_ended_q[i]);
    end
  end

  // ===========================================================================
  // Signals between the blocks
  // ===========================================================================

  // Writeback buffer
  wb_idx_t      wb_idx;
  logic         wb_take;
  wb_vec_t      wb_match;
  wb_vec_t      wb_look;
  wb_vec_t      wb_alloc_hit;
  wb_phase_e    wb_phase_q [WbEntries];
  line_addr_t   wb_line_q  [WbEntries];
  logic         wb_dirty_q [WbEntries];
  logic         look_read;
  line_data_t   wb_read_data;
  logic         put_stage_valid_q;
  logic         put_stage_beat_q;
  wb_idx_t      put_stage_idx_q;
  logic         put_stage_dirty;
  beat_t        put_beat;

  // REQ, CompAck and Nack report
  logic         load_req;
  logic         load_wb;
  logic         put_second;
  req_vec_t     send_onehot;
  logic         load_ack;
  req_vec_t     ack_onehot;
  logic         ack_out_take;
  l2_mshr_idx_t ack_out_idx_q;
  logic         load_cru;
  req_vec_t     cru_onehot;
  logic         cru_out_valid_q;
  l2_mshr_idx_t cru_out_idx_q;

  // DAT intake and fill hand-off
  logic         dat_take;
  logic         dat_is_data;
  logic         dat_is_grant;
  logic         dat_is_nack;
  logic         dat_is_putack;
  logic         dat_first;
  logic         dat_last;
  logic         buffer_read;
  req_vec_t     hand_onehot;

  /* verilator lint_off UNUSEDSIGNAL */
  // The bound checker and cover module read these
  wb_vec_t      wb_free;
  wb_vec_t      wb_onehot;
  wb_vec_t      wb_dat_hit;
  l2_mshr_idx_t dat_idx;
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Allocation
  // ===========================================================================

  req_vec_t     alloc_onehot;
  logic         alloc_take;
  logic         alloc_block;
  wb_idx_t      alloc_block_idx;
  logic         wb_same_cycle;

  bft_fp_arb #(
    .Num (L2MshrEntries)
  ) u_alloc_pick (
    .req_i (req_free),
    .gnt_o (alloc_onehot)
  );

  assign l2m_l2p_alloc_ready_o = init_done_i && (req_free != '0);
  assign alloc_take            = l2p_l2m_alloc_valid_i && l2m_l2p_alloc_ready_o;

  // A request must not overtake an unsent Put of its own line on REQ, or the
  // home would see a request from the owner. The entry waits for that Put.
  assign wb_same_cycle   = wb_take && (l2p_l2m_wb_i.line == l2p_l2m_alloc_i.line);
  assign alloc_block     = wb_same_cycle || (wb_alloc_hit != '0);
  assign alloc_block_idx = wb_same_cycle ? wb_idx : wb_encode(wb_alloc_hit);

  // ===========================================================================
  // Writeback buffer
  // ===========================================================================

  bft_l2_mshr_wb u_wb (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .init_done_i          (init_done_i),
    .l2p_l2m_wb_valid_i   (l2p_l2m_wb_valid_i),
    .l2m_l2p_wb_ready_o   (l2m_l2p_wb_ready_o),
    .l2p_l2m_wb_i         (l2p_l2m_wb_i),
    .l2p_l2m_match_line_i (l2p_l2m_match_line_i),
    .snp_l2m_look_valid_i (snp_l2m_look_valid_i),
    .snp_l2m_look_line_i  (snp_l2m_look_line_i),
    .dat_line_i           (dat_hdr.addr),
    .alloc_line_i         (l2p_l2m_alloc_i.line),
    .load_wb_i            (load_wb),
    .put_second_i         (put_second),
    .dat_take_i           (dat_take),
    .dat_is_putack_i      (dat_is_putack),
    .wb_free_o            (wb_free),
    .wb_onehot_o          (wb_onehot),
    .wb_idx_o             (wb_idx),
    .wb_take_o            (wb_take),
    .wb_match_o           (wb_match),
    .wb_look_o            (wb_look),
    .wb_dat_hit_o         (wb_dat_hit),
    .wb_alloc_hit_o       (wb_alloc_hit),
    .wb_phase_o           (wb_phase_q),
    .wb_line_o            (wb_line_q),
    .wb_dirty_o           (wb_dirty_q),
    .look_read_o          (look_read),
    .wb_read_data_o       (wb_read_data),
    .put_stage_valid_o    (put_stage_valid_q),
    .put_stage_beat_o     (put_stage_beat_q),
    .put_stage_idx_o      (put_stage_idx_q),
    .put_stage_dirty_o    (put_stage_dirty),
    .put_beat_o           (put_beat)
  );

  // ===========================================================================
  // REQ, CompAck and Nack report registers
  // ===========================================================================

  bft_l2_mshr_msg u_msg (
    .clk_i                   (clk_i),
    .rst_ni                  (rst_ni),
    .core_id_i               (core_id_i),
    .tx_state_i              (tx_state_i),
    .l2m_fab_req_valid_o     (l2m_fab_req_valid_o),
    .fab_l2m_req_ready_i     (fab_l2m_req_ready_i),
    .l2m_fab_req_o           (l2m_fab_req_o),
    .l2m_snp_compack_valid_o (l2m_snp_compack_valid_o),
    .snp_l2m_compack_ready_i (snp_l2m_compack_ready_i),
    .l2m_snp_compack_o       (l2m_snp_compack_o),
    .l2m_cru_nack_valid_o    (l2m_cru_nack_valid_o),
    .cru_l2m_nack_ready_i    (cru_l2m_nack_ready_i),
    .l2m_cru_nack_o          (l2m_cru_nack_o),
    .req_send_i              (req_send),
    .req_ack_i               (req_ack),
    .req_cru_i               (req_cru),
    .req_entry_i             (req_entry_q),
    .req_nacker_i            (req_nacker_q),
    .wb_line_i               (wb_line_q),
    .look_read_i             (look_read),
    .put_stage_valid_i       (put_stage_valid_q),
    .put_stage_beat_i        (put_stage_beat_q),
    .put_stage_idx_i         (put_stage_idx_q),
    .put_stage_dirty_i       (put_stage_dirty),
    .put_beat_i              (put_beat),
    .load_req_o              (load_req),
    .load_wb_o               (load_wb),
    .put_second_o            (put_second),
    .send_onehot_o           (send_onehot),
    .load_ack_o              (load_ack),
    .ack_onehot_o            (ack_onehot),
    .ack_out_take_o          (ack_out_take),
    .ack_out_idx_o           (ack_out_idx_q),
    .load_cru_o              (load_cru),
    .cru_onehot_o            (cru_onehot),
    .cru_out_valid_o         (cru_out_valid_q),
    .cru_out_idx_o           (cru_out_idx_q)
  );

  // ===========================================================================
  // DAT intake, fill buffer and hand-off
  // ===========================================================================

  bft_l2_mshr_dat u_dat (
    .clk_i                    (clk_i),
    .rst_ni                   (rst_ni),
    .init_done_i              (init_done_i),
    .fab_l2m_dat_valid_i      (fab_l2m_dat_valid_i),
    .l2m_fab_dat_ready_o      (l2m_fab_dat_ready_o),
    .fab_l2m_dat_i            (fab_l2m_dat_i),
    .l2m_l2p_fill_valid_o     (l2m_l2p_fill_valid_o),
    .l2p_l2m_fill_ready_i     (l2p_l2m_fill_ready_i),
    .l2m_l2p_fill_o           (l2m_l2p_fill_o),
    .l2m_l1m_answered_valid_o (l2m_l1m_answered_valid_o),
    .l2m_l1m_answered_o       (l2m_l1m_answered_o),
    .l2m_l1m_answered_grant_o (l2m_l1m_answered_grant_o),
    .req_dat_hit_i            (req_dat_hit),
    .req_full_i               (req_full),
    .req_entry_i              (req_entry_q),
    .req_kind_i               (req_kind_q),
    .req_state_i              (req_state_q),
    .dat_take_o               (dat_take),
    .dat_is_data_o            (dat_is_data),
    .dat_is_grant_o           (dat_is_grant),
    .dat_is_nack_o            (dat_is_nack),
    .dat_is_putack_o          (dat_is_putack),
    .dat_first_o              (dat_first),
    .dat_last_o               (dat_last),
    .dat_idx_o                (dat_idx),
    .buffer_read_o            (buffer_read),
    .hand_onehot_o            (hand_onehot)
  );

  // ===========================================================================
  // Request entries
  // ===========================================================================

  for (genvar i = 0; i < L2MshrEntries; i++) begin : g_req
    logic       alloc_here;
    logic       send_here;
    logic       dat_here;
    logic       nack_here;
    logic       last_here;
    logic       hand_here;
    logic       done_here;
    logic       ack_here;
    logic       ack_gone;
    logic       cru_busy;
    logic       block_end;
    logic       phase_en;
    req_phase_e phase_d;

    assign alloc_here = alloc_take && alloc_onehot[i];
    assign send_here  = load_req && send_onehot[i];
    assign dat_here   = dat_first && req_dat_hit[i];
    assign last_here  = dat_last && req_dat_hit[i];

    // Only Nacks of the running transaction reach the conflict resolution
    // unit. The entry's own fields decide, which keeps the DAT match off the
    // index encode.
    assign nack_here  = dat_here && dat_is_nack && (req_entry_q[i].origin == OriginL1)
                        && req_tx_current[i] && tx_active;
    assign hand_here  = buffer_read && hand_onehot[i];
    assign done_here  = l2p_l2m_fill_done_valid_i && (l2p_l2m_fill_done_i == l2_mshr_idx_t'(i))
                        && (req_phase_q[i] == ReqFill);
    assign ack_here   = load_ack && ack_onehot[i];
    assign ack_gone   = ack_out_take && (ack_out_idx_q == l2_mshr_idx_t'(i));

    // A Nacked entry keeps its line until the conflict resolution unit has
    // taken the Nack, so the retry cannot be stamped with the old level
    assign cru_busy = req_cru_q[i] || (cru_out_valid_q && (cru_out_idx_q == l2_mshr_idx_t'(i)));

    // Phase sequence
    always_comb begin
      phase_en = 1'b1;
      phase_d  = req_phase_q[i];
      if (alloc_here) begin
        phase_d = ReqSend;
      end else if (send_here) begin
        phase_d = ReqWait;
      end else if (last_here) begin
        phase_d = ReqFull;
      end else if (dat_here) begin
        phase_d = ReqRecv;
      end else if (hand_here) begin
        phase_d = ReqFill;
      end else if (done_here) begin
        phase_d = (req_kind_q[i] == L2FillNack) ? ReqDone : ReqAck;
      end else if (ack_here) begin
        phase_d = ReqAckOut;
      end else if (ack_gone) begin
        phase_d = ReqFree;
      end else if ((req_phase_q[i] == ReqDone) && !cru_busy) begin
        phase_d = ReqFree;
      end else begin
        phase_en = 1'b0;
      end
    end

    // The block ends once the Put has left, before its entry can be reused
    assign block_end = req_block_q[i] && (wb_phase_q[req_block_idx_q[i]] != WbSend);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        req_phase_q[i]   <= ReqFree;
        req_cru_q[i]     <= 1'b0;
        req_handoff_q[i] <= 1'b0;
        req_current_q[i] <= 1'b0;
        req_ended_q[i]   <= 1'b0;
        req_block_q[i]   <= 1'b0;
        req_reserve_q[i] <= 1'b0;
        req_entry_q[i]     <= '0;
        req_block_idx_q[i] <= '0;
        req_kind_q[i]      <= L2FillData;
        req_state_q[i]     <= MesiI;
      end else begin
        if (phase_en) begin
          req_phase_q[i] <= phase_d;
        end
        if (alloc_here || done_here) begin
          req_reserve_q[i] <= alloc_here && l2p_l2m_alloc_i.reserve;
        end
        if (nack_here || (load_cru && cru_onehot[i])) begin
          req_cru_q[i] <= dat_here;
        end
        if (nack_here || done_here) begin
          req_handoff_q[i] <= dat_here;
        end
        if (alloc_here || block_end) begin
          req_block_q[i] <= alloc_here && alloc_block;
        end
        if (alloc_here || epoch_change) begin
          req_current_q[i] <= alloc_here && (l2p_l2m_alloc_i.epoch == tx_state_i.epoch);
          req_ended_q[i]   <= alloc_here ? l2p_l2m_alloc_i.tx
                                           && (l2p_l2m_alloc_i.epoch == epoch_ended)
                                         : req_current_q[i] && req_entry_q[i].tx;
        end

        // Request fields
        if (alloc_here) begin
          req_entry_q[i].line   <= l2p_l2m_alloc_i.line;
          req_entry_q[i].req    <= l2p_l2m_alloc_i.req;
          req_entry_q[i].tx     <= l2p_l2m_alloc_i.tx;
          req_entry_q[i].epoch  <= l2p_l2m_alloc_i.epoch;
          req_entry_q[i].origin <= l2p_l2m_alloc_i.origin;
          req_entry_q[i].l1_idx <= l2p_l2m_alloc_i.l1_idx;
          req_entry_q[i].claim  <= l2p_l2m_alloc_i.claim;
          req_block_idx_q[i]    <= alloc_block_idx;
        end
        if (dat_here) begin
          if (dat_is_data) begin
            req_kind_q[i]  <= L2FillData;
            req_state_q[i] <= dat_hdr.state;
          end else if (dat_is_grant) begin
            req_kind_q[i]  <= L2FillGrant;
            req_state_q[i] <= MesiM;
          end else begin
            req_kind_q[i]  <= L2FillNack;
            req_state_q[i] <= MesiI;
          end
        end
      end
    end

    // Nacker of the request
    always_ff @(posedge clk_i) begin
      if (dat_here) begin
        req_nacker_q[i].core_id <= dat_hdr.core_id;
        req_nacker_q[i].level   <= dat_hdr.level;
      end
    end
  end

  // ===========================================================================
  // Line match, snoop look-up and status
  // ===========================================================================

  logic [1:0] look_req;

  // ---------------------------------------------------------------------------
  // Writeback entries free and not reserved
  // ---------------------------------------------------------------------------

  // A request whose fill may need a writeback entry holds one from its
  // allocation until its fill is done, so no fill waits for a PutAck
  logic [$clog2(WbEntries+1)-1:0]     wb_free_count;
  logic [$clog2(L2MshrEntries+1)-1:0] reserve_count;

  always_comb begin
    wb_free_count = '0;
    reserve_count = '0;
    for (int k = 0; k < WbEntries; k++) begin
      wb_free_count += $bits(wb_free_count)'(wb_free[k]);
    end
    for (int i = 0; i < L2MshrEntries; i++) begin
      reserve_count += $bits(reserve_count)'(req_reserve_q[i]);
    end
  end

  always_comb begin
    l2m_l2p_match_o.mshr_hit = (req_match != '0);
    l2m_l2p_match_o.wb_hit   = (wb_match != '0);
    l2m_l2p_match_o.wb_spare = $bits(reserve_count)'(wb_free_count) > reserve_count;

    look_req = '0;
    for (int i = 0; i < L2MshrEntries; i++) begin
      look_req |= {2{req_look[i]}} & req_entry_q[i].req;
    end

    l2m_snp_look_o          = '0;
    l2m_snp_look_o.mshr_hit = (req_look != '0);
    l2m_snp_look_o.mshr_req = req_kind_e'(look_req);
    l2m_snp_look_o.wb_hit   = (wb_look != '0);
    for (int k = 0; k < WbEntries; k++) begin
      l2m_snp_look_o.wb_dirty |= wb_look[k] && wb_dirty_q[k];
    end

    // Line data of a look-up one cycle later
    l2m_snp_look_o.wb_data = wb_read_data;
  end

  // Fills waiting to enter the L2, queued or held for the pipeline, with the
  // line of every entry for the pipeline's set compare
  always_comb begin
    for (int i = 0; i < L2MshrEntries; i++) begin
      l2m_l2p_fill_wait_o[i] = (req_phase_q[i] == ReqFull) || (req_phase_q[i] == ReqFill);
      l2m_l2p_fill_line_o[i] = req_entry_q[i].line;
    end
  end

  // The L1 MSHRs show a Nack only after the pipeline has passed it on, which
  // can be long after the conflict resolution unit took it. Hold the stall
  // from DAT intake until that hand-off so a level cannot rise in between.
  assign l2m_cru_nack_pending_o = tx_active && (req_handoff != '0);

  assign l2m_ac_tx_pending_o = tx_active && (req_tx_current != '0);

  // Transactional requests of the last ended epoch still waiting for their
  // answer, ownership requests included
  assign l2m_ac_fills_pending_o = (req_tx_ended != '0);

  // ===========================================================================
  // Unused fields
  // ===========================================================================

  logic unused_fields;

  assign unused_fields = ^{dat_hdr.msg, dat_hdr.tx, dat_hdr.beat};

endmodule
