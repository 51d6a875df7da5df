// =============================================================================
// tb_l2_signature.sv : read-set signature against a filter model
// =============================================================================

module tb_l2_signature;
  import bft_pkg::*;
  import bft_sig_pkg::*;

  localparam int unsigned Banks     = 4;
  localparam int unsigned BankBits  = 512;
  localparam int unsigned IndexBits = $clog2(BankBits);
  localparam int unsigned HashBits  = Banks * IndexBits;

  typedef logic [Banks-1:0][IndexBits-1:0] index_t;

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic       clk;
  logic       rst_n;
  logic       clear;
  logic       insert_valid;
  line_addr_t insert_line;
  logic       inserted;
  line_addr_t look_line;
  logic       look_hit;
  index_t     index_q;
  logic       index_hit;

  bft_l2_signature #(
    .SigBanks    (Banks),
    .SigBankBits (BankBits)
  ) u_dut (
    .clk_i                     (clk),
    .rst_ni                    (rst_n),
    .ac_sig_clear_i            (clear),
    .l2p_sig_insert_valid_p2_i (insert_valid),
    .l2p_sig_insert_line_p2_i  (insert_line),
    .sig_apb_inserted_p2_o     (inserted),
    .l2p_sig_look_line_p1_i    (look_line),
    .sig_l2p_look_hit_p1_o     (look_hit),
    .l2p_sig_look_index_p1_i   (index_q),
    .sig_l2p_index_hit_p1_o    (index_hit)
  );

  // Indices of the next cycle's lookup, hashed a cycle ahead as in the pipeline
  line_addr_t ahead_line;
  index_t     ahead_index;
  line_addr_t index_line_q;

  bft_l2_sig_hash #(
    .SigBanks     (Banks),
    .SigIndexBits (IndexBits)
  ) u_ahead_hash (
    .line_i  (ahead_line),
    .index_o (ahead_index)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int unsigned errors;
  int unsigned cycle;

  function automatic void fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (cycle > 2000000) $fatal(1, "watchdog expired");
  end

  // ===========================================================================
  // Model: own hash, filter bits and the lines inserted since the last clear
  // ===========================================================================

  bit         model_bits [Banks][BankBits];
  bit         model_lines [line_addr_t];
  line_addr_t line_list [$];

  function automatic index_t model_index(line_addr_t line);
    index_t index;
    for (int bank = 0; bank < Banks; bank++) begin
      for (int bit_index = 0; bit_index < IndexBits; bit_index++) begin
        index[bank][bit_index] = $countones(line & SigMasks[bank][bit_index]) % 2;
      end
    end
    return index;
  endfunction

  function automatic bit model_index_hit(index_t index);
    for (int bank = 0; bank < Banks; bank++) begin
      if (!model_bits[bank][index[bank]]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit model_hit(line_addr_t line);
    return model_index_hit(model_index(line));
  endfunction

  function automatic void model_clear();
    foreach (model_bits[bank, position]) model_bits[bank][position] = 1'b0;
    model_lines.delete();
    line_list.delete();
  endfunction

  function automatic void model_insert(line_addr_t line);
    index_t index;
    index = model_index(line);
    for (int bank = 0; bank < Banks; bank++) model_bits[bank][index[bank]] = 1'b1;
    if (!model_lines.exists(line)) line_list.push_back(line);
    model_lines[line] = 1'b1;
  endfunction

  // ===========================================================================
  // Lines whose indices are all zero
  // ===========================================================================

  // The hash is linear, so a line X and X ^ D fall on the same bits when D is
  // in the null space of the mask matrix. Address bits are taken as columns of
  // that matrix one at a time, and a column that reduces to zero gives D.
  line_addr_t null_lines [$];

  function automatic void find_null_lines();
    logic       [HashBits-1:0] basis [HashBits];
    line_addr_t                basis_mix [HashBits];
    bit                        basis_valid [HashBits];
    logic       [HashBits-1:0] column;
    line_addr_t                mix;

    foreach (basis_valid[position]) basis_valid[position] = 1'b0;
    for (int address = 0; address < LineAddrWidth; address++) begin
      for (int bank = 0; bank < Banks; bank++) begin
        for (int bit_index = 0; bit_index < IndexBits; bit_index++) begin
          column[bank * IndexBits + bit_index] = SigMasks[bank][bit_index][address];
        end
      end
      mix = line_addr_t'(1) << address;
      for (int position = HashBits - 1; position >= 0; position--) begin
        if (column[position] && basis_valid[position]) begin
          column = column ^ basis[position];
          mix    = mix ^ basis_mix[position];
        end
      end
      if (column == '0) begin
        null_lines.push_back(mix);
      end else begin
        for (int position = HashBits - 1; position >= 0; position--) begin
          if (column[position]) begin
            basis[position]       = column;
            basis_mix[position]   = mix;
            basis_valid[position] = 1'b1;
            break;
          end
        end
      end
    end
  endfunction

  // ===========================================================================
  // Cycle driver and output checks
  // ===========================================================================

  int unsigned inserts_done;
  int unsigned inserted_hits;
  int unsigned false_hits;
  int unsigned true_misses;
  int unsigned clears_done;
  int unsigned resets_done;

  function automatic line_addr_t random_line();
    return line_addr_t'({$urandom, $urandom});
  endfunction

  function automatic void check_lookup(string port, line_addr_t line, logic hit);
    bit expected;
    expected = model_hit(line);
    if (model_lines.exists(line) && !expected) fail($sformatf("model misses inserted %h", line));
    if (hit !== expected) begin
      fail($sformatf("%s lookup of %h: hit %b, model %b, inserted %0b", port, line, hit, expected,
                     model_lines.exists(line)));
    end
    if (model_lines.exists(line)) inserted_hits++;
    else if (expected) false_hits++;
    else true_misses++;
  endfunction

  // Inputs change just after an edge, outputs are checked just before the
  // next, and the model takes the edge
  task automatic step(logic clear_now, logic insert_now, line_addr_t insert_now_line,
                      line_addr_t look_now_line, line_addr_t ahead_now_line);
    clear        = clear_now;
    insert_valid = insert_now;
    insert_line  = insert_now_line;
    look_line    = look_now_line;
    ahead_line   = ahead_now_line;
    #3;
    check_lookup("line", look_line, look_hit);
    check_lookup("index", index_line_q, index_hit);
    if (inserted !== (insert_now && !clear_now)) fail($sformatf("inserted %b", inserted));
    if (ahead_index !== model_index(ahead_line)) fail($sformatf("hash of %h", ahead_line));
    @(posedge clk);
    if (clear_now) begin
      model_clear();
      clears_done++;
    end else if (insert_now) begin
      model_insert(insert_now_line);
      inserts_done++;
    end
    index_q      = ahead_index;
    index_line_q = ahead_line;
    #1;
  endtask

  task automatic idle(line_addr_t look_now_line);
    step(1'b0, 1'b0, random_line(), look_now_line, look_now_line);
  endtask

  // Asserted in mid-cycle, so the flops clear without an edge
  task automatic reset_now();
    #1;
    rst_n = 1'b0;
    #1;
    if (look_hit !== 1'b0) fail("line lookup hits in reset");
    if (index_hit !== 1'b0) fail("index lookup hits in reset");
    model_clear();
    resets_done++;
    insert_valid = 1'b0;
    clear        = 1'b0;
    repeat (2) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    #1;
  endtask

  // ===========================================================================
  // Directed cases
  // ===========================================================================

  task automatic check_empty();
    for (int position = 0; position < BankBits; position++) begin
      index_t index;
      for (int bank = 0; bank < Banks; bank++) index[bank] = IndexBits'(position);
      index_q = index;
      #1;
      if (index_hit !== 1'b0) fail($sformatf("empty filter hits at %0d", position));
    end
    index_line_q = random_line();
    index_q      = model_index(index_line_q);
    @(posedge clk);
    #1;
  endtask

  task automatic check_same_cycle();
    line_addr_t line;
    line = random_line();
    step(1'b1, 1'b0, line, line, line);

    // Not seen in the cycle of the insert, seen in the next
    step(1'b0, 1'b1, line, line, line);
    if (!model_lines.exists(line)) fail("insert not taken");
    step(1'b0, 1'b0, line, line, line);
    if (!model_hit(line)) fail("inserted line not in the model");

    // Clear wins over an insert of the same cycle
    step(1'b1, 1'b1, random_line(), line, line);
    step(1'b0, 1'b0, line, line, line);
    if (model_hit(line)) fail("line survived the clear");
  endtask

  task automatic check_false_positive();
    line_addr_t read_line;
    line_addr_t other_line;

    for (int number = 0; number < null_lines.size(); number++) begin
      read_line  = random_line();
      other_line = read_line ^ null_lines[number];
      if ((other_line == read_line) || (model_index(other_line) != model_index(read_line))) begin
        fail($sformatf("null line %h does not map to the same bits", null_lines[number]));
      end

      // Empty filter, then only the read line inserted
      step(1'b1, 1'b0, read_line, other_line, other_line);
      step(1'b0, 1'b0, read_line, other_line, other_line);
      if (look_hit !== 1'b0) fail($sformatf("%h hits before any insert", other_line));
      step(1'b0, 1'b1, read_line, other_line, other_line);
      step(1'b0, 1'b0, read_line, other_line, other_line);
      if (model_lines.exists(other_line) || !model_hit(other_line)) begin
        fail("constructed line is not a false positive of the model");
      end
      if ((look_hit !== 1'b1) || (index_hit !== 1'b1)) begin
        fail($sformatf("constructed false positive %h of %h missed", other_line, read_line));
      end
    end
    $display("constructed false positives: %0d null-space lines", null_lines.size());
  endtask

  // ===========================================================================
  // Random traffic
  // ===========================================================================

  // A lookup takes an inserted line, a neighbour of one, or a random line
  function automatic line_addr_t pick_look();
    int unsigned choice;
    line_addr_t  line;
    choice = $urandom_range(99);
    if ((line_list.size() == 0) || (choice >= 60)) return random_line();
    line = line_list[$urandom_range(line_list.size() - 1)];
    if (choice >= 45) line[$urandom_range(LineAddrWidth - 1)] ^= 1'b1;
    return line;
  endfunction

  // Each epoch runs until a clear, with its own insert rate and length
  task automatic run_random(int unsigned epochs, int unsigned reset_epoch);
    for (int unsigned epoch = 0; epoch < epochs; epoch++) begin
      int unsigned length;
      int unsigned insert_rate;
      int unsigned reset_cycle;

      length      = ($urandom_range(3) == 0) ? $urandom_range(3000, 1000) : $urandom_range(600, 1);
      insert_rate = $urandom_range(90, 10);
      reset_cycle = (epoch == reset_epoch) ? $urandom_range(length - 1) : length;
      for (int unsigned count = 0; count < length; count++) begin
        logic       insert_now;
        line_addr_t insert_now_line;
        if (count == reset_cycle) reset_now();
        insert_now = ($urandom_range(99) < insert_rate);
        insert_now_line = ((line_list.size() != 0) && ($urandom_range(4) == 0))
                          ? line_list[$urandom_range(line_list.size() - 1)] : random_line();
        step(($urandom_range(999) == 0), insert_now, insert_now_line, pick_look(), pick_look());
      end
      step(1'b1, $urandom_range(1), random_line(), pick_look(), pick_look());
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    int unsigned seed;
    int unsigned epochs;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("epochs=%d", epochs)) epochs = 40;
    void'($urandom(seed));
    errors        = 0;
    cycle         = 0;
    inserts_done  = 0;
    inserted_hits = 0;
    false_hits    = 0;
    true_misses   = 0;
    clears_done   = 0;
    resets_done   = 0;
    rst_n        = 1'b0;
    clear        = 1'b0;
    insert_valid = 1'b0;
    insert_line  = '0;
    look_line    = '0;
    ahead_line   = '0;
    index_line_q = '0;
    index_q      = model_index('0);
    model_clear();
    find_null_lines();
    repeat (3) @(posedge clk);
    #1;
    if (look_hit !== 1'b0) fail("lookup hits in reset");
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    #1;

    // Every bit clear after reset
    check_empty();
    idle(random_line());

    check_same_cycle();
    check_false_positive();

    // Traffic with one reset inside
    run_random(epochs, epochs / 2);
    check_false_positive();

    $display("%0d inserts, %0d clears, %0d resets", inserts_done, clears_done, resets_done);
    $display("lookups: %0d inserted, %0d false hits, %0d misses", inserted_hits, false_hits,
             true_misses);
    if ((false_hits == 0) || (inserted_hits == 0) || (true_misses == 0) || (resets_done == 0)) begin
      fail("traffic incomplete");
    end

    repeat (3) @(posedge clk);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "%0d checks failed", errors);
    end
  end

endmodule
