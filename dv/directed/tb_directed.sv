// =============================================================================
// tb_directed.sv : directed fabric race tests of one subsystem
// =============================================================================

module tb_directed;
  import bft_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  // The layout build runs on the RAM macro models or as a synthesized netlist
`ifdef BFT_TB_LAYOUT
  localparam int unsigned L1SetsTest   = L1SetsLayout;
  localparam int unsigned L2SetsTest   = L2SetsLayout;
`else
  localparam int unsigned L1SetsTest   = L1SetsTb;
  localparam int unsigned L2SetsTest   = L2SetsTb;
`endif
  localparam int unsigned FirstCycle   = L2SetsTest + 1;
  localparam int unsigned LatestCycle  = L2SetsTest + 16;
  localparam int unsigned CommitLimit  = 3;
  localparam int unsigned SnoopLimit   = 8;
  localparam int unsigned RestartLimit = 30;
  localparam int unsigned ReqTimeout   = 2000;
  localparam int unsigned IdleCycles   = 300;

  localparam core_id_t OwnId    = 6'd5;
  localparam core_id_t HigherId = 6'd9;
  localparam core_id_t LowerId  = 6'd2;
  localparam core_id_t NackerId = 6'd12;

  string       test_name;
  int unsigned watchdog_cycles;
  int unsigned seed;
  int          errors;
  bit          trace;
  int          resets;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic                          clk;
  logic                          rst_n;
  int                            cycle;

  logic      [NumLoadPorts-1:0]  ld_valid;
  logic      [NumLoadPorts-1:0]  ld_ready;
  ld_req_t   [NumLoadPorts-1:0]  ld_req;
  logic      [NumLoadPorts-1:0]  ld_rsp_valid;
  ld_rsp_t   [NumLoadPorts-1:0]  ld_rsp;
  logic                          st_valid;
  logic                          st_ready;
  st_req_t                       st_req;
  logic                          cmd_valid;
  logic                          cmd_ready;
  cmd_req_t                      cmd_req;
  logic                          cmd_rsp_valid;
  cmd_rsp_t                      cmd_rsp;
  logic                          restart_valid;
  logic                          restart_ready;
  restart_t                      restart;
  logic                          apb_psel;
  logic                          apb_penable;
  logic                          apb_pwrite;
  logic      [11:0]              apb_paddr;
  logic      [31:0]              apb_pwdata;
  logic                          apb_pready;
  logic      [31:0]              apb_prdata;
  logic                          apb_pslverr;
  logic                          req_valid;
  logic                          req_ready;
  fab_flit_t                     req_flit;
  logic                          snp_valid;
  logic                          snp_ready;
  fab_flit_t                     snp_flit;
  logic                          rsp_valid;
  logic                          rsp_ready;
  fab_flit_t                     rsp_flit;
  logic                          dat_valid;
  logic                          dat_ready;
  fab_flit_t                     dat_flit;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Cycle 0 is the first rising edge with rst_n high, so a process that
  // samples at an edge reads the number of the cycle that just ended.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= -1;
    end else begin
      cycle <= cycle + 1;
    end
  end

  // A netlist is built at one size and takes no parameters
  bft_top #(
`ifndef BFT_TB_NETLIST
    .L1Sets (L1SetsTest),
    .L2Sets (L2SetsTest)
