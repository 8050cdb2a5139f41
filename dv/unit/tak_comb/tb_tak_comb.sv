// Testbench of tak_hitbuf and tak_comb together, against a model of the specification
`include "tak_defs.vh"

module tb_tak_comb;

  localparam int LAYERS = 8;
  localparam int HIT_CAP = 256;

  // Clock, reset and watchdog
  bit clk = 1'b0;
  always #5 clk = ~clk;

  logic   rst_n;
  logic   dp_flush_next;
  longint cycle = 0;
  longint cycle_limit = 2000000;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > cycle_limit) $fatal(1, "watchdog: %0d cycles exceeded", cycle_limit);
  end

  // SM stream
  logic                            sm_valid;
  logic [         `TAK_KIND_W-1:0] sm_kind;
  logic [              LAYERS-1:0] sm_lane_valid;
  logic [    LAYERS*`TAK_SL_W-1:0] sm_data;

  // RC stream
  logic                            rc_valid;
  logic                            rc_ready;
  logic [         `TAK_KIND_W-1:0] rc_kind;
  logic [    `TAK_ROAD_ITEM_W-1:0] rc_data;

  // Sector table port
  logic                            sec_wr_en;
  logic [         `TAK_ROAD_W-1:0] sec_wr_addr;
  logic [       `TAK_SECTOR_W-1:0] sec_wr_data;

  // hitbuf read ports
  logic [              LAYERS-1:0] hb_head_rd_en;
  logic [              LAYERS-1:0] hb_head_rd_page;
  logic [LAYERS*`TAK_BUCKET_W-1:0] hb_head_rd_bucket;
  logic [           LAYERS*18-1:0] hb_head_rd_data;
  logic [            LAYERS*2-1:0] hb_hit_rd_en;
  logic [            LAYERS*2-1:0] hb_hit_rd_page;
  logic [LAYERS*2*`TAK_HIDX_W-1:0] hb_hit_rd_addr;
  logic [         LAYERS*2*41-1:0] hb_hit_rd_data;

  // CH and CC streams
  logic                            ch_valid;
  logic                            ch_ready;
  logic                            ch_first;
  logic                            ch_last;
  logic [                    38:0] ch_road;
  logic [              LAYERS-1:0] ch_hit_valid;
  logic [           LAYERS*19-1:0] ch_hit;
  logic                            cc_valid;
  logic                            cc_ready;
  logic [         `TAK_KIND_W-1:0] cc_kind;
  logic [                   210:0] cc_data;
  logic [                     1:0] page_release;
  logic                            hitbuf_idle;
  logic                            comb_idle;

  tak_hitbuf u_hitbuf (
      .clk              (clk),
      .rst_n            (rst_n),
      .dp_flush_next    (dp_flush_next),
      .sm_valid         (sm_valid),
      .sm_kind          (sm_kind),
      .sm_lane_valid    (sm_lane_valid),
      .sm_data          (sm_data),
      .hb_head_rd_en    (hb_head_rd_en),
      .hb_head_rd_page  (hb_head_rd_page),
      .hb_head_rd_bucket(hb_head_rd_bucket),
      .hb_head_rd_data  (hb_head_rd_data),
      .hb_hit_rd_en     (hb_hit_rd_en),
      .hb_hit_rd_page   (hb_hit_rd_page),
      .hb_hit_rd_addr   (hb_hit_rd_addr),
      .hb_hit_rd_data   (hb_hit_rd_data),
      .page_release     (page_release),
      .idle             (hitbuf_idle)
  );

  tak_comb u_comb (
      .clk              (clk),
      .rst_n            (rst_n),
      .dp_flush_next    (dp_flush_next),
      .rc_valid         (rc_valid),
      .rc_ready         (rc_ready),
      .rc_kind          (rc_kind),
      .rc_data          (rc_data),
      .sec_wr_en        (sec_wr_en),
      .sec_wr_addr      (sec_wr_addr),
      .sec_wr_data      (sec_wr_data),
      .hb_head_rd_en    (hb_head_rd_en),
      .hb_head_rd_page  (hb_head_rd_page),
      .hb_head_rd_bucket(hb_head_rd_bucket),
      .hb_head_rd_data  (hb_head_rd_data),
      .hb_hit_rd_en     (hb_hit_rd_en),
      .hb_hit_rd_page   (hb_hit_rd_page),
      .hb_hit_rd_addr   (hb_hit_rd_addr),
      .hb_hit_rd_data   (hb_hit_rd_data),
      .ch_valid         (ch_valid),
      .ch_ready         (ch_ready),
      .ch_first         (ch_first),
      .ch_last          (ch_last),
      .ch_road          (ch_road),
      .ch_hit_valid     (ch_hit_valid),
      .ch_hit           (ch_hit),
      .cc_valid         (cc_valid),
      .cc_ready         (cc_ready),
      .cc_kind          (cc_kind),
      .cc_data          (cc_data),
      .page_release     (page_release),
      .idle             (comb_idle)
  );

  // ---------------------------------------------------------------------
  // Events

  class Event;
    int                   number;
    bit                   ctx;
    bit                   eight;
    bit                   recovery;
    bit [            7:0] cap;
    bit [           15:0] dcw;
    bit [`TAK_INFO_W-1:0] hdr_data;
    bit [`TAK_INFO_W-1:0] trl_data;
    bit [           15:0] hit_ss   [LAYERS] [HIT_CAP];
    bit [           15:0] hit_coord[LAYERS] [HIT_CAP];
    int                   hit_count[LAYERS];

    function void add_hit(int l, bit [15:0] ss, bit [15:0] coord);
      hit_ss[l][hit_count[l]] = ss;
      hit_coord[l][hit_count[l]] = coord;
      hit_count[l]++;
    endfunction
    bit [ 11:0] road_id  [$];
    bit [  7:0] road_map [$];
    bit [143:0] road_word[$];
  endclass

  typedef struct packed {
    bit         first;
    bit         last;
    bit [38:0]  road;
    bit [7:0]   hit_valid;
    bit [151:0] hits;
  } ch_beat_t;

  typedef struct packed {
    bit [1:0]   kind;
    bit [210:0] data;
  } cc_item_t;

  Event           events        [   $];
  ch_beat_t       ch_expect     [   $];
  cc_item_t       cc_expect     [   $];
  bit             release_expect[   $];
  bit       [7:0] sector_table  [4096];

  // Run settings
  string          mode;
  int             seed;
  int             ready_pct;
  int             rc_gap_pct;
  int             sm_gap_pct;
  int             event_count;

  // Statistics and coverage of the model
  int roads_total, roads_fit, roads_unfit, roads_majority, roads_road_hits;
  int roads_cap_cut, roads_odd, roads_layer_over, roads_trimmed, events_empty;
  int combs_total, roads_majority_off, roads_two_missing, hits_sibling, hits_collision;
  longint budget_cycles;
  longint first_beat_cycle = -1;
  longint last_beat_cycle = 0;

  function automatic int urand(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic bit ternary_match(bit [15:0] hit, bit [17:0] word, bit [1:0] width);
    int w = (width == 2'd3) ? 2 : int'(width);
    int mask = int'(word[17:16]) & ((1 << w) - 1);
    return ((int'(hit ^ word[15:0])) & ~mask) == 0;
  endfunction

  function automatic bit [8:0] bucket_of(bit [15:0] ss, bit [1:0] width);
    int w = (width == 2'd3) ? 2 : int'(width);
    return 9'(ss >> w);
  endfunction

  function automatic bit [7:0] active_of(Event e);
    return e.eight ? 8'hFF : 8'h3F;
  endfunction

  // Bitmap a bank would report for these words
  function automatic bit [7:0] bank_bitmap(Event e, bit [143:0] words);
    bit [7:0] map = 0;
    for (int l = 0; l < LAYERS; l++) begin
      if (!active_of(e) [l]) continue;
      for (int i = 0; i < e.hit_count[l]; i++) begin
        if (ternary_match(e.hit_ss[l][i], words[18*l+:18], e.dcw[2*l+:2])) map[l] = 1'b1;
      end
    end
    return map;
  endfunction

  // Expected CH and CC beats of one road; returns its combination count and
  // flags, or -1 when the road is unfit
  function automatic int expect_road(Event e, int r, output bit road_hits, output bit comb_cap);
    bit [7:0] active;
    bit [7:0] fired;
    bit [7:0] absent;
    int na;
    bit majority;
    int missing;
    int found[LAYERS][HIT_CAP];
    int found_count[LAYERS];
    int n[LAYERS];
    int k[LAYERS];
    int base[LAYERS];
    int digit[LAYERS];
    bit over;
    int sum;
    int spare;
    int total;
    int cap_eff;
    int ncomb;
    int nhits;
    int store_layer[16];
    int store_index[16];
    bit [103:0] comb_list[256];
    bit [38:0] road;
    cc_item_t item;

    active = active_of(e);
    fired = e.road_map[r] & active;
    absent = active & ~fired;
    na = $countones(absent);
    majority = (na == 1);
    road_hits = 0;
    comb_cap = 0;
    roads_total++;
    if (!(na == 0 || (majority && e.recovery))) begin
      roads_unfit++;
      if (majority) roads_majority_off++;
      else roads_two_missing++;
      return -1;
    end
    missing = 0;
    for (int l = 0; l < LAYERS; l++) if (absent[l]) missing = l;

    // Matching hits, newest first
    over = 0;
    sum  = 0;
    for (int l = 0; l < LAYERS; l++) begin
      found_count[l] = 0;
      if (fired[l]) begin
        for (int i = e.hit_count[l] - 1; i >= 0; i--) begin
          if (ternary_match(e.hit_ss[l][i], e.road_word[r][18*l+:18], e.dcw[2*l+:2])) begin
            found[l][found_count[l]] = i;
            found_count[l]++;
            if (e.hit_ss[l][i] != e.road_word[r][18*l+:16]) hits_sibling++;
          end else if (bucket_of(
                  e.hit_ss[l][i], e.dcw[2*l+:2]
              ) == bucket_of(
                  e.road_word[r][18*l+:16], e.dcw[2*l+:2]
              )) begin
            hits_collision++;
          end
        end
      end
      n[l] = (found_count[l] > 8) ? 8 : found_count[l];
      if (found_count[l] > 8) over = 1;
      sum += n[l];
    end

    // Fill rule
    spare = 16 - $countones(fired);
    for (int l = 0; l < LAYERS; l++) k[l] = n[l];
    if (sum > 16) begin
      for (int l = LAYERS - 1; l >= 0; l--) begin
        int extra;
        if (n[l] == 0) continue;
        extra = (n[l] - 1 < spare) ? n[l] - 1 : spare;
        k[l]  = 1 + extra;
        spare -= extra;
      end
      roads_trimmed++;
    end
    road_hits = over || (sum > 16);
    if (over) roads_layer_over++;

    nhits = 0;
    total = 1;
    for (int l = 0; l < LAYERS; l++) begin
      base[l] = nhits;
      for (int j = 0; j < k[l]; j++) begin
        store_layer[nhits+j] = l;
        store_index[nhits+j] = found[l][j];
      end
      nhits += k[l];
      if (fired[l]) total *= k[l];
    end
    if (total == 0) $fatal(1, "model: road %0d has a fired layer with no hit", r);
    cap_eff = (e.cap == 0) ? 256 : int'(e.cap);
    ncomb = (total > cap_eff) ? cap_eff : total;
    comb_cap = (total > cap_eff);
    roads_fit++;
    if (majority) roads_majority++;
    if (road_hits) roads_road_hits++;
    if (comb_cap) roads_cap_cut++;
    if (ncomb % 2) roads_odd++;
    combs_total += ncomb;

    // CH beats
    road = {
      nhits[4:0],
      comb_cap,
      road_hits,
      missing[2:0],
      majority,
      fired,
      sector_table[e.road_id[r]],
      e.road_id[r]
    };
    for (int b = 0; b * 8 < nhits; b++) begin
      ch_beat_t beat;
      beat.first = (b == 0);
      beat.last = ((b + 1) * 8 >= nhits);
      beat.road = road;
      beat.hit_valid = 0;
      beat.hits = 0;
      for (int h = 0; h < 8; h++) begin
        int p = 8 * b + h;
        if (p < nhits) begin
          int l = store_layer[p];
          beat.hit_valid[h]   = 1'b1;
          beat.hits[19*h+:19] = {l[2:0], e.hit_coord[l][store_index[p]]};
        end
      end
      ch_expect.push_back(beat);
    end

    // Combinations, odometer with the highest layer fastest
    for (int l = 0; l < LAYERS; l++) digit[l] = 0;
    for (int c = 0; c < ncomb; c++) begin
      bit [103:0] comb = 0;
      for (int l = 0; l < LAYERS; l++) begin
        if (fired[l]) begin
          int p = base[l] + digit[l];
          int hidx = store_index[p];
          comb[13*l+:13] = {hidx[7:0], p[3:0], 1'b1};
        end
      end
      comb_list[c] = comb;
      for (int l = LAYERS - 1; l >= 0; l--) begin
        if (!fired[l]) continue;
        digit[l]++;
        if (digit[l] < k[l]) break;
        digit[l] = 0;
      end
    end
    for (int c = 0; c < ncomb; c += 2) begin
      bit two = (c + 1 < ncomb);
      item.kind = `TAK_K_DATA;
      item.data = 0;
      item.data[0] = 1'b1;
      item.data[1] = two;
      item.data[2] = (c + 2 >= ncomb);
      item.data[3+:104] = comb_list[c];
      if (two) item.data[107+:104] = comb_list[c+1];
      cc_expect.push_back(item);
    end

    budget_cycles += ((nhits + 7) / 8 > (ncomb + 1) / 2) ? (nhits + 7) / 8 : (ncomb + 1) / 2;
    return ncomb;
  endfunction

  // Expected CH, CC and page release of one event
  function automatic void expect_event(Event e);
    int unfit;
    int combs;
    int ncomb;
    bit flag_hits;
    bit flag_cap;
    bit road_hits;
    bit comb_cap;
    bit [`TAK_INFO_W-1:0] trl;
    cc_item_t item;

    item.kind = `TAK_K_HDR;
    item.data = {67'd0, e.hdr_data};
    cc_expect.push_back(item);
    if (e.road_id.size() == 0) events_empty++;

    unfit = 0;
    combs = 0;
    flag_hits = 0;
    flag_cap = 0;
    foreach (e.road_id[r]) begin
      ncomb = expect_road(e, r, road_hits, comb_cap);
      if (ncomb < 0) begin
        unfit++;
      end else begin
        combs += ncomb;
        flag_hits |= road_hits;
        flag_cap |= comb_cap;
      end
    end

    trl = e.trl_data;
    trl[`TAK_T_ROADS_UNFIT] = unfit[12:0];
    trl[`TAK_T_COMBS] = (combs > 65535) ? 16'hFFFF : combs[15:0];
    trl[`TAK_F_ROAD_HITS] = trl[`TAK_F_ROAD_HITS] | flag_hits;
    trl[`TAK_F_COMB_CAP] = trl[`TAK_F_COMB_CAP] | flag_cap;
    item.kind = `TAK_K_TRL;
    item.data = {67'd0, trl};
    cc_expect.push_back(item);
    release_expect.push_back(e.ctx);
  endfunction

  // ---------------------------------------------------------------------
  // Event generation

  function automatic Event new_event(int number);
    Event e;
    e = new();
    e.number = number;
    e.ctx = number[0];
    e.eight = ($urandom % 4) != 0;
    e.recovery = $urandom % 2;
    case ($urandom % 8)
      0: e.cap = 1;
      1: e.cap = 2;
      2: e.cap = 3;
      3: e.cap = 5;
      4: e.cap = 0;
      default: e.cap = 16;
    endcase
    e.dcw = $urandom;
    return e;
  endfunction

  function automatic void finish_event(Event e);
    bit [63:0] desc = {$urandom, $urandom};
    desc[`TAK_D_TAG] = e.number[7:0];
    desc[`TAK_D_CTX] = e.ctx;
    desc[`TAK_D_EIGHT] = e.eight;
    desc[`TAK_D_RECOVERY_EN] = e.recovery;
    desc[`TAK_D_CAP] = e.cap;
    desc[`TAK_D_DCW] = e.dcw;
    e.hdr_data = {$urandom, $urandom, 16'($urandom), desc};
    e.trl_data = {16'($urandom), $urandom, $urandom, $urandom, $urandom};
  endfunction

  // Hits of a layer in clusters: exact copies, don't-care siblings and bucket
  // collisions (equal in the low eleven bits, so equal bucket at every width)
  function automatic void random_hits(Event e, int l, int count, int clusters);
    bit [15:0] pool[16];
    for (int c = 0; c < clusters; c++) pool[c] = $urandom;
    for (int i = 0; i < count; i++) begin
      bit [15:0] ss = pool[urand(0, clusters-1)];
      case ($urandom % 10)
        0, 1: ss = ss ^ 16'(urand(1, 3));
        2, 3: ss = ss ^ (16'(urand(1, 31)) << 11);
        default: ;
      endcase
      e.add_hit(l, ss, 16'($urandom));
    end
  endfunction

  function automatic bit [143:0] random_words(Event e, int miss_pct);
    bit [143:0] words;
    for (int l = 0; l < LAYERS; l++) begin
      bit [31:0] bits = $urandom;
      bit [17:0] word = bits[17:0];
      if (e.hit_count[l] > 0 && urand(1, 100) > miss_pct) begin
        word[15:0] = e.hit_ss[l][urand(0, e.hit_count[l]-1)];
        if ($urandom % 6 == 0) word[15:0] = word[15:0] ^ 16'(urand(0, 3));
      end
      words[18*l+:18] = word;
    end
    return words;
  endfunction

  function automatic void add_road(Event e, bit [143:0] words);
    bit [11:0] id = e.road_id.size() ? e.road_id[$] + 12'(urand(1, 20)) : 12'(urand(0, 200));
    e.road_id.push_back(id);
    e.road_word.push_back(words);
    e.road_map.push_back(bank_bitmap(e, words));
  endfunction

  function automatic void random_event(Event e);
    int layers = e.eight ? 8 : 6;
    int roads;
    for (int l = 0; l < layers; l++) begin
      case ($urandom % 6)
        0: random_hits(e, l, urand(0, 60), urand(1, 3));
        1: random_hits(e, l, urand(1, 4), 1);
        default: random_hits(e, l, urand(1, 24), urand(1, 12));
      endcase
    end
    roads = ($urandom % 8 == 0) ? 0 : urand(1, 16);
    for (int r = 0; r < roads; r++) begin
      add_road(e, random_words(e, ($urandom % 3 == 0) ? 20 : 3));
    end
  endfunction

  // 260 roads of 256 combinations each, so the event's COMBS count saturates
  function automatic void combs_sat_event(Event e);
    bit [15:0] ss[LAYERS];
    bit [ 1:0] dc[LAYERS];
    e.eight = 1;
    e.recovery = 0;
    e.cap = 0;
    e.dcw = 0;
    for (int l = 0; l < LAYERS; l++) begin
      ss[l] = $urandom;
      dc[l] = 0;
      repeat (2) e.add_hit(l, ss[l], 16'($urandom));
    end
    for (int r = 0; r < 260; r++) begin
      e.road_id.push_back(12'(r));
      e.road_word.push_back(words_of(ss, dc));
      e.road_map.push_back(bank_bitmap(e, words_of(ss, dc)));
    end
  endfunction

  // Words equal to one stored superstrip on every layer, with don't-care bits
  function automatic bit [143:0] words_of(bit [15:0] ss[LAYERS], bit [1:0] dc[LAYERS]);
    bit [143:0] words;
    for (int l = 0; l < LAYERS; l++) words[18*l+:18] = {dc[l], ss[l]};
    return words;
  endfunction

  // Directed events, one case each
  function automatic void directed_event(Event e, int which);
    bit [15:0] ss[LAYERS];
    bit [ 1:0] dc[LAYERS];
    e.eight = 1;
    e.recovery = 1;
    e.cap = 16;
    e.dcw = 0;
    for (int l = 0; l < LAYERS; l++) begin
      ss[l] = $urandom;
      dc[l] = 0;
    end
    case (which)
      // No roads at all
      0: for (int l = 0; l < LAYERS; l++) e.add_hit(l, ss[l], 16'($urandom));
      // Long chain: 100 hits of one superstrip on layer 2
      1: begin
        for (int l = 0; l < LAYERS; l++) e.add_hit(l, ss[l], 16'($urandom));
        for (int i = 0; i < 99; i++) e.add_hit(2, ss[2], 16'($urandom));
        add_road(e, words_of(ss, dc));
      end
      // Don't-care siblings at widths 1, 2 and 3 (acting as 2), masks of 0 to 2 bits
      2: begin
        e.dcw = 16'b11_10_01_10_01_10_01_00;
        for (int l = 0; l < LAYERS; l++) begin
          for (int v = 0; v < 4; v++) e.add_hit(l, ss[l] ^ 16'(v), 16'($urandom));
        end
        for (int m = 0; m < 4; m++) begin
          for (int l = 0; l < LAYERS; l++) dc[l] = 2'(m + l);
          add_road(e, words_of(ss, dc));
        end
      end
      // Bucket collisions: equal low bits, different superstrips
      3: begin
        e.dcw = 16'b10_01_00_10_01_00_10_01;
        for (int l = 0; l < LAYERS; l++) begin
          for (int v = 0; v < 6; v++) e.add_hit(l, ss[l] ^ (16'(v) << 11), 16'($urandom));
          e.add_hit(l, ss[l], 16'($urandom));
        end
        add_road(e, words_of(ss, dc));
        ss[3] = ss[3] ^ (16'd2 << 11);
        add_road(e, words_of(ss, dc));
      end
      // Odd combination count: three hits on one layer
      4: begin
        for (int l = 0; l < LAYERS; l++) e.add_hit(l, ss[l], 16'($urandom));
        e.add_hit(5, ss[5], 16'($urandom));
        e.add_hit(5, ss[5], 16'($urandom));
        add_road(e, words_of(ss, dc));
      end
      // Cap cut: 2 x 2 x 2 combinations with cap 5
      5: begin
        e.cap = 5;
        for (int l = 0; l < LAYERS; l++) begin
          e.add_hit(l, ss[l], 16'($urandom));
          if (l < 3) e.add_hit(l, ss[l], 16'($urandom));
        end
        add_road(e, words_of(ss, dc));
      end
      // Majority roads with recovery on, then off, and a road missing two layers
      6, 7: begin
        e.recovery = (which == 6);
        for (int l = 0; l < LAYERS; l++) if (l != 4) e.add_hit(l, ss[l], 16'($urandom));
        e.add_hit(4, ss[4] ^ 16'h0100, 16'($urandom));
        add_road(e, words_of(ss, dc));
        e.add_hit(6, ss[6], 16'($urandom));
        ss[1] = ~ss[1];
        add_road(e, words_of(ss, dc));
      end
      // Six-layer event with a majority road
      8: begin
        e.eight = 0;
        for (int l = 0; l < 6; l++) if (l != 0) e.add_hit(l, ss[l], 16'($urandom));
        e.add_hit(3, ss[3], 16'($urandom));
        add_road(e, words_of(ss, dc));
      end
      // Three hits on each of eight layers, cap 4
      default: trim_event(e);
    endcase
  endfunction

  // A road with three hits on each of eight layers and cap 4
  function automatic void trim_event(Event e);
    bit [143:0] words = 0;
    e.eight = 1;
    e.cap   = 4;
    e.dcw   = 0;
    for (int l = 0; l < LAYERS; l++) begin
      bit [15:0] ss = $urandom;
      for (int i = 0; i < 3; i++) e.add_hit(l, ss, 16'($urandom));
      words[18*l+:18] = {2'b00, ss};
    end
    add_road(e, words);
  endfunction

  // Rate case: 64 hits per layer in separate buckets, every road with 4
  // combinations, taken from one layer of 4 hits or two layers of 2 hits
  // (split 0 and 1). Split 2 gives one hit per layer and one combination.
  // Split 3 is split 0 with a second layer whose chain holds 4 hits of which
  // only one matches, so two engines walk 4 hits per road.
  function automatic void rate_event(Event e, int split);
    bit [15:0] groups[LAYERS][16];
    bit [15:0] singles[LAYERS][32];
    bit [15:0] unused[LAYERS];
    int group_size = (split == 1 || split == 2) ? 2 : 4;
    int group_count = 32 / group_size;
    e.eight = 1;
    e.recovery = 1;
    e.cap = 16;
    e.dcw = 0;
    for (int l = 0; l < LAYERS; l++) begin
      bit [8:0] keys[512];
      bit [15:0] order_ss[64];
      int fill = 0;
      for (int i = 0; i < 512; i++) keys[i] = i[8:0];
      keys.shuffle();
      for (int g = 0; g < group_count; g++) begin
        groups[l][g] = {7'($urandom), keys[g]};
        for (int i = 0; i < group_size; i++) begin
          // Split 3: the upper groups hold one hit and three bucket colliders
          if (split == 3 && g >= group_count / 2 && i > 0) begin
            order_ss[fill++] = groups[l][g] ^ (16'(i) << 11);
          end else begin
            order_ss[fill++] = groups[l][g];
          end
        end
      end
      for (int s = 0; s < 32; s++) begin
        singles[l][s] = {7'($urandom), keys[16+s]};
        order_ss[fill++] = singles[l][s];
      end
      unused[l] = {7'($urandom), keys[48]};
      order_ss.shuffle();
      for (int i = 0; i < 64; i++) e.add_hit(l, order_ss[i], 16'($urandom));
    end
    for (int r = 0; r < 128; r++) begin
      bit [143:0] words = 0;
      int x = urand(0, 7);
      int y = (x + urand(1, 7)) % 8;
      int m = -1;
      if (!split && ($urandom % 4 == 0)) m = (x + urand(1, 7)) % 8;
      for (int l = 0; l < LAYERS; l++) begin
        bit [15:0] ss = singles[l][urand(0, 31)];
        if ((split == 0 && l == x) || (split == 1 && (l == x || l == y))) begin
          ss = groups[l][urand(0, group_count-1)];
        end
        if (split == 3 && l == x) ss = groups[l][urand(0, group_count/2-1)];
        if (split == 3 && l == y) ss = groups[l][urand(group_count/2, group_count-1)];
        if (l == m) ss = unused[l];
        words[18*l+:18] = {2'b00, ss};
      end
      add_road(e, words);
    end
  endfunction

  // ---------------------------------------------------------------------
  // Drivers

  bit page_busy[2];
  int sm_done = 0;
  int rc_done = 0;
  bit abort = 0;
  bit hold_ready = 0;

  task automatic sm_drive();
    foreach (events[n]) begin
      Event e;
      int   next [LAYERS];
      bit   more;
      e = events[n];
      while (page_busy[e.ctx] && !abort) @(negedge clk);
      if (abort) return;
      // The first event after a flush or reset goes out at once
      if (n != 0) repeat (urand(0, 3)) @(negedge clk);
      page_busy[e.ctx] = 1'b1;
      sm_valid = 1'b1;
      sm_kind = `TAK_K_HDR;
      sm_lane_valid = 0;
      sm_data = 0;
      sm_data[`TAK_INFO_W-1:0] = e.hdr_data;
      @(negedge clk);
      for (int l = 0; l < LAYERS; l++) next[l] = 0;
      do begin
        more = 0;
        sm_valid = 1'b0;
        sm_kind = `TAK_K_DATA;
        sm_lane_valid = 0;
        sm_data = {8{$urandom}};
        for (int l = 0; l < LAYERS; l++) begin
          if (next[l] < e.hit_count[l] && urand(1, 100) > sm_gap_pct) begin
            sm_lane_valid[l]  = 1'b1;
            sm_data[32*l+:32] = {e.hit_ss[l][next[l]], e.hit_coord[l][next[l]]};
            next[l]++;
          end
          if (next[l] < e.hit_count[l]) more = 1;
        end
        sm_valid = |sm_lane_valid;
        @(negedge clk);
      end while (more && !abort);
      if (abort) begin
        sm_valid = 1'b0;
        return;
      end
      sm_valid = 1'b1;
      sm_kind = `TAK_K_TRL;
      sm_lane_valid = 0;
      sm_data = 0;
      @(negedge clk);
      sm_valid = 1'b0;
      sm_done  = n + 1;
    end
  endtask

  task automatic rc_send(bit [1:0] kind, bit [`TAK_ROAD_ITEM_W-1:0] data);
    while (urand(
        1, 100
    ) <= rc_gap_pct && !abort) begin
      rc_valid = 1'b0;
      @(negedge clk);
    end
    if (abort) return;
    rc_valid = 1'b1;
    rc_kind  = kind;
    rc_data  = data;
    @(posedge clk);
    while (!rc_ready && !abort) @(posedge clk);
    // A cut keeps the item offered until the flush or reset
    if (!rc_ready) return;
    @(negedge clk);
    rc_valid = 1'b0;
    rc_data  = {6{$urandom}};
  endtask

  task automatic rc_drive();
    foreach (events[n]) begin
      Event e;
      e = events[n];
      // Hits are readable three cycles after their SM beat
      while (sm_done <= n && !abort) @(negedge clk);
      if (abort) return;
      repeat (3) @(negedge clk);
      rc_send(`TAK_K_HDR, {20'd0, e.hdr_data});
      foreach (e.road_id[r]) begin
        if (abort) return;
        rc_send(`TAK_K_DATA, {e.road_word[r], e.road_map[r], e.road_id[r]});
      end
      if (abort) return;
      rc_send(`TAK_K_TRL, {20'd0, e.trl_data});
      rc_done = n + 1;
    end
  endtask

  // ---------------------------------------------------------------------
  // Monitors

  int ch_beats_seen = 0;
  int cc_items_seen = 0;
  int ch_roads_done = 0;
  int cc_roads_started = 0;
  bit cc_in_road = 0;
  int releases_seen = 0;
  int errors = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      // CC items in order; a road's combinations only after its hits
      if (cc_valid && cc_ready) begin
        cc_item_t want;
        if (cc_expect.size() == 0) begin
          $error("CC item with none expected: kind %0d", cc_kind);
          errors++;
        end else begin
          want = cc_expect.pop_front();
          if (cc_kind != want.kind || cc_data !== want.data) begin
            $error("CC item %0d: kind %0d data %h, expected kind %0d data %h", cc_items_seen,
                   cc_kind, cc_data, want.kind, want.data);
            errors++;
          end
        end
        if (cc_kind == `TAK_K_DATA) begin
          if (!cc_in_road) begin
            if (ch_roads_done <= cc_roads_started) begin
              $error("CC road %0d started before its CH beats were accepted", cc_roads_started);
              errors++;
            end
            cc_roads_started++;
          end
          cc_in_road = !cc_data[2];
          last_beat_cycle = cycle;
        end
        cc_items_seen++;
      end

      if (ch_valid && ch_ready) begin
        ch_beat_t want;
        if (first_beat_cycle < 0) first_beat_cycle = cycle;
        if (ch_expect.size() == 0) begin
          $error("CH beat with none expected");
          errors++;
        end else begin
          want = ch_expect.pop_front();
          if (ch_first != want.first || ch_last != want.last || ch_road !== want.road ||
              ch_hit_valid != want.hit_valid) begin
            $error("CH beat %0d: first %b last %b road %h valid %b, expected %b %b %h %b",
                   ch_beats_seen, ch_first, ch_last, ch_road, ch_hit_valid, want.first, want.last,
                   want.road, want.hit_valid);
            errors++;
          end
          for (int h = 0; h < 8; h++) begin
            if (want.hit_valid[h] && ch_hit[19*h+:19] !== want.hits[19*h+:19]) begin
              $error("CH beat %0d hit %0d: %h, expected %h", ch_beats_seen, h, ch_hit[19*h+:19],
                     want.hits[19*h+:19]);
              errors++;
            end
          end
        end
        if (ch_last) ch_roads_done++;
        ch_beats_seen++;
      end

      if (page_release != 2'b00) begin
        bit want;
        if (release_expect.size() == 0 || page_release == 2'b11) begin
          $error("unexpected page release %b", page_release);
          errors++;
        end else begin
          want = release_expect.pop_front();
          if (page_release != (want ? 2'b10 : 2'b01)) begin
            $error("page release %b, expected page %0d", page_release, want);
            errors++;
          end
        end
        if (page_release[0]) page_busy[0] = 1'b0;
        if (page_release[1]) page_busy[1] = 1'b0;
        releases_seen++;
      end
      if (errors > 20) $fatal(1, "too many errors");
    end
  end

  // Output backpressure
  always @(negedge clk) begin
    ch_ready <= !hold_ready && (urand(1, 100) <= ready_pct);
    cc_ready <= !hold_ready && (urand(1, 100) <= ready_pct);
  end

  // ---------------------------------------------------------------------
  // Test

  int batches = 1;
  int cuts = 0;

  task automatic load_sectors();
    for (int a = 0; a < 4096; a++) begin
      sector_table[a] = $urandom;
      sec_wr_en = 1'b1;
      sec_wr_addr = a[11:0];
      sec_wr_data = sector_table[a];
      @(negedge clk);
    end
    sec_wr_en = 1'b0;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("mode=%s", mode)) mode = "mixed";
    if (!$value$plusargs("ready_pct=%d", ready_pct)) ready_pct = 70;
    if (!$value$plusargs("rc_gap_pct=%d", rc_gap_pct)) rc_gap_pct = 20;
    if (!$value$plusargs("sm_gap_pct=%d", sm_gap_pct)) sm_gap_pct = 20;
    if (!$value$plusargs("events=%d", event_count)) event_count = 60;
    void'($urandom(seed));

    rst_n = 1'b0;
    dp_flush_next = 1'b0;
    sm_valid = 1'b0;
    sm_kind = 0;
    sm_lane_valid = 0;
    sm_data = 0;
    rc_valid = 1'b0;
    rc_kind = 0;
    rc_data = 0;
    sec_wr_en = 1'b0;
    sec_wr_addr = 0;
    sec_wr_data = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    load_sectors();

    // Flush and reset runs cut every batch but the last in mid-traffic
    if (mode == "flush" || mode == "reset") batches = 4;
    for (int batch = 0; batch < batches; batch++) begin
      int cut_at;
      bit cut;
      cut = (batch < batches - 1) && (batches > 1);
      events.delete();
      sm_done = 0;
      rc_done = 0;
      abort   = 0;
      for (int n = 0; n < event_count; n++) begin
        Event e;
        e = new_event(n);
        if (mode == "rate1" || mode == "rate2" || mode == "rate0" || mode == "rate3") begin
          rate_event(e, (mode == "rate2") ? 1 : (mode == "rate0") ? 2 : (mode == "rate3") ? 3 : 0);
        end else if (mode == "directed") begin
          directed_event(e, n % 10);
        end else if (mode == "combs_sat") begin
          combs_sat_event(e);
        end else if (n % 10 == 3) begin
          trim_event(e);
        end else begin
          random_event(e);
        end
        finish_event(e);
        events.push_back(e);
        expect_event(e);
      end
      cut_at = cc_items_seen + urand(1, cc_expect.size() / 2);

      fork
        sm_drive();
        rc_drive();
        if (cut) begin
          while (cc_items_seen < cut_at) @(negedge clk);
          abort = 1'b1;
          hold_ready = 1'b1;
        end
      join

      if (cut) begin
        // Cut in mid-traffic: hold the streams, pulse flush or reset, drop
        // what was in flight, and start the next batch in the next cycle.
        // The units take the flush one cycle after dp_flush_next.
        @(negedge clk);
        sm_valid   = 1'b0;
        rc_valid   = 1'b0;
        hold_ready = 1'b1;
        ch_ready   = 1'b0;
        cc_ready   = 1'b0;
        if (mode == "flush") dp_flush_next = 1'b1;
        else rst_n = 1'b0;
        @(negedge clk);
        dp_flush_next = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
        hold_ready = 1'b0;
        cuts++;
        $display("batch %0d cut by %s at cycle %0d after %0d CC items", batch, mode, cycle,
                 cc_items_seen);
        ch_expect.delete();
        cc_expect.delete();
        release_expect.delete();
        page_busy[0] = 1'b0;
        page_busy[1] = 1'b0;
        ch_roads_done = 0;
        cc_roads_started = 0;
        cc_in_road = 0;
        if (!hitbuf_idle || !comb_idle) begin
          $error("units not idle after the cut: hitbuf %b comb %b", hitbuf_idle, comb_idle);
          errors++;
        end
        if (mode == "reset") load_sectors();
        continue;
      end

      while (cc_expect.size() != 0 || ch_expect.size() != 0 || release_expect.size() != 0)
      @(negedge clk);
    end

    repeat (10) @(negedge clk);
    if (!hitbuf_idle || !comb_idle) begin
      $error("units not idle at the end: hitbuf %b comb %b", hitbuf_idle, comb_idle);
      errors++;
    end

    $display("events %0d, roads %0d: fit %0d, unfit %0d, majority %0d, road-hits %0d, cap cut %0d",
             event_count, roads_total, roads_fit, roads_unfit, roads_majority, roads_road_hits,
             roads_cap_cut);
    $display("layer over 8 %0d, trimmed to 16 %0d, odd combinations %0d, events without roads %0d",
             roads_layer_over, roads_trimmed, roads_odd, events_empty);
    $display("majority with recovery off %0d, two or more missing %0d", roads_majority_off,
             roads_two_missing);
    $display("don't-care sibling hits %0d, bucket collision hits %0d", hits_sibling,
             hits_collision);
    $display("CH beats %0d, CC items %0d, combinations %0d, page releases %0d", ch_beats_seen,
             cc_items_seen, combs_total, releases_seen);

    if (mode == "rate1" || mode == "rate2" || mode == "rate0" || mode == "rate3") begin
      real measured;
      real budget;
      measured = real'(last_beat_cycle - first_beat_cycle + 1) / real'(roads_fit);
      budget   = real'(budget_cycles) / real'(roads_fit);
      $display("throughput: %0.3f cycles per road, budget %0.3f (%0d roads)", measured, budget,
               roads_fit);
      if (measured > 1.10 * budget) begin
        $error("throughput: %0.3f cycles per road exceeds the budget %0.3f by more than 10%%",
               measured, budget);
        errors++;
      end
    end else if (mode == "mixed") begin
      if (roads_unfit == 0 || roads_majority == 0 || roads_road_hits == 0 || roads_cap_cut == 0 ||
          roads_odd == 0 || roads_layer_over == 0 || roads_trimmed == 0 || events_empty == 0 ||
          roads_majority_off == 0 || roads_two_missing == 0 || hits_sibling == 0 ||
          hits_collision == 0) begin
        $error("stimulus missed a case");
        errors++;
      end
    end

    if ((mode == "flush" || mode == "reset") && cuts != batches - 1) begin
      $error("only %0d of %0d cuts happened", cuts, batches - 1);
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
