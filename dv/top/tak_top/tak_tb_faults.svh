// Upsets deposited into the pattern bank and the pattern copy of tb_tak_top

  import "DPI-C" function void tak_dpi_set_pattern(input int address, input bit [143:0] word, input int enable);
  import "DPI-C" function void tak_dpi_set_copy(input int address, input bit [143:0] word);
  import "DPI-C" function int tak_dpi_copy(input int address, output bit [143:0] word);
`ifdef TAK_GLS
  import "DPI-C" function void tak_gls_copy_ask(input int address, input int deposit, input bit [143:0] word);
  import "DPI-C" function int tak_gls_copy_take(output bit [143:0] word);
  import "DPI-C" function int tak_gls_copy_macros();
`endif

  // The 4096 x 144 copy is tiled from fakeram7_2048x39 macros: two rows of 2,048 lines and four
  // columns, the last one padded with 12 zero bits
  localparam int COPY_LINES = 2048;
  localparam int COPY_ROWS = 2;
  localparam int COPY_COLUMNS = 4;
  localparam int COPY_MACRO_WIDTH = 39;

  bit         upset_request = 0;
  bit         upset_in_copy;
  int         upset_address;
  bit [143:0] upset_word;
  bit         upset_enable_value;
  int         upsets_deposited = 0;

  // What the bank flops and the copy lines hold now, for the read-back
  bit [143:0] pattern_words[PATTERNS];
  bit         pattern_enables[PATTERNS];
  bit [COPY_MACRO_WIDTH-1:0] copy_lines[COPY_ROWS][COPY_COLUMNS];

`ifndef TAK_GLS
  // Generate indices must be constants, so every pattern has its own deposit process. Processes
  // woken by a named event made Verilator take many minutes over this design, so they wait for
  // the falling edge instead.
  for (genvar a = 0; a < PATTERNS; a++) begin : g_upset_pattern
    assign pattern_words[a] =
        dut.u_bank.g_bank[a / 512].u_slice.g_group[(a % 512) / 32].u_group.g_pattern[a % 32].u_pattern.word_reg;
    assign pattern_enables[a] =
        dut.u_bank.g_bank[a / 512].u_slice.g_group[(a % 512) / 32].u_group.g_pattern[a % 32].u_pattern.enable_reg;

    always @(negedge clk)
      if (upset_request && !upset_in_copy && upset_address == a) begin
        dut.u_bank.g_bank[a / 512].u_slice.g_group[(a % 512) / 32].u_group.g_pattern[a % 32].u_pattern.word_reg =
            upset_word;
        dut.u_bank.g_bank[a / 512].u_slice.g_group[(a % 512) / 32].u_group.g_pattern[a % 32].u_pattern.enable_reg =
            upset_enable_value;
      end
  end

  for (genvar row = 0; row < COPY_ROWS; row++) begin : g_upset_copy_row
    for (genvar column = 0; column < COPY_COLUMNS; column++) begin : g_upset_copy_column
      localparam int LSB = column * COPY_MACRO_WIDTH;
      localparam int WIDTH = LSB + COPY_MACRO_WIDTH > 144 ? 144 - LSB : COPY_MACRO_WIDTH;

      assign copy_lines[row][column] =
          dut.u_rw.u_pattern_ram.g_macros.g_row[row].g_col[column].g_ram_2048x39.u_macro.u_core.mem_reg[
              upset_address % COPY_LINES];

      always @(negedge clk)
        if (upset_request && upset_in_copy && upset_address / COPY_LINES == row)
          dut.u_rw.u_pattern_ram.g_macros.g_row[row].g_col[column].g_ram_2048x39.u_macro.u_core.mem_reg[
              upset_address % COPY_LINES] = COPY_MACRO_WIDTH'(upset_word[LSB+:WIDTH]);
    end
  end
`endif

  // Match flops held by force, at two neighbouring patterns of one group
  localparam int STUCK_BASE = NUM_BANKS > 1 ? 2600 : 200;
  localparam int STUCK_SLOTS = 2;

  bit stuck_request = 0;
  int stuck_slot;
  int stuck_context;
  int stuck_layer;
  int stuck_value;
  bit [7:0] stuck_match[STUCK_SLOTS][2];

