// =============================================================================
// bft_l1_mshr_load.sv : L1 MSHR load slots and load answers
// =============================================================================

module bft_l1_mshr_load
  import bft_pkg::*;
  import bft_l1_mshr_pkg::*;
#(
  parameter  int unsigned Entries     = L1MshrEntries,
  parameter  int unsigned LoadIds     = 1 << LoadIdWidth,
  localparam int unsigned NumHandoffs = 3,
  localparam int unsigned Slots       = NumLoadPorts * LoadIds
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  // Only the epoch is compared here
  /* verilator lint_off UNUSEDSIGNAL */
  input  tx_state_t                     tx_state_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                          tx_live_i,
  input  logic                          tx_end_i,

  // Load hand-offs and the entries they went to
  input  logic     [NumHandoffs-1:0]    l1_l1m_miss_valid_i,
  // The line and request kind stay with the entry
  /* verilator lint_off UNUSEDSIGNAL */
  input  miss_t    [NumHandoffs-1:0]    l1_l1m_miss_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic     [NumHandoffs-1:0]    is_load_i,
  input  logic     [NumHandoffs-1:0]    ack_i,
  input  logic     [Entries-1:0]        target_i [NumHandoffs],

  // Fill beats and released entries
  input  logic                          l2_l1_fill_fire_i,
  // The L1 pipeline alone uses the line, state and kind
  /* verilator lint_off UNUSEDSIGNAL */
  input  fill_t                         l2_l1_fill_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic     [Entries-1:0]        release_now_i,

  // Load answers
  output logic     [NumLoadPorts-1:0]   l1m_l1_ans_valid_o,
  input  logic     [NumLoadPorts-1:0]   l1_l1m_ans_ready_i,
  output ld_rsp_t  [NumLoadPorts-1:0]   l1m_l1_ans_o,
  output logic     [NumLoadPorts-1:0]   l1m_l1_ans_ended_o,

  // Slot state
  output logic     [Slots-1:0]          slot_valid_o,
  output logic     [Slots-1:0]          slot_ready_o,
  output logic     [Slots-1:0]          slot_dead_o,
  output l1_mshr_idx_t [Slots-1:0]      slot_entry_o,
  output logic                          slot_tx_o [Slots]
);

  localparam int unsigned IdWidth   = (LoadIds > 1) ? $clog2(LoadIds) : 1;
  localparam int unsigned SlotWidth = $clog2(Slots);

  typedef logic [Entries-1:0]   entry_vec_t;
  typedef logic [Slots-1:0]     slot_vec_t;
  typedef logic [SlotWidth-1:0] slot_idx_t;

  // ===========================================================================
  // Load table
  // ===========================================================================

  // One slot per port and load ID, so every load that can be outstanding has a place
  slot_vec_t                   slot_valid_q;
  slot_vec_t                   slot_ready_q;
  slot_vec_t                   slot_dead_q;
  l1_mshr_idx_t [Slots-1:0]    slot_entry_q;
  logic [WordIdxWidth-1:0]     slot_word_q  [Slots];
  logic                        slot_tx_q    [Slots];
  word_t                       slot_data_q  [Slots];
  byte_mask_t                  slot_mask_q  [Slots];

  slot_vec_t  slot_offer;
  slot_vec_t  slot_write;
  slot_vec_t  slot_answer;
  miss_t      slot_miss    [Slots];
  l1_mshr_idx_t slot_target [Slots];

  function automatic l1_mshr_idx_t encode_entry(entry_vec_t onehot);
    l1_mshr_idx_t index;
    index = '0;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      if (onehot[entry]) begin
        index = l1_mshr_idx_t'(entry);
      end
    end
    return index;
  endfunction

  function automatic slot_idx_t slot_of(logic port, load_id_t id);
    load_id_t low;
    low = id & load_id_t'(LoadIds - 1);
    return (port ? slot_idx_t'(LoadIds) : '0) + slot_idx_t'(low);
  endfunction

  always_comb begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      slot_offer[slot]  = 1'b0;
      slot_write[slot]  = 1'b0;
      slot_miss[slot]   = l1_l1m_miss_i[0];
      slot_target[slot] = '0;
      for (int unsigned handoff = 0; handoff < NumHandoffs; handoff++) begin
        if (l1_l1m_miss_valid_i[handoff] && is_load_i[handoff] &&
            (slot_of(l1_l1m_miss_i[handoff].port, l1_l1m_miss_i[handoff].id) ==
             slot_idx_t'(slot))) begin
          slot_offer[slot]  = 1'b1;
          slot_write[slot]  = ack_i[handoff];
          slot_miss[slot]   = l1_l1m_miss_i[handoff];
          slot_target[slot] = encode_entry(target_i[handoff]);
        end
      end
    end
  end

  // Fill word of each slot's entry and beat
  localparam int unsigned WordsPerBeat = BeatWidth / WordWidth;

  word_t fill_word [WordsPerBeat];
  word_t beat_word [Slots];
  logic  slot_beat [Slots];

  always_comb begin
    for (int unsigned word = 0; word < WordsPerBeat; word++) begin
      fill_word[word] = l2_l1_fill_i.data[word*WordWidth +: WordWidth];
    end
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      beat_word[slot] = fill_word[slot_word_q[slot][1:0]];
      slot_beat[slot] = l2_l1_fill_fire_i && slot_valid_q[slot] && !slot_ready_q[slot] &&
                        (l2_l1_fill_i.idx == slot_entry_q[slot]) &&
                        (l2_l1_fill_i.beat == slot_word_q[slot][WordIdxWidth-1]);
    end
  end

  for (genvar slot = 0; slot < Slots; slot++) begin : gen_slot
    logic released;

    always_comb begin
      released = 1'b0;
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        if (release_now_i[entry] && (slot_entry_q[slot] == l1_mshr_idx_t'(entry))) begin
          released = 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        slot_valid_q[slot] <= 1'b0;
        slot_ready_q[slot] <= 1'b0;
        slot_dead_q[slot]  <= 1'b0;
      end else if (slot_write[slot]) begin
        slot_valid_q[slot] <= 1'b1;
        slot_ready_q[slot] <= 1'b0;
        slot_dead_q[slot]  <= slot_miss[slot].tx &&
                              (!current(slot_miss[slot].epoch, tx_live_i, tx_state_i.epoch) ||
                               tx_end_i);
      end else begin
        if (slot_answer[slot]) begin
          slot_valid_q[slot] <= 1'b0;
          slot_ready_q[slot] <= 1'b0;
        end else if (slot_valid_q[slot] && released) begin
          slot_ready_q[slot] <= 1'b1;
        end
        if (tx_end_i && slot_tx_q[slot]) begin
          slot_dead_q[slot] <= 1'b1;
        end
      end
    end

    // The fields load on every offer, acknowledged or not, to keep the abort and the
    // merge decision off their enables. An offered slot is always free.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        slot_entry_q[slot] <= '0;
        slot_tx_q[slot]    <= 1'b0;
      end else if (slot_offer[slot]) begin
        slot_entry_q[slot] <= slot_target[slot];
        slot_tx_q[slot]    <= slot_miss[slot].tx;
      end
    end

    always_ff @(posedge clk_i) begin
      if (slot_offer[slot]) begin
        slot_word_q[slot]  <= slot_miss[slot].word;
        slot_data_q[slot]  <= slot_miss[slot].fwd_data;
        slot_mask_q[slot]  <= slot_miss[slot].fwd_mask;
      end else if (slot_beat[slot]) begin
        // Forwarded bytes win over the fill
        for (int unsigned lane = 0; lane < ByteMaskWidth; lane++) begin
          if (!slot_mask_q[slot][lane]) begin
            slot_data_q[slot][lane*8 +: 8] <= beat_word[slot][lane*8 +: 8];
          end
        end
      end
    end
  end

  // ===========================================================================
  // Load answers
  // ===========================================================================

  logic    [NumLoadPorts-1:0] ans_valid_q;
  ld_rsp_t                    ans_q [NumLoadPorts];
  logic    [NumLoadPorts-1:0] ans_live_q;
  logic    [NumLoadPorts-1:0] ans_ended_q;

  for (genvar port = 0; port < NumLoadPorts; port++) begin : gen_answer
    logic [LoadIds-1:0] cand;
    logic [LoadIds-1:0] grant;
    logic               load;
    logic [IdWidth-1:0] pick_id;
    slot_idx_t          pick;

    always_comb begin
      for (int unsigned id = 0; id < LoadIds; id++) begin
        cand[id] = slot_valid_q[port*LoadIds+id] && slot_ready_q[port*LoadIds+id];
      end
    end

    assign load = (cand != '0) && (!ans_valid_q[port] || l1_l1m_ans_ready_i[port]);

    bft_rr_arb #(
      .Num (LoadIds)
    ) u_ans_arb (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .req_i     (cand),
      .advance_i (load),
      .gnt_o     (grant)
    );

    always_comb begin
      pick_id = '0;
      for (int unsigned id = 0; id < LoadIds; id++) begin
        if (grant[id]) begin
          pick_id = IdWidth'(id);
        end
      end
    end

    assign pick = slot_idx_t'(port * LoadIds) + slot_idx_t'(pick_id);

    assign slot_answer[port*LoadIds +: LoadIds] = load ? grant : '0;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ans_valid_q[port] <= 1'b0;
      end else if (load) begin
        ans_valid_q[port] <= 1'b1;
      end else if (l1_l1m_ans_ready_i[port]) begin
        ans_valid_q[port] <= 1'b0;
      end
    end

    // A transactional load of an ended transaction is answered ABORTED with zero data.
    // One taken while no transaction was live stays ABORTED even if a new transaction
    // has since begun under the same epoch number.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ans_q[port] <= '0;
      end else if (load) begin
        ans_q[port].id <= load_id_t'(pick_id);
        if (slot_dead_q[pick] || (slot_tx_q[pick] && !tx_live_i)) begin
          ans_q[port].status <= LdAborted;
          ans_q[port].data   <= '0;
        end else begin
          ans_q[port].status <= LdOk;
          ans_q[port].data   <= slot_data_q[pick];
        end
      end
    end

    // A transactional answer given as LdOk is held stable, so the end of its
    // transaction while it waits, or in the cycle it is taken, is flagged beside
    // it and the L1 pipeline answers it LdAborted.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ans_live_q[port]  <= 1'b0;
        ans_ended_q[port] <= 1'b0;
      end else if (load) begin
        ans_live_q[port]  <= slot_tx_q[pick] && !slot_dead_q[pick] && tx_live_i;
        ans_ended_q[port] <= 1'b0;
      end else if (ans_valid_q[port] && tx_end_i) begin
        ans_ended_q[port] <= 1'b1;
      end
    end

    assign l1m_l1_ans_valid_o[port] = ans_valid_q[port];
    assign l1m_l1_ans_o[port]       = ans_q[port];
    assign l1m_l1_ans_ended_o[port] = ans_valid_q[port] && ans_live_q[port] &&
                                      (ans_ended_q[port] || tx_end_i);
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign slot_valid_o = slot_valid_q;
  assign slot_ready_o = slot_ready_q;
  assign slot_dead_o  = slot_dead_q;
  assign slot_entry_o = slot_entry_q;
  assign slot_tx_o    = slot_tx_q;

endmodule
