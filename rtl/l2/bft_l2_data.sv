// =============================================================================
// bft_l2_data.sv : L2 data arrays, read beats and writeback register
// =============================================================================

module bft_l2_data
  import bft_pkg::*;
  import bft_l2_pkg::*;
#(
  parameter  int unsigned L2Sets     = L2SetsFull,
  localparam int unsigned AddrWidth  = $clog2(L2Sets) + L2WayWidth,
  localparam int unsigned PtrWidth   = $clog2(FillQueueDepth)
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,

  // Access started in P2: beat 0 in P2, beat 1 in P3
  input  logic                 ram_req_i,
  input  logic                 ram_we_i,
  input  logic [AddrWidth-1:0] ram_addr_i,
  input  line_data_t           ram_wdata_i,
  input  data_dest_e           dest_i,
  input  logic [PtrWidth-1:0]  fill_ptr_i,
  input  snp_idx_t             snoop_idx_i,

  // Read beats to the fill queue and the snoop handler
  output logic                 fill_beat0_valid_o,
  output logic [PtrWidth-1:0]  fill_beat0_ptr_o,
  output beat_t                fill_beat0_data_o,
  output logic                 fill_beat1_valid_o,
  output logic [PtrWidth-1:0]  fill_beat1_ptr_o,
  output beat_t                fill_beat1_data_o,
  output logic [1:0]           l2p_snp_beat_valid_o,
  output snp_beat_t [1:0]      l2p_snp_beat_o,

  // Writeback register
  input  logic                 wb_load_i,
  input  line_addr_t           wb_line_i,
  input  logic                 wb_dirty_i,
  output logic                 wb_busy_o,
  output line_addr_t           wb_line_o,
  output logic                 l2p_l2m_wb_valid_o,
  input  logic                 l2m_l2p_wb_ready_i,
  output wb_req_t              l2p_l2m_wb_o
);

  localparam int unsigned Depth = L2Sets * L2Ways;

  // ===========================================================================
  // Stage flops P3, P4
  // ===========================================================================

  logic                 p3_valid_q;
  data_dest_e           p3_dest_q;
  logic [PtrWidth-1:0]  p3_ptr_q;
  snp_idx_t             p3_idx_q;
  logic                 p3_ram_we_q;
  logic [AddrWidth-1:0] p3_ram_addr_q;
  beat_t                p3_ram_wdata_q;
  logic                 p4_valid_q;
  data_dest_e           p4_dest_q;
  logic [PtrWidth-1:0]  p4_ptr_q;
  snp_idx_t             p4_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p3_valid_q  <= 1'b0;
      p3_dest_q   <= DestNone;
      p4_valid_q  <= 1'b0;
      p4_dest_q   <= DestNone;
      p3_ram_we_q <= 1'b0;
      p3_ptr_q    <= '0;
      p3_idx_q    <= '0;
      p4_ptr_q    <= '0;
      p4_idx_q    <= '0;
    end else begin
      p3_valid_q <= ram_req_i;
      p3_dest_q  <= dest_i;
      p4_valid_q <= p3_valid_q;
      p4_dest_q  <= p3_dest_q;
      if (ram_req_i) begin
        p3_ram_we_q <= ram_we_i;
        p3_ptr_q    <= fill_ptr_i;
        p3_idx_q    <= snoop_idx_i;
      end
      if (p3_valid_q) begin
        p4_ptr_q <= p3_ptr_q;
        p4_idx_q <= p3_idx_q;
      end
    end
  end

  // Beat 1 address and write data
  always_ff @(posedge clk_i) begin
    if (ram_req_i) begin
      p3_ram_addr_q  <= ram_addr_i;
      p3_ram_wdata_q <= ram_wdata_i[LineWidth-1:BeatWidth];
    end
  end

  // ===========================================================================
  // Data arrays, one per beat
  // ===========================================================================

  // Every reader takes a beat in the cycle after its read, so no hold register

  beat_t ram0_rdata;
  beat_t ram1_rdata;

  bft_ram_1rw #(
    .Depth    (Depth),
    .Width    (BeatWidth),
    .HoldData (1'b0)
  ) u_data_ram0 (
    .clk_i   (clk_i),
    .req_i   (ram_req_i),
    .we_i    (ram_we_i),
    .addr_i  (ram_addr_i),
    .wdata_i (ram_wdata_i[BeatWidth-1:0]),
    .rdata_o (ram0_rdata)
  );

  bft_ram_1rw #(
    .Depth    (Depth),
    .Width    (BeatWidth),
    .HoldData (1'b0)
  ) u_data_ram1 (
    .clk_i   (clk_i),
    .req_i   (p3_valid_q),
    .we_i    (p3_ram_we_q),
    .addr_i  (p3_ram_addr_q),
    .wdata_i (p3_ram_wdata_q),
    .rdata_o (ram1_rdata)
  );

  // ===========================================================================
  // Read beats
  // ===========================================================================

  assign fill_beat0_valid_o = p3_valid_q && (p3_dest_q == DestFill);
  assign fill_beat0_ptr_o   = p3_ptr_q;
  assign fill_beat0_data_o  = ram0_rdata;
  assign fill_beat1_valid_o = p4_valid_q && (p4_dest_q == DestFill);
  assign fill_beat1_ptr_o   = p4_ptr_q;
  assign fill_beat1_data_o  = ram1_rdata;

  assign l2p_snp_beat_valid_o[0] = p3_valid_q && (p3_dest_q == DestSnoop);
  assign l2p_snp_beat_valid_o[1] = p4_valid_q && (p4_dest_q == DestSnoop);
  assign l2p_snp_beat_o[0]       = '{idx: p3_idx_q, beat: 1'b0, data: ram0_rdata};
  assign l2p_snp_beat_o[1]       = '{idx: p4_idx_q, beat: 1'b1, data: ram1_rdata};

  // ===========================================================================
  // Writeback register
  // ===========================================================================

  logic        wb_busy_q;
  logic [1:0]  wb_beats_q;
  line_addr_t  wb_line_q;
  logic        wb_dirty_q;
  beat_t [1:0] wb_data_q;
  logic        wb_beat0;
  logic        wb_beat1;

  assign wb_beat0 = p3_valid_q && (p3_dest_q == DestWb);
  assign wb_beat1 = p4_valid_q && (p4_dest_q == DestWb);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_busy_q  <= 1'b0;
      wb_beats_q <= '0;
      wb_dirty_q <= 1'b0;
    end else if (wb_load_i) begin
      wb_busy_q  <= 1'b1;
      wb_beats_q <= '0;
      wb_dirty_q <= wb_dirty_i;
    end else begin
      if (l2p_l2m_wb_valid_o && l2m_l2p_wb_ready_i) begin
        wb_busy_q <= 1'b0;
      end
      if (wb_beat0) begin
        wb_beats_q[0] <= 1'b1;
      end
      if (wb_beat1) begin
        wb_beats_q[1] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (wb_load_i) begin
      wb_line_q <= wb_line_i;
    end
    if (wb_beat0) begin
      wb_data_q[0] <= ram0_rdata;
    end
    if (wb_beat1) begin
      wb_data_q[1] <= ram1_rdata;
    end
  end

  assign wb_busy_o          = wb_busy_q;
  assign wb_line_o          = wb_line_q;
  assign l2p_l2m_wb_valid_o = wb_busy_q && (wb_beats_q == 2'b11);
  assign l2p_l2m_wb_o       = '{line: wb_line_q, dirty: wb_dirty_q, data: wb_data_q};

endmodule
