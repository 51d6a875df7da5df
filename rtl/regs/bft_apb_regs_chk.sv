// =============================================================================
// bft_apb_regs_chk.sv : APB protocol assertions for the register block
// =============================================================================

module bft_apb_regs_chk #(
  parameter int unsigned ApbAddrWidth = 12
) (
  input logic                    clk_i,
  input logic                    rst_ni,
  input logic                    init_done_i,
  input logic                    apb_psel_i,
  input logic                    apb_penable_i,
  input logic                    apb_pwrite_i,
  input logic [ApbAddrWidth-1:0] apb_paddr_i,
  input logic [31:0]             apb_pwdata_i,
  input logic                    apb_pready_o,
  input logic [31:0]             apb_prdata_o,
  input logic                    apb_pslverr_o
);

  logic access;

  assign access = apb_psel_i && apb_penable_i;

  // ===========================================================================
  // Requester side
  // ===========================================================================

  enable_needs_select : assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_penable_i |-> apb_psel_i);

  setup_then_access : assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_psel_i && !apb_penable_i |=> apb_psel_i && apb_penable_i);

  access_ends_on_ready : assert property (@(posedge clk_i) disable iff (!rst_ni)
    access && apb_pready_o |=> !apb_penable_i);

  request_stable_in_access : assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_psel_i && !(access && apb_pready_o)
    |=> $stable(apb_paddr_i) && $stable(apb_pwrite_i)
        && (!apb_pwrite_i || $stable(apb_pwdata_i)));

  // ===========================================================================
  // Completer side
  // ===========================================================================

  not_ready_before_init : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !init_done_i |-> !apb_pready_o);

  zero_wait_after_init : assert property (@(posedge clk_i) disable iff (!rst_ni)
    init_done_i |-> apb_pready_o);

  error_only_in_access : assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_pslverr_o |-> access && apb_pready_o);

  read_data_only_on_read : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(access && apb_pready_o && !apb_pwrite_i && !apb_pslverr_o) |-> apb_prdata_o == '0);

endmodule

bind bft_apb_regs bft_apb_regs_chk #(.ApbAddrWidth(ApbAddrWidth)) u_bft_apb_regs_chk (.*);
