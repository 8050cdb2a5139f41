// Fitter testbench: CH and CC driven directly, every FD item compared with the C model
`include "tak_defs.vh"

module tb_tak_fit;

  import "DPI-C" function void tak_dpi_fit(
    input bit [1535:0] cset,
    input bit [127:0] coords,
    input int layers,
    input int majority,
    input int missing,
    output bit [255:0] track_fields
  );
  import "DPI-C" function string tb_fit_build_dir();

  localparam int TOY_SETS = 64;
  localparam int TOY_TRACKS = 32;
  localparam int SECTORS = 256;
  localparam int CREDITS = 64;
  localparam int TIE_FIRST = 64;
  localparam int TIE_LAST = 127;

  // Clock and reset
  logic   clk;
  logic   rst_n;
  logic   dp_flush_next;
  logic   dp_flush;
  longint cycle;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // DUT ports
  logic ch_valid;
  logic ch_ready;
  logic ch_first;
  logic ch_last;
  logic [38:0] ch_road;
  logic [7:0] ch_hit_valid;
  logic [151:0] ch_hit;
  logic cc_valid;
  logic cc_ready;
  logic [1:0] cc_kind;
  logic [210:0] cc_data;
  logic cst_wr_en;
  logic [7:0] cst_wr_addr;
  logic [4:0] cst_wr_word;
  logic [63:0] cst_wr_data;
  logic [1:0] fd_valid;
  logic [1:0] fd_ready;
  logic [3:0] fd_kind;
  logic [511:0] fd_data;
  logic idle;

  tak_fit dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .dp_flush_next(dp_flush_next),
      .idle         (idle),
      .ch_valid     (ch_valid),
      .ch_ready     (ch_ready),
      .ch_first     (ch_first),
      .ch_last      (ch_last),
      .ch_road      (ch_road),
      .ch_hit_valid (ch_hit_valid),
      .ch_hit       (ch_hit),
      .cc_valid     (cc_valid),
      .cc_ready     (cc_ready),
      .cc_kind      (cc_kind),
      .cc_data      (cc_data),
      .cst_wr_en    (cst_wr_en),
      .cst_wr_addr  (cst_wr_addr),
      .cst_wr_word  (cst_wr_word),
      .cst_wr_data  (cst_wr_data),
      .fd_valid     (fd_valid),
      .fd_ready     (fd_ready),
      .fd_kind      (fd_kind),
      .fd_data      (fd_data)
  );

  // Run options
  int seed;
  int target_combs;
  int toy_pct;
  int full_scale_pct;
  int bp_pct;
  int single_pct;
  int gap_pct;
  int lone_pct;
  int rate_case;
  int flush_every;
  int reset_every;
  int reload_at;
  int ties_pct;
  string run_name;

  // Stimulus and expectations
  typedef struct {
    logic first;
    logic last;
    logic [38:0] road;
    logic [7:0] hit_valid;
    logic [151:0] hit;
  } ch_beat_t;

  typedef struct {
    logic [1:0]   kind;
    logic [210:0] data;
  } cc_beat_t;

  typedef struct {
    logic [1:0] kind;
    logic [255:0] data;
    int sector;
    int toy_set;
    int layers;
    int majority;
    int missing;
    int full_scale;
    logic [127:0] coords;
  } expect_t;

  ch_beat_t ch_q[$];
  cc_beat_t cc_q[$];
  expect_t exp_q[$];

  bit [1535:0] cset_mem[SECTORS];
  int sector_toy_set[SECTORS];
  int toy_x[TOY_SETS][TOY_TRACKS][8];

  int errors;
  longint combs_sent;
  longint combs_checked;
  longint items_checked;
  longint majority_checked;
  longint saturated_checked;
  longint lone_beats;
  longint roads_sent;
  longint events_sent;
  longint flushes;
  longint resets;
  longint ties_seen;
  longint even_ties_seen;
  int tag_next;
  longint road_hits_seen[17];
  bit generating;
  bit event_sat;
  int dump_fd;

  // Throughput figures
  longint first_comb_cycle;
  longint last_comb_cycle;
  longint cc_valid_cycles;
  longint cc_data_cycles;
  longint combs_entered;
  longint fd_stall_cycles;

  function automatic int urange(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic int sign_extend(logic [31:0] value, int width);
    logic [31:0] sign = 32'd1 << (width - 1);
    logic [31:0] mask = (32'd1 << width) - 1;
    return int'(((value & mask) ^ sign) - sign);
  endfunction

  function automatic int popcount8(int value);
    int count = 0;
    for (int i = 0; i < 8; i++) count += (value >> i) & 1;
    return count;
  endfunction

  // Constant sets
  function automatic bit [1535:0] random_cset(bit tame);
    bit [1535:0] set = '0;
    for (int r = 0; r < 8; r++) begin
      for (int l = 0; l < 8; l++) begin
        set[18*(8*r+l)+:18] = tame ? 18'($signed(urange(-4096, 4096))) : 18'($urandom);
      end
      set[1152+5*r+:5]   = tame ? 5'(urange(8, 20)) : 5'($urandom);
      set[1192+18*r+:18] = tame ? 18'($signed(urange(-20000, 20000))) : 18'($urandom);
    end
    for (int l = 0; l < 8; l++) begin
      set[1336+18*l+:18] = tame ? 18'(urange(1 << 17, (1 << 18) - 1)) : 18'($urandom);
      set[1480+6*l+:6]   = tame ? 6'(urange(20, 40)) : 6'($urandom);
    end
    return set;
  endfunction

  // Small constants and parameter exponents of 1 to 3, so that about one parameter in four of
  // a full fit lands exactly halfway between two values and is rounded to even unsaturated
  function automatic bit [1535:0] tie_cset();
    bit [1535:0] set = random_cset(1'b1);
    for (int r = 0; r < 8; r++) begin
      for (int l = 0; l < 8; l++) set[18*(8*r+l)+:18] = 18'($signed(urange(-48, 48)));
      if (r >= 3) set[1152+5*r+:5] = 5'(urange(1, 3));
      set[1192+18*r+:18] = 18'($signed(urange(-2000, 2000)));
    end
    return set;
  endfunction

  // Full fits of the tie sets whose parameter sum A has its rounding bit set and none below
  function automatic void count_ties(int sector, logic [127:0] coords);
    for (int k = 0; k < 5; k++) begin
      longint sum = 0;
      int exponent = int'(cset_mem[sector][1152+5*(3+k)+:5]);
      longint half = longint'(1) << (exponent - 1);
      for (int l = 0; l < 8; l++) begin
        sum += longint'($signed(cset_mem[sector][18*(8*(3+k)+l)+:18]))
             * longint'($signed(coords[16*l+:16]));
      end
      if ((sum & ((half << 1) - 1)) == half) begin
        ties_seen++;
        if (((sum >> exponent) & 1) == 0) even_ties_seen++;
      end
    end
  endfunction

  task automatic read_toy_files();
    int fd;
    string line;
    int set_index = 0;
    int counts[TOY_SETS];
    fd = $fopen("dv/tests/cases/toy_constants.txt", "r");
    if (fd == 0) $fatal(1, "cannot open dv/tests/cases/toy_constants.txt");
    while (!$feof(
        fd
    ) && set_index < TOY_SETS) begin
      bit [63:0] w[24];
      int n;
      if ($fgets(line, fd) == 0) break;
      if (line.len() < 2 || line[0] == "#") continue;
      n = $sscanf(
          line,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
          w[0],
          w[1],
          w[2],
          w[3],
          w[4],
          w[5],
          w[6],
          w[7],
          w[8],
          w[9],
          w[10],
          w[11],
          w[12],
          w[13],
          w[14],
          w[15],
          w[16],
          w[17],
          w[18],
          w[19],
          w[20],
          w[21],
          w[22],
          w[23]
      );
      if (n != 24) $fatal(1, "bad constant line: %s", line);
      for (int i = 0; i < 24; i++) cset_mem[set_index][64*i+:64] = w[i];
      sector_toy_set[set_index] = set_index;
      set_index++;
    end
    $fclose(fd);
    if (set_index != TOY_SETS)
      $fatal(1, "expected %0d toy constant sets, read %0d", TOY_SETS, set_index);

    foreach (counts[i]) counts[i] = 0;
    fd = $fopen("dv/tests/cases/fit_tracks.txt", "r");
    if (fd == 0) $fatal(1, "cannot open dv/tests/cases/fit_tracks.txt");
    while (!$feof(
        fd
    )) begin
      int s;
      int x [8];
      if ($fgets(line, fd) == 0) break;
      if (line.len() < 2 || line[0] == "#") continue;
      if ($sscanf(
              line, "%d %d %d %d %d %d %d %d %d", s, x[0], x[1], x[2], x[3], x[4], x[5], x[6], x[7]
          ) != 9)
        $fatal(1, "bad track line: %s", line);
      if (s < TOY_SETS && counts[s] < TOY_TRACKS) begin
        for (int l = 0; l < 8; l++) toy_x[s][counts[s]][l] = x[l];
        counts[s]++;
      end
    end
    $fclose(fd);
    foreach (counts[i])
      if (counts[i] != TOY_TRACKS) $fatal(1, "toy sector %0d has %0d tracks", i, counts[i]);
  endtask

  // Roads and combinations
  function automatic int clip16(int value);
    if (value > 32767) return 32767;
    if (value < -32768) return -32768;
    return value;
  endfunction

  task automatic gen_road();
    int sector;
    int toy_set;
    int track;
    int kind;
    int layers;
    int majority;
    int missing;
    int count[8];
    int total;
    int target;
    int coord[8][8];
    int hidx[8][8];
    int position[8][8];
    int perm[16];
    int beats;
    int combs_total;
    int combs;
    int full_scale;
    logic [38:0] road;
    int base[8];

    // sector and constants
    if (int'($urandom % 100) < toy_pct) begin
      sector  = urange(0, TOY_SETS - 1);
      toy_set = sector;
      track   = urange(0, TOY_TRACKS - 1);
      for (int l = 0; l < 8; l++) base[l] = toy_x[sector][track][l];
    end else if (ties_pct > 0 && int'($urandom % 100) < ties_pct) begin
      sector  = urange(TIE_FIRST, TIE_LAST);
      toy_set = -1;
      for (int l = 0; l < 8; l++) base[l] = urange(-500, 500);
    end else begin
      sector  = urange(TOY_SETS, SECTORS - 1);
      toy_set = -1;
      for (int l = 0; l < 8; l++)
      base[l] = (sector < 160) ? urange(-3000, 3000) : urange(-32768, 32767);
    end
    full_scale = int'($urandom % 100) < full_scale_pct;

    // hit layers: full or majority in eight or six layers, or a sparse set
    kind = urange(0, 99);
    majority = 0;
    missing = 0;
    if (rate_case != 0) kind = kind % 80;
    if (kind < 45) begin
      layers = 8'hff;
    end else if (kind < 80) begin
      majority = 1;
      missing  = urange(0, 7);
      layers   = 8'hff & ~(1 << missing);
    end else if (kind < 88) begin
      layers = 8'h3f;
    end else if (kind < 94) begin
      majority = 1;
      missing  = urange(0, 5);
      layers   = 8'h3f & ~(1 << missing);
    end else if ($urandom % 4 == 0) begin
      layers = 1 << urange(0, 7);
    end else begin
      layers = urange(1, 255);
    end

    // hits per layer
    total = popcount8(layers);
    for (int l = 0; l < 8; l++) count[l] = (layers >> l) & 1;
    if (rate_case != 0) target = (total + 3 > 16) ? 16 : total + 3;
    else if (kind >= 94 && $urandom % 2 == 0) target = total;
    else target = urange(total, 16);
    if (target > 8 * total) target = 8 * total;
    while (total < target) begin
      int l = urange(0, 7);
      if (((layers >> l) & 1) && count[l] < 8) begin
        count[l]++;
        total++;
      end
    end

    // coordinates and hit indices
    for (int l = 0; l < 8; l++) begin
      for (int i = 0; i < count[l]; i++) begin
        coord[l][i] = (i == 0) ? base[l] : clip16(base[l] + urange(-60, 60));
        if (toy_set < 0 && sector >= 160) coord[l][i] = urange(-32768, 32767);
        if (full_scale && ($urandom % 3 == 0)) coord[l][i] = ($urandom % 2) ? 32767 : -32768;
        hidx[l][i] = urange(0, 255);
      end
    end

    // store positions: a random permutation of the road's hits
    for (int i = 0; i < total; i++) perm[i] = i;
    for (int i = total - 1; i > 0; i--) begin
      int j = urange(0, i);
      int t = perm[i];
      perm[i] = perm[j];
      perm[j] = t;
    end
    begin
      int n = 0;
      for (int l = 0; l < 8; l++) begin
        for (int i = 0; i < count[l]; i++) begin
          position[l][i] = perm[n];
          n++;
        end
      end
    end

    // CH beats
    road = '0;
    road[11:0] = 12'($urandom);
    road[19:12] = 8'(sector);
    road[27:20] = 8'(layers);
    road[28] = 1'(majority);
    road[31:29] = 3'(missing);
    road[32] = ($urandom % 10) == 0;
    road[33] = ($urandom % 10) == 0;
    road[38:34] = 5'(total);
    beats = (total + 7) / 8;
    for (int b = 0; b < beats; b++) begin
      ch_beat_t beat;
      beat.first = (b == 0);
      beat.last = (b == beats - 1);
      beat.road = road;
      beat.hit_valid = '0;
      beat.hit = '0;
      for (int l = 0; l < 8; l++) begin
        for (int i = 0; i < count[l]; i++) begin
          if (position[l][i] / 8 == b) begin
            int k = position[l][i] % 8;
            beat.hit_valid[k]  = 1'b1;
            beat.hit[19*k+:19] = {3'(l), 16'(coord[l][i])};
          end
        end
      end
      ch_q.push_back(beat);
    end

    // combinations: odometer with the lowest layer slowest, cut by a cap
    combs_total = 1;
    for (int l = 0; l < 8; l++) if ((layers >> l) & 1) combs_total *= count[l];
    combs = combs_total;
    if (rate_case != 0) combs = (combs_total < 4) ? combs_total : 4;
    else if ($urandom % 2) combs = urange(1, combs_total);

    begin
      int c = 0;
      while (c < combs) begin
        cc_beat_t beat;
        int in_beat;
        in_beat = (c + 1 < combs && int'($urandom % 100) >= lone_pct) ? 2 : 1;
        if (in_beat == 1 && c + 1 < combs) lone_beats++;
        beat.kind = `TAK_K_DATA;
        beat.data = '0;
        beat.data[0] = 1'b1;
        beat.data[1] = (in_beat == 2);
        beat.data[2] = (c + in_beat == combs);
        for (int slot = 0; slot < in_beat; slot++) begin
          int digit[8];
          int rest = c + slot;
          expect_t e;
          bit [255:0] fields;
          for (int l = 7; l >= 0; l--) begin
            digit[l] = 0;
            if ((layers >> l) & 1) begin
              digit[l] = rest % count[l];
              rest = rest / count[l];
            end
          end
          e.kind   = `TAK_K_DATA;
          e.coords = '0;
          e.data   = '0;
          for (int l = 0; l < 8; l++) begin
            if ((layers >> l) & 1) begin
              beat.data[3+104*slot+13*l+:13] = {
                8'(hidx[l][digit[l]]), 4'(position[l][digit[l]]), 1'b1
              };
              e.coords[16*l+:16] = 16'(coord[l][digit[l]]);
              e.data[`TAK_TK_HIDX_LSB+8*l+:8] = 8'(hidx[l][digit[l]]);
            end
          end
          tak_dpi_fit(cset_mem[sector], e.coords, layers, majority, missing, fields);
          if (ties_pct > 0 && sector >= TIE_FIRST && sector <= TIE_LAST && majority == 0)
            count_ties(sector, e.coords);
          e.data = e.data | fields;
          e.data[`TAK_TK_ROAD] = road[11:0];
          e.data[`TAK_TK_SECTOR] = 8'(sector);
          e.data[`TAK_TK_BITMAP] = 8'(layers);
          e.data[`TAK_TK_MISSING] = majority ? 3'(missing) : 3'd0;
          e.data[`TAK_TK_MAJORITY] = 1'(majority);
          e.data[`TAK_TK_TAG] = 8'(tag_next);
          e.data[`TAK_TK_ROAD_HITS] = road[32];
          e.data[`TAK_TK_COMB_CAP] = road[33];
          if (|fields[240:234]) event_sat = 1'b1;
          e.sector = sector;
          e.toy_set = toy_set;
          e.layers = layers;
          e.majority = majority;
          e.missing = missing;
          e.full_scale = full_scale;
          exp_q.push_back(e);
        end
        cc_q.push_back(beat);
        c += in_beat;
      end
    end
    combs_sent += combs;
    roads_sent++;
    road_hits_seen[total]++;
  endtask

  task automatic gen_event();
    cc_beat_t beat;
    expect_t e;
    int roads;
    logic [143:0] info;

    e = '{default: 0};
    info = '0;
    info[63:0] = {$urandom, $urandom};
    info[7:0] = 8'(tag_next);
    beat.kind = `TAK_K_HDR;
    beat.data = '0;
    beat.data[143:0] = info;
    cc_q.push_back(beat);
    e.kind = `TAK_K_HDR;
    e.data = {112'd0, info};
    exp_q.push_back(e);

    event_sat = 1'b0;
    roads = (rate_case != 0) ? 16 : urange(0, 6);
    for (int r = 0; r < roads; r++) gen_road();

    info = {$urandom, $urandom, $urandom, $urandom, $urandom};
    beat.kind = `TAK_K_TRL;
    beat.data = '0;
    beat.data[143:0] = info;
    cc_q.push_back(beat);
    e = '{default: 0};
    e.kind = `TAK_K_TRL;
    e.data = {112'd0, info};
    e.data[`TAK_F_FIT_SAT] = info[`TAK_F_FIT_SAT] | event_sat;
    exp_q.push_back(e);
    tag_next = (tag_next + 1) % 256;
    events_sent++;
  endtask

  // Stimulus generation, a few events ahead
  always @(posedge clk) begin
    if (generating) begin
      while (cc_q.size() < 48 && combs_sent < target_combs) gen_event();
    end
  end

  // CH driver
  always @(posedge clk) begin
    if (!rst_n || dp_flush) begin
      ch_valid <= 1'b0;
    end else if (!ch_valid || ch_ready) begin
      if (ch_q.size() > 0 && int'($urandom % 100) >= gap_pct) begin
        ch_beat_t beat;
        beat = ch_q.pop_front();
        ch_valid     <= 1'b1;
        ch_first     <= beat.first;
        ch_last      <= beat.last;
        ch_road      <= beat.road;
        ch_hit_valid <= beat.hit_valid;
        ch_hit       <= beat.hit;
      end else begin
        ch_valid     <= 1'b0;
        ch_first     <= 1'($urandom);
        ch_last      <= 1'($urandom);
        ch_road      <= {$urandom, $urandom};
        ch_hit_valid <= 8'($urandom);
      end
    end
  end

  // CC driver
  always @(posedge clk) begin
    if (!rst_n || dp_flush) begin
      cc_valid <= 1'b0;
    end else begin
      if (cc_valid && cc_ready) begin
        if (cc_kind == `TAK_K_DATA) begin
          combs_entered += 1 + int'(cc_data[1]);
          if (first_comb_cycle < 0) first_comb_cycle = cycle;
        end
      end
      if (cc_valid) cc_valid_cycles++;
      if (cc_valid && cc_kind == `TAK_K_DATA) cc_data_cycles++;
      if (!cc_valid || cc_ready) begin
        if (cc_q.size() > 0 && int'($urandom % 100) >= gap_pct) begin
          cc_beat_t beat;
          beat = cc_q.pop_front();
          cc_valid <= 1'b1;
          cc_kind  <= beat.kind;
          cc_data  <= beat.data;
        end else begin
          cc_valid <= 1'b0;
          cc_kind  <= 2'($urandom);
          cc_data  <= {7{$urandom}};
        end
      end
    end
  end

  // FD monitor and dedup-side backpressure
  task automatic check_item(logic [1:0] kind, logic [255:0] data);
    expect_t e;
    if (exp_q.size() == 0) begin
      $display("ERROR: ", "cycle %0d: unexpected FD item kind %0d data %h", cycle, kind, data);
      errors++;
      return;
    end
    e = exp_q.pop_front();
    items_checked++;
    if (kind !== e.kind || data !== e.data) begin
      errors++;
      if (errors <= 10) begin
        $display(
            "ERROR: ",
            "cycle %0d: FD item %0d mismatch\n  kind %0d expected %0d\n  seen     %h\n  expected %h\n  differs  %h",
            cycle, items_checked, kind, e.kind, data, e.data, data ^ e.data);
        if (e.kind == `TAK_K_DATA)
          $display(
              "  sector %0d layers %h majority %0d missing %0d coords %h",
              e.sector,
              e.layers,
              e.majority,
              e.missing,
              e.coords
          );
        if (e.kind == `TAK_K_DATA) $display("  constants %h", cset_mem[e.sector]);
      end
    end
    if (e.kind == `TAK_K_DATA) begin
      combs_checked++;
      last_comb_cycle = cycle;
      if (e.majority != 0) majority_checked++;
      if (|e.data[240:234]) saturated_checked++;
      if (dump_fd != 0) begin
        $fwrite(dump_fd, "%0d %0d %0d %0d %0d %0d", e.toy_set, e.sector, e.layers, e.majority,
                e.missing, e.full_scale);
        for (int l = 0; l < 8; l++)
        $fwrite(dump_fd, " %0d", sign_extend(32'(e.coords[16*l+:16]), 16));
        for (int k = 0; k < 5; k++)
        $fwrite(dump_fd, " %0d", sign_extend(32'(data[20+18*k+:18]), 18));
        $fwrite(dump_fd, " %0d %0d %0d %0d %0d\n", int'(data[133:110]), sign_extend(
                32'(data[221:206]), 16), int'(data[238:234]), int'(data[239]), int'(data[240]));
      end
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      fd_ready <= 2'b00;
    end else begin
      if (!dp_flush) begin
        if (fd_valid[0] && fd_ready[0]) check_item(fd_kind[1:0], fd_data[255:0]);
        if (fd_valid[1] && fd_ready[1] && fd_ready[0]) check_item(fd_kind[3:2], fd_data[511:256]);
        if (fd_valid[0] && !fd_ready[0]) fd_stall_cycles++;
      end
      if (int'($urandom % 100) < bp_pct) fd_ready <= 2'b00;
      else if (int'($urandom % 100) < single_pct) fd_ready <= 2'b01;
      else fd_ready <= 2'b11;
    end
  end

  // Cycle count and watchdog
  longint budget;
  longint last_progress;
  longint last_items;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (items_checked != last_items) begin
      last_items <= items_checked;
      last_progress <= cycle;
    end
    if (cycle > budget) $fatal(1, "watchdog: cycle budget %0d exceeded", budget);
    if (generating && exp_q.size() > 0 && cycle - last_progress > 20000)
      $fatal(1, "watchdog: no FD item for 20000 cycles, %0d expected items pending", exp_q.size());
  end

  // Constant load through the write port. The caller drops cst_wr_en after the last
  // sector: clearing it here as well as setting it again in the same time step loses the
  // next sector's first word in Verilator.
  task automatic load_sector(int sector);
    for (int w = 0; w < 24; w++) begin
      cst_wr_en   <= 1'b1;
      cst_wr_addr <= 8'(sector);
      cst_wr_word <= 5'(w);
      cst_wr_data <= cset_mem[sector][64*w+:64];
      @(posedge clk);
    end
  endtask

  task automatic wait_idle();
    int waited = 0;
    while (!(idle && ch_q.size() == 0 && cc_q.size() == 0 && !ch_valid && !cc_valid
             && exp_q.size() == 0)) begin
      @(posedge clk);
      waited++;
      if (waited > 200000)
        $fatal(1, "watchdog: not idle within 200000 cycles, %0d expected items pending",
               exp_q.size());
    end
  endtask

  // The fitter's flush, one cycle after its input
  always @(posedge clk) dp_flush <= rst_n && dp_flush_next;

  // Drop everything in flight, as comb and dedup do on a flush or reset
  task automatic abort_traffic(bit use_reset);
    @(posedge clk);
    if (use_reset) rst_n <= 1'b0;
    else dp_flush_next <= 1'b1;
    @(posedge clk);
    dp_flush_next <= 1'b0;
    if (!use_reset) @(posedge clk);
    ch_q.delete();
    cc_q.delete();
    exp_q.delete();
    rst_n <= 1'b1;
    if (use_reset) resets++;
    else flushes++;
    @(posedge clk);
    if (!idle) begin
      $display("ERROR: ", "cycle %0d: fitter not idle after %s", cycle,
               use_reset ? "reset" : "flush");
      errors++;
    end
  endtask

  initial begin
    string dir;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("combs=%d", target_combs)) target_combs = 20000;
    if (!$value$plusargs("toy=%d", toy_pct)) toy_pct = 50;
    if (!$value$plusargs("fullscale=%d", full_scale_pct)) full_scale_pct = 0;
    if (!$value$plusargs("bp=%d", bp_pct)) bp_pct = 0;
    if (!$value$plusargs("single=%d", single_pct)) single_pct = 25;
    if (!$value$plusargs("gap=%d", gap_pct)) gap_pct = 0;
    if (!$value$plusargs("lone=%d", lone_pct)) lone_pct = 10;
    if (!$value$plusargs("rate=%d", rate_case)) rate_case = 0;
    if (!$value$plusargs("flush=%d", flush_every)) flush_every = 0;
    if (!$value$plusargs("reset=%d", reset_every)) reset_every = 0;
    if (!$value$plusargs("reload=%d", reload_at)) reload_at = 0;
    if (!$value$plusargs("ties=%d", ties_pct)) ties_pct = 0;
    if (!$value$plusargs("name=%s", run_name)) run_name = "run";
    void'($urandom(seed));

    errors = 0;
    combs_sent = 0;
    combs_checked = 0;
    items_checked = 0;
    majority_checked = 0;
    saturated_checked = 0;
    lone_beats = 0;
    roads_sent = 0;
    events_sent = 0;
    flushes = 0;
    resets = 0;
    ties_seen = 0;
    even_ties_seen = 0;
    tag_next = urange(0, 255);
    foreach (road_hits_seen[n]) road_hits_seen[n] = 0;
    generating = 1'b0;
    first_comb_cycle = -1;
    last_comb_cycle = 0;
    cc_valid_cycles = 0;
    cc_data_cycles = 0;
    combs_entered = 0;
    fd_stall_cycles = 0;
    cycle = 0;
    last_progress = 0;
    last_items = 0;
    budget = 64'(target_combs) * 40 + 200000;

    // Results go to the run's own folder, so that a mutant's runs never write the product's
    if (!$value$plusargs("results=%s", dir)) dir = {tb_fit_build_dir(), "/tak_fit"};
    dump_fd = $fopen({dir, "/fit_", run_name, ".txt"}, "w");
    if (dump_fd == 0) $fatal(1, "cannot open the result file in %s", dir);

    // constants: toy sets in sectors 0..63, tame random sets up to 159, full random above
    for (int s = 0; s < SECTORS; s++) sector_toy_set[s] = -1;
    read_toy_files();
    for (int s = TOY_SETS; s < SECTORS; s++) cset_mem[s] = random_cset(s < 160);
    if (ties_pct > 0) for (int s = TIE_FIRST; s <= TIE_LAST; s++) cset_mem[s] = tie_cset();

    rst_n = 1'b0;
    dp_flush_next = 1'b0;
    cst_wr_en = 1'b0;
    cst_wr_addr = '0;
    cst_wr_word = '0;
    cst_wr_data = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    for (int s = 0; s < SECTORS; s++) load_sector(s);
    cst_wr_en <= 1'b0;

    generating = 1'b1;
    while (combs_sent < target_combs || exp_q.size() > 0) begin
      @(posedge clk);

      // reload part of the random sets while idle
      if (reload_at > 0 && combs_sent >= reload_at) begin
        reload_at  = 0;
        generating = 1'b0;
        wait_idle();
        for (int i = 0; i < 16; i++) begin
          int s = urange(TOY_SETS, SECTORS - 1);
          cset_mem[s] = random_cset(s < 160);
          load_sector(s);
        end
        cst_wr_en <= 1'b0;
        generating = 1'b1;
      end

      // flush or reset in mid-traffic
      if (flush_every > 0 && combs_sent > 0 && ($urandom % flush_every) == 0 && exp_q.size() > 20) begin
        abort_traffic(1'b0);
      end
      if (reset_every > 0 && combs_sent > 0 && ($urandom % reset_every) == 0 && exp_q.size() > 20) begin
        abort_traffic(1'b1);
      end
    end

    generating = 1'b0;
    repeat (10) @(posedge clk);
    if (!idle) begin
      $display("ERROR: ", "fitter not idle at the end");
      errors++;
    end
    if (dut.credit_reg != 7'(CREDITS)) begin
      $display("ERROR: ", "credits %0d at the end, expected %0d", dut.credit_reg, CREDITS);
      errors++;
    end
    $fclose(dump_fd);

    $display(
        "events %0d, roads %0d, combinations sent %0d, checked %0d (majority %0d, saturated %0d), lone beats %0d",
        events_sent, roads_sent, combs_sent, combs_checked, majority_checked, saturated_checked,
        lone_beats);
    $display("flushes %0d, resets %0d, FD stall cycles %0d", flushes, resets, fd_stall_cycles);
    if (ties_pct > 0) begin
      $display("parameters halfway between two values %0d, of them rounded down to even %0d",
               ties_seen, even_ties_seen);
      if (even_ties_seen < 100) begin
        $display("ERROR: ", "fewer than 100 parameters rounded down to even");
        errors++;
      end
    end
    $write("roads by hit count:");
    for (int n = 1; n <= 16; n++) $write(" %0d:%0d", n, road_hits_seen[n]);
    $write("\n");
    if (last_comb_cycle > first_comb_cycle && first_comb_cycle >= 0)
      $display(
          "throughput: %0.3f combinations per cycle over %0d cycles, %0.3f per cycle with CC valid, %0.3f per cycle with a combination beat valid",
          real'(combs_checked) / real'(last_comb_cycle - first_comb_cycle + 1),
          last_comb_cycle - first_comb_cycle + 1,
          real'(combs_entered) / real'(cc_valid_cycles),
          real'(combs_entered) / real'(cc_data_cycles)
      );
    if (errors == 0 && combs_checked > 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