`ifndef TAK_GLS
  for (genvar slot = 0; slot < STUCK_SLOTS; slot++) begin : g_stuck
    localparam int A = STUCK_BASE + slot;
    for (genvar layer = 0; layer < 8; layer++) begin : g_layer
      always @(negedge clk)
        if (stuck_request && stuck_slot == slot && stuck_layer == layer) begin
          if (stuck_context == 0) begin
            if (stuck_value == 0)
              force dut.u_bank.g_bank[A / 512].u_slice.g_group[(A % 512) / 32].u_group.g_pattern[A % 32].u_pattern.match0_reg[layer] = 1'b0;
            else if (stuck_value == 1)
              force dut.u_bank.g_bank[A / 512].u_slice.g_group[(A % 512) / 32].u_group.g_pattern[A % 32].u_pattern.match0_reg[layer] = 1'b1;
            else
              release dut.u_bank.g_bank[A / 512].u_slice.g_group[(A % 512) / 32].u_group.g_pattern[A % 32].u_pattern.match0_reg[layer];
          end else begin
            if (stuck_value == 0)
              force dut.u_bank.g_bank[A / 512].u_slice.g_group[(A % 512) / 32].u_group.g_pattern[A % 32].u_pattern.match1_reg[layer] = 1'b0;
            else if (stuck_value == 1)
              force dut.u_bank.g_bank[A / 512].u_slice.g_group[(A % 512) / 32].u_group.g_pattern[A % 32].u_pattern.match1_reg[layer] = 1'b1;
            else
              release dut.u_bank.g_bank[A / 512].u_slice.g_group[(A % 512) / 32].u_group.g_pattern[A % 32].u_pattern.match1_reg[layer];
          end
        end
    end

    assign stuck_match[slot][0] =
        dut.u_bank.g_bank[A / 512].u_slice.g_group[(A % 512) / 32].u_group.g_pattern[A % 32].u_pattern.match0_reg;
    assign stuck_match[slot][1] =
        dut.u_bank.g_bank[A / 512].u_slice.g_group[(A % 512) / 32].u_group.g_pattern[A % 32].u_pattern.match1_reg;
  end
`endif

  function automatic bit [143:0] copy_word_now(int address);
    bit [143:0] word = 0;
    for (int column = 0; column < COPY_COLUMNS; column++)
      for (int b = 0; b < COPY_MACRO_WIDTH && column * COPY_MACRO_WIDTH + b < 144; b++)
        word[column * COPY_MACRO_WIDTH + b] = copy_lines[address / COPY_LINES][column][b];
    return word;
  endfunction

  // A deposit lands at the falling edge, away from every write of the flops and the RAM, and is
  // read back after it to prove that the path reaches the flops
  task automatic upset_access(bit copy, int address, bit deposit, output bit [143:0] word, output bit enable);
`ifdef TAK_GLS
    int answers;
    if (!copy) $fatal(1, "TEST FAILED: bank upsets need the RTL hierarchy, not a netlist");
`endif
    if (address < 0 || address >= PATTERNS) $fatal(1, "TEST FAILED: upset at address %0d outside the bank", address);
    @(posedge clk);
    upset_in_copy = copy;
    upset_address = address;
    upset_request = deposit;
`ifdef TAK_GLS
    tak_gls_copy_ask(address, int'(deposit), upset_word);
`endif
    @(negedge clk);
    @(posedge clk);
    upset_request = 0;
