// =============================================================================
// bft_l2_mshr_dat.sv : L2 MSHR DAT intake, fill buffer and hand-off
// =============================================================================

module bft_l2_mshr_dat
  import bft_pkg::*;
  import bft_l2_mshr_pkg::*;
(
  input  logic          clk_i,
  input  logic          rst_ni,
  input  logic          init_done_i,

  // Fabric DAT
  input  logic          fab_l2m_dat_valid_i,
  output logic          l2m_fab_dat_ready_o,
  input  fab_flit_t     fab_l2m_dat_i,

  // Fills to the L2 pipeline
  output logic          l2m_l2p_fill_valid_o,
  input  logic          l2p_l2m_fill_ready_i,
  output l2_fill_t      l2m_l2p_fill_o,

  // L1 request answered by the fabric, and whether by Data or Grant
  output logic          l2m_l1m_answered_valid_o,
  output l1_mshr_idx_t  l2m_l1m_answered_o,
  output logic          l2m_l1m_answered_grant_o,

  // Request entries
  input  req_vec_t      req_dat_hit_i,
  input  req_vec_t      req_full_i,
  // The request kind goes to REQ only
  /* verilator lint_off UNUSEDSIGNAL */
  input  req_entry_t    req_entry_i [L2MshrEntries],
  /* verilator lint_on UNUSEDSIGNAL */
  input  l2_fill_kind_e req_kind_i  [L2MshrEntries],
  input  mesi_e         req_state_i [L2MshrEntries],

  // DAT decode and hand-off pick
  output logic          dat_take_o,
  output logic          dat_is_data_o,
  output logic          dat_is_grant_o,
  output logic          dat_is_nack_o,
  output logic          dat_is_putack_o,
  output logic          dat_first_o,
  output logic          dat_last_o,
  output l2_mshr_idx_t  dat_idx_o,
  output logic          buffer_read_o,
  output req_vec_t      hand_onehot_o
);

  fab_hdr_t dat_hdr;

  assign dat_hdr = fab_l2m_dat_i.hdr;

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
  // the pipeline
  assign l2m_fab_dat_ready_o = init_done_i;

  assign dat_take      = fab_l2m_dat_valid_i && l2m_fab_dat_ready_o;
  assign dat_is_data   = (dat_hdr.msg == MsgData);
  assign dat_is_grant  = (dat_hdr.msg == MsgGrant);
  assign dat_is_nack   = (dat_hdr.msg == MsgNack);
  assign dat_is_putack = (dat_hdr.msg == MsgPutAck);
  assign dat_first     = dat_take && (dat_is_grant || dat_is_nack || (dat_is_data && !dat_hdr.beat));
  assign dat_last      = dat_take && (dat_is_grant || dat_is_nack || (dat_is_data && dat_hdr.beat));
  assign dat_idx       = req_encode(req_dat_hit_i);

  // Last flit of the answer to an L1 request, for the fill count of ended epochs
  // and the end of a stall. The index is an AND-OR of the one-hot DAT match,
  // which keeps the encode off this path.
  logic         answered_valid_q;
  l1_mshr_idx_t answered_idx_q;
  logic         answered_grant_q;
  logic         answered_l1;
  l1_mshr_idx_t answered_idx;

  always_comb begin
    answered_l1  = 1'b0;
    answered_idx = '0;
    for (int i = 0; i < L2MshrEntries; i++) begin
      answered_l1  |= req_dat_hit_i[i] && (req_entry_i[i].origin == OriginL1);
      answered_idx |= req_dat_hit_i[i] ? req_entry_i[i].l1_idx : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answered_valid_q <= 1'b0;
      answered_idx_q   <= '0;
      answered_grant_q <= 1'b0;
    end else begin
      answered_valid_q <= dat_last && answered_l1;
      if (dat_last && answered_l1) begin
        answered_idx_q   <= answered_idx;
        answered_grant_q <= !dat_is_nack;
      end
    end
  end

  assign l2m_l1m_answered_valid_o = answered_valid_q;
  assign l2m_l1m_answered_o       = answered_idx_q;
  assign l2m_l1m_answered_grant_o = answered_grant_q;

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
  assign buffer_read   = (req_full_i != '0) && (!fill_out_valid_q || l2p_l2m_fill_ready_i);
  assign buffer_rd_en  = buffer_read || fill_out_valid_q;
  assign buffer_rd_idx = buffer_read ? hand_idx : fill_out_q.idx;

  bft_rr_arb #(
    .Num (L2MshrEntries)
  ) u_hand_arb (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .req_i     (req_full_i),
    .advance_i (buffer_read),
    .gnt_o     (hand_onehot)
  );

  assign hand_idx = req_encode(hand_onehot);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_out_valid_q <= 1'b0;
      fill_out_q       <= '0;
    end else begin
      if (buffer_read || fill_out_take) begin
        fill_out_valid_q <= buffer_read;
      end
      if (buffer_read) begin
        fill_out_q.idx    <= hand_idx;
        fill_out_q.line   <= req_entry_i[hand_idx].line;
        fill_out_q.kind   <= req_kind_i[hand_idx];
        fill_out_q.state  <= req_state_i[hand_idx];
        fill_out_q.tx     <= req_entry_i[hand_idx].tx;
        fill_out_q.epoch  <= req_entry_i[hand_idx].epoch;
        fill_out_q.origin <= req_entry_i[hand_idx].origin;
        fill_out_q.l1_idx <= req_entry_i[hand_idx].l1_idx;
        fill_out_q.claim  <= req_entry_i[hand_idx].claim;
      end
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
    l2m_l2p_fill_o.claim  = fill_out_q.claim;
    l2m_l2p_fill_o.data   = (fill_out_q.kind == L2FillData) ? buffer_data : '0;
  end

  assign l2m_l2p_fill_valid_o = fill_out_valid_q;

  // ===========================================================================
  // Outputs to the entries and the writeback buffer
  // ===========================================================================

  assign dat_take_o      = dat_take;
  assign dat_is_data_o   = dat_is_data;
  assign dat_is_grant_o  = dat_is_grant;
  assign dat_is_nack_o   = dat_is_nack;
  assign dat_is_putack_o = dat_is_putack;
  assign dat_first_o     = dat_first;
  assign dat_last_o      = dat_last;
  assign dat_idx_o       = dat_idx;
  assign buffer_read_o   = buffer_read;
  assign hand_onehot_o   = hand_onehot;

  // ===========================================================================
  // Unused fields
  // ===========================================================================

  // The entries match the line and take the sender and state themselves
  logic unused_fields;

  assign unused_fields = ^{dat_hdr.addr, dat_hdr.core_id, dat_hdr.level, dat_hdr.tx,
                           dat_hdr.state};

endmodule
