// =============================================================================
// bft_l2_cov.sv : snoop handler and L2 update cover points
// =============================================================================

module bft_l2_cov
  import bft_pkg::*;
  import bft_cover_pkg::*;
(
  input  logic  clk_i,
  input  logic  rst_ni,
  input  logic  look_valid,
  input  logic  [1:0] look_kind,
  input  mesi_e look_state,
  input  logic  look_read_set,
  input  logic  look_write_set,
  input  logic  [RaceSr5:RaceDr1] race_hit,
  input  logic  upgrade_grant_kept,
  input  logic  forward_putm,
  input  logic  forward_pute,
  input  logic  snoop_held
);

  localparam logic [1:0] KindEvict = 2'd3;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (look_valid && (look_kind != KindEvict)) begin
        cover_groups::snoop.sample(snoop_msg_e'(look_kind), look_state, look_read_set,
                                   look_write_set);
      end
      if (upgrade_grant_kept) begin
        cover_groups::events.sample(EventUpgradeGrantKept);
      end
      if (forward_putm) begin
        cover_groups::events.sample(EventForwardPutM);
      end
      if (forward_pute) begin
        cover_groups::events.sample(EventForwardPutE);
      end
      if (snoop_held) begin
        cover_groups::events.sample(EventSnoopHeld);
      end
      for (int race = RaceDr1; race <= RaceSr5; race++) begin
        if (race_hit[race]) begin
          cover_groups::race.sample(race_e'(race));
        end
      end
    end
  end

endmodule

// Snoop against the L1 line; DR-1, DR-2, DR-6, SR-3, a forward answered from
// the writeback buffer and SNP held for an answer slot
bind bft_snoop bft_l2_cov u_bft_snoop_cov (
  .clk_i          (clk_i),
  .rst_ni         (rst_ni),
  .look_valid     (l1_snp_look_valid_i),
  .look_kind      (req_q[l1_snp_look_i.tag].kind),
  .look_state     (l1_snp_look_i.hit ? l1_snp_look_i.state : bft_pkg::MesiI),
  .look_read_set  (l1_snp_look_i.read_set),
  .look_write_set (l1_snp_look_i.write_set),
  .race_hit       ({
    // SR-5, SR-4, SR-3
    1'b0,
    1'b0,
    (valid_q & ~issued_q & busy_line & ~is_evict) != '0,
    // SR-2, SR-1, DR-10, DR-8, DR-7
    4'b0,
    1'b0,
    // DR-6
    l2p_snp_look_valid_i && l2m_snp_look_i.mshr_hit && (l2m_snp_look_i.mshr_req == bft_pkg::ReqUpgrade)
        && (req_q[l2p_snp_look_i.idx].kind == KindInv),
    // DR-5, DR-4, DR-3
    3'b0,
    // DR-2
    (l2p_snp_look_valid_i && l2p_snp_look_i.hit && l2p_snp_look_i.hint
        && l1_done_q[l2p_snp_look_i.idx] && !l1_hit_q[l2p_snp_look_i.idx])
        || (l1_snp_look_valid_i && !l1_snp_look_i.hit && l2_done_q[l1_snp_look_i.tag]
            && l2_q[l1_snp_look_i.tag].hit && l2_q[l1_snp_look_i.tag].hint),
    // DR-1
    snp_cru_decide_valid_o && cru_snp_decide_ready_i && cru_snp_decide_i.abort_self
        && l1_modified_q[cru_idx] && !l1_write_q[cru_idx]
  }),
  .upgrade_grant_kept (1'b0),
  .forward_putm   (l2p_snp_look_valid_i && l2m_snp_look_i.wb_hit && !l2p_snp_look_i.hit
                   && l2m_snp_look_i.wb_dirty && (req_q[l2p_snp_look_i.idx].kind != KindInv)),
  .forward_pute   (l2p_snp_look_valid_i && l2m_snp_look_i.wb_hit && !l2p_snp_look_i.hit
                   && !l2m_snp_look_i.wb_dirty && (req_q[l2p_snp_look_i.idx].kind != KindInv)),
  .snoop_held     (fab_snp_valid_i && !snp_fab_ready_o && (slot_busy_q == '1))
);

// Answer order on RSP; DR-10 and SR-5
bind bft_snoop_rsp bft_l2_cov u_bft_snoop_rsp_cov (
  .clk_i          (clk_i),
  .rst_ni         (rst_ni),
  .look_valid     (1'b0),
  .look_kind      (2'd0),
  .look_state     (bft_pkg::MesiI),
  .look_read_set  (1'b0),
  .look_write_set (1'b0),
  .race_hit       ({
    // SR-5
    choice_new && ((choice[SnpEntries-1:0] & urgent_i & waiting_data) != '0)
        && ((data_ready & ~urgent_i) != '0),
    // SR-4 to DR-10
    4'b0,
    choice_new && ((choice[SnpEntries-1:0] & nack_i) != '0) && (data_ready != '0),
    // DR-8 to DR-1
    8'b0
  }),
  .upgrade_grant_kept (1'b0),
  .forward_putm   (1'b0),
  .forward_pute   (1'b0),
  .snoop_held     (1'b0)
);

// L2 update stage; DR-5, SR-2 and a Grant to an Upgrade of a kept line
bind bft_l2_pipe bft_l2_cov u_bft_l2_pipe_cov (
  .clk_i          (clk_i),
  .rst_ni         (rst_ni),
  .look_valid     (1'b0),
  .look_kind      (2'd0),
  .look_state     (bft_pkg::MesiI),
  .look_read_set  (1'b0),
  .look_write_set (1'b0),
  .race_hit       ({
    // SR-5 to SR-3
    3'b0,
    // SR-2
    p2_valid_q && (p2_op_q == bft_l2_pkg::OpFill) && (l2m_l2p_fill_i.kind == bft_pkg::L2FillNack)
        && p2_hit_q && p2_entries_q[p2_way_q].kept,
    // SR-1 to DR-6
    5'b0,
    // DR-5
    p2_valid_q && (p2_op_q == bft_l2_pkg::OpVictim) && l1_l2_victim_i.read_set
        && !(tx_state_i.active && (l1_l2_victim_i.epoch == tx_state_i.epoch)),
    // DR-4 to DR-1
    4'b0
  }),
  .upgrade_grant_kept (p2_valid_q && (p2_op_q == bft_l2_pkg::OpFill)
                       && (l2m_l2p_fill_i.kind == bft_pkg::L2FillGrant) && p2_hit_q
                       && p2_entries_q[p2_way_q].kept),
  .forward_putm   (1'b0),
  .forward_pute   (1'b0),
  .snoop_held     (1'b0)
);
