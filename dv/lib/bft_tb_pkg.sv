// =============================================================================
// bft_tb_pkg.sv : testbench sizes, knobs, programs and shared state
// =============================================================================

package bft_tb_pkg;

  import bft_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned NumCores     = 16;
  localparam int unsigned NumRegs      = 16;
  localparam int unsigned ZeroReg      = NumRegs - 1;
  localparam int unsigned MaxInFlight  = 1 << LoadIdWidth;

  // ===========================================================================
  // Knobs, set from plusargs before reset ends
  // ===========================================================================

  int unsigned stall_pct_net   = 20;
  int unsigned max_delay_net   = 3;
  int unsigned stall_pct_core  = 10;
  int unsigned max_retries     = 4;
  int unsigned progress_limit  = 20000;
  longint unsigned cycle       = 0;
  longint unsigned progress    = 0;
  longint unsigned last_commit = 0;
  longint unsigned max_commit_gap = 0;
  int unsigned errors          = 0;
  bit          verbose         = 0;

  // Home memory, by line; a line never written holds init_line()
  line_data_t home_memory[line_addr_t];

  // Fallback lock word, read first by every transaction of a workload
  word_addr_t lock_addr = word_addr_t'('h7_0000);

  // ===========================================================================
  // Core programs
  // ===========================================================================

  typedef enum int {
    OpLoad,
    OpStore,
    OpWait,
    OpIdle,
    OpCmd,
    OpTxn,
    OpApbRead,
    OpApbWrite,
    OpExpectLoad
  } op_kind_e;

  typedef struct {
    op_kind_e    kind;
    word_addr_t  addr;
    byte_mask_t  mask;
    word_t       data;
    logic        tx;
    int          port;
    cmd_op_e     cmd;
    sw_code_t    code;
    int unsigned count;
  } op_t;

  typedef enum int {
    StepRead,
    StepWrite
  } step_kind_e;

  // Write steps store regs[reg] + add; ZeroReg reads as zero
  typedef struct {
    step_kind_e  kind;
    word_addr_t  addr;
    int unsigned reg_index;
    word_t       add;
  } step_t;

  typedef step_t txn_body_t[$];

  op_t       program_queue[NumCores][$];
  txn_body_t txn_table[$];

  // A core holding its restart answer keeps its restart window open
  bit hold_restart[NumCores];

  // Idle flags, set by each core model when its program is done
  bit core_done[NumCores];
  bit core_reset_request;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // Home memory contents before any write: a pattern unique to each word
  function automatic word_t init_word(word_addr_t addr);
    return {16'hB5F7, 3'b000, addr};
  endfunction

  function automatic line_data_t init_line(line_addr_t line);
    line_data_t value;
    for (int w = 0; w < WordsPerLine; w++) begin
      value[w*WordWidth+:WordWidth] = init_word({line, 3'(w)});
    end
    return value;
  endfunction

  // Memory contents chosen by the test, set before any core holds the line
  function automatic void set_memory_word(word_addr_t addr, word_t value);
    line_addr_t line = addr[WordAddrWidth-1:WordIdxWidth];
    if (!home_memory.exists(line)) home_memory[line] = init_line(line);
    home_memory[line][addr[WordIdxWidth-1:0]*WordWidth+:WordWidth] = value;
  endfunction

  function automatic bit two_flit(msg_e msg);
    return msg inside {MsgPutM, MsgAckData, MsgData};
  endfunction

  function automatic word_t apply_mask(word_t old_value, word_t new_value, byte_mask_t mask);
    word_t result = old_value;
    for (int b = 0; b < ByteMaskWidth; b++) begin
      if (mask[b]) result[b*8+:8] = new_value[b*8+:8];
    end
    return result;
  endfunction

  function automatic op_t make_op(op_kind_e kind);
    op_t op;
    op.kind  = kind;
    op.addr  = '0;
    op.mask  = '1;
    op.data  = '0;
    op.tx    = 1'b0;
    op.port  = -1;
    op.cmd   = CmdBegin;
    op.code  = '0;
    op.count = 0;
    return op;
  endfunction

  function automatic void push_load(int core, word_addr_t addr, logic tx = 1'b0, int port = -1);
    op_t op = make_op(OpLoad);
    op.addr = addr;
    op.tx   = tx;
    op.port = port;
    program_queue[core].push_back(op);
  endfunction

  // A load repeated until it returns data, at most tries times
  function automatic void push_expect_load(int core, word_addr_t addr, word_t data,
                                           logic tx = 1'b0, int unsigned tries = 64);
    op_t op = make_op(OpExpectLoad);
    op.addr  = addr;
    op.data  = data;
    op.tx    = tx;
    op.count = tries;
    program_queue[core].push_back(op);
  endfunction

  function automatic void push_store(int core, word_addr_t addr, word_t data,
                                     byte_mask_t mask = '1, logic tx = 1'b0);
    op_t op = make_op(OpStore);
    op.addr = addr;
    op.data = data;
    op.mask = mask;
    op.tx   = tx;
    program_queue[core].push_back(op);
  endfunction

  function automatic void push_wait(int core);
    program_queue[core].push_back(make_op(OpWait));
  endfunction

  function automatic void push_idle(int core, int unsigned cycles);
    op_t op = make_op(OpIdle);
    op.count = cycles;
    program_queue[core].push_back(op);
  endfunction

  function automatic void push_cmd(int core, cmd_op_e cmd, sw_code_t code = '0);
    op_t op = make_op(OpCmd);
    op.cmd  = cmd;
    op.code = code;
    program_queue[core].push_back(op);
  endfunction

  function automatic void push_txn(int core, int unsigned index);
    op_t op = make_op(OpTxn);
    op.count = index;
    program_queue[core].push_back(op);
  endfunction

  function automatic void push_apb_read(int core, int unsigned addr);
    op_t op = make_op(OpApbRead);
    op.addr = word_addr_t'(addr);
    program_queue[core].push_back(op);
  endfunction

  function automatic void push_apb_write(int core, int unsigned addr, word_t data);
    op_t op = make_op(OpApbWrite);
    op.addr = word_addr_t'(addr);
    op.data = data;
    program_queue[core].push_back(op);
  endfunction

  function automatic void fail(string text);
    errors++;
    $error("[%0d] %s", cycle, text);
  endfunction

endpackage
