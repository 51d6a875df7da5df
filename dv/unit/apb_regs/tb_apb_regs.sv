// =============================================================================
// tb_apb_regs.sv : APB register block directed and random test
// =============================================================================

module tb_apb_regs;
  import bft_pkg::*;

  localparam int unsigned WatchdogCycles = 100000;
  localparam int unsigned NarrowWidth    = 8;
  localparam int unsigned NumTargets     = 2;

  // Register map, kept apart from the design package on purpose
  localparam logic [11:0] AddrCtrl        = 12'h000;
  localparam logic [11:0] AddrInitLevel   = 12'h004;
  localparam logic [11:0] AddrBackoffMin  = 12'h008;
  localparam logic [11:0] AddrBackoffMax  = 12'h00C;
  localparam logic [11:0] AddrStatus      = 12'h010;
  localparam logic [11:0] AddrLastAbort   = 12'h014;
  localparam logic [11:0] AddrCommits     = 12'h100;
  localparam logic [11:0] AddrNacksSent   = 12'h130;
  localparam logic [11:0] AddrNacksRecv   = 12'h134;
  localparam logic [11:0] AddrRetries     = 12'h138;
  localparam logic [11:0] AddrStalls      = 12'h13C;
  localparam logic [11:0] AddrFutile      = 12'h140;
  localparam logic [11:0] AddrDropped     = 12'h144;
  localparam logic [11:0] AddrSigInserts  = 12'h148;
  localparam logic [11:0] AddrSigConflict = 12'h14C;

  // ===========================================================================
  // DUTs: full counters and narrow counters for saturation
  // ===========================================================================

  logic                         clk;
  logic                         rst_n;
  logic                         init_done;
  logic       [NumTargets-1:0]  psel;
  logic                         penable;
  logic                         pwrite;
  logic       [11:0]            paddr;
  logic       [31:0]            pwdata;
  logic       [NumTargets-1:0]  pready;
  logic       [31:0]            prdata [NumTargets];
  logic       [NumTargets-1:0]  pslverr;
  cfg_t                         cfg [NumTargets];
  tx_state_t                    tx_state;
  depth_t                       depth;
  abort_req_t                   last_abort;
  count_evt_t                   evt;

  bft_apb_regs u_dut (
    .clk_i               (clk),
    .rst_ni              (rst_n),
    .init_done_i         (init_done),
    .apb_psel_i          (psel[0]),
    .apb_penable_i       (penable && psel[0]),
    .apb_pwrite_i        (pwrite),
    .apb_paddr_i         (paddr),
    .apb_pwdata_i        (pwdata),
    .apb_pready_o        (pready[0]),
    .apb_prdata_o        (prdata[0]),
    .apb_pslverr_o       (pslverr[0]),
    .cfg_o               (cfg[0]),
    .tx_state_i          (tx_state),
    .cp_apb_depth_i      (depth),
    .cp_apb_last_abort_i (last_abort),
    .evt_i               (evt)
  );

  bft_apb_regs #(
    .CountWidth (NarrowWidth)
  ) u_dut_narrow (
    .clk_i               (clk),
    .rst_ni              (rst_n),
    .init_done_i         (init_done),
    .apb_psel_i          (psel[1]),
    .apb_penable_i       (penable && psel[1]),
    .apb_pwrite_i        (pwrite),
    .apb_paddr_i         (paddr),
    .apb_pwdata_i        (pwdata),
    .apb_pready_o        (pready[1]),
    .apb_prdata_o        (prdata[1]),
    .apb_pslverr_o       (pslverr[1]),
    .cfg_o               (cfg[1]),
    .tx_state_i          (tx_state),
    .cp_apb_depth_i      (depth),
    .cp_apb_last_abort_i (last_abort),
    .evt_i               (evt)
  );

  // ===========================================================================
  // Clock, watchdog, checks
  // ===========================================================================

  int unsigned cycle;
  int unsigned errors;
  int unsigned seed;

  initial clk = 1'b0;
  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "watchdog: test did not finish in %0d cycles", WatchdogCycles);
    end
  end

  task automatic check(input bit condition, input string what);
    if (!condition) begin
      errors++;
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  task automatic step(input int unsigned count = 1);
    repeat (count) @(posedge clk);
    #1;
  endtask

  // ===========================================================================
  // APB master
  // ===========================================================================

  task automatic apb(input int target, input bit write, input logic [11:0] address,
                     input logic [31:0] data, output logic [31:0] read_data, output bit error);
    psel[target] = 1'b1;
    penable      = 1'b0;
    pwrite       = write;
    paddr        = address;
    pwdata       = data;
    step();
    penable = 1'b1;
    #1;
    while (!pready[target]) begin
      check(!pslverr[target] && prdata[target] == '0, "response while not ready");
      step();
    end
    read_data = prdata[target];
    error     = pslverr[target];
    step();
    psel    = '0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = $urandom;
    pwdata  = $urandom;
    if (($urandom % 2) == 0) step($urandom % 3);
  endtask

  task automatic expect_read(input int target, input logic [11:0] address,
                             input logic [31:0] expected, input string what);
    logic [31:0] value;
    bit          error;
    apb(target, 1'b0, address, '0, value, error);
    check(!error, $sformatf("%s: error on read of 0x%03h", what, address));
    check(value == expected, $sformatf("%s: 0x%03h read 0x%08h, expected 0x%08h", what, address,
                                       value, expected));
  endtask

  task automatic write_reg(input int target, input logic [11:0] address, input logic [31:0] data,
                           input bit expect_error, input string what);
    logic [31:0] value;
    bit          error;
    apb(target, 1'b1, address, data, value, error);
    check(error == expect_error, $sformatf("%s: error %0d on write of 0x%03h", what, error,
                                           address));
  endtask

  // ===========================================================================
  // Counter model
  // ===========================================================================

  localparam int unsigned NumCounters = 17;

  logic [11:0] counter_address [NumCounters];
  longint      expected_count  [NumTargets][NumCounters];

  function automatic longint saturated(input int target, input longint value);
    longint limit;
    limit = (target == 0) ? 64'hFFFF_FFFF : 64'h0000_00FF;
    return (value > limit) ? limit : value;
  endfunction

  // One cycle of events; index 1 to 8 are the abort causes
  task automatic pulse(input int index, input longint amount = 1);
    evt = '0;
    case (index)
      0:  evt.commit_event = 1'b1;
      9:  evt.nack_sent = 1'b1;
      10: evt.nack_received = 1'b1;
      11: evt.retry = 1'b1;
      12: evt.stall_cycle = 1'b1;
      13: begin
        evt.futile_valid  = 1'b1;
        evt.futile_cycles = amount[31:0];
      end
      14: evt.dropped_store = 1'b1;
      15: evt.sig_insert = 1'b1;
      16: evt.sig_conflict = 1'b1;
      default: begin
        evt.abort_event = 1'b1;
        evt.abort_cause = abort_cause_e'(index);
      end
    endcase
    for (int target = 0; target < NumTargets; target++) begin
      expected_count[target][index] = saturated(target, expected_count[target][index]
                                                + ((index == 13) ? amount : 1));
    end
    step();
    evt = '0;
  endtask

  task automatic check_counters(input string what);
    step(2);
    for (int target = 0; target < NumTargets; target++) begin
      for (int index = 0; index < NumCounters; index++) begin
        expect_read(target, counter_address[index], expected_count[target][index][31:0],
                    $sformatf("%s, target %0d, counter %0d", what, target, index));
      end
    end
  endtask

  task automatic clear_counters();
    for (int target = 0; target < NumTargets; target++) begin
      for (int index = 0; index < NumCounters; index++) begin
        write_reg(target, counter_address[index], $urandom, 1'b0, "clear");
        expected_count[target][index] = 0;
      end
    end
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic do_reset(input bit init_at_once);
    rst_n     = 1'b0;
    init_done = 1'b0;
    psel      = '0;
    penable   = 1'b0;
    pwrite    = 1'b0;
    paddr     = '0;
    pwdata    = '0;
    evt       = '0;
    tx_state  = '0;
    depth     = '0;
    last_abort = '0;
    for (int target = 0; target < NumTargets; target++) begin
      for (int index = 0; index < NumCounters; index++) expected_count[target][index] = 0;
    end
    step(2);
    rst_n     = 1'b1;
    init_done = init_at_once;
  endtask

  task automatic test_reset_values();
    for (int target = 0; target < NumTargets; target++) begin
      expect_read(target, AddrCtrl, 32'h1, "reset CTRL");
      expect_read(target, AddrInitLevel, 32'd32, "reset INIT_LEVEL");
      expect_read(target, AddrBackoffMin, 32'd4, "reset BACKOFF_MIN");
      expect_read(target, AddrBackoffMax, 32'd64, "reset BACKOFF_MAX");
      expect_read(target, AddrStatus, 32'h0, "reset STATUS");
      expect_read(target, AddrLastAbort, 32'h0, "reset LAST_ABORT");
      check(cfg[target].chain_policy && cfg[target].init_level == 6'd32
            && cfg[target].backoff_min == 16'd4 && cfg[target].backoff_max == 16'd64,
            "reset configuration");
    end
    check_counters("reset");
  endtask

  task automatic test_config();
    write_reg(0, AddrCtrl, 32'hFFFF_FFFE, 1'b0, "CTRL");
    expect_read(0, AddrCtrl, 32'h2, "CTRL policy 0, sig_enable 1");
    check(!cfg[0].chain_policy, "policy output");
    write_reg(0, AddrCtrl, 32'h0000_0001, 1'b0, "CTRL");
    expect_read(0, AddrCtrl, 32'h1, "CTRL policy 1");
    check(cfg[0].chain_policy, "policy output");
    write_reg(0, AddrInitLevel, 32'hFFFF_FFC5, 1'b0, "INIT_LEVEL");
    expect_read(0, AddrInitLevel, 32'h5, "INIT_LEVEL field");
    check(cfg[0].init_level == 6'd5, "initial level output");
    write_reg(0, AddrBackoffMin, 32'hABCD_0100, 1'b0, "BACKOFF_MIN");
    write_reg(0, AddrBackoffMax, 32'h1234_0200, 1'b0, "BACKOFF_MAX");
    expect_read(0, AddrBackoffMin, 32'h0100, "BACKOFF_MIN field");
    expect_read(0, AddrBackoffMax, 32'h0200, "BACKOFF_MAX field");
    check(cfg[0].backoff_min == 16'h0100 && cfg[0].backoff_max == 16'h0200, "backoff outputs");
    write_reg(0, AddrBackoffMax, 32'h0000_0080, 1'b0, "BACKOFF_MAX below minimum");
    expect_read(0, AddrBackoffMax, 32'h0080, "BACKOFF_MAX reads as written");
    check(cfg[0].backoff_max == 16'h0100, "maximum below minimum taken as minimum");
  endtask

  task automatic test_status();
    tx_state             = '0;
    tx_state.active      = 1'b1;
    tx_state.level.valid = 1'b1;
    tx_state.level.value = 6'd45;
    tx_state.stalled     = 1'b1;
    tx_state.epoch       = 8'h77;
    depth                = 4'd7;
    last_abort           = '{cause: CauseExplicit, code: 8'h9C};
    expect_read(0, AddrStatus, {19'b0, 1'b1, 6'd45, 1'b1, 4'd7, 1'b1}, "STATUS fields");
    expect_read(0, AddrLastAbort, 32'h0000_9C08, "LAST_ABORT fields");
    write_reg(0, AddrStatus, 32'hFFFF_FFFF, 1'b0, "write to STATUS");
    write_reg(0, AddrLastAbort, 32'hFFFF_FFFF, 1'b0, "write to LAST_ABORT");
    expect_read(0, AddrLastAbort, 32'h0000_9C08, "LAST_ABORT unchanged by write");
    tx_state   = '0;
    depth      = '0;
    last_abort = '0;
    expect_read(0, AddrStatus, 32'h0, "STATUS idle");
  endtask

  task automatic test_unmapped();
    logic [11:0] addresses [10] = '{12'h018, 12'h0FC, 12'h124, 12'h128, 12'h12C, 12'h150,
                                    12'hFFC, 12'h001, 12'h102, 12'h007};
    logic [31:0] value;
    bit          error;
    foreach (addresses[index]) begin
      apb(0, 1'b0, addresses[index], '0, value, error);
      check(error && value == '0, $sformatf("read of unmapped 0x%03h", addresses[index]));
      apb(0, 1'b1, addresses[index], 32'hFFFF_FFFF, value, error);
      check(error, $sformatf("write of unmapped 0x%03h", addresses[index]));
    end
    expect_read(0, AddrCtrl, 32'h1, "CTRL unchanged by unaligned write");
    expect_read(0, AddrCommits, 32'h0, "COMMITS unchanged by unaligned write");
  endtask

  task automatic test_counters();
    for (int index = 0; index < NumCounters; index++) begin
      for (int count = 0; count <= index; count++) pulse(index, 1000 + index);
    end

    // Cause 0 is never counted
    evt             = '0;
    evt.abort_event = 1'b1;
    evt.abort_cause = CauseNone;
    step();
    evt = '0;
    check_counters("counting");

    clear_counters();
    check_counters("cleared");
  endtask

  // An event one cycle before the clearing write and one in its cycle both count
  task automatic test_clear_race();
    logic [31:0] value;
    bit          error;
    pulse(0);
    pulse(0);
    step(2);
    psel[0] = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = AddrCommits;
    evt.commit_event = 1'b1;
    step();
    penable = 1'b1;
    step();
    evt     = '0;
    psel    = '0;
    penable = 1'b0;
    expected_count[0][0] = 2;
    expected_count[1][0] = 0;
    step(2);
    apb(0, 1'b0, AddrCommits, '0, value, error);
    check(value == 32'd2, $sformatf("clear race: COMMITS read %0d, expected 2", value));
    write_reg(0, AddrCommits, '0, 1'b0, "clear");
    write_reg(1, AddrCommits, '0, 1'b0, "clear");
    expected_count[0][0] = 0;
  endtask

  task automatic test_saturation();
    for (int index = 0; index < NumCounters; index++) begin
      if (index == 13) begin
        pulse(index, 64'hFFFF_FFF0);
        pulse(index, 64'h0000_0020);
      end else begin
        repeat ((1 << NarrowWidth) + 3) pulse(index);
      end
    end
    check_counters("saturated");
    clear_counters();
    check_counters("cleared after saturation");
  endtask

  task automatic test_not_ready_until_init();
    psel[0] = 1'b1;
    pwrite  = 1'b0;
    paddr   = AddrCtrl;
    step();
    penable = 1'b1;
    repeat (5) begin
      #1;
      check(!pready[0] && !pready[1] && !pslverr[0], "ready before init done");
      step();
    end
    init_done = 1'b1;
    #1;
    check(pready[0] && prdata[0] == 32'h1, "first transfer after init done");
    step();
    psel    = '0;
    penable = 1'b0;
  endtask

  task automatic test_random(input int unsigned transfers);
    logic [31:0] value;
    bit          error;
    int          index;
    for (int unsigned number = 0; number < transfers; number++) begin
      index = $urandom % NumCounters;
      if (($urandom % 4) == 0) begin
        pulse(index, $urandom % 100);
      end else if (($urandom % 3) == 0) begin
        write_reg(number % NumTargets, counter_address[index], $urandom, 1'b0, "random clear");
        expected_count[number % NumTargets][index] = 0;
      end else begin
        step(2);
        expect_read(number % NumTargets, counter_address[index],
                    expected_count[number % NumTargets][index][31:0], "random read");
      end
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle  = 0;
    errors = 0;
    counter_address[0] = AddrCommits;
    for (int cause = 1; cause <= 8; cause++) counter_address[cause] = 12'h104 + 12'(4 * (cause - 1));
    counter_address[9]  = AddrNacksSent;
    counter_address[10] = AddrNacksRecv;
    counter_address[11] = AddrRetries;
    counter_address[12] = AddrStalls;
    counter_address[13] = AddrFutile;
    counter_address[14] = AddrDropped;
    counter_address[15] = AddrSigInserts;
    counter_address[16] = AddrSigConflict;

    do_reset(1'b0);
    test_not_ready_until_init();
    test_reset_values();
    test_config();
    test_status();
    test_unmapped();
    test_counters();
    test_clear_race();
    test_saturation();
    test_random(600);

    // Reset with counters and configuration changed, then an access in the first cycle
    for (int index = 0; index < NumCounters; index++) pulse(index, 7);
    write_reg(0, AddrInitLevel, 32'd9, 1'b0, "INIT_LEVEL");
    evt.commit_event = 1'b1;
    do_reset(1'b1);
    test_reset_values();
    test_random(300);

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "%0d checks failed", errors);
    end
    $finish;
  end

endmodule
