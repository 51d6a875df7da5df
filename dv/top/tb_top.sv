// =============================================================================
// tb_top.sv : sixteen subsystems with home node, network and cores
// =============================================================================

module tb_top;

  import bft_pkg::*;
  import bft_tb_pkg::*;
  import bft_ref_pkg::*;
  import bft_conflict_pkg::*;

  localparam int unsigned ApbAddrWidth = 12;
  localparam int unsigned ResetCycles  = 8;

  // The layout build runs on the RAM macro models or as a synthesized netlist,
  // the full build on the RAM macro models
`ifdef BFT_TB_FULL
  localparam int unsigned TbL1Sets     = L1SetsFull;
  localparam int unsigned TbL2Sets     = L2SetsFull;
`elsif BFT_TB_LAYOUT
  localparam int unsigned TbL1Sets     = L1SetsLayout;
  localparam int unsigned TbL2Sets     = L2SetsLayout;
`else
  localparam int unsigned TbL1Sets     = L1SetsTb;
  localparam int unsigned TbL2Sets     = L2SetsTb;
`endif

  bit check_first_access;

  // ===========================================================================
  // Clock, reset and cycle count
  // ===========================================================================

  logic clk;
  logic rst_n;

  // One subsystem can also be reset alone, and its initialized-port checks
  // then wait for its own sweep
  logic [NumCores-1:0] core_rst_n   = '1;
  logic [NumCores-1:0] dut_rst_n;

  // The subsystems take their reset from a variable of their own, so the
  // falling edge at time 0 reaches flops that start from random values
  always @(rst_n or core_rst_n) dut_rst_n = {NumCores{rst_n}} & core_rst_n;
  logic [NumCores-1:0] core_settled = '1;

  initial clk = 1'b0;
  always #1 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // ===========================================================================
  // Subsystems
  // ===========================================================================

  ld_req_t   [NumCores-1:0][NumLoadPorts-1:0]  ld_req;
  logic      [NumCores-1:0][NumLoadPorts-1:0]  ld_valid_core;
  logic      [NumCores-1:0][NumLoadPorts-1:0]  ld_ready_core;
  logic      [NumCores-1:0][NumLoadPorts-1:0]  ld_rsp_valid;
  ld_rsp_t   [NumCores-1:0][NumLoadPorts-1:0]  ld_rsp;
  logic      [NumCores-1:0]                    st_valid;
  logic      [NumCores-1:0]                    st_ready;
  st_req_t   [NumCores-1:0]                    st_req;
  logic      [NumCores-1:0]                    cmd_valid;
  logic      [NumCores-1:0]                    cmd_ready;
  cmd_req_t  [NumCores-1:0]                    cmd_req;
  logic      [NumCores-1:0]                    cmd_rsp_valid;
  cmd_rsp_t  [NumCores-1:0]                    cmd_rsp;
  logic      [NumCores-1:0]                    restart_valid;
  logic      [NumCores-1:0]                    restart_ready;
  restart_t  [NumCores-1:0]                    restart;
  logic      [NumCores-1:0]                    psel;
  logic      [NumCores-1:0]                    penable;
  logic      [NumCores-1:0]                    pwrite;
  logic      [NumCores-1:0][ApbAddrWidth-1:0]  paddr;
  logic      [NumCores-1:0][31:0]              pwdata;
  logic      [NumCores-1:0]                    pready;
  logic      [NumCores-1:0][31:0]              prdata;
  logic      [NumCores-1:0]                    pslverr;

  logic      [NumCores-1:0] req_valid,  req_ready,  snp_valid,  snp_ready;
  logic      [NumCores-1:0] rsp_valid,  rsp_ready,  dat_valid,  dat_ready;
  fab_flit_t [NumCores-1:0] req_flit,   snp_flit,   rsp_flit,   dat_flit;

  logic      [NumCores-1:0] home_req_valid, home_req_ready, home_snp_valid, home_snp_ready;
  logic      [NumCores-1:0] home_rsp_valid, home_rsp_ready, home_dat_valid, home_dat_ready;
  fab_flit_t [NumCores-1:0] home_req_flit,  home_snp_flit,  home_rsp_flit,  home_dat_flit;

  for (genvar core = 0; core < NumCores; core++) begin : gen_core

    // A netlist is built at one size and takes no parameters
    bft_top #(