`endif
  ) u_dut (
    .clk_i                (clk),
    .rst_ni               (rst_n),
    .core_id_i            (OwnId),
    .core_ld_valid_i      (ld_valid),
    .core_ld_ready_o      (ld_ready),
    .core_ld_req_i        (ld_req),
    .core_ld_rsp_valid_o  (ld_rsp_valid),
    .core_ld_rsp_o        (ld_rsp),
    .core_st_valid_i      (st_valid),
    .core_st_ready_o      (st_ready),
    .core_st_req_i        (st_req),
    .core_cmd_valid_i     (cmd_valid),
    .core_cmd_ready_o     (cmd_ready),
    .core_cmd_req_i       (cmd_req),
    .core_cmd_rsp_valid_o (cmd_rsp_valid),
    .core_cmd_rsp_o       (cmd_rsp),
    .core_restart_valid_o (restart_valid),
    .core_restart_ready_i (restart_ready),
    .core_restart_o       (restart),
    .apb_psel_i           (apb_psel),
    .apb_penable_i        (apb_penable),
    .apb_pwrite_i         (apb_pwrite),
    .apb_paddr_i          (apb_paddr),
    .apb_pwdata_i         (apb_pwdata),
    .apb_pready_o         (apb_pready),
    .apb_prdata_o         (apb_prdata),
    .apb_pslverr_o        (apb_pslverr),
    .fab_req_valid_o      (req_valid),
    .fab_req_ready_i      (req_ready),
    .fab_req_o            (req_flit),
    .fab_snp_valid_i      (snp_valid),
    .fab_snp_ready_o      (snp_ready),
    .fab_snp_i            (snp_flit),
    .fab_rsp_valid_o      (rsp_valid),
    .fab_rsp_ready_i      (rsp_ready),
    .fab_rsp_o            (rsp_flit),
    .fab_dat_valid_i      (dat_valid),
    .fab_dat_ready_o      (dat_ready),
    .fab_dat_i            (dat_flit)
  );

  // ===========================================================================
  // Checks and helpers
  // ===========================================================================

  function automatic void fail(string text);
    errors++;
    $error("[%0d] %s: %s", cycle, test_name, text);
  endfunction

  // A wait that times out ends the test, because later steps would only
  // report the same hang again.
  function automatic void hang(string text);
    fail(text);
    $fatal(1, "%s: %0d checks failed, ended at a hang", test_name, errors);
  endfunction

  function automatic void note(string text);
    $display("[%0d] %s: %s", cycle, test_name, text);
  endfunction

  function automatic level_t lvl(int value);
    level_t level;
    level.valid = 1'b1;
    level.value = LevelWidth'(value);
    return level;
  endfunction

  function automatic string level_text(level_t level);
    return level.valid ? $sformatf("%0d", level.value) : "none";
  endfunction

  // Line with tag in the upper bits and the L2 set in the low four bits, so
  // the low two bits give the L1 set.
  function automatic line_addr_t line_at(int tag, int l2_set);
    return line_addr_t'((tag << 4) | (l2_set & 15));
  endfunction

  function automatic word_addr_t word_at(line_addr_t line, int word);
    return {line, WordIdxWidth'(word)};
  endfunction

  function automatic line_data_t pattern(line_addr_t line, int version);
    line_data_t data;
    for (int w = 0; w < WordsPerLine; w++) begin
      data[64*w+:64] = {8'hA5, 8'(version), 8'(w), 40'(line)};
    end
    return data;
  endfunction

  function automatic word_t word_of(line_data_t data, int word);
    return data[64*word+:64];
  endfunction

  function automatic line_data_t with_word(line_data_t data, int word, word_t value);
    line_data_t result = data;
    result[64*word+:64] = value;
    return result;
  endfunction

  task automatic tick(int count = 1);
    repeat (count) @(posedge clk);
  endtask

  // ===========================================================================
  // Fabric messages
  // ===========================================================================

  typedef struct {
    msg_e       msg;
    line_addr_t addr;
    core_id_t   core_id;
    level_t     level;
    logic       tx;
    mesi_e      state;
    line_data_t data;
    int         cycle;
  } message_t;

  function automatic string msg_text(message_t m);
    return $sformatf("%s line 0x%0h id %0d level %s tx %0b state %0d", m.msg.name(), m.addr,
                     m.core_id, level_text(m.level), m.tx, m.state);
  endfunction

  function automatic fab_flit_t make_flit(msg_e msg, line_addr_t addr, core_id_t core_id,
                                          level_t level, logic tx, logic beat, mesi_e state,
                                          beat_t data);
    fab_flit_t flit;
    flit.hdr.msg     = msg;
    flit.hdr.addr    = addr;
    flit.hdr.core_id = core_id;
    flit.hdr.level   = level.valid ? level : '0;
    flit.hdr.tx      = tx;
    flit.hdr.beat    = beat;
    flit.hdr.state   = state;
    flit.data        = data;
    return flit;
  endfunction

  // ===========================================================================
  // Fabric agent state
  // ===========================================================================

  // Lines marked scripted are answered by the test. Other requests are served
  // by a one-core home that keeps the memory image and this core's rights.
  bit         scripted       [line_addr_t];
  line_data_t memory         [line_addr_t];
  bit         dir_owner      [line_addr_t];
  bit         dir_sharer     [line_addr_t];
  mesi_e      gets_state     [line_addr_t];
  int         req_open       [line_addr_t];
  int         compack_due    [line_addr_t];
  int         snoop_open     [line_addr_t];
  msg_e       snoop_msg      [line_addr_t];
  logic       snoop_req_tx   [line_addr_t];

  message_t   script_req_q   [$];
  message_t   auto_req_q     [$];
  message_t   rsp_q          [$];
  message_t   req_log        [$];
  fab_flit_t  snp_q          [$];
  fab_flit_t  dat_q          [$];
  int         snp_accept_q   [$];
  int         dat_last_cycle;
  int         snp_sent;
  int         req_outstanding;
  int         req_peak;
  int         auto_delay;
  int         rsp_stall_percent;
  int         req_stall_percent;
  bit         req_hold;
  bit         rsp_hold;
  bit         agent_clear;
  bit         hold_inputs;

  function automatic line_data_t memory_of(line_addr_t line);
    if (!memory.exists(line)) begin
      memory[line] = pattern(line, 0);
    end
    return memory[line];
  endfunction

  function automatic void forget_core();
    scripted.delete();
    dir_owner.delete();
    dir_sharer.delete();
    gets_state.delete();
    req_open.delete();
    compack_due.delete();
    snoop_open.delete();
    snoop_msg.delete();
    snoop_req_tx.delete();
    script_req_q.delete();
    auto_req_q.delete();
    rsp_q.delete();
    snp_q.delete();
    dat_q.delete();
    req_outstanding = 0;
  endfunction

  // ===========================================================================
  // REQ monitor
  // ===========================================================================

  message_t req_partial;
  bit       req_partial_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      req_partial_valid = 1'b0;
    end else if (req_valid && req_ready) begin
      check_req_flit(req_flit);
    end
  end

  function automatic void check_req_flit(fab_flit_t flit);
    fab_hdr_t hdr = flit.hdr;
    message_t m;

    if (req_partial_valid) begin
      if (hdr.msg != MsgPutM || hdr.addr != req_partial.addr || hdr.beat != 1'b1) begin
        fail($sformatf("REQ flit %s between the beats of a PutM", hdr.msg.name()));
      end
      req_partial.data[BeatWidth+:BeatWidth] = flit.data;
      req_partial_valid = 1'b0;
      take_req(req_partial);
      return;
    end

    m.msg     = hdr.msg;
    m.addr    = hdr.addr;
    m.core_id = hdr.core_id;
    m.level   = hdr.level;
    m.tx      = hdr.tx;
    m.state   = hdr.state;
    m.data    = '0;
    m.data[0+:BeatWidth] = flit.data;
    m.cycle   = cycle;

    if (hdr.core_id != OwnId) fail($sformatf("REQ %s with core ID %0d", hdr.msg.name(), hdr.core_id));
    if (!hdr.level.valid && hdr.level.value != '0) fail("REQ level value without the valid bit");
    if (hdr.beat != 1'b0) fail($sformatf("REQ %s starts with beat 1", hdr.msg.name()));

    case (hdr.msg)
      MsgGetS, MsgGetX, MsgUpgrade: begin
        if (hdr.state != MesiI || flit.data != '0) fail($sformatf("REQ %s unused field set", hdr.msg.name()));
        take_req(m);
      end
      MsgPutM: begin
        if (hdr.level != '0 || hdr.tx || hdr.state != MesiM) fail("PutM header fields");
        req_partial = m;
        req_partial_valid = 1'b1;
      end
      MsgPutE: begin
        if (hdr.level != '0 || hdr.tx || hdr.state != MesiE || flit.data != '0) fail("PutE header fields");
        take_req(m);
      end
      default: fail($sformatf("REQ carries code %0d", hdr.msg));
    endcase
  endfunction

  function automatic void take_req(message_t m);
    if (trace) note($sformatf("REQ %s", msg_text(m)));
    req_log.push_back(m);
    if (m.msg inside {MsgGetS, MsgGetX, MsgUpgrade}) begin
      if (req_open.exists(m.addr) && req_open[m.addr] > 0) begin
        fail($sformatf("second request outstanding for one line: %s", msg_text(m)));
      end
      req_open[m.addr] = 1;
      req_outstanding++;
      if (req_outstanding > req_peak) req_peak = req_outstanding;
    end
    if (scripted.exists(m.addr) && scripted[m.addr]) begin
      script_req_q.push_back(m);
    end else begin
      auto_req_q.push_back(m);
    end
  endfunction

  function automatic void close_req(line_addr_t line);
    if (req_open.exists(line) && req_open[line] > 0) begin
      req_open[line] = 0;
      req_outstanding--;
    end
  endfunction

  // ===========================================================================
  // RSP monitor
  // ===========================================================================

  message_t rsp_partial;
  bit       rsp_partial_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_partial_valid = 1'b0;
    end else if (rsp_valid && rsp_ready) begin
      check_rsp_flit(rsp_flit);
    end
  end

  function automatic void check_rsp_flit(fab_flit_t flit);
    fab_hdr_t hdr = flit.hdr;
    message_t m;

    if (rsp_partial_valid) begin
      if (hdr.msg != MsgAckData || hdr.addr != rsp_partial.addr || hdr.beat != 1'b1
          || hdr.state != rsp_partial.state) begin
        fail($sformatf("RSP flit %s between the beats of an AckData", hdr.msg.name()));
      end
      rsp_partial.data[BeatWidth+:BeatWidth] = flit.data;
      rsp_partial_valid = 1'b0;
      take_rsp(rsp_partial);
      return;
    end

    m.msg     = hdr.msg;
    m.addr    = hdr.addr;
    m.core_id = hdr.core_id;
    m.level   = hdr.level;
    m.tx      = hdr.tx;
    m.state   = hdr.state;
    m.data    = '0;
    m.data[0+:BeatWidth] = flit.data;
    m.cycle   = cycle;

    if (hdr.core_id != OwnId) fail($sformatf("RSP %s with core ID %0d", hdr.msg.name(), hdr.core_id));
    if (hdr.beat != 1'b0) fail($sformatf("RSP %s starts with beat 1", hdr.msg.name()));
    if (hdr.tx) fail($sformatf("RSP %s with tx set", hdr.msg.name()));

    case (hdr.msg)
      MsgAck, MsgCompAck: begin
        if (hdr.level != '0 || hdr.state != MesiI || flit.data != '0) begin
          fail($sformatf("RSP %s unused field set", hdr.msg.name()));
        end
        take_rsp(m);
      end
      MsgNack: begin
        if (!hdr.level.valid) fail("RSP Nack without a valid level");
        if (hdr.state != MesiI || flit.data != '0) fail("RSP Nack unused field set");
        take_rsp(m);
      end
      MsgAckData: begin
        if (hdr.level != '0) fail("AckData with a level");
        if (!(hdr.state inside {MesiE, MesiM})) fail($sformatf("AckData state %0d", hdr.state));
        rsp_partial = m;
        rsp_partial_valid = 1'b1;
      end
      default: fail($sformatf("RSP carries code %0d", hdr.msg));
    endcase
  endfunction

  function automatic void take_rsp(message_t m);
    if (trace) note($sformatf("RSP %s", msg_text(m)));
    if (m.msg == MsgCompAck) begin
      if (!compack_due.exists(m.addr) || compack_due[m.addr] == 0) begin
        fail($sformatf("CompAck not expected for line 0x%0h", m.addr));
      end else begin
        compack_due[m.addr]--;
        close_req(m.addr);
      end
      return;
    end

    if (!snoop_open.exists(m.addr) || snoop_open[m.addr] == 0) begin
      fail($sformatf("answer without a snoop: %s", msg_text(m)));
    end else begin
      snoop_open[m.addr]--;
      if (m.msg == MsgAck && snoop_msg[m.addr] != MsgInv) fail($sformatf("Ack answers %s", snoop_msg[m.addr].name()));
      if (m.msg == MsgAckData && snoop_msg[m.addr] == MsgInv) fail("AckData answers Inv");
      if (m.msg == MsgNack && !snoop_req_tx[m.addr]) fail("Nack answers a non-transactional request");
    end
    rsp_q.push_back(m);
  endfunction

  // ===========================================================================
  // SNP and DAT drivers
  // ===========================================================================

  always @(posedge clk) begin
    if ((!rst_n || agent_clear) && !hold_inputs) begin
      snp_valid <= 1'b0;
    end else if (rst_n) begin
      if (snp_valid && snp_ready) begin
        snp_accept_q.push_back(cycle);
        void'(snp_q.pop_front());
      end
      if (snp_q.size() > 0) begin
        snp_valid <= 1'b1;
        snp_flit  <= snp_q[0];
      end else begin
        snp_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if ((!rst_n || agent_clear) && !hold_inputs) begin
      dat_valid <= 1'b0;
    end else if (rst_n) begin
      if (dat_valid && dat_ready) begin
        dat_last_cycle = cycle;
        if (dat_q[0].hdr.msg == MsgNack) close_req(dat_q[0].hdr.addr);
        void'(dat_q.pop_front());
      end
      if (dat_q.size() > 0) begin
        dat_valid <= 1'b1;
        dat_flit  <= dat_q[0];
      end else begin
        dat_valid <= 1'b0;
      end
    end
  end

  // Backpressure on REQ and RSP
  always @(posedge clk) begin
    if (!rst_n) begin
      req_ready <= 1'b1;
      rsp_ready <= 1'b1;
    end else begin
      req_ready <= !req_hold && ($urandom_range(99) >= req_stall_percent);
      rsp_ready <= !rsp_hold && ($urandom_range(99) >= rsp_stall_percent);
    end
  end

  function automatic int send_snp(msg_e msg, line_addr_t line, core_id_t requester, level_t level,
                                  logic tx);
    snp_q.push_back(make_flit(msg, line, requester, level, tx, 1'b0, MesiI, '0));
    if (!snoop_open.exists(line)) snoop_open[line] = 0;
    snoop_open[line]++;
    snoop_msg[line]    = msg;
    snoop_req_tx[line] = tx;
    return snp_sent++;
  endfunction

  task automatic wait_snp_accepted(int number, output int accepted);
    int waited = 0;
    while (snp_accept_q.size() <= number) begin
      tick();
      if (++waited > ReqTimeout) begin
        hang($sformatf("SNP %0d never accepted", number));
        accepted = -1;
        return;
      end
    end
    accepted = snp_accept_q[number];
  endtask

  function automatic void send_data(line_addr_t line, mesi_e state, line_data_t data);
    dat_q.push_back(make_flit(MsgData, line, '0, '0, 1'b0, 1'b0, state, data[0+:BeatWidth]));
    dat_q.push_back(make_flit(MsgData, line, '0, '0, 1'b0, 1'b1, state, data[BeatWidth+:BeatWidth]));
    if (!compack_due.exists(line)) compack_due[line] = 0;
    compack_due[line]++;
  endfunction

  function automatic void send_grant(line_addr_t line);
    dat_q.push_back(make_flit(MsgGrant, line, '0, '0, 1'b0, 1'b0, MesiM, '0));
    if (!compack_due.exists(line)) compack_due[line] = 0;
    compack_due[line]++;
  endfunction

  function automatic void send_nack(line_addr_t line, core_id_t nacker, level_t level);
    dat_q.push_back(make_flit(MsgNack, line, nacker, level, 1'b0, 1'b0, MesiI, '0));
  endfunction

  function automatic void send_putack(line_addr_t line);
    dat_q.push_back(make_flit(MsgPutAck, line, '0, '0, 1'b0, 1'b0, MesiI, '0));
  endfunction

  task automatic wait_dat_idle();
    while (dat_q.size() > 0) tick();
  endtask

  // ===========================================================================
  // One-core home for unscripted lines
  // ===========================================================================

  initial begin
    message_t m;
    forever begin
      @(posedge clk);
      if (auto_req_q.size() == 0) continue;
      m = auto_req_q.pop_front();
      repeat (auto_delay) @(posedge clk);
      if (agent_clear) continue;
      serve_auto(m);
    end
  end

  function automatic void serve_auto(message_t m);
    bit owner  = dir_owner.exists(m.addr) && dir_owner[m.addr];
    bit sharer = dir_sharer.exists(m.addr) && dir_sharer[m.addr];

    case (m.msg)
      MsgGetS: begin
        if (owner) fail($sformatf("GetS from the owner of line 0x%0h", m.addr));
        if (gets_state.exists(m.addr) && gets_state[m.addr] == MesiS) begin
          dir_sharer[m.addr] = 1'b1;
          send_data(m.addr, MesiS, memory_of(m.addr));
        end else begin
          dir_owner[m.addr]  = 1'b1;
          dir_sharer[m.addr] = 1'b0;
          send_data(m.addr, MesiE, memory_of(m.addr));
        end
      end
      MsgGetX, MsgUpgrade: begin
        if (owner) fail($sformatf("%s from the owner of line 0x%0h", m.msg.name(), m.addr));
        dir_owner[m.addr]  = 1'b1;
        dir_sharer[m.addr] = 1'b0;
        if (m.msg == MsgUpgrade && sharer) begin
          send_grant(m.addr);
        end else begin
          send_data(m.addr, MesiM, memory_of(m.addr));
        end
      end
      MsgPutM, MsgPutE: begin
        if (owner) begin
          if (m.msg == MsgPutM) memory[m.addr] = m.data;
          dir_owner[m.addr] = 1'b0;
        end
        send_putack(m.addr);
      end
      default: fail($sformatf("home cannot serve %s", m.msg.name()));
    endcase
  endfunction

  // Home bookkeeping after a snoop answer
  function automatic void home_after_snoop(message_t answer, msg_e snoop);
    if (answer.msg == MsgNack) return;
    if (answer.msg == MsgAckData) memory[answer.addr] = answer.data;
    dir_owner[answer.addr]  = 1'b0;
    dir_sharer[answer.addr] = (snoop == MsgFwdGetS);
  endfunction

  // ===========================================================================
  // Scripted REQ and RSP
  // ===========================================================================

  task automatic expect_req(line_addr_t line, output message_t m, input int timeout = ReqTimeout);
    int waited = 0;
    forever begin
      for (int i = 0; i < script_req_q.size(); i++) begin
        if (script_req_q[i].addr == line) begin
          m = script_req_q[i];
          script_req_q.delete(i);
          return;
        end
      end
      tick();
      if (++waited > timeout) begin
        hang($sformatf("no REQ for line 0x%0h", line));
        m.msg = MsgNone;
        return;
      end
    end
  endtask

  task automatic expect_rsp(line_addr_t line, output message_t m, input int timeout = ReqTimeout);
    int waited = 0;
    forever begin
      for (int i = 0; i < rsp_q.size(); i++) begin
        if (rsp_q[i].addr == line) begin
          m = rsp_q[i];
          rsp_q.delete(i);
          return;
        end
      end
      tick();
      if (++waited > timeout) begin
        hang($sformatf("no answer for line 0x%0h", line));
        m.msg = MsgNone;
        return;
      end
    end
  endtask

  // First valid cycle of the next RSP flit of a line, seen before ready
  int rsp_first_valid [line_addr_t];

  always @(posedge clk) begin
    if (rst_n && rsp_valid && !rsp_partial_valid && !rsp_first_valid.exists(rsp_flit.hdr.addr)) begin
      rsp_first_valid[rsp_flit.hdr.addr] = cycle;
    end
    if (rst_n && rsp_valid && rsp_ready && rsp_flit.hdr.beat == 1'b0
        && rsp_flit.hdr.msg != MsgAckData) begin
      rsp_first_valid.delete(rsp_flit.hdr.addr);
    end
    if (rst_n && rsp_valid && rsp_ready && rsp_flit.hdr.beat == 1'b1) begin
      rsp_first_valid.delete(rsp_flit.hdr.addr);
    end
  end

  task automatic snoop_and_answer(msg_e msg, line_addr_t line, core_id_t requester, level_t level,
                                  logic tx, output message_t answer, output int latency);
    int number;
    int accepted;
    number = send_snp(msg, line, requester, level, tx);
    wait_snp_accepted(number, accepted);
    expect_rsp(line, answer);
    latency = answer.cycle - accepted;
    home_after_snoop(answer, msg);
  endtask

  // ===========================================================================
  // Core driver
  // ===========================================================================

  bit        ld_busy   [NumLoadPorts][16];
  bit        ld_done   [NumLoadPorts][16];
  word_t     ld_data   [NumLoadPorts][16];
  ld_status_e ld_status [NumLoadPorts][16];
  int        ld_cycle  [NumLoadPorts][16];
  int        ld_next   [NumLoadPorts];
  bit        cmd_lock;

  cmd_rsp_t  cmd_rsp_q [$];
  int        cmd_rsp_cycle_q [$];
  int        cmd_accepted;
  int        cmd_answered;
  int        cmd_accept_cycle;

  restart_t  restart_q [$];
  int        restart_cycle_q [$];
  bit        restart_auto;
  int        restart_first;
  bit        restart_seen_valid;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NumLoadPorts; p++) begin
        if (ld_rsp_valid[p]) begin
          if (!ld_busy[p][ld_rsp[p].id]) begin
            fail($sformatf("load port %0d answers ID %0d that is not outstanding", p, ld_rsp[p].id));
          end
          if (ld_rsp[p].status == LdAborted && ld_rsp[p].data != '0) fail("LdAborted with data");
          ld_busy[p][ld_rsp[p].id]   = 1'b0;
          ld_done[p][ld_rsp[p].id]   = 1'b1;
          ld_data[p][ld_rsp[p].id]   = ld_rsp[p].data;
          ld_status[p][ld_rsp[p].id] = ld_rsp[p].status;
          ld_cycle[p][ld_rsp[p].id]  = cycle;
        end
      end
      if (cmd_rsp_valid) begin
        if (cmd_answered >= cmd_accepted) fail("command response without a command");
        cmd_answered++;
        cmd_rsp_q.push_back(cmd_rsp);
        cmd_rsp_cycle_q.push_back(cycle);
      end
      if (restart_valid && !restart_seen_valid) begin
        restart_seen_valid = 1'b1;
        restart_first      = cycle;
      end
      if (restart_valid && restart_ready) begin
        restart_q.push_back(restart);
        restart_cycle_q.push_back(restart_first);
        restart_seen_valid = 1'b0;
      end
    end else begin
      restart_seen_valid = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      restart_ready <= hold_inputs;
    end else begin
      restart_ready <= restart_auto && restart_valid && !restart_ready;
    end
  end

  // Each port has one driver process, so a request follows the previous one
  // back to back without two assignments to its valid in one time step.
  ld_req_t   ld_q         [NumLoadPorts][$];
  int        ld_pushed    [NumLoadPorts];
  int        ld_taken     [NumLoadPorts];
  int        ld_accept_cycle [NumLoadPorts];
  st_req_t   st_q         [$];
  int        st_pushed;
  int        st_taken;
  int        st_accept_cycle;
  cmd_req_t  cmd_q        [$];

  always @(posedge clk) begin
    if ((!rst_n || agent_clear) && !hold_inputs) begin
      ld_valid  <= '0;
      st_valid  <= 1'b0;
      cmd_valid <= 1'b0;
    end else if (rst_n) begin
      for (int p = 0; p < NumLoadPorts; p++) begin
        if (ld_valid[p] && ld_ready[p]) begin
          void'(ld_q[p].pop_front());
          ld_taken[p]++;
          ld_accept_cycle[p] = cycle;
        end
        ld_valid[p] <= ld_q[p].size() > 0;
        if (ld_q[p].size() > 0) ld_req[p] <= ld_q[p][0];
      end

      if (st_valid && st_ready) begin
        void'(st_q.pop_front());
        st_taken++;
        st_accept_cycle = cycle;
      end
      st_valid <= st_q.size() > 0;
      if (st_q.size() > 0) st_req <= st_q[0];

      if (cmd_valid && cmd_ready) begin
        void'(cmd_q.pop_front());
        cmd_accepted++;
        cmd_accept_cycle = cycle;
      end
      cmd_valid <= cmd_q.size() > 0;
      if (cmd_q.size() > 0) cmd_req <= cmd_q[0];
    end
  end

  function automatic bit stuck(inout int waited, input string what);
    if (++waited > 2 * ReqTimeout) hang($sformatf("%s never ready", what));
    return 1'b0;
  endfunction

  task automatic issue_load(int port, word_addr_t addr, logic tx, output int id);
    int generation = resets;
    int waited     = 0;
    int ticket;

    id = ld_next[port];
    while (ld_busy[port][id]) id = (id + 1) % 16;
    ld_next[port] = (id + 1) % 16;
    ld_busy[port][id] = 1'b1;
    ld_done[port][id] = 1'b0;

    ticket = ld_pushed[port]++;
    ld_q[port].push_back('{addr: addr, id: load_id_t'(id), tx: tx});
    while (ld_taken[port] <= ticket && generation == resets && !stuck(waited, "load port")) tick();
  endtask

  task automatic wait_load(int port, int id, output word_t data, output ld_status_e status,
                           input int timeout = 4 * ReqTimeout);
    int waited = 0;
    int generation = resets;
    while (!ld_done[port][id]) begin
      tick();
      if (generation != resets) return;
      if (++waited > timeout) begin
        hang($sformatf("load port %0d ID %0d never answered", port, id));
        data   = '0;
        status = LdAborted;
        return;
      end
    end
    data   = ld_data[port][id];
    status = ld_status[port][id];
  endtask

  task automatic load(int port, word_addr_t addr, logic tx, output word_t data,
                      output ld_status_e status);
    int id;
    issue_load(port, addr, tx, id);
    wait_load(port, id, data, status);
  endtask

  task automatic load_expect(word_addr_t addr, logic tx, word_t expected, string what);
    word_t      data;
    ld_status_e status;
    load(0, addr, tx, data, status);
    if (status != LdOk) fail($sformatf("%s: load answered LdAborted", what));
    else if (data != expected) fail($sformatf("%s: load 0x%0h, expected 0x%0h", what, data, expected));
  endtask

  task automatic store(word_addr_t addr, word_t data, logic tx, byte_mask_t mask = '1);
    int generation = resets;
    int waited     = 0;
    int ticket     = st_pushed++;
    st_q.push_back('{addr: addr, mask: mask, data: data, tx: tx});
    while (st_taken <= ticket && generation == resets && !stuck(waited, "store port")) tick();
  endtask

  task automatic command(cmd_op_e op, output cmd_rsp_t rsp, input sw_code_t code = '0);
    int waited     = 0;
    int generation = resets;
    int ticket;

    rsp = '{status: CmdError, depth: '1};
    while (cmd_lock) tick();
    cmd_lock = 1'b1;
    ticket = cmd_accepted;
    cmd_q.push_back('{op: op, code: code});
    while (cmd_accepted <= ticket && generation == resets && !stuck(waited, "command port")) tick();
    waited = 0;
    while (cmd_rsp_q.size() == 0 && generation == resets) begin
      tick();
      if (++waited > ReqTimeout) hang($sformatf("%s never answered", op.name()));
    end
    if (generation != resets) return;
    rsp = cmd_rsp_q.pop_front();
    void'(cmd_rsp_cycle_q.pop_front());
    cmd_lock = 1'b0;
  endtask

  task automatic command_expect(cmd_op_e op, cmd_status_e status, int depth, string what,
                                sw_code_t code = '0);
    cmd_rsp_t rsp;
    command(op, rsp, code);
    if (rsp.status != status || rsp.depth != depth_t'(depth)) begin
      fail($sformatf("%s: %s answered %s depth %0d, expected %s depth %0d", what, op.name(),
                     rsp.status.name(), rsp.depth, status.name(), depth));
    end
  endtask

  task automatic expect_restart(abort_cause_e cause, string what, int timeout = ReqTimeout);
    int waited = 0;
    while (restart_q.size() == 0) begin
      tick();
      if (++waited > timeout) begin
        hang($sformatf("%s: no restart", what));
        return;
      end
    end
    if (restart_q[0].cause != cause) begin
      fail($sformatf("%s: restart cause %s, expected %s", what, restart_q[0].cause.name(), cause.name()));
    end
    void'(restart_q.pop_front());
    void'(restart_cycle_q.pop_front());
  endtask

  task automatic expect_no_restart(string what, int cycles = 60);
    tick(cycles);
    if (restart_q.size() != 0 || restart_valid) begin
      fail($sformatf("%s: unexpected restart, cause %s", what,
                     restart_valid ? restart.cause.name() : restart_q[0].cause.name()));
      restart_q.delete();
      restart_cycle_q.delete();
    end
  endtask

  // ===========================================================================
  // APB driver
  // ===========================================================================

  task automatic apb_access(logic write, logic [11:0] addr, logic [31:0] wdata,
                            output logic [31:0] rdata, input bit error_expected = 1'b0);
    apb_psel    <= 1'b1;
    apb_penable <= 1'b0;
    apb_pwrite  <= write;
    apb_paddr   <= addr;
    apb_pwdata  <= wdata;
    tick();
    apb_penable <= 1'b1;
    do tick(); while (!apb_pready);
    rdata = apb_prdata;
    if (error_expected ? apb_pslverr !== 1'b1 : apb_pslverr === 1'b1) begin
      fail($sformatf("APB %s at 0x%0h", error_expected ? "error missing" : "error", addr));
    end
    if (error_expected && !write && rdata !== '0) begin
      fail($sformatf("APB error read of 0x%0h returns 0x%0h", addr, rdata));
    end
    apb_psel    <= 1'b0;
    apb_penable <= 1'b0;
    tick();
  endtask

  task automatic apb_write(logic [11:0] addr, logic [31:0] wdata);
    logic [31:0] unused;
    apb_access(1'b1, addr, wdata, unused);
  endtask

  task automatic apb_read(logic [11:0] addr, output logic [31:0] rdata);
    apb_access(1'b0, addr, '0, rdata);
  endtask

  // Channels valid in the cycle before each reset, in the order load, store,
  // command, REQ, SNP, RSP, DAT
  logic [6:0] busy_before_reset;
  logic [6:0] busy_last;
  logic       reset_last;

  always @(posedge clk) begin
    if (!rst_n && !reset_last) busy_before_reset <= busy_last;
    reset_last <= !rst_n;
    busy_last  <= {dat_valid, rsp_valid, snp_valid, req_valid, cmd_valid, st_valid, |ld_valid};
  end

  // ===========================================================================
  // Known control outputs
  // ===========================================================================

  // With +known (or +test=xstart) every handshake output must be 0 or 1 in
  // every cycle from the first reset on. It is sampled at the falling edge,
  // clear of the register updates of a netlist at the rising one.
  localparam int unsigned KnownOutputs = 14;

  bit                      known_check;
  int                      known_cycles;
  int                      known_faults [KnownOutputs];
  logic [KnownOutputs-1:0] known_outputs;

  assign known_outputs = {ld_ready, ld_rsp_valid, st_ready, cmd_ready, cmd_rsp_valid,
                          restart_valid, apb_pready, apb_pslverr, req_valid, snp_ready,
                          rsp_valid, dat_ready};

  function automatic string known_name(int bit_index);
    case (bit_index)
      13:      return "core_ld_ready_o[1]";
      12:      return "core_ld_ready_o[0]";
      11:      return "core_ld_rsp_valid_o[1]";
      10:      return "core_ld_rsp_valid_o[0]";
      9:       return "core_st_ready_o";
      8:       return "core_cmd_ready_o";
      7:       return "core_cmd_rsp_valid_o";
      6:       return "core_restart_valid_o";
      5:       return "apb_pready_o";
      4:       return "apb_pslverr_o";
      3:       return "fab_req_valid_o";
      2:       return "fab_snp_ready_o";
      1:       return "fab_rsp_valid_o";
      default: return "fab_dat_ready_o";
    endcase
  endfunction

  // The first cycle of each output that is unknown is reported, later ones
  // are counted
  always @(negedge clk) begin
    if (known_check && resets > 0) begin
      known_cycles++;
      for (int b = 0; b < KnownOutputs; b++) begin
        if ($isunknown(known_outputs[b])) begin
          if (known_faults[b] == 0) begin
            fail($sformatf("%s is %b %s, expected 0 or 1", known_name(b), known_outputs[b],
                           rst_n ? "after reset" : "in reset"));
          end
          known_faults[b]++;
        end
      end
    end
  end

  function automatic void known_summary(int least_cycles);
    int total = 0;
    foreach (known_faults[b]) begin
      if (known_faults[b] > 0) note($sformatf("%s unknown in %0d cycles", known_name(b), known_faults[b]));
      total += known_faults[b];
    end
    note($sformatf("control outputs checked for unknown values in %0d cycles, %0d faults",
                   known_cycles, total));
    if (known_cycles < least_cycles) begin
      fail($sformatf("control outputs checked in %0d cycles, expected at least %0d",
                     known_cycles, least_cycles));
    end
  endfunction

  // ===========================================================================
  // Reset
  // ===========================================================================

  task automatic idle_inputs();
    ld_req      <= '0;
    st_req      <= '0;
    cmd_req     <= '0;
    apb_psel    <= 1'b0;
    apb_penable <= 1'b0;
    apb_pwrite  <= 1'b0;
    apb_paddr   <= '0;
    apb_pwdata  <= '0;
    snp_flit    <= '0;
    dat_flit    <= '0;
  endtask

  // The core, the home and their queues are cleared with the block, as a
  // neighbour that is reset together with it.
  task automatic reset_block(int low_cycles = 4, bit release_reset = 1'b1);
    @(negedge clk);
    rst_n = 1'b0;
    resets++;
    agent_clear = 1'b1;
    idle_inputs();
    forget_ports();
    repeat (low_cycles) @(negedge clk);
    agent_clear = 1'b0;
    if (release_reset) rst_n = 1'b1;
  endtask

  // Port queues and records of the core and the home
  function automatic void forget_ports();
    cmd_lock = 1'b0;
    for (int p = 0; p < NumLoadPorts; p++) begin
      ld_q[p].delete();
      ld_pushed[p]       = 0;
      ld_taken[p]        = 0;
      ld_accept_cycle[p] = -1;
    end
    st_q.delete();
    st_pushed       = 0;
    st_taken        = 0;
    st_accept_cycle = -1;
    cmd_q.delete();
    cmd_accept_cycle = -1;
    forget_core();
    for (int p = 0; p < NumLoadPorts; p++) begin
      for (int i = 0; i < 16; i++) begin
        ld_busy[p][i] = 1'b0;
        ld_done[p][i] = 1'b0;
      end
    end
    cmd_rsp_q.delete();
    cmd_rsp_cycle_q.delete();
    cmd_accepted = 0;
    cmd_answered = 0;
    restart_q.delete();
    restart_cycle_q.delete();
    rsp_first_valid.delete();
    snp_accept_q.delete();
    snp_sent = 0;
  endfunction

  task automatic wait_ready();
    while (cycle < int'(LatestCycle)) tick();
    tick();
  endtask

  // ===========================================================================
  // Common setup
  // ===========================================================================

  // Line owned in E by this core after a non-transactional load
  task automatic fetch_line(line_addr_t line, string what);
    load_expect(word_at(line, 0), 1'b0, word_of(memory_of(line), 0), what);
  endtask

  task automatic drain_wait(int cycles = 40);
    tick(cycles);
  endtask

  task automatic check_quiet(string what);
    tick(20);
    if (script_req_q.size() != 0) begin
      fail($sformatf("%s: %0d unanswered REQ, first %s", what, script_req_q.size(),
                     msg_text(script_req_q[0])));
    end
    if (rsp_q.size() != 0) fail($sformatf("%s: extra RSP %s", what, msg_text(rsp_q[0])));
  endtask

  `include "tb_directed_l2.svh"
  `include "tb_directed_tests.svh"
  `include "tb_directed_l1.svh"
  `include "tb_directed_abort.svh"
  `include "tb_directed_snoop.svh"
  `include "tb_directed_fill.svh"
  `include "tb_directed_reset.svh"
  `include "tb_directed_liveness.svh"
  `include "tb_directed_progress.svh"
  `include "tb_directed_snooppick.svh"
  `include "tb_directed_fwdhold.svh"
  `include "tb_directed_snoopstream.svh"
  `include "tb_directed_txrules.svh"
  `include "tb_directed_ownlate.svh"
  `include "tb_directed_stallend.svh"
  `include "tb_directed_stallstream.svh"
  `include "tb_directed_fwdfill.svh"
  `include "tb_directed_fwdhunt.svh"

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin : watchdog
    if (!$value$plusargs("watchdog=%d", watchdog_cycles)) watchdog_cycles = 200000;
    repeat (watchdog_cycles) @(posedge clk);
    $fatal(1, "%s: watchdog after %0d cycles", test_name, watchdog_cycles);
  end

  initial begin : main
    if (!$value$plusargs("test=%s", test_name)) test_name = "dr1_committed_increment";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    known_check = $test$plusargs("known") || test_name == "xstart";
    trace = $test$plusargs("trace");
    void'($urandom(seed));
    errors            = 0;
    resets            = 0;
    auto_delay        = 2;
    if (!$value$plusargs("rsp_stall=%d", rsp_stall_percent)) rsp_stall_percent = 0;
    if (!$value$plusargs("req_stall=%d", req_stall_percent)) req_stall_percent = 0;
    req_hold          = 1'b0;
    rsp_hold          = 1'b0;
    restart_auto      = 1'b1;
    agent_clear       = 1'b0;
    hold_inputs       = 1'b0;
    snp_sent          = 0;
    req_peak          = 0;
    dat_last_cycle    = 0;
    ld_next           = '{default: 0};
    rst_n             = 1'b0;
    idle_inputs();
    reset_block();
    if (test_name != "reset_first_access") wait_ready();

    run_test(test_name);

    tick(10);
    if (known_check) known_summary(test_name == "xstart" ? int'(IdleCycles) : 1);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "%s: %0d checks failed", test_name, errors);
    end
  end

endmodule
