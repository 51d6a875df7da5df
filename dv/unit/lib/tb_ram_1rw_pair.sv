// =============================================================================
// tb_ram_1rw_pair.sv : behavioural and tiled single-port views compared
// =============================================================================

module tb_ram_1rw_pair #(
  parameter int unsigned Depth  = 2048,
  parameter int unsigned Width  = 256,
  parameter int unsigned Cycles = 20000
) (
  input  logic        clk_i,
  output logic        done_o,
  output int unsigned errors_o
);

  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1;

  logic                 req;
  logic                 we;
  logic [AddrWidth-1:0] addr;
  logic [Width-1:0]     wdata;
  logic [Width-1:0]     model_data;
  logic [Width-1:0]     tiled_data;

  bft_ram_1rw #(
    .Depth     (Depth),
    .Width     (Width),
    .UseMacros (1'b0)
  ) u_model (
    .clk_i   (clk_i),
    .req_i   (req),
    .we_i    (we),
    .addr_i  (addr),
    .wdata_i (wdata),
    .rdata_o (model_data)
  );

  bft_ram_1rw #(
    .Depth (Depth),
    .Width (Width)
  ) u_tiled (
    .clk_i   (clk_i),
    .req_i   (req),
    .we_i    (we),
    .addr_i  (addr),
    .wdata_i (wdata),
    .rdata_o (tiled_data)
  );

  // Tiling report
  if (Depth * Width > bft_pkg::RamFlopMaxBits) begin : gen_report
    initial begin
      $display("%0dx%0d: %0d x %0d tiles of %0d x %0d", Depth, Width, u_tiled.gen_macros.RowTiles,
               u_tiled.gen_macros.ColTiles, u_tiled.gen_macros.MacroRows,
               u_tiled.gen_macros.MacroWidth);
    end
  end

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word;
    for (int unsigned part = 0; part < Width; part += 32) begin
      word = (word << 32) | Width'($urandom);
    end
    return word;
  endfunction

  initial begin
    int unsigned reads;
    int unsigned writes;

    done_o   = 1'b0;
    errors_o = 0;
    req      = 1'b0;
    we       = 1'b0;
    addr     = '0;
    wdata    = '0;

    for (int unsigned row = 0; row < Depth; row++) begin
      @(posedge clk_i);
      req   <= 1'b1;
      we    <= 1'b1;
      addr  <= AddrWidth'(row);
      wdata <= random_word();
    end

    // Random traffic; idle and write cycles check that read data is held
    reads  = 0;
    writes = 0;
    for (int unsigned step = 0; step < Cycles; step++) begin
      @(posedge clk_i);
      if (model_data !== tiled_data) begin
        errors_o++;
        $error("1RW %0dx%0d: read data differs at step %0d", Depth, Width, step);
      end
      req   <= ($urandom % 100) < 70;
      we    <= ($urandom % 100) < 40;
      addr  <= AddrWidth'($urandom_range(Depth - 1, 0));
      wdata <= random_word();
      if (req && !we) reads++;
      if (req && we) writes++;
    end
    @(posedge clk_i);
    req <= 1'b0;
    @(posedge clk_i);
    if ((reads == 0) || (writes == 0)) begin
      errors_o++;
      $error("1RW %0dx%0d: traffic incomplete", Depth, Width);
    end
    $display("1RW %0dx%0d: %0d reads, %0d writes", Depth, Width, reads, writes);
    done_o = 1'b1;
  end

endmodule
