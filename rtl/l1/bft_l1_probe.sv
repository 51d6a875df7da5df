// =============================================================================
// bft_l1_probe.sv : probe look, line locks and probe action
// =============================================================================

module bft_l1_probe
  import bft_pkg::*;
  import bft_l1_pkg::*;
#(
  parameter int unsigned L1Sets = L1SetsFull,
  localparam int unsigned SetWidth = (L1Sets > 1) ? $clog2(L1Sets) : 1,
  localparam int unsigned TagWidth = LineAddrWidth - SetWidth,
  localparam int unsigned NumLocks = ProbeLocks
) (
  input  logic                            clk_i,
  input  logic                            rst_ni,
  input  logic                            init_done_i,

  // Look, answered the next cycle
  input  logic                            snp_l1_look_valid_i,
  output logic                            l1_snp_look_ready_o,
  input  probe_look_t                     snp_l1_look_i,
  output logic                            l1_snp_look_valid_o,
  output probe_look_rsp_t                 l1_snp_look_o,

  // Act on the named lock
  input  logic                            snp_l1_act_valid_i,
  output logic                            l1_snp_act_ready_o,
  input  probe_act_t                      snp_l1_act_i,
  output logic                            l1_snp_act_valid_o,
  output probe_act_rsp_t                  l1_snp_act_o,
  output beat_t                           l1_snp_act_beat_o,

  // Probe tag copy, shared with the fill look-up
  output logic                            tag_rd_en_o,
  output logic [SetWidth-1:0]             tag_rd_set_o,
  input  logic [L1Ways-1:0][TagWidth-1:0] tag_rd_data_i,

  // Line state of the looked line (look) and of the acting lock (act)
  output logic [SetWidth-1:0]             look_set_o,
  output line_addr_t                      look_line_o,
  input  set_state_t                      look_state_i,
  input  logic                            look_pending_read_i,
  output logic [SetWidth-1:0]             act_set_o,
  input  set_state_t                      act_state_i,

  // Victim taken by the L2
  input  logic                            gone_valid_i,
  input  logic [SetWidth-1:0]             gone_set_i,
  input  l1_way_t                         gone_way_i,

  // Locks seen by loads, drains and the fill
  output logic [NumLocks-1:0]             lock_valid_o,
  output line_addr_t [NumLocks-1:0]       lock_line_o,
  output logic [NumLocks-1:0]             lock_hit_o,
  output l1_way_t [NumLocks-1:0]          lock_way_o,
  output logic                            look_fire_o,

  // Action applied to the line state
  output logic                            act_apply_o,
  output l1_way_t                         act_way_o,
  output probe_action_e                   act_action_o,

  // Granted fill of the acted line cancelled
  output logic                            act_cancel_o,
  output line_addr_t                      act_line_o,

  // Line read for dirty data
  input  logic                            line_rd_idle_i,
  output logic                            line_rd_req_o,
  output l1_way_t                         line_rd_way_o,
  input  logic                            line_rd_done_i,
  input  line_data_t                      line_rd_data_i
);

  typedef struct packed {
    line_addr_t line;
    logic       resolved;
    logic       hit;
    l1_way_t    way;
  } lock_t;

  // ===========================================================================
  // Lock table
  // ===========================================================================

  logic [NumLocks-1:0]     valid_q;
  lock_t [NumLocks-1:0]    lock_q;

  logic [NumLocks-1:0]     free_lock;
  probe_lock_t             new_lock;
  logic                    look_fire;
  logic                    act_fire;
  /* verilator lint_off UNUSEDSIGNAL */
  // The act carries its line and way, so only the hit flag is read here
  lock_t                   acting;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                    look_valid_q;
  probe_lock_t             look_lock_q;
  probe_tag_t              look_tag_q;
  line_addr_t              look_line_q;

  // Locks free in any order, so a look takes the lowest free one
  bft_fp_arb #(
    .Num (NumLocks)
  ) u_lock_arb (
    .req_i (~valid_q),
    .gnt_o (free_lock)
  );

  always_comb begin
    new_lock = '0;
    for (int lock = NumLocks - 1; lock >= 0; lock--) begin
      if (free_lock[lock]) begin
        new_lock = probe_lock_t'(lock);
      end
    end
  end

  assign acting = lock_q[snp_l1_act_i.lock];

  assign l1_snp_look_ready_o = init_done_i && (valid_q != '1);
  assign look_fire           = snp_l1_look_valid_i && l1_snp_look_ready_o;
  assign look_fire_o         = look_fire;
  assign tag_rd_en_o         = look_fire;
  assign tag_rd_set_o        = snp_l1_look_i.line[SetWidth-1:0];

  // ===========================================================================
  // Look answer
  // ===========================================================================

  way_mask_t  hit_ways;
  logic       hit;
  l1_way_t    hit_way;

  assign look_set_o  = look_line_q[SetWidth-1:0];
  assign look_line_o = look_line_q;

  // A victim taken by the L2 in the answer cycle is already absent
  always_comb begin
    for (int unsigned way = 0; way < L1Ways; way++) begin
      hit_ways[way] = (look_state_i[way].state != MesiI)
                      && (tag_rd_data_i[way] == look_line_q[LineAddrWidth-1:SetWidth])
                      && !(gone_valid_i && (gone_set_i == look_set_o)
                           && (gone_way_i == l1_way_t'(way)));
    end
    hit       = |hit_ways;
    hit_way   = way_first(hit_ways);
  end

  assign l1_snp_look_valid_o     = look_valid_q;
  assign l1_snp_look_o.tag       = look_tag_q;
  assign l1_snp_look_o.lock      = look_lock_q;
  assign l1_snp_look_o.hit       = hit;
  assign l1_snp_look_o.way       = hit_way;
  assign l1_snp_look_o.state     = hit ? look_state_i[hit_way].state : MesiI;
  assign l1_snp_look_o.read_set  = (hit && look_state_i[hit_way].read_set) || look_pending_read_i;
  assign l1_snp_look_o.write_set = hit && look_state_i[hit_way].write_set;

  // ===========================================================================
  // Act
  // ===========================================================================

  logic           act_rsp_valid_q;
  probe_tag_t     act_tag_q;
  beat_t          beat_q;
  mesi_e          act_mesi;
  logic           act_hit;
  logic           act_dirty;

  // The act holds to the looked line. Once the L2 takes that line as a victim
  // the act finds it absent, so it never reaches a line that a fill installs
  // in the same way. Set and way come with the act from flops, and only the
  // lock's hit flag is read through the lock index, beside the set decode.
  assign act_set_o = snp_l1_act_i.line[SetWidth-1:0];
  assign act_mesi  = act_state_i[snp_l1_act_i.way].state;
  assign act_hit   = acting.hit && !(gone_valid_i && (gone_set_i == act_set_o)
                                     && (gone_way_i == snp_l1_act_i.way));
  assign act_dirty = act_hit && (act_mesi == MesiM) && snp_l1_act_i.read_data;

  // An act waits out the second cycle of any line read, so an act without
  // data is never answered in the cycle in which a line read ends
  assign l1_snp_act_ready_o = init_done_i && line_rd_idle_i;
  assign act_fire           = snp_l1_act_valid_i && l1_snp_act_ready_o;

  assign act_apply_o   = act_fire && act_hit;
  assign act_way_o     = snp_l1_act_i.way;
  assign act_action_o  = snp_l1_act_i.action;
  assign act_cancel_o  = act_fire && snp_l1_act_i.cancel_fill;
  assign act_line_o    = snp_l1_act_i.line;
  assign line_rd_req_o = act_fire && act_dirty;
  assign line_rd_way_o = snp_l1_act_i.way;

  // Dirty answer: beat 0 in the cycle the read ends, beat 1 the cycle after.
  // No act is taken in between, so the tag register still holds its tag.
  assign l1_snp_act_valid_o = act_rsp_valid_q || line_rd_done_i;
  assign l1_snp_act_o       = '{
    tag:   act_tag_q,
    dirty: line_rd_done_i,
    data:  line_rd_done_i ? line_rd_data_i[BeatWidth-1:0] : '0
  };
  assign l1_snp_act_beat_o  = beat_q;

  // ===========================================================================
  // Registers
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q         <= '0;
      look_valid_q    <= 1'b0;
      act_rsp_valid_q <= 1'b0;
    end else begin
      look_valid_q    <= look_fire;
      act_rsp_valid_q <= act_fire && !act_dirty;
      for (int unsigned lock = 0; lock < NumLocks; lock++) begin
        if (look_fire && free_lock[lock]) begin
          valid_q[lock] <= 1'b1;
        end else if (act_fire && (snp_l1_act_i.lock == probe_lock_t'(lock))) begin
          valid_q[lock] <= 1'b0;
        end
      end
    end
  end

  // Locks, look and act
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_q      <= '0;
      look_lock_q <= '0;
      look_tag_q  <= '0;
      act_tag_q   <= '0;
    end else begin
      if (look_fire) begin
        lock_q[new_lock].line     <= snp_l1_look_i.line;
        lock_q[new_lock].resolved <= 1'b0;
        look_lock_q               <= new_lock;
        look_tag_q                <= snp_l1_look_i.tag;
      end
      for (int unsigned lock = 0; lock < NumLocks; lock++) begin
        if (gone_valid_i && lock_q[lock].resolved && (lock_q[lock].way == gone_way_i)
            && (lock_q[lock].line[SetWidth-1:0] == gone_set_i)) begin
          lock_q[lock].hit <= 1'b0;
        end
      end
      if (look_valid_q) begin
        lock_q[look_lock_q].resolved <= 1'b1;
        lock_q[look_lock_q].hit      <= hit;
        lock_q[look_lock_q].way      <= hit_way;
      end
      if (act_fire) begin
        act_tag_q <= snp_l1_act_i.tag;
      end
    end
  end

  // Looked line and dirty beat
  always_ff @(posedge clk_i) begin
    if (look_fire) begin
      look_line_q <= snp_l1_look_i.line;
    end
    if (line_rd_done_i) begin
      beat_q <= line_rd_data_i[LineWidth-1:BeatWidth];
    end
  end

  // Only resolved looks mark a way. The fill chooses its way in the cycle
  // after its own tag read, which holds off any look, so no look is answered
  // in that cycle and the tag compare stays off the fill's way choice.
  always_comb begin
    for (int unsigned lock = 0; lock < NumLocks; lock++) begin
      lock_valid_o[lock] = valid_q[lock];
      lock_line_o[lock]  = lock_q[lock].line;
      lock_hit_o[lock]   = valid_q[lock] && lock_q[lock].resolved && lock_q[lock].hit;
      lock_way_o[lock]   = lock_q[lock].way;
    end
  end

endmodule
