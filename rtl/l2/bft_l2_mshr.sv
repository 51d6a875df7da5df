// =============================================================================
// bft_l2_mshr.sv : fabric requests, writebacks and Data/Grant/Nack intake
// =============================================================================

module bft_l2_mshr
  import bft_pkg::*;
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

  // L1 request answered by the fabric
  output logic            l2m_l1m_answered_valid_o,
  output l1_mshr_idx_t    l2m_l1m_answered_o,

  // Status
  output logic            l2m_ac_tx_pending_o
);

  // ===========================================================================
  // Entry formats
  // ===========================================================================

  localparam int unsigned WbIdxWidth = $clog2(WbEntries);

  typedef logic [WbIdxWidth-1:0]    wb_idx_t;
  typedef logic [L2MshrEntries-1:0] req_vec_t;
  typedef logic [WbEntries-1:0]     wb_vec_t;

  typedef enum logic [3:0] {
    ReqFree   = 4'd0,
    ReqSend   = 4'd1,
    ReqWait   = 4'd2,
    ReqRecv   = 4'd3,
    ReqFull   = 4'd4,
    ReqFill   = 4'd5,
    ReqAck    = 4'd6,
    ReqAckOut = 4'd7,
    ReqDone   = 4'd8
  } req_phase_e;

  typedef enum logic [1:0] {
    WbFree = 2'd0,
    WbSend = 2'd1,
    WbWait = 2'd2
  } wb_phase_e;

  typedef struct packed {
    line_addr_t   line;
    req_kind_e    req;
    logic         tx;
    epoch_t       epoch;
    origin_e      origin;
    l1_mshr_idx_t l1_idx;
  } req_entry_t;

  // Fill hand-off register, with the line data read from the buffer
  typedef struct packed {
    l2_mshr_idx_t  idx;
    line_addr_t    line;
    l2_fill_kind_e kind;
    mesi_e         state;
    logic          tx;
    epoch_t        epoch;
    origin_e       origin;
    l1_mshr_idx_t  l1_idx;
  } fill_meta_t;

  // Nacker identity kept until the conflict resolution unit takes it
  typedef struct packed {
    core_id_t core_id;
    level_t   level;
  } nacker_t;

  // ===========================================================================
  // Entry state
  // ===========================================================================

  req_phase_e req_phase_q      [L2MshrEntries];
  req_entry_t req_entry_q      [L2MshrEntries];
  level_t     req_sent_level_q [L2MshrEntries];
  l2_fill_kind_e req_kind_q    [L2MshrEntries];
  mesi_e      req_state_q      [L2MshrEntries];
  logic       req_cru_q        [L2MshrEntries];
  logic       req_handoff_q    [L2MshrEntries];
  logic       req_current_q    [L2MshrEntries];
  nacker_t    req_nacker_q     [L2MshrEntries];
  logic       req_block_q      [L2MshrEntries];
  wb_idx_t    req_block_idx_q  [L2MshrEntries];

  // Writeback line and dirty flag; the line data is in u_wb_data
  wb_phase_e  wb_phase_q [WbEntries];
  line_addr_t wb_line_q  [WbEntries];
  logic       wb_dirty_q [WbEntries];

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
  wb_vec_t  wb_free;
  wb_vec_t  wb_send;
  wb_vec_t  wb_match;
  wb_vec_t  wb_look;
  wb_vec_t  wb_dat_hit;
  wb_vec_t  wb_alloc_hit;
  req_vec_t req_live;
  logic     tx_active;
  epoch_t   epoch_last_q;
  logic     epoch_change;

  fab_hdr_t dat_hdr;

  assign dat_hdr = fab_l2m_dat_i.hdr;
  assign tx_active = tx_state_i.active;

  // An entry counts for the current epoch only until the epoch first changes,
  // so an entry still open 256 epochs later cannot match again
  assign epoch_change = (tx_state_i.epoch != epoch_last_q);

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
    end
    for (int k = 0; k < WbEntries; k++) begin
      wb_free[k]      = (wb_phase_q[k] == WbFree);
      wb_send[k]      = (wb_phase_q[k] == WbSend);
      wb_match[k]     = !wb_free[k] && (wb_line_q[k] == l2p_l2m_match_line_i);
      wb_look[k]      = !wb_free[k] && (wb_line_q[k] == snp_l2m_look_line_i);
      wb_dat_hit[k]   = (wb_phase_q[k] == WbWait) && (wb_line_q[k] == dat_hdr.addr);
      wb_alloc_hit[k] = wb_send[k] && (wb_line_q[k] == l2p_l2m_alloc_i.line);
    end
  end

  function automatic l2_mshr_idx_t req_encode(req_vec_t onehot);
    l2_mshr_idx_t idx;
    idx = '0;
    for (int i = 0; i < L2MshrEntries; i++) begin
      if (onehot[i]) begin
        idx |= l2_mshr_idx_t'(i);
      end
    end
    return idx;
  endfunction

  function automatic wb_idx_t wb_encode(wb_vec_t onehot);
    wb_idx_t idx;
    idx = '0;
    for (int k = 0; k < WbEntries; k++) begin
      if (onehot[k]) begin
        idx |= wb_idx_t'(k);
      end
    end
    return idx;
  endfunction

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

  wb_vec_t wb_onehot;
  wb_idx_t wb_idx;
  logic    wb_take;
  logic    load_req;
  logic    load_wb;
  logic    put_second;

  bft_fp_arb #(
    .Num (WbEntries)
  ) u_wb_pick (
    .req_i (wb_free),
    .gnt_o (wb_onehot)
  );

  assign wb_idx             = wb_encode(wb_onehot);
  assign l2m_l2p_wb_ready_o = init_done_i && (wb_free != '0);
  assign wb_take            = l2p_l2m_wb_valid_i && l2m_l2p_wb_ready_o;

  // A request must not overtake an unsent Put of its own line on REQ, or the
  // home would see a request from the owner. The entry waits for that Put.
  assign wb_same_cycle   = wb_take && (l2p_l2m_wb_i.line == l2p_l2m_alloc_i.line);
  assign alloc_block     = wb_same_cycle || (wb_alloc_hit != '0);
  assign alloc_block_idx = wb_same_cycle ? wb_idx : wb_encode(wb_alloc_hit);

  // ===========================================================================
  // Writeback data and Put read stage
  // ===========================================================================

  // The snoop look-up has the read port first, because its result is not
  // held. A Put beat is read into the stage a cycle before it is loaded into
  // the REQ register, and the stage keeps the beat after its read cycle.
  // Beat 1 of a PutM is read in the cycle its beat 0 leaves the stage, so it
  // is ready when beat 0 is taken on REQ.
  logic       look_read;
  logic       wb_read;
  wb_idx_t    wb_read_idx;
  line_data_t wb_read_data;

  logic       put_stage_valid_q;
  logic       put_stage_fresh_q;
  logic       put_stage_beat_q;
  wb_idx_t    put_stage_idx_q;
  beat_t      put_stage_data_q;

  logic       put_stage_take;
  logic       put_stage_free;
  logic       put_stage_dirty;
  logic       put_beat1_need;
  logic       put_fetch;
  logic       put_fetch_beat;
  wb_idx_t    put_fetch_idx;
  beat_t      put_beat;
  wb_vec_t    put_cand;
  wb_vec_t    put_onehot;
  wb_idx_t    put_idx;

  assign look_read   = snp_l2m_look_valid_i && (wb_look != '0);
  assign wb_read     = look_read || put_fetch;
  assign wb_read_idx = look_read ? wb_encode(wb_look) : put_fetch_idx;

  bft_ram_1r1w #(
    .Depth     (WbEntries),
    .Width     (LineWidth),
    .MaskWidth (1)
  ) u_wb_data (
    .clk_i     (clk_i),
    .rd_en_i   (wb_read),
    .rd_addr_i (wb_read_idx),
    .rd_data_o (wb_read_data),
    .wr_en_i   (wb_take),
    .wr_addr_i (wb_idx),
    .wr_data_i (l2p_l2m_wb_i.data),
    .wr_mask_i (1'b1)
  );

  // A Put whose beat 0 is in the stage is no longer a candidate
  always_comb begin
    put_cand = wb_send;
    if (put_stage_valid_q && !put_stage_beat_q) begin
      put_cand[put_stage_idx_q] = 1'b0;
    end
  end

  bft_rr_arb #(
    .Num (WbEntries)
  ) u_put_arb (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .req_i     (put_cand),
    .advance_i (put_fetch && !put_fetch_beat),
    .gnt_o     (put_onehot)
  );

  assign put_idx         = wb_encode(put_onehot);
  assign put_stage_dirty = wb_dirty_q[put_stage_idx_q];
  assign put_stage_take  = put_stage_valid_q && (load_wb || put_second);
  assign put_stage_free  = !put_stage_valid_q || put_stage_take;

  assign put_beat1_need = load_wb && put_stage_dirty;

  always_comb begin
    put_fetch      = 1'b0;
    put_fetch_beat = 1'b0;
    put_fetch_idx  = put_idx;
    if (!look_read && put_stage_free) begin
      if (put_beat1_need) begin
        put_fetch      = 1'b1;
        put_fetch_beat = 1'b1;
        put_fetch_idx  = put_stage_idx_q;
      end else if (put_cand != '0) begin
        put_fetch = 1'b1;
      end
    end
  end

  assign put_beat = !put_stage_fresh_q ? put_stage_data_q
                  : put_stage_beat_q   ? wb_read_data[BeatWidth+:BeatWidth]
                                       : wb_read_data[0+:BeatWidth];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      put_stage_valid_q <= 1'b0;
      put_stage_fresh_q <= 1'b0;
    end else begin
      put_stage_valid_q <= put_fetch || (put_stage_valid_q && !put_stage_take);
      put_stage_fresh_q <= put_fetch;
    end
  end

  always_ff @(posedge clk_i) begin
    if (put_fetch) begin
      put_stage_idx_q  <= put_fetch_idx;
      put_stage_beat_q <= put_fetch_beat;
    end
    if (put_stage_fresh_q) begin
      put_stage_data_q <= put_beat;
    end
  end

  // ===========================================================================
  // REQ arbitration and output register
  // ===========================================================================

  logic         req_out_valid_q;
  fab_flit_t    req_out_q;
  logic         put_open_q;
  logic         prefer_wb_q;

  logic         req_out_free;
  logic         put_ready;
  req_vec_t     send_onehot;
  l2_mshr_idx_t send_idx;
  level_t       send_level;
  line_addr_t   send_line;
  req_kind_e    send_req;
  logic         send_tx;

  assign req_out_free = !req_out_valid_q || fab_l2m_req_ready_i;
  assign put_ready    = put_stage_valid_q && !put_stage_beat_q;

  // Second flit of a PutM follows its first with nothing else in between
  assign put_second = put_open_q && req_out_free && put_stage_valid_q && put_stage_beat_q;

  bft_rr_arb #(
    .Num (L2MshrEntries)
  ) u_send_arb (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .req_i     (req_send),
    .advance_i (load_req),
    .gnt_o     (send_onehot)
  );

  // Requests and Puts take turns when both wait. The first beat of a PutM
  // waits while a snoop look-up holds the read port.
  always_comb begin
    load_req = 1'b0;
    load_wb  = 1'b0;
    if (req_out_free && !put_open_q) begin
      if (put_ready && !(put_stage_dirty && look_read)
          && ((req_send == '0) || prefer_wb_q)) begin
        load_wb = 1'b1;
      end else if (req_send != '0) begin
        load_req = 1'b1;
      end
    end
  end

  assign send_idx     = req_encode(send_onehot);
  assign send_line    = req_entry_q[send_idx].line;
  assign send_req     = req_entry_q[send_idx].req;
  assign send_tx      = req_entry_q[send_idx].tx;

  // Level is stamped when the flit is loaded, so it stays stable under backpressure
  assign send_level = (tx_state_i.active && tx_state_i.chain_policy && tx_state_i.level.valid)
                      ? tx_state_i.level : '0;

  fab_flit_t req_out_d;

  always_comb begin
    req_out_d              = '0;
    req_out_d.hdr.core_id  = core_id_i;
    if (put_second) begin
      req_out_d.hdr.msg   = MsgPutM;
      req_out_d.hdr.addr  = wb_line_q[put_stage_idx_q];
      req_out_d.hdr.beat  = 1'b1;
      req_out_d.hdr.state = MesiM;
      req_out_d.data      = put_beat;
    end else if (load_wb) begin
      req_out_d.hdr.msg   = put_stage_dirty ? MsgPutM : MsgPutE;
      req_out_d.hdr.addr  = wb_line_q[put_stage_idx_q];
      req_out_d.hdr.state = put_stage_dirty ? MesiM : MesiE;
      req_out_d.data      = put_stage_dirty ? put_beat : '0;
    end else begin
      unique case (send_req)
        ReqGetX:    req_out_d.hdr.msg = MsgGetX;
        ReqUpgrade: req_out_d.hdr.msg = MsgUpgrade;
        default:    req_out_d.hdr.msg = MsgGetS;
      endcase
      req_out_d.hdr.addr  = send_line;
      req_out_d.hdr.level = send_level;
      req_out_d.hdr.tx    = send_tx;
      req_out_d.hdr.state = MesiI;
    end
  end

  logic req_out_load;

  assign req_out_load = put_second || load_wb || load_req;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_out_valid_q <= 1'b0;
      put_open_q      <= 1'b0;
      prefer_wb_q     <= 1'b0;
    end else begin
      if (req_out_free) begin
        req_out_valid_q <= req_out_load;
      end
      if ((load_wb && put_stage_dirty) || put_second) begin
        put_open_q <= load_wb;
      end
      if (load_wb || load_req) begin
        prefer_wb_q <= load_req;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_out_load) begin
      req_out_q <= req_out_d;
    end
  end

  assign l2m_fab_req_valid_o = req_out_valid_q;
  assign l2m_fab_req_o       = req_out_q;

  // ===========================================================================
  // DAT intake
  // ===========================================================================

  logic         dat_take;
  logic         dat_is_data;
  logic         dat_is_grant;
  logic         dat_is_nack;
  logic         dat_is_putack;
  logic         dat_first;
  logic         dat_last;
  l2_mshr_idx_t dat_idx;
  l2_mshr_idx_t hand_idx;

  // Every fill has a line of its own in the buffer, so DAT never waits for
  // the pipeline. The pipeline may hold a fill until a writeback entry frees,
  // and that needs a PutAck from DAT.
  assign l2m_fab_dat_ready_o = init_done_i;

  assign dat_take      = fab_l2m_dat_valid_i && l2m_fab_dat_ready_o;
  assign dat_is_data   = (dat_hdr.msg == MsgData);
  assign dat_is_grant  = (dat_hdr.msg == MsgGrant);
  assign dat_is_nack   = (dat_hdr.msg == MsgNack);
  assign dat_is_putack = (dat_hdr.msg == MsgPutAck);
  assign dat_first     = dat_take && (dat_is_grant || dat_is_nack || (dat_is_data && !dat_hdr.beat));
  assign dat_last      = dat_take && (dat_is_grant || dat_is_nack || (dat_is_data && dat_hdr.beat));
  assign dat_idx       = req_encode(req_dat_hit);

  // Last flit of the answer to an L1 request, for the fill count of ended epochs.
  // The index is an AND-OR of the one-hot DAT match, which keeps the encode off
  // this path.
  logic         answered_valid_q;
  l1_mshr_idx_t answered_idx_q;
  logic         answered_l1;
  l1_mshr_idx_t answered_idx;

  always_comb begin
    answered_l1  = 1'b0;
    answered_idx = '0;
    for (int i = 0; i < L2MshrEntries; i++) begin
      answered_l1  |= req_dat_hit[i] && (req_entry_q[i].origin == OriginL1);
      answered_idx |= req_dat_hit[i] ? req_entry_q[i].l1_idx : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answered_valid_q <= 1'b0;
    end else begin
      answered_valid_q <= dat_last && answered_l1;
    end
  end

  always_ff @(posedge clk_i) begin
    answered_idx_q <= answered_idx;
  end

  assign l2m_l1m_answered_valid_o = answered_valid_q;
  assign l2m_l1m_answered_o       = answered_idx_q;

  // ===========================================================================
  // Fill line buffer
  // ===========================================================================

  // One 512-bit row per request entry, written a beat at a time from DAT
  logic [BeatsPerLine-1:0] buffer_mask;
  logic                    buffer_read;
  logic                    buffer_rd_en;
  l2_mshr_idx_t            buffer_rd_idx;
  line_data_t              buffer_data;

  assign buffer_mask = dat_hdr.beat ? 2'b10 : 2'b01;

  bft_ram_1r1w #(
    .Depth     (L2MshrEntries),
    .Width     (LineWidth),
    .MaskWidth (BeatsPerLine)
  ) u_fill_buffer (
    .clk_i     (clk_i),
    .rd_en_i   (buffer_rd_en),
    .rd_addr_i (buffer_rd_idx),
    .rd_data_o (buffer_data),
    .wr_en_i   (dat_take && dat_is_data),
    .wr_addr_i (dat_idx),
    .wr_data_i ({BeatsPerLine{fab_l2m_dat_i.data}}),
    .wr_mask_i (buffer_mask)
  );

  // ===========================================================================
  // Fill hand-off to the pipeline
  // ===========================================================================

  logic         fill_out_valid_q;
  fill_meta_t   fill_out_q;
  logic         fill_out_take;
  req_vec_t     hand_onehot;

  assign fill_out_take = fill_out_valid_q && l2p_l2m_fill_ready_i;

  // The buffer is read when the output register is loaded, and the row of a
  // held fill is read again in every cycle, so its read data is never used
  // later than the cycle after a read
  assign buffer_read   = (req_full != '0) && (!fill_out_valid_q || l2p_l2m_fill_ready_i);
  assign buffer_rd_en  = buffer_read || fill_out_valid_q;
  assign buffer_rd_idx = buffer_read ? hand_idx : fill_out_q.idx;

  bft_rr_arb #(
    .Num (L2MshrEntries)
  ) u_hand_arb (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .req_i     (req_full),
    .advance_i (buffer_read),
    .gnt_o     (hand_onehot)
  );

  assign hand_idx = req_encode(hand_onehot);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_out_valid_q <= 1'b0;
    end else if (buffer_read || fill_out_take) begin
      fill_out_valid_q <= buffer_read;
    end
  end

  always_ff @(posedge clk_i) begin
    if (buffer_read) begin
      fill_out_q.idx    <= hand_idx;
      fill_out_q.line   <= req_entry_q[hand_idx].line;
      fill_out_q.kind   <= req_kind_q[hand_idx];
      fill_out_q.state  <= req_state_q[hand_idx];
      fill_out_q.tx     <= req_entry_q[hand_idx].tx;
      fill_out_q.epoch  <= req_entry_q[hand_idx].epoch;
      fill_out_q.origin <= req_entry_q[hand_idx].origin;
      fill_out_q.l1_idx <= req_entry_q[hand_idx].l1_idx;
    end
  end

  always_comb begin
    l2m_l2p_fill_o.idx    = fill_out_q.idx;
    l2m_l2p_fill_o.line   = fill_out_q.line;
    l2m_l2p_fill_o.kind   = fill_out_q.kind;
    l2m_l2p_fill_o.state  = fill_out_q.state;
    l2m_l2p_fill_o.tx     = fill_out_q.tx;
    l2m_l2p_fill_o.epoch  = fill_out_q.epoch;
    l2m_l2p_fill_o.origin = fill_out_q.origin;
    l2m_l2p_fill_o.l1_idx = fill_out_q.l1_idx;
    l2m_l2p_fill_o.data   = (fill_out_q.kind == L2FillData) ? buffer_data : '0;
  end

  assign l2m_l2p_fill_valid_o = fill_out_valid_q;

  // ===========================================================================
  // CompAck output register
  // ===========================================================================

  logic         ack_out_valid_q;
  l2_mshr_idx_t ack_out_idx_q;
  line_addr_t   ack_out_line_q;
  logic         ack_out_take;
  logic         load_ack;
  req_vec_t     ack_onehot;
  l2_mshr_idx_t ack_idx;

  assign ack_out_take = ack_out_valid_q && snp_l2m_compack_ready_i;
  assign load_ack     = (req_ack != '0) && (!ack_out_valid_q || snp_l2m_compack_ready_i);

  bft_rr_arb #(
    .Num (L2MshrEntries)
  ) u_ack_arb (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .req_i     (req_ack),
    .advance_i (load_ack),
    .gnt_o     (ack_onehot)
  );

  assign ack_idx = req_encode(ack_onehot);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_out_valid_q <= 1'b0;
      ack_out_idx_q   <= '0;
    end else begin
      if (load_ack || ack_out_take) begin
        ack_out_valid_q <= load_ack;
      end
      if (load_ack) begin
        ack_out_idx_q <= ack_idx;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_ack) begin
      ack_out_line_q <= req_entry_q[ack_idx].line;
    end
  end

  assign l2m_snp_compack_valid_o = ack_out_valid_q;
  assign l2m_snp_compack_o       = ack_out_line_q;

  // ===========================================================================
  // Nack report register
  // ===========================================================================

  logic         cru_out_valid_q;
  l2_mshr_idx_t cru_out_idx_q;
  nack_info_t   cru_out_q;
  logic         load_cru;
  req_vec_t     cru_onehot;
  l2_mshr_idx_t cru_idx;

  assign load_cru = (req_cru != '0) && (!cru_out_valid_q || cru_l2m_nack_ready_i);

  bft_rr_arb #(
    .Num (L2MshrEntries)
  ) u_cru_arb (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .req_i     (req_cru),
    .advance_i (load_cru),
    .gnt_o     (cru_onehot)
  );

  assign cru_idx = req_encode(cru_onehot);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cru_out_valid_q <= 1'b0;
      cru_out_idx_q   <= '0;
    end else begin
      if (load_cru || (cru_out_valid_q && cru_l2m_nack_ready_i)) begin
        cru_out_valid_q <= load_cru;
      end
      if (load_cru) begin
        cru_out_idx_q <= cru_idx;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_cru) begin
      cru_out_q.nacker_id    <= req_nacker_q[cru_idx].core_id;
      cru_out_q.nacker_level <= req_nacker_q[cru_idx].level;
      cru_out_q.sent_level   <= req_sent_level_q[cru_idx];
      cru_out_q.tx           <= 1'b1;
      cru_out_q.epoch        <= req_entry_q[cru_idx].epoch;
    end
  end

  assign l2m_cru_nack_valid_o = cru_out_valid_q;
  assign l2m_cru_nack_o       = cru_out_q;

  // The L1 MSHRs show a Nack only after the pipeline has passed it on, which
  // can be long after the conflict resolution unit took it. Hold the stall
  // from DAT intake until that hand-off so a level cannot rise in between.
  assign l2m_cru_nack_pending_o = tx_active && (req_handoff != '0);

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
        req_block_q[i]   <= 1'b0;
      end else begin
        if (phase_en) begin
          req_phase_q[i] <= phase_d;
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
        end
      end
    end

    // Request fields
    always_ff @(posedge clk_i) begin
      if (alloc_here) begin
        req_entry_q[i].line   <= l2p_l2m_alloc_i.line;
        req_entry_q[i].req    <= l2p_l2m_alloc_i.req;
        req_entry_q[i].tx     <= l2p_l2m_alloc_i.tx;
        req_entry_q[i].epoch  <= l2p_l2m_alloc_i.epoch;
        req_entry_q[i].origin <= l2p_l2m_alloc_i.origin;
        req_entry_q[i].l1_idx <= l2p_l2m_alloc_i.l1_idx;
        req_block_idx_q[i]    <= alloc_block_idx;
      end
      if (send_here) begin
        req_sent_level_q[i] <= send_level;
      end
      if (dat_here) begin
        req_nacker_q[i].core_id <= dat_hdr.core_id;
        req_nacker_q[i].level   <= dat_hdr.level;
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

  // ===========================================================================
  // Writeback entries
  // ===========================================================================

  for (genvar k = 0; k < WbEntries; k++) begin : g_wb
    logic wb_here;
    logic put_here;
    logic putack_here;

    assign wb_here     = wb_take && wb_onehot[k];
    assign put_here    = load_wb && (put_stage_idx_q == wb_idx_t'(k));
    assign putack_here = dat_take && dat_is_putack && wb_dat_hit[k];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wb_phase_q[k] <= WbFree;
      end else if (wb_here) begin
        wb_phase_q[k] <= WbSend;
      end else if (put_here) begin
        wb_phase_q[k] <= WbWait;
      end else if (putack_here) begin
        wb_phase_q[k] <= WbFree;
      end
    end

    always_ff @(posedge clk_i) begin
      if (wb_here) begin
        wb_line_q[k]  <= l2p_l2m_wb_i.line;
        wb_dirty_q[k] <= l2p_l2m_wb_i.dirty;
      end
    end
  end

  // ===========================================================================
  // Line match, snoop look-up and status
  // ===========================================================================

  logic [1:0] look_req;

  always_comb begin
    l2m_l2p_match_o.mshr_hit = (req_match != '0);
    l2m_l2p_match_o.wb_hit   = (wb_match != '0);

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

  assign l2m_ac_tx_pending_o = tx_active && (req_tx_current != '0);

  // ===========================================================================
  // Unused fields
  // ===========================================================================

  logic unused_fields;

  assign unused_fields = ^{dat_hdr.tx, tx_state_i.stalled, tx_state_i.init_level};

endmodule
