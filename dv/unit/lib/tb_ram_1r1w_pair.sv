// =============================================================================
// tb_ram_1r1w_pair.sv : behavioural and tiled 1R1W views compared
// =============================================================================

module tb_ram_1r1w_pair #(
  parameter int unsigned Depth     = 64,
  parameter int unsigned Width     = 512,
  parameter int unsigned MaskWidth = 64,
  parameter int unsigned Cycles    = 20000
) (
  input  logic        clk_i,
  output logic        done_o,
  output int unsigned errors_o
);

  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1;

  logic                 rd_en;
  logic [AddrWidth-1:0] rd_addr;
  logic                 wr_en;
  logic [AddrWidth-1:0] wr_addr;
  logic [Width-1:0]     wr_data;
  logic [MaskWidth-1:0] wr_mask;
  logic [Width-1:0]     model_data;
  logic [Width-1:0]     tiled_data;

  bft_ram_1r1w #(
    .Depth     (Depth),
    .Width     (Width),
    .MaskWidth (MaskWidth),
    .UseMacros (1'b0)
  ) u_model (
    .clk_i     (clk_i),
    .rd_en_i   (rd_en),
    .rd_addr_i (rd_addr),
    .rd_data_o (model_data),
    .wr_en_i   (wr_en),
    .wr_addr_i (wr_addr),
    .wr_data_i (wr_data),
    .wr_mask_i (wr_mask)
  );

  bft_ram_1r1w #(
    .Depth     (Depth),
    .Width     (Width),
    .MaskWidth (MaskWidth)
  ) u_tiled (
    .clk_i     (clk_i),
    .rd_en_i   (rd_en),
    .rd_addr_i (rd_addr),
    .rd_data_o (tiled_data),
    .wr_en_i   (wr_en),
    .wr_addr_i (wr_addr),
    .wr_data_i (wr_data),
    .wr_mask_i (wr_mask)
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

  function automatic logic [MaskWidth-1:0] random_mask();
    logic [MaskWidth-1:0] mask;
    for (int unsigned part = 0; part < MaskWidth; part += 32) begin
      mask = (mask << 32) | MaskWidth'($urandom);
    end
    return mask;
  endfunction

  initial begin
    int unsigned reads;
    int unsigned collisions;

    done_o   = 1'b0;
    errors_o = 0;
    rd_en    = 1'b0;
    wr_en    = 1'b0;
    rd_addr  = '0;
    wr_addr  = '0;
    wr_data  = '0;
    wr_mask  = '0;

    // Every row written once in full, so unwritten contents never compare
    for (int unsigned row = 0; row < Depth; row++) begin
      @(posedge clk_i);
      wr_en   <= 1'b1;
      wr_addr <= AddrWidth'(row);
      wr_data <= random_word();
      wr_mask <= '1;
    end

    // Random traffic, sometimes reading the row written in the same cycle
    reads      = 0;
    collisions = 0;
    for (int unsigned step = 0; step < Cycles; step++) begin
      logic [AddrWidth-1:0] address;
      @(posedge clk_i);
      if (model_data !== tiled_data) begin
        errors_o++;
        $error("1R1W %0dx%0d: read data differs at step %0d", Depth, Width, step);
      end
      address = AddrWidth'($urandom_range(Depth - 1, 0));
      rd_en   <= ($urandom % 100) < 60;
      rd_addr <= address;
      wr_en   <= ($urandom % 100) < 50;
      wr_addr <= (($urandom % 4) == 0) ? address : AddrWidth'($urandom_range(Depth - 1, 0));
      wr_data <= random_word();
      wr_mask <= random_mask();
      if (rd_en) reads++;
      if (rd_en && wr_en && (rd_addr == wr_addr)) collisions++;
    end
    @(posedge clk_i);
    rd_en <= 1'b0;
    wr_en <= 1'b0;
    @(posedge clk_i);
    if ((reads == 0) || (collisions == 0)) begin
      errors_o++;
      $error("1R1W %0dx%0d: traffic incomplete", Depth, Width);
    end
    $display("1R1W %0dx%0d mask %0d: %0d reads, %0d same-row read and write", Depth, Width,
             MaskWidth, reads, collisions);
    done_o = 1'b1;
  end

endmodule
