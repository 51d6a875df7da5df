// =============================================================================
// bft_l2_lookup.sv : L2 tag arrays, P1 compare and victim choice
// =============================================================================

module bft_l2_lookup
  import bft_pkg::*;
  import bft_l2_pkg::*;
#(
  parameter  int unsigned L2Sets   = L2SetsFull,
  localparam int unsigned SetWidth = $clog2(L2Sets),
  localparam int unsigned TagWidth = LineAddrWidth - SetWidth
) (
  input  logic                           clk_i,
  input  logic                           rst_ni,
  output logic                           init_done_o,
  input  logic                           gang_clear_i,

  // Read at P0, compare at P1
  input  logic                           p0_fire_i,
  input  line_addr_t                     p0_line_i,
  input  logic                           p1_valid_i,
  input  line_addr_t                     p1_line_i,
  input  logic                           p1_claim_i,

  // Operation in P2 and its writes
  input  logic                           p2_valid_i,
  input  l2_op_e                         p2_op_i,
  input  snp_pass_e                      p2_pass_op_i,
  input  line_addr_t                     p2_line_i,
  input  logic                           tag_we_i,
  input  logic [L2Ways*(TagWidth+6)-1:0] tag_wdata_i,
  input  logic                           touch_i,
  input  l2_way_t                        touch_way_i,
  input  logic                           mark_tracked_i,

  // Lookup result for P2
  output logic [L2Ways*(TagWidth+6)-1:0] p2_entries_o,
  output logic                           p2_hit_o,
  output l2_way_t                        p2_way_o,
  output logic                           p2_counted_o,
  output logic                           p2_current_o,
  output victim_kind_e                   p2_victim_kind_o,
  output l2_way_t                        p2_victim_way_o
);

  // ===========================================================================
  // Types
  // ===========================================================================

  typedef logic [SetWidth-1:0] set_t;
  typedef logic [TagWidth-1:0] tag_t;

  typedef struct packed {
    tag_t  tag;
    mesi_e state;
    logic  kept;
    logic  hint;
    logic  tracked;
    logic  inflight;
  } way_entry_t;

  typedef way_entry_t [L2Ways-1:0] set_entry_t;

  localparam int unsigned SetBits = $bits(set_entry_t);

  /* verilator lint_off UNUSEDSIGNAL */
  // Each helper takes its own field of the line
  function automatic set_t set_of(line_addr_t line);
    return line[SetWidth-1:0];
  endfunction

  function automatic tag_t tag_of(line_addr_t line);
    return line[LineAddrWidth-1:SetWidth];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Tag sweep after reset
  // ===========================================================================

  logic init_done_q;
  set_t sweep_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
      sweep_set_q <= '0;
    end else if (!init_done_q) begin
      sweep_set_q <= sweep_set_q + 1'b1;
      if (sweep_set_q == set_t'(L2Sets - 1)) begin
        init_done_q <= 1'b1;
      end
    end
  end

  assign init_done_o = init_done_q;

  // ===========================================================================
  // Tag, state and recent-use arrays
  // ===========================================================================

  set_entry_t        tag_wdata;
  set_entry_t        tag_rdata;
  logic [L2Ways-1:0] recent_rdata;
  logic              recent_we;
  logic [L2Ways-1:0] recent_wdata;

  assign tag_wdata = tag_wdata_i;

  bft_ram_1r1w #(
    .Depth     (L2Sets),
    .Width     (SetBits),
    .MaskWidth (1)
  ) u_tag_ram (
    .clk_i     (clk_i),
    .rd_en_i   (p0_fire_i),
    .rd_addr_i (set_of(p0_line_i)),
    .rd_data_o (tag_rdata),
    .wr_en_i   (!init_done_q || tag_we_i),
    .wr_addr_i (init_done_q ? set_of(p2_line_i) : sweep_set_q),
    .wr_data_i (init_done_q ? tag_wdata : '0),
    .wr_mask_i (1'b1)
  );

  bft_ram_1r1w #(
    .Depth     (L2Sets),
    .Width     (L2Ways),
    .MaskWidth (1)
  ) u_recent_ram (
    .clk_i     (clk_i),
    .rd_en_i   (p0_fire_i),
    .rd_addr_i (set_of(p0_line_i)),
    .rd_data_o (recent_rdata),
    .wr_en_i   (!init_done_q || recent_we),
    .wr_addr_i (init_done_q ? set_of(p2_line_i) : sweep_set_q),
    .wr_data_i (init_done_q ? recent_wdata : '0),
    .wr_mask_i (1'b1)
  );

  // ===========================================================================
  // Current flags
  // ===========================================================================

  logic [L2Sets-1:0] current_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      current_q <= '0;
    end else if (gang_clear_i) begin
      current_q <= '0;
    end else if (mark_tracked_i) begin
      current_q[set_of(p2_line_i)] <= 1'b1;
    end
  end

  // ===========================================================================
  // Same-set bypass of the P2 write
  // ===========================================================================

  // The bypass is chosen from P0 and P2 flops, so the P2 decision path only
  // loads the written set. Snoop passes leave the recent-use bits alone.
  logic       p2_snoop;
  logic       p2_hit_q;
  logic       fwd_tag_q;
  set_entry_t fwd_tag_data_q;

  assign p2_snoop = p2_op_i == OpSnoop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_tag_q <= 1'b0;
    end else begin
      fwd_tag_q <= p0_fire_i && p2_valid_i && p2_snoop && p2_hit_q
                && (p2_pass_op_i != SnpPassLookup)
                && (set_of(p0_line_i) == set_of(p2_line_i));
    end
  end

  always_ff @(posedge clk_i) begin
    if (tag_we_i) begin
      fwd_tag_data_q <= tag_wdata;
    end
  end

  // ===========================================================================
  // P1: compare and victim choice
  // ===========================================================================

  set_entry_t p1_entries;

  assign p1_entries = fwd_tag_q ? fwd_tag_data_q : tag_rdata;

  logic [L2Ways-1:0] p1_valid_ways;
  logic [L2Ways-1:0] p1_match;
  logic [L2Ways-1:0] p1_hint;
  logic [L2Ways-1:0] p1_counted;
  logic [L2Ways-1:0] p1_pinned;
  logic              p1_current;
  l2_way_t           p1_way;
  victim_kind_e      p1_victim_kind;
  l2_way_t           p1_victim_way;

  assign p1_current = current_q[set_of(p1_line_i)];

  always_comb begin
    p1_way = '0;
    for (int way = 0; way < L2Ways; way++) begin
      p1_valid_ways[way] = (p1_entries[way].state != MesiI) || p1_entries[way].kept;
      p1_match[way]      = p1_valid_ways[way] && (p1_entries[way].tag == tag_of(p1_line_i));
      p1_hint[way]       = p1_entries[way].hint;
      p1_counted[way]    = p1_entries[way].tracked && p1_current;
      p1_pinned[way]     = p1_entries[way].inflight || p1_entries[way].kept;
      if (p1_match[way]) begin
        p1_way = l2_way_t'(way);
      end
    end
  end

  bft_l2_victim_sel u_victim_sel (
    .valid_i   (p1_valid_ways),
    .hint_i    (p1_hint),
    .counted_i (p1_counted),
    .pinned_i  (p1_pinned),
    .recent_i  (recent_rdata),
    .claim_i   (p1_claim_i),
    .kind_o    (p1_victim_kind),
    .way_o     (p1_victim_way)
  );

  // ===========================================================================
  // Lookup result for P2
  // ===========================================================================

  set_entry_t        p2_entries_q;
  logic [L2Ways-1:0] p2_recent_q;
  l2_way_t           p2_way_q;
  logic              p2_counted_q;
  logic              p2_current_q;
  victim_kind_e      p2_victim_kind_q;
  l2_way_t           p2_victim_way_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p2_hit_q         <= 1'b0;
      p2_way_q         <= '0;
      p2_counted_q     <= 1'b0;
      p2_current_q     <= 1'b0;
      p2_victim_kind_q <= VictimFree;
      p2_victim_way_q  <= '0;
    end else if (p1_valid_i) begin
      p2_hit_q         <= p1_match != '0;
      p2_way_q         <= p1_way;
      p2_counted_q     <= p1_counted[p1_way];
      p2_current_q     <= p1_current;
      p2_victim_kind_q <= p1_victim_kind;
      p2_victim_way_q  <= p1_victim_way;
    end
  end

  // Set read in P0
  always_ff @(posedge clk_i) begin
    if (p1_valid_i) begin
      p2_entries_q <= p1_entries;
      p2_recent_q  <= recent_rdata;
    end
  end

  assign p2_entries_o     = p2_entries_q;
  assign p2_hit_o         = p2_hit_q;
  assign p2_way_o         = p2_way_q;
  assign p2_counted_o     = p2_counted_q;
  assign p2_current_o     = p2_current_q;
  assign p2_victim_kind_o = p2_victim_kind_q;
  assign p2_victim_way_o  = p2_victim_way_q;

  // ===========================================================================
  // Recent-use write
  // ===========================================================================

  // Recent-use bits: set on use, the others clear once every way is set
  always_comb begin
    recent_wdata              = p2_recent_q;
    recent_wdata[touch_way_i] = 1'b1;
    if (recent_wdata == '1) begin
      recent_wdata              = '0;
      recent_wdata[touch_way_i] = 1'b1;
    end
  end

  assign recent_we = touch_i;

endmodule