`ifdef TAK_GLS
    // The macros of the copy answer through the module bound into them
    answers = tak_gls_copy_take(word);
    if (answers != COPY_COLUMNS)
      $fatal(1, "TEST FAILED: %0d of the %0d copy macros of address %0d answered, %0d copy macros found in the netlist",
             answers, COPY_COLUMNS, address, tak_gls_copy_macros());
    enable = 1'b0;
`else
    word = copy ? copy_word_now(address) : pattern_words[address];
    enable = copy ? 1'b0 : pattern_enables[address];
`endif
  endtask

    // A pattern of the bank with the given layer words and enable, in the block and in the model
  task automatic deposit_pattern_step(int address, bit [143:0] word, bit enable);
    bit [143:0] seen;
    bit seen_enable;
    upset_word = word;
    upset_enable_value = enable;
    upset_access(0, address, 1, seen, seen_enable);
    if (seen !== word || seen_enable !== enable)
      $fatal(1, "TEST FAILED: pattern %0d reads %036x enable %0d after the deposit of %036x enable %0d", address,
             seen, seen_enable, word, enable);
    tak_dpi_set_pattern(address, word, int'(enable));
    upsets_deposited++;
    if (verbose) $display("cycle %0d: pattern %0d set to %036x, enable %0d", cycle, address, word, enable);
  endtask

  task automatic deposit_copy_step(int address, bit [143:0] word);
    bit [143:0] seen;
    bit seen_enable;
    upset_word = word;
    upset_access(1, address, 1, seen, seen_enable);
    if (seen !== word)
      $fatal(1, "TEST FAILED: copy word %0d reads %036x after the deposit of %036x", address, seen, word);
    tak_dpi_set_copy(address, word);
    upsets_deposited++;
    if (verbose) $display("cycle %0d: copy word %0d set to %036x", cycle, address, word);
  endtask

  // Single-bit upsets of what the block holds now
  task automatic upset_pattern_bit(int address, int position);
    bit [143:0] word;
    bit enable;
    read_pattern_flops(address, word, enable);
    word[position] = ~word[position];
    deposit_pattern(address, word, enable);
  endtask

  task automatic upset_enable(int address);
    bit [143:0] word;
    bit enable;
    read_pattern_flops(address, word, enable);
    deposit_pattern(address, word, ~enable);
  endtask

  task automatic upset_copy_bit(int address, int position);
    bit [143:0] word;
    read_copy_word(address, word);
    word[position] = ~word[position];
    deposit_copy(address, word);
  endtask

  // A match flop of a pattern slot held at 0 or 1 in one context, or let go (value -1). The flop
  // keeps a held value after the release until the next header clears its context.
  task automatic stick_match(int slot, int held_context, int layer, int value);
`ifdef TAK_GLS
    $fatal(1, "TEST FAILED: stuck match flops need the RTL hierarchy, not a netlist");
`endif
    @(posedge clk);
    stuck_slot = slot;
    stuck_context = held_context;
    stuck_layer = layer;
    stuck_value = value;
    stuck_request = 1;
    @(negedge clk);
    @(posedge clk);
    stuck_request = 0;
    if (value >= 0 && stuck_match[slot][held_context][layer] !== 1'(value))
      $fatal(1, "TEST FAILED: match flop %0d of pattern %0d in context %0d reads %0d while held at %0d", layer,
             STUCK_BASE + slot, held_context, stuck_match[slot][held_context][layer], value);
    if (verbose)
      $display("cycle %0d: match flop %0d of pattern %0d in context %0d %0s", cycle, layer, STUCK_BASE + slot, held_context,
               value < 0 ? "let go" : $sformatf("held at %0d", value));
  endtask

  // Reload of the patterns as the tables hold them, which ends every upset at those addresses. The
  // last pattern write is still in the bank tree when s_load has taken the packet, and a start
  // is refused until STATUS[0] shows the datapath idle again.
  task automatic reload_step(int addresses[$]);
    load_beat_t beats[$];
    foreach (addresses[i]) tables.pack_patterns(beats, addresses[i], 1);
    load(beats);
    wait_status_idle();
  endtask
