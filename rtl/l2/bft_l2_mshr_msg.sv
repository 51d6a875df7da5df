// =============================================================================
// bft_l2_mshr_msg.sv : REQ flits, CompAck and Nack report registers
// =============================================================================

module bft_l2_mshr_msg
  import bft_pkg::*;
  import bft_l2_mshr_pkg::*;
(
  input  logic         clk_i,
  input  logic         rst_ni,
  input  core_id_t     core_id_i,
  input  tx_state_t    tx_state_i,

  // Fabric REQ
  output logic         l2m_fab_req_valid_o,
  input  logic         fab_l2m_req_ready_i,
  output fab_flit_t    l2m_fab_req_o,

  // CompAck to the snoop handler
  output logic         l2m_snp_compack_valid_o,
  input  logic         snp_l2m_compack_ready_i,
  output line_addr_t   l2m_snp_compack_o,

  // Nack report to the conflict resolution unit
  output logic         l2m_cru_nack_valid_o,
  input  logic         cru_l2m_nack_ready_i,
  output nack_info_t   l2m_cru_nack_o,

  // Request entries
  input  req_vec_t     req_send_i,
  input  req_vec_t     req_ack_i,
  input  req_vec_t     req_cru_i,
  // The origin and L1 index of an entry go with its fill only
  /* verilator lint_off UNUSEDSIGNAL */
  input  req_entry_t   req_entry_i      [L2MshrEntries],
  /* verilator lint_on UNUSEDSIGNAL */
  input  nacker_t      req_nacker_i     [L2MshrEntries],

  // Put stage of the writeback buffer
  input  line_addr_t   wb_line_i [WbEntries],
  input  logic         look_read_i,
  input  logic         put_stage_valid_i,
  input  logic         put_stage_beat_i,
  input  wb_idx_t      put_stage_idx_i,
  input  logic         put_stage_dirty_i,
  input  beat_t        put_beat_i,

  // Loads of the registers
  output logic         load_req_o,
  output logic         load_wb_o,
  output logic         put_second_o,
  output req_vec_t     send_onehot_o,
  output logic         load_ack_o,
  output req_vec_t     ack_onehot_o,
  output logic         ack_out_take_o,
  output l2_mshr_idx_t ack_out_idx_o,
  output logic         load_cru_o,
  output req_vec_t     cru_onehot_o,
  output logic         cru_out_valid_o,
  output l2_mshr_idx_t cru_out_idx_o
);

  // ===========================================================================
  // REQ arbitration and output register
  // ===========================================================================

  logic         req_out_valid_q;
  fab_flit_t    req_out_q;
  logic         req_out_first_q;
  l2_mshr_idx_t req_out_idx_q;
  level_t       sent_level_q [L2MshrEntries];
  logic         put_open_q;
  logic         prefer_wb_q;

  logic         load_req;
  logic         load_wb;
  logic         put_second;
  logic         req_out_free;
  logic         put_ready;
  req_vec_t     send_onehot;
  l2_mshr_idx_t send_idx;
  level_t       offer_level;
  line_addr_t   send_line;
  req_kind_e    send_req;
  logic         send_tx;

  assign req_out_free = !req_out_valid_q || fab_l2m_req_ready_i;
  assign put_ready    = put_stage_valid_i && !put_stage_beat_i;

  // Second flit of a PutM follows its first with nothing else in between
  assign put_second = put_open_q && req_out_free && put_stage_valid_i && put_stage_beat_i;

  bft_rr_arb #(
    .Num (L2MshrEntries)
  ) u_send_arb (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .req_i     (req_send_i),
    .advance_i (load_req),
    .gnt_o     (send_onehot)
  );

  // Requests and Puts take turns when both wait. The first beat of a PutM
  // waits while a snoop look-up holds the read port.
  always_comb begin
    load_req = 1'b0;
    load_wb  = 1'b0;
    if (req_out_free && !put_open_q) begin
      if (put_ready && !(put_stage_dirty_i && look_read_i)
          && ((req_send_i == '0) || prefer_wb_q)) begin
        load_wb = 1'b1;
      end else if (req_send_i != '0) begin
        load_req = 1'b1;
      end
    end
  end

  assign send_idx     = req_encode(send_onehot);
  assign send_line    = req_entry_i[send_idx].line;
  assign send_req     = req_entry_i[send_idx].req;
  assign send_tx      = req_entry_i[send_idx].tx;

  fab_flit_t req_out_d;

  always_comb begin
    req_out_d              = '0;
    req_out_d.hdr.core_id  = core_id_i;
    if (put_second) begin
      req_out_d.hdr.msg   = MsgPutM;
      req_out_d.hdr.addr  = wb_line_i[put_stage_idx_i];
      req_out_d.hdr.beat  = 1'b1;
      req_out_d.hdr.state = MesiM;
      req_out_d.data      = put_beat_i;
    end else if (load_wb) begin
      req_out_d.hdr.msg   = put_stage_dirty_i ? MsgPutM : MsgPutE;
      req_out_d.hdr.addr  = wb_line_i[put_stage_idx_i];
      req_out_d.hdr.state = put_stage_dirty_i ? MesiM : MesiE;
      req_out_d.data      = put_stage_dirty_i ? put_beat_i : '0;
    end else begin
      unique case (send_req)
        ReqGetX:    req_out_d.hdr.msg = MsgGetX;
        ReqUpgrade: req_out_d.hdr.msg = MsgUpgrade;
        default:    req_out_d.hdr.msg = MsgGetS;
      endcase
      req_out_d.hdr.addr  = send_line;
      req_out_d.hdr.tx    = send_tx;
      req_out_d.hdr.state = MesiI;
    end
  end

  logic req_out_load;

  assign req_out_load = put_second || load_wb || load_req;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_out_valid_q <= 1'b0;
      req_out_q       <= '0;
      put_open_q      <= 1'b0;
      prefer_wb_q     <= 1'b0;
    end else begin
      if (req_out_free) begin
        req_out_valid_q <= req_out_load;
      end
      if (req_out_load) begin
        req_out_q <= req_out_d;
      end else if (req_out_first_q) begin
        req_out_q.hdr.level <= offer_level;
      end
      if ((load_wb && put_stage_dirty_i) || put_second) begin
        put_open_q <= load_wb;
      end
      if (load_wb || load_req) begin
        prefer_wb_q <= load_req;
      end
    end
  end

  // ===========================================================================
  // Request level
  // ===========================================================================

  // The level of a request is the one held in its first cycle on REQ, so it
  // is taken from the live transaction state in that cycle and kept in the
  // register for the rest of the offer. Taking it at the load would miss a
  // level change applied in the load cycle, such as the clear at a commit or
  // abort point.
  assign offer_level = (tx_state_i.active && tx_state_i.chain_policy && tx_state_i.level.valid)
                       ? tx_state_i.level : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_out_first_q <= 1'b0;
    end else begin
      req_out_first_q <= load_req;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_out_idx_q <= '0;
    end else if (load_req) begin
      req_out_idx_q <= send_idx;
    end
  end

  // Level carried by each request, for its Nack report
  always_ff @(posedge clk_i) begin
    if (req_out_first_q) begin
      sent_level_q[req_out_idx_q] <= offer_level;
    end
  end

  always_comb begin
    l2m_fab_req_o = req_out_q;
    if (req_out_first_q) begin
      l2m_fab_req_o.hdr.level = offer_level;
    end
  end

  assign l2m_fab_req_valid_o = req_out_valid_q;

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
  assign load_ack     = (req_ack_i != '0) && (!ack_out_valid_q || snp_l2m_compack_ready_i);

  bft_rr_arb #(
    .Num (L2MshrEntries)
  ) u_ack_arb (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .req_i     (req_ack_i),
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
      ack_out_line_q <= req_entry_i[ack_idx].line;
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

  assign load_cru = (req_cru_i != '0) && (!cru_out_valid_q || cru_l2m_nack_ready_i);

  bft_rr_arb #(
    .Num (L2MshrEntries)
  ) u_cru_arb (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .req_i     (req_cru_i),
    .advance_i (load_cru),
    .gnt_o     (cru_onehot)
  );

  assign cru_idx = req_encode(cru_onehot);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cru_out_valid_q <= 1'b0;
      cru_out_idx_q   <= '0;
      cru_out_q       <= '0;
    end else begin
      if (load_cru || (cru_out_valid_q && cru_l2m_nack_ready_i)) begin
        cru_out_valid_q <= load_cru;
      end
      if (load_cru) begin
        cru_out_idx_q          <= cru_idx;
        cru_out_q.nacker_id    <= req_nacker_i[cru_idx].core_id;
        cru_out_q.nacker_level <= req_nacker_i[cru_idx].level;
        cru_out_q.sent_level   <= sent_level_q[cru_idx];
        cru_out_q.tx           <= 1'b1;
        cru_out_q.epoch        <= req_entry_i[cru_idx].epoch;
      end
    end
  end

  assign l2m_cru_nack_valid_o = cru_out_valid_q;
  assign l2m_cru_nack_o       = cru_out_q;

  // ===========================================================================
  // Outputs to the entries and the writeback buffer
  // ===========================================================================

  assign load_req_o      = load_req;
  assign load_wb_o       = load_wb;
  assign put_second_o    = put_second;
  assign send_onehot_o   = send_onehot;
  assign load_ack_o      = load_ack;
  assign ack_onehot_o    = ack_onehot;
  assign ack_out_take_o  = ack_out_take;
  assign ack_out_idx_o   = ack_out_idx_q;
  assign load_cru_o      = load_cru;
  assign cru_onehot_o    = cru_onehot;
  assign cru_out_valid_o = cru_out_valid_q;
  assign cru_out_idx_o   = cru_out_idx_q;

  // ===========================================================================
  // Unused fields
  // ===========================================================================

  logic unused_fields;

  assign unused_fields = ^{tx_state_i.epoch, tx_state_i.stalled, tx_state_i.init_level, tx_state_i.sig_enable};

endmodule
