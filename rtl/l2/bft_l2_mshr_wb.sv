// =============================================================================
// bft_l2_mshr_wb.sv : L2 writeback entries and Put read stage
// =============================================================================

module bft_l2_mshr_wb
  import bft_pkg::*;
  import bft_l2_mshr_pkg::*;
(
  input  logic       clk_i,
  input  logic       rst_ni,
  input  logic       init_done_i,

  // Writebacks from the L2 pipeline
  input  logic       l2p_l2m_wb_valid_i,
  output logic       l2m_l2p_wb_ready_o,
  input  wb_req_t    l2p_l2m_wb_i,

  // Lines compared with the entries
  input  line_addr_t l2p_l2m_match_line_i,
  input  logic       snp_l2m_look_valid_i,
  input  line_addr_t snp_l2m_look_line_i,
  input  line_addr_t dat_line_i,
  input  line_addr_t alloc_line_i,

  // Put hand-off to REQ and PutAck from DAT
  input  logic       load_wb_i,
  input  logic       put_second_i,
  input  logic       dat_take_i,
  input  logic       dat_is_putack_i,

  // Entry decode
  output wb_vec_t    wb_free_o,
  output wb_vec_t    wb_onehot_o,
  output wb_idx_t    wb_idx_o,
  output logic       wb_take_o,
  output wb_vec_t    wb_match_o,
  output wb_vec_t    wb_look_o,
  output wb_vec_t    wb_dat_hit_o,
  output wb_vec_t    wb_alloc_hit_o,
  output wb_phase_e  wb_phase_o [WbEntries],
  output line_addr_t wb_line_o  [WbEntries],
  output logic       wb_dirty_o [WbEntries],

  // Read port and Put stage
  output logic       look_read_o,
  output line_data_t wb_read_data_o,
  output logic       put_stage_valid_o,
  output logic       put_stage_beat_o,
  output wb_idx_t    put_stage_idx_o,
  output logic       put_stage_dirty_o,
  output beat_t      put_beat_o
);

  // ===========================================================================
  // Entry state and decode
  // ===========================================================================

  // Writeback line and dirty flag; the line data is in u_wb_data
  wb_phase_e  wb_phase_q [WbEntries];
  line_addr_t wb_line_q  [WbEntries];
  logic       wb_dirty_q [WbEntries];

  wb_vec_t  wb_free;
  wb_vec_t  wb_send;
  wb_vec_t  wb_match;
  wb_vec_t  wb_look;
  wb_vec_t  wb_dat_hit;
  wb_vec_t  wb_alloc_hit;

  always_comb begin
    for (int k = 0; k < WbEntries; k++) begin
      wb_free[k]      = (wb_phase_q[k] == WbFree);
      wb_send[k]      = (wb_phase_q[k] == WbSend);
      wb_match[k]     = !wb_free[k] && (wb_line_q[k] == l2p_l2m_match_line_i);
      wb_look[k]      = !wb_free[k] && (wb_line_q[k] == snp_l2m_look_line_i);
      wb_dat_hit[k]   = (wb_phase_q[k] == WbWait) && (wb_line_q[k] == dat_line_i);
      wb_alloc_hit[k] = wb_send[k] && (wb_line_q[k] == alloc_line_i);
    end
  end

  // ===========================================================================
  // Allocation
  // ===========================================================================

  wb_vec_t wb_onehot;
  wb_idx_t wb_idx;
  logic    wb_take;

  bft_fp_arb #(
    .Num (WbEntries)
  ) u_wb_pick (
    .req_i (wb_free),
    .gnt_o (wb_onehot)
  );

  assign wb_idx             = wb_encode(wb_onehot);
  assign l2m_l2p_wb_ready_o = init_done_i && (wb_free != '0);
  assign wb_take            = l2p_l2m_wb_valid_i && l2m_l2p_wb_ready_o;

  // ===========================================================================
  // Writeback data and Put read stage
  // ===========================================================================

  // The snoop look-up has the read port first, because its result is not
  // held. A Put beat is read into the stage a cycle before it is loaded into
  // the REQ register, and the stage keeps the beat after its read cycle.
  // Beat 1 of a PutM is read in the cycle its beat 0 leaves the stage, so it
  // is ready when beat 0 is taken on REQ.
  logic       look_read;
  logic       wb_read;
  wb_idx_t    wb_read_idx;
  line_data_t wb_read_data;

  logic       put_stage_valid_q;
  logic       put_stage_fresh_q;
  logic       put_stage_beat_q;
  wb_idx_t    put_stage_idx_q;
  beat_t      put_stage_data_q;

  logic       put_stage_take;
  logic       put_stage_free;
  logic       put_stage_dirty;
  logic       put_beat1_need;
  logic       put_fetch;
  logic       put_fetch_beat;
  wb_idx_t    put_fetch_idx;
  beat_t      put_beat;
  wb_vec_t    put_cand;
  wb_vec_t    put_onehot;
  wb_idx_t    put_idx;

  assign look_read   = snp_l2m_look_valid_i && (wb_look != '0);
  assign wb_read     = look_read || put_fetch;
  assign wb_read_idx = look_read ? wb_encode(wb_look) : put_fetch_idx;

  bft_ram_1r1w #(
    .Depth     (WbEntries),
    .Width     (LineWidth),
    .MaskWidth (1)
  ) u_wb_data (
    .clk_i     (clk_i),
    .rd_en_i   (wb_read),
    .rd_addr_i (wb_read_idx),
    .rd_data_o (wb_read_data),
    .wr_en_i   (wb_take),
    .wr_addr_i (wb_idx),
    .wr_data_i (l2p_l2m_wb_i.data),
    .wr_mask_i (1'b1)
  );

  // A Put whose beat 0 is in the stage is no longer a candidate
  always_comb begin
    put_cand = wb_send;
    if (put_stage_valid_q && !put_stage_beat_q) begin
      put_cand[put_stage_idx_q] = 1'b0;
    end
  end

  bft_rr_arb #(
    .Num (WbEntries)
  ) u_put_arb (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .req_i     (put_cand),
    .advance_i (put_fetch && !put_fetch_beat),
    .gnt_o     (put_onehot)
  );

  assign put_idx         = wb_encode(put_onehot);
  assign put_stage_dirty = wb_dirty_q[put_stage_idx_q];
  assign put_stage_take  = put_stage_valid_q && (load_wb_i || put_second_i);
  assign put_stage_free  = !put_stage_valid_q || put_stage_take;

  assign put_beat1_need = load_wb_i && put_stage_dirty;

  always_comb begin
    put_fetch      = 1'b0;
    put_fetch_beat = 1'b0;
    put_fetch_idx  = put_idx;
    if (!look_read && put_stage_free) begin
      if (put_beat1_need) begin
        put_fetch      = 1'b1;
        put_fetch_beat = 1'b1;
        put_fetch_idx  = put_stage_idx_q;
      end else if (put_cand != '0) begin
        put_fetch = 1'b1;
      end
    end
  end

  assign put_beat = !put_stage_fresh_q ? put_stage_data_q
                  : put_stage_beat_q   ? wb_read_data[BeatWidth+:BeatWidth]
                                       : wb_read_data[0+:BeatWidth];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      put_stage_valid_q <= 1'b0;
      put_stage_fresh_q <= 1'b0;
      put_stage_idx_q   <= '0;
      put_stage_beat_q  <= 1'b0;
    end else begin
      put_stage_valid_q <= put_fetch || (put_stage_valid_q && !put_stage_take);
      put_stage_fresh_q <= put_fetch;
      if (put_fetch) begin
        put_stage_idx_q  <= put_fetch_idx;
        put_stage_beat_q <= put_fetch_beat;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (put_stage_fresh_q) begin
      put_stage_data_q <= put_beat;
    end
  end

  // ===========================================================================
  // Writeback entries
  // ===========================================================================

  for (genvar k = 0; k < WbEntries; k++) begin : g_wb
    logic wb_here;
    logic put_here;
    logic putack_here;

    assign wb_here     = wb_take && wb_onehot[k];
    assign put_here    = load_wb_i && (put_stage_idx_q == wb_idx_t'(k));
    assign putack_here = dat_take_i && dat_is_putack_i && wb_dat_hit[k];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wb_phase_q[k] <= WbFree;
        wb_dirty_q[k] <= 1'b0;
      end else begin
        if (wb_here) begin
          wb_phase_q[k] <= WbSend;
        end else if (put_here) begin
          wb_phase_q[k] <= WbWait;
        end else if (putack_here) begin
          wb_phase_q[k] <= WbFree;
        end
        if (wb_here) begin
          wb_dirty_q[k] <= l2p_l2m_wb_i.dirty;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (wb_here) begin
        wb_line_q[k] <= l2p_l2m_wb_i.line;
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign wb_free_o         = wb_free;
  assign wb_onehot_o       = wb_onehot;
  assign wb_idx_o          = wb_idx;
  assign wb_take_o         = wb_take;
  assign wb_match_o        = wb_match;
  assign wb_look_o         = wb_look;
  assign wb_dat_hit_o      = wb_dat_hit;
  assign wb_alloc_hit_o    = wb_alloc_hit;
  assign wb_phase_o        = wb_phase_q;
  assign wb_line_o         = wb_line_q;
  assign wb_dirty_o        = wb_dirty_q;
  assign look_read_o       = look_read;
  assign wb_read_data_o    = wb_read_data;
  assign put_stage_valid_o = put_stage_valid_q;
  assign put_stage_beat_o  = put_stage_beat_q;
  assign put_stage_idx_o   = put_stage_idx_q;
  assign put_stage_dirty_o = put_stage_dirty;
  assign put_beat_o        = put_beat;

endmodule
