// =============================================================================
// bft_l1_bank_ports.sv : data bank port selection and whole-line reads
// =============================================================================

module bft_l1_bank_ports
  import bft_pkg::*;
  import bft_l1_pkg::*;
#(
  parameter int unsigned L1Sets     = L1SetsFull,
  parameter int unsigned NumLineRd  = 3,
  localparam int unsigned SetWidth  = (L1Sets > 1) ? $clog2(L1Sets) : 1,
  localparam int unsigned RowWidth  = SetWidth + 1,
  localparam int unsigned BankWidth = L1Ways * WordWidth,
  localparam int unsigned BankMask  = L1Ways * ByteMaskWidth
) (
  input  logic                                     clk_i,
  input  logic                                     rst_ni,

  // Loads issued in L0
  input  logic       [NumLoadPorts-1:0]            issue_valid_i,
  // Only the bank and row bits of a load address select a read
  /* verilator lint_off UNUSEDSIGNAL */
  input  word_addr_t [NumLoadPorts-1:0]            issue_addr_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // Line read requesters, highest priority first
  input  logic       [NumLineRd-1:0]               line_rd_req_i,
  input  logic       [NumLineRd-1:0][SetWidth-1:0] line_rd_req_set_i,
  input  l1_way_t    [NumLineRd-1:0]               line_rd_req_way_i,
  output logic       [NumLineRd-1:0]               line_rd_gnt_o,
  output logic       [NumLineRd-1:0]               line_rd_done_o,
  output line_data_t                               line_rd_data_o,
  output logic                                     line_rd_idle_o,
  output logic                                     line_rd_start_o,
  output logic                                     line_rd_second_o,

  // Bank writes of fill beats
  input  logic                                     fill_wr_valid_i,
  input  logic       [SetWidth-1:0]                fill_wr_set_i,
  input  logic                                     fill_wr_half_i,
  input  l1_way_t                                  fill_wr_way_i,
  input  beat_t                                    fill_wr_data_i,

  // Bank writes of drains
  input  logic                                     drain_wr_valid_i,
  input  logic       [SetWidth-1:0]                drain_wr_set_i,
  input  logic                                     drain_wr_half_i,
  input  logic       [1:0]                         drain_wr_bank_i,
  input  l1_way_t                                  drain_wr_way_i,
  input  word_t                                    drain_wr_data_i,
  input  byte_mask_t                               drain_wr_mask_i,

  // Bank RAM pins
  output logic       [L1Banks-1:0]                 bank_rd_en_o,
  output logic       [L1Banks-1:0][RowWidth-1:0]   bank_rd_row_o,
  input  bank_row_t  [L1Banks-1:0]                 bank_rd_data_i,
  output logic       [L1Banks-1:0]                 bank_wr_en_o,
  output logic       [L1Banks-1:0][RowWidth-1:0]   bank_wr_row_o,
  output logic       [L1Banks-1:0][BankWidth-1:0]  bank_wr_data_o,
  output logic       [L1Banks-1:0][BankMask-1:0]   bank_wr_mask_o
);

  logic                 line_rd_second_q;
  logic                 line_rd_third_q;
  logic [SetWidth-1:0]  line_rd_set_q;
  l1_way_t              line_rd_way_q;
  l1_way_t              line_rd_way2_q;
  logic [NumLineRd-1:0] line_rd_src_q;
  logic [NumLineRd-1:0] line_rd_src2_q;
  logic [SetWidth-1:0]  line_rd_set;
  l1_way_t              line_rd_way;
  beat_t                line_rd_beat0_q;
  beat_t                line_rd_beat1;

  // ===========================================================================
  // Line reads
  // ===========================================================================

  // A line read takes both rows of all four banks, so no load issues meanwhile
  assign line_rd_idle_o   = !line_rd_second_q;
  assign line_rd_second_o = line_rd_second_q;

  bft_fp_arb #(
    .Num (NumLineRd)
  ) u_line_rd_arb (
    .req_i (line_rd_idle_o ? line_rd_req_i : '0),
    .gnt_o (line_rd_gnt_o)
  );

  assign line_rd_start_o = |line_rd_gnt_o;

  always_comb begin
    line_rd_set = line_rd_set_q;
    line_rd_way = line_rd_way_q;
    for (int unsigned source = 0; source < NumLineRd; source++) begin
      if (line_rd_gnt_o[source]) begin
        line_rd_set = line_rd_req_set_i[source];
        line_rd_way = line_rd_req_way_i[source];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_rd_second_q <= 1'b0;
      line_rd_third_q  <= 1'b0;
      line_rd_src_q    <= '0;
      line_rd_src2_q   <= '0;
    end else begin
      line_rd_second_q <= line_rd_start_o;
      line_rd_third_q  <= line_rd_second_q;
      line_rd_src_q    <= line_rd_gnt_o;
      line_rd_src2_q   <= line_rd_src_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (line_rd_start_o) begin
      line_rd_set_q <= line_rd_set;
      line_rd_way_q <= line_rd_way;
    end
    if (line_rd_second_q) begin
      line_rd_way2_q <= line_rd_way_q;
      for (int unsigned bank = 0; bank < L1Banks; bank++) begin
        line_rd_beat0_q[bank*WordWidth +: WordWidth] <= bank_rd_data_i[bank][line_rd_way_q];
      end
    end
  end

  always_comb begin
    for (int unsigned bank = 0; bank < L1Banks; bank++) begin
      line_rd_beat1[bank*WordWidth +: WordWidth] = bank_rd_data_i[bank][line_rd_way2_q];
    end
  end

  assign line_rd_data_o = {line_rd_beat1, line_rd_beat0_q};
  assign line_rd_done_o = line_rd_third_q ? line_rd_src2_q : '0;

  // ===========================================================================
  // Bank ports
  // ===========================================================================

  // Bank read rows
  always_comb begin
    for (int unsigned bank = 0; bank < L1Banks; bank++) begin
      bank_rd_en_o[bank]  = 1'b0;
      bank_rd_row_o[bank] = '0;
      if (line_rd_start_o || line_rd_second_q) begin
        bank_rd_en_o[bank]  = 1'b1;
        bank_rd_row_o[bank] = {line_rd_set, line_rd_second_q};
      end else begin
        for (int unsigned port = NumLoadPorts; port > 0; port--) begin
          if (issue_valid_i[port-1]
              && (issue_addr_i[port-1][1:0] == 2'(bank))) begin
            bank_rd_en_o[bank]  = 1'b1;
            bank_rd_row_o[bank] = issue_addr_i[port-1][2 +: RowWidth];
          end
        end
      end
    end
  end

  // A drain write has the bank write ports. A fill beat it refuses holds off new
  // drains, so the beat waits at most three cycles.
  always_comb begin
    for (int unsigned bank = 0; bank < L1Banks; bank++) begin
      bank_wr_en_o[bank]   = 1'b0;
      bank_wr_row_o[bank]  = {fill_wr_set_i, fill_wr_half_i};
      bank_wr_data_o[bank] = {L1Ways{fill_wr_data_i[bank*WordWidth +: WordWidth]}};
      bank_wr_mask_o[bank] = BankMask'({ByteMaskWidth{1'b1}}) << (fill_wr_way_i * ByteMaskWidth);
      if (fill_wr_valid_i) begin
        bank_wr_en_o[bank] = 1'b1;
      end
      if (drain_wr_valid_i) begin
        bank_wr_en_o[bank]   = (drain_wr_bank_i == 2'(bank));
        bank_wr_row_o[bank]  = {drain_wr_set_i, drain_wr_half_i};
        bank_wr_data_o[bank] = {L1Ways{drain_wr_data_i}};
        bank_wr_mask_o[bank] = BankMask'(drain_wr_mask_i) << (drain_wr_way_i * ByteMaskWidth);
      end
    end
  end

endmodule
