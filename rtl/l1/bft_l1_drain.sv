// =============================================================================
// bft_l1_drain.sv : store drain stages and clean-copy push
// =============================================================================

module bft_l1_drain
  import bft_pkg::*;
  import bft_l1_pkg::*;
#(
  parameter int unsigned L1Sets = L1SetsFull,
  localparam int unsigned SetWidth = (L1Sets > 1) ? $clog2(L1Sets) : 1,
  localparam int unsigned TagWidth = LineAddrWidth - SetWidth
) (
  input  logic                            clk_i,
  input  logic                            rst_ni,
  input  logic                            init_done_i,
  input  logic                            tx_active_i,
  input  epoch_t                          tx_epoch_i,
  input  logic                            abort_clear_i,
  input  logic                            commit_clear_i,
  input  logic                            fill_wr_refused_i,

  // Store buffer drain
  input  logic                            sb_l1_drain_valid_i,
  output logic                            l1_sb_drain_ready_o,
  input  drain_req_t                      sb_l1_drain_i,
  output logic                            l1_sb_drain_rsp_valid_o,
  output drain_rsp_t                      l1_sb_drain_rsp_o,
  input  sb_ptr_t                         sb_l1_tail_i,
  input  sb_ptr_t                         sb_l1_head_i,

  // Drain tag copy (D0) and line state (D1)
  output logic                            tag_rd_en_o,
  output logic [SetWidth-1:0]             tag_rd_set_o,
  input  logic [L1Ways-1:0][TagWidth-1:0] tag_rd_data_i,
  output logic [SetWidth-1:0]             d1_set_o,
  output line_addr_t                      d1_line_o,
  input  set_state_t                      set_state_i,
  input  logic                            d1_hold_i,

  // Miss hand-off
  output logic                            miss_valid_o,
  output miss_t                           miss_o,
  input  logic                            miss_ack_i,

  // Bank write and line state (D2)
  output logic                            bank_wr_valid_o,
  output logic [SetWidth-1:0]             bank_wr_set_o,
  output logic                            bank_wr_half_o,
  output logic [1:0]                      bank_wr_bank_o,
  output l1_way_t                         bank_wr_way_o,
  output word_t                           bank_wr_data_o,
  output byte_mask_t                      bank_wr_mask_o,
  output logic                            state_wr_set_w_o,

  // Ways the fill must not choose
  output logic                            d2_busy_o,
  output logic [SetWidth-1:0]             d2_set_o,
  output l1_way_t                         d2_way_o,
  output logic                            push_busy_o,
  output logic [SetWidth-1:0]             push_set_o,
  output l1_way_t                         push_way_o,

  // Missed drain offered to the fill of its line
  output logic                            merge_armed_o,
  output line_addr_t                      merge_line_o,
  output logic [WordIdxWidth-1:0]         merge_word_o,
  output word_t                           merge_data_o,
  output byte_mask_t                      merge_mask_o,
  output logic                            merge_tx_o,
  input  logic                            merge_install_i,
  input  logic                            merge_kill_i,
  input  logic                            fill_end_valid_i,
  input  line_addr_t                      fill_end_line_i,
  output logic                            l1_sb_merge_valid_o,
  output sb_ptr_t                         l1_sb_merge_ptr_o,

  // Probe action on a way, cancels the clean mark of a push it takes or downgrades
  input  logic                            act_valid_i,
  input  logic [SetWidth-1:0]             act_set_i,
  input  l1_way_t                         act_way_i,
  input  probe_action_e                   act_action_i,

  // Push line read
  output logic                            line_rd_req_o,
  input  logic                            line_rd_gnt_i,
  input  logic                            line_rd_done_i,
  input  line_data_t                      line_rd_data_i,

  // Clean-copy push
  output logic                            l1_l2_push_valid_o,
  input  logic                            l2_l1_push_ready_i,
  output push_t                           l1_l2_push_o,
  input  logic                            l2_l1_push_rsp_valid_i,
  input  push_rsp_t                       l2_l1_push_rsp_i,
  output logic                            clean_valid_o
);

  typedef enum logic [1:0] {
    DecWrite = 2'd0,
    DecMiss  = 2'd1,
    DecRetry = 2'd2,
    DecDrop  = 2'd3
  } decision_e;

  typedef struct packed {
    word_addr_t addr;
    byte_mask_t mask;
    word_t      data;
    logic       tx;
    sb_ptr_t    ptr;
  } missed_t;

  typedef enum logic [1:0] {
    PushIdle = 2'd0,
    PushRead = 2'd1,
    PushSend = 2'd2,
    PushWait = 2'd3
  } push_state_e;

  typedef struct packed {
    drain_req_t          req;
    logic [SetWidth-1:0] set;
    l1_way_t             way;
    decision_e           decision;
    logic                tx_write;
    logic                squashed;
    logic                abort_seen;
  } d2_entry_t;

  // ===========================================================================
  // D0 accept and tag read
  // ===========================================================================

  logic       d1_valid_q;
  drain_req_t d1_req_q;
  logic       ready_q;
  logic       accept;

  // Ready is low in the cycle after a drain write refused a fill beat. The two
  // drains already past D0 can refuse it twice more, and then the fill writes.
  // Ready comes straight from a flop to keep the store buffer send path short.
  assign l1_sb_drain_ready_o = ready_q;
  assign accept              = sb_l1_drain_valid_i && l1_sb_drain_ready_o;
  assign tag_rd_en_o         = accept;
  assign tag_rd_set_o        = sb_l1_drain_i.addr[WordIdxWidth +: SetWidth];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d1_valid_q <= 1'b0;
      ready_q    <= 1'b0;
    end else begin
      d1_valid_q <= accept;
      ready_q    <= init_done_i && !fill_wr_refused_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d1_req_q <= '0;
    end else if (accept) begin
      d1_req_q <= sb_l1_drain_i;
    end
  end

  // ===========================================================================
  // D1 permission check
  // ===========================================================================

  logic      d2_valid_q;
  d2_entry_t d2_q;
  logic      d2_fail;
  logic      squash_q;
  sb_ptr_t   squash_ptr_q;
  logic      squash_live;

  push_state_e         push_state_q;
  logic [SetWidth-1:0] push_set_q;
  l1_way_t             push_way_q;
  line_addr_t          push_line_q;
  logic                push_clean_q;

  line_addr_t d1_line;
  way_mask_t  hit_ways;
  logic       hit;
  l1_way_t    hit_way;
  mesi_e      hit_mesi;
  logic       hit_write_set;
  logic       hit_leaving;
  logic       tx_current;
  logic       squash;
  logic       writable;
  logic       tx_write;
  logic       need_push;
  logic       push_start;
  decision_e  decision;

  assign d1_line   = word_to_line(d1_req_q.addr);
  assign d1_line_o = d1_line;
  assign d1_set_o  = d1_line[SetWidth-1:0];

  // Take the M and W of a D2 write to the same way as made, because that write lands at this
  // edge and the line state read here does not show it yet
  logic d2_same_way;

  always_comb begin
    for (int unsigned way = 0; way < L1Ways; way++) begin
      hit_ways[way] = (set_state_i[way].state != MesiI)
                      && (tag_rd_data_i[way] == d1_line[LineAddrWidth-1:SetWidth]);
    end
    hit           = |hit_ways;
    hit_way       = way_first(hit_ways);
    d2_same_way   = hit && d2_valid_q && (d2_q.decision == DecWrite)
                    && (d2_q.set == d1_line[SetWidth-1:0]) && (d2_q.way == hit_way);
    hit_mesi      = d2_same_way ? MesiM : set_state_i[hit_way].state;
    hit_write_set = set_state_i[hit_way].write_set || (d2_same_way && d2_q.tx_write);
    hit_leaving   = set_state_i[hit_way].leaving;
  end

  // Entry still held by the store buffer (head <= ptr < tail)
  assign squash_live = ((squash_ptr_q - sb_l1_head_i) < (sb_l1_tail_i - sb_l1_head_i));

  // A dead entry resent by the store buffer may have waited long enough for its
  // epoch value to come round again, so its dead flag decides
  assign tx_current = tx_active_i && (d1_req_q.epoch == tx_epoch_i) && !d1_req_q.dead;
  assign squash     = (squash_q && squash_live && (d1_req_q.ptr != squash_ptr_q)) || d2_fail;
  assign writable   = hit && ((hit_mesi == MesiE) || (hit_mesi == MesiM));
  assign tx_write   = d1_req_q.tx || (hit_write_set && tx_active_i);
  assign need_push  = d1_req_q.tx && (hit_mesi == MesiM) && !hit_write_set;

  always_comb begin
    decision     = DecRetry;
    miss_valid_o = 1'b0;
    push_start   = 1'b0;
    if (squash) begin
      decision = DecRetry;
    end else if (d1_req_q.tx && !tx_current) begin
      decision = DecDrop;
    end else if (d1_hold_i || (push_state_q != PushIdle) || (hit && hit_leaving)) begin
      decision = DecRetry;
    end else if (writable) begin
      if (need_push) begin
        decision   = DecRetry;
        push_start = 1'b1;
      end else begin
        decision = DecWrite;
      end
    end else if (d1_req_q.own_open) begin
      // Its ownership request is still open in the L2, so the store buffer waits
      // for it instead of taking a miss entry that would wait behind it
      decision = DecRetry;
    end else begin
      miss_valid_o = 1'b1;
      decision     = miss_ack_i ? DecMiss : DecRetry;
    end
    miss_valid_o = miss_valid_o && d1_valid_q;
    push_start   = push_start && d1_valid_q;
  end

  always_comb begin
    miss_o          = '0;
    miss_o.line     = d1_line;
    miss_o.word     = d1_req_q.addr[WordIdxWidth-1:0];
    miss_o.kind     = MissDrain;
    miss_o.req      = hit ? ReqUpgrade : ReqGetX;
    miss_o.tx       = d1_req_q.tx;
    miss_o.epoch    = d1_req_q.epoch;
  end

  // ===========================================================================
  // Missed drain written by its fill
  // ===========================================================================

  // The store buffer sends nothing after a miss until the missed entry is woken, so at
  // most one missed drain is waiting. The fill of its line writes the store with the
  // install, and the entry is then done without being sent again. A FwdGetS that
  // arrives after the CompAck therefore always finds the store in the line.
  logic       missed_q;
  logic       missed_live_q;
  missed_t    missed_req_q;
  logic       missed_pass;
  logic       merge_done;

  // The first fill of the line to end after the miss ends the offer, installed or
  // cancelled, merged or not. A later fill of the line may come while the woken drain
  // is already on its way again.
  assign missed_pass = (d1_valid_q && (d1_line == word_to_line(missed_req_q.addr))
                        && (decision != DecRetry))
                       || (fill_end_valid_i && (fill_end_line_i == word_to_line(missed_req_q.addr)));
  assign merge_done  = merge_install_i && !merge_kill_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      missed_q            <= 1'b0;
      missed_live_q       <= 1'b0;
      l1_sb_merge_valid_o <= 1'b0;
    end else begin
      if (d1_valid_q && (decision == DecMiss)) begin
        missed_q <= 1'b1;
      end else if (missed_pass) begin
        missed_q <= 1'b0;
      end

      // A transactional store is written only by the transaction that missed, and a miss
      // taken in the cycle that transaction ends is dead already
      if (d1_valid_q && (decision == DecMiss)) begin
        missed_live_q <= !(d1_req_q.tx && (abort_clear_i || commit_clear_i));
      end else if (missed_req_q.tx && (abort_clear_i || commit_clear_i)) begin
        missed_live_q <= 1'b0;
      end

      l1_sb_merge_valid_o <= merge_done;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      missed_req_q <= '0;
    end else if (d1_valid_q && (decision == DecMiss)) begin
      missed_req_q <= '{
        addr: d1_req_q.addr,
        mask: d1_req_q.mask,
        data: d1_req_q.data,
        tx:   d1_req_q.tx,
        ptr:  d1_req_q.ptr
      };
    end
  end

  assign merge_armed_o     = missed_q && missed_live_q;
  assign merge_line_o      = word_to_line(missed_req_q.addr);
  assign merge_word_o      = missed_req_q.addr[WordIdxWidth-1:0];
  assign merge_data_o      = missed_req_q.data;
  assign merge_mask_o      = missed_req_q.mask;
  assign merge_tx_o        = missed_req_q.tx;
  assign l1_sb_merge_ptr_o = missed_req_q.ptr;

  // ===========================================================================
  // D2 masked write and answer
  // ===========================================================================

  drain_status_e final_status;
  logic          write_now;

  always_comb begin
    unique case (d2_q.decision)
      DecWrite: final_status = DrainDone;
      DecMiss:  final_status = DrainMiss;
      DecDrop:  final_status = DrainDrop;
      default:  final_status = DrainRetry;
    endcase
    // An abort between the check and the write discards a transactional write
    if ((d2_q.decision == DecWrite) && d2_q.tx_write
        && (d2_q.abort_seen || abort_clear_i)) begin
      final_status = d2_q.req.tx ? DrainDrop : DrainRetry;
    end
  end

  assign write_now = d2_valid_q && (final_status == DrainDone);
  assign d2_fail   = d2_valid_q && !d2_q.squashed
                     && ((final_status == DrainMiss) || (final_status == DrainRetry));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d2_valid_q              <= 1'b0;
      l1_sb_drain_rsp_valid_o <= 1'b0;
      squash_q                <= 1'b0;
    end else begin
      d2_valid_q              <= d1_valid_q;
      l1_sb_drain_rsp_valid_o <= d2_valid_q;

      // Later drains are retried until the failed one is sent again
      if (d2_fail) begin
        squash_q <= 1'b1;
      end else if (d1_valid_q && squash_q && (d1_req_q.ptr == squash_ptr_q)) begin
        squash_q <= 1'b0;
      end else if (squash_q && !squash_live) begin
        squash_q <= 1'b0;
      end else if (merge_done) begin
        squash_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d2_q <= '0;
    end else if (d1_valid_q) begin
      d2_q.req        <= d1_req_q;
      d2_q.set        <= d1_line[SetWidth-1:0];
      d2_q.way        <= hit_way;
      d2_q.decision   <= decision;
      // A commit at D1 ends the write set before the write at D2
      d2_q.tx_write   <= tx_write && !commit_clear_i;
      d2_q.squashed   <= squash;
      d2_q.abort_seen <= abort_clear_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      squash_ptr_q <= '0;
    end else if (d2_fail) begin
      squash_ptr_q <= d2_q.req.ptr;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l1_sb_drain_rsp_o <= '0;
    end else if (d2_valid_q) begin
      l1_sb_drain_rsp_o.ptr    <= d2_q.req.ptr;
      l1_sb_drain_rsp_o.status <= final_status;
    end
  end

  assign bank_wr_valid_o  = write_now;
  assign bank_wr_set_o    = d2_q.set;
  assign bank_wr_half_o   = d2_q.req.addr[2];
  assign bank_wr_bank_o   = d2_q.req.addr[1:0];
  assign bank_wr_way_o    = d2_q.way;
  assign bank_wr_data_o   = d2_q.req.data;
  assign bank_wr_mask_o   = d2_q.req.mask;
  assign state_wr_set_w_o = d2_q.tx_write;

  assign d2_busy_o = d2_valid_q && (d2_q.decision == DecWrite);
  assign d2_set_o  = d2_q.set;
  assign d2_way_o  = d2_q.way;

  // ===========================================================================
  // Clean-copy push
  // ===========================================================================

  logic       push_read_pending_q;
  line_data_t push_data_q;
  logic       push_answer;
  logic       act_changes;
  logic       act_on_new_push;
  logic       act_on_push;

  // Only an act that takes or downgrades the line changes what the pushed
  // copy stands for. A Nack, capacity or redo act leaves the line as it is,
  // so the mark stays, or a stream of Nacked forwards would cancel every push.
  assign act_changes = act_valid_i && (act_action_i != ProbeNone);

  // A probe action in the cycle that starts a push names the new push's line
  // (set and way of the D1 look); after that cycle it names the held one. No
  // push is held while idle, so the held set and way, which have no reset,
  // are not compared then.
  assign act_on_new_push = act_changes && (act_set_i == d1_line[SetWidth-1:0])
                           && (act_way_i == hit_way);
  assign act_on_push     = act_changes && (push_state_q != PushIdle)
                           && (act_set_i == push_set_q) && (act_way_i == push_way_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_state_q        <= PushIdle;
      push_read_pending_q <= 1'b0;
      push_clean_q        <= 1'b0;
    end else begin
      unique case (push_state_q)
        PushIdle: begin
          if (push_start) begin
            push_state_q        <= PushRead;
            push_read_pending_q <= 1'b1;
            push_clean_q        <= !act_on_new_push;
          end
        end
        PushRead: begin
          if (line_rd_gnt_i) begin
            push_read_pending_q <= 1'b0;
          end
          if (line_rd_done_i) begin
            push_state_q <= PushSend;
          end
        end
        PushSend: begin
          if (l2_l1_push_ready_i) begin
            push_state_q <= l2_l1_push_rsp_valid_i ? PushIdle : PushWait;
          end
        end
        PushWait: begin
          if (l2_l1_push_rsp_valid_i) begin
            push_state_q <= PushIdle;
          end
        end
      endcase

      // An act that takes or downgrades the line keeps the answer from marking it clean
      if (act_on_push) begin
        push_clean_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_start && (push_state_q == PushIdle)) begin
      push_set_q  <= d1_line[SetWidth-1:0];
      push_way_q  <= hit_way;
      push_line_q <= d1_line;
    end
    if ((push_state_q == PushRead) && line_rd_done_i) begin
      push_data_q <= line_rd_data_i;
    end
  end

  assign line_rd_req_o = push_read_pending_q;

  assign l1_l2_push_valid_o = (push_state_q == PushSend);
  assign l1_l2_push_o.line  = push_line_q;
  assign l1_l2_push_o.data  = push_data_q;

  // The L2 may answer in the cycle it takes the push
  assign push_answer   = l2_l1_push_rsp_valid_i
                         && ((push_state_q == PushWait)
                             || ((push_state_q == PushSend) && l2_l1_push_ready_i));
  assign clean_valid_o = push_answer && l2_l1_push_rsp_i.accepted && push_clean_q
                         && (l2_l1_push_rsp_i.line == push_line_q);

  assign push_busy_o = (push_state_q != PushIdle);
  assign push_set_o  = push_set_q;
  assign push_way_o  = push_way_q;

endmodule
