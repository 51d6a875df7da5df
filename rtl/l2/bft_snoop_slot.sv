// =============================================================================
// bft_snoop_slot.sv : snoop answer slots and writeback look-up
// =============================================================================

module bft_snoop_slot
  import bft_pkg::*;
  import bft_l2_pkg::*;
(
  input  logic                                       clk_i,
  input  logic                                       rst_ni,

  // Entry state
  input  logic                                       snp_take,
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the kind of a new entry is needed here
  input  snp_req_t                                   new_req,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic [SnpEntries-1:0]                      finish,
  /* verilator lint_off UNUSEDSIGNAL */
  // The requester fields go to the decision
  input  snp_req_t [SnpEntries-1:0]                  req_q,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic [SnpEntries-1:0]                      dirty_q,
  input  logic                                       beat_next_q,
  output snp_slot_t                                  new_slot_idx,
  output logic [SnpDataSlots-1:0]                    slot_busy_q,
  output beat_t [SnpDataSlots-1:0][BeatsPerLine-1:0] slot_data_q,
  output beat_t [SnpDataSlots-1:0][BeatsPerLine-1:0] slot_data_next,
  output beat_t [BeatsPerLine-1:0]                   evict_data_q,
  output snp_idx_t                                   beat_idx_q,

  // L2 results and data
  input  logic                                       l2p_snp_look_valid_i,
  /* verilator lint_off UNUSEDSIGNAL */
  // The L2 state is kept in the entry
  input  snp_look_t                                  l2p_snp_look_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic [1:0]                                 l2p_snp_beat_valid_i,
  input  snp_beat_t [1:0]                            l2p_snp_beat_i,

  // L2 MSHR look-up
  output logic                                       snp_l2m_look_valid_o,
  output line_addr_t                                 snp_l2m_look_line_o,
  /* verilator lint_off UNUSEDSIGNAL */
  // The MSHR fields are kept in the entry
  input  l2m_look_rsp_t                              l2m_snp_look_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // L1 act data
  input  logic                                       l1_snp_act_valid_i,
  input  probe_act_rsp_t                             l1_snp_act_i,
  input  beat_t                                      l1_snp_act_beat_i
);

  // ===========================================================================
  // Answer slots
  // ===========================================================================

  logic [SnpDataSlots-1:0] new_slot;
  logic [SnpDataSlots-1:0] slot_take;
  logic [SnpDataSlots-1:0] slot_free;
  snp_slot_t               look_slot;
  snp_slot_t               act_slot;
  snp_slot_t               beat_slot;
  logic                    new_forward;
  logic                    act_forward;
  logic                    act_evict;
  logic                    beat_forward;
  logic                    beat_evict;
  logic                    look_wb_q;
  snp_slot_t               look_wb_slot_q;

  bft_fp_arb #(
    .Num (SnpDataSlots)
  ) u_slot_arb (
    .req_i (~slot_busy_q),
    .gnt_o (new_slot)
  );

  always_comb begin
    new_slot_idx = '0;
    for (int slot = SnpDataSlots - 1; slot >= 0; slot--) begin
      if (new_slot[slot]) begin
        new_slot_idx = snp_slot_t'(slot);
      end
    end
  end

  // The writeback line data comes back one cycle later and only for forwards
  assign snp_l2m_look_line_o  = req_q[l2p_snp_look_i.idx].line;
  assign snp_l2m_look_valid_o = l2p_snp_look_valid_i
                             && (req_q[l2p_snp_look_i.idx].kind inside {KindFwdGetS, KindFwdGetX});

  assign look_slot = req_q[l2p_snp_look_i.idx].slot;
  assign act_slot  = req_q[l1_snp_act_i.tag].slot;
  assign beat_slot = req_q[beat_idx_q].slot;

  // Only forwards take a slot
  assign new_forward  = snp_take && (new_req.kind inside {KindFwdGetS, KindFwdGetX});
  assign act_forward  = req_q[l1_snp_act_i.tag].kind inside {KindFwdGetS, KindFwdGetX};
  assign act_evict    = req_q[l1_snp_act_i.tag].kind == KindEvict;
  assign beat_forward = req_q[beat_idx_q].kind inside {KindFwdGetS, KindFwdGetX};
  assign beat_evict   = req_q[beat_idx_q].kind == KindEvict;

  always_comb begin
    slot_take = new_forward ? new_slot : '0;
    slot_free = '0;
    for (int entry = 0; entry < SnpEntries; entry++) begin
      if (finish[entry] && (req_q[entry].kind inside {KindFwdGetS, KindFwdGetX})) begin
        slot_free[req_q[entry].slot] = 1'b1;
      end
    end
  end

  // The tag of a dirty L1 answer is kept for its second beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_busy_q    <= '0;
      look_wb_q      <= 1'b0;
      look_wb_slot_q <= '0;
      beat_idx_q     <= '0;
    end else begin
      slot_busy_q <= (slot_busy_q & ~slot_free) | slot_take;
      look_wb_q   <= snp_l2m_look_valid_o && l2m_snp_look_i.wb_hit && !l2p_snp_look_i.hit;
      if (snp_l2m_look_valid_o) begin
        look_wb_slot_q <= look_slot;
      end
      if (l1_snp_act_valid_i && l1_snp_act_i.dirty) begin
        beat_idx_q <= l1_snp_act_i.tag;
      end
    end
  end

  // Slot writes, later sources first: the L1 data replaces the L2 copy when
  // the L1 held the line modified
  logic [SnpDataSlots-1:0][BeatsPerLine-1:0] slot_write;
  beat_t [SnpDataSlots-1:0][BeatsPerLine-1:0] slot_write_data;

  always_comb begin
    for (int slot = 0; slot < SnpDataSlots; slot++) begin
      for (int beat = 0; beat < BeatsPerLine; beat++) begin
        slot_write[slot][beat]      = 1'b0;
        slot_write_data[slot][beat] = slot_data_q[slot][beat];
      end
    end
    if (l2p_snp_beat_valid_i[0] && !dirty_q[l2p_snp_beat_i[0].idx]) begin
      slot_write[req_q[l2p_snp_beat_i[0].idx].slot][0]      = 1'b1;
      slot_write_data[req_q[l2p_snp_beat_i[0].idx].slot][0] = l2p_snp_beat_i[0].data;
    end
    if (l2p_snp_beat_valid_i[1] && !dirty_q[l2p_snp_beat_i[1].idx]) begin
      slot_write[req_q[l2p_snp_beat_i[1].idx].slot][1]      = 1'b1;
      slot_write_data[req_q[l2p_snp_beat_i[1].idx].slot][1] = l2p_snp_beat_i[1].data;
    end
    if (look_wb_q) begin
      slot_write[look_wb_slot_q][0]      = 1'b1;
      slot_write[look_wb_slot_q][1]      = 1'b1;
      slot_write_data[look_wb_slot_q][0] = l2m_snp_look_i.wb_data[BeatWidth-1:0];
      slot_write_data[look_wb_slot_q][1] = l2m_snp_look_i.wb_data[LineWidth-1:BeatWidth];
    end
    if (l1_snp_act_valid_i && l1_snp_act_i.dirty && act_forward) begin
      slot_write[act_slot][0]      = 1'b1;
      slot_write_data[act_slot][0] = l1_snp_act_i.data;
    end
    if (beat_next_q && beat_forward) begin
      slot_write[beat_slot][1]      = 1'b1;
      slot_write_data[beat_slot][1] = l1_snp_act_beat_i;
    end
  end

  // RSP loads its output register from the slot contents of the next cycle
  assign slot_data_next = slot_write_data;

  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < SnpDataSlots; slot++) begin
      for (int beat = 0; beat < BeatsPerLine; beat++) begin
        if (slot_write[slot][beat]) begin
          slot_data_q[slot][beat] <= slot_write_data[slot][beat];
        end
      end
    end
  end

  // ===========================================================================
  // Eviction buffer
  // ===========================================================================

  // The L1 data of an eviction goes only to its L2 update pass, never to RSP.
  // The entry table lets one eviction in at a time, so one line is enough.
  always_ff @(posedge clk_i) begin
    if (l1_snp_act_valid_i && l1_snp_act_i.dirty && act_evict) begin
      evict_data_q[0] <= l1_snp_act_i.data;
    end
    if (beat_next_q && beat_evict) begin
      evict_data_q[1] <= l1_snp_act_beat_i;
    end
  end

endmodule
