// =============================================================================
// bft_snoop_rsp.sv : RSP answer order and CompAck merge
// =============================================================================

module bft_snoop_rsp
  import bft_pkg::*;
  import bft_l2_pkg::*;
(
  input  logic                                       clk_i,
  input  logic                                       rst_ni,
  input  core_id_t                                   core_id_i,

  // Answers ready in the snoop entries
  input  logic [SnpEntries-1:0]                      answer_i,
  input  logic [SnpEntries-1:0]                      answer_data_i,
  input  logic [SnpEntries-1:0]                      urgent_i,
  input  logic                                       urgent_soon_i,
  input  logic [SnpEntries-1:0]                      nack_i,
  input  level_t [SnpEntries-1:0]                    nack_level_i,
  input  logic [SnpEntries-1:0]                      dirty_i,
  input  line_addr_t [SnpEntries-1:0]                line_i,
  input  snp_slot_t [SnpEntries-1:0]                 slot_i,
  input  beat_t [SnpDataSlots-1:0][BeatsPerLine-1:0] slot_data_i,
  output logic [SnpEntries-1:0]                      send_o,
  output snp_idx_t                                   choice_idx_o,
  output logic                                       choice_compack_o,

  // CompAck from the L2 MSHRs
  input  logic                                       l2m_snp_compack_valid_i,
  output logic                                       snp_l2m_compack_ready_o,
  input  line_addr_t                                 l2m_snp_compack_i,

  // Fabric RSP
  output logic                                       snp_fab_rsp_valid_o,
  input  logic                                       fab_snp_rsp_ready_i,
  output fab_flit_t                                  snp_fab_rsp_o
);

  localparam int unsigned RspSources = SnpEntries + 1;

  snp_idx_t choice_idx;
  logic     choice_compack;

  // ===========================================================================
  // Choice: conflicting answers first at each message boundary, then dataless
  // answers, then the other data answers
  // ===========================================================================

  logic [RspSources-1:0] dataless_ready;
  logic [RspSources-1:0] dataless_pick;
  logic [SnpEntries-1:0] data_ready;
  logic [SnpEntries-1:0] urgent_ready;
  logic [SnpEntries-1:0] pick_urgent;
  logic [SnpEntries-1:0] data_pick_plain;
  logic                  second_q;
  logic                  hold_q;
  logic [RspSources-1:0] held_q;
  logic [RspSources-1:0] choice;
  logic                  rsp_fire;
  logic                  sent_last;

  always_comb begin
    for (int entry = 0; entry < SnpEntries; entry++) begin
      dataless_ready[entry] = answer_i[entry] && !answer_data_i[entry];
      data_ready[entry]     = answer_i[entry] && answer_data_i[entry];
    end
    dataless_ready[SnpEntries] = l2m_snp_compack_valid_i;
    urgent_ready               = answer_i & urgent_i;
  end

  bft_rr_arb #(
    .Num (RspSources)
  ) u_dataless_arb (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .req_i     (dataless_ready),
    .advance_i (sent_last),
    .gnt_o     (dataless_pick)
  );

  bft_fp_arb #(
    .Num (SnpEntries)
  ) u_urgent_arb (
    .req_i (urgent_ready),
    .gnt_o (pick_urgent)
  );

  bft_rr_arb #(
    .Num (SnpEntries)
  ) u_data_arb (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .req_i     (data_ready),
    .advance_i (sent_last),
    .gnt_o     (data_pick_plain)
  );

  // No other data answer starts in the cycle before a conflicting answer is
  // due, because its second beat would hold that answer back a cycle
  always_comb begin
    if (hold_q || second_q) begin
      choice = held_q;
    end else if (urgent_ready != '0) begin
      choice = {1'b0, pick_urgent};
    end else if (dataless_pick != '0) begin
      choice = dataless_pick;
    end else if (!urgent_soon_i) begin
      choice = {1'b0, data_pick_plain};
    end else begin
      choice = '0;
    end
  end

  always_comb begin
    choice_idx = '0;
    for (int entry = SnpEntries - 1; entry >= 0; entry--) begin
      if (choice[entry]) begin
        choice_idx = snp_idx_t'(entry);
      end
    end
    choice_compack = choice[SnpEntries];
  end

  always_comb begin
    snp_fab_rsp_o              = '0;
    snp_fab_rsp_o.hdr.core_id  = core_id_i;
    snp_fab_rsp_o.hdr.beat     = second_q;
    if (choice_compack) begin
      snp_fab_rsp_o.hdr.msg  = MsgCompAck;
      snp_fab_rsp_o.hdr.addr = l2m_snp_compack_i;
    end else begin
      snp_fab_rsp_o.hdr.addr = line_i[choice_idx];
      if (nack_i[choice_idx]) begin
        snp_fab_rsp_o.hdr.msg   = MsgNack;
        snp_fab_rsp_o.hdr.level = nack_level_i[choice_idx];
      end else if (answer_data_i[choice_idx]) begin
        snp_fab_rsp_o.hdr.msg   = MsgAckData;
        snp_fab_rsp_o.hdr.state = dirty_i[choice_idx] ? MesiM : MesiE;
        snp_fab_rsp_o.data      = slot_data_i[slot_i[choice_idx]][second_q];
      end else begin
        snp_fab_rsp_o.hdr.msg = MsgAck;
      end
    end
  end

  assign snp_fab_rsp_valid_o     = choice != '0;
  assign rsp_fire                = snp_fab_rsp_valid_o && fab_snp_rsp_ready_i;
  assign snp_l2m_compack_ready_o = choice_compack && fab_snp_rsp_ready_i;
  assign sent_last               = rsp_fire && (second_q || choice_compack
                                               || !answer_data_i[choice_idx]);
  assign send_o                  = sent_last ? choice[SnpEntries-1:0] : '0;
  assign choice_idx_o            = choice_idx;
  assign choice_compack_o        = choice_compack;

  // Hold the offered message until it is taken, and keep a data answer's two
  // beats back to back
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      second_q <= 1'b0;
      hold_q   <= 1'b0;
      held_q   <= '0;
    end else begin
      hold_q <= snp_fab_rsp_valid_o && !fab_snp_rsp_ready_i;
      held_q <= choice;
      if (rsp_fire) begin
        second_q <= !sent_last;
      end
    end
  end

endmodule
