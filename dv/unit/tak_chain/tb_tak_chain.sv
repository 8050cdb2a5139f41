// Road chain merge unit testbench
`timescale 1ns / 1ps
`include "tak_defs.vh"

module tb_tak_chain;

  // Cycles from a local word's handshake to its turn at the merge, for the timeout and the lost
  // close. Directed runs keep other events well away from these moments.
  localparam int LOCAL_LATENCY = 4;

  localparam int BOUNDARY = 0;
  localparam int TAKE = 1;
  localparam int DROP = 2;

  localparam int E_PACKET = 0;
  localparam int E_END = 1;
  localparam int E_FORM = 2;
  localparam int E_CUT = 3;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic rst_n = 1'b0;
  logic dp_flush_next = 1'b0;
  logic flush_busy_next = 1'b0;
  logic run_next = 1'b0;

  // The chain registers run and the flush from their next values, and the checks use these
  // copies
  logic dp_flush = 1'b0;
  logic flushing = 1'b0;
  logic run = 1'b0;

  always @(posedge clk) begin
    dp_flush <= rst_n && dp_flush_next;
    flushing <= rst_n && flush_busy_next;
    run      <= rst_n && run_next;
  end
  logic run_start = 1'b0;
  logic [`TAK_CH_W-1:0] active_setting = '0;
  logic [`TAK_CHAIN_TIMEOUT_W-1:0] timeout = '0;
  logic level_clear = 1'b0;
  logic datapath_empty = 1'b1;
  logic local_valid = 1'b0;
  logic [31:0] local_data = '0;
  logic local_up = 1'b0;
  logic [31:0] s_chain_tdata = '0;
  logic s_chain_tlast = 1'b0;
  logic s_chain_tvalid = 1'b0;
  logic m_mon_tready = 1'b0;

  // Two builds of the unit, the shipped queue depths and small_build ones. +small_build selects the second,
  // and the other is held in reset.
  bit small_build;
  logic local_ready, s_chain_tready, m_mon_tlast, m_mon_tvalid, m_mon_upstream;
  logic [31:0] m_mon_tdata;
  logic idle, flush_busy, lost, joined, frame_open, idle_drop;
  logic [15:0] local_peak, up_peak;
  logic [1:0] drop_count;
  int local_depth, up_depth;

  logic [31:0] o_tdata[2];
  logic o_tlast[2], o_tvalid[2], o_upstream[2], o_local_ready[2], o_tready[2];
  logic o_idle[2], o_flush_busy[2], o_lost[2], o_joined[2], o_open[2], o_idle_drop[2];
  logic [15:0] o_local_peak[2], o_up_peak[2];
  logic [1:0] o_drop_count[2];

  tak_chain dut (
      .clk           (clk),
      .rst_n         (rst_n && !small_build),
      .dp_flush_next  (dp_flush_next),
      .flush_busy_next(flush_busy_next),
      .run_next       (run_next),
      .run_start     (run_start),
      .active_setting(active_setting),
      .timeout       (timeout),
      .level_clear   (level_clear),
      .datapath_empty(datapath_empty),
      .local_valid   (local_valid && !small_build),
      .local_ready   (o_local_ready[0]),
      .local_data    (local_data),
      .local_up      (local_up),
      .s_chain_tdata (s_chain_tdata),
      .s_chain_tlast (s_chain_tlast),
      .s_chain_tvalid(s_chain_tvalid && !small_build),
      .s_chain_tready(o_tready[0]),
      .m_mon_tdata   (o_tdata[0]),
      .m_mon_tlast   (o_tlast[0]),
      .m_mon_tvalid  (o_tvalid[0]),
      .m_mon_tready  (m_mon_tready),
      .m_mon_upstream(o_upstream[0]),
      .idle          (o_idle[0]),
      .flush_busy    (o_flush_busy[0]),
      .lost          (o_lost[0]),
      .joined        (o_joined[0]),
      .frame_open    (o_open[0]),
      .local_peak    (o_local_peak[0]),
      .up_peak       (o_up_peak[0]),
      .drop_count    (o_drop_count[0]),
      .idle_drop     (o_idle_drop[0])
  );

  tak_chain #(
      .LOCAL_DEPTH(8),
      .UP_DEPTH   (4)
  ) dut_small (
      .clk           (clk),
      .rst_n         (rst_n && small_build),
      .dp_flush_next  (dp_flush_next),
      .flush_busy_next(flush_busy_next),
      .run_next       (run_next),
      .run_start     (run_start),
      .active_setting(active_setting),
      .timeout       (timeout),
      .level_clear   (level_clear),
      .datapath_empty(datapath_empty),
      .local_valid   (local_valid && small_build),
      .local_ready   (o_local_ready[1]),
      .local_data    (local_data),
      .local_up      (local_up),
      .s_chain_tdata (s_chain_tdata),
      .s_chain_tlast (s_chain_tlast),
      .s_chain_tvalid(s_chain_tvalid && small_build),
      .s_chain_tready(o_tready[1]),
      .m_mon_tdata   (o_tdata[1]),
      .m_mon_tlast   (o_tlast[1]),
      .m_mon_tvalid  (o_tvalid[1]),
      .m_mon_tready  (m_mon_tready),
      .m_mon_upstream(o_upstream[1]),
      .idle          (o_idle[1]),
      .flush_busy    (o_flush_busy[1]),
      .lost          (o_lost[1]),
      .joined        (o_joined[1]),
      .frame_open    (o_open[1]),
      .local_peak    (o_local_peak[1]),
      .up_peak       (o_up_peak[1]),
      .drop_count    (o_drop_count[1]),
      .idle_drop     (o_idle_drop[1])
  );

  assign local_ready = o_local_ready[small_build];
  assign s_chain_tready = o_tready[small_build];
  assign m_mon_tdata = o_tdata[small_build];
  assign m_mon_tlast = o_tlast[small_build];
  assign m_mon_tvalid = o_tvalid[small_build];
  assign m_mon_upstream = o_upstream[small_build];
  assign idle = o_idle[small_build];
  assign flush_busy = o_flush_busy[small_build];
  assign lost = o_lost[small_build];
  assign joined = o_joined[small_build];
  assign frame_open = o_open[small_build];
  assign local_peak = o_local_peak[small_build];
  assign up_peak = o_up_peak[small_build];
  assign drop_count = o_drop_count[small_build];
  assign idle_drop = o_idle_drop[small_build];

  // Word formats
  function automatic logic [31:0] with_parity(logic [31:0] word);
    word[`TAK_MON_PARITY] = 1'b0;
    word[`TAK_MON_PARITY] = ^word;
    return word;
  endfunction

  function automatic logic [31:0] road_word(logic [7:0] tag, logic [11:0] road, logic [3:0] chip,
                                            bit follows);
    logic [31:0] word = '0;
    word[`TAK_MR_ROAD] = road;
    word[`TAK_MR_DROPPED] = road[0] ^ road[5];
    word[`TAK_MR_TAG] = tag;
    word[`TAK_MR_CHIP] = chip;
    word[`TAK_MR_BITMAP_FOLLOWS] = follows;
    return with_parity(word);
  endfunction

  function automatic logic [31:0] bitmap_word(logic [7:0] tag, logic [7:0] bitmap);
    logic [31:0] word = '0;
    word[`TAK_MON_TYPE] = `TAK_MON_T_BITMAP;
    word[`TAK_MB_BITMAP] = bitmap;
    word[`TAK_MB_TAG] = tag;
    return with_parity(word);
  endfunction

  function automatic logic [31:0] end_word(logic [7:0] tag, int roads, bit flushed, bit error,
                                           bit chain_error, logic [4:0] faults);
    logic [31:0] word = '0;
    word[`TAK_MON_TYPE] = `TAK_MON_T_END;
    word[`TAK_ME_TAG] = tag;
    word[`TAK_ME_ROADS] = (roads > 8191) ? 13'h1FFF : roads[12:0];
    word[`TAK_ME_FLUSHED] = flushed;
    word[`TAK_ME_ERROR] = error;
    word[`TAK_ME_CHAIN_ERROR] = chain_error || (|faults);
    word[`TAK_ME_FAULTS] = faults;
    return with_parity(word);
  endfunction

  function automatic bit is_road(logic [31:0] word);
    return word[`TAK_MON_TYPE] == `TAK_MON_T_ROAD;
  endfunction

  // Drivers: the local words (the part of tak_mon), the upstream chip and the m_mon sink
  typedef struct packed {
    logic up;
    logic [31:0] data;
  } local_beat_t;
  typedef struct packed {
    logic last;
    logic [31:0] data;
  } up_beat_t;

  local_beat_t local_queue[$];
  up_beat_t up_queue[$];
  int local_valid_pct = 90;
  int up_valid_pct = 90;
  int ready_pct = 90;
  int stall_pct = 0;
  int ready_stall = 0;
  bit hold_ready = 0;
  bit drive_stop = 0;

  always @(posedge clk) begin
    if (!rst_n || dp_flush || drive_stop) begin
      local_valid <= 1'b0;
    end else if (!local_valid || local_ready) begin
      if (local_queue.size() > 0 && $urandom_range(0, 99) < local_valid_pct) begin
        local_beat_t beat;
        beat = local_queue.pop_front();
        local_valid <= 1'b1;
        local_up <= beat.up;
        local_data <= beat.data;
      end else begin
        local_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!s_chain_tvalid || s_chain_tready) begin
      if (up_queue.size() > 0 && !drive_stop && $urandom_range(0, 99) < up_valid_pct) begin
        up_beat_t beat;
        beat = up_queue.pop_front();
        s_chain_tvalid <= 1'b1;
        s_chain_tlast  <= beat.last;
        s_chain_tdata  <= beat.data;
      end else begin
        s_chain_tvalid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (ready_stall > 0) ready_stall <= ready_stall - 1;
    else if ($urandom_range(0, 999) < stall_pct) ready_stall <= $urandom_range(20, 300);
    m_mon_tready <= !hold_ready && (ready_stall == 0) && ($urandom_range(0, 99) < ready_pct);
  end

  always @(posedge clk) datapath_empty <= (local_queue.size() == 0);

  // Reference merge, written from the road chaining rules. It takes the words as they are
  // accepted on both ports and merges as early as it can, so it is ahead of the unit. Only the
  // timeout, the lost close and the idle rule depend on time.
  class LocalEvent;
    logic [7:0] tag;
    bit up;
    logic [31:0] words[$];
    bit ended;
    logic [31:0] last_word;
    longint end_cycle;
  endclass

  class Item;
    int kind;
    logic [7:0] tag;
    bit good;
    bit mismatch;
    logic [31:0] words[$];
  endclass

  class Frame;
    logic [7:0] tag;
    logic [31:0] local_words[$];
    logic [31:0] up_words[$];
    logic [31:0] last_word;
    bit partial;
  endclass

  longint cycle = 0;
  int errors = 0;

  LocalEvent events[$];
  LocalEvent building;
  Item items[$];
  Frame expected[$];

  // Write side
  bit ref_open, ref_tail, ref_hold, ref_frame;
  logic [31:0] ref_hold_word;
  logic [7:0] ref_frame_tag;
  // Merge
  int ref_mode;
  bit ref_joined, ref_lost, ref_up_done;
  logic [4:0] ref_faults;
  bit ref_up_flushed, ref_up_error, ref_up_chain_error;
  int ref_up_roads;
  logic [31:0] ref_up_words[$];
  int ref_wait;
  // Counts
  longint ref_drops, ref_idle_drops, dut_drops, dut_idle_drops;
  int closes_seen, timeouts_seen, lost_closes_seen;
  int fault_seen[5];

  function automatic int relation(logic [7:0] up_tag, logic [7:0] tag);
    logic [7:0] distance = up_tag - tag;
    if (distance == 0) return 0;
    if (distance[7]) return -1;
    return 1;
  endfunction

  function automatic void emit(int kind, logic [7:0] tag, bit good, bit mismatch,
                               logic [31:0] first, logic [31:0] second, int count);
    Item item = new;
    item.kind = kind;
    item.tag = tag;
    item.good = good;
    item.mismatch = mismatch;
    if (count > 0) item.words.push_back(first);
    if (count > 1) item.words.push_back(second);
    items.push_back(item);
  endfunction

  function automatic void ref_clear_items(bit counted);
    if (counted) begin
      foreach (items[i]) ref_drops += items[i].words.size();
      if (ref_hold) ref_drops++;
    end
    items.delete();
    ref_hold  = 0;
    ref_frame = 0;
    ref_mode  = BOUNDARY;
  endfunction

  // Upstream items and frames
  function automatic void ref_upstream_word(logic [31:0] word, bit last);
    bit good = !(^word) && word[31:30] != 2'd3;
    logic [7:0] tag = word[`TAK_MR_TAG];
    if (last) begin
      bit end_good = good && word[31:30] == `TAK_MON_T_END;
      bit mismatch = end_good && ref_frame && word[`TAK_ME_TAG] != ref_frame_tag;
      if (ref_hold) begin
        emit(E_FORM, 0, 0, 0, 0, 0, 0);
        ref_drops++;
      end
      emit(E_END, word[`TAK_ME_TAG], end_good, mismatch, word, 0, 1);
      ref_hold  = 0;
      ref_frame = 0;
    end else if (ref_hold) begin
      if (good && word[31:30] == `TAK_MON_T_BITMAP && tag == ref_hold_word[`TAK_MR_TAG]) begin
        if (ref_frame && ref_frame_tag != tag) emit(E_CUT, 0, 0, 0, 0, 0, 0);
        emit(E_PACKET, tag, 1, 0, ref_hold_word, word, 2);
        ref_frame = 1;
        ref_frame_tag = tag;
      end else begin
        emit(E_FORM, 0, 0, 0, 0, 0, 0);
        ref_drops += 2;
      end
      ref_hold = 0;
    end else if (good && word[31:30] == `TAK_MON_T_ROAD) begin
      if (word[`TAK_MR_BITMAP_FOLLOWS]) begin
        ref_hold = 1;
        ref_hold_word = word;
      end else begin
        if (ref_frame && ref_frame_tag != tag) emit(E_CUT, 0, 0, 0, 0, 0, 0);
        emit(E_PACKET, tag, 1, 0, word, 0, 1);
        ref_frame = 1;
        ref_frame_tag = tag;
      end
    end else begin
      emit(E_FORM, 0, 0, 0, 0, 0, 0);
      ref_drops++;
    end
  endfunction

  function automatic bit has_item();
    foreach (items[i]) if (items[i].kind != E_FORM) return 1;
    return 0;
  endfunction

  // Form faults in front of the first item go with that item
  function automatic void take_forms(int count);
    repeat (count) void'(items.pop_front());
    if (count > 0) ref_faults[`TAK_CF_FORM] = 1;
  endfunction

  function automatic void fault(int bit_index);
    ref_faults[bit_index] = 1;
  endfunction

  function automatic void take_end(Item item);
    logic [31:0] word = item.words[0];
    ref_up_done = 1;
    if (item.good && !item.mismatch) begin
      ref_up_flushed = word[`TAK_ME_FLUSHED];
      ref_up_error = word[`TAK_ME_ERROR];
      ref_up_chain_error = word[`TAK_ME_CHAIN_ERROR];
      if (word[`TAK_ME_ROADS] != 13'h1FFF && word[`TAK_ME_ROADS] != ref_up_roads)
        fault(`TAK_CF_COUNT);
    end else if (item.good) begin
      if (ref_joined) fault(`TAK_CF_TAG);
    end else begin
      fault(`TAK_CF_FORM);
    end
  endfunction

  // One step of the upstream side of the current event, 1 when something was done
  function automatic bit ref_upstream_step(logic [7:0] tag);
    int  forms = 0;
    Item item;
    while (forms < items.size() && items[forms].kind == E_FORM) forms++;
    if (forms == items.size()) return 0;
    item = items[forms];
    case (ref_mode)
      BOUNDARY: begin
        if (item.kind == E_CUT) begin
          take_forms(forms);
          void'(items.pop_front());
        end else if (item.kind == E_END && !item.good) begin
          // A bad end word of a frame without packets has no tag, so it ends t
          take_forms(forms);
          void'(items.pop_front());
          fault(`TAK_CF_FORM);
          ref_drops++;
          ref_up_done = 1;
        end else begin
          int rel = relation(item.tag, tag);
          if (rel == 0) begin
            take_forms(forms);
            void'(items.pop_front());
            if (item.kind == E_PACKET) begin
              foreach (item.words[i]) ref_up_words.push_back(item.words[i]);
              ref_up_roads++;
              ref_mode = TAKE;
            end else begin
              take_end(item);
            end
            ref_joined = 1;
            ref_lost   = 0;
          end else if (rel < 0) begin
            take_forms(forms);
            void'(items.pop_front());
            if (ref_joined && !ref_lost) fault(`TAK_CF_TAG);
            ref_drops += item.words.size();
            if (item.kind == E_PACKET) ref_mode = DROP;
          end else begin
            if (ref_lost) fault(`TAK_CF_LOST);
            else if (ref_joined) fault(`TAK_CF_TAG);
            ref_lost = 0;
            ref_up_done = 1;
          end
        end
      end
      TAKE: begin
        take_forms(forms);
        void'(items.pop_front());
        if (item.kind == E_CUT) begin
          ref_up_done = 1;
          if (ref_joined) fault(`TAK_CF_TAG);
          ref_mode = BOUNDARY;
        end else if (item.kind == E_PACKET) begin
          foreach (item.words[i]) ref_up_words.push_back(item.words[i]);
          ref_up_roads++;
          ref_joined = 1;
        end else begin
          take_end(item);
          if (!item.good) ref_drops++;
          ref_joined = 1;
          ref_mode   = BOUNDARY;
        end
      end
      default: begin
        take_forms(forms);
        void'(items.pop_front());
        if (item.kind == E_CUT) begin
          ref_mode = BOUNDARY;
        end else if (item.kind == E_PACKET) begin
          ref_drops += item.words.size();
        end else begin
          ref_drops++;
          if (!item.good) fault(`TAK_CF_FORM);
          ref_mode = BOUNDARY;
        end
      end
    endcase
    return 1;
  endfunction

  function automatic void ref_new_event();
    ref_up_done = 0;
    ref_faults = 0;
    ref_up_flushed = 0;
    ref_up_error = 0;
    ref_up_chain_error = 0;
    ref_up_roads = 0;
    ref_up_words.delete();
  endfunction

  function automatic void ref_close(LocalEvent event_now);
    Frame frame = new;
    int   roads = ref_up_roads;
    frame.tag = event_now.tag;
    foreach (event_now.words[i]) begin
      frame.local_words.push_back(event_now.words[i]);
      if (is_road(event_now.words[i])) roads++;
    end
    frame.up_words = ref_up_words;
    frame.last_word = end_word(
        event_now.tag,
        roads,
        event_now.last_word[`TAK_ME_FLUSHED] || ref_up_flushed,
        event_now.last_word[`TAK_ME_ERROR] || ref_up_error,
        ref_up_chain_error,
        ref_faults
    );
    expected.push_back(frame);
    void'(events.pop_front());
    ref_new_event();
  endfunction

  function automatic void ref_merge();
    bit progress = 1;
    while (progress && events.size() > 0) begin
      LocalEvent event_now = events[0];
      progress = 0;
      if (event_now.up && !ref_up_done) progress = ref_upstream_step(event_now.tag);
      if (event_now.ended && (ref_up_done || !event_now.up)) begin
        ref_close(event_now);
        progress = 1;
      end
    end
  endfunction

  function automatic bit ref_up_idle();
    if (events.size() > 0) return !events[0].up;
    return !local_valid && local_queue.size() == 0 && (!run || !active_setting[`TAK_CH_UP]);
  endfunction

  // Timeout and the lost close, counted as the unit counts them
  function automatic void ref_time(bit accepted);
    LocalEvent event_now;
    bit waiting;
    if (events.size() == 0) begin
      if (accepted) ref_wait = 0;
      return;
    end
    event_now = events[0];
    waiting = event_now.up && event_now.ended && !ref_up_done && !has_item() &&
        cycle >= event_now.end_cycle + LOCAL_LATENCY;
    if (waiting && ref_lost) begin
      fault(`TAK_CF_LOST);
      ref_up_done = 1;
    end else if (accepted) begin
      ref_wait = 0;
    end else if (waiting) begin
      ref_wait++;
      if (timeout != 0 && ref_wait >= timeout) begin
        fault(`TAK_CF_TIMEOUT);
        ref_up_done = 1;
        ref_lost = 1;
        ref_wait = 0;
        if (ref_mode == TAKE) ref_mode = DROP;
      end
    end
  endfunction

  function automatic void ref_reset(bit port_reset);
    events.delete();
    building = null;
    ref_clear_items(0);
    ref_new_event();
    ref_joined = 0;
    ref_lost   = 0;
    ref_wait   = 0;
    if (port_reset) begin
      ref_open = 0;
      ref_tail = 0;
    end else begin
      ref_tail = ref_open;
    end
  endfunction

  // Scoreboard. The unit's frames are compared in order with the reference's, each source's
  // words in their own order. After a flush, the frames in flight may end in a flushed close.
  logic [31:0] rx_words[$];
  bit rx_sources[$];
  Frame flush_list[$];
  bit flush_mode = 0;
  int frames_matched = 0;
  int flushed_closes = 0;
  int explicit_checks = 0;
  int fault_expect[int];

  function automatic void report(string text);
    $error("%s at cycle %0d", text, cycle);
    errors++;
  endfunction

  function automatic bit prefix_of(logic [31:0] part[$], logic [31:0] whole[$]);
    if (part.size() > whole.size()) return 0;
    foreach (part[i]) if (part[i] !== whole[i]) return 0;
    return 1;
  endfunction

  function automatic bit same(logic [31:0] left[$], logic [31:0] right[$]);
    return left.size() == right.size() && prefix_of(left, right);
  endfunction

  function automatic void check_packets(logic [31:0] words[$], bit sources[$]);
    for (int i = 0; i < words.size(); i++) begin
      if (is_road(words[i]) && words[i][`TAK_MR_BITMAP_FOLLOWS]) begin
        if (i + 1 >= words.size() || sources[i+1] != sources[i] ||
            words[i+1][31:30] != `TAK_MON_T_BITMAP ||
            words[i+1][`TAK_MB_TAG] != words[i][`TAK_MR_TAG])
          report($sformatf("packet split after word %h", words[i]));
      end
    end
  endfunction

  function automatic void frame_done();
    logic [31:0] local_words[$];
    logic [31:0] up_words[$];
    logic [31:0] last = rx_words[$];
    int roads = 0;
    for (int i = 0; i + 1 < rx_words.size(); i++) begin
      if (rx_sources[i]) up_words.push_back(rx_words[i]);
      else local_words.push_back(rx_words[i]);
      if (is_road(rx_words[i])) roads++;
    end
    check_packets(rx_words, rx_sources);
    if (rx_sources[$]) report("end-event word marked upstream");
    for (int c = 0; c < 5; c++) if (last[24+c]) fault_seen[c]++;
    if (fault_expect.exists(int'(last[7:0]))) begin
      if (last[28:24] !== fault_expect[int'(last[7:0])][4:0])
        report($sformatf(
               "tag %0d: faults %b, expected %b",
               last[7:0],
               last[28:24],
               fault_expect[int'(last[7:0])][4:0]
               ));
      explicit_checks++;
      fault_expect.delete(int'(last[7:0]));
    end
    if (flush_mode) begin
      Frame frame;
      if (flush_list.size() == 0) begin
        report($sformatf("frame %h after the flush close", last));
      end else begin
        frame = flush_list.pop_front();
        if (!frame.partial && last === frame.last_word && same(
                local_words, frame.local_words
            ) && same(
                up_words, frame.up_words
            )) begin
          frames_matched++;
        end else if (last === end_word(
                frame.tag, roads, 1, 0, 0, 0
            ) && prefix_of(
                local_words, frame.local_words
            ) && prefix_of(
                up_words, frame.up_words
            )) begin
          flushed_closes++;
          flush_list.delete();
        end else begin
          report($sformatf(
                 "frame ending %h at the flush, expected %h or a close of tag %0d",
                 last,
                 frame.last_word,
                 frame.tag
                 ));
        end
      end
    end else if (expected.size() == 0) begin
      report($sformatf("frame ending %h not expected", last));
    end else begin
      Frame frame = expected.pop_front();
      if (last !== frame.last_word)
        report($sformatf("end-event word %h, expected %h", last, frame.last_word));
      if (!same(local_words, frame.local_words))
        report($sformatf(
               "tag %0d: %0d local words differ from the %0d expected",
               frame.tag,
               local_words.size(),
               frame.local_words.size()
               ));
      if (!same(up_words, frame.up_words))
        report($sformatf(
               "tag %0d: %0d upstream words differ from the %0d expected",
               frame.tag,
               up_words.size(),
               frame.up_words.size()
               ));
      frames_matched++;
    end
    rx_words.delete();
    rx_sources.delete();
  endfunction

  // Frames are compared once the reference has them, so the unit's frames wait here
  class Received;
    logic [31:0] words[$];
    bit sources[$];
  endclass
  Received held[$];

  function automatic void compare_held();
    while (held.size() > 0 && (flush_mode || expected.size() > 0)) begin
      Received frame = held.pop_front();
      rx_words   = frame.words;
      rx_sources = frame.sources;
      frame_done();
    end
  endfunction

  function automatic void start_flush();
    compare_held();
    flush_list = expected;
    expected.delete();
    if (events.size() > 0) begin
      Frame frame = new;
      frame.tag = events[0].tag;
      foreach (events[0].words[i]) frame.local_words.push_back(events[0].words[i]);
      frame.up_words = ref_up_words;
      frame.partial  = 1;
      flush_list.push_back(frame);
    end
    flush_mode = 1;
  endfunction

  // Throughput checks of the rate run
  bit check_pairs = 0;
  bit last_follows = 0;
  longint first_word_cycle = -1;
  longint last_word_cycle = 0;
  longint words_out = 0;

  // Latency of an empty unit
  bit probe = 0;
  longint probe_local = -1;
  longint probe_mon = -1;
  always @(posedge clk) begin
    if (probe && local_valid && local_ready && probe_local < 0) probe_local = cycle;
    if (probe && m_mon_tvalid && probe_mon < 0) probe_mon = cycle;
  end

  // Sampling of both ports, reference and scoreboard, once per cycle
  always @(posedge clk) begin
    bit up_accept;
    up_accept = s_chain_tvalid && s_chain_tready;
    cycle <= cycle + 1;
    if (!rst_n) begin
      ref_reset(1);
      expected.delete();
      held.delete();
      rx_words.delete();
      rx_sources.delete();
      flush_mode = 0;
      flush_list.delete();
      ref_drops = dut_drops;
      ref_idle_drops = dut_idle_drops;
    end else begin
      dut_drops += drop_count;
      dut_idle_drops += idle_drop;

      // Upstream words, with the idle state as it was in this cycle
      if (!dp_flush && ref_up_idle()) ref_clear_items(1);
      if (up_accept && dp_flush) report("s_chain word accepted in the flush cycle");
      if (up_accept) begin
        if (ref_up_idle()) ref_idle_drops++;
        else if (ref_tail) ref_drops++;
        else ref_upstream_word(s_chain_tdata, s_chain_tlast);
        if (s_chain_tlast) ref_tail = 0;
        ref_open = !s_chain_tlast;
      end

      // Local words
      if (local_valid && local_ready && !dp_flush) begin
        if (building == null) begin
          building = new;
          building.tag = (local_data[31:30] == `TAK_MON_T_END) ? local_data[7:0] :
              local_data[`TAK_MR_TAG];
          building.up = local_up;
          events.push_back(building);
        end
        if (local_data[31:30] == `TAK_MON_T_END) begin
          building.ended = 1;
          building.last_word = local_data;
          building.end_cycle = cycle;
          building = null;
        end else begin
          building.words.push_back(local_data);
        end
      end

      if (run_start) ref_joined = 0;
      ref_merge();
      ref_time(up_accept);
      ref_merge();

      // Monitor port
      if (m_mon_tvalid && m_mon_tready) begin
        if (^m_mon_tdata) report($sformatf("m_mon word %h with odd parity", m_mon_tdata));
        if (m_mon_tlast != (m_mon_tdata[31:30] == `TAK_MON_T_END))
          report("tlast differs from the end-event kind");
        if (check_pairs && last_follows && m_mon_tdata[31:30] != `TAK_MON_T_BITMAP)
          report("bitmap word not in the cycle after its road word");
        last_follows = is_road(m_mon_tdata) && m_mon_tdata[`TAK_MR_BITMAP_FOLLOWS];
        if (first_word_cycle < 0) first_word_cycle = cycle;
        last_word_cycle = cycle;
        words_out++;
        rx_words.push_back(m_mon_tdata);
        rx_sources.push_back(m_mon_upstream);
        if (m_mon_tlast) begin
          Received frame;
          frame = new;
          frame.words = rx_words;
          frame.sources = rx_sources;
          held.push_back(frame);
          rx_words.delete();
          rx_sources.delete();
        end
      end else if (check_pairs && last_follows && m_mon_tready) begin
        report("bitmap word not in the cycle after its road word");
        last_follows = 0;
      end
      compare_held();

      if (dp_flush) begin
        start_flush();
        ref_reset(0);
      end else if (flush_mode && !flush_busy && !m_mon_tvalid && held.size() == 0) begin
        if (rx_words.size() > 0) report("frame left open by the flush");
        flush_mode = 0;
        flush_list.delete();
      end
    end
  end

  // Stimulus
  int num_events;
  int fault_pct;
  int max_roads;
  int bitmap_pct;
  int flushes;
  int resets;
  longint budget;
  string test;
  logic [7:0] next_tag = 0;

  always @(posedge clk) begin
    if (cycle > budget) begin
      $display("%0d events, %0d frames expected, %0d held, %0d local and %0d upstream words",
               events.size(), expected.size(), held.size(), local_queue.size(), up_queue.size());
      $fatal(1, "watchdog at cycle %0d", cycle);
    end
  end

  function automatic void push_local(logic [31:0] word, bit up);
    local_queue.push_back({up, word});
  endfunction

  function automatic void push_up(logic [31:0] word, bit last);
    up_queue.push_back({last, word});
  endfunction

  // A local event of tag with the given roads, bitmap words when bitmap is set
  function automatic void local_event(logic [7:0] tag, int roads, bit bitmap, bit up = 1,
                                      bit error = 0);
    for (int i = 0; i < roads; i++) begin
      push_local(road_word(tag, 12'($urandom), 4'd2, bitmap), up);
      if (bitmap) push_local(bitmap_word(tag, 8'($urandom)), up);
    end
    push_local(end_word(tag, roads, 0, error, 0, 0), up);
  endfunction

  // Upstream frame kinds
  typedef enum int {
    F_GOOD,
    F_ROAD_PARITY,
    F_BITMAP_PARITY,
    F_END_PARITY,
    F_END_BAD_KIND,
    F_FOLLOWS_FLIP,
    F_BAD_KIND,
    F_END_KIND,
    F_STRAY_BITMAP,
    F_BROKEN_BY_ROAD,
    F_BROKEN_BY_END,
    F_CUT,
    F_END_TAG,
    F_COUNT,
    F_COUNT_MAX,
    F_FLAGS,
    F_FOLLOWS_CLEAR,
    F_KINDS
  } frame_kind_t;

  // Upstream frame of tag, as the upstream chip sends it, with one fault of the given kind
  function automatic void up_frame(logic [7:0] tag, int roads, bit bitmap, frame_kind_t kind);
    int spot = (roads > 0) ? $urandom_range(0, roads - 1) : 0;
    int count = roads;
    bit flags = (kind == F_FLAGS);
    // Without packets, an end word of another tag would be a frame far ahead
    if (roads == 0 && kind inside {F_ROAD_PARITY, F_BITMAP_PARITY, F_FOLLOWS_FLIP,
                                   F_BROKEN_BY_ROAD, F_BROKEN_BY_END, F_FOLLOWS_CLEAR, F_CUT,
                                   F_END_TAG})
      kind = F_BAD_KIND;
    for (int i = 0; i < roads; i++) begin
      logic [31:0] road = road_word(tag, 12'($urandom), 4'd1, bitmap);
      logic [31:0] bits = bitmap_word(tag, 8'($urandom));
      if (i == spot) begin
        case (kind)
          F_ROAD_PARITY: road[3] = !road[3];
          F_BITMAP_PARITY:
          if (bitmap) bits[5] = !bits[5];
          else road[9] = !road[9];
          F_FOLLOWS_FLIP: road[`TAK_MR_BITMAP_FOLLOWS] = !road[`TAK_MR_BITMAP_FOLLOWS];
          F_FOLLOWS_CLEAR: road = with_parity(road ^ (32'd1 << `TAK_MR_BITMAP_FOLLOWS));
          F_BAD_KIND: push_up(with_parity(32'hC000_0000 | 32'($urandom_range(0, 255))), 0);
          F_END_KIND: push_up(end_word(tag, 1, 0, 0, 0, 0), 0);
          F_STRAY_BITMAP: push_up(bitmap_word(tag, 8'h5A), 0);
          F_BROKEN_BY_ROAD: begin
            push_up(road_word(tag, 12'h123, 4'd1, 1), 0);
          end
          F_CUT: begin
            if (i > 0) return;
          end
          default: ;
        endcase
      end
      push_up(road, 0);
      if (bitmap) push_up(bits, 0);
    end
    if (kind == F_CUT) return;
    if (kind == F_BROKEN_BY_END) begin
      push_up(road_word(tag, 12'h456, 4'd1, 1), 0);
      count++;
    end
    if (kind == F_COUNT) count = count + 1 + $urandom_range(0, 3);
    if (kind == F_COUNT_MAX) count = 8191;
    begin
      logic [31:0] last = end_word(
          kind == F_END_TAG ? tag + 8'd77 : tag,
          count,
          flags,
          flags || $urandom_range(
              0, 3
          ) == 0,
          flags,
          0
      );
      if (kind == F_END_PARITY) last[1] = !last[1];
      if (kind == F_END_BAD_KIND) last = with_parity(last | 32'hC000_0000);
      push_up(last, 1);
    end
  endfunction

  // Waits
  task automatic settle(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic drain();
    while (local_queue.size() > 0 || up_queue.size() > 0 || local_valid || s_chain_tvalid)
      @(posedge clk);
  endtask

  task automatic quiesce();
    int waited = 0;
    drain();
    while (!(idle && events.size() == 0 && expected.size() == 0 && held.size() == 0 &&
             !m_mon_tvalid)) begin
      @(posedge clk);
      if (++waited > 200000) begin
        report($sformatf(
               "not quiet: %0d events, %0d frames expected, idle %0d",
               events.size(),
               expected.size(),
               idle
               ));
        $fatal(1, "TEST FAILED: %0d errors", errors);
      end
    end
    settle(8);
  endtask

  task automatic wait_local();
    int waited = 0;
    while (!(local_queue.size() == 0 && !local_valid && events.size() == 0 &&
             expected.size() == 0 && held.size() == 0 && idle)) begin
      @(posedge clk);
      if (++waited > 200000) $fatal(1, "local events not done");
    end
  endtask

  task automatic pulse_run_start();
    @(posedge clk);
    run_next <= 1'b1;
    @(posedge clk);
    run_start <= 1'b1;
    @(posedge clk);
    run_start <= 1'b0;
  endtask

  // With late set, STATUS[2] follows the flush pulse a cycle later, so only the pulse itself
  // keeps an upstream word out in the flush cycle
  task automatic do_flush(bit late = 0);
    int waited = 0;
    @(posedge clk);
    dp_flush_next   <= 1'b1;
    flush_busy_next <= !late;
    @(posedge clk);
    local_queue.delete();
    dp_flush_next   <= 1'b0;
    flush_busy_next <= 1'b1;
    repeat ($urandom_range(1, 40)) @(posedge clk);
    hold_ready = 0;
    while (flush_busy) begin
      @(posedge clk);
      if (++waited > 5000) $fatal(1, "flush busy for 5000 cycles");
    end
    repeat ($urandom_range(0, 10)) @(posedge clk);
    flush_busy_next <= 1'b0;
  endtask

  task automatic do_reset();
    @(posedge clk);
    rst_n <= 1'b0;
    local_queue.delete();
    repeat ($urandom_range(2, 6)) @(posedge clk);
    rst_n <= 1'b1;
    run_next <= 1'b0;
  endtask

  task automatic expect_faults(logic [7:0] tag, logic [4:0] faults);
    fault_expect[int'(tag)] = faults;
  endtask

  function automatic logic [4:0] bit_of(int index);
    return 5'd1 << index;
  endfunction

  task automatic check_counts(string where);
    settle(200);
    // The reference drops behind items as soon as they come, so after a flush it can have
    // counted words that the unit still held and then emptied without counting
    if (flushes > 0 && test == "random") begin
      if (dut_drops > ref_drops)
        report($sformatf("%s: %0d words dropped, at most %0d expected", where, dut_drops, ref_drops
               ));
    end else if (ref_drops != dut_drops)
      report($sformatf("%s: %0d words dropped, expected %0d", where, dut_drops, ref_drops));
    if (ref_idle_drops != dut_idle_drops)
      report($sformatf("%s: %0d idle drops, expected %0d", where, dut_idle_drops, ref_idle_drops));
  endtask

  task automatic start_chain();
    active_setting <= 10'h102;
    pulse_run_start();
  endtask

  // Random traffic with faults, stalls on both sides and optional flushes and resets
  task automatic random_run();
    frame_kind_t kinds[$] = '{
        F_ROAD_PARITY,
        F_BITMAP_PARITY,
        F_END_PARITY,
        F_END_BAD_KIND,
        F_FOLLOWS_FLIP,
        F_BAD_KIND,
        F_END_KIND,
        F_STRAY_BITMAP,
        F_BROKEN_BY_ROAD,
        F_BROKEN_BY_END,
        F_CUT,
        F_END_TAG,
        F_COUNT,
        F_COUNT_MAX,
        F_FLAGS,
        F_FOLLOWS_CLEAR
    };
    int flush_every = (flushes > 0) ? num_events / (flushes + 1) : 0;
    int reset_every = (resets > 0) ? num_events / (resets + 1) : 0;
    start_chain();
    for (int e = 0; e < num_events; e++) begin
      logic [7:0] tag = next_tag++;
      int roads = ($urandom_range(0, 9) == 0) ? 0 : $urandom_range(1, max_roads);
      int up_roads = ($urandom_range(0, 9) == 0) ? 0 : $urandom_range(1, max_roads);
      bit bitmap = $urandom_range(0, 99) < bitmap_pct;
      bit up_bitmap = $urandom_range(0, 99) < bitmap_pct;
      int pick = $urandom_range(0, 99);
      // A flush drops the local words still waiting here, so flush runs keep this short
      while (local_queue.size() > (flushes > 0 ? 60 : 400) || up_queue.size() > 400) @(posedge clk);
      local_event(tag, roads, bitmap, 1, $urandom_range(0, 4) == 0);
      if (e + 2 >= num_events || pick >= fault_pct) begin
        up_frame(tag, up_roads, up_bitmap, F_GOOD);
      end else if (pick % 4 == 0) begin
        case ($urandom_range(
            0, 2
        ))
          0: ;
          1: begin
            up_frame(tag, up_roads, up_bitmap, F_GOOD);
            up_frame(tag, up_roads, up_bitmap, F_GOOD);
          end
          default: begin
            up_frame(tag + 8'd1, up_roads, up_bitmap, F_GOOD);
            up_frame(tag, up_roads, up_bitmap, F_GOOD);
          end
        endcase
      end else begin
        up_frame(tag, up_roads, up_bitmap, kinds[$urandom_range(0, kinds.size()-1)]);
      end
      if (flush_every > 0 && e % flush_every == flush_every / 2 && e > 0) begin
        settle($urandom_range(0, 200));
        do_flush();
        pulse_run_start();
      end
      if (reset_every > 0 && e % reset_every == reset_every / 3 && e > 0) begin
        settle($urandom_range(0, 300));
        do_reset();
        up_queue.delete();
        settle(2);
        start_chain();
      end
    end
    // Upstream words of flushed events can be left over, so the chip is stopped at the end
    wait_local();
    run_next <= 0;
    quiesce();
    check_counts("random run");
  endtask

  // One event per fault kind, each checked against its hand-worked faults as well
  task automatic faults_run();
    logic [4:0] form = bit_of(`TAK_CF_FORM);
    logic [4:0] tag_fault = bit_of(`TAK_CF_TAG);
    logic [4:0] count = bit_of(`TAK_CF_COUNT);
    start_chain();

    // Joined by a good frame
    local_event(0, 3, 1);
    up_frame(0, 3, 1, F_GOOD);
    expect_faults(0, 0);
    quiesce();
    if (!joined) report("not joined after a frame of the local tag");

    local_event(1, 2, 0);
    up_frame(1, 3, 0, F_ROAD_PARITY);
    expect_faults(1, form | count);
    local_event(2, 2, 1);
    up_frame(2, 3, 1, F_BITMAP_PARITY);
    expect_faults(2, form | count);
    local_event(3, 1, 1);
    up_frame(3, 2, 1, F_END_PARITY);
    expect_faults(3, form);
    local_event(4, 1, 1);
    up_frame(4, 3, 1, F_FOLLOWS_FLIP);
    expect_faults(4, form | count);
    local_event(5, 1, 0);
    up_frame(5, 2, 0, F_BAD_KIND);
    expect_faults(5, form);
    local_event(6, 1, 0);
    up_frame(6, 2, 1, F_END_KIND);
    expect_faults(6, form);
    local_event(7, 0, 0);
    up_frame(7, 2, 1, F_STRAY_BITMAP);
    expect_faults(7, form);
    local_event(8, 2, 1);
    up_frame(8, 2, 1, F_BROKEN_BY_ROAD);
    expect_faults(8, form | count);
    local_event(9, 2, 1);
    up_frame(9, 2, 1, F_BROKEN_BY_END);
    expect_faults(9, form | count);
    quiesce();

    // Missing, behind, cut and another tag in the end word
    local_event(10, 2, 0);
    local_event(11, 1, 0);
    up_frame(11, 2, 0, F_GOOD);
    expect_faults(10, tag_fault);
    expect_faults(11, 0);
    quiesce();
    local_event(12, 1, 1);
    up_frame(11, 2, 0, F_GOOD);
    up_frame(12, 2, 1, F_GOOD);
    expect_faults(12, tag_fault);
    quiesce();
    local_event(13, 1, 0);
    local_event(14, 1, 0);
    up_frame(13, 3, 0, F_CUT);
    up_frame(14, 2, 0, F_GOOD);
    expect_faults(13, tag_fault);
    expect_faults(14, 0);
    quiesce();
    local_event(15, 1, 0);
    up_frame(15, 2, 0, F_END_TAG);
    expect_faults(15, tag_fault);

    // Counts and the upstream end-event fields
    local_event(16, 1, 0);
    up_frame(16, 2, 0, F_COUNT);
    expect_faults(16, count);
    local_event(17, 1, 0);
    up_frame(17, 2, 0, F_COUNT_MAX);
    expect_faults(17, 0);
    local_event(18, 0, 0);
    up_frame(18, 0, 0, F_FLAGS);
    expect_faults(18, 0);
    local_event(19, 0, 0, 1, 1);
    up_frame(19, 0, 0, F_GOOD);
    expect_faults(19, 0);
    quiesce();

    // Bad end words of frames without packets end the event being merged, and the next event
    // merges as usual
    local_event(20, 2, 0);
    up_frame(20, 0, 0, F_END_PARITY);
    expect_faults(20, form);
    local_event(21, 1, 1);
    up_frame(21, 2, 1, F_GOOD);
    expect_faults(21, 0);
    local_event(22, 1, 0);
    up_frame(22, 0, 0, F_END_BAD_KIND);
    expect_faults(22, form);
    local_event(23, 1, 0);
    up_frame(23, 2, 1, F_END_BAD_KIND);
    expect_faults(23, form);
    local_event(24, 1, 0);
    up_frame(24, 1, 0, F_GOOD);
    expect_faults(24, 0);
    quiesce();
    check_counts("fault kinds");
  endtask

  // Timeout, the lost state and the way back
  task automatic lost_run();
    logic [4:0] timeout_fault = bit_of(`TAK_CF_TIMEOUT);
    logic [4:0] lost_fault = bit_of(`TAK_CF_LOST);
    logic [4:0] tag_fault = bit_of(`TAK_CF_TAG);
    timeout <= 200;
    start_chain();
    local_event(19, 1, 0);
    up_frame(19, 1, 0, F_GOOD);
    expect_faults(19, 0);
    quiesce();

    local_event(20, 2, 1);
    expect_faults(20, timeout_fault);
    drain();
    settle(600);
    if (!lost) report("not lost after the timeout");
    local_event(21, 1, 0);
    expect_faults(21, lost_fault);
    quiesce();

    // Late frames are dropped without a tag fault, and a frame of the local tag rejoins. Four
    // words, so that the small queue holds them all before the local event comes.
    up_frame(20, 0, 0, F_GOOD);
    up_frame(21, 0, 0, F_GOOD);
    up_frame(22, 1, 0, F_GOOD);
    drain();
    settle(40);
    local_event(22, 1, 0);
    expect_faults(22, 0);
    quiesce();
    if (lost) report("still lost after a frame of the local tag");

    // Timeout in the middle of a frame, whose rest is dropped later
    local_event(23, 1, 0);
    up_frame(23, 3, 0, F_CUT);
    expect_faults(23, timeout_fault);
    drain();
    settle(600);
    up_queue.push_back({1'b0, road_word(23, 12'h77, 4'd1, 0)});
    up_queue.push_back({1'b1, end_word(23, 4, 0, 0, 0, 0)});
    drain();
    settle(40);
    local_event(24, 1, 0);
    up_frame(24, 1, 0, F_GOOD);
    expect_faults(24, 0);
    quiesce();

    // Lost, then a frame ahead of the local tag
    local_event(25, 1, 0);
    expect_faults(25, timeout_fault);
    drain();
    settle(600);
    up_frame(27, 1, 0, F_GOOD);
    drain();
    settle(40);
    local_event(26, 1, 0);
    local_event(27, 1, 0);
    expect_faults(26, lost_fault);
    expect_faults(27, 0);
    quiesce();
    if (lost) report("still lost after a frame ahead of the local tag");

    // Words that keep arriving restart the counter, so no timeout
    local_event(28, 1, 0);
    drain();
    for (int i = 0; i < 4; i++) begin
      settle(150);
      up_frame(8'd10 + 8'(i), 1, 0, F_GOOD);
    end
    settle(150);
    up_frame(28, 1, 0, F_GOOD);
    expect_faults(28, tag_fault);
    quiesce();

    // A bad end word without packets while lost ends its event with a form fault and leaves
    // the mark set, since it has no tag
    local_event(29, 1, 0);
    expect_faults(29, timeout_fault);
    drain();
    settle(600);
    up_frame(29, 0, 0, F_END_PARITY);
    drain();
    settle(40);
    local_event(30, 1, 0);
    expect_faults(30, bit_of(`TAK_CF_FORM));
    quiesce();
    if (!lost) report("lost mark cleared by a bad end word");
    local_event(31, 1, 0);
    expect_faults(31, lost_fault);
    quiesce();
    up_frame(32, 1, 0, F_GOOD);
    drain();
    settle(40);
    local_event(32, 1, 0);
    expect_faults(32, 0);
    quiesce();
    if (lost) report("still lost after a frame of the local tag");
    check_counts("lost run");
  endtask

  // Joining after run set and a flush
  task automatic join_run();
    logic [4:0] form = bit_of(`TAK_CF_FORM);
    logic [4:0] count = bit_of(`TAK_CF_COUNT);
    start_chain();
    if (joined) report("joined right after run set");
    local_event(40, 1, 0);
    local_event(41, 1, 0);
    up_frame(41, 2, 0, F_GOOD);
    expect_faults(40, 0);
    expect_faults(41, 0);
    quiesce();
    if (!joined) report("not joined");

    pulse_run_start();
    local_event(42, 1, 1);
    up_frame(39, 2, 1, F_GOOD);
    up_frame(42, 2, 1, F_GOOD);
    expect_faults(42, 0);
    quiesce();

    pulse_run_start();
    local_event(43, 1, 0);
    up_frame(43, 2, 0, F_ROAD_PARITY);
    expect_faults(43, form | count);
    quiesce();

    // Run set while an event waits for its upstream: the event goes on, joining
    local_event(44, 1, 0);
    drain();
    settle(50);
    pulse_run_start();
    up_frame(42, 1, 0, F_GOOD);
    up_frame(44, 1, 0, F_GOOD);
    expect_faults(44, 0);
    quiesce();
    if (!joined) report("not joined after the frame of the waiting event");
    check_counts("join run");
  endtask

  // Flushes with frames open on both sides, and between frames
  task automatic flush_run();
    up_beat_t rest[$];
    start_chain();
    local_event(50, 1, 0);
    up_frame(50, 1, 0, F_GOOD);
    quiesce();

    // m_mon held in the middle of the merged frame, the upstream frame half sent
    hold_ready = 1;
    drive_stop = 1;
    local_event(51, 30, 1);
    up_frame(51, 10, 1, F_GOOD);
    repeat (8) rest.push_front(up_queue.pop_back());
    drive_stop = 0;
    settle(100);
    drive_stop = 1;
    settle(10);
    do_flush();
    if (!frame_open) report("upstream frame not open after half a frame");
    foreach (rest[i]) up_queue.push_back(rest[i]);
    drive_stop = 0;
    settle(50);
    if (flush_mode) report("flush not finished");
    pulse_run_start();
    local_event(52, 2, 0);
    up_frame(52, 2, 0, F_GOOD);
    expect_faults(52, 0);
    quiesce();
    if (frame_open) report("upstream frame still open");

    // Between frames nothing is dropped
    do_flush();
    pulse_run_start();
    local_event(53, 2, 0);
    up_frame(53, 2, 1, F_GOOD);
    expect_faults(53, 0);
    quiesce();
    if (!joined) report("not joined after a flush between frames");

    // Upstream words offered in the flush cycle itself
    up_valid_pct = 100;
    local_event(54, 2, 0);
    up_frame(54, 12, 0, F_GOOD);
    settle(6);
    do_flush(1);
    pulse_run_start();
    local_event(55, 2, 0);
    up_frame(55, 2, 0, F_GOOD);
    expect_faults(55, 0);
    quiesce();
    check_counts("flush run");
  endtask

  // m_mon held until the local queue is full, then released
  task automatic full_run();
    int waited = 0;
    start_chain();
    hold_ready = 1;
    for (int e = 0; e < num_events; e++) begin
      local_event(8'(e), 60, 1);
      up_frame(8'(e), 10, 1, F_GOOD);
    end
    while (local_ready || local_peak < local_depth) begin
      @(posedge clk);
      if (++waited > 100000) $fatal(1, "local queue never full");
    end
    settle(100);
    hold_ready = 0;
    quiesce();
    if (local_peak != local_depth || up_peak == 0)
      report($sformatf("peaks %0d and %0d", local_peak, up_peak));
    check_counts("full run");
  endtask

  // The upstream side idle: run clear, a stopped chip and events without the upstream enable
  task automatic idle_run();
    longint count_base;
    run_next <= 0;
    settle(5);
    count_base = dut_idle_drops;
    up_frame(60, 4, 1, F_GOOD);
    quiesce();
    if (dut_idle_drops - count_base != 9) report("run clear: words not dropped as idle");

    // Queued words are dropped once the chip stops
    start_chain();
    count_base = dut_drops;
    up_frame(61, 3, 0, F_GOOD);
    drain();
    settle(20);
    if (up_peak == 0) report("upstream queue peak not seen");
    run_next <= 0;
    settle(50);
    if (dut_drops - count_base != 4)
      report($sformatf("%0d queued words dropped", dut_drops - count_base));

    // Events without the upstream enable pass as they are
    start_chain();
    local_event(62, 2, 1, 1);
    up_frame(62, 1, 0, F_GOOD);
    quiesce();
    local_event(63, 3, 1, 0);
    local_event(64, 0, 0, 0, 1);
    expect_faults(63, 0);
    quiesce();
    local_event(65, 1, 0, 1);
    up_frame(65, 1, 1, F_GOOD);
    expect_faults(65, 0);
    quiesce();

    // Peaks clear on a counter clear
    @(posedge clk);
    level_clear <= 1;
    @(posedge clk);
    level_clear <= 0;
    settle(2);
    if (local_peak != 0 || up_peak != 0) report("peaks not cleared");
    check_counts("idle run");
  endtask

  // Port resets in the middle of traffic, then a word in the first cycle after the reset
  task automatic reset_run();
    start_chain();
    local_event(70, 20, 1);
    up_frame(70, 20, 1, F_GOOD);
    settle(30);
    rst_n <= 0;
    local_queue.delete();
    up_queue.delete();
    settle(3);
    if (m_mon_tvalid || s_chain_tready || local_ready) report("ports not quiet in reset");
    push_up(end_word(1, 0, 0, 0, 0, 0), 1);
    settle(2);
    rst_n <= 1;
    run_next <= 0;
    @(posedge clk);
    @(posedge clk);
    settle(3);
    if (dut_idle_drops != ref_idle_drops || ref_idle_drops == 0)
      report("word after the reset not dropped as idle");
    start_chain();
    local_event(71, 2, 1);
    up_frame(71, 2, 1, F_GOOD);
    expect_faults(71, 0);
    quiesce();
    check_counts("reset run");
  endtask

  // One word per cycle through the merge
  task automatic rate_run();
    longint start_words;
    longint start_cycle;
    local_valid_pct = 100;
    up_valid_pct = 100;
    ready_pct = 100;
    stall_pct = 0;
    start_chain();
    probe = 1;
    local_event(79, 1, 0, 0);
    quiesce();
    $display("latency from the local word to m_mon valid: %0d cycles", probe_mon - probe_local);
    probe = 0;
    up_frame(80, 1, 0, F_GOOD);
    quiesce();
    check_pairs = 1;
    drive_stop  = 1;
    for (int e = 0; e < num_events; e++) begin
      local_event(8'd81 + 8'(e), 40, e % 2);
      up_frame(8'd81 + 8'(e), 40, (e / 2) % 2, F_GOOD);
    end
    settle(2);
    start_words = words_out;
    start_cycle = cycle;
    drive_stop  = 0;
    drain();
    quiesce();
    begin
      real rate = real'(words_out - start_words) / real'(last_word_cycle - start_cycle);
      $display("m_mon words per cycle: %0.3f", rate);
      if (rate < 0.95) report("merge below one word per cycle");
    end
    check_pairs = 0;
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("small=%d", small_build)) small_build = 0;
    if (!$value$plusargs("events=%d", num_events)) num_events = 300;
    if (!$value$plusargs("faults=%d", fault_pct)) fault_pct = 30;
    if (!$value$plusargs("max_roads=%d", max_roads)) max_roads = 20;
    if (!$value$plusargs("bitmap=%d", bitmap_pct)) bitmap_pct = 50;
    if (!$value$plusargs("valid=%d", local_valid_pct)) local_valid_pct = 85;
    if (!$value$plusargs("up_valid=%d", up_valid_pct)) up_valid_pct = 85;
    if (!$value$plusargs("ready=%d", ready_pct)) ready_pct = 85;
    if (!$value$plusargs("stall=%d", stall_pct)) stall_pct = 3;
    if (!$value$plusargs("flushes=%d", flushes)) flushes = 0;
    if (!$value$plusargs("resets=%d", resets)) resets = 0;
    void'($urandom(seed));
    budget = 200000 + longint'(num_events) * (max_roads * 20 + 400);
    local_depth = small_build ? 8 : `TAK_CHAIN_LOCAL_DEPTH;
    up_depth = small_build ? 4 : `TAK_CHAIN_UP_DEPTH;

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    if (!$value$plusargs("timeout=%d", timeout)) timeout <= 0;
    settle(2);

    case (test)
      "random": random_run();
      "faults": faults_run();
      "lost":   lost_run();
      "join":   join_run();
      "flush":  flush_run();
      "idle":   idle_run();
      "reset":  reset_run();
      "rate":   rate_run();
      "full":   full_run();
      default:  $fatal(1, "unknown test %s", test);
    endcase

    if (local_peak > local_depth || up_peak > up_depth) report("queue peak above the depth");
    if (fault_expect.size() != 0)
      report($sformatf("%0d checked tags never seen", fault_expect.size()));
    $display("%s: %0d frames matched, %0d flushed closes, %0d tags checked by hand", test,
             frames_matched, flushed_closes, explicit_checks);
    $display("faults seen: form %0d, tag %0d, timeout %0d, count %0d, lost %0d", fault_seen[0],
             fault_seen[1], fault_seen[2], fault_seen[3], fault_seen[4]);
    $display("dropped %0d, idle drops %0d, peaks %0d and %0d", dut_drops, dut_idle_drops,
             local_peak, up_peak);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
