// Testbench of tak_hitbuf: insertion and chain walks against a model, page release
`include "tak_defs.vh"

module tb_tak_hitbuf;

  localparam int LAYERS = 8;
  localparam int HEAD_W = 18;
  localparam int HIT_W = 41;

  bit clk = 1'b0;
  always #5 clk = ~clk;

  logic   rst_n;
  logic   dp_flush_next;
  longint cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 2000000) $fatal(1, "watchdog: cycle budget exceeded");
  end

  logic                            sm_valid;
  logic [         `TAK_KIND_W-1:0] sm_kind;
  logic [              LAYERS-1:0] sm_lane_valid;
  logic [    LAYERS*`TAK_SL_W-1:0] sm_data;
  logic [              LAYERS-1:0] hb_head_rd_en;
  logic [              LAYERS-1:0] hb_head_rd_page;
  logic [LAYERS*`TAK_BUCKET_W-1:0] hb_head_rd_bucket;
  logic [       LAYERS*HEAD_W-1:0] hb_head_rd_data;
  logic [            LAYERS*2-1:0] hb_hit_rd_en;
  logic [            LAYERS*2-1:0] hb_hit_rd_page;
  logic [LAYERS*2*`TAK_HIDX_W-1:0] hb_hit_rd_addr;
  logic [      LAYERS*2*HIT_W-1:0] hb_hit_rd_data;
  logic [                     1:0] page_release;
  logic                            idle;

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
      .idle             (idle)
  );

  // Event contents, one slot per page
  bit     [15:0] hit_ss            [2] [LAYERS] [256];
  bit     [15:0] hit_coord         [2] [LAYERS] [256];
  int            hit_count         [2] [LAYERS];
  bit     [15:0] dcw               [2];
  int            errors = 0;
  int            chains_walked = 0;
  int            hits_walked = 0;
  int            longest = 0;
  longint        hits_written = 0;
  longint        write_cycles = 0;

  function automatic int urand(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic bit [8:0] bucket_of(bit [15:0] ss, bit [1:0] width);
    int w = (width == 2'd3) ? 2 : int'(width);
    return 9'(ss >> w);
  endfunction

  // Hits of one event: a few hot buckets hit back to back, don't-care
  // siblings and superstrips that collide in the low key bits
  task automatic make_event(int page);
    dcw[page] = $urandom;
    for (int l = 0; l < LAYERS; l++) begin
      bit [15:0] pool[8];
      int count = urand(0, 3) == 0 ? 256 : urand(0, 120);
      for (int c = 0; c < 8; c++) pool[c] = $urandom;
      hit_count[page][l] = count;
      for (int i = 0; i < count; i++) begin
        bit [15:0] ss;
        case ($urandom % 6)
          0: ss = $urandom;
          1: ss = pool[urand(0, 7)] ^ 16'(urand(1, 3));
          2: ss = pool[urand(0, 7)] ^ (16'(urand(1, 31)) << 11);
          default: ss = pool[urand(0, 1)];
        endcase
        hit_ss[page][l][i] = ss;
        hit_coord[page][l][i] = $urandom;
      end
    end
  endtask

  task automatic write_event(int page, int gap_pct);
    int next [LAYERS];
    bit more;
    sm_valid = 1'b1;
    sm_kind = `TAK_K_HDR;
    sm_lane_valid = 0;
    sm_data = {8{$urandom}};
    sm_data[`TAK_D_CTX] = page[0];
    sm_data[`TAK_D_DCW] = dcw[page];
    @(negedge clk);
    for (int l = 0; l < LAYERS; l++) next[l] = 0;
    do begin
      more = 0;
      sm_kind = `TAK_K_DATA;
      sm_lane_valid = 0;
      sm_data = {8{$urandom}};
      for (int l = 0; l < LAYERS; l++) begin
        if (next[l] < hit_count[page][l] && urand(1, 100) > gap_pct) begin
          sm_lane_valid[l]  = 1'b1;
          sm_data[32*l+:32] = {hit_ss[page][l][next[l]], hit_coord[page][l][next[l]]};
          next[l]++;
          hits_written++;
        end
        if (next[l] < hit_count[page][l]) more = 1;
      end
      sm_valid = |sm_lane_valid;
      write_cycles++;
      @(negedge clk);
    end while (more);
    sm_valid = 1'b1;
    sm_kind = `TAK_K_TRL;
    sm_lane_valid = 0;
    @(negedge clk);
    sm_valid = 1'b0;
  endtask

  // Walk one bucket of one layer two hits per cycle and compare with the model
  task automatic walk(int page, int l, bit [8:0] bucket);
    int want[$];
    int seen[$];
    bit [HEAD_W-1:0] head;
    bit pend_a, pend_b;
    bit [7:0] addr_a, addr_b;
    for (int i = hit_count[page][l] - 1; i >= 0; i--) begin
      if (bucket_of(hit_ss[page][l][i], dcw[page][2*l+:2]) == bucket) want.push_back(i);
    end

    hb_head_rd_en[l] = 1'b1;
    hb_head_rd_page[l] = page[0];
    hb_head_rd_bucket[9*l+:9] = bucket;
    @(negedge clk);
    hb_head_rd_en[l] = 1'b0;
    head = hb_head_rd_data[HEAD_W*l+:HEAD_W];
    pend_a = head[8];
    pend_b = head[17];
    addr_a = head[7:0];
    addr_b = head[16:9];
    if (pend_b && !pend_a) begin
      $error("layer %0d bucket %0d: second pointer without the first", l, bucket);
      errors++;
    end
    while (pend_a || pend_b) begin
      bit [HIT_W-1:0] data_a, data_b;
      hb_hit_rd_en[2*l] = pend_a;
      hb_hit_rd_en[2*l+1] = pend_b;
      hb_hit_rd_page[2*l] = page[0];
      hb_hit_rd_page[2*l+1] = page[0];
      hb_hit_rd_addr[16*l+:8] = addr_a;
      hb_hit_rd_addr[16*l+8+:8] = addr_b;
      @(negedge clk);
      hb_hit_rd_en[2*l] = 1'b0;
      hb_hit_rd_en[2*l+1] = 1'b0;
      data_a = hb_hit_rd_data[HIT_W*2*l+:HIT_W];
      data_b = hb_hit_rd_data[HIT_W*(2*l+1)+:HIT_W];
      if (pend_a) begin
        seen.push_back(addr_a);
        if (data_a[31:0] != {hit_ss[page][l][addr_a], hit_coord[page][l][addr_a]}) begin
          $error("layer %0d hit %0d: copy a holds %h", l, addr_a, data_a[31:0]);
          errors++;
        end
      end
      if (pend_b) begin
        seen.push_back(addr_b);
        if (data_b[31:0] != {hit_ss[page][l][addr_b], hit_coord[page][l][addr_b]}) begin
          $error("layer %0d hit %0d: copy b holds %h", l, addr_b, data_b[31:0]);
          errors++;
        end
      end
      addr_a = data_a[39:32];
      addr_b = data_b[39:32];
      pend_a = pend_a && data_a[40];
      pend_b = pend_b && data_b[40];
      if (seen.size() > 256) break;
    end
    if (seen != want) begin
      $error("layer %0d bucket %0d: chain of %0d hits, expected %0d", l, bucket, seen.size(),
             want.size());
      errors++;
    end
    chains_walked++;
    hits_walked += seen.size();
    if (seen.size() > longest) longest = seen.size();
  endtask

  // Walk every bucket that holds hits, and a few that do not
  task automatic read_event(int page);
    for (int l = 0; l < LAYERS; l++) begin
      bit used[512];
      for (int b = 0; b < 512; b++) used[b] = 1'b0;
      for (int i = 0; i < hit_count[page][l]; i++) begin
        used[bucket_of(hit_ss[page][l][i], dcw[page][2*l+:2])] = 1'b1;
      end
      for (int b = 0; b < 512; b++) begin
        if (used[b] || ($urandom % 32 == 0)) walk(page, l, 9'(b));
      end
    end
  endtask

  task automatic release_page(int page);
    page_release = page[0] ? 2'b10 : 2'b01;
    @(negedge clk);
    page_release = 2'b00;
  endtask

  int seed;
  int events;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("events=%d", events)) events = 12;
    void'($urandom(seed));
    rst_n = 1'b0;
    dp_flush_next = 1'b0;
    sm_valid = 1'b0;
    sm_kind = 0;
    sm_lane_valid = 0;
    sm_data = 0;
    hb_head_rd_en = 0;
    hb_head_rd_page = 0;
    hb_head_rd_bucket = 0;
    hb_hit_rd_en = 0;
    hb_hit_rd_page = 0;
    hb_hit_rd_addr = 0;
    page_release = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // The first write goes in the first cycle after reset; then event n+1 is
    // written into one page while event n is read from the other
    make_event(0);
    write_event(0, 0);
    for (int n = 1; n <= events; n++) begin
      int page;
      page = n % 2;
      make_event(page);
      repeat (3) @(negedge clk);
      fork
        write_event(page, (n % 3 == 0) ? 0 : 30);
        read_event(1 - page);
      join
      release_page(1 - page);
    end
    repeat (3) @(negedge clk);
    read_event(events % 2);

    // After release every bucket of the page is empty again
    release_page(events % 2);
    for (int l = 0; l < LAYERS; l++) hit_count[events%2][l] = 0;
    read_event(events % 2);

    // Flush with a page busy, then a write in the next cycle. The unit takes the flush one
    // cycle after dp_flush_next.
    make_event(0);
    write_event(0, 0);
    dp_flush_next = 1'b1;
    @(negedge clk);
    dp_flush_next = 1'b0;
    if (idle) begin
      $error("hitbuf idle ahead of its flush cycle");
      errors++;
    end
    @(negedge clk);
    if (!idle) begin
      $error("hitbuf not idle after flush");
      errors++;
    end
    make_event(0);
    write_event(0, 0);
    repeat (3) @(negedge clk);
    read_event(0);

    $display("chains walked %0d, hits walked %0d, longest chain %0d", chains_walked, hits_walked,
             longest);
    $display("write rate: %0d hits in %0d cycles", hits_written, write_cycles);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
