// Load decoder testbench: packets of every target into the full, one-bank and formal builds at once,
// each table write and hole flag compared with the addresses the packet header gives
`timescale 1ns / 1ps
`include "tak_defs.vh"

module tb_tak_load;

  localparam BUILDS = 3;
  localparam int BANKS[BUILDS] = '{8, 1, 1};
  localparam int BANK_SIZE[BUILDS] = '{512, 512, 16};
  localparam MODULE_ENTRIES = 2048;
  localparam SECTOR_ENTRIES = 4096;
  localparam CONST_ENTRIES = 256;
  localparam CONST_BEATS = 24;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic allow = 1'b0;
  logic [`TAK_LOAD_W-1:0] s_load_tdata = '0;
  logic s_load_tvalid = 1'b0;
  logic s_load_tlast = 1'b0;
  logic [BUILDS-1:0] s_load_tready;
  logic [BUILDS-1:0] open;
  logic [BUILDS-1:0] flag_hole;
  logic [BUILDS-1:0] flag_format;
  logic [BUILDS-1:0] pat_wr_en;
  logic [`TAK_ROAD_W-1:0] pat_wr_addr[BUILDS];
  logic [`TAK_PATTERN_W-1:0] pat_wr_data[BUILDS];
  logic [BUILDS-1:0] mt_wr_en;
  logic [`TAK_MT_ADDR_W-1:0] mt_wr_addr[BUILDS];
  logic [`TAK_MT_W-1:0] mt_wr_data[BUILDS];
  logic [BUILDS-1:0] sec_wr_en;
  logic [`TAK_ROAD_W-1:0] sec_wr_addr[BUILDS];
  logic [`TAK_SECTOR_W-1:0] sec_wr_data[BUILDS];
  logic [BUILDS-1:0] cst_wr_en;
  logic [`TAK_SECTOR_W-1:0] cst_wr_addr[BUILDS];
  logic [`TAK_CSET_WORD_W-1:0] cst_wr_word[BUILDS];
  logic [`TAK_LOAD_W-1:0] cst_wr_data[BUILDS];

  always #1.389 clk = ~clk;

  for (genvar b = 0; b < BUILDS; b++) begin : g_build
    tak_load #(
        .NUM_BANKS    (BANKS[b]),
        .BANK_PATTERNS(BANK_SIZE[b])
    ) dut (
        .clk          (clk),
        .rst_n        (rst_n),
        .allow        (allow),
        .s_load_tdata (s_load_tdata),
        .s_load_tvalid(s_load_tvalid),
        .s_load_tready(s_load_tready[b]),
        .s_load_tlast (s_load_tlast),
        .open         (open[b]),
        .flag_hole    (flag_hole[b]),
        .flag_format  (flag_format[b]),
        .pat_wr_en    (pat_wr_en[b]),
        .pat_wr_addr  (pat_wr_addr[b]),
        .pat_wr_data  (pat_wr_data[b]),
        .mt_wr_en     (mt_wr_en[b]),
        .mt_wr_addr   (mt_wr_addr[b]),
        .mt_wr_data   (mt_wr_data[b]),
        .sec_wr_en    (sec_wr_en[b]),
        .sec_wr_addr  (sec_wr_addr[b]),
        .sec_wr_data  (sec_wr_data[b]),
        .cst_wr_en    (cst_wr_en[b]),
        .cst_wr_addr  (cst_wr_addr[b]),
        .cst_wr_word  (cst_wr_word[b]),
        .cst_wr_data  (cst_wr_data[b])
    );
  end

  typedef struct {
    int target;
    int address;
    int word;
    logic [`TAK_PATTERN_W-1:0] data;
  } write_t;

  write_t expected[BUILDS][$];
  write_t seen[BUILDS][$];
  int holes_expected[BUILDS];
  int holes_seen[BUILDS];
  int formats_seen[BUILDS];

  int errors = 0;
  int packets = 200;
  int allow_percent = 80;
  int valid_percent = 80;
  int max_cycles = 2000000;
  int cycle = 0;
  int wrapped_entries = 0;
  int hole_entries = 0;
  int written_entries = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // Table writes and flags of every build
  always @(posedge clk) begin
    if (rst_n) begin
      for (int b = 0; b < BUILDS; b++) begin
        if (pat_wr_en[b]) seen[b].push_back('{0, int'(pat_wr_addr[b]), 0, pat_wr_data[b]});
        if (mt_wr_en[b])
          seen[b].push_back('{1, int'(mt_wr_addr[b]), 0, `TAK_PATTERN_W'(mt_wr_data[b])});
        if (sec_wr_en[b])
          seen[b].push_back('{2, int'(sec_wr_addr[b]), 0, `TAK_PATTERN_W'(sec_wr_data[b])});
        if (cst_wr_en[b])
          seen[b].push_back('{3, int'(cst_wr_addr[b]), int'(cst_wr_word[b]),
                            `TAK_PATTERN_W'(cst_wr_data[b])});
        if (flag_hole[b]) holes_seen[b]++;
        if (flag_format[b]) formats_seen[b]++;
      end
    end
  end

  function automatic bit pattern_hole(int b, int address);
    return (address / 512) >= BANKS[b] || (address % 512) >= BANK_SIZE[b];
  endfunction

  function automatic int entry_beats(int target);
    return target == 0 ? 3 : (target == 3 ? CONST_BEATS : 1);
  endfunction

  function automatic logic [63:0] random_beat();
    return {$urandom(), $urandom()};
  endfunction

  // Header, entries and the writes each build must make, with the address taken modulo 2^16
  task automatic make_packet(int target, int start, int count, output logic [63:0] beats[$]);
    beats.delete();
    beats.push_back({16'($urandom()), 16'(count), 16'(start), 8'($urandom()), 8'(target)});
    for (int e = 0; e < count; e++) begin
      int address = (start + e) % 65536;
      logic [63:0] entry[$];
      logic [`TAK_PATTERN_W-1:0] pattern;
      for (int k = 0; k < entry_beats(target); k++) entry.push_back(random_beat());
      if (start + e > 65535) wrapped_entries++;
      if (target == 0) pattern = {entry[2][15:0], entry[1], entry[0]};
      for (int b = 0; b < BUILDS; b++) begin
        bit hole;
        case (target)
          0: hole = pattern_hole(b, address);
          1: hole = address >= MODULE_ENTRIES;
          2: hole = address >= SECTOR_ENTRIES;
          default: hole = address >= CONST_ENTRIES;
        endcase
        if (hole) begin
          holes_expected[b]++;
          if (b == 0) hole_entries++;
          continue;
        end
        if (b == 0) written_entries++;
        case (target)
          0: expected[b].push_back('{0, address, 0, pattern});
          1: expected[b].push_back('{1, address, 0, `TAK_PATTERN_W'(entry[0][`TAK_MT_W-1:0])});
          2: expected[b].push_back('{2, address, 0, `TAK_PATTERN_W'(entry[0][`TAK_SECTOR_W-1:0])});
          default:
          for (int k = 0; k < CONST_BEATS; k++)
          expected[b].push_back('{3, address, k, `TAK_PATTERN_W'(entry[k])});
        endcase
      end
      foreach (entry[k]) beats.push_back(entry[k]);
    end
  endtask

  // Beats change at the falling edge, where a beat offered at the edge before has been taken when
  // tready was high
  task automatic send(logic [63:0] beats[$]);
    int index = 0;
    bit offered = 0;
    forever begin
      @(negedge clk);
      if (offered && s_load_tready[0]) begin
        index++;
        offered = 0;
      end
      allow = $urandom_range(99) < allow_percent;
      if (index == beats.size()) begin
        s_load_tvalid = 1'b0;
        s_load_tlast  = 1'b0;
        break;
      end
      if (!offered) offered = $urandom_range(99) < valid_percent;
      s_load_tvalid = offered;
      s_load_tdata  = beats[index];
      s_load_tlast  = index == beats.size() - 1;
    end
  endtask

  task automatic check_packet(string name);
    repeat (3) @(negedge clk);
    for (int b = 0; b < BUILDS; b++) begin
      int mismatches = 0;
      if (seen[b].size() != expected[b].size()) begin
        errors++;
        $display("ERROR: %s, build %0d: %0d table writes, expected %0d", name, b, seen[b].size(),
                 expected[b].size());
      end
      foreach (expected[b][i]) begin
        if (i >= seen[b].size()) break;
        if (seen[b][i].target != expected[b][i].target || seen[b][i].address != expected[b][i].address ||
            seen[b][i].word != expected[b][i].word || seen[b][i].data != expected[b][i].data) begin
          if (mismatches++ == 0) begin
            errors++;
            $display(
                "ERROR: %s, build %0d: write %0d to target %0d address %04x word %0d, expected target %0d address %04x word %0d%0s",
                name, b, i, seen[b][i].target, seen[b][i].address, seen[b][i].word,
                expected[b][i].target, expected[b][i].address, expected[b][i].word,
                seen[b][i].data != expected[b][i].data ? " with other data" : "");
          end
        end
      end
      if (holes_seen[b] != holes_expected[b] || formats_seen[b] != 0 || open[b]) begin
        errors++;
        $display("ERROR: %s, build %0d: %0d hole flags, expected %0d, %0d format flags, open %0d",
                 name, b, holes_seen[b], holes_expected[b], formats_seen[b], open[b]);
      end
      expected[b].delete();
      seen[b].delete();
      holes_expected[b] = 0;
      holes_seen[b] = 0;
      formats_seen[b] = 0;
    end
  endtask

  task automatic load(int target, int start, int count, string name);
    logic [63:0] beats[$];
    make_packet(target, start, count, beats);
    send(beats);
    check_packet($sformatf("%s (target %0d, start %04x, count %0d)", name, target, start, count));
  endtask

  function automatic int pick_start(int target, int count);
    int limit;
    int pick = $urandom_range(3);
    case (target)
      0: limit = 512 * $urandom_range(1, 8);
      1: limit = MODULE_ENTRIES;
      2: limit = SECTOR_ENTRIES;
      default: limit = CONST_ENTRIES;
    endcase
    case (pick)
      0: return 65536 - $urandom_range(1, count);
      1: return limit - $urandom_range(0, count);
      2: return $urandom_range(0, limit - 1);
      default: return $urandom_range(0, 65535);
    endcase
  endfunction

  initial begin
    if (!$value$plusargs("packets=%d", packets)) packets = 200;
    if (!$value$plusargs("allow=%d", allow_percent)) allow_percent = 80;
    if (!$value$plusargs("valid=%d", valid_percent)) valid_percent = 80;

    // One edge of reset from random state
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;

    // Last address of every table, then address 0
    for (int target = 0; target < 4; target++) load(target, 16'hFFFF, 2, "wrap to 0");
    load(0, 16'hFFFE, 4, "pattern wrap");

    for (int p = 0; p < packets; p++) begin
      int target = $urandom_range(3);
      int count = target == 3 ? $urandom_range(1, 2) : $urandom_range(1, 6);
      load(target, pick_start(target, count), count, $sformatf("packet %0d", p));
    end

    $display("%0d entries written, %0d in holes, %0d after the address wrapped", written_entries,
             hole_entries, wrapped_entries);
    if (errors == 0 && wrapped_entries > 0 && hole_entries > 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
