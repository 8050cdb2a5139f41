// Tables, stimulus and scoreboard of the tak_top testbench
`include "tak_defs.vh"

package tak_tb_pkg;

  // Reference model
  import "DPI-C" function void tak_model_init(input int num_banks, input int bank_patterns);
  import "DPI-C" function void tak_model_load_beat(input longint unsigned data, input int last);
  import "DPI-C" function void tak_model_reg_write(input int unsigned addr, input int unsigned data);
  import "DPI-C" function void tak_model_counter_clear();
  import "DPI-C" function void tak_model_hit(input int layer, input int unsigned data, input int tag,
                                             input int last);
  import "DPI-C" function void tak_model_timeout_layer(input int layer);
  import "DPI-C" function void tak_model_timeout_after(input int layer, input int tag, input int words);
  import "DPI-C" function int tak_model_timeout_cancel(input int tag);
  import "DPI-C" function int tak_model_flush_close_track();
  import "DPI-C" function int tak_model_flush_close_mon();
  import "DPI-C" function int tak_model_flush_sync(input int active_gen, input int unsigned commit_read);
  import "DPI-C" function void tak_model_flush();
  import "DPI-C" function int tak_model_track_avail();
  import "DPI-C" function void tak_model_track_pop(output bit [255:0] word, output int last);
  import "DPI-C" function int tak_model_mon_avail();
  import "DPI-C" function void tak_model_mon_pop(output int unsigned word, output int last);
  import "DPI-C" function void tak_model_flush_held(input int track_held, input int mon_held);
  import "DPI-C" function int unsigned tak_model_reg_read(input int unsigned addr);
  import "DPI-C" function int tak_model_irq();
  import "DPI-C" function void tak_model_resolve_external(input int mode);
  import "DPI-C" function int tak_model_blocked();
  import "DPI-C" function int tak_model_resolve(input int gen);
  import "DPI-C" function int tak_model_commit_seen(input int gen, input int tag);
  import "DPI-C" function void tak_model_fork_at_run(input int enable);
  import "DPI-C" function int tak_model_instances();
  import "DPI-C" function int tak_model_forks_refused();
  import "DPI-C" function int tak_model_kept_tags();
  import "DPI-C" function int tak_model_merges();
  import "DPI-C" function int tak_model_idle();
  import "DPI-C" function int tak_model_track_check(input bit [255:0] got, input int last,
                                                    input int unsigned sticky_ignore,
                                                    output bit [255:0] expected, output int expected_last);
  import "DPI-C" function int tak_model_mon_check(input int unsigned got, input int last,
                                                  output int unsigned expected, output int expected_last);
  import "DPI-C" function int tak_model_reg_check(input int unsigned addr, input int unsigned value,
                                                  input int unsigned mask, output int unsigned expected);
  import "DPI-C" function void tak_model_chip(input int chip);
  import "DPI-C" function void tak_model_cycle(input longint cycle);
  import "DPI-C" function void tak_model_chain_word(input int unsigned word, input int last, input longint cycle);
  import "DPI-C" function int tak_model_mon_check_chain(input int unsigned got, input int last, input longint cycle,
                                                        output int unsigned expected, output int expected_last);
  import "DPI-C" function string tak_model_chain_message();

  localparam int LAYERS = 8;
  localparam int COUNTERS = `TAK_COUNTERS;

  typedef struct {
    bit [31:0] data;
    bit [7:0]  tag;
    bit        last;
    int        gap;
    longint    not_before;
  } hit_item_t;

  typedef struct {
    bit [63:0] data;
    bit        last;
    int        gap;
  } load_beat_t;

  typedef struct {
    bit [255:0] data;
    bit         last;
    longint     cycle;
  } track_beat_t;

  typedef struct {
    bit [31:0] data;
    bit        last;
    longint    cycle;
  } mon_beat_t;

  // s_chain beat: gap is the idle cycles before it, not_before an absolute cycle
  typedef struct {
    bit [31:0] data;
    bit        last;
    int        gap;
    longint    not_before;
  } chain_beat_t;

  typedef struct {
    longint   cycle;
    bit       by_tag;
    bit [7:0] tag;
    bit       taken;
    bit [7:0] taken_tag;
    bit [31:0] mode0;
  } commit_record_t;

  typedef struct {
    int        count;
    longint    cycle;
    bit [31:0] value;
  } commit_read_t;

  function automatic bit [31:0] with_parity(bit [31:0] word);
    word[31] = ^word[30:0];
    return word;
  endfunction

  // Monitor words, with even parity over all 32 bits in bit 29
  function automatic bit [31:0] mon_parity(bit [31:0] word);
    word[`TAK_MON_PARITY] = 1'b0;
    word[`TAK_MON_PARITY] = ^word;
    return word;
  endfunction

  function automatic bit [31:0] mon_road(int road, bit dropped, bit [7:0] tag, int chip, bit follows);
    bit [31:0] word = 0;
    word[11:0] = road[11:0];
    word[12] = dropped;
    word[20:13] = tag;
    word[`TAK_MR_CHIP] = chip[3:0];
    word[`TAK_MR_BITMAP_FOLLOWS] = follows;
    return mon_parity(word);
  endfunction

  function automatic bit [31:0] mon_bitmap(bit [7:0] bitmap, bit [7:0] tag);
    bit [31:0] word = 0;
    word[31:30] = 2'd1;
    word[7:0] = bitmap;
    word[`TAK_MB_TAG] = tag;
    return mon_parity(word);
  endfunction

  function automatic bit [31:0] mon_end(bit [7:0] tag, int roads, bit flushed, bit error, bit chain_error,
                                        bit [4:0] faults);
    bit [31:0] word = 0;
    word[31:30] = 2'd2;
    word[7:0] = tag;
    word[`TAK_ME_ROADS] = roads > 13'h1FFF ? 13'h1FFF : 13'(roads);
    word[`TAK_ME_FLUSHED] = flushed;
    word[`TAK_ME_ERROR] = error;
    word[`TAK_ME_CHAIN_ERROR] = chain_error;
    word[`TAK_ME_FAULTS] = faults;
    return mon_parity(word);
  endfunction

  function automatic int urange(int low, int high);
    if (high <= low) return low;
    return low + int'($urandom_range(high - low));
  endfunction

  function automatic int signed_field(bit [17:0] value, int width);
    int result = int'(value);
    if (value[width - 1]) result -= 1 << width;
    return result;
  endfunction

  function automatic bit chance(int percent);
    return int'($urandom_range(99)) < percent;
  endfunction

  // Mode words
  function automatic bit [31:0] mode0(int threshold, bit [7:0] required, bit eight, bit bitmap_en,
                                      bit recovery, bit mon_en, int cap, int share);
    bit [31:0] word = 0;
    word[`TAK_M0_THRESHOLD]   = threshold[3:0];
    word[`TAK_M0_REQUIRED]    = required;
    word[`TAK_M0_EIGHT]       = eight;
    word[`TAK_M0_BITMAP_EN]   = bitmap_en;
    word[`TAK_M0_RECOVERY_EN] = recovery;
    word[`TAK_M0_MON_EN]      = mon_en;
    word[`TAK_M0_CAP]         = cap[7:0];
    word[`TAK_M0_SHARE]       = share[3:0];
    return word;
  endfunction

  function automatic bit [31:0] mode1(bit [15:0] dcw, int hit_cap);
    bit [31:0] word = 0;
    word[`TAK_M1_DCW]     = dcw;
    word[`TAK_M1_HIT_CAP] = hit_cap[8:0];
    return word;
  endfunction

  // ------------------------------------------------------------------
  // Tables: bank, module tables, sector table, constants
  // ------------------------------------------------------------------
  class tak_tables;
    int num_banks = 1;
    int bank_patterns = 512;

    bit [143:0]  pattern[4096];
    bit [53:0]   module_entry[2048];
    bit          module_loaded[2048];
    bit [7:0]    sector[4096];
    bit [1535:0] cset[256];
    int          modules_per_layer = 16;
    int          sectors_used = 8;

    // Addresses that pack_all loads, all by default. The full-size build
    // simulates slowly, so its tests load only the patterns they use.
    bit          marked[4096];
    int          used[$];

    function void clear();
      foreach (pattern[i]) begin
        pattern[i] = 0;
        sector[i] = 0;
        marked[i] = 1;
      end
      foreach (module_entry[i]) begin
        module_entry[i] = 0;
        module_loaded[i] = 0;
      end
      foreach (cset[i]) cset[i] = 0;
    endfunction

    function bit [53:0] make_module(int origin, int shift, int base, int count, bit in_sector,
                                    bit valid);
      bit [53:0] entry = 0;
      entry[`TAK_MT_ORIGIN]    = origin[15:0];
      entry[`TAK_MT_SHIFT]     = shift[3:0];
      entry[`TAK_MT_BASE]      = base[15:0];
      entry[`TAK_MT_COUNT]     = count[15:0];
      entry[`TAK_MT_IN_SECTOR] = in_sector;
      entry[`TAK_MT_VALID]     = valid;
      return entry;
    endfunction

    // Random module tables over a small superstrip space, so that noise hits
    // sometimes meet pattern words. The last two modules of every layer are
    // out of sector and invalid.
    function void random_modules(int per_layer, int ss_space);
      modules_per_layer = per_layer;
      for (int l = 0; l < LAYERS; l++)
        for (int m = 0; m < per_layer; m++) begin
          int shift = urange(0, 4);
          int count = urange(32, 512);
          int span = count << shift;
          int origin = -32768 + urange(0, 65535 - span);
          int base = urange(0, ss_space);
          bit in_sector = (m != per_layer - 2);
          bit valid = (m != per_layer - 1);
          module_entry[l * 256 + m] = make_module(origin, shift, base, count, in_sector, valid);
          module_loaded[l * 256 + m] = 1;
        end
    endfunction

    // Regular module tables: module m of every layer covers superstrips
    // m*2048 .. m*2048+2047 with 16-unit strips from origin -16384.
    function void regular_modules(int per_layer);
      modules_per_layer = per_layer;
      for (int l = 0; l < LAYERS; l++)
        for (int m = 0; m < per_layer; m++) begin
          module_entry[l * 256 + m] = make_module(-16384, 4, m * 2048, 2048, 1, 1);
          module_loaded[l * 256 + m] = 1;
        end
    endfunction

    function bit module_usable(int layer, int module_id);
      bit [53:0] entry = module_entry[layer * 256 + module_id];
      return module_loaded[layer * 256 + module_id] && entry[`TAK_MT_VALID] &&
             entry[`TAK_MT_IN_SECTOR];
    endfunction

    function bit [15:0] random_ss(int layer);
      for (int tries = 0; tries < 100; tries++) begin
        int m = urange(0, modules_per_layer - 1);
        if (module_usable(layer, m)) begin
          bit [53:0] entry = module_entry[layer * 256 + m];
          int k = urange(0, int'(entry[`TAK_MT_COUNT]) - 1);
          return entry[`TAK_MT_BASE] + k[15:0];
        end
      end
      return 16'h0;
    endfunction

    // Coordinate and module that map to superstrip ss on a layer
    function bit find_hit(int layer, bit [15:0] ss, output bit [7:0] module_id,
                          output bit [15:0] coord);
      int start = urange(0, modules_per_layer - 1);
      for (int i = 0; i < modules_per_layer; i++) begin
        int m = (start + i) % modules_per_layer;
        if (module_usable(layer, m)) begin
          bit [53:0] entry = module_entry[layer * 256 + m];
          bit [15:0] k = ss - entry[`TAK_MT_BASE];
          if (k < entry[`TAK_MT_COUNT]) begin
            int shift = int'(entry[`TAK_MT_SHIFT]);
            int origin = int'($signed(entry[`TAK_MT_ORIGIN]));
            int x = origin + (int'(k) << shift) + urange(0, (1 << shift) - 1);
            if (x <= 32767 && x >= -32768) begin
              module_id = m[7:0];
              coord = x[15:0];
              return 1;
            end
          end
        end
      end
      return 0;
    endfunction

    function bit [17:0] layer_word(int address, int layer);
      return pattern[address][18 * layer +: 18];
    endfunction

    function bit [143:0] random_pattern(int dc_percent);
      bit [143:0] word = 0;
      for (int l = 0; l < LAYERS; l++) begin
        word[18 * l +: 16] = random_ss(l);
        if (chance(dc_percent)) word[18 * l + 16 +: 2] = 2'($urandom_range(3));
      end
      return word;
    endfunction

    // Random bank: some disabled, some related to an earlier pattern so
    // that rw has subsets to drop
    function void random_bank(int count, int zero_percent, int dc_percent, int relative_percent);
      for (int a = 0; a < count; a++) begin
        if (chance(zero_percent)) pattern[a] = 0;
        else if (a > 0 && chance(relative_percent)) begin
          int other = urange(0, a - 1);
          int changes = urange(1, 2);
          pattern[a] = pattern[other];
          for (int c = 0; c < changes; c++) begin
            int l = urange(0, 7);
            pattern[a][18 * l +: 16] = random_ss(l);
          end
          if (pattern[a] == 0) pattern[a][0] = 1'b1;
        end else pattern[a] = random_pattern(dc_percent);
      end
    endfunction

    function void random_sectors(int count, int sets);
      sectors_used = sets;
      for (int a = 0; a < count; a++) sector[a] = 8'(urange(0, sets - 1));
    endfunction

    // Constant set with a shared residual exponent and reciprocals from the
    // residual columns, as the fit expects
    function bit [1535:0] make_cset(int c_bits, int residual_exp, int param_exp_low, int param_exp_high,
                                    int offset_range);
      bit [1535:0] set = 0;
      int c[8][8];
      for (int r = 0; r < 8; r++)
        for (int l = 0; l < 8; l++) begin
          c[r][l] = urange(-(1 << c_bits), (1 << c_bits) - 1);
          if (c[r][l] > 131071) c[r][l] = 131071;
          if (c[r][l] < -131072) c[r][l] = -131072;
          set[18 * (8 * r + l) +: 18] = c[r][l][17:0];
        end
      for (int r = 0; r < 8; r++) begin
        int e = (r < 3) ? residual_exp : urange(param_exp_low, param_exp_high);
        int offset = urange(-offset_range, offset_range);
        set[1152 + 5 * r +: 5] = e[4:0];
        set[1192 + 18 * r +: 18] = offset[17:0];
      end
      for (int l = 0; l < 8; l++) begin
        real sum = 0.0;
        real target;
        int q = 0;
        longint recip;
        for (int j = 0; j < 3; j++) sum += real'(c[j][l]) * real'(c[j][l]);
        if (sum < 1.0) sum = 1.0;
        target = (2.0 ** (residual_exp - 2)) / sum;
        while (q < 63 && target * (2.0 ** q) < 65536.0) q++;
        recip = longint'(target * (2.0 ** q));
        if (recip > 262143) recip = 262143;
        set[1336 + 18 * l +: 18] = recip[17:0];
        set[1480 + 6 * l +: 6] = q[5:0];
      end
      return set;
    endfunction

    function void random_csets(int sets, int c_bits);
      for (int s = 0; s < sets; s++) cset[s] = make_cset(c_bits, urange(8, 14), 10, 17, 2000);
    endfunction

    // Load packets
    function void header(ref load_beat_t beats[$], input int target, int address, int count);
      load_beat_t beat;
      beat.data = 0;
      beat.data[`TAK_LH_TARGET] = target[7:0];
      beat.data[`TAK_LH_ADDR] = address[15:0];
      beat.data[`TAK_LH_COUNT] = count[15:0];
      beat.last = (count == 0);
      beat.gap = 0;
      beats.push_back(beat);
    endfunction

    function void data_beat(ref load_beat_t beats[$], input bit [63:0] data, bit last);
      load_beat_t beat;
      beat.data = data;
      beat.last = last;
      beat.gap = 0;
      beats.push_back(beat);
    endfunction

    function void pack_patterns(ref load_beat_t beats[$], input int address, int count);
      header(beats, 0, address, count);
      for (int i = 0; i < count; i++) begin
        bit [143:0] word = pattern[address + i];
        data_beat(beats, word[63:0], 0);
        data_beat(beats, word[127:64], 0);
        data_beat(beats, {48'h0, word[143:128]}, i == count - 1);
      end
    endfunction

    function void pack_modules(ref load_beat_t beats[$], input int address, int count);
      header(beats, 1, address, count);
      for (int i = 0; i < count; i++)
        data_beat(beats, {10'h0, module_entry[address + i]}, i == count - 1);
    endfunction

    function void pack_sectors(ref load_beat_t beats[$], input int address, int count);
      header(beats, 2, address, count);
      for (int i = 0; i < count; i++) data_beat(beats, {56'h0, sector[address + i]}, i == count - 1);
    endfunction

    function void pack_csets(ref load_beat_t beats[$], input int address, int count);
      header(beats, 3, address, count);
      for (int i = 0; i < count; i++)
        for (int w = 0; w < 24; w++)
          data_beat(beats, cset[address + i][64 * w +: 64], (i == count - 1) && (w == 23));
    endfunction

    // Load only the patterns in use and a few all-zero ones
    function void mark_used(int pattern_count, int zero_percent);
      used.delete();
      for (int a = 0; a < pattern_count; a++) begin
        marked[a] = pattern[a] != 0 || chance(zero_percent);
        if (pattern[a] != 0) used.push_back(a);
      end
    endfunction

    // Every table the datapath reads, in packets of at most 64 patterns
    // over runs of marked addresses
    function void pack_all(ref load_beat_t beats[$], input int pattern_count);
      for (int l = 0; l < LAYERS; l++)
        pack_modules(beats, l * 256, modules_per_layer);
      for (int a = 0; a < pattern_count;) begin
        int run = 0;
        while (a + run < pattern_count && marked[a + run] && run < 256) run++;
        if (run == 0) a++;
        else begin
          for (int b = a; b < a + run; b += 64) pack_patterns(beats, b, (a + run - b < 64) ? a + run - b : 64);
          pack_sectors(beats, a, run);
          a += run;
        end
      end
      pack_csets(beats, 0, sectors_used);
    endfunction
  endclass

  // ------------------------------------------------------------------
  // One event as the eight layers send it
  // ------------------------------------------------------------------
  class tak_event;
    bit [7:0]  tag;
    bit [31:0] hits[8][$];
    bit [7:0]  upstream[8];
    bit        bad_end_parity[8];
    int        end_gap[8];
    int        start_gap[8];
    int        word_gap_percent;
    int        word_gap_max;
    int        pause_index;
    int        pause_gap;

    // Tag faults: a layer that sends nothing, stale words ahead of the
    // event, one word with a foreign tag
    bit        skip[8];
    int        stale_count[8];
    bit [7:0]  stale_tag[8];
    int        odd_index[8];
    bit [7:0]  odd_tag[8];

    // A layer that stops after cut_index hits and sends the rest of the
    // event from cycle cut_resume on, after the timeout has closed it
    int        cut_layer;
    int        cut_index;
    longint    cut_resume;

    function new(bit [7:0] tag_value);
      tag = tag_value;
      foreach (upstream[l]) begin
        upstream[l] = 0;
        bad_end_parity[l] = 0;
        end_gap[l] = 0;
        start_gap[l] = 0;
        skip[l] = 0;
        stale_count[l] = 0;
        stale_tag[l] = 0;
        odd_index[l] = -1;
        odd_tag[l] = 0;
      end
      word_gap_percent = 0;
      word_gap_max = 0;
      cut_layer = -1;
      cut_index = 0;
      cut_resume = 0;
      pause_index = -1;
      pause_gap = 0;
    endfunction

    function void add(int layer, bit [7:0] module_id, bit [15:0] coord, bit bad_parity = 0);
      bit [31:0] word = with_parity({8'h0, module_id, coord});
      if (bad_parity) word[31] = ~word[31];
      hits[layer].push_back(word);
    endfunction

    function void add_raw(int layer, bit [31:0] word);
      hits[layer].push_back(word);
    endfunction

    function void shuffle_hits();
      for (int l = 0; l < LAYERS; l++) hits[l].shuffle();
    endfunction

    function int hit_count();
      int total = 0;
      for (int l = 0; l < LAYERS; l++) total += hits[l].size();
      return total;
    endfunction

    function bit [31:0] end_word(int layer);
      bit [31:0] word = with_parity({24'h0, upstream[layer]});
      if (bad_end_parity[layer]) word[31] = ~word[31];
      return word;
    endfunction
  endclass

  // ------------------------------------------------------------------
  // Event generator
  // ------------------------------------------------------------------
  class tak_event_gen;
    tak_tables tables;
    int noise_min = 0;
    int noise_max = 12;
    int bad_module_percent = 3;
    int out_of_range_percent = 3;
    int parity_error_permille = 0;
    int upstream_percent = 0;
    bit sparse = 0;

    function new(tak_tables tables_handle);
      tables = tables_handle;
    endfunction

    // Noise hit: mostly inside a usable module, sometimes on an invalid or
    // out-of-sector module or beyond the strip range
    function void add_noise(tak_event event_handle, int layer);
      int m;
      bit [15:0] coord;
      bit [53:0] entry;
      if (chance(bad_module_percent)) m = urange(tables.modules_per_layer - 2, tables.modules_per_layer + 3);
      else m = urange(0, tables.modules_per_layer - 3);
      entry = tables.module_entry[layer * 256 + (m & 255)];
      if (tables.module_loaded[layer * 256 + (m & 255)] && !chance(out_of_range_percent)) begin
        int span = int'(entry[`TAK_MT_COUNT]) << int'(entry[`TAK_MT_SHIFT]);
        int x = int'($signed(entry[`TAK_MT_ORIGIN])) + urange(0, span - 1);
        if (x > 32767) x = 32767;
        coord = x[15:0];
      end else coord = 16'($urandom);
      event_handle.add(layer, m[7:0], coord, parity_error_permille > 0 &&
                       int'($urandom_range(999)) < parity_error_permille);
    endfunction

    // Hits on the superstrips of one pattern: every layer in the mask gets
    // 1..max_hits hits whose superstrip differs only in the pattern's
    // don't-care bits (within the given widths)
    function void plant(tak_event event_handle, int address, bit [7:0] layer_mask, int min_hits,
                        int max_hits, bit [15:0] dcw);
      for (int l = 0; l < LAYERS; l++) begin
        if (layer_mask[l]) begin
          bit [17:0] word = tables.layer_word(address, l);
          int width = int'(dcw[2 * l +: 2]);
          bit [1:0] mask;
          int n = urange(min_hits, max_hits);
          if (width == 3) width = 2;
          mask = word[17:16] & 2'((1 << width) - 1);
          for (int h = 0; h < n; h++) begin
            bit [15:0] ss = word[15:0] ^ {14'h0, mask & 2'($urandom_range(3))};
            bit [7:0] module_id;
            bit [15:0] coord;
            if (tables.find_hit(l, ss, module_id, coord)) event_handle.add(l, module_id, coord);
            else if (tables.find_hit(l, word[15:0], module_id, coord))
              event_handle.add(l, module_id, coord);
          end
        end
      end
    endfunction

    function tak_event random_event(bit [7:0] tag, int planted, bit [15:0] dcw);
      tak_event ev = new(tag);
      for (int p = 0; p < planted; p++) begin
        int address = urange(0, tables.num_banks * tables.bank_patterns - 1);
        bit [7:0] mask = 8'hFF;
        int drop = urange(0, 9);
        if (sparse && tables.used.size() > 0) address = tables.used[urange(0, tables.used.size() - 1)];
        if (drop >= 6) mask[urange(0, 7)] = 1'b0;
        if (drop >= 9) mask[urange(0, 7)] = 1'b0;
        if (tables.pattern[address] != 0) plant(ev, address, mask, 1, chance(30) ? 3 : 1, dcw);
      end
      for (int l = 0; l < LAYERS; l++) begin
        int n = urange(noise_min, noise_max);
        for (int i = 0; i < n; i++) add_noise(ev, l);
        if (chance(upstream_percent)) ev.upstream[l] = 8'(urange(1, 255));
        if (parity_error_permille > 0 && chance(1)) ev.bad_end_parity[l] = 1;
      end
      ev.shuffle_hits();
      return ev;
    endfunction
  endclass

  // ------------------------------------------------------------------
  // Scoreboard: every output word against the model
  // ------------------------------------------------------------------
  class tak_scoreboard;
    int errors = 0;
    int reported = 0;
    int report_limit = 12;
    int fatal_limit = 60;

    bit     skip = 0;
    bit     verbose_commits = 0;
    longint track_words = 0;
    longint end_words = 0;
    longint mon_words = 0;
    longint track_frame_words = 0;
    longint mon_frame_words = 0;
    longint mon_frame_roads = 0;
    bit     skip_track_closed = 0;
    bit     skip_mon_closed = 0;
    bit [7:0] track_frame_tag;
    bit [7:0] mon_frame_tag;

    bit        counters_valid = 1;
    bit [31:0] sticky_ignore = 0;
    int        flushed_track_ends = 0;
    int        flushed_mon_ends = 0;
    bit        any_end = 0;
    int        bank_limit = 512;
    int        local_chip = -1;

    // Words held while the model waits to learn which set an event took
    track_beat_t track_held[$];
    mon_beat_t   mon_held[$];

    // Commits since the port reset (generation = index + 1) and the set in
    // force, as an index into them (0 is the reset set)
    commit_record_t commits[$];
    commit_read_t   commit_reads[$];
    int             set_index = 0;
    int             resolved = 0;
    int             commit_margin = 8;
    longint         first_in[256];
    longint         first_out[256];

    // Layers cut by the timeout as planned by the test. A planned cut
    // that the block did not make is taken back in the model, and is an
    // error when the event had the layer active and had to be cut.
    bit             cut_planned[256];
    bit             cut_required[256];
    int             cut_layer[256];
    int             cuts_planned = 0;
    int             cuts_seen = 0;

    // Flush in traffic: the ports send a prefix of the predicted words
    // until the flush is done, and a cut frame ends with a closing word
    bit             flush_window = 0;
    int             flush_unmatched = 0;

    function void error(string message);
      errors++;
      if (reported < report_limit) begin
        $display("ERROR: %s", message);
        reported++;
      end else if (reported == report_limit) begin
        $display("ERROR: further errors not shown");
        reported++;
      end
      if (errors >= fatal_limit) $fatal(1, "TEST FAILED: %0d errors", errors);
    endfunction

    function string track_fields(bit [255:0] w);
      string text;
      text = $sformatf("road %0d sector %0d p", w[`TAK_TK_ROAD], w[`TAK_TK_SECTOR]);
      for (int k = 0; k < 5; k++) text = {text, $sformatf(" %0d", signed_field(w[20 + 18 * k +: 18], 18))};
      text = {text, $sformatf(" chi2 %0d bitmap %02x hidx", w[`TAK_TK_CHI2], w[`TAK_TK_BITMAP])};
      for (int l = 0; l < 8; l++) text = {text, $sformatf(" %0d", w[142 + 8 * l +: 8])};
      text = {text, $sformatf(" restored %0d missing %0d majority %0d tag %0d psat %05b chi2sat %0d",
                              signed_field(18'(w[`TAK_TK_RESTORED]), 16), w[`TAK_TK_MISSING], w[`TAK_TK_MAJORITY],
                              w[`TAK_TK_TAG], w[`TAK_TK_PSAT], w[`TAK_TK_CHI2_SAT])};
      text = {text, $sformatf(" restsat %0d roadhits %0d combcap %0d rest %h",
                              w[`TAK_TK_REST_SAT], w[`TAK_TK_ROAD_HITS], w[`TAK_TK_COMB_CAP],
                              w[254:243])};
      return text;
    endfunction

    function string end_fields(bit [255:0] w);
      return $sformatf({"tag %0d gen %0d flags %05x sticky %05x dropped %0d hits %0d out_sector %0d ",
                        "roads_fired %0d roads_kept %0d roads_unfit %0d combs %0d tracks %0d rest %h"},
                       w[`TAK_EE_TAG], w[`TAK_EE_GEN], w[`TAK_EE_FLAGS], w[`TAK_EE_STICKY],
                       w[80 +: 16], w[96 +: 12], w[108 +: 12], w[120 +: 13], w[133 +: 13],
                       w[146 +: 13], w[159 +: 16], w[175 +: 16], w[254:191]);
    endfunction

    function string mon_fields(bit [31:0] w);
      string parity = ^w ? " bad parity" : "";
      case (w[31:30])
        2'd0: return $sformatf("road %0d dropped %0d tag %0d chip %0d follows %0d rest %h%s", w[11:0], w[12],
                               w[20:13], w[24:21], w[25], w[28:26], parity);
        2'd1: return $sformatf("bitmap %02x tag %0d rest %h%s", w[7:0], w[20:13], {w[28:21], w[12:8]}, parity);
        2'd2: return $sformatf("end tag %0d roads %0d flushed %0d error %0d chain error %0d faults %05b%s",
                               w[7:0], w[20:8], w[21], w[22], w[23], w[28:24], parity);
        default: return $sformatf("bad type %h", w);
      endcase
    endfunction

    // Field-by-field difference of two m_track words
    function string track_diff(bit [255:0] got, bit [255:0] exp);
      string text = "";
      if (got[255] != exp[255]) return "word type differs";
      if (exp[255]) begin
        if (got[`TAK_EE_TAG] != exp[`TAK_EE_TAG]) text = {text, " tag"};
        if (got[`TAK_EE_GEN] != exp[`TAK_EE_GEN]) text = {text, " gen"};
        if (got[`TAK_EE_FLAGS] != exp[`TAK_EE_FLAGS]) text = {text, " flags"};
        if (got[`TAK_EE_STICKY] != exp[`TAK_EE_STICKY]) text = {text, " sticky"};
        if (got[`TAK_EE_COUNTS] != exp[`TAK_EE_COUNTS]) text = {text, " counts"};
        if (got[254:191] != exp[254:191]) text = {text, " reserved"};
      end else begin
        if (got[`TAK_TK_ROAD] != exp[`TAK_TK_ROAD]) text = {text, " road"};
        if (got[`TAK_TK_SECTOR] != exp[`TAK_TK_SECTOR]) text = {text, " sector"};
        if (got[`TAK_TK_PARAMS] != exp[`TAK_TK_PARAMS]) text = {text, " params"};
        if (got[`TAK_TK_CHI2] != exp[`TAK_TK_CHI2]) text = {text, " chi2"};
        if (got[`TAK_TK_BITMAP] != exp[`TAK_TK_BITMAP]) text = {text, " bitmap"};
        if (got[`TAK_TK_HIDX] != exp[`TAK_TK_HIDX]) text = {text, " hit_index"};
        if (got[`TAK_TK_RESTORED] != exp[`TAK_TK_RESTORED]) text = {text, " restored"};
        if (got[225:222] != exp[225:222]) text = {text, " missing/majority"};
        if (got[`TAK_TK_TAG] != exp[`TAK_TK_TAG]) text = {text, " tag"};
        if (got[242:234] != exp[242:234]) text = {text, " flags"};
        if (got[254:243] != exp[254:243]) text = {text, " reserved"};
      end
      return text;
    endfunction

    function void account_end(bit [255:0] w);
      if (w[16 + `TAK_F_FLUSHED]) flushed_track_ends++;
      any_end = 1;
    endfunction

    function bit flushed_track_end(bit [255:0] w);
      return flush_window && w[255] && w[16 + `TAK_F_FLUSHED];
    endfunction

    function bit flushed_mon_end(bit [31:0] w);
      return flush_window && w[31:30] == 2'd2 && w[21];
    endfunction

    // While the model runs more than one outcome, the word is checked
    // against each, and the outcomes that predicted another word are dropped
    function void compare_track(bit [255:0] got, bit last, longint cycle);
      bit [255:0] exp;
      int exp_last;
      int outcomes = tak_model_instances();
      if (flushed_track_end(got)) void'(tak_model_flush_close_track());
      if (tak_model_track_check(got, int'(last), sticky_ignore, exp, exp_last) == 0) begin
        if (exp[255]) begin
          got[48 +: 32] &= ~sticky_ignore;
          exp[48 +: 32] &= ~sticky_ignore;
        end
        error($sformatf("cycle %0d: m_track word differs in%s%s\n  seen     %s\n  expected %s", cycle,
                        track_diff(got, exp), outcomes > 1 ? $sformatf(" from all %0d outcomes", outcomes) : "",
                        got[255] ? end_fields(got) : track_fields(got),
                        exp[255] ? end_fields(exp) : track_fields(exp)));
      end
      if (exp[255]) begin
        end_words++;
        account_end(exp);
      end
    endfunction

    function void compare_mon(bit [31:0] got, bit last, longint cycle);
      int unsigned exp;
      int exp_last;
      int outcomes = tak_model_instances();
      if (flushed_mon_end(got)) void'(tak_model_flush_close_mon());
      if (got[31:30] == 2'd2 && got[21]) flushed_mon_ends++;
      if (tak_model_mon_check_chain(got, int'(last), cycle, exp, exp_last) == 0)
        error($sformatf("cycle %0d: m_mon word differs%s (%s)\n  seen     %s\n  expected %s", cycle,
                        outcomes > 1 ? $sformatf(" from all %0d outcomes", outcomes) : "",
                        tak_model_chain_message(), mon_fields(got), mon_fields(exp)));
    endfunction

    function void track_word(bit [255:0] got, bit last, longint cycle);
      track_beat_t beat;
      track_words++;
      if (last != got[255]) error($sformatf("m_track tlast %0d on a word of type %0d", last, got[255]));
      if (skip) begin
        skip_track(got, last);
        return;
      end
      beat.data = got;
      beat.last = last;
      beat.cycle = cycle;
      track_held.push_back(beat);
      sync();
    endfunction

    function void mon_word(bit [31:0] got, bit last, longint cycle);
      mon_beat_t beat;
      mon_words++;
      if (got[31:30] == 2'd0 && int'(got[11:0]) >= bank_limit && (local_chip < 0 || int'(got[24:21]) == local_chip))
        error($sformatf("cycle %0d: road %0d in an address hole", cycle, got[11:0]));
      if (last != (got[31:30] == 2'd2)) error($sformatf("m_mon tlast %0d on %s", last, mon_fields(got)));
      if (skip) begin
        skip_mon(got, last);
        return;
      end
      beat.data = got;
      beat.last = last;
      beat.cycle = cycle;
      mon_held.push_back(beat);
      sync();
    endfunction

    // Held words against the model. An event that may take a pending commit
    // is released in the model by the generation of its end-event word.
    function void sync();
      forever begin
        int waiting;
        int index = -1;
        while (track_held.size() > 0 && (tak_model_track_avail() > 0 ||
               (flushed_track_end(track_held[0].data) && tak_model_blocked() < 0))) begin
          track_beat_t beat = track_held.pop_front();
          compare_track(beat.data, beat.last, beat.cycle);
        end
        while (mon_held.size() > 0 && (tak_model_mon_avail() > 0 ||
               (flushed_mon_end(mon_held[0].data) && tak_model_blocked() < 0))) begin
          mon_beat_t beat = mon_held.pop_front();
          compare_mon(beat.data, beat.last, beat.cycle);
        end
        waiting = tak_model_blocked();
        if (waiting < 0) break;
        if (tak_model_instances() > 1) begin
          error($sformatf("event %0d waits for its mode set while the model runs %0d outcomes, which is not judged",
                          waiting, tak_model_instances()));
          break;
        end
        foreach (track_held[i])
          if (track_held[i].last && track_held[i].data[255]) begin
            index = i;
            break;
          end
        if (index < 0) return;
        resolve(8'(waiting), track_held[index].data, track_held[index].cycle);
      end
      if (flush_window) return;
      foreach (track_held[i])
        error($sformatf("cycle %0d: m_track word not expected: %s", track_held[i].cycle,
                        track_held[i].data[255] ? end_fields(track_held[i].data) : track_fields(track_held[i].data)));
      foreach (mon_held[i])
        error($sformatf("cycle %0d: m_mon word not expected: %s", mon_held[i].cycle, mon_fields(mon_held[i].data)));
      track_held.delete();
      mon_held.delete();
    endfunction

    // Commits as the block took them
    function void note_commit(longint cycle, bit [31:0] data, bit [31:0] mode0 = `TAK_M0_RESET);
      commit_record_t record;
      record.cycle = cycle;
      record.by_tag = data[8];
      record.tag = data[7:0];
      record.taken = 0;
      record.taken_tag = 0;
      record.mode0 = mode0;
      commits.push_back(record);
    endfunction

    function void note_commit_read(longint cycle, bit [31:0] value);
      commit_read_t read;
      read.count = commits.size();
      read.cycle = cycle;
      read.value = value;
      if (read.count > 0 && (value[7:0] != commits[read.count - 1].tag || value[8] != commits[read.count - 1].by_tag))
        error($sformatf("cycle %0d: COMMIT reads %08x after commit %0d (by tag %0d, tag %0d)", cycle, value,
                        read.count, commits[read.count - 1].by_tag, commits[read.count - 1].tag));
      commit_reads.push_back(read);
    endfunction

    function bit eligible(int index, bit [7:0] tag);
      return !commits[index - 1].by_tag || commits[index - 1].tag == tag;
    endfunction

    // The event with this tag ended with the given generation. The model
    // checks that the set is its own or an eligible pending one, and here
    // the cycles of the commit writes bound which event may take each one.
    function void resolve(bit [7:0] tag, bit [255:0] end_word, longint cycle);
      bit [7:0] gen = end_word[`TAK_EE_GEN];
      int index = set_index;
      int result;
      resolved++;
      if (end_word[`TAK_EE_TAG] != tag)
        error($sformatf("cycle %0d: end-event word of tag %0d where the model waits for tag %0d", cycle,
                        end_word[`TAK_EE_TAG], tag));
      if (cut_planned[tag]) resolve_cut(tag, end_word, cycle);
      result = tak_model_resolve(int'(gen));
      if (result < 0)
        error($sformatf("cycle %0d: event %0d runs with generation %0d, which is neither the set in force (%0d) nor an eligible pending commit",
                        cycle, tag, gen, set_index & 255));
      if (result == 1)
        for (int k = set_index + 1; k <= commits.size(); k++)
          if (8'(k) == gen) begin
            index = k;
            break;
          end

      for (int k = set_index + 1; k <= commits.size(); k++) begin
        longint written = commits[k - 1].cycle;
        bit next_later = (k == commits.size()) || (first_out[tag] >= 0 && commits[k].cycle > first_out[tag]);
        if (first_out[tag] >= 0 && first_out[tag] < written && index >= k)
          error($sformatf("event %0d sent its first output word at cycle %0d, before commit %0d was written at cycle %0d, and runs with it",
                          tag, first_out[tag], k, written));
        if (eligible(k, tag) && first_in[tag] > written + commit_margin && next_later && index != k)
          error($sformatf("event %0d began arriving at cycle %0d, after commit %0d (by tag %0d, tag %0d) was written at cycle %0d, and runs with generation %0d",
                          tag, first_in[tag], k, commits[k - 1].by_tag, commits[k - 1].tag, written, gen));
      end

      if (index > set_index) begin
        commits[index - 1].taken = 1;
        commits[index - 1].taken_tag = tag;
        foreach (commit_reads[i])
          if (commit_reads[i].count == index) begin
            if (commit_reads[i].value[10] && commit_reads[i].value[31:24] != tag)
              error($sformatf("COMMIT read at cycle %0d gives %08x, but commit %0d was taken by event %0d",
                              commit_reads[i].cycle, commit_reads[i].value, index, tag));
            if (!commit_reads[i].value[10] && first_out[tag] >= 0 && first_out[tag] + commit_margin < commit_reads[i].cycle)
              error($sformatf("COMMIT read at cycle %0d gives %08x, but event %0d took commit %0d and had sent output at cycle %0d",
                              commit_reads[i].cycle, commit_reads[i].value, tag, index, first_out[tag]));
          end
        if (verbose_commits) $display("cycle %0d: event %0d took commit %0d (generation %0d)", cycle, tag, index, gen);
        set_index = index;
      end
    endfunction

    // The mode set of the generation an end-event word carries, from the
    // commits since the reset
    function bit [31:0] mode0_of(bit [7:0] gen);
      if (8'(set_index) == gen) return set_index == 0 ? `TAK_M0_RESET : commits[set_index - 1].mode0;
      for (int k = set_index + 1; k <= commits.size(); k++) if (8'(k) == gen) return commits[k - 1].mode0;
      return `TAK_M0_RESET;
    endfunction

    // Every set that an event sent now could run with has eight layers
    function bit surely_eight();
      bit [31:0] in_force = set_index == 0 ? `TAK_M0_RESET : commits[set_index - 1].mode0;
      if (!in_force[`TAK_M0_EIGHT]) return 0;
      for (int k = set_index + 1; k <= commits.size(); k++)
        if (!commits[k - 1].mode0[`TAK_M0_EIGHT]) return 0;
      return 1;
    endfunction

    function void resolve_cut(bit [7:0] tag, bit [255:0] end_word, longint cycle);
      bit active = mode0_of(end_word[`TAK_EE_GEN])[`TAK_M0_EIGHT] || cut_layer[tag] < 6;
      cut_planned[tag] = 0;
      if (end_word[`TAK_EE_FLAGS] & (32'h1 << `TAK_F_TIMEOUT)) begin
        cuts_seen++;
        return;
      end
      void'(tak_model_timeout_cancel(int'(tag)));
      if (end_word[16 + `TAK_F_FLUSHED]) return;
      if (active && cut_required[tag])
        error($sformatf("cycle %0d: event %0d ended without the planned cut of layer %0d: %s", cycle, tag,
                        cut_layer[tag], end_fields(end_word)));
    endfunction

    function void plan_cut(bit [7:0] tag, int layer, bit required);
      cut_planned[tag] = 1;
      cut_required[tag] = required;
      cut_layer[tag] = layer;
      cuts_planned++;
    endfunction

    // A COMMIT read that saw the last commit taken must name an event that took it
    function void check_commit_reads();
      foreach (commit_reads[i])
        if (commit_reads[i].value[10] && commit_reads[i].count > 0 && !commits[commit_reads[i].count - 1].taken)
          error($sformatf("COMMIT read at cycle %0d gives %08x, but commit %0d was never seen taken",
                          commit_reads[i].cycle, commit_reads[i].value, commit_reads[i].count));
    endfunction

    // End of a flush in traffic. The model drops the events it still holds.
    // m_mon words of an event that was cut before it sent anything on
    // m_track never learn their mode set, so only their framing is checked.
    function void flush_done();
      bit [255:0] exp;
      int unsigned mon;
      int last;
      longint roads = 0;
      flush_window = 0;
      tak_model_flush();
      while (tak_model_track_avail() > 0) begin
        tak_model_track_pop(exp, last);
        error($sformatf("flush: m_track word predicted but not sent: %s", exp[255] ? end_fields(exp) : track_fields(exp)));
      end
      while (tak_model_mon_avail() > 0) begin
        tak_model_mon_pop(mon, last);
        error($sformatf("flush: m_mon word predicted but not sent: %s", mon_fields(mon)));
      end
      foreach (track_held[i])
        error($sformatf("cycle %0d: m_track word of an event the flush discarded: %s", track_held[i].cycle,
                        track_held[i].data[255] ? end_fields(track_held[i].data) : track_fields(track_held[i].data)));
      foreach (mon_held[i]) begin
        bit [31:0] w = mon_held[i].data;
        flush_unmatched++;
        if (w[31:30] == 2'd0) begin
          if (roads > 0 && w[20:13] != mon_frame_tag)
            error($sformatf("flush: m_mon road of tag %0d inside frame of tag %0d", w[20:13], mon_frame_tag));
          mon_frame_tag = w[20:13];
          roads++;
        end else if (w[31:30] == 2'd2) begin
          if (longint'(w[20:8]) != roads || (roads > 0 && w[7:0] != mon_frame_tag) ||
              (w[21] && i != mon_held.size() - 1) || w[22] && w[21])
            error($sformatf("cycle %0d: m_mon end word of an event the flush discarded does not close its frame of %0d roads: %s",
                            mon_held[i].cycle, roads, mon_fields(w)));
          if (w[21]) flushed_mon_ends++;
          roads = 0;
        end
      end
      if (mon_held.size() > 0 && mon_held[mon_held.size() - 1].data[31:30] != 2'd2)
        error("flush: m_mon frame left open");
      track_held.delete();
      mon_held.delete();
      foreach (cut_planned[t]) cut_planned[t] = 0;
    endfunction

    // The set in force after a flush, as the block shows it in STATUS and COMMIT
    function void flush_sync(bit [7:0] gen, bit [31:0] commit_value);
      int result = tak_model_flush_sync(int'(gen), commit_value);
      if (result < 0) begin
        error($sformatf("generation %0d in force after a flush is neither the set in force nor a pending commit", gen));
        return;
      end
      if (result == 0) return;
      for (int k = set_index + 1; k <= commits.size(); k++)
        if (8'(k) == gen) begin
          commits[k - 1].taken = 1;
          if (k == commits.size()) commits[k - 1].taken_tag = commit_value[31:24];
          set_index = k;
          break;
        end
    endfunction

    // Frame checks while a flush is in progress. Output words of events the
    // model has already dropped may still leave, so only their framing is
    // checked, and nothing may follow a FLUSHED end-event word.
    function void skip_track(bit [255:0] got, bit last);
      if (skip_track_closed) begin
        error($sformatf("m_track word after the flushed frame was closed: %s",
                        got[255] ? end_fields(got) : track_fields(got)));
        return;
      end
      if (!got[255]) begin
        if (track_frame_words > 0 && got[`TAK_TK_TAG] != track_frame_tag)
          error($sformatf("m_track track of tag %0d inside frame of tag %0d", got[`TAK_TK_TAG],
                          track_frame_tag));
        track_frame_tag = got[`TAK_TK_TAG];
        track_frame_words++;
        return;
      end
      if (track_frame_words > 0 && got[`TAK_EE_TAG] != track_frame_tag)
        error($sformatf("m_track end-event tag %0d closes frame of tag %0d", got[`TAK_EE_TAG],
                        track_frame_tag));
      if (got[16 + `TAK_F_FLUSHED]) begin
        if (got[`TAK_EE_FLAGS] != (32'h1 << `TAK_F_FLUSHED) || got[`TAK_EE_COUNTS] != 0)
          error($sformatf("flushed end-event word with other flags or counts: %s", end_fields(got)));
        if (!got[48 + `TAK_F_FLUSHED]) error("flushed end-event word without FLUSHED in sticky");
        if (track_frame_words == 0) error("FLUSHED end-event word closes no open frame");
        flushed_track_ends++;
        skip_track_closed = 1;
      end
      $display("flush window: m_track end-event word %s", end_fields(got));
      if (tak_model_commit_seen(int'(got[`TAK_EE_GEN]), int'(got[`TAK_EE_TAG]))) begin
        $display("flush window: event %0d took the pending commit of generation %0d", got[`TAK_EE_TAG], got[`TAK_EE_GEN]);
        for (int k = set_index + 1; k <= commits.size(); k++)
          if (8'(k) == got[`TAK_EE_GEN]) begin
            commits[k - 1].taken = 1;
            commits[k - 1].taken_tag = got[`TAK_EE_TAG];
            set_index = k;
            break;
          end
      end
      sticky_ignore |= got[`TAK_EE_STICKY];
      counters_valid = 0;
      track_frame_words = 0;
    endfunction

    function void skip_mon(bit [31:0] got, bit last);
      if (skip_mon_closed) begin
        error($sformatf("m_mon word after the flushed frame was closed: %s", mon_fields(got)));
        return;
      end
      if (got[31:30] != 2'd2) begin
        if (got[31:30] == 2'd0) begin
          if (mon_frame_roads > 0 && got[20:13] != mon_frame_tag)
            error($sformatf("m_mon road of tag %0d inside frame of tag %0d", got[20:13],
                            mon_frame_tag));
          mon_frame_tag = got[20:13];
          mon_frame_roads++;
        end
        mon_frame_words++;
        return;
      end
      if (mon_frame_roads > 0 && got[7:0] != mon_frame_tag)
        error($sformatf("m_mon end tag %0d closes frame of tag %0d", got[7:0], mon_frame_tag));
      if (got[21]) begin
        if (longint'(got[20:8]) != mon_frame_roads)
          error($sformatf("flushed m_mon end word counts %0d roads, %0d were sent", got[20:8],
                          mon_frame_roads));
        if (mon_frame_words == 0) error("flushed m_mon end word closes no open frame");
        flushed_mon_ends++;
        skip_mon_closed = 1;
      end
      $display("flush window: m_mon %s", mon_fields(got));
      mon_frame_words = 0;
      mon_frame_roads = 0;
    endfunction

    // Flush: drop what the model still holds and check framing only, with
    // the open frames as the testbench saw them
    function void enter_skip(longint track_open_words, bit [7:0] track_tag, longint mon_open_words,
                             longint mon_open_roads, bit [7:0] mon_tag);
      bit [255:0] exp;
      int unsigned mon;
      int last;
      skip = 1;
      skip_track_closed = 0;
      skip_mon_closed = 0;
      track_frame_tag = track_tag;
      track_frame_words = track_open_words;
      mon_frame_tag = mon_tag;
      mon_frame_words = mon_open_words;
      mon_frame_roads = mon_open_roads;
      while (tak_model_track_avail() > 0) tak_model_track_pop(exp, last);
      while (tak_model_mon_avail() > 0) tak_model_mon_pop(mon, last);
      track_held.delete();
      mon_held.delete();
      sticky_ignore |= tak_model_reg_read(32'h010);
      counters_valid = 0;
    endfunction

    // First input word after the flush: every later output word belongs to
    // an event the model sees
    function void leave_skip();
      if (track_frame_words > 0 || mon_frame_words > 0)
        error($sformatf("frame left open by the flush (%0d m_track words, %0d m_mon words)",
                        track_frame_words, mon_frame_words));
      skip = 0;
    endfunction

    // Port reset: the model starts over and the output stages are reset
    function void port_reset();
      sticky_ignore = 0;
      counters_valid = 1;
      skip = 0;
      any_end = 0;
      track_held.delete();
      mon_held.delete();
      commits.delete();
      commit_reads.delete();
      set_index = 0;
      flush_window = 0;
      foreach (cut_planned[t]) cut_planned[t] = 0;
      foreach (first_in[t]) begin
        first_in[t] = -1;
        first_out[t] = -1;
      end
    endfunction

    // Some outcome has nothing left to send
    function bit drained();
      return tak_model_idle() != 0 && track_held.size() == 0 && mon_held.size() == 0;
    endfunction
  endclass

endpackage
