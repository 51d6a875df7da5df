// =============================================================================
// bft_l1_sched.sv : bank-disjoint issue of two loads per cycle
// =============================================================================

module bft_l1_sched
  import bft_pkg::*;
  import bft_l1_pkg::*;
#(
  parameter int unsigned L1Sets = L1SetsFull,
  localparam int unsigned SetWidth = (L1Sets > 1) ? $clog2(L1Sets) : 1
) (
  input  logic                                                   clk_i,
  input  logic                                                   rst_ni,

  input  logic        [NumLoadPorts-1:0][LoadCands-1:0]                cand_valid_i,
  input  load_entry_t [NumLoadPorts-1:0][LoadCands-1:0]                cand_entry_i,
  input  logic        [NumLoadPorts-1:0][LoadCands-1:0][LoadCands-1:0] cand_older_i,

  // Port held off this cycle
  input  logic        [NumLoadPorts-1:0]                               hold_i,

  output logic        [NumLoadPorts-1:0]                               issue_valid_o,
  output logic        [NumLoadPorts-1:0][LoadCands-1:0]                issue_onehot_o
);

  // Row key below the bank bits, {set, address bit 5}
  localparam int unsigned RowKeyWidth = SetWidth + 1;

  typedef logic [LoadCands-1:0] cand_mask_t;

  function automatic cand_mask_t pick_oldest(cand_mask_t eligible,
                                             logic [LoadCands-1:0][LoadCands-1:0] older);
    cand_mask_t pick;
    for (int unsigned cand = 0; cand < LoadCands; cand++) begin
      pick[cand] = eligible[cand] && ((eligible & older[cand]) == '0);
    end
    return pick;
  endfunction

  // ===========================================================================
  // Bank conflicts between the two ports' candidates
  // ===========================================================================

  // Port 0 candidate i and port 1 candidate j need different rows of one bank
  logic [LoadCands-1:0][LoadCands-1:0] conflict;

  always_comb begin
    for (int unsigned first = 0; first < LoadCands; first++) begin
      for (int unsigned second = 0; second < LoadCands; second++) begin
        conflict[first][second] =
            (cand_entry_i[0][first].req.addr[1:0] == cand_entry_i[1][second].req.addr[1:0])
            && (cand_entry_i[0][first].req.addr[2 +: RowKeyWidth]
                != cand_entry_i[1][second].req.addr[2 +: RowKeyWidth]);
      end
    end
  end

  // ===========================================================================
  // Picks
  // ===========================================================================

  // The port that picks first alternates every cycle so that neither port can starve
  logic       lead_q;
  cand_mask_t eligible_lead;
  cand_mask_t eligible_trail;
  cand_mask_t pick_lead;
  cand_mask_t pick_trail;
  cand_mask_t blocked_trail;
  logic       trail;

  assign trail = !lead_q;

  always_comb begin
    eligible_lead = hold_i[lead_q] ? '0 : cand_valid_i[lead_q];
    pick_lead     = pick_oldest(eligible_lead, cand_older_i[lead_q]);

    blocked_trail = '0;
    for (int unsigned first = 0; first < LoadCands; first++) begin
      for (int unsigned second = 0; second < LoadCands; second++) begin
        if (lead_q == 1'b0) begin
          blocked_trail[second] |= pick_lead[first] && conflict[first][second];
        end else begin
          blocked_trail[first] |= pick_lead[second] && conflict[first][second];
        end
      end
    end

    eligible_trail = hold_i[trail] ? '0 : (cand_valid_i[trail] & ~blocked_trail);
    pick_trail     = pick_oldest(eligible_trail, cand_older_i[trail]);
  end

  always_comb begin
    issue_onehot_o         = '0;
    issue_onehot_o[lead_q] = pick_lead;
    issue_onehot_o[trail]  = pick_trail;
    for (int unsigned port = 0; port < NumLoadPorts; port++) begin
      issue_valid_o[port] = |issue_onehot_o[port];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lead_q <= 1'b0;
    end else begin
      lead_q <= !lead_q;
    end
  end

endmodule
