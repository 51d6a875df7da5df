// =============================================================================
// bft_l2_req_buf.sv : L1 MSHR requests waiting for the L2 pipeline
// =============================================================================

module bft_l2_req_buf
  import bft_pkg::*;
#(
  parameter  int unsigned Depth    = 4,
  localparam int unsigned IdxWidth = $clog2(Depth)
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  input  logic                init_done_i,
  input  logic                tx_end_i,

  // Requests from the L1 MSHRs
  input  logic                l1m_l2_req_valid_i,
  output logic                l2_l1m_req_ready_o,
  input  l1_req_t             l1m_l2_req_i,

  // Oldest waiting request, offered to P0
  output logic                cand_valid_o,
  output line_addr_t          cand_line_o,
  output logic [IdxWidth-1:0] cand_idx_o,
  input  logic                issue_i,

  // Outcome in P2: done frees the entry, otherwise it waits again
  input  logic                p2_valid_i,
  input  logic [IdxWidth-1:0] p2_idx_i,
  input  logic                p2_done_i,
  output l1_req_t             p2_req_o,
  output logic                p2_live_o
);

  // ===========================================================================
  // Entries
  // ===========================================================================

  logic [Depth-1:0] valid_q;
  logic [Depth-1:0] issued_q;
  logic [Depth-1:0] live_q;
  l1_req_t          req_q [Depth];
  logic [Depth-1:0] free_pick;
  logic [Depth-1:0] wait_pick;
  logic             take;
  logic [IdxWidth-1:0] free_idx;

  bft_fp_arb #(
    .Num (Depth)
  ) u_free_arb (
    .req_i (~valid_q),
    .gnt_o (free_pick)
  );

  // Round robin keeps a request that waits for an MSHR from holding the others
  bft_rr_arb #(
    .Num (Depth)
  ) u_wait_arb (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .req_i     (valid_q & ~issued_q),
    .advance_i (issue_i),
    .gnt_o     (wait_pick)
  );

  always_comb begin
    free_idx   = '0;
    cand_idx_o = '0;
    for (int entry = Depth - 1; entry >= 0; entry--) begin
      if (free_pick[entry]) begin
        free_idx = IdxWidth'(entry);
      end
      if (wait_pick[entry]) begin
        cand_idx_o = IdxWidth'(entry);
      end
    end
  end

  assign l2_l1m_req_ready_o = init_done_i && (valid_q != '1);
  assign take               = l1m_l2_req_valid_i && l2_l1m_req_ready_o;
  assign cand_valid_o       = wait_pick != '0;
  assign cand_line_o        = req_q[cand_idx_o].line;
  assign p2_req_o           = req_q[p2_idx_i];
  assign p2_live_o          = live_q[p2_idx_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      issued_q <= '0;
    end else begin
      if (take) begin
        valid_q[free_idx]  <= 1'b1;
        issued_q[free_idx] <= 1'b0;
      end
      if (issue_i) begin
        issued_q[cand_idx_o] <= 1'b1;
      end
      if (p2_valid_i) begin
        issued_q[p2_idx_i] <= 1'b0;
        if (p2_done_i) begin
          valid_q[p2_idx_i] <= 1'b0;
        end
      end
    end
  end

  // Transaction of each request. The L1 MSHRs withdraw a transactional request
  // that is still offered at a transaction end, so one taken later is live.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
    end else if (tx_end_i) begin
      live_q <= '0;
    end else if (take) begin
      live_q[free_idx] <= l1m_l2_req_i.tx;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int entry = 0; entry < Depth; entry++) begin
        req_q[entry] <= '0;
      end
    end else if (take) begin
      req_q[free_idx] <= l1m_l2_req_i;
    end
  end

endmodule
