// =============================================================================
// bft_cru_chain_formal.sv : three conflict resolution units and a wait-for graph
// =============================================================================

module bft_cru_chain_formal
  import bft_pkg::*;
#(
  parameter int unsigned NumCores = 3
) (
  input logic                              clk_i,
  input logic                              rst_ni,
  input cfg_t         [NumCores-1:0]       cfg_i,

  // Transaction events of each core
  input logic         [NumCores-1:0]       begin_valid_i,
  input logic         [NumCores-1:0]       commit_valid_i,
  input logic         [NumCores-1:0]       abort_valid_i,
  input abort_cause_e                      abort_cause_i,
  input logic         [NumCores-1:0]       stalled_extra_i,
  input logic         [NumCores-1:0][NumCores-1:0] l1_catch_up_i,

  // Request sent by core r to core c, in [r][c]
  input logic         [NumCores-1:0][NumCores-1:0] send_i,
  input logic         [NumCores-1:0]       send_tx_i,

  // Decision taken by core c for the request of one requester
  input logic         [NumCores-1:0]       decide_valid_i,
  input logic         [NumCores-1:0][1:0]  decide_from_i,
  input logic         [NumCores-1:0]       conflict_i,

  // Nack delivered to core r from one Nacker
  input logic         [NumCores-1:0]       deliver_valid_i,
  input logic         [NumCores-1:0][1:0]  deliver_from_i
);

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic                        started_q = 1'b0;
  cfg_t [NumCores-1:0]         cfg_q;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    cfg_q     <= cfg_i;
  end

  assume property (@(posedge clk_i) started_q || !rst_ni);
  assume property (@(posedge clk_i) !started_q || (cfg_i == cfg_q));

  // ===========================================================================
  // Cores
  // ===========================================================================

  logic        [NumCores-1:0] decide_ready;
  decide_rsp_t [NumCores-1:0] decide_rsp;
  decide_req_t [NumCores-1:0] decide_req;
  logic        [NumCores-1:0] decide_fire;
  logic        [NumCores-1:0] nack_valid;
  logic        [NumCores-1:0] nack_ready;
  nack_info_t  [NumCores-1:0] nack_info;
  logic        [NumCores-1:0] nack_fire;
  logic        [NumCores-1:0] stalled;
  logic        [NumCores-1:0] end_valid;
  tx_end_t     [NumCores-1:0] end_info;
  tx_state_t   [NumCores-1:0] tx_state;

  // Requests and Nacks in flight, per pair [requester][receiver]
  logic        [NumCores-1:0][NumCores-1:0] request_q;
  level_t      [NumCores-1:0][NumCores-1:0] request_level_q;
  logic        [NumCores-1:0][NumCores-1:0] request_tx_q;
  logic        [NumCores-1:0][NumCores-1:0] nack_q;
  level_t      [NumCores-1:0][NumCores-1:0] nack_level_q;
  level_t      [NumCores-1:0][NumCores-1:0] nack_sent_q;
  logic        [NumCores-1:0][NumCores-1:0] nack_stale_q;

  logic        [NumCores-1:0][NumCores-1:0] request_epoch_q;
  logic        [NumCores-1:0][NumCores-1:0] nack_epoch_q;

  // Wait-for edge: requester r waits for the transaction of receiver c. The
  // L1 MSHRs show the stall of an edge after any number of cycles, and the
  // L2 MSHRs hold it until then.
  logic        [NumCores-1:0][NumCores-1:0] edge_q;
  logic        [NumCores-1:0][NumCores-1:0] l1_edge_q;
  logic        [NumCores-1:0]               handoff;

  for (genvar core = 0; core < NumCores; core++) begin : gen_core
    logic unused_outputs;
    logic begin_ready;
    logic commit_ready;
    logic abort_ready;
    logic nack_sent;
    logic nack_received;

    assign decide_req[core] = '{
      conflict:    conflict_i[core],
      req_tx:      request_tx_q[decide_from_i[core]][core],
      req_core_id: core_id_t'(decide_from_i[core]),
      req_level:   request_level_q[decide_from_i[core]][core]
    };

    assign nack_info[core] = '{
      nacker_id:    core_id_t'(deliver_from_i[core]),
      nacker_level: nack_level_q[core][deliver_from_i[core]],
      sent_level:   nack_sent_q[core][deliver_from_i[core]],
      tx:           1'b1,
      epoch:        nack_epoch_q[core][deliver_from_i[core]] ? tx_state[core].epoch
                                                              : tx_state[core].epoch - 1'b1
    };

    assign nack_valid[core] = deliver_valid_i[core] && nack_q[core][deliver_from_i[core]];
    assign handoff[core]    = |(edge_q[core] & ~l1_edge_q[core]);
    assign stalled[core]    = (|l1_edge_q[core]) || stalled_extra_i[core];

    bft_cru u_cru (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .core_id_i               (core_id_t'(core)),
      .cfg_i                   (cfg_i[core]),
      .cp_cru_begin_valid_i    (begin_valid_i[core]),
      .cru_cp_begin_ready_o    (begin_ready),
      .snp_cru_decide_valid_i  (decide_valid_i[core]),
      .cru_snp_decide_ready_o  (decide_ready[core]),
      .snp_cru_decide_i        (decide_req[core]),
      .cru_snp_decide_o        (decide_rsp[core]),
      .l2m_cru_nack_valid_i    (nack_valid[core]),
      .cru_l2m_nack_ready_o    (nack_ready[core]),
      .l2m_cru_nack_i          (nack_info[core]),
      .l2m_cru_nack_pending_i  (handoff[core]),
      .l1m_cru_stalled_i       (stalled[core]),
      .ac_cru_commit_valid_i   (commit_valid_i[core]),
      .cru_ac_commit_ready_o   (commit_ready),
      .ac_cru_abort_valid_i    (abort_valid_i[core]),
      .cru_ac_abort_ready_o    (abort_ready),
      .ac_cru_abort_cause_i    (abort_cause_i),
      .cru_ac_end_valid_o      (end_valid[core]),
      .cru_ac_end_o            (end_info[core]),
      .tx_state_o              (tx_state[core]),
      .cru_apb_nack_sent_o     (nack_sent),
      .cru_apb_nack_received_o (nack_received)
    );

    assign decide_fire[core] = decide_valid_i[core] && decide_ready[core];
    assign nack_fire[core]   = nack_valid[core] && nack_ready[core];
    assign unused_outputs    = ^{begin_ready, commit_ready, abort_ready, nack_sent,
                                 nack_received, end_info[core]};

    // A decision needs a request of another core in flight
    assume property (@(posedge clk_i)
      !decide_valid_i[core] || ((decide_from_i[core] < NumCores)
                                && (decide_from_i[core] != core)
                                && request_q[decide_from_i[core]][core]));

    assume property (@(posedge clk_i)
      deliver_from_i[core] < NumCores);
  end

  // ===========================================================================
  // Messages and edges
  // ===========================================================================

  for (genvar requester = 0; requester < NumCores; requester++) begin : gen_requester
    for (genvar receiver = 0; receiver < NumCores; receiver++) begin : gen_receiver
      logic decided;
      logic delivered;
      logic nacked;

      assign decided   = decide_fire[receiver] && (decide_from_i[receiver] == requester);
      assign delivered = nack_fire[requester] && (deliver_from_i[requester] == receiver);
      assign nacked    = decided && decide_rsp[receiver].nack;

      if (requester == receiver) begin : gen_self
        assign request_q[requester][receiver]       = 1'b0;
        assign request_level_q[requester][receiver] = '0;
        assign request_tx_q[requester][receiver]    = 1'b0;
        assign request_epoch_q[requester][receiver] = 1'b0;
        assign nack_epoch_q[requester][receiver]    = 1'b0;
        assign nack_q[requester][receiver]          = 1'b0;
        assign nack_level_q[requester][receiver]    = '0;
        assign nack_sent_q[requester][receiver]     = '0;
        assign nack_stale_q[requester][receiver]    = 1'b0;
        assign edge_q[requester][receiver]          = 1'b0;
        assign l1_edge_q[requester][receiver]       = 1'b0;
      end else begin : gen_pair
        // Requests carry the requester's level when sent, which may go stale.
        // The epoch flag is set while the requester's epoch is the one the
        // request was sent in.
        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            request_q[requester][receiver]       <= 1'b0;
            request_level_q[requester][receiver] <= '0;
            request_tx_q[requester][receiver]    <= 1'b0;
            request_epoch_q[requester][receiver] <= 1'b0;
          end else if (decided) begin
            request_q[requester][receiver] <= 1'b0;
          end else if (send_i[requester][receiver] && !request_q[requester][receiver]
                       && !nack_q[requester][receiver]) begin
            request_q[requester][receiver]       <= 1'b1;
            request_level_q[requester][receiver] <= tx_state[requester].level;
            request_tx_q[requester][receiver]    <= send_tx_i[requester];
            request_epoch_q[requester][receiver] <= 1'b1;
          end else if (end_valid[requester]) begin
            request_epoch_q[requester][receiver] <= 1'b0;
          end
        end

        // A Nack in flight goes stale when the Nacker's transaction ends
        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            nack_q[requester][receiver]       <= 1'b0;
            nack_level_q[requester][receiver] <= '0;
            nack_sent_q[requester][receiver]  <= '0;
            nack_stale_q[requester][receiver] <= 1'b0;
            nack_epoch_q[requester][receiver] <= 1'b0;
          end else if (nacked) begin
            nack_q[requester][receiver]       <= 1'b1;
            nack_level_q[requester][receiver] <= decide_rsp[receiver].nack_level;
            nack_sent_q[requester][receiver]  <= request_level_q[requester][receiver];
            nack_stale_q[requester][receiver] <= 1'b0;
            nack_epoch_q[requester][receiver] <= request_epoch_q[requester][receiver]
                                                 && !end_valid[requester];
          end else begin
            if (delivered) begin
              nack_q[requester][receiver] <= 1'b0;
            end
            if (end_valid[receiver]) begin
              nack_stale_q[requester][receiver] <= 1'b1;
            end
            if (end_valid[requester]) begin
              nack_epoch_q[requester][receiver] <= 1'b0;
            end
          end
        end

        // The requester waits from an accepted Nack until either side ends
        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            edge_q[requester][receiver] <= 1'b0;
          end else if (end_valid[requester] || end_valid[receiver]) begin
            edge_q[requester][receiver] <= 1'b0;
          end else if (delivered && tx_state[requester].active
                       && nack_epoch_q[requester][receiver]
                       && !nack_stale_q[requester][receiver]) begin
            edge_q[requester][receiver] <= 1'b1;
          end
        end

        // No bound on the L1 lag
        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            l1_edge_q[requester][receiver] <= 1'b0;
          end else if (!edge_q[requester][receiver] || end_valid[requester]
                       || end_valid[receiver]) begin
            l1_edge_q[requester][receiver] <= 1'b0;
          end else if (l1_catch_up_i[requester][receiver]) begin
            l1_edge_q[requester][receiver] <= 1'b1;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic edges_point_up;

  always_comb begin
    edges_point_up = 1'b1;
    for (int requester = 0; requester < NumCores; requester++) begin
      for (int receiver = 0; receiver < NumCores; receiver++) begin
        if (edge_q[requester][receiver]
            && !rank_above(tx_state[receiver].level, core_id_t'(receiver),
                           tx_state[requester].level, core_id_t'(requester))) begin
          edges_point_up = 1'b0;
        end
      end
    end
  end

  // Every wait-for edge points from lower to higher rank
  edge_points_up : assert property (@(posedge clk_i) !rst_ni || edges_point_up);

  // So the wait-for graph of three cores has no cycle
  no_two_cycle : assert property (@(posedge clk_i)
    !rst_ni || !((edge_q[0][1] && edge_q[1][0]) || (edge_q[1][2] && edge_q[2][1])
                 || (edge_q[0][2] && edge_q[2][0])));

  no_three_cycle : assert property (@(posedge clk_i)
    !rst_ni || !((edge_q[0][1] && edge_q[1][2] && edge_q[2][0])
                 || (edge_q[0][2] && edge_q[2][1] && edge_q[1][0])));

  // ===========================================================================
  // Reachability
  // ===========================================================================

  chain_of_two_edges : cover property (@(posedge clk_i)
    rst_ni && ((edge_q[0][1] && edge_q[1][2]) || (edge_q[2][1] && edge_q[1][0])
               || (edge_q[1][0] && edge_q[0][2])));

  decide_in_handoff : cover property (@(posedge clk_i)
    rst_ni && handoff[0] && !stalled[0] && decide_fire[0] && decide_rsp[0].nack);

  ended_epoch_nack_dropped : cover property (@(posedge clk_i)
    rst_ni && nack_fire[0] && tx_state[0].active && (nack_info[0].epoch != tx_state[0].epoch));

  stale_request_nacked : cover property (@(posedge clk_i)
    rst_ni && nack_fire[0] && tx_state[0].level.valid
    && (nack_info[0].sent_level != tx_state[0].level));

endmodule
