// =============================================================================
// bft_store_buffer.sv : retired stores, forwarding, drain and ownership
// =============================================================================

module bft_store_buffer
  import bft_pkg::*;
(
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  logic                          init_done_i,
  // Only the active flag, the epoch and the abort pulse are used
  /* verilator lint_off UNUSEDSIGNAL */
  input  tx_state_t                     tx_state_i,
  input  gang_t                         ac_gang_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                          cp_sb_window_i,

  // Core store port
  input  logic                          core_sb_st_valid_i,
  output logic                          sb_core_st_ready_o,
  input  st_req_t                       core_sb_st_i,

  // Forwarding to the load pipelines
  input  logic     [NumLoadPorts-1:0]   l1_sb_fwd_valid_i,
  input  fwd_req_t [NumLoadPorts-1:0]   l1_sb_fwd_i,
  output fwd_rsp_t [NumLoadPorts-1:0]   sb_l1_fwd_o,
  output sb_ptr_t                       sb_l1_tail_o,
  output sb_ptr_t                       sb_l1_head_o,

  // Drain to the L1
  output logic                          sb_l1_drain_valid_o,
  input  logic                          l1_sb_drain_ready_i,
  output drain_req_t                    sb_l1_drain_o,
  input  logic                          l1_sb_drain_rsp_valid_i,
  input  drain_rsp_t                    l1_sb_drain_rsp_i,
  input  logic                          l1m_sb_wake_i,
  input  logic                          l1_sb_merge_valid_i,
  // The wrap bit is compared by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  input  sb_ptr_t                       l1_sb_merge_ptr_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // Ownership requests to the L2
  output logic                          sb_l2_own_valid_o,
  input  logic                          l2_sb_own_ready_i,
  output own_req_t                      sb_l2_own_o,
  input  logic                          l2_sb_own_done_valid_i,
  input  line_addr_t                    l2_sb_own_done_i,

  // Status
  output logic                          sb_ac_tx_empty_o,
  output logic                          sb_ac_own_pending_o,
  output logic                          sb_apb_dropped_o
);

  localparam int unsigned IdxWidth  = SbPtrWidth - 1;
  localparam int unsigned WaitWidth = SbPtrWidth + 1;

  typedef logic [IdxWidth-1:0]        sb_idx_t;
  typedef logic [SbEntries-1:0]       sb_vec_t;
  typedef logic signed [WaitWidth-1:0] miss_wait_t;

  // ===========================================================================
  // State
  // ===========================================================================

  // Entry payload, not reset
  word_addr_t addr_q  [SbEntries];
  byte_mask_t mask_q  [SbEntries];
  word_t      data_q  [SbEntries];

  // Entry transaction and epoch
  logic       tx_q    [SbEntries];
  epoch_t     epoch_q [SbEntries];

  // Entry control
  sb_vec_t    dead_q;
  sb_vec_t    done_q;
  sb_vec_t    sent_q;
  sb_vec_t    own_sent_q;
  sb_vec_t    own_want_q;
  sb_vec_t    own_busy_q;

  // Pointers
  sb_ptr_t    head_q;
  sb_ptr_t    tail_q;
  sb_ptr_t    send_q;

  // Drain recovery
  logic       fail_q;
  sb_ptr_t    rewind_q;
  miss_wait_t miss_wait_q;
  logic       hold_q;
  logic       resend_q;
  logic       held_own_q;
  logic       held_dead_q;

  // Outputs
  logic       own_valid_q;
  own_req_t   own_q;
  fwd_rsp_t   fwd_q [NumLoadPorts];

  // ===========================================================================
  // Occupancy and age
  // ===========================================================================

  sb_ptr_t count;
  sb_idx_t head_idx;
  sb_idx_t tail_idx;
  sb_idx_t send_idx;
  sb_idx_t position [SbEntries];
  sb_vec_t occupied;
  sb_vec_t live;

  assign count    = tail_q - head_q;
  assign head_idx = head_q[IdxWidth-1:0];
  assign tail_idx = tail_q[IdxWidth-1:0];
  assign send_idx = send_q[IdxWidth-1:0];

  // Occupancy and age are kept in flops, set at the write and cleared at the
  // retire, to keep the pointer arithmetic off the ownership and forwarding
  // paths. Position counts from the head and is left to the forwarding window.
  sb_vec_t occupied_q;
  sb_vec_t younger_q [SbEntries];
  sb_vec_t younger [SbEntries];

  always_comb begin
    for (int unsigned entry = 0; entry < SbEntries; entry++) begin
      position[entry] = sb_idx_t'(entry) - head_idx;
      occupied[entry] = occupied_q[entry];
      live[entry]     = occupied[entry] && !dead_q[entry] && !done_q[entry];
      younger[entry]  = younger_q[entry];
    end
  end

  // ===========================================================================
  // Store acceptance
  // ===========================================================================

  logic st_fire;
  logic st_drop;
  logic st_write;

  assign sb_core_st_ready_o = init_done_i && (count != sb_ptr_t'(SbEntries));
  assign st_fire            = core_sb_st_valid_i && sb_core_st_ready_o;

  // A transactional store inside the restart window belongs to the aborted
  // transaction, even while it is still active between the acceptance of an
  // abort command and the abort pulse, so it is dropped at once.
  assign st_drop  = st_fire && core_sb_st_i.tx &&
                    (!tx_state_i.active || ac_gang_i.abort_clear || cp_sb_window_i);
  assign st_write = st_fire && !st_drop;

  always_ff @(posedge clk_i) begin
    if (st_write) begin
      addr_q[tail_idx] <= core_sb_st_i.addr;
      mask_q[tail_idx] <= core_sb_st_i.mask;
      data_q[tail_idx] <= core_sb_st_i.data;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned entry = 0; entry < SbEntries; entry++) begin
        tx_q[entry]    <= 1'b0;
        epoch_q[entry] <= '0;
      end
    end else if (st_write) begin
      tx_q[tail_idx]    <= core_sb_st_i.tx;
      epoch_q[tail_idx] <= tx_state_i.epoch;
    end
  end

  // The register block takes the event in its own register
  assign sb_apb_dropped_o = st_drop;

  // ===========================================================================
  // Ownership requests
  // ===========================================================================

  sb_vec_t    own_match;
  sb_vec_t    own_pending;
  sb_vec_t    own_first;
  sb_vec_t    own_taken;
  logic       own_needed;
  logic       own_free;
  logic       own_from_store;
  logic       own_load;
  logic       own_wait;
  own_req_t   own_next;

  // A line is claimed by an entry whose request has left, or by a live entry still
  // waiting to send one.
  always_comb begin
    for (int unsigned entry = 0; entry < SbEntries; entry++) begin
      own_pending[entry] = own_want_q[entry] && live[entry];
      own_match[entry]   = occupied[entry] && (own_sent_q[entry] || own_pending[entry]) &&
                           (word_to_line(addr_q[entry]) == word_to_line(core_sb_st_i.addr));
    end
  end

  // Oldest waiting entry. A transactional entry is passed over in the abort cycle.
  always_comb begin
    for (int unsigned entry = 0; entry < SbEntries; entry++) begin
      own_first[entry] = own_pending[entry] &&
                         !(ac_gang_i.abort_clear && tx_q[entry]) &&
                         ((own_pending & ~younger[entry] & ~(sb_vec_t'(1) << entry)) == '0);
    end
  end

  // The new store goes straight to the output only when no older entry waits
  assign own_needed     = st_write && (own_match == '0);
  assign own_free       = !own_valid_q || l2_sb_own_ready_i;
  assign own_from_store = own_needed && (own_pending == '0);
  assign own_load       = own_free && ((own_first != '0) || own_from_store);
  assign own_wait       = own_needed && !(own_free && own_from_store);
  assign own_taken      = (own_free && !own_from_store) ? own_first : '0;

  always_comb begin
    own_next = '0;
    if (own_from_store) begin
      own_next.line  = word_to_line(core_sb_st_i.addr);
      own_next.tx    = core_sb_st_i.tx;
      own_next.epoch = tx_state_i.epoch;
    end else begin
      for (int unsigned entry = 0; entry < SbEntries; entry++) begin
        if (own_first[entry]) begin
          own_next.line  = word_to_line(addr_q[entry]);
          own_next.tx    = tx_q[entry];
          own_next.epoch = epoch_q[entry];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_valid_q <= 1'b0;
    end else if (own_load) begin
      own_valid_q <= 1'b1;
    end else if (l2_sb_own_ready_i) begin
      own_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_q <= '0;
    end else if (own_load) begin
      own_q <= own_next;
    end
  end

  assign sb_l2_own_valid_o = own_valid_q;
  assign sb_l2_own_o       = own_q;

  // Ownership request of the last ended transaction, held until its L2 pass
  // allocates or drops it. Only the epoch just ended can match, because the
  // epoch cannot advance again before the restart that waits on this.
  assign sb_ac_own_pending_o = own_valid_q && own_q.tx &&
                               (own_q.epoch == epoch_t'(tx_state_i.epoch - 1'b1));

  // ===========================================================================
  // Drain
  // ===========================================================================

  logic       send_occupied;
  logic       send_skip;
  logic       drain_fire;
  logic       rsp_fail;
  logic       rsp_miss;
  logic       resume;
  logic       retire;
  sb_idx_t    rsp_idx;

  assign send_occupied = (send_q != tail_q);

  // The entry on offer stays on offer until taken, even if an abort kills it meanwhile.
  // The L1 then drops it by its epoch. After a failed drain the failed entry is always
  // sent first, dead or not, because the L1 squashes every drain until it sees it again.
  // A dead entry carries its dead flag, since the resend may come any number of epochs
  // later.
  assign sb_l1_drain_valid_o = hold_q || resend_q ||
                               (init_done_i && !fail_q && send_occupied &&
                                !dead_q[send_idx] && !done_q[send_idx]);
  assign send_skip  = !hold_q && !resend_q && !fail_q && send_occupied &&
                      (dead_q[send_idx] || done_q[send_idx]);
  assign drain_fire = sb_l1_drain_valid_o && l1_sb_drain_ready_i;

  always_comb begin
    sb_l1_drain_o.addr     = addr_q[send_idx];
    sb_l1_drain_o.mask     = mask_q[send_idx];
    sb_l1_drain_o.data     = data_q[send_idx];
    sb_l1_drain_o.tx       = tx_q[send_idx];
    sb_l1_drain_o.epoch    = epoch_q[send_idx];
    sb_l1_drain_o.ptr      = send_q;
    sb_l1_drain_o.own_open = hold_q ? held_own_q : own_busy_q[send_idx];
    sb_l1_drain_o.dead     = hold_q ? held_dead_q : dead_q[send_idx];
  end

  // The flags are kept as first offered while the drain waits for ready
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_own_q  <= 1'b0;
      held_dead_q <= 1'b0;
    end else if (!hold_q) begin
      held_own_q  <= own_busy_q[send_idx];
      held_dead_q <= dead_q[send_idx];
    end
  end

  // Drain answers
  assign rsp_idx  = l1_sb_drain_rsp_i.ptr[IdxWidth-1:0];
  assign rsp_miss = l1_sb_drain_rsp_valid_i && (l1_sb_drain_rsp_i.status == DrainMiss);
  assign rsp_fail = rsp_miss ||
                    (l1_sb_drain_rsp_valid_i && (l1_sb_drain_rsp_i.status == DrainRetry));

  // Resend only once every drain in flight has been answered and each miss has
  // been woken, so no entry is ever in flight twice. A live failed entry also waits
  // for its own ownership request to end. The L1 answers such a drain retry instead
  // of holding a miss entry behind that request in the L2.
  sb_idx_t rewind_idx;

  assign rewind_idx = rewind_q[IdxWidth-1:0];
  assign resume     = fail_q && !hold_q && (sent_q == '0) && (miss_wait_q <= 0) &&
                      !(own_busy_q[rewind_idx] && !dead_q[rewind_idx]);

  // The head moves by at most one entry per cycle, because a queued load waits
  // for the head to reach the tail it recorded.
  assign retire = (count != '0) &&
                  (done_q[head_idx] || dead_q[head_idx]) &&
                  !sent_q[head_idx] &&
                  !((hold_q || resend_q) && (send_q == head_q)) &&
                  !(fail_q && (rewind_q == head_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
    end else begin
      hold_q <= sb_l1_drain_valid_o && !l1_sb_drain_ready_i;
    end
  end

  // A missed entry that its fill wrote is done, so the send pointer steps over it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resend_q <= 1'b0;
    end else if (resume || drain_fire) begin
      resend_q <= resume && !done_q[rewind_idx];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_q   <= 1'b0;
      rewind_q <= '0;
    end else if (resume) begin
      fail_q <= 1'b0;
    end else if (rsp_fail && !fail_q) begin
      fail_q   <= 1'b1;
      rewind_q <= l1_sb_drain_rsp_i.ptr;
    end
  end

  // Misses not yet woken; a wake may arrive ahead of its miss answer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      miss_wait_q <= '0;
    end else if (rsp_miss != l1m_sb_wake_i) begin
      miss_wait_q <= rsp_miss ? miss_wait_q + 1'b1 : miss_wait_q - 1'b1;
    end
  end

  // ===========================================================================
  // Pointers
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q <= '0;
    end else if (st_write) begin
      tail_q <= tail_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
    end else if (retire) begin
      head_q <= head_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      send_q <= '0;
    end else if (resume) begin
      send_q <= rewind_q;
    end else if (drain_fire || send_skip) begin
      send_q <= send_q + 1'b1;
    end
  end

  assign sb_l1_tail_o = tail_q;
  assign sb_l1_head_o = head_q;

  // ===========================================================================
  // Entry control bits
  // ===========================================================================

  sb_vec_t new_onehot;
  sb_vec_t sent_onehot;
  sb_vec_t rsp_onehot;
  sb_vec_t merge_onehot;
  sb_vec_t tx_vec;

  always_comb begin
    for (int unsigned entry = 0; entry < SbEntries; entry++) begin
      new_onehot[entry]  = st_write && (tail_idx == sb_idx_t'(entry));
      sent_onehot[entry] = drain_fire && (send_idx == sb_idx_t'(entry));
      rsp_onehot[entry]  = l1_sb_drain_rsp_valid_i && (rsp_idx == sb_idx_t'(entry));
      merge_onehot[entry] = l1_sb_merge_valid_i &&
                            (l1_sb_merge_ptr_i[IdxWidth-1:0] == sb_idx_t'(entry));
      tx_vec[entry]      = tx_q[entry];
    end
  end

  // Occupancy and age matrix, bit other of row entry set when other is younger
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occupied_q <= '0;
    end else if (st_write || retire) begin
      occupied_q <= (occupied_q & ~(retire ? (sb_vec_t'(1) << head_idx) : '0)) | new_onehot;
    end
  end

  for (genvar entry = 0; entry < SbEntries; entry++) begin : gen_age
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        younger_q[entry] <= '0;
      end else if (st_write) begin
        younger_q[entry] <= new_onehot[entry] ? '0 : (younger_q[entry] | new_onehot);
      end
    end
  end

  // Aborted transactional entries stay in order, marked dead, and are never written
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dead_q <= '0;
    end else if (st_write || ac_gang_i.abort_clear) begin
      dead_q <= (dead_q | ({SbEntries{ac_gang_i.abort_clear}} & occupied & tx_vec)) &
                ~new_onehot;
    end
  end

  // Done and dropped answers and a write by the fill all free the entry
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= '0;
    end else if (st_write || l1_sb_drain_rsp_valid_i || l1_sb_merge_valid_i) begin
      done_q <= (done_q | (rsp_fail ? '0 : rsp_onehot) | merge_onehot) & ~new_onehot;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q <= '0;
    end else if (drain_fire || l1_sb_drain_rsp_valid_i) begin
      sent_q <= (sent_q & ~rsp_onehot) | sent_onehot;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_sent_q <= '0;
    end else if (st_write || own_load) begin
      own_sent_q <= (own_sent_q & ~new_onehot) | own_taken |
                    ((own_load && own_from_store) ? new_onehot : '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_want_q <= '0;
    end else if (st_write || own_load) begin
      own_want_q <= (own_want_q & ~new_onehot & ~own_taken) | (own_wait ? new_onehot : '0);
    end
  end

  // Open ownership requests, closed by the L2 report of their line
  sb_vec_t own_closed;

  always_comb begin
    for (int unsigned entry = 0; entry < SbEntries; entry++) begin
      own_closed[entry] = l2_sb_own_done_valid_i &&
                          (word_to_line(addr_q[entry]) == l2_sb_own_done_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_busy_q <= '0;
    end else if (st_write || own_load || l2_sb_own_done_valid_i) begin
      own_busy_q <= (own_busy_q & ~new_onehot & ~own_closed) | own_taken |
                    ((own_load && own_from_store) ? new_onehot : '0);
    end
  end

  assign sb_ac_tx_empty_o = ((live & tx_vec) == '0);

  // ===========================================================================
  // Forwarding
  // ===========================================================================

  for (genvar port = 0; port < NumLoadPorts; port++) begin : gen_fwd
    sb_ptr_t  distance;
    sb_vec_t  window;
    sb_vec_t  hit;
    sb_vec_t  byte_hit [ByteMaskWidth];
    fwd_rsp_t result;

    // A recorded tail outside the occupied range is stale and forwards nothing
    assign distance = l1_sb_fwd_i[port].tail - head_q;

    always_comb begin
      for (int unsigned entry = 0; entry < SbEntries; entry++) begin
        window[entry] = ({1'b0, position[entry]} < distance) && (distance <= count);
        hit[entry]    = window[entry] && live[entry] && !l1_sb_fwd_i[port].no_older &&
                        (addr_q[entry] == l1_sb_fwd_i[port].addr);
      end
    end

    // Youngest older store per byte
    always_comb begin
      result = '0;
      for (int unsigned lane = 0; lane < ByteMaskWidth; lane++) begin
        for (int unsigned entry = 0; entry < SbEntries; entry++) begin
          byte_hit[lane][entry] = hit[entry] && mask_q[entry][lane];
        end
        result.mask[lane] = (byte_hit[lane] != '0);
        for (int unsigned entry = 0; entry < SbEntries; entry++) begin
          if (byte_hit[lane][entry] && ((byte_hit[lane] & younger[entry]) == '0)) begin
            result.data[lane*8 +: 8] = result.data[lane*8 +: 8] | data_q[entry][lane*8 +: 8];
          end
        end
      end
    end

    // Loaded every cycle: the L1 stage reads it only in the cycle after the
    // issue, and the issue valid stays off the enable
    always_ff @(posedge clk_i) begin
      fwd_q[port] <= result;
    end

    assign sb_l1_fwd_o[port] = fwd_q[port];
  end

  // Unused since the result loads every cycle
  logic unused_fwd_valid;
  assign unused_fwd_valid = ^l1_sb_fwd_valid_i;

endmodule
