// =============================================================================
// bft_apb_regs.sv : configuration, status and counter registers
// =============================================================================

module bft_apb_regs
  import bft_pkg::*;
  import bft_regs_pkg::*;
#(
  parameter int unsigned ApbAddrWidth = 12,
  // Narrower counters are for saturation tests only
  parameter int unsigned CountWidth   = CounterWidth
) (
  input  logic                    clk_i,
  input  logic                    rst_ni,
  input  logic                    init_done_i,

  // APB slave
  input  logic                    apb_psel_i,
  input  logic                    apb_penable_i,
  input  logic                    apb_pwrite_i,
  input  logic [ApbAddrWidth-1:0] apb_paddr_i,
  input  logic [31:0]             apb_pwdata_i,
  output logic                    apb_pready_o,
  output logic [31:0]             apb_prdata_o,
  output logic                    apb_pslverr_o,

  output cfg_t                    cfg_o,
  output logic                    apb_cru_sig_enable_o,

  // Status
  input  tx_state_t               tx_state_i,
  input  depth_t                  cp_apb_depth_i,
  input  abort_req_t              cp_apb_last_abort_i,

  // Counter events
  input  count_evt_t              evt_i
);

  typedef logic [CountWidth-1:0] count_t;

  // ===========================================================================
  // Bus access
  // ===========================================================================

  localparam int unsigned WideAddrWidth = ApbAddrWidth + RegAddrWidth;

  logic [WideAddrWidth-1:0] address_wide;
  reg_addr_t                address;
  logic                     address_in_range;
  logic                     access;
  logic                     write;

  // Address bits above the register map make an access unmapped
  assign address_wide     = WideAddrWidth'(apb_paddr_i);
  assign address          = address_wide[RegAddrWidth-1:0];
  assign address_in_range = address_wide[WideAddrWidth-1:RegAddrWidth] == '0;
  assign access           = apb_psel_i && apb_penable_i && init_done_i;
  assign write            = access && apb_pwrite_i && address_in_range;

  // ===========================================================================
  // Configuration registers
  // ===========================================================================

  logic                  policy_q;
  logic                  sig_enable_q;
  logic [LevelWidth-1:0] init_level_q;
  backoff_t              backoff_min_q;
  backoff_t              backoff_max_q;
  backoff_t              backoff_top_q;
  backoff_t              write_value;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      policy_q     <= CtrlReset[CtrlPolicyBit];
      sig_enable_q <= CtrlReset[CtrlSigEnableBit];
    end else if (write && (address == RegCtrl)) begin
      policy_q     <= apb_pwdata_i[CtrlPolicyBit];
      sig_enable_q <= apb_pwdata_i[CtrlSigEnableBit];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_level_q <= InitLevelReset[LevelWidth-1:0];
    end else if (write && (address == RegInitLevel)) begin
      init_level_q <= apb_pwdata_i[LevelWidth-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      backoff_min_q <= BackoffMinReset[BackoffWidth-1:0];
    end else if (write && (address == RegBackoffMin)) begin
      backoff_min_q <= apb_pwdata_i[BackoffWidth-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      backoff_max_q <= BackoffMaxReset[BackoffWidth-1:0];
    end else if (write && (address == RegBackoffMax)) begin
      backoff_max_q <= apb_pwdata_i[BackoffWidth-1:0];
    end
  end

  // The larger bound is kept in its own register, written with either bound,
  // so the compare stays off the backoff delay path
  assign write_value = apb_pwdata_i[BackoffWidth-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      backoff_top_q <= (BackoffMaxReset < BackoffMinReset) ? BackoffMinReset[BackoffWidth-1:0]
                                                           : BackoffMaxReset[BackoffWidth-1:0];
    end else if (write && (address == RegBackoffMin)) begin
      backoff_top_q <= (backoff_max_q < write_value) ? write_value : backoff_max_q;
    end else if (write && (address == RegBackoffMax)) begin
      backoff_top_q <= (write_value < backoff_min_q) ? backoff_min_q : write_value;
    end
  end

  always_comb begin
    cfg_o              = '0;
    cfg_o.chain_policy = policy_q;
    cfg_o.init_level   = init_level_q;
    cfg_o.backoff_min  = backoff_min_q;
    cfg_o.backoff_max  = backoff_top_q;
  end

  assign apb_cru_sig_enable_o = sig_enable_q;

  // ===========================================================================
  // Counters
  // ===========================================================================

  // Events are registered first to keep the adders off the event sources' paths
  count_evt_t evt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_q <= '0;
    end else begin
      evt_q <= evt_i;
    end
  end

  logic   [NumCounters-1:0] count_hit;
  logic   [NumCounters-1:0] count_clear;
  count_t [NumCounters-1:0] count_add;
  count_t [NumCounters-1:0] count_q;

  // Increments
  always_comb begin
    count_add             = '0;
    count_add[CntCommits] = count_t'(evt_q.commit_event);
    for (int unsigned cause = 1; cause <= NumAbortCounters; cause++) begin
      count_add[cause] = count_t'(evt_q.abort_event && (evt_q.abort_cause == abort_cause_e'(cause)));
    end
    count_add[CntNacksSent]     = count_t'(evt_q.nack_sent);
    count_add[CntNacksReceived] = count_t'(evt_q.nack_received);
    count_add[CntRetries]       = count_t'(evt_q.retry);
    count_add[CntStallCycles]   = count_t'(evt_q.stall_cycle);
    count_add[CntDropped]       = count_t'(evt_q.dropped_store);
    count_add[CntSigInserts]    = count_t'(evt_q.sig_insert);
    count_add[CntSigConflicts]  = count_t'(evt_q.sig_conflict);
    if (evt_q.futile_valid) begin
      count_add[CntFutile] = saturate(evt_q.futile_cycles);
    end
  end

  // Any write clears; an event of the clearing cycle is counted after the clear.
  // The clear selects after the adder, so the bus decode stays off the carry.
  for (genvar index = 0; index < NumCounters; index++) begin : gen_counter
    logic [CountWidth:0] sum;

    assign count_hit[index]   = address == CounterOffset[index];
    assign count_clear[index] = write && count_hit[index];
    assign sum                = {1'b0, count_q[index]} + {1'b0, count_add[index]};

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q[index] <= '0;
      end else if (count_clear[index]) begin
        count_q[index] <= count_add[index];
      end else if (count_add[index] != '0) begin
        count_q[index] <= sum[CountWidth] ? '1 : sum[CountWidth-1:0];
      end
    end
  end

  // ===========================================================================
  // Read data and response
  // ===========================================================================

  logic      mapped;
  reg_data_t read_data;

  always_comb begin
    mapped    = address_in_range;
    read_data = '0;
    unique case (address)
      RegCtrl: begin
        read_data[CtrlPolicyBit]    = policy_q;
        read_data[CtrlSigEnableBit] = sig_enable_q;
      end
      RegInitLevel:  read_data[LevelWidth-1:0]   = init_level_q;
      RegBackoffMin: read_data[BackoffWidth-1:0] = backoff_min_q;
      RegBackoffMax: read_data[BackoffWidth-1:0] = backoff_max_q;
      RegStatus: begin
        read_data[StatusActiveBit]            = tx_state_i.active;
        read_data[StatusDepthLsb+:DepthWidth] = cp_apb_depth_i;
        read_data[StatusLevelValidBit]        = tx_state_i.level.valid;
        read_data[StatusLevelLsb+:LevelWidth] = tx_state_i.level.value;
        read_data[StatusStalledBit]           = tx_state_i.stalled;
      end
      RegLastAbort: begin
        read_data[LastAbortCauseLsb+:$bits(abort_cause_e)] = cp_apb_last_abort_i.cause;
        read_data[LastAbortCodeLsb+:SwCodeWidth]           = cp_apb_last_abort_i.code;
      end
      default: begin
        mapped = address_in_range && (|count_hit);
        for (int unsigned index = 0; index < NumCounters; index++) begin
          if (count_hit[index]) begin
            read_data = reg_data_t'(count_q[index]);
          end
        end
      end
    endcase
  end

  assign apb_pready_o  = init_done_i;
  assign apb_prdata_o  = (access && !apb_pwrite_i && mapped) ? read_data : '0;
  assign apb_pslverr_o = access && !mapped;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic count_t saturate(logic [CounterWidth-1:0] value);
    if (CountWidth < CounterWidth && (value >> CountWidth) != '0) begin
      return '1;
    end
    return count_t'(value);
  endfunction

  logic unused_bits;
  assign unused_bits = ^{tx_state_i.epoch, tx_state_i.chain_policy, tx_state_i.init_level,
                         tx_state_i.sig_enable};

endmodule
