// =============================================================================
// bft_l1_state.sv : L1 line state, set bits and pseudo-LRU flops
// =============================================================================

module bft_l1_state
  import bft_pkg::*;
  import bft_l1_pkg::*;
#(
  parameter int unsigned L1Sets   = L1SetsFull,
  parameter int unsigned NumReads = 6,
  localparam int unsigned SetWidth = (L1Sets > 1) ? $clog2(L1Sets) : 1
) (
  input  logic                               clk_i,
  input  logic                               rst_ni,
  input  gang_t                              ac_gang_i,

  // Read ports
  input  logic       [NumReads-1:0][SetWidth-1:0] rd_set_i,
  output set_state_t [NumReads-1:0]               rd_state_o,
  input  logic                     [SetWidth-1:0] plru_set_i,
  output plru_t                                   plru_o,

  // Load hits
  input  logic [NumLoadPorts-1:0]                 load_hit_valid_i,
  input  logic [NumLoadPorts-1:0][SetWidth-1:0]   load_hit_set_i,
  input  l1_way_t [NumLoadPorts-1:0]              load_hit_way_i,
  input  logic [NumLoadPorts-1:0]                 load_hit_read_set_i,

  // Store drain write
  input  logic                                    drain_write_valid_i,
  input  logic                     [SetWidth-1:0] drain_write_set_i,
  input  l1_way_t                                 drain_write_way_i,
  input  logic                                    drain_write_set_w_i,

  // Fill victim and install
  input  logic                                    leave_valid_i,
  input  logic                     [SetWidth-1:0] leave_set_i,
  input  l1_way_t                                 leave_way_i,
  input  logic                                    gone_valid_i,
  input  logic                     [SetWidth-1:0] gone_set_i,
  input  l1_way_t                                 gone_way_i,
  input  logic                                    install_valid_i,
  input  logic                     [SetWidth-1:0] install_set_i,
  input  l1_way_t                                 install_way_i,
  input  mesi_e                                   install_state_i,
  input  logic                                    install_read_set_i,
  input  logic                                    install_write_set_i,
  input  logic                                    drop_valid_i,

  // Probe action
  input  logic                                    act_valid_i,
  input  logic                     [SetWidth-1:0] act_set_i,
  input  l1_way_t                                 act_way_i,
  input  probe_action_e                           act_action_i,

  // Push accepted by the L2
  input  logic                                    clean_valid_i,
  input  logic                     [SetWidth-1:0] clean_set_i,
  input  l1_way_t                                 clean_way_i
);

  // ===========================================================================
  // Storage
  // ===========================================================================

  mesi_e [L1Sets-1:0][L1Ways-1:0] state_q;
  logic  [L1Sets-1:0][L1Ways-1:0] read_set_q;
  logic  [L1Sets-1:0][L1Ways-1:0] write_set_q;
  logic  [L1Sets-1:0][L1Ways-1:0] leaving_q;
  plru_t [L1Sets-1:0]             plru_q;

  logic gang_any;

  assign gang_any = ac_gang_i.commit_clear || ac_gang_i.abort_clear;

  // ===========================================================================
  // Read ports
  // ===========================================================================

  always_comb begin
    for (int unsigned port = 0; port < NumReads; port++) begin
      for (int unsigned way = 0; way < L1Ways; way++) begin
        rd_state_o[port][way].state     = state_q[rd_set_i[port]][way];
        rd_state_o[port][way].read_set  = read_set_q[rd_set_i[port]][way];
        rd_state_o[port][way].write_set = write_set_q[rd_set_i[port]][way];
        rd_state_o[port][way].leaving   = leaving_q[rd_set_i[port]][way];
      end
    end
  end

  assign plru_o = plru_q[plru_set_i];

  // ===========================================================================
  // Probe act select
  // ===========================================================================

  // The act valid and action arrive late from the snoop handler, so the way
  // select is decoded from the set and way alone and each flop takes the late
  // terms in its last gate.
  logic [L1Sets-1:0][L1Ways-1:0] act_select;
  logic                          act_present;
  logic                          act_inv;
  logic                          act_down;

  always_comb begin
    for (int unsigned set = 0; set < L1Sets; set++) begin
      for (int unsigned way = 0; way < L1Ways; way++) begin
        act_select[set][way] = (act_set_i == SetWidth'(set)) && (act_way_i == l1_way_t'(way));
      end
    end
  end

  assign act_present = state_q[act_set_i][act_way_i] != MesiI;
  assign act_inv     = act_valid_i && (act_action_i == ProbeInv);
  assign act_down    = act_valid_i && (act_action_i == ProbeDowngrade) && act_present;

  // ===========================================================================
  // State, read set, write set, leaving
  // ===========================================================================

  // The sources never meet on one way. A probe act in the cycle its victim
  // leaves finds the line absent and is not applied.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned set = 0; set < L1Sets; set++) begin
        for (int unsigned way = 0; way < L1Ways; way++) begin
          state_q[set][way] <= MesiI;
        end
      end
      read_set_q  <= '0;
      write_set_q <= '0;
      leaving_q   <= '0;
    end else begin
      // Push accepted
      if (clean_valid_i && (state_q[clean_set_i][clean_way_i] == MesiM)) begin
        state_q[clean_set_i][clean_way_i] <= MesiE;
      end

      // Load read-set marks
      for (int unsigned port = 0; port < NumLoadPorts; port++) begin
        if (load_hit_valid_i[port] && load_hit_read_set_i[port] && !gang_any) begin
          read_set_q[load_hit_set_i[port]][load_hit_way_i[port]] <= 1'b1;
        end
      end

      // Drain write
      if (drain_write_valid_i) begin
        state_q[drain_write_set_i][drain_write_way_i] <= MesiM;
        if (drain_write_set_w_i && !gang_any) begin
          write_set_q[drain_write_set_i][drain_write_way_i] <= 1'b1;
        end
      end

      // Victim selection and departure
      if (leave_valid_i) begin
        leaving_q[leave_set_i][leave_way_i] <= 1'b1;
      end
      if (gone_valid_i) begin
        state_q[gone_set_i][gone_way_i]     <= MesiI;
        read_set_q[gone_set_i][gone_way_i]  <= 1'b0;
        write_set_q[gone_set_i][gone_way_i] <= 1'b0;
        leaving_q[gone_set_i][gone_way_i]   <= 1'b0;
      end

      // Fill install
      if (install_valid_i) begin
        state_q[install_set_i][install_way_i] <= install_state_i;
        if (install_read_set_i && !gang_any) begin
          read_set_q[install_set_i][install_way_i] <= 1'b1;
        end
        if (install_write_set_i && !gang_any) begin
          write_set_q[install_set_i][install_way_i] <= 1'b1;
        end
      end

      // Install of a merged store of an aborted transaction, undone a cycle later
      if (drop_valid_i) begin
        state_q[install_set_i][install_way_i]     <= MesiI;
        read_set_q[install_set_i][install_way_i]  <= 1'b0;
        write_set_q[install_set_i][install_way_i] <= 1'b0;
      end

      // Probe action
      for (int unsigned set = 0; set < L1Sets; set++) begin
        for (int unsigned way = 0; way < L1Ways; way++) begin
          if (act_inv && act_select[set][way]) begin
            state_q[set][way]     <= MesiI;
            read_set_q[set][way]  <= 1'b0;
            write_set_q[set][way] <= 1'b0;
          end else if (act_down && act_select[set][way]) begin
            state_q[set][way] <= MesiS;
          end
        end
      end

      // Gang operations
      if (gang_any) begin
        read_set_q  <= '0;
        write_set_q <= '0;
      end
      if (ac_gang_i.abort_clear) begin
        for (int unsigned set = 0; set < L1Sets; set++) begin
          for (int unsigned way = 0; way < L1Ways; way++) begin
            if (write_set_q[set][way]) begin
              state_q[set][way] <= MesiI;
            end
          end
        end
      end
    end
  end

  // ===========================================================================
  // Pseudo-LRU
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plru_q <= '0;
    end else begin
      for (int unsigned port = 0; port < NumLoadPorts; port++) begin
        if (load_hit_valid_i[port]) begin
          plru_q[load_hit_set_i[port]] <= plru_touch(plru_q[load_hit_set_i[port]],
                                                     load_hit_way_i[port]);
        end
      end
      if (install_valid_i) begin
        plru_q[install_set_i] <= plru_touch(plru_q[install_set_i], install_way_i);
      end
    end
  end

endmodule
