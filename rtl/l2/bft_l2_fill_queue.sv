// =============================================================================
// bft_l2_fill_queue.sv : fill beats waiting for the L1
// =============================================================================

module bft_l2_fill_queue
  import bft_pkg::*;
  import bft_l2_pkg::*;
#(
  parameter  int unsigned Depth      = FillQueueDepth,
  localparam int unsigned PtrWidth   = $clog2(Depth),
  localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,
  input  logic                      tx_end_i,

  // Allocation from P2, with the whole line when it is already known
  output logic [PtrWidth-1:0]       alloc_ptr_o,
  output logic [CountWidth-1:0]     free_o,
  input  logic                      alloc_valid_i,
  input  l1_mshr_idx_t              alloc_idx_i,
  input  line_addr_t                alloc_line_i,
  input  mesi_e                     alloc_state_i,
  input  logic                      alloc_permission_i,
  input  logic                      alloc_write_i,
  input  logic                      alloc_data_valid_i,
  input  line_data_t                alloc_data_i,

  // Beats read from the data RAM in P3 and P4
  input  logic                      beat0_valid_i,
  input  logic [PtrWidth-1:0]       beat0_ptr_i,
  input  beat_t                     beat0_data_i,
  input  logic                      beat1_valid_i,
  input  logic [PtrWidth-1:0]       beat1_ptr_i,
  input  beat_t                     beat1_data_i,

  // Fills to the L1
  output logic                      l2_l1_fill_valid_o,
  input  logic                      l1_l2_fill_ready_i,
  output fill_t                     l2_l1_fill_o,
  input  logic                      l1_l2_installed_i,

  // Fill of a line cancelled by a snoop that took the line
  input  logic                      cancel_valid_i,
  input  line_addr_t                cancel_line_i,

  // Lines whose fill is queued or sent and not yet installed, with the set
  // bits that the install would write
  input  logic [L1MshrEntries-1:0]  l1m_tx_read_i,
  output busy_mark_t [Depth:0]      busy_o,
  output logic [Depth:0]            busy_read_o,
  output logic [Depth:0]            busy_write_o
);

  // ===========================================================================
  // Storage
  // ===========================================================================

  typedef struct packed {
    l1_mshr_idx_t idx;
    line_addr_t   line;
    mesi_e        state;
    logic         permission;
  } head_t;

  logic [Depth-1:0]          valid_q;
  logic [Depth-1:0]          write_q;
  logic [Depth-1:0]          cancel_q;
  head_t                     head_q [Depth];
  logic [1:0]                beat_valid_q [Depth];
  beat_t                     data_q [Depth][BeatsPerLine];
  logic [PtrWidth-1:0]       wr_ptr_q;
  logic [PtrWidth-1:0]       rd_ptr_q;
  logic                      second_q;
  logic [CountWidth-1:0]     count_q;
  logic                      sent_valid_q;
  logic                      sent_write_q;
  logic                      sent_cancel_q;
  l1_mshr_idx_t              sent_idx_q;
  line_addr_t                sent_line_q;
  logic                      sent_permission_q;
  logic [Depth-1:0]          cancel_now;

  logic                      send;
  logic                      pop;
  logic [PtrWidth-1:0]       wr_ptr_next;
  logic [PtrWidth-1:0]       rd_ptr_next;

  assign alloc_ptr_o = wr_ptr_q;
  assign free_o      = CountWidth'(Depth) - count_q;

  assign wr_ptr_next = (wr_ptr_q == PtrWidth'(Depth - 1)) ? '0 : wr_ptr_q + 1'b1;
  assign rd_ptr_next = (rd_ptr_q == PtrWidth'(Depth - 1)) ? '0 : rd_ptr_q + 1'b1;

  // ===========================================================================
  // Output: beat 0 then beat 1 of the oldest entry
  // ===========================================================================

  always_comb begin
    l2_l1_fill_o        = '0;
    l2_l1_fill_o.idx    = head_q[rd_ptr_q].idx;
    l2_l1_fill_o.line   = head_q[rd_ptr_q].line;
    l2_l1_fill_o.kind   = FillData;
    l2_l1_fill_o.beat   = second_q;
    l2_l1_fill_o.state  = head_q[rd_ptr_q].state;
    l2_l1_fill_o.cancel = cancel_q[rd_ptr_q];
    l2_l1_fill_o.data   = data_q[rd_ptr_q][second_q];
  end

  assign l2_l1_fill_valid_o = valid_q[rd_ptr_q] && beat_valid_q[rd_ptr_q][second_q];
  assign send               = l2_l1_fill_valid_o && l1_l2_fill_ready_i;
  assign pop                = send && second_q;

  // ===========================================================================
  // Control
  // ===========================================================================

  always_comb begin
    for (int entry = 0; entry < Depth; entry++) begin
      cancel_now[entry] = cancel_valid_i && valid_q[entry] && (head_q[entry].line == cancel_line_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q           <= '0;
      write_q           <= '0;
      cancel_q          <= '0;
      wr_ptr_q          <= '0;
      rd_ptr_q          <= '0;
      second_q          <= 1'b0;
      count_q           <= '0;
      sent_valid_q      <= 1'b0;
      sent_write_q      <= 1'b0;
      sent_cancel_q     <= 1'b0;
      sent_idx_q        <= '0;
      sent_line_q       <= '0;
      sent_permission_q <= 1'b0;
      for (int entry = 0; entry < Depth; entry++) begin
        beat_valid_q[entry] <= '0;
        head_q[entry]       <= '0;
      end
    end else begin
      // Set bits of a transaction count only until it ends
      if (tx_end_i) begin
        write_q      <= '0;
        sent_write_q <= 1'b0;
      end
      cancel_q <= cancel_q | cancel_now;
      if (cancel_valid_i && (sent_line_q == cancel_line_i)) begin
        sent_cancel_q <= 1'b1;
      end

      if (alloc_valid_i) begin
        valid_q[wr_ptr_q]      <= 1'b1;
        write_q[wr_ptr_q]      <= alloc_write_i && !tx_end_i;
        cancel_q[wr_ptr_q]     <= 1'b0;
        beat_valid_q[wr_ptr_q] <= {2{alloc_data_valid_i}};
        wr_ptr_q               <= wr_ptr_next;
        head_q[wr_ptr_q]       <= '{
          idx:        alloc_idx_i,
          line:       alloc_line_i,
          state:      alloc_state_i,
          permission: alloc_permission_i
        };
      end

      if (beat0_valid_i) begin
        beat_valid_q[beat0_ptr_i][0] <= 1'b1;
      end
      if (beat1_valid_i) begin
        beat_valid_q[beat1_ptr_i][1] <= 1'b1;
      end

      if (send) begin
        second_q <= !second_q;
      end
      // The L1 reports the install a cycle after it, and the next fill's last
      // beat always comes later
      if (pop) begin
        valid_q[rd_ptr_q] <= 1'b0;
        rd_ptr_q          <= rd_ptr_next;
        sent_valid_q      <= 1'b1;
        sent_write_q      <= write_q[rd_ptr_q] && !tx_end_i;
        sent_cancel_q     <= cancel_q[rd_ptr_q] || cancel_now[rd_ptr_q];
        sent_idx_q        <= head_q[rd_ptr_q].idx;
        sent_line_q       <= head_q[rd_ptr_q].line;
        sent_permission_q <= head_q[rd_ptr_q].permission;
      end else if (l1_l2_installed_i) begin
        sent_valid_q <= 1'b0;
      end

      if (alloc_valid_i != pop) begin
        count_q <= alloc_valid_i ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

  // Line data
  always_ff @(posedge clk_i) begin
    if (alloc_valid_i && alloc_data_valid_i) begin
      data_q[wr_ptr_q][0] <= alloc_data_i[BeatWidth-1:0];
      data_q[wr_ptr_q][1] <= alloc_data_i[LineWidth-1:BeatWidth];
    end
    if (beat0_valid_i) begin
      data_q[beat0_ptr_i][0] <= beat0_data_i;
    end
    if (beat1_valid_i) begin
      data_q[beat1_ptr_i][1] <= beat1_data_i;
    end
  end

  // ===========================================================================
  // Busy lines
  // ===========================================================================

  // A cancelled fill installs nothing, so nothing waits for it
  always_comb begin
    for (int entry = 0; entry < Depth; entry++) begin
      busy_o[entry] = '{
        valid:      valid_q[entry] && !cancel_q[entry],
        permission: head_q[entry].permission,
        line:       head_q[entry].line
      };
      busy_read_o[entry]  = l1m_tx_read_i[head_q[entry].idx];
      busy_write_o[entry] = write_q[entry];
    end
    busy_o[Depth] = '{
      valid:      sent_valid_q && !sent_cancel_q,
      permission: sent_permission_q,
      line:       sent_line_q
    };
    busy_read_o[Depth]  = l1m_tx_read_i[sent_idx_q];
    busy_write_o[Depth] = sent_write_q;
  end

endmodule
