// =============================================================================
// bft_l2_update.sv : P2 decision of the L2 pipeline
// =============================================================================

module bft_l2_update
  import bft_pkg::*;
  import bft_l2_pkg::*;
#(
  parameter  int unsigned L2Sets   = L2SetsFull,
  localparam int unsigned SetWidth = $clog2(L2Sets),
  localparam int unsigned TagWidth = LineAddrWidth - SetWidth
) (
  /* verilator lint_off UNUSEDSIGNAL */
  // The line of every payload travels in p2_line_i, and each operation takes
  // only the fields it decides on
  // Operation in P2 with its set as read in P0
  input  logic                          p2_valid_i,
  input  l2_op_e                        p2_op_i,
  input  line_addr_t                    p2_line_i,
  input  snp_pass_t                     p2_pass_i,
  input  logic [L2Ways*(TagWidth+6)-1:0] p2_entries_i,
  input  logic                          p2_hit_i,
  input  l2_way_t                       p2_way_i,
  input  logic                          p2_current_i,
  input  victim_kind_e                  p2_victim_kind_i,
  input  l2_way_t                       p2_victim_way_i,
  input  tx_state_t                     tx_state_i,

  // Payloads held on their channels until P2
  input  victim_t                       victim_i,
  input  push_t                         push_i,
  input  l1_req_t                       req_i,
  input  logic                          req_live_i,
  input  own_req_t                      own_i,
  input  logic                          fill_held_i,
  input  l2_fill_t                      fill_i,
  input  l2m_match_t                    match_i,
  input  logic                          alloc_ready_i,
  input  logic                          fill_queued_i,
  input  logic                          fill_set_waiting_i,
  input  logic                          wb_busy_i,
  input  logic                          wb_room_i,
  input  logic                          evict_busy_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // Tag, state and recent-use write
  output logic                          tag_we_o,
  output logic [L2Ways*(TagWidth+6)-1:0] tag_wdata_o,
  output logic                          touch_o,
  output l2_way_t                       touch_way_o,

  // Channel answers and side effects
  output logic                          consume_o,
  output logic                          mark_tracked_o,
  output logic                          want_alloc_o,
  output l2_alloc_t                     alloc_o,
  output logic                          fq_alloc_o,
  output mesi_e                         fq_state_o,
  output logic                          fq_permission_o,
  output logic                          fq_write_o,
  output logic                          fq_with_data_o,
  output line_data_t                    fq_data_o,
  output logic                          ram_req_o,
  output logic                          ram_we_o,
  output l2_way_t                       ram_way_o,
  output line_data_t                    ram_wdata_o,
  output data_dest_e                    dest_o,
  output logic                          wb_load_o,
  output logic                          fill_done_o,
  output logic                          nack_l1_o,
  output logic                          cancel_l1_o,
  output logic                          evict_load_o,
  output logic                          capacity_set_o
);

  // ===========================================================================
  // Types
  // ===========================================================================

  typedef logic [TagWidth-1:0] tag_t;

  typedef struct packed {
    tag_t  tag;
    mesi_e state;
    logic  kept;
    logic  hint;
    logic  tracked;
    logic  inflight;
  } way_entry_t;

  typedef way_entry_t [L2Ways-1:0] set_entry_t;

  function automatic logic owned(mesi_e state);
    return (state == MesiE) || (state == MesiM);
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  // Each helper takes its own field of the line
  function automatic tag_t tag_of(line_addr_t line);
    return line[LineAddrWidth-1:SetWidth];
  endfunction

  function automatic logic [SetWidth-1:0] set_of(line_addr_t line);
    return line[SetWidth-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  set_entry_t p2_entries;
  set_entry_t tag_wdata;
  /* verilator lint_off UNUSEDSIGNAL */
  // View of one way; each use takes a few fields
  way_entry_t hit_entry;
  way_entry_t victim_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       l1_origin;
  logic       spare_way;
  logic       spare_victim;
  logic       fill_same_set;
  logic       claim_ok;
  logic       reserve_ok;
  logic       req_upgrade;
  logic       own_upgrade;

  assign p2_entries   = p2_entries_i;
  assign tag_wdata_o  = tag_wdata;
  assign hit_entry    = p2_entries[p2_way_i];
  assign victim_entry = p2_entries[p2_victim_way_i];
  assign l1_origin    = fill_i.origin == OriginL1;

  // Another way of the set that an install could still take
  always_comb begin
    spare_way = 1'b0;
    for (int way = 0; way < L2Ways; way++) begin
      if ((l2_way_t'(way) != p2_way_i) && !p2_entries[way].inflight && !p2_entries[way].kept) begin
        spare_way = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Way or writeback entry for a new line
  // ===========================================================================

  // A request that brings a new line into the L2 either claims a free way,
  // pinned until its fill, or holds a writeback entry for its victim, so its
  // fill never waits for a PutAck. A claim keeps another way unpinned, and it
  // is not made while a fill of the set waits in the L2 MSHRs or is held for
  // the pipeline, whose victim may just have been freed into the writeback
  // register.
  always_comb begin
    spare_victim = 1'b0;
    for (int way = 0; way < L2Ways; way++) begin
      if ((l2_way_t'(way) != p2_victim_way_i) && !p2_entries[way].inflight
          && !p2_entries[way].kept) begin
        spare_victim = 1'b1;
      end
    end
  end

  assign fill_same_set = fill_held_i && (set_of(fill_i.line) == set_of(p2_line_i));
  assign claim_ok      = !p2_hit_i && (p2_victim_kind_i == VictimFree) && spare_victim
                         && !fill_same_set && !fill_set_waiting_i;
  assign reserve_ok    = match_i.wb_spare && !wb_busy_i;
  assign req_upgrade   = p2_hit_i && !hit_entry.kept && (req_i.req != ReqGetS) && spare_way;
  assign own_upgrade   = p2_hit_i && !hit_entry.kept && spare_way;

  // ===========================================================================
  // Decision per operation
  // ===========================================================================

  always_comb begin
    tag_wdata       = p2_entries;
    tag_we_o          = 1'b0;
    touch_o           = 1'b0;
    touch_way_o       = p2_way_i;
    consume_o         = 1'b0;
    mark_tracked_o    = 1'b0;
    want_alloc_o      = 1'b0;
    alloc_o           = '0;
    alloc_o.line      = p2_line_i;
    fq_alloc_o        = 1'b0;
    fq_state_o        = MesiS;
    fq_permission_o   = 1'b0;
    fq_write_o        = 1'b0;
    fq_with_data_o    = 1'b0;
    fq_data_o         = fill_i.data;
    ram_req_o         = 1'b0;
    ram_we_o          = 1'b0;
    ram_way_o         = p2_way_i;
    ram_wdata_o       = fill_i.data;
    dest_o            = DestNone;
    wb_load_o         = 1'b0;
    fill_done_o       = 1'b0;
    nack_l1_o         = 1'b0;
    cancel_l1_o       = 1'b0;
    evict_load_o      = 1'b0;
    capacity_set_o    = 1'b0;

    unique case (p2_op_i)
      // -----------------------------------------------------------------------
      // Snoop lookup and update
      // -----------------------------------------------------------------------
      OpSnoop: begin
        if (p2_pass_i.op == SnpPassLookup) begin
          if (p2_pass_i.read_data && p2_hit_i && (hit_entry.state != MesiI)) begin
            ram_req_o = 1'b1;
            dest_o    = DestSnoop;
          end
        end else if (p2_hit_i) begin
          tag_we_o                               = 1'b1;
          tag_wdata[p2_way_i].state            = p2_pass_i.state;
          tag_wdata[p2_way_i].kept             = p2_pass_i.kept;
          tag_wdata[p2_way_i].hint             = hit_entry.hint && !p2_pass_i.clear_hint;
          if ((p2_pass_i.state == MesiI) && !p2_pass_i.kept) begin
            tag_wdata[p2_way_i].hint     = 1'b0;
            tag_wdata[p2_way_i].tracked  = 1'b0;
            tag_wdata[p2_way_i].inflight = 1'b0;
          end
          if (p2_pass_i.write_data) begin
            ram_req_o   = 1'b1;
            ram_we_o    = 1'b1;
            ram_wdata_o = p2_pass_i.data;
          end
        end
      end

      // -----------------------------------------------------------------------
      // L1 victim: data when dirty, hint off, tracked when read in this epoch
      // -----------------------------------------------------------------------
      // A victim of a line that a probe has already taken out of the L1 finds
      // the hint clear and is dropped, because its payload is stale
      OpVictim: begin
        consume_o = 1'b1;
        if (p2_hit_i && hit_entry.hint) begin
          tag_we_o                    = 1'b1;
          tag_wdata[p2_way_i].hint  = fill_queued_i;
          if ((victim_i.state == MesiM) && owned(hit_entry.state)) begin
            tag_wdata[p2_way_i].state = MesiM;
            ram_req_o                   = 1'b1;
            ram_we_o                    = 1'b1;
            ram_wdata_o                 = victim_i.data;
          end
          if (victim_i.read_set && tx_state_i.active
              && (victim_i.epoch == tx_state_i.epoch)) begin
            mark_tracked_o = 1'b1;
            if (!p2_current_i) begin
              for (int way = 0; way < L2Ways; way++) begin
                tag_wdata[way].tracked = 1'b0;
              end
            end
            tag_wdata[p2_way_i].tracked = 1'b1;
          end
        end
      end

      // -----------------------------------------------------------------------
      // Push: only while owned and present in the L1
      // -----------------------------------------------------------------------
      OpPush: begin
        consume_o = 1'b1;
        if (p2_hit_i && !hit_entry.kept && hit_entry.hint && owned(hit_entry.state)) begin
          tag_we_o                    = 1'b1;
          tag_wdata[p2_way_i].state = MesiM;
          ram_req_o                   = 1'b1;
          ram_we_o                    = 1'b1;
          ram_wdata_o                 = push_i.data;
        end
      end

      // -----------------------------------------------------------------------
      // L1 request: answer from the L2 or allocate an MSHR
      // -----------------------------------------------------------------------
      // An Upgrade pins its way until the answer. The last way of a set that
      // is not pinned is asked for with GetX instead, so a fill of another
      // line of the set always finds a victim and never blocks the fill
      // channel ahead of the Grants it waits for. A request whose transaction
      // has ended is never sent to the fabric. It is handed back to the L1
      // MSHRs instead, so the restart never waits for a request that has not
      // yet left.
      OpReq: begin
        if (p2_hit_i && !hit_entry.kept
            && ((req_i.req == ReqGetS) || owned(hit_entry.state))) begin
          consume_o                  = 1'b1;
          tag_we_o                   = 1'b1;
          tag_wdata[p2_way_i].hint = 1'b1;
          touch_o                    = 1'b1;
          fq_alloc_o                 = 1'b1;
          fq_state_o                 = owned(hit_entry.state) ? MesiE : MesiS;
          fq_permission_o            = req_i.req == ReqUpgrade;
          fq_write_o                 = (req_i.req != ReqGetS) && req_i.tx && req_live_i;
          ram_req_o                  = 1'b1;
          dest_o                     = DestFill;
        end else if (req_i.tx && !req_live_i) begin
          consume_o   = 1'b1;
          cancel_l1_o = 1'b1;
        end else if (!match_i.mshr_hit && alloc_ready_i
                     && (req_upgrade || claim_ok || reserve_ok)) begin
          consume_o       = 1'b1;
          want_alloc_o    = 1'b1;
          alloc_o.tx      = req_i.tx;
          alloc_o.epoch   = req_i.epoch;
          alloc_o.origin  = OriginL1;
          alloc_o.l1_idx  = req_i.idx;
          alloc_o.req     = (req_i.req == ReqGetS) ? ReqGetS : ReqGetX;
          if (req_upgrade) begin
            alloc_o.req                    = ReqUpgrade;
            tag_we_o                       = 1'b1;
            tag_wdata[p2_way_i].inflight = 1'b1;
          end else if (claim_ok) begin
            alloc_o.claim                         = 1'b1;
            tag_we_o                              = 1'b1;
            tag_wdata[p2_victim_way_i].inflight = 1'b1;
          end else begin
            alloc_o.reserve = 1'b1;
          end
        end
      end

      // -----------------------------------------------------------------------
      // Ownership request: write-permission prefetch, dropped when not possible
      // -----------------------------------------------------------------------
      OpOwn: begin
        consume_o = 1'b1;
        if (!(p2_hit_i && !hit_entry.kept && owned(hit_entry.state))
            && !match_i.mshr_hit && alloc_ready_i
            && (own_upgrade || claim_ok || reserve_ok)) begin
          want_alloc_o   = 1'b1;
          alloc_o.tx     = own_i.tx;
          alloc_o.epoch  = own_i.epoch;
          alloc_o.origin = OriginOwn;
          alloc_o.req    = ReqGetX;
          if (own_upgrade) begin
            alloc_o.req                    = ReqUpgrade;
            tag_we_o                       = 1'b1;
            tag_wdata[p2_way_i].inflight = 1'b1;
          end else if (claim_ok) begin
            alloc_o.claim                         = 1'b1;
            tag_we_o                              = 1'b1;
            tag_wdata[p2_victim_way_i].inflight = 1'b1;
          end else begin
            alloc_o.reserve = 1'b1;
          end
        end
      end

      // -----------------------------------------------------------------------
      // Fill from the L2 MSHRs
      // -----------------------------------------------------------------------
      OpFill: begin
        unique case (fill_i.kind)
          L2FillNack: begin
            consume_o   = 1'b1;
            fill_done_o = 1'b1;
            nack_l1_o   = l1_origin;
            if (p2_hit_i) begin
              tag_we_o                       = 1'b1;
              tag_wdata[p2_way_i].inflight = 1'b0;
              if (hit_entry.kept) begin
                tag_wdata[p2_way_i] = '0;
              end
            end else if (fill_i.claim && (p2_victim_kind_i == VictimFree)) begin
              tag_we_o                              = 1'b1;
              tag_wdata[p2_victim_way_i].inflight = 1'b0;
            end
          end

          L2FillGrant: begin
            consume_o   = 1'b1;
            fill_done_o = 1'b1;
            if (p2_hit_i) begin
              tag_we_o                       = 1'b1;
              touch_o                        = 1'b1;
              tag_wdata[p2_way_i].state    = MesiM;
              tag_wdata[p2_way_i].kept     = 1'b0;
              tag_wdata[p2_way_i].inflight = 1'b0;
              if (l1_origin) begin
                tag_wdata[p2_way_i].hint = 1'b1;
                fq_alloc_o                 = 1'b1;
                fq_state_o                 = MesiE;
                fq_permission_o            = 1'b1;
                fq_write_o                 = fill_i.tx && tx_state_i.active
                                          && (fill_i.epoch == tx_state_i.epoch);
                ram_req_o                  = 1'b1;
                dest_o                     = DestFill;
              end
            end else begin
              nack_l1_o = l1_origin;
              if (fill_i.claim && (p2_victim_kind_i == VictimFree)) begin
                tag_we_o                              = 1'b1;
                tag_wdata[p2_victim_way_i].inflight = 1'b0;
              end
            end
          end

          default: begin
            if (p2_hit_i || (p2_victim_kind_i == VictimFree)
                || ((p2_victim_kind_i == VictimClean) && (victim_entry.state == MesiS))) begin
              // Install over the line itself, a free way or a shared clean victim
              consume_o   = 1'b1;
              fill_done_o = 1'b1;
              touch_o     = 1'b1;
              tag_we_o    = 1'b1;
              ram_req_o   = 1'b1;
              ram_we_o    = 1'b1;
              if (!p2_hit_i) begin
                touch_way_o = p2_victim_way_i;
                ram_way_o   = p2_victim_way_i;
                tag_wdata[p2_victim_way_i] = '{
                  tag:      tag_of(p2_line_i),
                  state:    fill_i.state,
                  kept:     1'b0,
                  hint:     l1_origin,
                  tracked:  1'b0,
                  inflight: 1'b0
                };
              end else begin
                tag_wdata[p2_way_i].state    = fill_i.state;
                tag_wdata[p2_way_i].kept     = 1'b0;
                tag_wdata[p2_way_i].inflight = 1'b0;
                tag_wdata[p2_way_i].hint     = hit_entry.hint || l1_origin;
              end
              if (l1_origin) begin
                fq_alloc_o     = 1'b1;
                fq_with_data_o = 1'b1;
                fq_state_o     = owned(fill_i.state) ? MesiE : MesiS;
              end
            end else if (p2_victim_kind_i == VictimClean) begin
              // Owned victim: read it out to the writeback register, install on
              // retry. Only a fill whose request holds a writeback entry gets
              // here, so the entry is free and a snoop of the victim's line
              // waits a few cycles at most.
              if (!wb_busy_i && wb_room_i) begin
                wb_load_o                         = 1'b1;
                tag_we_o                          = 1'b1;
                tag_wdata[p2_victim_way_i]      = '0;
                ram_req_o                         = 1'b1;
                ram_way_o                         = p2_victim_way_i;
                dest_o                            = DestWb;
              end
            end else if (p2_victim_kind_i == VictimHinted) begin
              evict_load_o = !evict_busy_i;
            end else if (p2_victim_kind_i == VictimTracked) begin
              capacity_set_o = 1'b1;
            end
          end
        endcase
      end

      default: begin
      end
    endcase

    if (!p2_valid_i) begin
      tag_we_o     = 1'b0;
      touch_o      = 1'b0;
      consume_o    = 1'b0;
      want_alloc_o = 1'b0;
      fq_alloc_o   = 1'b0;
      ram_req_o    = 1'b0;
      dest_o       = DestNone;
      wb_load_o    = 1'b0;
      fill_done_o  = 1'b0;
      nack_l1_o    = 1'b0;
      cancel_l1_o  = 1'b0;
      evict_load_o = 1'b0;
      capacity_set_o    = 1'b0;
        mark_tracked_o    = 1'b0;
    end
  end

endmodule
