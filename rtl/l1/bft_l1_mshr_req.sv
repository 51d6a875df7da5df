// =============================================================================
// bft_l1_mshr_req.sv : L1 MSHR request register and withdraw
// =============================================================================

module bft_l1_mshr_req
  import bft_pkg::*;
#(
  parameter  int unsigned Entries    = L1MshrEntries,
  localparam int unsigned EntryWidth = (Entries > 1) ? $clog2(Entries) : 1
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  // The request is stamped with the epoch alone
  /* verilator lint_off UNUSEDSIGNAL */
  input  tx_state_t                     tx_state_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                          tx_end_i,

  // Entries that wait to send, and their fields
  input  logic       [Entries-1:0]      req_cand_i,
  input  line_addr_t [Entries-1:0]      line_i,
  input  req_kind_e                     req_i [Entries],
  input  logic       [Entries-1:0]      live_tx_i,
  input  logic                          retried_i [Entries],

  // Requests to the L2
  output logic                          l1m_l2_req_valid_o,
  input  logic                          l2_l1m_req_ready_i,
  output l1_req_t                       l1m_l2_req_o,
  output logic                          l1m_apb_retry_o,

  // Request loaded, and request taken back a cycle ago
  output logic                          req_load_o,
  output logic       [Entries-1:0]      req_grant_o,
  output logic                          withdrawn_o,
  output l1_mshr_idx_t                  withdrawn_idx_o
);

  typedef logic [Entries-1:0]    entry_vec_t;
  typedef logic [EntryWidth-1:0] entry_idx_t;

  logic         req_valid_q;
  l1_req_t      req_out_q;
  logic         req_retry_q;
  logic         req_load;
  logic         withdraw;
  entry_vec_t   req_grant;
  entry_idx_t   req_idx;
  logic         withdrawn_q;
  l1_mshr_idx_t withdrawn_idx_q;

  assign req_load = (req_cand_i != '0) && (!req_valid_q || l2_l1m_req_ready_i);

  // A transactional request still offered when its transaction ends is taken
  // back and handed to its entry in the next cycle, as if the L2 had returned
  // it, so the L2 never has to tell an ended request by its epoch. At a commit
  // no transactional request can be waiting, and one loaded at an abort pulse
  // is already plain.
  assign withdraw = tx_end_i && req_valid_q && req_out_q.tx && !l2_l1m_req_ready_i;

  bft_rr_arb #(
    .Num (Entries)
  ) u_req_arb (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .req_i     (req_cand_i),
    .advance_i (req_load),
    .gnt_o     (req_grant)
  );

  always_comb begin
    req_idx = '0;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      if (req_grant[entry]) begin
        req_idx = entry_idx_t'(entry);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else if (req_load) begin
      req_valid_q <= 1'b1;
    end else if (l2_l1m_req_ready_i || withdraw) begin
      req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      withdrawn_q <= 1'b0;
    end else begin
      withdrawn_q <= withdraw;
    end
  end

  // Read only in the cycle after a withdraw
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      withdrawn_idx_q <= '0;
    end else if (withdraw) begin
      withdrawn_idx_q <= req_out_q.idx;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_out_q   <= '0;
      req_retry_q <= 1'b0;
    end else if (req_load) begin
      req_out_q.line  <= line_i[req_idx];
      req_out_q.req   <= req_i[req_idx];
      req_out_q.tx    <= live_tx_i[req_idx];
      req_out_q.epoch <= tx_state_i.epoch;
      req_out_q.idx   <= l1_mshr_idx_t'(req_idx);
      req_retry_q     <= retried_i[req_idx];
    end
  end

  assign l1m_l2_req_valid_o = req_valid_q;
  assign l1m_l2_req_o       = req_out_q;
  assign l1m_apb_retry_o    = req_valid_q && l2_l1m_req_ready_i && req_retry_q;

  assign req_load_o      = req_load;
  assign req_grant_o     = req_grant;
  assign withdrawn_o     = withdrawn_q;
  assign withdrawn_idx_o = withdrawn_idx_q;

endmodule
