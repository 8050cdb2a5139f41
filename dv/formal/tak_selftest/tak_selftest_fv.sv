// Self-test engine at 16 patterns, against a narrowed copy, a bank record and an abstract readout
`include "tak_defs.vh"

// Yosys checks an assertion of a clocked block on the values before the edge, a step late, which
// would cost the induction a step. The proof checks in the cycle itself, and simulation at the
// edge, before the stimulus of the next cycle arrives.
`ifdef FORMAL
`define CHECK_NOW always @*
`else
`define CHECK_NOW always @(posedge clk)
`endif

module tak_selftest_fv (
    input wire        clk,
    input wire        rst_n,
    input wire        dp_flush_next,
    input wire        run_set,
    input wire        start_allow,
    input wire        next_ctx,
    // SELFTEST_CTRL writes and SELFTEST_RECORD reads
    input wire        ctrl_write,
    input wire [31:0] write_data,
    input wire [ 3:0] write_strobe,
    input wire        record_pop,
    // Pattern writes into the copy and the bank
    input wire        pat_wr_en,
    input wire [ 3:0] pat_wr_addr,
    input wire [31:0] pat_wr_fields,
    input wire        upset_write,
    input wire        upset_zero,
    input wire [ 3:0] upset_bit,
    // Pace of the abstract readout, and the check-pattern roads seen while the engine is idle
    input wire        road_go,
    input wire        done_go,
    input wire        other_valid,
    input wire [11:0] other_road,
    input wire        other_done
);

  // The bank and penc register the flush from dp_flush_next, and the harness keeps the same copy
  reg  dp_flush_reg;
  always @(posedge clk) dp_flush_reg <= rst_n && dp_flush_next;
  wire dp_flush = dp_flush_reg;

  localparam NUM_BANKS = 1;
  localparam BANK_PATTERNS = 16;
  localparam N = NUM_BANKS * BANK_PATTERNS;
  localparam DATA_W = `TAK_LAYERS * `TAK_SL_W;
  localparam [`TAK_DESC_W-1:0] DESC_CTX = 1 << `TAK_D_CTX;

  integer l;
  integer p;
  integer i;

  reg first_reg = 1'b1;
  always @(posedge clk) first_reg <= 1'b0;

  // Engine
  wire [31:0] ctrl_value;
  wire [31:0] status_value;
  wire [31:0] errors_value;
  wire [31:0] record_value;
  wire busy;
  wire error_flag;
  wire clear;
  wire copy_rd_en;
  wire [`TAK_ROAD_W-1:0] copy_rd_addr;
  reg [`TAK_PATTERN_W-1:0] copy_rd_data;
  wire tree_valid;
  wire [`TAK_KIND_W-1:0] tree_kind;
  wire [`TAK_LAYERS-1:0] tree_lane_valid;
  wire [DATA_W-1:0] tree_data;
  reg road_valid;
  reg [`TAK_ROAD_W-1:0] road;
  reg road_done;

  tak_csr_selftest #(
      .NUM_BANKS    (NUM_BANKS),
      .BANK_PATTERNS(BANK_PATTERNS)
  ) u_engine (
      .clk            (clk),
      .rst_n          (rst_n),
      .dp_flush       (dp_flush),
      .run_set        (run_set),
      .start_allow    (start_allow),
      .next_ctx       (next_ctx),
      .ctrl_write     (ctrl_write),
      .write_data     (write_data),
      .write_strobe   (write_strobe),
      .record_pop     (record_pop),
      .ctrl_value     (ctrl_value),
      .status_value   (status_value),
      .errors_value   (errors_value),
      .record_value   (record_value),
      .busy           (busy),
      .error_flag     (error_flag),
      .clear          (clear),
      .copy_rd_en     (copy_rd_en),
      .copy_rd_addr   (copy_rd_addr),
      .copy_rd_data   (copy_rd_data),
      .tree_valid     (tree_valid),
      .tree_kind      (tree_kind),
      .tree_lane_valid(tree_lane_valid),
      .tree_data      (tree_data),
      .road_valid     (road_valid),
      .road           (road),
      .road_done      (road_done)
  );

  // Copy and bank. A pattern word keeps two superstrip bits and two don't-care bits per layer
  // (fields 4l+1:4l and 4l+3:4l+2). The bank holds the copy word, or after an upset write the
  // copy word with one superstrip bit flipped, or nothing. Against the abstract readout both
  // begin with free contents, as if written before the first cycle, and a port reset keeps
  // them, which saves the proof the steps of the writes. A reset of the chip zeroes both, which
  // is one of those contents. The real bank clears its enables at a reset, so the wired task
  // clears the record with it.
  reg [31:0] copy_reg[0:N-1];
  reg [N-1:0] upset_reg;
  reg [N-1:0] zero_reg;
  reg [3:0] flip_reg[0:N-1];

  wire start_write = ctrl_write && write_strobe[3] && write_data[`TAK_STC_START];

  always @(posedge clk) begin
`ifdef WIRED
    if (!rst_n) begin
      for (p = 0; p < N; p = p + 1) copy_reg[p] <= 32'd0;
      upset_reg <= {N{1'b0}};
    end else
`endif
    if (pat_wr_en) begin
      copy_reg[pat_wr_addr] <= pat_wr_fields;
      upset_reg[pat_wr_addr] <= upset_write && !(upset_zero && pat_wr_fields == 32'd0);
      zero_reg[pat_wr_addr] <= upset_zero;
      flip_reg[pat_wr_addr] <= upset_bit;
    end
  end

  function [15:0] ss_of;
    input [31:0] fields;
    integer m;
    begin
      for (m = 0; m < `TAK_LAYERS; m = m + 1) ss_of[2*m+:2] = fields[4*m+:2];
    end
  endfunction

  function [`TAK_PATTERN_W-1:0] widen;
    input [31:0] fields;
    integer m;
    begin
      widen = {`TAK_PATTERN_W{1'b0}};
      for (m = 0; m < `TAK_LAYERS; m = m + 1) begin
        widen[18*m+:2]    = fields[4*m+:2];
        widen[18*m+16+:2] = fields[4*m+2+:2];
      end
    end
  endfunction

  reg [15:0] copy_ss[0:N-1];
  reg [N-1:0] copy_nonzero;
  reg [15:0] bank_ss[0:N-1];
  reg [N-1:0] bank_en;
  reg [31:0] flipped;
  always @* begin
    for (p = 0; p < N; p = p + 1) begin
      copy_ss[p] = ss_of(copy_reg[p]);
      copy_nonzero[p] = (copy_reg[p] != 32'd0);
      flipped = copy_reg[p] ^ (32'd1 << {flip_reg[p][3:1], 1'b0, flip_reg[p][0]});
      if (!upset_reg[p]) begin
        bank_ss[p] = copy_ss[p];
        bank_en[p] = copy_nonzero[p];
      end else if (zero_reg[p]) begin
        bank_ss[p] = 16'd0;
        bank_en[p] = 1'b0;
      end else begin
        bank_ss[p] = ss_of(flipped);
        bank_en[p] = (flipped != 32'd0);
      end
    end
  end

  // Registered read, as tak_ram_1p. The engine alone reads the copy while it is busy.
  always @(posedge clk) begin
    if (copy_rd_en) copy_rd_data <= widen(copy_reg[copy_rd_addr[3:0]]);
  end

  // Environment: the port reset in the first cycle, pattern writes only while the engine is
  // idle (load port), and a start judged only while it is idle
  `CHECK_NOW begin
    if (first_reg) assume (!rst_n);
    if (pat_wr_en) assume (!busy);
    if (start_allow) assume (!busy);
  end

`ifdef WIRED
  // The real bank and penc in place of the abstract readout. The bank takes the words the
  // record holds, and the load port writes only a cycle after an idle datapath with no beat.
  reg [31:0] bank_fields;
  always @* begin
    bank_fields = pat_wr_fields;
    if (upset_write && upset_zero) bank_fields = 32'd0;
    else if (upset_write) bank_fields = pat_wr_fields ^ (32'd1 << {upset_bit[3:1], 1'b0, upset_bit[0]});
  end

  wire bank_idle;
  wire penc_idle;
  wire bank_road_valid;
  wire [`TAK_ROAD_W-1:0] bank_road;
  wire bank_road_done;
  reg load_ok_reg;
  always @(posedge clk) begin
    load_ok_reg <= rst_n && !dp_flush && !busy && bank_idle && penc_idle && !tree_valid;
  end

  tak_bank_penc_fv #(
      .BANK_PATTERNS(BANK_PATTERNS)
  ) u_bank (
      .clk           (clk),
      .rst_n         (rst_n),
      .dp_flush_next (dp_flush_next),
      .selftest_busy (busy),
      .selftest_clear(clear),
      .bank_idle     (bank_idle),
      .penc_idle     (penc_idle),
      .sm_valid      (tree_valid),
      .sm_kind       (tree_kind),
      .sm_lane_valid (tree_lane_valid),
      .sm_data       (tree_data),
      .pat_wr_en     (pat_wr_en),
      .pat_wr_addr   ({8'd0, pat_wr_addr}),
      .pat_wr_data   (widen(bank_fields)),
      .ctx_done      (),
      .rd_ctx        (),
      .ctx_read      (),
      .pe_valid      (),
      .pe_ready      (1'b1),
      .pe_kind       (),
      .pe_data       (),
      .ctx_release   (),
      .chk_valid     (bank_road_valid),
      .chk_road      (bank_road),
      .chk_done      (bank_road_done),
      .chk_release   ()
  );

  `CHECK_NOW begin
    if (pat_wr_en) assume (load_ok_reg && !tree_valid);
    if (start_allow) assume (bank_idle && penc_idle);
  end
`endif

  // Start and range, merged from the strobed bytes as the engine merges them
  wire [11:0] merged_first = {write_strobe[1] ? write_data[11:8] : ctrl_value[11:8],
                              write_strobe[0] ? write_data[7:0] : ctrl_value[7:0]};
  wire [12:0] merged_count = {write_strobe[3] ? write_data[28:24] : ctrl_value[28:24],
                              write_strobe[2] ? write_data[23:16] : ctrl_value[23:16]};
  wire [13:0] merged_end = {2'd0, merged_first} + {1'b0, merged_count};
  wire start_ok = rst_n && start_write && start_allow && merged_count != 13'd0 && merged_end <= N;

  reg busy_prev_reg;
  reg [4:0] first_ref_reg;
  reg [4:0] end_ref_reg;
  reg run_ctx_reg;
  always @(posedge clk) begin
    busy_prev_reg <= rst_n && busy;
    if (start_ok) begin
      first_ref_reg <= merged_first[4:0];
      end_ref_reg <= merged_end[4:0];
    end
  end

  reg [N-1:0] range_mask;
  always @* begin
    for (p = 0; p < N; p = p + 1) range_mask[p] = (p >= first_ref_reg) && (p < end_ref_reg);
  end

  wire abort = busy && (dp_flush || run_set);
  wire wipe = !rst_n || dp_flush || clear;

  // Engine events, from its stage 2 and read-ahead registers
  wire [3:0] record_a = u_engine.checked_addr[3:0];
  wire [3:0] record_b = u_engine.road2_reg[3:0];
  wire record1 = u_engine.missing2_reg;
  wire record2 = u_engine.extra;
  wire commit = u_engine.commit;
  wire [3:0] commit_addr = record_a;
  wire skip = u_engine.ahead2_valid_reg && u_engine.zero;
  wire [3:0] skip_addr = u_engine.ahead2_addr_reg[3:0];
  wire [N-1:0] record2_set = record2 ? (16'd1 << record_b) : {N{1'b0}};

  // Abstract readout. Each check is taken from its beats, at most two are queued, and the
  // oldest is read out: every address whose bank word is enabled with the check's superstrips,
  // ascending, at a free pace, then road_done in a later cycle than the last road, and then two
  // cycles without roads. A check that has ended waits in the closing slot until the
  // engine commits it.
  localparam [1:0] B_NONE = 2'd0;
  localparam [1:0] B_HIT = 2'd1;
  localparam [1:0] B_TRAILER = 2'd2;

  reg [1:0] queue_count_reg;
  reg queue_ready_reg[0:1];
  reg [3:0] queue_addr_reg[0:1];
  reg [15:0] queue_ss_reg[0:1];
  reg queue_wide_reg[0:1];
  reg [1:0] build_reg;
  reg [4:0] read_next_reg;
  reg [1:0] gap_reg;
  reg closing_reg;
  reg [3:0] closing_addr_reg;
  reg [15:0] closing_ss_reg;
  reg closing_wide_reg;
  reg [4:0] issue_ref_reg;
  reg next_ctx_ref_reg;

  // Expected address of the next check: the next non-zero copy word of the range
  reg [4:0] issue_addr;
  reg issue_found;
  always @* begin
    issue_addr  = 5'd16;
    issue_found = 1'b0;
    for (p = N - 1; p >= 0; p = p - 1)
      if (p >= issue_ref_reg && range_mask[p] && copy_nonzero[p]) begin
        issue_addr  = p[4:0];
        issue_found = 1'b1;
      end
  end

  // Fired set of the check being read out, and its next road
  reg [N-1:0] fired_set;
  reg [N-1:0] left_set;
  reg [3:0] left_low;
  always @* begin
    for (p = 0; p < N; p = p + 1) begin
      fired_set[p] = queue_wide_reg[0] && bank_en[p] && (bank_ss[p] == queue_ss_reg[0]);
      left_set[p]  = fired_set[p] && (p >= read_next_reg);
    end
    left_low = 4'd0;
    for (p = N - 1; p >= 0; p = p - 1) if (left_set[p]) left_low = p[3:0];
  end

  wire reading = (queue_count_reg != 2'd0) && queue_ready_reg[0] && (gap_reg == 2'd0);
`ifdef WIRED
  // The readout follows the real one, which is checked against it below
  wire give_road = busy && bank_road_valid;
  wire give_done = busy && bank_road_done;
`else
  wire give_road = reading && road_go && (left_set != {N{1'b0}});
  wire give_done = reading && done_go && (left_set == {N{1'b0}});
`endif

`ifdef WIRED
  always @* begin
    road_valid = bank_road_valid;
    road = bank_road;
    road_done = bank_road_done;
  end
`else
  always @* begin
    if (busy) begin
      road_valid = give_road;
      road = {8'd0, left_low};
      road_done = give_done;
    end else begin
      road_valid = other_valid && !start_allow;
      road = other_road;
      road_done = other_done && !start_allow;
    end
  end
`endif

  // Beats of a check. The entry being built is the youngest, after this cycle's readout end.
  wire header = tree_valid && tree_kind == `TAK_K_HDR;
  wire hit = tree_valid && tree_kind == `TAK_K_DATA;
  wire trailer = tree_valid && tree_kind == `TAK_K_TRL;
  wire [1:0] young = queue_count_reg - 2'd1;
  wire new_slot = queue_count_reg[0] ^ give_done;
  wire young_slot = young[0] ^ give_done;
  reg [15:0] hit_ss;
  reg hit_wide;
  always @* begin
    hit_wide = 1'b1;
    for (l = 0; l < `TAK_LAYERS; l = l + 1) begin
      hit_ss[2*l+:2] = tree_data[32*l+16+:2];
      if (tree_data[32*l+18+:14] != 14'd0) hit_wide = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (wipe) begin
      queue_count_reg <= 2'd0;
      build_reg <= B_NONE;
      read_next_reg <= 5'd0;
      gap_reg <= 2'd0;
      closing_reg <= 1'b0;
    end else begin
      if (gap_reg != 2'd0) gap_reg <= gap_reg - 2'd1;
      if (give_road) read_next_reg <= {1'b0, left_low} + 5'd1;
      if (commit) closing_reg <= 1'b0;
      if (give_done) begin
        gap_reg <= 2'd2;
        read_next_reg <= 5'd0;
        closing_reg <= 1'b1;
        closing_addr_reg <= queue_addr_reg[0];
        closing_ss_reg <= queue_ss_reg[0];
        closing_wide_reg <= queue_wide_reg[0];
        queue_ready_reg[0] <= queue_ready_reg[1];
        queue_addr_reg[0] <= queue_addr_reg[1];
        queue_ss_reg[0] <= queue_ss_reg[1];
        queue_wide_reg[0] <= queue_wide_reg[1];
      end
      if (header) begin
        build_reg <= B_HIT;
        queue_ready_reg[new_slot] <= 1'b0;
        queue_addr_reg[new_slot] <= issue_addr[3:0];
      end
      if (hit) begin
        build_reg <= B_TRAILER;
        queue_ss_reg[young_slot] <= hit_ss;
        queue_wide_reg[young_slot] <= hit_wide && tree_lane_valid == 8'hFF;
      end
      if (trailer) begin
        build_reg <= B_NONE;
        queue_ready_reg[young_slot] <= 1'b1;
      end
      queue_count_reg <= queue_count_reg + {1'b0, header} - {1'b0, give_done};
    end
  end

  // Expected issue order and contexts
  always @(posedge clk) begin
    if (start_ok) begin
      issue_ref_reg <= merged_first[4:0];
      next_ctx_ref_reg <= next_ctx;
    end else if (header && !wipe) begin
      issue_ref_reg <= issue_addr + 5'd1;
      next_ctx_ref_reg <= !next_ctx_ref_reg;
    end
  end

  // Reference for the check whose records are due: the closing one, else the one read out.
  // It has the kind 1 record when a did not fire, and a kind 2 record for each other fired
  // address that is not a duplicate in the copy. Each road given that needs a record is owed
  // one until the engine writes it.
  wire [3:0] checked = closing_reg ? closing_addr_reg : queue_addr_reg[0];
  wire [15:0] checked_ss = closing_reg ? closing_ss_reg : queue_ss_reg[0];
  wire checked_wide = closing_reg ? closing_wide_reg : queue_wide_reg[0];
  wire checked_fired = checked_wide && bank_en[checked] && (bank_ss[checked] == checked_ss);
  wire road_duplicate = copy_nonzero[left_low] && (copy_ss[left_low] == copy_ss[queue_addr_reg[0]]);
  wire road_owed = give_road && (left_low != queue_addr_reg[0]) && !road_duplicate;

  reg [N-1:0] owed_reg;
  reg seen_missing_reg;
  reg seen_any_reg;
  reg [3:0] seen_last_reg;
  reg [N-1:0] resolved_reg;

  always @(posedge clk) begin
    if (!rst_n || start_ok || abort || commit) begin
      owed_reg <= {N{1'b0}};
      seen_missing_reg <= 1'b0;
      seen_any_reg <= 1'b0;
    end else begin
      if (road_owed) owed_reg[left_low] <= 1'b1;
      if (record2) owed_reg[record_b] <= 1'b0;
      if (record1) seen_missing_reg <= 1'b1;
      if (record1 || record2) begin
        seen_any_reg <= 1'b1;
        seen_last_reg <= record2 ? record_b : record_a;
      end
    end
    if (!rst_n || start_ok) begin
      resolved_reg <= {N{1'b0}};
    end else begin
      if (skip) resolved_reg[skip_addr] <= 1'b1;
      if (commit) resolved_reg[commit_addr] <= 1'b1;
    end
  end

  // Lowest address left after this cycle, for the current address after an abort
  reg [N-1:0] left_after;
  reg [4:0] lowest_left;
  always @* begin
    left_after = range_mask & ~resolved_reg;
    if (skip) left_after[skip_addr] = 1'b0;
    if (commit) left_after[commit_addr] = 1'b0;
    lowest_left = end_ref_reg;
    for (p = N - 1; p >= 0; p = p - 1) if (left_after[p]) lowest_left = p[4:0];
  end

  // The run since its start has had a bank that agrees with its copy
  reg agree_reg;
  reg start_ok_prev_reg;
  reg wipe_prev_reg;
  reg aborted_reg;
  reg [4:0] abort_left_reg;
  reg [N-1:0] left_reg;
  always @(posedge clk) begin
    agree_reg <= !rst_n || start_ok || (agree_reg && !(busy && upset_reg != {N{1'b0}}));
    start_ok_prev_reg <= start_ok;
    wipe_prev_reg <= wipe;
    aborted_reg <= rst_n && abort;
    abort_left_reg <= lowest_left;
    left_reg <= left_after;
  end

  `CHECK_NOW begin
    if (rst_n && !first_reg) begin
      // Start
      if (!busy_prev_reg) start_busy: assert (busy == start_ok_prev_reg);
      start_clear: assert (clear == (busy && run_set));

      // Beats only while busy, framed, into alternating contexts, at most two checks queued
      if (tree_valid) beat_busy: assert (busy);
      if (build_reg == B_HIT && !wipe_prev_reg) beat_hit: assert (hit);
      if (build_reg == B_TRAILER && !wipe_prev_reg) beat_trailer: assert (trailer);
      if (header && !wipe) begin
        header_expected: assert (build_reg == B_NONE && issue_found);
        header_fields: assert (tree_data[`TAK_D_CTX] == next_ctx_ref_reg && tree_data[`TAK_D_CHECK] &&
                tree_data[`TAK_D_SELFTEST] && tree_data[`TAK_D_EIGHT] &&
                tree_data[`TAK_D_THRESHOLD] == 4'd8 && tree_data[`TAK_D_REQUIRED] == 8'hFF &&
                tree_data[`TAK_D_DCW] == 16'd0);
      end

      // Copy port
      if (copy_rd_en) copy_port: assert (busy && copy_rd_addr < N);

      // A bank that agrees with its copy gives no record
      if (upset_reg == {N{1'b0}}) agree_no_record: assert (!record1 && !record2);
      if (agree_reg && upset_reg == {N{1'b0}})
        agree_no_count: assert (!error_flag && errors_value == 32'd0 && !record_value[`TAK_STR_VALID]);

      // An upset pattern is reported in its own check
      if (commit && upset_reg[commit_addr]) upset_reported: assert ((seen_missing_reg || record1) && error_flag);

      // Each address resolved once, done with all of them, the current address after an abort
      if (skip)
        skip_once: assert (busy && range_mask[skip_addr] && !resolved_reg[skip_addr] && !copy_nonzero[skip_addr]);
      if (commit)
        commit_once: assert (busy && range_mask[commit_addr] && !resolved_reg[commit_addr] &&
                copy_nonzero[commit_addr]);
      if (busy_prev_reg && !busy && status_value[`TAK_STS_DONE])
        done_complete: assert (left_reg == {N{1'b0}} && status_value[`TAK_STS_CURRENT] == {8'd0, end_ref_reg});
      if (busy_prev_reg && !busy && !aborted_reg) done_end: assert (status_value[`TAK_STS_DONE]);
      if (aborted_reg && !status_value[`TAK_STS_DONE])
        abort_current: assert (status_value[`TAK_STS_ABORTED] &&
                status_value[`TAK_STS_CURRENT] == {8'd0, abort_left_reg});
    end
  end

`ifndef WIRED
  // Against the abstract readout
  `CHECK_NOW begin
    if (rst_n && !first_reg) begin
      if (header && !wipe) header_room: assert (queue_count_reg != 2'd2);
      if (hit && !wipe)
        hit_superstrips: assert (tree_lane_valid == 8'hFF && hit_wide && hit_ss == copy_ss[queue_addr_reg[young[0]]]);

      // No false record, and the records of a check ascend
      if (record1)
        record_missing: assert (record_a == checked && !checked_fired && !seen_missing_reg &&
                (!seen_any_reg || seen_last_reg < checked));
      if (record2)
        record_extra: assert (record_a == checked && owed_reg[record_b] &&
                (!seen_any_reg || seen_last_reg < record_b) && (!record1 || checked < record_b));

      // No missing record, and a commit only of a check whose readout has ended, before the
      // next readout begins
      if (commit)
        commit_complete: assert (closing_reg && commit_addr == checked && (owed_reg & ~record2_set) == {N{1'b0}} &&
                (seen_missing_reg || record1) == !checked_fired);
      if (give_road || give_done) commit_before_next: assert (!closing_reg || commit);

      // Busy drops only with the readout empty
      if (busy_prev_reg && !busy) busy_drop_empty: assert (queue_count_reg == 2'd0 && !closing_reg);
    end
  end
`else
  // The bank and penc keep the contract that the abstract readout stands for: each check's
  // fired set in ascending order in issue order, the end in a later cycle than the last road,
  // two quiet cycles after it, and an idle bank and penc after a clear
  reg clear_prev_reg;
  always @(posedge clk) clear_prev_reg <= rst_n && !dp_flush && clear;

  `CHECK_NOW begin
    if (rst_n && !first_reg && !wipe) begin
      if (bank_road_valid)
        contract_road: assert (busy && reading && left_set != {N{1'b0}} && bank_road == {8'd0, left_low});
      if (bank_road_done)
        contract_done: assert (busy && reading && left_set == {N{1'b0}} && !bank_road_valid);
    end
    if (rst_n && !first_reg && clear_prev_reg) contract_clear: assert (bank_idle && penc_idle);
  end
`endif

`ifdef LEMMAS
  // Lemmas for k-induction. The ring is listed from its head. Its entries are the non-zero
  // copy words of the range in ascending order with their superstrips, below the read-ahead,
  // and with the addresses resolved and the two read-ahead words they cover the range below
  // the next read. The issued entries are the closing check and the abstract queue, the issue
  // sequencer and the beats agree with the abstract's framing, and the stages agree with its
  // readout position and the records owed.
  function [127:0] wide_ss;
    input [31:0] fields;
    integer m;
    begin
      wide_ss = 128'd0;
      for (m = 0; m < `TAK_LAYERS; m = m + 1) wide_ss[16*m+:2] = fields[4*m+:2];
    end
  endfunction

  wire [2:0] ring_count = u_engine.ring_count;
  wire [2:0] issued = u_engine.issue_reg - u_engine.head_reg;
  wire [1:0] issue_state = u_engine.issue_state_reg;
  wire a1_valid = u_engine.ahead1_valid_reg;
  wire a2_valid = u_engine.ahead2_valid_reg;
  wire [11:0] a1_addr = u_engine.ahead1_addr_reg;
  wire [11:0] a2_addr = u_engine.ahead2_addr_reg;
  wire [12:0] next_read = u_engine.next_read_reg;
  wire lookup1 = u_engine.lookup1_reg;
  wire lookup2 = u_engine.lookup2_reg;
  wire missing1 = u_engine.missing1_reg;
  wire missing2 = u_engine.missing2_reg;
  wire end1 = u_engine.end1_reg;
  wire end2 = u_engine.end2_reg;
  wire [11:0] road1 = u_engine.road1_reg;
  wire [11:0] road2 = u_engine.road2_reg;
  wire placed = seen_missing_reg || missing1 || missing2;
  wire [4:0] fifo_used = u_engine.record_write_reg - u_engine.record_read_reg;
  wire [4:0] fifo_ready = u_engine.record_commit_reg - u_engine.record_read_reg;
  wire [4:0] fifo_unread = u_engine.record_write_reg - u_engine.record_commit_reg;
  wire [13:0] check_records = {1'b0, u_engine.pending_count_reg} + {13'd0, lookup1} +
      {13'd0, lookup2} + {13'd0, missing1} + {13'd0, missing2};
  wire [N-1:0] a1_set = a1_valid ? (16'd1 << a1_addr[3:0]) : {N{1'b0}};
  wire [N-1:0] a2_set = a2_valid ? (16'd1 << a2_addr[3:0]) : {N{1'b0}};
  localparam [1:0] S_HIT_ENGINE = 2'd1;
  localparam [1:0] S_TRAILER_ENGINE = 2'd2;
  wire [12:0] read_front = a2_valid ? {1'b0, a2_addr} : a1_valid ? {1'b0, a1_addr} : next_read;

  reg [1:0] ring_index;
  reg [11:0] ring_addr[0:3];
  reg [N-1:0] ring_set;
  reg [N-1:0] issued_set;
  reg [N-1:0] below_read;
  reg [N-1:0] below_issue;
  reg [N-1:0] checked_set;
  reg [N-1:0] checked_dup;
  reg [N-1:0] stage_owed;
  reg [3:0] ring_in;
  reg [3:0] ring_address_ok;
  reg [3:0] ring_word_ok;
  reg [3:0] entry_in;
  reg [3:0] entry_ss_ok;
  reg [1:0] entry_offset;
  reg [3:0] ring_below_ok;
  reg [3:0] ring_order_ok;
  reg [3:0] ring_unissued_ok;
  reg queue_ok;
  reg [DATA_W-1:0] hit_expected;
  integer k;
  always @* begin
    ring_set = {N{1'b0}};
    issued_set = {N{1'b0}};
    for (k = 0; k < 4; k = k + 1) begin
      ring_index = u_engine.head + k[1:0];
      ring_addr[k] = u_engine.check_addr_reg[ring_index];
      ring_in[k] = (k < ring_count);
      ring_address_ok[k] = (ring_addr[k][11:4] == 8'd0) && range_mask[ring_addr[k][3:0]];
      ring_word_ok[k] = copy_nonzero[ring_addr[k][3:0]];
      ring_below_ok[k] = ({1'b0, ring_addr[k]} < read_front);
      ring_order_ok[k] = (k == 0) || (ring_addr[k-1] < ring_addr[k]);
      ring_unissued_ok[k] = (k < issued) || (ring_addr[k][4:0] >= issue_ref_reg);
      entry_offset = k[1:0] - u_engine.head;
      entry_in[k] = ({1'b0, entry_offset} < ring_count);
      entry_ss_ok[k] = (u_engine.check_ss_reg[k] == wide_ss(copy_reg[u_engine.check_addr_reg[k][3:0]]));
      if (ring_in[k]) begin
        ring_set[ring_addr[k][3:0]] = 1'b1;
        if (k < issued) issued_set[ring_addr[k][3:0]] = 1'b1;
      end
    end
    for (p = 0; p < N; p = p + 1) begin
      below_read[p] = (p < next_read);
      below_issue[p] = (p < issue_ref_reg);
      checked_set[p] = checked_wide && bank_en[p] && (bank_ss[p] == checked_ss);
      checked_dup[p] = copy_nonzero[p] && (copy_ss[p] == copy_ss[checked]);
    end
    stage_owed = {N{1'b0}};
    if (lookup1 && !checked_dup[road1[3:0]]) stage_owed[road1[3:0]] = 1'b1;
    if (lookup2 && !checked_dup[road2[3:0]]) stage_owed[road2[3:0]] = 1'b1;
    queue_ok = 1'b1;
    for (k = 0; k < 2; k = k + 1) begin
      if (k < queue_count_reg) begin
        if ({8'd0, queue_addr_reg[k]} != ring_addr[k+{31'd0, closing_reg}] ||
            queue_ready_reg[k] == (k == {30'd0, young} && build_reg != B_NONE))
          queue_ok = 1'b0;
        if (!(k == {30'd0, young} && build_reg == B_HIT) &&
            (!queue_wide_reg[k] || queue_ss_reg[k] != copy_ss[queue_addr_reg[k]]))
          queue_ok = 1'b0;
      end
    end
    hit_expected = {DATA_W{1'b0}};
    for (l = 0; l < `TAK_LAYERS; l = l + 1)
      hit_expected[32*l+16+:16] = u_engine.check_ss_reg[u_engine.issue_reg[1:0] - 2'd1][16*l+:16];
  end

  `CHECK_NOW begin
    if (!first_reg) begin
      if (!busy) begin
        idle_engine: assert (ring_count == 3'd0 && issued == 3'd0 && !a1_valid && !a2_valid &&
                !u_engine.copy_en_reg && !lookup1 && !lookup2 && !missing1 && !missing2 && !end1 &&
                !end2 && !u_engine.checked_done_reg && u_engine.inflight_reg == 2'd0 &&
                issue_state == 2'd0 && !u_engine.out_valid_reg);
        idle_harness: assert (queue_count_reg == 2'd0 && !closing_reg && build_reg == B_NONE && gap_reg == 2'd0 &&
                read_next_reg == 5'd0 && owed_reg == {N{1'b0}} && !seen_missing_reg &&
                !seen_any_reg && u_engine.pending_count_reg == 13'd0 &&
                u_engine.record_write_reg == u_engine.record_commit_reg);
      end else begin
        // Range and read-ahead
        busy_status: assert (!u_engine.done_reg && !u_engine.aborted_reg);
        busy_range: assert (u_engine.end_reg == {8'd0, end_ref_reg} && end_ref_reg <= N &&
                first_ref_reg < end_ref_reg && next_read >= {8'd0, first_ref_reg} &&
                next_read <= {8'd0, end_ref_reg});
        ahead_room: assert ({1'b0, ring_count} + {3'd0, a1_valid} + {3'd0, a2_valid} <= 4'd4);
        if (a1_valid) ahead1_next: assert (a1_addr[11:4] == 8'd0 && {1'b0, a1_addr} + 13'd1 == next_read);
        if (a2_valid && a1_valid) ahead_order: assert (a2_addr + 12'd1 == a1_addr);
        if (a2_valid && !a1_valid) ahead2_next: assert ({1'b0, a2_addr} + 13'd1 == next_read);
        port_enable: assert (u_engine.copy_en_reg == (a1_valid || lookup1) && !(a1_valid && lookup1));
        if (a1_valid) port_ahead: assert (u_engine.copy_addr_reg == a1_addr);
        if (lookup1) port_lookup: assert (u_engine.copy_addr_reg == road1);
        if (a2_valid) data_ahead: assert (copy_rd_data == widen(copy_reg[a2_addr[3:0]]) && a2_addr[11:4] == 8'd0);
        if (lookup2) data_lookup: assert (copy_rd_data == widen(copy_reg[road2[3:0]]));

        // Ring and what the range has become
        ring_count_ok: assert (ring_count <= 3'd4 && issued <= ring_count);
        ring_address: assert ((ring_in & ~ring_address_ok) == 4'd0);
        ring_word: assert ((ring_in & ~ring_word_ok) == 4'd0);
        ring_superstrips: assert ((entry_in & ~entry_ss_ok) == 4'd0);
        ring_below: assert ((ring_in & ~ring_below_ok) == 4'd0);
        ring_ascending: assert ((ring_in & ~ring_order_ok) == 4'd0);
        ring_unissued: assert ((ring_in & ~ring_unissued_ok) == 4'd0);
        ring_cover: assert ((resolved_reg & (ring_set | a1_set | a2_set)) == {N{1'b0}} &&
                (resolved_reg | ring_set | a1_set | a2_set) == (range_mask & below_read));
        ring_issued: assert (((resolved_reg & copy_nonzero) | issued_set) == (range_mask & copy_nonzero & below_issue));
        if (issue_state == S_HIT_ENGINE) ring_issue_left: assert (issued < ring_count);

        // Issued checks against the abstract queue, the sequencer against its framing
        queue_issued: assert (queue_count_reg != 2'd3 && issued == {1'b0, queue_count_reg} + {2'd0, closing_reg});
        queue_entries: assert (queue_ok && build_reg != 2'd3 && (build_reg == B_NONE || queue_count_reg != 2'd0));
        if (closing_reg)
          queue_closing: assert (closing_addr_reg == ring_addr[0][3:0] && closing_wide_reg &&
                  closing_ss_reg == copy_ss[closing_addr_reg]);
        queue_inflight: assert (u_engine.inflight_reg == queue_count_reg + {1'b0, issue_state == S_HIT_ENGINE});
        queue_inflight_room: assert (u_engine.inflight_reg != 2'd3 && (issue_state != S_HIT_ENGINE || queue_count_reg != 2'd2));
        queue_context: assert (u_engine.issue_ctx_reg == (next_ctx_ref_reg ^ (issue_state == S_HIT_ENGINE)));
        sequencer_build: assert (issue_state != 2'd3 && (issue_state == S_TRAILER_ENGINE) == (build_reg == B_HIT));
        sequencer_valid: assert (tree_valid == (issue_state != 2'd0 || build_reg == B_TRAILER));
        if (issue_state == S_HIT_ENGINE)
          sequencer_header: assert (tree_kind == `TAK_K_HDR && tree_lane_valid == 8'd0 &&
                  tree_data == {{(DATA_W - `TAK_DESC_W) {1'b0}}, u_engine.descriptor ^ DESC_CTX});
        if (issue_state == S_TRAILER_ENGINE)
          sequencer_hit: assert (tree_kind == `TAK_K_DATA && tree_lane_valid == 8'hFF && tree_data == hit_expected);
        if (build_reg == B_TRAILER) sequencer_trailer: assert (tree_kind == `TAK_K_TRL);

        // Readout position, stages and records
        stage_gap: assert (read_next_reg <= N && gap_reg != 2'd3 && closing_reg == (end1 || end2) &&
                (gap_reg == 2'd2) == end1 && (gap_reg == 2'd1) == end2 && !(end1 && end2));
        if (closing_reg || queue_count_reg == 2'd0) stage_read_start: assert (read_next_reg == 5'd0);
        if (closing_reg) stage_checked_closing: assert (!u_engine.checked_done_reg);
        else stage_checked_reading: assert (u_engine.checked_done_reg == (read_next_reg > {1'b0, checked}));
        if (!closing_reg && (queue_count_reg == 2'd0 || !queue_ready_reg[0]))
          stage_unready: assert (read_next_reg == 5'd0 && !lookup1 && !lookup2 && !missing1 && !missing2 &&
                  !seen_any_reg);
        if (end1) stage_end1: assert (!lookup1);
        if (end2) stage_end2: assert (!lookup1 && !lookup2 && !missing1);
        if (lookup1)
          stage_lookup1: assert (road1[11:4] == 8'd0 && checked_set[road1[3:0]] && road1[3:0] != checked &&
                  (closing_reg || road1[4:0] < read_next_reg));
        if (lookup2)
          stage_lookup2: assert (road2[11:4] == 8'd0 && checked_set[road2[3:0]] && road2[3:0] != checked &&
                  (closing_reg || road2[4:0] < read_next_reg));
        if (lookup1 && lookup2) order_lookups: assert (road2 < road1);
        if (missing1 && lookup1) order_missing1_lookup1: assert ({8'd0, checked} < road1);
        if (missing2 && lookup1) order_missing2_lookup1: assert ({8'd0, checked} < road1);
        if (missing2 && lookup2) order_missing2_lookup2: assert ({8'd0, checked} < road2);
        if (missing1 && lookup2) order_missing1_lookup2: assert (road2 < {8'd0, checked});
        owed_stages: assert (owed_reg == stage_owed);
        missing_once: assert (!(seen_missing_reg && missing1) && !(seen_missing_reg && missing2) &&
                !(missing1 && missing2));
        if (closing_reg) missing_closing: assert (placed == !checked_set[checked]);
        else missing_reading: assert (placed == (!checked_set[checked] && read_next_reg > {1'b0, checked}));
        if (seen_any_reg) begin
          if (lookup1) seen_lookup1: assert ({8'd0, seen_last_reg} < road1);
          if (lookup2) seen_lookup2: assert ({8'd0, seen_last_reg} < road2);
          if (missing1 || missing2) seen_missing: assert (seen_last_reg < checked);
          if (!closing_reg) seen_read: assert ({1'b0, seen_last_reg} < read_next_reg);
        end
        pending_seen: assert ((u_engine.pending_count_reg == 13'd0) == !seen_any_reg);
        if (seen_missing_reg) pending_missing: assert (seen_any_reg && seen_last_reg >= checked);
        pending_unread: assert ({8'd0, fifo_unread} <= u_engine.pending_count_reg);
        if (closing_reg) pending_closing: assert (check_records <= 14'd17);
        else pending_reading: assert (check_records <= {9'd0, read_next_reg} + {13'd0, placed});
        if (agree_reg && busy_prev_reg) agree_upset: assert (upset_reg == {N{1'b0}});
      end
      fifo_pointers: assert (fifo_used <= 5'd16 && fifo_ready <= fifo_used);
      if (agree_reg)
        agree_fifo: assert (u_engine.errors_reg == 16'd0 && u_engine.pending_count_reg == 13'd0 &&
                u_engine.record_write_reg == u_engine.record_read_reg &&
                u_engine.record_commit_reg == u_engine.record_read_reg);
    end
  end
`endif

  // Scenes: a clean run of two checks, each record kind, a duplicate that gives none, both
  // kinds of upset reported, and an abort that drops a queued check
  reg [1:0] clean_reg;
  reg dup_seen_reg;
  reg dup_given_reg;
  always @(posedge clk) begin
    if (!rst_n || abort || commit) dup_given_reg <= 1'b0;
    else if (give_road && left_low != queue_addr_reg[0] && road_duplicate) dup_given_reg <= 1'b1;
  end

  always @(posedge clk) begin
    if (!rst_n || start_ok) begin
      clean_reg <= 2'd0;
      dup_seen_reg <= 1'b0;
    end else if (commit) begin
      if (!error_flag && clean_reg != 2'd3) clean_reg <= clean_reg + 2'd1;
      if (!error_flag && dup_given_reg) dup_seen_reg <= 1'b1;
    end
  end

  `CHECK_NOW begin
    if (rst_n && !first_reg) begin
      cover (busy_prev_reg && !busy && status_value[`TAK_STS_DONE] && clean_reg == 2'd2);
      cover (record1);
      cover (record2);
      cover (dup_seen_reg);
      cover (commit && upset_reg[checked] && !zero_reg[checked]);
      cover (commit && upset_reg[checked] && zero_reg[checked]);
      cover (abort && !commit && queue_count_reg != 2'd0);
      cover (commit && resolved_reg == {N{1'b0}} && queue_count_reg != 2'd0);
`ifdef WIRED
      cover (bank_road_done && fired_set != {N{1'b0}});
      cover (commit && upset_reg[commit_addr]);
      cover (busy_prev_reg && !busy && status_value[`TAK_STS_DONE] && clean_reg == 2'd2);
`endif
    end
  end


`ifdef FORMAL
`ifdef WIRED
  always @* begin
    if (!first_reg) copy_bank : assert (dp_flush == u_bank.u_bank.dp_flush_reg);
  end
`endif
`endif

endmodule

`undef CHECK_NOW
