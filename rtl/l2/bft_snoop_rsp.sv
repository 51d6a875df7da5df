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

  // Answers waiting in the snoop entries, and answers raised in this cycle
  input  logic [SnpEntries-1:0]                      answer_i,
  input  logic [SnpEntries-1:0]                      answer_data_i,
  input  logic [SnpEntries-1:0]                      raise_i,
  input  logic [SnpEntries-1:0]                      raise_data_i,
  input  logic [SnpEntries-1:0]                      urgent_i,
  input  logic                                       urgent_soon_i,
  input  logic [SnpEntries-1:0]                      nack_now_i,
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

  localparam int unsigned RspSources    = SnpEntries + 1;
  localparam int unsigned CompAckSource = SnpEntries;

  // ===========================================================================
  // Output register
  // ===========================================================================

  // RSP is driven from flops only. The next message is picked a cycle ahead
  // from the answers that will be waiting in the next cycle, which include
  // those raised now, so an answer leaves in the cycle after it is raised.

  logic                  rsp_valid_q;
  fab_flit_t             rsp_q;
  logic [RspSources-1:0] offer_q;
  logic                  open_q;
  logic                  rsp_fire;
  logic                  rsp_load;
  logic                  rsp_last;

  assign rsp_fire = rsp_valid_q && fab_snp_rsp_ready_i;
  assign rsp_load = !rsp_valid_q || fab_snp_rsp_ready_i;
  assign rsp_last = rsp_fire && !open_q;

  // ===========================================================================
  // Choice: conflicting answers first at each message boundary, then dataless
  // answers, then the other data answers
  // ===========================================================================

  logic [SnpEntries-1:0] waiting;
  logic [SnpEntries-1:0] waiting_data;
  logic [RspSources-1:0] dataless_ready;
  logic [RspSources-1:0] dataless_pick;
  logic [SnpEntries-1:0] data_ready;
  logic [SnpEntries-1:0] urgent_waiting;
  logic [SnpEntries-1:0] urgent_below;
  logic [SnpEntries-1:0] pick_urgent;
  logic [SnpEntries-1:0] data_pick_plain;
  logic [RspSources-1:0] choice_early;
  logic [RspSources-1:0] choice;
  logic                  nack_first;
  logic                  choice_new;
  logic                  compack_offered;

  /* verilator lint_off UNUSEDSIGNAL */
  // The testbench and the cover points read the conflicting answers waiting
  logic [SnpEntries-1:0] urgent_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // The message on offer is still waiting in its source until it is taken
  assign compack_offered = rsp_valid_q && offer_q[CompAckSource];

  always_comb begin
    for (int entry = 0; entry < SnpEntries; entry++) begin
      waiting[entry]        = (answer_i[entry] && !(rsp_valid_q && offer_q[entry]))
                           || raise_i[entry];
      waiting_data[entry]   = raise_i[entry] ? raise_data_i[entry] : answer_data_i[entry];
      dataless_ready[entry] = waiting[entry] && !waiting_data[entry];
      data_ready[entry]     = waiting[entry] && waiting_data[entry];
    end
    dataless_ready[CompAckSource] = l2m_snp_compack_valid_i && !compack_offered;
    urgent_waiting                = waiting & urgent_i;
    urgent_ready                  = urgent_waiting | nack_now_i;
  end

  assign choice_new = rsp_load && !(rsp_valid_q && open_q);

  bft_rr_arb #(
    .Num (RspSources)
  ) u_dataless_arb (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .req_i     (dataless_ready),
    .advance_i (choice_new && ((choice & dataless_pick) != '0)),
    .gnt_o     (dataless_pick)
  );

  bft_fp_arb #(
    .Num (SnpEntries)
  ) u_urgent_arb (
    .req_i (urgent_waiting),
    .gnt_o (pick_urgent)
  );

  bft_rr_arb #(
    .Num (SnpEntries)
  ) u_data_arb (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .req_i     (data_ready),
    .advance_i (choice_new && ((choice[SnpEntries-1:0] & data_pick_plain) != '0)),
    .gnt_o     (data_pick_plain)
  );

  // No other data answer is loaded in the cycle before the L1 data of a
  // conflicting answer arrives, because its second beat would then keep that
  // answer from the boundary a cycle longer
  always_comb begin
    if (urgent_waiting != '0) begin
      choice_early = {1'b0, pick_urgent};
    end else if (dataless_pick != '0) begin
      choice_early = dataless_pick;
    end else if (!urgent_soon_i) begin
      choice_early = {1'b0, data_pick_plain};
    end else begin
      choice_early = '0;
    end
  end

  // A Nack decided in this cycle arrives late from the CRU, so it only
  // overrides the choice at the end. It goes first unless a conflicting answer
  // of a lower entry waits, which keeps the entry order.
  assign urgent_below = ~((pick_urgent - 1'b1) | pick_urgent);
  assign nack_first   = (nack_now_i & ~urgent_below) != '0;
  assign choice       = nack_first ? {1'b0, nack_now_i} : choice_early;

  // ===========================================================================
  // Next flit, one-hot select
  // ===========================================================================

  localparam int unsigned FlitWidth = $bits(fab_flit_t);

  fab_flit_t [RspSources-1:0] source_flit;
  logic [FlitWidth-1:0]       first_bits;
  fab_flit_t                  first_flit;
  fab_flit_t                  second_flit;
  beat_t                      second_beat;

  always_comb begin
    for (int entry = 0; entry < SnpEntries; entry++) begin
      source_flit[entry]              = '0;
      source_flit[entry].hdr.core_id  = core_id_i;
      source_flit[entry].hdr.addr     = line_i[entry];
      if (nack_i[entry]) begin
        source_flit[entry].hdr.msg   = MsgNack;
        source_flit[entry].hdr.level = nack_level_i[entry];
      end else if (waiting_data[entry]) begin
        source_flit[entry].hdr.msg   = MsgAckData;
        source_flit[entry].hdr.state = dirty_i[entry] ? MesiM : MesiE;
        source_flit[entry].data      = slot_data_i[slot_i[entry]][0];
      end else begin
        source_flit[entry].hdr.msg = MsgAck;
      end
    end
    source_flit[CompAckSource]             = '0;
    source_flit[CompAckSource].hdr.msg     = MsgCompAck;
    source_flit[CompAckSource].hdr.addr    = l2m_snp_compack_i;
    source_flit[CompAckSource].hdr.core_id = core_id_i;
  end

  // The choice is one-hot, so the sources are merged by AND-OR
  always_comb begin
    first_bits = '0;
    for (int source = 0; source < RspSources; source++) begin
      first_bits |= {FlitWidth{choice[source]}} & source_flit[source];
    end
    first_flit = fab_flit_t'(first_bits);
  end

  always_comb begin
    second_beat = '0;
    for (int entry = 0; entry < SnpEntries; entry++) begin
      second_beat |= {BeatWidth{offer_q[entry]}} & slot_data_i[slot_i[entry]][1];
    end
    second_flit          = rsp_q;
    second_flit.hdr.beat = 1'b1;
    second_flit.data     = second_beat;
  end

  // ===========================================================================
  // Registers
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_q       <= '0;
      offer_q     <= '0;
      open_q      <= 1'b0;
    end else if (rsp_load) begin
      if (rsp_valid_q && open_q) begin
        rsp_q  <= second_flit;
        open_q <= 1'b0;
      end else begin
        rsp_valid_q <= choice != '0;
        rsp_q       <= first_flit;
        offer_q     <= choice;
        open_q      <= (choice[SnpEntries-1:0] & waiting_data & ~nack_i) != '0;
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  always_comb begin
    choice_idx_o = '0;
    for (int entry = SnpEntries - 1; entry >= 0; entry--) begin
      if (offer_q[entry]) begin
        choice_idx_o = snp_idx_t'(entry);
      end
    end
  end

  assign choice_compack_o        = offer_q[CompAckSource];
  assign snp_fab_rsp_valid_o     = rsp_valid_q;
  assign snp_fab_rsp_o           = rsp_q;
  assign snp_l2m_compack_ready_o = rsp_fire && offer_q[CompAckSource];
  assign send_o                  = rsp_last ? offer_q[SnpEntries-1:0] : '0;

endmodule
