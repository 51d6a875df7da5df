// =============================================================================
// bft_regs_pkg.sv : APB register offsets and reset values
// =============================================================================

package bft_regs_pkg;

  localparam int unsigned RegAddrWidth = 12;
  localparam int unsigned RegDataWidth = 32;

  typedef logic [RegAddrWidth-1:0] reg_addr_t;
  typedef logic [RegDataWidth-1:0] reg_data_t;

  // ===========================================================================
  // Offsets
  // ===========================================================================

  localparam reg_addr_t RegCtrl              = 12'h000;
  localparam reg_addr_t RegInitLevel         = 12'h004;
  localparam reg_addr_t RegBackoffMin        = 12'h008;
  localparam reg_addr_t RegBackoffMax        = 12'h00C;
  localparam reg_addr_t RegStatus            = 12'h010;
  localparam reg_addr_t RegLastAbort         = 12'h014;
  localparam reg_addr_t RegCommits           = 12'h100;
  localparam reg_addr_t RegAbortsBase        = 12'h104;
  localparam reg_addr_t RegNacksSent         = 12'h130;
  localparam reg_addr_t RegNacksReceived     = 12'h134;
  localparam reg_addr_t RegRetries           = 12'h138;
  localparam reg_addr_t RegStallCycles       = 12'h13C;
  localparam reg_addr_t RegFutileStallCycles = 12'h140;
  localparam reg_addr_t RegDroppedStores     = 12'h144;
  localparam reg_addr_t RegSigInserts        = 12'h148;
  localparam reg_addr_t RegSigConflicts      = 12'h14C;

  // ===========================================================================
  // Reset values
  // ===========================================================================

  localparam reg_data_t CtrlReset       = 32'h0000_0001;
  localparam reg_data_t InitLevelReset  = 32'd32;
  localparam reg_data_t BackoffMinReset = 32'd4;
  localparam reg_data_t BackoffMaxReset = 32'd64;

  // ===========================================================================
  // Field positions
  // ===========================================================================

  localparam int unsigned CtrlPolicyBit       = 0;
  localparam int unsigned CtrlSigEnableBit    = 1;
  localparam int unsigned StatusActiveBit     = 0;
  localparam int unsigned StatusDepthLsb      = 1;
  localparam int unsigned StatusLevelValidBit = 5;
  localparam int unsigned StatusLevelLsb      = 6;
  localparam int unsigned StatusStalledBit    = 12;
  localparam int unsigned LastAbortCauseLsb   = 0;
  localparam int unsigned LastAbortCodeLsb    = 8;

  // ===========================================================================
  // Counters
  // ===========================================================================

  // Counter index 1 to 8 holds the aborts of the cause with that code
  localparam int unsigned NumAbortCounters = 8;
  localparam int unsigned CntCommits       = 0;
  localparam int unsigned CntNacksSent     = 9;
  localparam int unsigned CntNacksReceived = 10;
  localparam int unsigned CntRetries       = 11;
  localparam int unsigned CntStallCycles   = 12;
  localparam int unsigned CntFutile        = 13;
  localparam int unsigned CntDropped       = 14;
  localparam int unsigned CntSigInserts    = 15;
  localparam int unsigned CntSigConflicts  = 16;
  localparam int unsigned NumCounters      = 17;

  localparam reg_addr_t CounterOffset[NumCounters] = '{
    RegCommits,
    RegAbortsBase,
    RegAbortsBase + 12'h004,
    RegAbortsBase + 12'h008,
    RegAbortsBase + 12'h00C,
    RegAbortsBase + 12'h010,
    RegAbortsBase + 12'h014,
    RegAbortsBase + 12'h018,
    RegAbortsBase + 12'h01C,
    RegNacksSent,
    RegNacksReceived,
    RegRetries,
    RegStallCycles,
    RegFutileStallCycles,
    RegDroppedStores,
    RegSigInserts,
    RegSigConflicts
  };

endpackage
