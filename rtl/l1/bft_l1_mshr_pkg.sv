// =============================================================================
// bft_l1_mshr_pkg.sv : L1 MSHR epoch test shared by its blocks
// =============================================================================

package bft_l1_mshr_pkg;

  import bft_pkg::*;

  // Work of the current transaction
  function automatic logic current(epoch_t epoch, logic tx_live, epoch_t tx_epoch);
    return tx_live && (epoch == tx_epoch);
  endfunction

endpackage
