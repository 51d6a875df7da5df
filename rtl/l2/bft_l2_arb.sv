// =============================================================================
// bft_l2_arb.sv : P0 candidates and arbitration of the L2 pipeline
// =============================================================================

module bft_l2_arb
  import bft_pkg::*;
  import bft_l2_pkg::*;
#(
  parameter  int unsigned L2Sets   = L2SetsFull,
  localparam int unsigned NumOps   = 6
) (
  input  logic                        clk_i,
  input  logic                        rst_ni,
  input  logic                        init_done_i,

  // Candidates
  input  logic                        snoop_valid_i,
  input  line_addr_t                  snoop_line_i,
  input  logic                        fill_valid_i,
  input  line_addr_t                  fill_line_i,
  input  logic                        victim_valid_i,
  input  line_addr_t                  victim_line_i,
  input  logic                        push_valid_i,
  input  line_addr_t                  push_line_i,
  input  logic                        req_valid_i,
  input  line_addr_t                  req_line_i,
  input  logic                        own_valid_i,
  input  line_addr_t                  own_line_i,

  // Hazards
  input  logic                        fill_wait_i,
  input  logic                        fq_credit_i,
  input  logic                        p1_valid_i,
  input  l2_op_e                      p1_op_i,
  input  line_addr_t                  p1_line_i,
  input  logic                        p2_valid_i,
  input  l2_op_e                      p2_op_i,
  input  line_addr_t                  p2_line_i,
  input  logic                        wb_busy_i,
  input  line_addr_t                  wb_line_i,
  input  line_mark_t [SnpEntries-1:0] lock_i,

  // Snoops about to look up
  input  logic                        arrive_valid_i,
  input  line_addr_t                  arrive_line_i,
  input  logic [SnpEntries-1:0]       lookup_wait_i,

  // Grant
  output logic [NumOps-1:0]           grant_o,
  output logic                        p0_fire_o,
  output l2_op_e                      p0_op_o,
  output line_addr_t                  p0_line_o,
  output logic                        pass_ready_o,
  output logic                        lookup_hold_o,
  output logic                        lookup_hold_soon_o,
  output logic                        arrive_late_o
);

  localparam int unsigned SetWidth = $clog2(L2Sets);

  typedef logic [SetWidth-1:0] set_t;

  /* verilator lint_off UNUSEDSIGNAL */
  // The helper takes the set field of the line
  function automatic set_t set_of(line_addr_t line);
    return line[SetWidth-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Candidates
  // ===========================================================================

  line_addr_t        cand_line [NumOps];
  logic [NumOps-1:0] cand_valid;
  logic [NumOps-1:0] cand_ok;
  logic [NumOps-1:0] op_busy;

  assign cand_line[OpSnoop]  = snoop_line_i;
  assign cand_line[OpFill]   = fill_line_i;
  assign cand_line[OpVictim] = victim_line_i;
  assign cand_line[OpPush]   = push_line_i;
  assign cand_line[OpReq]    = req_line_i;
  assign cand_line[OpOwn]    = own_line_i;

  assign cand_valid[OpSnoop]  = snoop_valid_i;
  assign cand_valid[OpFill]   = fill_valid_i && !fill_wait_i && fq_credit_i;
  assign cand_valid[OpVictim] = victim_valid_i;
  assign cand_valid[OpPush]   = push_valid_i;
  assign cand_valid[OpReq]    = req_valid_i && fq_credit_i;
  assign cand_valid[OpOwn]    = own_valid_i;

  // A channel that is answered in P2 has one operation in P1 or P2 at a time;
  // snoop passes and buffered L1 requests are not limited
  always_comb begin
    op_busy = '0;
    if (p1_valid_i) begin
      op_busy[p1_op_i] = 1'b1;
    end
    if (p2_valid_i) begin
      op_busy[p2_op_i] = 1'b1;
    end
    op_busy[OpSnoop] = 1'b0;
    op_busy[OpReq]   = 1'b0;
  end

  // ===========================================================================
  // Hazard and lock checks
  // ===========================================================================

  // A request for a line that still sits in the writeback register waits, so
  // its PutM or PutE is sent on REQ first. A candidate waits while its set is
  // in P1 or P2. Behind a snoop pass in P2 only the same line waits, because a
  // pass changes just its own way and the next lookup of the set takes that
  // write from the bypass in P1. Other operations can evict or install a line
  // of the set, which the wait and writeback checks at P0 have not yet seen.
  logic              p2_snoop;
  logic              req_in_wb;
  logic              own_in_wb;
  logic [NumOps-1:0] cand_same_set;
  logic [NumOps-1:0] cand_line_locked;
  logic [NumOps-1:0] cand_set_locked;

  assign p2_snoop  = p2_op_i == OpSnoop;
  assign req_in_wb = wb_busy_i && (wb_line_i == cand_line[OpReq]);
  assign own_in_wb = wb_busy_i && (wb_line_i == cand_line[OpOwn]);

  always_comb begin
    for (int op = 0; op < NumOps; op++) begin
      cand_same_set[op]    = (p1_valid_i && (set_of(p1_line_i) == set_of(cand_line[op])))
                          || (p2_valid_i && (set_of(p2_line_i) == set_of(cand_line[op]))
                              && (!p2_snoop || (p2_line_i == cand_line[op])));
      cand_line_locked[op] = 1'b0;
      cand_set_locked[op]  = 1'b0;
      for (int entry = 0; entry < SnpEntries; entry++) begin
        cand_line_locked[op] |= lock_i[entry].valid
                             && (lock_i[entry].line == cand_line[op]);
        cand_set_locked[op]  |= lock_i[entry].valid
                             && (set_of(lock_i[entry].line) == set_of(cand_line[op]));
      end
    end
  end

  // Sets that a snoop lookup needs next
  logic [NumOps-1:0] cand_snoop_set;
  logic              hold_q;

  // Each lock mark carries its entry's line, locked or not
  always_comb begin
    for (int op = 0; op < NumOps; op++) begin
      cand_snoop_set[op] = arrive_valid_i && (set_of(arrive_line_i) == set_of(cand_line[op]));
      for (int entry = 0; entry < SnpEntries; entry++) begin
        cand_snoop_set[op] |= lookup_wait_i[entry]
                           && (set_of(lock_i[entry].line) == set_of(cand_line[op]));
      end
      cand_snoop_set[op] &= !hold_q;
    end
  end

  // An install may pick any line of its set, so fills wait while a snoop holds
  // one. An operation other than a snoop pass keeps its set from snoop lookups
  // for two cycles, so it waits while a snoop taken in this cycle or a waiting
  // lookup needs that set, unless the lookups are held for it.
  always_comb begin
    for (int op = 0; op < NumOps; op++) begin
      cand_ok[op] = init_done_i && cand_valid[op] && !op_busy[op] && !cand_same_set[op]
                 && !cand_snoop_set[op];
    end
    cand_ok[OpSnoop]  = init_done_i && cand_valid[OpSnoop] && !cand_same_set[OpSnoop];
    cand_ok[OpFill]   &= !cand_set_locked[OpFill];
    cand_ok[OpVictim] &= !cand_line_locked[OpVictim];
    cand_ok[OpPush]   &= !cand_line_locked[OpPush];
    cand_ok[OpReq]    &= !cand_line_locked[OpReq] && !req_in_wb;
    cand_ok[OpOwn]    &= !cand_line_locked[OpOwn] && !own_in_wb;
  end

  // ===========================================================================
  // Fixed-priority grant
  // ===========================================================================

  // A candidate that holds SNP or the lookups goes ahead of the other
  // candidates but snoop passes. Otherwise an L1 miss that retries until a
  // held snoop or lookup has gone could keep it out, with its count left
  // short of the lookup hold for lack of snoop passes.
  localparam logic [NumOps-1:0] SnoopMask = NumOps'(1) << OpSnoop;

  logic [NumOps-1:0] cand_starved;
  logic [NumOps-1:0] cand_pick;

  assign cand_pick = ((cand_ok & cand_starved) != '0) ? (cand_ok & (cand_starved | SnoopMask))
                                                      : cand_ok;

  bft_fp_arb #(
    .Num (NumOps)
  ) u_p0_arb (
    .req_i (cand_pick),
    .gnt_o (grant_o)
  );

  always_comb begin
    p0_op_o   = OpSnoop;
    p0_line_o = '0;
    for (int op = NumOps - 1; op >= 0; op--) begin
      if (grant_o[op]) begin
        p0_op_o = l2_op_e'(op);
      end
      p0_line_o |= {LineAddrWidth{grant_o[op]}} & cand_line[op];
    end
  end

  assign p0_fire_o    = grant_o != '0;
  assign pass_ready_o = init_done_i && !cand_same_set[OpSnoop];

  // A snoop taken now finds its set in P1 in the next cycle when P0 grants that
  // set now, and in P2 when an operation other than a snoop pass holds it in P1
  // or a snoop pass of its own line does
  assign arrive_late_o = arrive_valid_i
                      && ((p0_fire_o && (set_of(p0_line_o) == set_of(arrive_line_i)))
                          || (p1_valid_i && (p1_op_i != OpSnoop)
                              && (set_of(p1_line_i) == set_of(arrive_line_i)))
                          || (p1_valid_i && (p1_op_i == OpSnoop) && (p1_line_i == arrive_line_i)));

  // ===========================================================================
  // Starved fills, L1 victims, pushes and L1 requests
  // ===========================================================================

  // Snoop passes go first at P0, and a steady stream of lookups to one set
  // keeps that set in P1 and under a lock, so any other candidate can wait for
  // as long as the stream lasts. Once StarvePasses snoop passes have been
  // granted past a waiting candidate, the snoop handler holds its lookups
  // until the candidate is granted. Updates still pass, because they release
  // the locks that a candidate waits on.
  localparam int unsigned StarveWidth = $clog2(StarvePasses + 1);

  logic [StarveWidth-1:0] starve_q [NumOps];
  logic [StarveWidth-1:0] starve_d [NumOps];
  logic [NumOps-1:0]      starve_clear;
  logic [NumOps-1:0]      cand_waiting;
  logic                   hold_d;
  logic                   hold_soon_d;
  logic                   hold_soon_q;

  // A victim, push or ownership request stays valid until it leaves P2, so
  // its count restarts while it is in P1 or P2. An L1 miss or ownership
  // request also starts again from zero while its line is in the writeback
  // register, so that leaving that wait never raises the hold without the
  // early flag a pass ahead.
  assign starve_clear[OpSnoop]  = 1'b1;
  assign starve_clear[OpFill]   = grant_o[OpFill] || !fill_valid_i;
  assign starve_clear[OpVictim] = grant_o[OpVictim] || !victim_valid_i || op_busy[OpVictim];
  assign starve_clear[OpPush]   = grant_o[OpPush] || !push_valid_i || op_busy[OpPush];
  assign starve_clear[OpReq]    = grant_o[OpReq] || !req_valid_i || req_in_wb;
  assign starve_clear[OpOwn]    = grant_o[OpOwn] || !own_valid_i || op_busy[OpOwn] || own_in_wb;

  assign cand_waiting = cand_valid & ~grant_o & ~starve_clear;

  always_comb begin
    for (int op = 0; op < NumOps; op++) begin
      cand_starved[op] = starve_q[op] >= StarveWidth'(StarvePasses - 1);
    end
  end

  // The hold drops while the candidate is not valid or its line waits in the
  // writeback register, because that wait may need a snoop answered first,
  // and a request in that wait must not hold SNP either. Its Put may need REQ,
  // which the home can hold until its SNP is taken. The snoop handler stops
  // taking SNP one pass before the hold can rise, so no snoop it has just
  // taken finds its lookup held. The early flag leaves out fill_wait_i and
  // fq_credit_i, and so is high in every cycle before the hold rises.
  always_comb begin
    hold_d      = 1'b0;
    hold_soon_d = 1'b0;
    for (int op = 0; op < NumOps; op++) begin
      starve_d[op] = starve_q[op];
      if (starve_clear[op]) begin
        starve_d[op] = '0;
      end else if (cand_waiting[op] && grant_o[OpSnoop]
                   && (starve_q[op] != StarveWidth'(StarvePasses))) begin
        starve_d[op] = starve_q[op] + 1'b1;
      end
      hold_d      |= cand_waiting[op] && (starve_d[op] == StarveWidth'(StarvePasses));
      hold_soon_d |= starve_d[op] >= StarveWidth'(StarvePasses - 1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int op = 0; op < NumOps; op++) begin
        starve_q[op] <= '0;
      end
      hold_q      <= 1'b0;
      hold_soon_q <= 1'b0;
    end else begin
      for (int op = 0; op < NumOps; op++) begin
        starve_q[op] <= starve_d[op];
      end
      hold_q      <= hold_d;
      hold_soon_q <= hold_soon_d;
    end
  end

  assign lookup_hold_o      = hold_q;
  assign lookup_hold_soon_o = hold_soon_q;

endmodule