`ifndef BFT_TB_NETLIST
      .L1Sets       (TbL1Sets),
      .L2Sets       (TbL2Sets),
      .ApbAddrWidth (ApbAddrWidth)
`endif
    ) u_dut (
      .clk_i                (clk),
      .rst_ni               (dut_rst_n[core]),
      .core_id_i            (core_id_t'(core)),
      .core_ld_valid_i      (ld_valid_core[core]),
      .core_ld_ready_o      (ld_ready_core[core]),
      .core_ld_req_i        (ld_req[core]),
      .core_ld_rsp_valid_o  (ld_rsp_valid[core]),
      .core_ld_rsp_o        (ld_rsp[core]),
      .core_st_valid_i      (st_valid[core]),
      .core_st_ready_o      (st_ready[core]),
      .core_st_req_i        (st_req[core]),
      .core_cmd_valid_i     (cmd_valid[core]),
      .core_cmd_ready_o     (cmd_ready[core]),
      .core_cmd_req_i       (cmd_req[core]),
      .core_cmd_rsp_valid_o (cmd_rsp_valid[core]),
      .core_cmd_rsp_o       (cmd_rsp[core]),
      .core_restart_valid_o (restart_valid[core]),
      .core_restart_ready_i (restart_ready[core]),
      .core_restart_o       (restart[core]),
      .apb_psel_i           (psel[core]),
      .apb_penable_i        (penable[core]),
      .apb_pwrite_i         (pwrite[core]),
      .apb_paddr_i          (paddr[core]),
      .apb_pwdata_i         (pwdata[core]),
      .apb_pready_o         (pready[core]),
      .apb_prdata_o         (prdata[core]),
      .apb_pslverr_o        (pslverr[core]),
      .fab_req_valid_o      (req_valid[core]),
      .fab_req_ready_i      (req_ready[core]),
      .fab_req_o            (req_flit[core]),
      .fab_snp_valid_i      (snp_valid[core]),
      .fab_snp_ready_o      (snp_ready[core]),
      .fab_snp_i            (snp_flit[core]),
      .fab_rsp_valid_o      (rsp_valid[core]),
      .fab_rsp_ready_i      (rsp_ready[core]),
      .fab_rsp_o            (rsp_flit[core]),
      .fab_dat_valid_i      (dat_valid[core]),
      .fab_dat_ready_o      (dat_ready[core]),
      .fab_dat_i            (dat_flit[core])
    );

    bft_tb_core #(
      .Core         (core),
      .ApbAddrWidth (ApbAddrWidth)
    ) u_core (
      .clk_i           (clk),
      .rst_ni          (dut_rst_n[core]),
      .ld_valid_o      (ld_valid_core[core]),
      .ld_ready_i      (ld_ready_core[core]),
      .ld_req_o        (ld_req[core]),
      .ld_rsp_valid_i  (ld_rsp_valid[core]),
      .ld_rsp_i        (ld_rsp[core]),
      .st_valid_o      (st_valid[core]),
      .st_ready_i      (st_ready[core]),
      .st_req_o        (st_req[core]),
      .cmd_valid_o     (cmd_valid[core]),
      .cmd_ready_i     (cmd_ready[core]),
      .cmd_req_o       (cmd_req[core]),
      .cmd_rsp_valid_i (cmd_rsp_valid[core]),
      .cmd_rsp_i       (cmd_rsp[core]),
      .restart_valid_i (restart_valid[core]),
      .restart_ready_o (restart_ready[core]),
      .restart_i       (restart[core]),
      .apb_psel_o      (psel[core]),
      .apb_penable_o   (penable[core]),
      .apb_pwrite_o    (pwrite[core]),
      .apb_paddr_o     (paddr[core]),
      .apb_pwdata_o    (pwdata[core]),
      .apb_pready_i    (pready[core]),
      .apb_prdata_i    (prdata[core]),
      .apb_pslverr_i   (pslverr[core])
    );

  end

  bft_tb_net u_net (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .core_req_valid_i (req_valid),
    .core_req_ready_o (req_ready),
    .core_req_i       (req_flit),
    .core_snp_valid_o (snp_valid),
    .core_snp_ready_i (snp_ready),
    .core_snp_o       (snp_flit),
    .core_rsp_valid_i (rsp_valid),
    .core_rsp_ready_o (rsp_ready),
    .core_rsp_i       (rsp_flit),
    .core_dat_valid_o (dat_valid),
    .core_dat_ready_i (dat_ready),
    .core_dat_o       (dat_flit),
    .home_req_valid_o (home_req_valid),
    .home_req_ready_i (home_req_ready),
    .home_req_o       (home_req_flit),
    .home_snp_valid_i (home_snp_valid),
    .home_snp_ready_o (home_snp_ready),
    .home_snp_i       (home_snp_flit),
    .home_rsp_valid_o (home_rsp_valid),
    .home_rsp_ready_i (home_rsp_ready),
    .home_rsp_o       (home_rsp_flit),
    .home_dat_valid_i (home_dat_valid),
    .home_dat_ready_o (home_dat_ready),
    .home_dat_i       (home_dat_flit)
  );

  bft_tb_home u_home (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .req_valid_i (home_req_valid),
    .req_ready_o (home_req_ready),
    .req_i       (home_req_flit),
    .rsp_valid_i (home_rsp_valid),
    .rsp_ready_o (home_rsp_ready),
    .rsp_i       (home_rsp_flit),
    .snp_valid_o (home_snp_valid),
    .snp_ready_i (home_snp_ready),
    .snp_o       (home_snp_flit),
    .dat_valid_o (home_dat_valid),
    .dat_ready_i (home_dat_ready),
    .dat_o       (home_dat_flit)
  );

  // ===========================================================================
  // Port rules and measurements
  // ===========================================================================

  function automatic void trace_flit(int core, string channel, fab_flit_t flit);
    $display("[%0d] core %0d %s %s %h id %0d level %0d/%0d tx %0d beat %0d state %s", cycle,
             core, channel, flit.hdr.msg.name(), flit.hdr.addr, flit.hdr.core_id,
             flit.hdr.level.valid, flit.hdr.level.value, flit.hdr.tx, flit.hdr.beat,
             flit.hdr.state.name());
  endfunction

  int unsigned         reset_cycles;
  int unsigned         since_release;
  longint unsigned     snoop_accepted[NumCores][line_addr_t];
  msg_e                snoop_kind[NumCores][line_addr_t];
  longint unsigned     snoop_answer_max;
  longint unsigned     nack_answer_max;
  logic [NumCores-1:0] rsp_in_message;
  logic [NumCores-1:0] rsp_timed;
  int                  first_accept_cycle[NumCores][4];

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_cycles++;
      since_release  = 0;
      rsp_in_message = '0;
      rsp_timed      = '0;
      foreach (snoop_accepted[core]) begin
        snoop_accepted[core].delete();
        snoop_kind[core].delete();
      end
    end else begin
      reset_cycles = 0;
      since_release++;
    end

    // Nothing is accepted or raised in reset and in the cycles of the L2 sweep
    if ((!rst_n && reset_cycles > 1) || (rst_n && since_release <= TbL2Sets + 2)) begin
      for (int core = 0; core < NumCores; core++) begin
        if (ld_ready_core[core] != '0 || st_ready[core] || cmd_ready[core] || snp_ready[core]
            || dat_ready[core] || pready[core] || ld_rsp_valid[core] != '0
            || cmd_rsp_valid[core] || restart_valid[core] || req_valid[core]
            || rsp_valid[core]) begin
          fail($sformatf("subsystem %0d raises a ready or valid in cycle %0d after reset", core,
                         int'(since_release) - 2));
        end
      end
    end

    // Every port with valid held from cycle 0 accepts by cycle L2Sets + 16
    if (rst_n) begin
      for (int core = 0; core < NumCores; core++) begin
        automatic logic [3:0] accepted = {psel[core] && penable[core] && pready[core],
                                st_valid[core] && st_ready[core],
                                ld_valid_core[core] & ld_ready_core[core]};
        for (int port = 0; port < 4; port++) begin
          if (accepted[port] && first_accept_cycle[core][port] < 0) begin
            first_accept_cycle[core][port] = since_release - 2;
          end
        end
      end
      if (check_first_access && since_release == TbL2Sets + 18) begin
        for (int core = 0; core < NumCores; core++) begin
          if (!dat_ready[core]) begin
            fail($sformatf("subsystem %0d DAT ready still low in cycle %0d", core, TbL2Sets + 16));
          end
          for (int port = 0; port < 4; port++) begin
            if (first_accept_cycle[core][port] < 0) begin
              fail($sformatf("subsystem %0d port %0d has not accepted its first access by cycle %0d",
                             core, port, TbL2Sets + 16));
            end
          end
        end
      end
    end else begin
      foreach (first_accept_cycle[core, port]) first_accept_cycle[core][port] = -1;
    end

    // DAT is always ready once initialization is done
    if (rst_n && since_release > TbL2Sets + 18) begin
      for (int core = 0; core < NumCores; core++) begin
        if (!dat_ready[core] && core_settled[core]) begin
          fail($sformatf("subsystem %0d holds DAT ready low", core));
        end
      end
    end

    // Control outputs are never unknown out of reset
    if (rst_n) begin
      for (int core = 0; core < NumCores; core++) begin
        if ($isunknown({ld_ready_core[core], st_ready[core], cmd_ready[core], snp_ready[core],
                        dat_ready[core], pready[core], ld_rsp_valid[core], cmd_rsp_valid[core],
                        restart_valid[core], req_valid[core], rsp_valid[core]})) begin
          fail($sformatf("subsystem %0d has an unknown valid or ready", core));
        end
      end
    end

    // Fabric trace
    if (rst_n && verbose) begin
      for (int core = 0; core < NumCores; core++) begin
        if (req_valid[core] && req_ready[core]) trace_flit(core, "REQ", req_flit[core]);
        if (snp_valid[core] && snp_ready[core]) trace_flit(core, "SNP", snp_flit[core]);
        if (rsp_valid[core] && rsp_ready[core]) trace_flit(core, "RSP", rsp_flit[core]);
        if (dat_valid[core] && dat_ready[core]) trace_flit(core, "DAT", dat_flit[core]);
      end
    end

    if (rst_n) begin
      for (int core = 0; core < NumCores; core++) begin
        if (snp_valid[core] && snp_ready[core]) begin
          snoop_accepted[core][snp_flit[core].hdr.addr] = cycle;
          snoop_kind[core][snp_flit[core].hdr.addr]     = snp_flit[core].hdr.msg;
        end
        if (dat_valid[core] && dat_ready[core] && dat_flit[core].hdr.msg inside {MsgData, MsgGrant}) begin
          copy_filled[core][dat_flit[core].hdr.addr] = cycle;
        end
        if (rsp_valid[core] && rsp_ready[core] && !rsp_in_message[core]
            && rsp_flit[core].hdr.msg inside {MsgAck, MsgAckData}
            && snoop_kind[core].exists(rsp_flit[core].hdr.addr)
            && snoop_kind[core][rsp_flit[core].hdr.addr] inside {MsgInv, MsgFwdGetX}) begin
          copy_lost[core][rsp_flit[core].hdr.addr] = cycle;
        end

        // Latency to the first cycle the answer is valid
        if (rsp_valid[core] && !rsp_in_message[core] && !rsp_timed[core]
            && rsp_flit[core].hdr.msg != MsgCompAck
            && snoop_accepted[core].exists(rsp_flit[core].hdr.addr)) begin
          automatic longint unsigned latency = cycle - snoop_accepted[core][rsp_flit[core].hdr.addr];
          if (latency > snoop_answer_max) snoop_answer_max = latency;
          if (rsp_flit[core].hdr.msg == MsgNack && latency > nack_answer_max) begin
            nack_answer_max = latency;
          end
          rsp_timed[core] = 1'b1;
        end
        if (rsp_valid[core] && rsp_ready[core]) begin
          if (!rsp_in_message[core] && rsp_flit[core].hdr.msg != MsgCompAck) begin
            snoop_accepted[core].delete(rsp_flit[core].hdr.addr);
          end
          rsp_in_message[core] = two_flit(rsp_flit[core].hdr.msg) && !rsp_flit[core].hdr.beat;
          rsp_timed[core]      = 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Conflict model feed
  // ===========================================================================

  typedef struct {
    cmd_op_e     op;
    int unsigned depth;
    bit          window;
  } cmd_seen_t;

  typedef struct {
    word_addr_t      addr;
    logic            tx;
    bit              buffered;
    longint unsigned accepted;
  } load_seen_t;

  cmd_seen_t           cmd_seen[NumCores][$];
  load_seen_t          load_seen[NumCores][NumLoadPorts][MaxInFlight];
  logic [NumCores-1:0] req_offered;
  logic [NumCores-1:0] rsp_busy;
  logic [NumCores-1:0] rsp_answered;
  logic [NumCores-1:0] restart_seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int core = 0; core < NumCores; core++) begin
        cru_of(core).reset();
        cmd_seen[core].delete();
      end
      req_offered  = '0;
      rsp_busy     = '0;
      rsp_answered = '0;
      restart_seen = '0;
    end else begin
      for (int core = 0; core < NumCores; core++) begin
        automatic cru_model  model   = cru_of(core);
        automatic core_model command = core_of(core);

        // Commands and restart
        if (cmd_rsp_valid[core] && cmd_seen[core].size() != 0) begin
          automatic cmd_seen_t seen = cmd_seen[core].pop_front();
          if (!seen.window && seen.op == CmdBegin && seen.depth == 0) begin
            model.begin_answered(cmd_rsp[core].status == CmdOk);
          end
          if (!seen.window && seen.op == CmdCommit && seen.depth == 1) begin
            model.commit_answered(cmd_rsp[core].status == CmdOk);
          end
        end
        if (cmd_valid[core] && cmd_ready[core]) begin
          automatic cmd_seen_t seen = '{cmd_req[core].op, command.depth, command.restart_due};
          cmd_seen[core].push_back(seen);
          if (!seen.window) begin
            if (seen.op == CmdBegin && seen.depth == 0) begin
              model.begin_accepted(regs_of(core).ctrl[0], int'(regs_of(core).init_level));
              if (regs_of(core).ctrl[1]) regs_of(core).sig_used = 1;
            end else if ((seen.op == CmdAbort && seen.depth != 0)
                         || (seen.op == CmdBegin && seen.depth == DepthMax)) begin
              model.abort_command_accepted();
            end else if (seen.op == CmdCommit && seen.depth == 1) begin
              model.commit_accepted_now();
            end
          end
        end
        // Fabric, with a request offered in the cycle of an answer taken first
        if (req_valid[core] && !req_offered[core]) model.request_offered(req_flit[core]);
        req_offered[core] = req_valid[core] && !req_ready[core];
        if (req_valid[core] && req_ready[core]) model.request_sent(req_flit[core]);
        if (dat_valid[core] && dat_ready[core]) model.dat_accepted(dat_flit[core]);
        if (snp_valid[core] && snp_ready[core]) model.snoop_accepted(snp_flit[core]);
        if (rsp_valid[core] && !rsp_busy[core] && !rsp_answered[core]
            && rsp_flit[core].hdr.msg inside {MsgAck, MsgAckData, MsgNack}) begin
          model.answer_offered(rsp_flit[core]);
          rsp_answered[core] = 1'b1;
        end
        if (rsp_valid[core] && !rsp_ready[core]) model.rsp_held();
        if (rsp_valid[core] && rsp_ready[core]) begin
          rsp_busy[core]     = two_flit(rsp_flit[core].hdr.msg) && !rsp_flit[core].hdr.beat;
          rsp_answered[core] = 1'b0;
        end
        if (restart_valid[core] && !restart_seen[core]) model.restart_raised(restart[core].cause, cycle);
        restart_seen[core] = restart_valid[core] && !restart_ready[core];

        // Loads and stores
        for (int port = 0; port < NumLoadPorts; port++) begin
          if (ld_rsp_valid[core][port]) begin
            automatic load_seen_t seen = load_seen[core][port][ld_rsp[core][port].id];
            model.load_answered(seen.addr, seen.tx, ld_rsp[core][port].status == LdOk,
                                seen.buffered);
          end
          if (ld_valid_core[core][port] && ld_ready_core[core][port]) begin
            automatic bit buffered = model.load_accepted(ld_req[core][port].addr,
                                                         ld_req[core][port].tx);
            load_seen[core][port][ld_req[core][port].id] = '{ld_req[core][port].addr,
                                                             ld_req[core][port].tx, buffered,
                                                             cycle};
          end
        end
        if (st_valid[core] && st_ready[core]) model.store_accepted(st_req[core].addr, st_req[core].tx);
      end
    end
  end

  // ===========================================================================
  // Plain loads against own stores, and the final memory
  // ===========================================================================

  bit          final_phase;
  word_t       final_exact[word_addr_t];
  bit          final_pending[word_addr_t];
  word_t       final_seen[word_addr_t];
  int unsigned final_exact_checked;
  int unsigned final_store_checked;
  int unsigned own_store_checked;

  // Lowest position of the coherence order that can hold a store of a core
  function automatic longint unsigned store_position(word_addr_t addr, int core, int index);
    line_addr_t line  = word_to_line(addr);
    write_t     entry = write_log[addr][index];
    if (!periods.exists(line)) return 0;
    foreach (periods[line][j]) begin
      automatic longint unsigned earlier = 0;
      if (periods[line][j].owner != core) continue;
      for (int k = j - 1; k >= 0; k--) begin
        if (periods[line][k].owner == core) begin
          earlier = periods[line][k].granted;
          break;
        end
      end
      if (entry.accepted < earlier) continue;
      if (periods[line][j].ended && entry.accepted >= periods[line][j].released) continue;
      return 2 * (j + 1) * Span + index + 1;
    end
    return 0;
  endfunction

  // A byte that differs from the youngest older plain store of the loading
  // core must come from a later position of the order than that store. A
  // store that no period of its core can hold is left to the equality test,
  // because it may still wait in the store buffer.
  function automatic bit own_store_order(int core, word_addr_t addr, longint unsigned accepted,
                                         word_t data, output string why);
    if (order_lost.exists(word_to_line(addr))) return 1;
    if (!own_stores.exists(addr) || !own_stores[addr].exists(core)) return 1;
    for (int b = 0; b < ByteMaskWidth; b++) begin
      automatic int              youngest = -1;
      automatic longint unsigned position;
      automatic longint unsigned highest  = 0;
      automatic longint unsigned found[$];
      foreach (own_stores[addr][core][n]) begin
        automatic int index = own_stores[addr][core][n];
        if (write_log[addr][index].accepted >= accepted) break;
        if (write_log[addr][index].mask[b]) youngest = index;
      end
      if (youngest < 0 || write_log[addr][youngest].tx) continue;
      if (write_log[addr][youngest].data[b*8+:8] == data[b*8+:8]) continue;
      position = store_position(addr, core, youngest);
      if (position == 0) continue;
      own_store_checked++;
      positions_of(addr, b, data[b*8+:8], found);
      foreach (found[i]) if (found[i] > highest) highest = found[i];
      if (highest < position) begin
        why = $sformatf("byte %0d is %02h, older than this core's store of %02h accepted at %0d",
                        b, data[b*8+:8], write_log[addr][youngest].data[b*8+:8],
                        write_log[addr][youngest].accepted);
        return 0;
      end
    end
    return 1;
  endfunction

  // Each byte of a word at the end is the youngest store of one core to it,
  // or the memory at the reset if no core wrote it
  function automatic bit final_value(word_addr_t addr, word_t data, output string why);
    if (final_exact.exists(addr)) begin
      final_exact_checked++;
      if (data == final_exact[addr]) return 1;
      why = $sformatf("the replay of the committed transactions holds %h", final_exact[addr]);
      return 0;
    end
    final_store_checked++;

    // A one-subsystem reset may have lost the line, and -1 is no core's own
    if (order_lost.exists(word_to_line(addr))) return check_plain_load(-1, addr, cycle, data, why);

    for (int b = 0; b < ByteMaskWidth; b++) begin
      automatic byte youngest[int];
      automatic bit  hit = 0;
      if (write_log.exists(addr)) begin
        foreach (write_log[addr][i]) begin
          if (write_log[addr][i].mask[b]) begin
            youngest[write_log[addr][i].core] = write_log[addr][i].data[b*8+:8];
          end
        end
      end
      if (youngest.size() == 0) youngest[-1] = base_word(addr)[b*8+:8];
      foreach (youngest[core]) if (youngest[core] == data[b*8+:8]) hit = 1;
      if (!hit) begin
        why = $sformatf("byte %0d is %02h, the youngest stores of the cores are %p", b,
                        data[b*8+:8], youngest);
        return 0;
      end
    end
    return 1;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      for (int core = 0; core < NumCores; core++) begin
        for (int port = 0; port < NumLoadPorts; port++) begin
          if (ld_rsp_valid[core][port] && ld_rsp[core][port].status == LdOk) begin
            automatic load_seen_t seen = load_seen[core][port][ld_rsp[core][port].id];
            automatic string      why;
            if (seen.tx) continue;
            if (!own_store_order(core, seen.addr, seen.accepted, ld_rsp[core][port].data, why)) begin
              fail($sformatf("core %0d: load %h accepted at %0d = %h: %s", core, seen.addr,
                             seen.accepted, ld_rsp[core][port].data, why));
            end
            if (final_phase && final_pending.exists(seen.addr)) begin
              final_pending.delete(seen.addr);
              final_seen[seen.addr] = ld_rsp[core][port].data;
              if (!final_value(seen.addr, ld_rsp[core][port].data, why)) begin
                fail($sformatf("core %0d: final load %h = %h: %s", core, seen.addr,
                               ld_rsp[core][port].data, why));
              end
            end
          end
        end
      end
    end
  end

  // Watchdog: every subsystem must keep answering
  longint unsigned last_progress;
  longint unsigned last_progress_cycle;
  longint unsigned max_cycles = 300000;

  always @(posedge clk) begin
    if (progress != last_progress || !rst_n) begin
      last_progress       <= progress;
      last_progress_cycle <= cycle;
    end else if (cycle - last_progress_cycle > progress_limit) begin
      $fatal(1, "[%0d] watchdog: no progress for %0d cycles", cycle, progress_limit);
    end
    if (cycle > max_cycles) begin
      $fatal(1, "[%0d] watchdog: cycle limit reached with %0d commits", cycle, committed.size());
    end
    if (verbose && cycle % 10000 == 0) $display("[%0d] %0d commits", cycle, committed.size());
  end

  // ===========================================================================
  // Address pools
  // ===========================================================================

  // Line n of the shared pool; lines 32 and up share L2 set 3 to force L2 victims
  function automatic line_addr_t pool_line(int unsigned n);
`ifdef BFT_TB_FULL
    // Each of L1 sets 0 to 3 takes one line in every one of its eight L2 sets,
    // so L1 set 3 mixes them with the victims of L2 set 3. The L2 set 3 lines
    // start above the private lines, which a stride of 1024 from 'h2003 meets.
    if (n < 32) return line_addr_t'('h1000 + n % 4 + TbL1Sets * (n / 4));
    return line_addr_t'('h8003 + TbL2Sets * (n - 32));
`else
    if (n < 32) return line_addr_t'('h1000 + n);
    return line_addr_t'('h2003 + 16 * (n - 32));
`endif
  endfunction

  function automatic word_addr_t pool_word(int unsigned n, int unsigned word);
    return {pool_line(n), 3'(word)};
  endfunction

  function automatic word_addr_t private_word(int core, int unsigned n);
    return {line_addr_t'('h4000 + core * 64 + n / 8), 3'(n % 8)};
  endfunction

  // ===========================================================================
  // Test sequencing
  // ===========================================================================

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_idle();
    bit all_done;
    do begin
      @(posedge clk);
      all_done = u_home.idle();
      for (int core = 0; core < NumCores; core++) begin
        if (!core_done[core] || program_queue[core].size() != 0) all_done = 0;
      end
    end while (!all_done);
    wait_cycles(4);
  endtask

  // A store may wait in the store buffer for any time, so every core first
  // commits a transaction of one store. Its commit point follows the write of
  // that store into the L1, and stores become visible in program order, so an
  // OK answer shows every older plain store of the core visible.
  task automatic fence_stores();
    int unsigned commits[NumCores];
    for (int core = 0; core < NumCores; core++) begin
      commits[core] = core_of(core).commits;
      push_cmd(core, CmdBegin);
      push_store(core, private_word(core, 127), unique_data(core, 'hFFFF), '1, 1'b1);
      push_cmd(core, CmdCommit);
    end
    wait_idle();
    for (int core = 0; core < NumCores; core++) begin
      if (core_of(core).commits != commits[core] + 1) begin
        fail($sformatf("final memory: the store fence of core %0d did not commit", core));
      end
    end
  endtask

  // One plain load of every word that a store wrote, spread over the cores
  task automatic check_final_memory(word_t exact[word_addr_t]);
    int unsigned reader = 0;
    int unsigned words;

    wait_idle();
    fence_stores();
    final_exact = exact;
    final_pending.delete();
    final_seen.delete();
    final_exact_checked = 0;
    final_store_checked = 0;
    foreach (write_log[addr]) final_pending[addr] = 1;
    foreach (exact[addr]) final_pending[addr] = 1;
    words = final_pending.size();
    final_phase = 1;
    foreach (final_pending[addr]) begin
      push_load(reader, addr, 1'b0, -1);
      reader = (reader + 1) % NumCores;
    end
    wait_idle();
    final_phase = 0;

    if (final_pending.size() != 0) begin
      fail($sformatf("final memory: %0d of %0d words were not answered LdOk", final_pending.size(),
                     words));
    end
    $display("RESULT final memory: %0d words loaded, %0d against the replay, %0d against the youngest store of each core",
             words, final_exact_checked, final_store_checked);
  endtask

  task automatic apply_reset();
    rst_n <= 1'b0;
    for (int core = 0; core < NumCores; core++) program_queue[core].delete();
    wait_cycles(ResetCycles);
    reset_memory_order();
    for (int core = 0; core < NumCores; core++) begin
      core_of(core).clear_counts();
      regs_of(core).reset();
    end
  endtask

  task automatic release_reset();
    rst_n <= 1'b1;
  endtask

  // Counters and status at quiescence
  task automatic check_counters(int core);
    push_apb_read(core, RegCommits);
    for (int cause = 1; cause < NumCauses; cause++) push_apb_read(core, RegAborts + 4 * (cause - 1));
    push_apb_read(core, RegDropped);
    push_apb_read(core, RegNacksSent);
    push_apb_read(core, RegNacksRecv);
    push_apb_read(core, RegRetries);
    push_apb_read(core, RegStall);
    push_apb_read(core, RegFutile);
    push_apb_read(core, RegStatus);
  endtask

  function automatic word_t unique_data(int core, int unsigned serial);
    return {8'(core), 8'hD0, 16'(serial), 32'($urandom)};
  endfunction

  // ===========================================================================
  // Non-transactional tests
  // ===========================================================================

  task automatic test_smoke();
    word_addr_t a = pool_word(0, 1);
    word_addr_t b = pool_word(1, 2);
    word_addr_t c = pool_word(2, 3);
    word_addr_t d = pool_word(3, 4);

    // One load, one store, load after store
    push_expect_load(0, a, init_word(a));
    push_store(0, a, 64'h1111_2222_3333_4444);
    push_expect_load(0, a, 64'h1111_2222_3333_4444);
    wait_idle();

    // The store becomes visible to another core
    push_expect_load(1, a, 64'h1111_2222_3333_4444);
    wait_idle();

    // Two cores share a line, then one writes it
    push_expect_load(1, b, init_word(b));
    push_expect_load(2, b, init_word(b));
    wait_idle();
    push_store(2, b, 64'h5555);
    push_expect_load(2, b, 64'h5555);
    push_expect_load(1, b, 64'h5555);
    wait_idle();

    // Migratory write across four cores
    for (int core = 0; core < 4; core++) begin
      push_expect_load(core, c, (core == 0) ? init_word(c) : word_t'(core));
      push_store(core, c, word_t'(core + 1));
      push_expect_load(core, c, word_t'(core + 1));
      wait_idle();
    end

    // Byte masks
    push_store(3, d, 64'hAAAA_AAAA_AAAA_AAAA, 8'h0F);
    push_expect_load(3, d, apply_mask(init_word(d), 64'hAAAA_AAAA_AAAA_AAAA, 8'h0F));
    push_store(3, d, 64'hBBBB_BBBB_BBBB_BBBB, 8'hC0);
    wait_idle();
    push_expect_load(5, d, apply_mask(apply_mask(init_word(d), 64'hAAAA_AAAA_AAAA_AAAA, 8'h0F),
                                      64'hBBBB_BBBB_BBBB_BBBB, 8'hC0));
    wait_idle();

    // Both load ports at once
    for (int n = 0; n < 8; n++) begin
      push_load(6, pool_word(4, n), 1'b0, n % 2);
    end
    push_wait(6);
    wait_idle();
    check_counters(0);
    wait_idle();
  endtask

  // A short transaction on word 7 of shared lines, which plain traffic leaves
  // alone so that serializability can be checked: reads, then an increment
  function automatic void push_random_txn(int core, int unsigned pool_lines);
    txn_body_t body;
    step_t     step;
    int        reads = $urandom_range(3, 1);
    for (int n = 0; n < reads; n++) begin
      step = '{StepRead, pool_word($urandom_range(pool_lines - 1, 0), 7), n, '0};
      body.push_back(step);
    end
    step = '{StepWrite, body[$urandom_range(reads - 1, 0)].addr, 0, word_t'(1)};
    body.push_back(step);
    push_txn(core, add_txn(body));
  endfunction

  // A reset test leaves transactions out, because a core model in its retry
  // backoff would miss the first cycles after the reset
  task automatic random_traffic(int unsigned ops_per_core, int unsigned pool_lines,
                                bit transactions = 1);
    for (int core = 0; core < NumCores; core++) core_of(core).async_aborts = 1;
    for (int core = 0; core < NumCores; core++) begin
      for (int unsigned n = 0; n < ops_per_core; n++) begin
        int unsigned choice = $urandom_range(99, 0);
        word_addr_t  addr;
        if ($urandom_range(3, 0) == 0) addr = private_word(core, $urandom_range(127, 0));
        else addr = pool_word($urandom_range(pool_lines - 1, 0), $urandom_range(6, 0));
        if (choice < 3 && transactions) begin
          push_random_txn(core, pool_lines);
        end else if (choice < 55) begin
          push_load(core, addr, 1'b0, -1);
        end else if (choice < 90) begin
          push_store(core, addr, unique_data(core, n));
        end else if (choice < 97) begin
          push_store(core, addr, unique_data(core, n), byte_mask_t'($urandom_range(255, 1)));
        end else begin
          push_wait(core);
        end
      end
      push_wait(core);
    end
  endtask

  task automatic test_random();
    word_t final_memory[word_addr_t];
    random_traffic(300, 56);
    wait_idle();
    void'(check_serializable(final_memory));
    check_final_memory(final_memory);
    for (int core = 0; core < NumCores; core++) check_counters(core);
    wait_idle();
  endtask

  task automatic test_reset();
    word_t final_memory[word_addr_t];

    // Configuration away from its reset values, which the reset must restore
    for (int core = 0; core < NumCores; core++) begin
      push_apb_write(core, RegCtrl, '0);
      push_apb_write(core, RegInitLevel, word_t'(5));
      push_apb_write(core, RegBackoffMin, word_t'(7));
      push_apb_write(core, RegBackoffMax, word_t'(9));
      push_apb_read(core, RegInitLevel);
    end
    random_traffic(400, 56, 0);
    wait_cycles($urandom_range(1200, 600));
    apply_reset();

    // An access waits at every port from the first cycle after reset ends
    stall_pct_core     = 0;
    check_first_access = 1;
    for (int core = 0; core < NumCores; core++) begin
      push_load(core, pool_word(core % 4, core % 8), 1'b0, 0);
      push_load(core, pool_word(core % 4 + 4, core % 8), 1'b0, 1);
      push_store(core, private_word(core, 3), unique_data(core, 9999));
      push_apb_read(core, RegCtrl);
    end
    release_reset();
    wait_cycles(TbL2Sets + 20);
    check_first_access = 0;
    for (int core = 0; core < NumCores; core++) begin
      push_apb_read(core, RegInitLevel);
      push_apb_read(core, RegBackoffMin);
      push_apb_read(core, RegBackoffMax);
    end
    void'($value$plusargs("stall_core=%d", stall_pct_core));
    random_traffic(150, 56);
    wait_idle();
    if (committed.size() == 0) fail("reset: no transaction committed after the reset");
    $display("RESULT reset: %0d transactions committed after the reset", committed.size());
    void'(check_serializable(final_memory));
    for (int core = 0; core < NumCores; core++) check_counters(core);
    wait_idle();
  endtask

  task automatic test_registers();
    for (int core = 0; core < NumCores; core += 5) begin
      push_apb_read(core, RegCtrl);
      push_apb_read(core, RegInitLevel);
      push_apb_read(core, RegBackoffMin);
      push_apb_read(core, RegBackoffMax);
      push_apb_read(core, RegStatus);
      push_apb_read(core, RegLastAbort);
      check_counters(core);
      push_apb_write(core, RegCtrl, 64'hFFFF_FFFE);
      push_apb_write(core, RegInitLevel, 64'h0000_01FF);
      push_apb_write(core, RegBackoffMin, 64'h0001_0002);
      push_apb_write(core, RegBackoffMax, 64'h0000_0100);
      push_apb_read(core, RegCtrl);
      push_apb_read(core, RegInitLevel);
      push_apb_read(core, RegBackoffMin);
      push_apb_read(core, RegBackoffMax);
      push_apb_write(core, RegStatus, 64'hFFFF);
      push_apb_read(core, RegStatus);
      push_apb_read(core, 'h018);
      push_apb_read(core, 'h0FC);
      push_apb_read(core, 'h148);
      push_apb_read(core, 'hFFC);
      push_apb_write(core, 'h200, 64'h1);
      push_apb_write(core, RegCommits, 64'h1);
      push_apb_read(core, RegCommits);
      push_apb_write(core, RegCtrl, 64'h1);
      push_apb_write(core, RegInitLevel, 64'd32);
      push_apb_read(core, RegCtrl);
    end
    wait_idle();
  endtask

  // ===========================================================================
  // Transactional tests
  // ===========================================================================

  function automatic int unsigned add_txn(txn_body_t body);
    txn_table.push_back(body);
    return txn_table.size() - 1;
  endfunction

  task automatic test_restart_window();
    word_addr_t  a = pool_word(8, 0);
    word_addr_t  b = pool_word(9, 0);
    step_t       step;
    txn_body_t   body;

    // Commands outside a transaction
    push_cmd(0, CmdCommit);
    push_cmd(0, CmdAbort, 8'h11);
    push_load(0, a, 1'b1, 0);
    push_store(0, b, 64'hDEAD, '1, 1'b1);
    push_wait(0);

    // Nesting and the outermost commit
    push_cmd(0, CmdBegin);
    push_cmd(0, CmdBegin);
    push_cmd(0, CmdCommit);
    push_cmd(0, CmdCommit);
    push_cmd(0, CmdCommit);

    // Nesting overflow at depth 15
    for (int n = 0; n < DepthMax + 1; n++) push_cmd(0, CmdBegin);
    push_idle(0, 40);

    // Explicit abort with a software code
    push_cmd(0, CmdBegin);
    push_cmd(0, CmdBegin);
    push_cmd(0, CmdAbort, 8'h5A);
    push_idle(0, 40);
    wait_idle();

    // Commands and a transactional store inside the restart window
    hold_restart[3] = 1;
    push_cmd(3, CmdBegin);
    push_cmd(3, CmdAbort, 8'hA5);
    push_cmd(3, CmdBegin);
    push_cmd(3, CmdCommit);
    push_cmd(3, CmdAbort, 8'h01);
    push_store(3, b, 64'hBAD, '1, 1'b1);
    push_load(3, a, 1'b1, 1);
    push_wait(3);
    wait_idle();
    if (!restart_valid[3]) fail("restart not raised after an explicit abort");
    hold_restart[3] = 0;
    wait_cycles(20);
    push_cmd(3, CmdBegin);
    push_cmd(3, CmdCommit);
    wait_idle();

    // A transaction commits a store seen by another core
    step = '{StepRead, a, 0, '0};
    body.push_back(step);
    step = '{StepWrite, b, 0, 64'h10};
    body.push_back(step);
    push_txn(1, add_txn(body));
    wait_idle();
    push_expect_load(2, b, init_word(a) + 64'h10);
    wait_idle();
    for (int core = 0; core < 4; core++) check_counters(core);
    wait_idle();
  endtask

  // Op code 3 is answered ERROR with the depth unchanged
  task automatic test_unused_op();
    push_cmd(0, cmd_op_e'(3));
    push_cmd(0, CmdBegin);
    push_cmd(0, CmdBegin);
    push_cmd(0, cmd_op_e'(3));
    push_cmd(0, CmdCommit);
    push_cmd(0, CmdCommit);
    wait_idle();
    check_counters(0);
    wait_idle();
  endtask

  // Own stores seen by the next load of the same core, each load taken once,
  // on lines of each core that no other core writes
  function automatic word_addr_t own_word(int core, int unsigned line, int unsigned word);
    return private_word(core, 256 + 8 * line + word);
  endfunction

  function automatic word_t own_data(int core, int unsigned step);
    return {8'(core), 8'hF0, 16'(step), 32'hC0DE_0000 + 32'(step)};
  endfunction

  task automatic test_store_forwarding();
    // Stores on a line that misses, one of them merged under two byte masks
    for (int core = 0; core < NumCores; core++) begin
      word_addr_t a = own_word(core, 0, 0);
      word_addr_t b = own_word(core, 0, 1);
      push_store(core, a, own_data(core, 1));
      push_store(core, b, own_data(core, 2), 8'h0F);
      push_store(core, b, own_data(core, 3), 8'h3C);
      push_wait(core);
      push_expect_load(core, a, own_data(core, 1), 1'b0, 1);
      push_expect_load(core, b, apply_mask(apply_mask(init_word(b), own_data(core, 2), 8'h0F),
                                           own_data(core, 3), 8'h3C), 1'b0, 1);
    end
    wait_idle();

    // A store to a line shared with the next core waits for its Upgrade
    for (int core = 0; core < NumCores; core++) begin
      push_load(core, own_word(core, 1, 0), 1'b0, 0);
      push_wait(core);
    end
    wait_idle();
    for (int core = 0; core < NumCores; core++) begin
      push_load((core + 1) % NumCores, own_word(core, 1, 0), 1'b0, 1);
      push_wait((core + 1) % NumCores);
    end
    wait_idle();
    for (int core = 0; core < NumCores; core++) begin
      push_store(core, own_word(core, 1, 0), own_data(core, 4));
      push_wait(core);
      push_expect_load(core, own_word(core, 1, 0), own_data(core, 4), 1'b0, 1);
      push_expect_load(core, own_word(core, 1, 2), init_word(own_word(core, 1, 2)), 1'b0, 1);
    end
    wait_idle();
    for (int core = 0; core < NumCores; core++) begin
      push_expect_load((core + 1) % NumCores, own_word(core, 1, 0), own_data(core, 4), 1'b0, 1);
    end
    wait_idle();

    // A dirty line written by a transaction that aborts keeps its plain data
    for (int core = 0; core < NumCores; core++) begin
      word_addr_t a = own_word(core, 2, 0);
      word_addr_t b = own_word(core, 2, 1);
      push_store(core, a, own_data(core, 5));
      push_store(core, b, own_data(core, 6));
      push_wait(core);
      push_expect_load(core, a, own_data(core, 5), 1'b0, 1);
      push_idle(core, 200);
      push_cmd(core, CmdBegin);
      push_store(core, b, own_data(core, 7), '1, 1'b1);
      push_wait(core);
      push_expect_load(core, b, own_data(core, 7), 1'b1, 1);
      push_expect_load(core, a, own_data(core, 5), 1'b1, 1);
      push_cmd(core, CmdAbort, 8'h46);
      push_idle(core, 100);
      push_expect_load(core, b, own_data(core, 6), 1'b0, 1);
      push_expect_load(core, a, own_data(core, 5), 1'b0, 1);
    end
    wait_idle();
    for (int core = 0; core < NumCores; core++) begin
      push_expect_load((core + 1) % NumCores, own_word(core, 2, 1), own_data(core, 6), 1'b0, 1);
      push_expect_load((core + 1) % NumCores, own_word(core, 2, 0), own_data(core, 5), 1'b0, 1);
    end
    wait_idle();

    // The same with a commit, which makes the transactional words visible
    for (int core = 0; core < NumCores; core++) begin
      word_addr_t a = own_word(core, 3, 0);
      word_addr_t b = own_word(core, 3, 1);
      push_store(core, a, own_data(core, 8));
      push_wait(core);
      push_expect_load(core, a, own_data(core, 8), 1'b0, 1);
      push_idle(core, 200);
      push_cmd(core, CmdBegin);
      push_store(core, b, own_data(core, 9), '1, 1'b1);
      push_store(core, a, own_data(core, 10), 8'hF0, 1'b1);
      push_wait(core);
      push_expect_load(core, b, own_data(core, 9), 1'b1, 1);
      push_expect_load(core, a, apply_mask(own_data(core, 8), own_data(core, 10), 8'hF0), 1'b1, 1);
      push_cmd(core, CmdCommit);
      push_expect_load(core, b, own_data(core, 9), 1'b0, 1);
    end
    wait_idle();
    for (int core = 0; core < NumCores; core++) begin
      push_expect_load((core + 1) % NumCores, own_word(core, 3, 1), own_data(core, 9), 1'b0, 1);
      push_expect_load((core + 1) % NumCores, own_word(core, 3, 0),
                       apply_mask(own_data(core, 8), own_data(core, 10), 8'hF0), 1'b0, 1);
    end
    wait_idle();
    for (int core = 0; core < NumCores; core++) check_counters(core);
    wait_idle();
  endtask

  // Generated workloads: one transaction per T ... E group
  task automatic load_workload(string path, output word_addr_t conserved[$]);
    int          fd = $fopen(path, "r");
    string       line;
    string       kind;
    int          core;
    longint      addr;
    int          reg_index;
    longint      add;
    txn_body_t   body;
    step_t       step;
    int          fields;
    int unsigned limit = '1;
    int unsigned taken[NumCores];

    // Requester-wins runs keep a prefix of each core's transactions, because
    // that policy gives no progress bound under contention
    void'($value$plusargs("per_core=%d", limit));

    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    while ($fgets(line, fd) != 0) begin
      if (line.len() == 0 || line[0] == "#") continue;
      fields = $sscanf(line, "%s", kind);
      case (kind)
        "T": begin
          fields = $sscanf(line, "%s %d", kind, core);
          body.delete();
        end
        "R": begin
          fields = $sscanf(line, "%s %h %d", kind, addr, reg_index);
          step   = '{StepRead, word_addr_t'(addr), reg_index, '0};
          body.push_back(step);
        end
        "W": begin
          fields = $sscanf(line, "%s %h %d %h", kind, addr, reg_index, add);
          step   = '{StepWrite, word_addr_t'(addr), reg_index, word_t'(add)};
          body.push_back(step);
        end
        "E": begin
          if (taken[core] < limit) push_txn(core, add_txn(body));
          taken[core]++;
        end
        "C": begin
          fields = $sscanf(line, "%s %h", kind, addr);
          conserved.push_back(word_addr_t'(addr));
        end
        "L": begin
          fields = $sscanf(line, "%s %h", kind, addr);
          lock_addr = word_addr_t'(addr);
          set_memory_word(lock_addr, '0);
          base_memory[word_to_line(lock_addr)] = home_memory[word_to_line(lock_addr)];
        end
        default: ;
      endcase
    end
    $fclose(fd);
  endtask

  task automatic test_workload(string name);
    word_addr_t  conserved[$];
    word_t       final_memory[word_addr_t];
    word_t       total_before = '0;
    word_t       total_after  = '0;
    int unsigned policy = 1;

    // Requester-wins runs write CTRL first, taking effect at the next BEGIN
    void'($value$plusargs("policy=%d", policy));
    for (int core = 0; core < NumCores; core++) core_of(core).async_aborts = 1;
    if (policy == 0) begin
      requester_wins_all = 1;
      for (int core = 0; core < NumCores; core++) begin
        core_of(core).requester_wins = 1;
        push_apb_write(core, RegCtrl, '0);
      end
      wait_idle();
    end

    load_workload({"dv/tests/cases/", name, ".txt"}, conserved);
    last_commit = cycle;
    wait_idle();
    void'(check_serializable(final_memory));

    // Committed values must be what the first load of every word returns
    check_final_memory(final_memory);
    foreach (conserved[i]) begin
      total_before += base_word(conserved[i]);
      total_after  += final_seen.exists(conserved[i]) ? final_seen[conserved[i]]
                                                      : base_word(conserved[i]);
    end
    if (total_before != total_after) begin
      fail($sformatf("balance total %h loaded, expected %h", total_after, total_before));
    end
    wait_idle();
    for (int core = 0; core < NumCores; core++) check_counters(core);
    wait_idle();
    $display("RESULT %s: %0d transactions committed, longest gap between commits %0d cycles",
             name, committed.size(), max_commit_gap);
  endtask

  task automatic test_contention();
    test_workload("counter");
    if (max_commit_gap >= 4000) begin
      fail($sformatf("contention: %0d cycles without a commit", max_commit_gap));
    end
  endtask

  `include "tb_top_cases.svh"

  // ===========================================================================
  // Measurements
  // ===========================================================================

  task automatic test_throughput();
    int unsigned     lines = 16;
    longint unsigned cycles;
    real             rate;
    int unsigned     hits;
    int unsigned     commits;

    stall_pct_net  = 0;
    max_delay_net  = 0;
    stall_pct_core = 0;

    // Warm 16 lines into the L1, then stream random words of them
    for (int n = 0; n < lines; n++) push_load(0, pool_word(n, 0), 1'b0, n % 2);
    push_wait(0);
    push_cmd(0, CmdBegin);
    wait_idle();
    gen_core[0].u_core.first_accept   = 0;
    gen_core[0].u_core.loads_answered = 0;
    gen_core[0].u_core.measuring      = 1;
    hits    = case_loads_ok[0];
    commits = core_of(0).commits;
    for (int n = 0; n < 4096; n++) begin
      push_load(0, pool_word($urandom_range(lines - 1, 0), $urandom_range(7, 0)), n % 4 >= 2,
                n % 2);
    end
    push_wait(0);
    wait_idle();
    gen_core[0].u_core.measuring = 0;
    // The lines stay resident and no other core touches them, so nothing can
    // abort the transaction and every load is a hit answered LdOk
    hits   = case_loads_ok[0] - hits;
    cycles = gen_core[0].u_core.last_response - gen_core[0].u_core.first_accept + 1;
    rate   = real'(hits) / real'(cycles);
    $display("RESULT throughput: %0d of %0d loads answered LdOk in %0d cycles, %0.3f per cycle (target 1.9)",
             hits, gen_core[0].u_core.loads_answered, cycles, rate);
    if (hits != 4096) fail("throughput: not every load was answered LdOk");
    if (rate < 1.9) fail("throughput: below 1.9 loads per cycle");
    push_cmd(0, CmdCommit);
    wait_idle();
    if (core_of(0).commits != commits + 1) fail("throughput: the COMMIT was not answered OK");
  endtask

  task automatic test_commit_latency();
    // Write sets of 0 to 32 lines, the whole L1, each committed with nothing pending
    for (int size = 0; size <= TbL1Sets * L1Ways; size = (size == 0) ? 1 : size * 2) begin
      push_cmd(0, CmdBegin);
      for (int n = 0; n < size; n++) push_store(0, pool_word(n, n % 8), word_t'(size), '1, 1'b1);
      push_wait(0);
      push_idle(0, 300);
      push_cmd(0, CmdCommit);
      wait_idle();
      push_expect_load(1, pool_word(0, 0), (size == 0) ? init_word(pool_word(0, 0)) : word_t'(size));
      wait_idle();
    end
    $display("RESULT commit_latency: COMMIT answered %0d cycles after acceptance (target 3)",
             gen_core[0].u_core.commit_latency_max);
    if (gen_core[0].u_core.commit_latency_max > 3) fail("commit_latency: above 3 cycles");
    check_counters(0);
    wait_idle();
  endtask

  task automatic test_abort_latency();
    longint unsigned latency;
    longint unsigned worst = 0;

    // Explicit aborts with a read set, a write set and nothing in flight
    for (int round = 0; round < 4; round++) begin
      push_cmd(1, CmdBegin);
      for (int n = 0; n < 4 * round; n++) push_load(1, pool_word(n, 1), 1'b1, n % 2);
      for (int n = 0; n < round; n++) push_store(1, pool_word(20 + n, 1), word_t'(n), '1, 1'b1);
      push_wait(1);
      push_idle(1, 100);
      push_cmd(1, CmdAbort, 8'(8'h30 + round));
      wait_idle();
      latency = gen_core[1].u_core.abort_cycle - gen_core[1].u_core.abort_sent_cycle;
      if (latency > worst) worst = latency;
    end
    $display("RESULT abort_latency: restart raised %0d cycles after the ABORT (limit 30, target 24 from the abort point)",
             worst);
    if (worst > 30) fail("abort_latency: restart later than 30 cycles after the ABORT");
    check_counters(1);
    wait_idle();
  endtask

  task automatic test_snoop_latency();
    txn_body_t body;
    step_t     step;

    stall_pct_net  = 0;
    max_delay_net  = 0;
    stall_pct_core = 0;

    // Core 0 holds dirty lines and a read set. Other cores read the dirty lines
    // and write the read-set lines, so conflicting forwards meet data answers.
    for (int n = 0; n < 8; n++) push_store(0, pool_word(16 + n, 0), word_t'(n));
    push_wait(0);
    push_idle(0, 300);
    push_cmd(0, CmdBegin);
    for (int n = 0; n < 8; n++) push_load(0, pool_word(n, 0), 1'b1, n % 2);
    push_wait(0);
    push_idle(0, 1500);
    push_cmd(0, CmdCommit);
    wait_cycles(800);
    snoop_answer_max = 0;
    nack_answer_max  = 0;
    for (int core = 1; core < 16; core++) begin
      if (core % 2 == 1) begin
        step = '{StepWrite, pool_word(core / 2, 1), ZeroReg, word_t'(core)};
        body.delete();
        body.push_back(step);
        push_txn(core, add_txn(body));
      end else begin
        push_load(core, pool_word(16 + core / 2, 0), 1'b0, 0);
      end
    end
    wait_idle();
    $display("RESULT snoop_latency: first RSP flit %0d cycles after the SNP, %0d for a Nack (target 8)",
             snoop_answer_max, nack_answer_max);
    if (nack_answer_max > 8) fail("snoop_latency: conflicting forward answered after 8 cycles");
    if (nack_answer_max == 0) fail("snoop_latency: no conflicting forward was answered with a Nack");
  endtask

  function automatic void report_conflict_model();
    int unsigned     decisions = 0;
    int unsigned     unchecked = 0;
    int unsigned     timed     = 0;
    int unsigned     nacks     = 0;
    int unsigned     held      = 0;
    longint unsigned forward   = 0;
    longint unsigned abort     = 0;
    for (int core = 0; core < NumCores; core++) begin
      decisions += cru_of(core).decisions;
      unchecked += cru_of(core).unchecked;
      timed     += cru_of(core).forwards_timed;
      nacks     += cru_of(core).forward_nacks;
      held      += cru_of(core).forward_nacks_timed;
      if (cru_of(core).forward_worst > forward) forward = cru_of(core).forward_worst;
      if (cru_of(core).abort_worst > abort) abort = cru_of(core).abort_worst;
    end
    $display("RESULT conflict model: %0d SNP answers checked, %0d left to the ended transaction, %0d conflicting forwards timed (worst %0d cycles, limit %0d), worst abort to restart %0d cycles (limit %0d)",
             decisions - unchecked, unchecked, timed, forward, ForwardLimit, abort, AbortPortLimit);
    $display("RESULT forward Nacks: %0d sent, %0d timed, %0d with the line not shown in the L1",
             nacks, held, nacks - held);
    $display("RESULT coherence order: %0d plain loads checked, %0d of them after a release of their line",
             ordered_loads, ordered_after_release);
    $display("RESULT own stores: %0d load bytes differed from an older store of their core and were ordered after it",
             own_store_checked);
  endfunction

  `include "tb_top_capacity.svh"
  `include "tb_top_levels.svh"
  `include "tb_top_put.svh"
  `include "tb_top_backoff.svh"
  `include "tb_top_wide.svh"
  `include "tb_top_onereset.svh"

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    string       test;
    automatic int unsigned seed = 1;

    if (!$value$plusargs("test=%s", test)) test = "smoke";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("stall_net=%d", stall_pct_net));
    void'($value$plusargs("delay_net=%d", max_delay_net));
    void'($value$plusargs("stall_core=%d", stall_pct_core));
    void'($value$plusargs("retries=%d", max_retries));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($urandom(seed));
    verbose = $test$plusargs("verbose");
    l1_sets = TbL1Sets;
    $display("tb_top: test %s seed %0d", test, seed);

    // A falling edge on rst_ni so that flops starting from random values see the reset
    rst_n     = 1'b1;
    dut_rst_n = '1;
    #0;
    rst_n     = 1'b0;
    dut_rst_n = '0;
    set_memory_word(lock_addr, '0);
    reset_memory_order();
    wait_cycles(ResetCycles);
    for (int core = 0; core < NumCores; core++) core_of(core).requester_wins = 0;
    release_reset();

    case (test)
      "smoke":            test_smoke();
      "random":           test_random();
      "randinit":         test_random();
      "reset":            test_reset();
      "registers":        test_registers();
      "restart_window":   test_restart_window();
      "unused_op":        test_unused_op();
      "store_forwarding": test_store_forwarding();
      "bank_transfer":    test_workload("bank");
      "hot_counter":      test_workload("counter");
      "zipf_mix":         test_workload("zipf");
      "contention":       test_contention();
      "throughput":       test_throughput();
      "commit_latency":   test_commit_latency();
      "abort_latency":    test_abort_latency();
      "snoop_latency":    test_snoop_latency();
      "capacity_l1":      test_capacity_l1();
      "capacity_l2":      test_capacity_l2();
      "status_fields":    test_status_fields();
      "level_saturate":   test_level_saturate();
      "level_underflow":  test_level_underflow();
      "ownership_nack":   test_ownership_nack();
      "random_levels":    test_random_levels();
      "case_levels":      test_case_levels();
      "case_ties":        test_case_ties();
      "case_low_ties":    test_case_low_ties();
      "policy_rules":     test_policy_rules();
      "counter_clear":    test_counter_clear();
      "put_fwdgets_m":    test_put_wait(1, MsgFwdGetS, 0);
      "put_fwdgetx_m":    test_put_wait(1, MsgFwdGetX, 0);
      "put_fwdgets_e":    test_put_wait(0, MsgFwdGetS, 0);
      "put_fwdgetx_e":    test_put_wait(0, MsgFwdGetX, 0);
      "put_offer_gets_m": test_put_wait(1, MsgFwdGetS, 1);
      "put_offer_getx_e": test_put_wait(0, MsgFwdGetX, 1);
      "backoff_narrow":   test_backoff("backoff_narrow", 48, 52, 1500);
      "backoff_reversed": test_backoff("backoff_reversed", 40, 12, 1200);
      "backoff_wide":     test_backoff("backoff_wide", 3, 400, 1600);
      "backoff_random":   test_backoff_random();
      "apb_edges":        test_apb_edges();
      "capacity_l2_sure": test_capacity_l2_sure();
      "capacity_l1_busy": test_capacity_l1_busy();
      "put_several":      test_put_several();
      "reset_one_sharer": test_reset_one_sharer();
      "reset_one_owner":  test_reset_one_owner();
      "reset_one_random": test_reset_one_random();
      default:            fail($sformatf("unknown test %s", test));
    endcase

    // Every test ends with the counters of every subsystem against the models
    wait_idle();
    for (int core = 0; core < NumCores; core++) check_counters(core);
    wait_idle();
    report_conflict_model();

    if (errors != 0) $fatal(1, "TEST FAILED with %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
