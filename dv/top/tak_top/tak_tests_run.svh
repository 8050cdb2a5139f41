// Runs that change run by CTRL writes under traffic

  // Each round logs the words taken on the hit ports and the cycle of each
  // write response, so that IDLE_DROPS can be judged by the joining rules
  // as well as by the model
  typedef struct {
    longint   cycle;
    int       layer;
    bit [7:0] tag;
    bit       last;
  } run_word_t;

  bit        run_logging = 0;
  bit        run_waiting = 0;
  run_word_t run_words[$];
  longint    run_effects[$];
  bit [31:0] run_values[$];
  int        run_met_before = 0;
  int        run_met_at = 0;

  always @(posedge clk)
    if (rst_n && run_logging) begin
      for (int l = 0; l < 8; l++)
        if (hit_valid[l] && s_hit_tready[l]) begin
          run_word_t word;
          word.cycle = cycle;
          word.layer = l;
          word.tag = hit_tag[l];
          word.last = hit_last[l];
          run_words.push_back(word);
        end
      if (run_waiting && s_axil_bvalid) begin
        run_effects.push_back(cycle);
        run_waiting = 0;
      end
    end

  function automatic void run_log_start();
    run_words.delete();
    run_effects.delete();
    run_values.delete();
    run_logging = 1;
  endfunction

  task automatic ctrl_start(bit [31:0] data);
    wait_axi_idle();
    run_values.push_back(data);
    run_waiting = 1;
    void'(axi_submit(1, `TAK_R_CTRL, data));
  endtask

  task automatic ctrl_finish();
    while (run_waiting) @(posedge clk);
    wait_axi_idle();
  endtask

  // Noise and one or two planted roads, with exactly the given hit count
  // per layer
  function automatic tak_event run_event(bit [7:0] tag, int lengths[8]);
    tak_event ev = new(tag);
    repeat (2) begin
      int address = urange(0, PATTERNS - 1);
      if (tables.pattern[address] != 0) gen.plant(ev, address, 8'hFF, 1, 1, 16'h0);
    end
    for (int l = 0; l < 8; l++) begin
      while (ev.hits[l].size() < lengths[l]) gen.add_noise(ev, l);
      while (ev.hits[l].size() > lengths[l]) void'(ev.hits[l].pop_front());
      ev.hits[l].shuffle();
    end
    return ev;
  endfunction

  function automatic tak_event even_event(bit [7:0] tag, int length);
    int lengths[8] = '{default: length};
    return run_event(tag, lengths);
  endfunction

  // Staggered lengths from 8 to 15, a different layer shortest per rotation
  function automatic void staggered(int rotation, output int lengths[8]);
    for (int l = 0; l < 8; l++) lengths[l] = 8 + (3 * l + 5 * rotation) % 8;
  endfunction

  // The joining rules applied to the logged words, from the state at the
  // start of the round. A write acts on the words taken in its response
  // cycle and later. Returns the idle drops in total and those taken in or
  // after the response of a write with the counter clear.
  function automatic void port_rule(bit run_initial, bit push_initial, output int idle, output int kept,
                                    output bit stop_known);
    bit       run = run_initial;
    bit       push[8] = '{default: push_initial};
    bit       stopping[8] = '{default: 1'b0};
    bit       in_event[8] = '{default: 1'b0};
    bit       pushed[8] = '{default: 1'b0};
    bit [7:0] last_tag[8];
    bit [7:0] stop_tag = 0;
    bit [7:0] reference = run_words.size() > 0 ? run_words[0].tag : 8'h0;
    longint   clear_cycle = -1;
    int       effect = 0;
    idle = 0;
    kept = 0;
    stop_known = 1;

    foreach (run_effects[e])
      foreach (run_words[i])
        if (!in_event_before(i)) begin
          if (run_words[i].cycle == run_effects[e] - 1) run_met_before++;
          if (run_words[i].cycle == run_effects[e]) run_met_at++;
        end

    for (int i = 0; i <= run_words.size(); i++) begin
      int l;
      bit boundary;
      bit take = 0;

      // Writes that take effect up to this word
      while (effect < run_effects.size() && (i == run_words.size() || run_effects[effect] <= run_words[i].cycle)) begin
        bit [31:0] data = run_values[effect];
        if (data[2]) clear_cycle = run_effects[effect];
        if (data[1]) begin
          push = '{default: 1'b0};
          stopping = '{default: 1'b0};
        end else if (run && !data[0]) begin
          int newest = -1000;
          bit any = 0;
          for (int k = 0; k < 8; k++)
            if (pushed[k]) begin
              int d = int'($signed(8'(last_tag[k] - reference)));
              any = 1;
              if (d > newest) newest = d;
            end
          if (!any) begin
            stop_known = push.or() == 0;
            push = '{default: 1'b0};
          end else begin
            stop_tag = reference + 8'(newest);
            for (int k = 0; k < 8; k++)
              if (!in_event[k] && pushed[k] && last_tag[k] == stop_tag) push[k] = 0;
              else stopping[k] = 1;
          end
        end else if (!run && data[0]) stopping = '{default: 1'b0};
        run = data[0];
        effect++;
      end
      if (i == run_words.size()) break;

      // The word itself
      l = run_words[i].layer;
      boundary = !in_event[l];
      in_event[l] = !run_words[i].last;
      if (stopping[l] && boundary) push[l] = 1;
      if (push[l] && stopping[l]) begin
        bit [7:0] d = run_words[i].tag - stop_tag;
        if (d == 0 || d >= 128) begin
          take = 1;
          if (run_words[i].last && d == 0) begin
            push[l] = 0;
            stopping[l] = 0;
          end
        end else begin
          push[l] = 0;
          stopping[l] = 0;
        end
      end else if (push[l]) take = 1;
      else if (run && boundary) begin
        push[l] = 1;
        take = 1;
      end
      if (take) begin
        pushed[l] = 1;
        last_tag[l] = run_words[i].tag;
      end else if (!run) begin
        idle++;
        if (clear_cycle >= 0 && run_words[i].cycle >= clear_cycle) kept++;
      end
    end
  endfunction

  // A word is a boundary word when the word before it on its layer in the
  // log ended an event, or when it is the first logged word of the layer
  function automatic bit in_event_before(int index);
    for (int i = index - 1; i >= 0; i--)
      if (run_words[i].layer == run_words[index].layer) return !run_words[i].last;
    return 0;
  endfunction

  // IDLE_DROPS after the round against the rules, then every counter
  // against the model
  task automatic judge_round(string what, bit run_initial, bit push_initial, bit [31:0] idle_before);
    int idle;
    int kept;
    bit known;
    bit clear = 0;
    bit [31:0] value;
    foreach (run_values[e]) clear |= run_values[e][2];
    port_rule(run_initial, push_initial, idle, kept, known);
    foreach (run_values[e])
      if (run_values[e][1])
        foreach (run_words[i])
          if (run_words[i].cycle == run_effects[e])
            sb.error($sformatf("%s: layer %0d took a word in cycle %0d, in which a flush took effect", what,
                               run_words[i].layer, run_words[i].cycle));
    reg_read(12'(`TAK_R_COUNTER0 + 4 * 9), value);
    if (!known)
      sb.error($sformatf("%s: run cleared before any word was pushed in the round", what));
    else if (value != (clear ? 32'(kept) : idle_before + 32'(idle)))
      sb.error($sformatf("%s: IDLE_DROPS %0d, expected %0d (%0d idle drops in the round, %0d after the clear)", what,
                         value, clear ? kept : idle_before + idle, idle, kept));
    check_counters(what);
    $display("%s: %0d words from cycle %0d to %0d, writes %p at %p, %0d idle drops", what, run_words.size(),
             run_words.size() > 0 ? run_words[0].cycle : 0, run_words.size() > 0 ? run_words[$].cycle : 0,
             run_values, run_effects, idle);
  endtask

  // Layers stay in push mode while run stays set, and after set_run_quiet
  // they enter it with their next word
  task automatic round_start(bit run, output bit [31:0] idle_before, output bit push_initial);
    wait_drained(50);
    push_initial = tb_run && run;
    if (tb_run != run) set_run_quiet(run);
    wait_drained(20);
    reg_read(12'(`TAK_R_COUNTER0 + 4 * 9), idle_before);
  endtask

  // Once the model and the block part, later rounds tell nothing, so a
  // round whose expected words do not come ends the run
  task automatic round_end(string what);
    wait_sent();
    clocks(8);
    run_logging = 0;
    drain_or_end(what);
  endtask

  task automatic drain_or_end(string what);
    longint limit = cycle + 20000;
    while (!sb.drained() && cycle < limit) @(posedge clk);
    if (!sb.drained()) begin
      sb.error($sformatf("%s: %0d m_track and %0d m_mon words expected by the model were not sent", what,
                         tak_model_track_avail(), tak_model_mon_avail()));
      finish_test();
    end
    wait_drained(50);
  endtask

  // Run 1 to 0 across the end of event X and the start of X+1, which
  // follows at once on every layer
  task automatic run_stop_at(int rounds, bit clear);
    for (int round = 0; round < rounds; round++) begin
      int lengths[8];
      int offset = 4 + round % 14;
      bit [31:0] idle_before;
      bit push_initial;
      longint start;
      string what = $sformatf("stop round %0d", round);

      round_start(1, idle_before, push_initial);
      staggered(round / 14, lengths);
      start = cycle + 20;
      run_log_start();
      send_next(run_event(next_tag, lengths), start);
      send_next(even_event(next_tag, 6), start);
      send_next(even_event(next_tag, 6), start);
      while (cycle < start + offset) @(negedge clk);
      ctrl_start(clear ? 32'h4 : 32'h0);
      ctrl_finish();
      round_end(what);
      judge_round(what, 1, push_initial, idle_before);
    end
  endtask

  // Run 0 to 1 across the staggered ends of event X and the start of X+1,
  // which begins in one cycle on every layer after all of them ended X
  task automatic run_start_at(int rounds, bit clear);
    for (int round = 0; round < rounds; round++) begin
      int lengths[8];
      int offset = 4 + round % 20;
      bit [31:0] idle_before;
      bit push_initial;
      longint start;
      string what = $sformatf("start round %0d", round);

      round_start(0, idle_before, push_initial);
      staggered(round / 20, lengths);
      start = cycle + 20;
      run_log_start();
      send_next(run_event(next_tag, lengths), start);
      send_next(even_event(next_tag, 8), start + 20);
      send_next(even_event(next_tag, 8), start + 33);
      while (cycle < start + offset) @(negedge clk);
      ctrl_start(clear ? 32'h5 : 32'h1);
      ctrl_finish();
      round_end(what);
      judge_round(what, 0, 0, idle_before);
    end
  endtask

  // Run cleared while every layer but one has pushed words of X, then set
  // again at a swept cycle. The other layers end X, pause and send a short
  // X+1, while the late layer sends X and X+1 well after them, so any join
  // drops of the early layers come before the next event can start.
  //
  // A set that comes after the late layer's tlast of X has been taken may
  // find the block still holding X, so it keeps the expected tag, or already
  // drained, so it forgets it. The model runs both outcomes from that write
  // and the block's words must follow one of them whole.
  task automatic run_resume_at(int rounds);
    int open = 0;
    int kept = 0;
    int forgot = 0;
    int merged = 0;
    int mix_at = 0;
    void'($value$plusargs("mix_at=%d", mix_at));
    tak_model_fork_at_run(1);
    for (int round = 0; round < rounds; round++) begin
      int late = round % 8;
      int early_lengths[8];
      bit [31:0] idle_before;
      bit push_initial;
      longint start;
      tak_event first;
      tak_event second;
      int kept_before;
      int forks_before;
      int merges_before;
      bit forked;
      string outcome;
      string what = $sformatf("resume round %0d", round);

      round_start(1, idle_before, push_initial);
      for (int l = 0; l < 8; l++) early_lengths[l] = 10 + (l + round) % 3;
      early_lengths[late] = 10;
      first = run_event(next_tag, early_lengths);
      second = even_event(next_tag + 8'd1, 6);
      start = cycle + 20;
      run_log_start();
      for (int l = 0; l < 8; l++) begin
        first.skip[l] = (l == late);
        second.skip[l] = (l == late);
      end
      send_next(first, start);
      send_next(second, start + 16);
      for (int l = 0; l < 8; l++) begin
        first.skip[l] = (l != late);
        second.skip[l] = (l != late);
      end
      send(first, start + 30);
      send(second, start + 30);
      send_next(even_event(next_tag, 6), start + 70);
      while (cycle < start + 3) @(negedge clk);
      ctrl_start(32'h0);
      ctrl_finish();
      while (cycle < start + 9 + round) @(negedge clk);
      kept_before = tak_model_kept_tags();
      forks_before = model_forks;
      merges_before = tak_model_merges();
      ctrl_start(32'h1);
      ctrl_finish();
      forked = model_forks > forks_before;
      if (forked) open++;
      if (forked && open == mix_at) refuse_mixed(what, first.tag);
      round_end(what);
      judge_round(what, 1, push_initial, idle_before);

      // Outcome the block took, for the log
      if (forked) begin
        if (tak_model_instances() > 1) outcome = "matched both outcomes so far";
        else if (tak_model_merges() > merges_before) begin
          outcome = "gave the state of both outcomes, which merged";
          merged++;
        end else if (tak_model_kept_tags() > kept_before) begin
          outcome = "kept the expected tag";
          kept++;
        end else begin
          outcome = "forgot the expected tag";
          forgot++;
        end
        $display("%s: run set after the model drained the stop, the block %s", what, outcome);
      end
    end
    tak_model_fork_at_run(0);
    $display("resume: %0d of %0d sets met a drained stop, with the tag kept in %0d, forgotten in %0d and both outcomes merged in %0d",
             open, rounds, kept, forgot, merged);
    if (open == 0) sb.error("no run set met a stop that the model had drained");
    if (mix_at > open) sb.error($sformatf("+mix_at=%0d, but only %0d sets left the outcome open", mix_at, open));
  endtask

  // Negative run. One m_mon end-event word of the events after the stop is
  // kept from the scoreboard, so that m_mon no longer follows the outcome
  // that m_track shows, or gives a third one. The run ends here, and it
  // passes only if the scoreboard refused that.
  task automatic refuse_mixed(string what, bit [7:0] stop_tag);
    int errors_before = sb.errors;
    longint limit;
    sb.fatal_limit = 1000;
    mon_hide_after = int'(stop_tag);
    wait_sent();
    limit = cycle + 20000;
    while (sb.errors == errors_before && !sb.drained() && cycle < limit) @(posedge clk);
    if (mon_hidden == 0) sb.error($sformatf("%s: no m_mon end-event word after tag %0d was hidden", what, stop_tag));
    else if (sb.errors == errors_before && sb.drained())
      sb.error($sformatf("%s: the scoreboard took m_mon of one outcome and m_track of another", what));
    else begin
      $display("%s: the mixed words were refused (%0s)", what, sb.errors > errors_before ?
               $sformatf("%0d errors", sb.errors - errors_before) : "the model still expects m_mon words");
      sb.errors = errors_before;
    end
    finish_test();
  endtask

  // Flush with run cleared or set in the same write, while event X is open
  // at the ingress and nothing is on the outputs. X+1 and X+2 begin in one
  // cycle on every layer long after the flush.
  task automatic run_flush_at(int rounds);
    flush_exact = 1;
    for (int round = 0; round < rounds; round++) begin
      bit run_before = round % 2 == 0;
      bit run_after = round % 4 >= 2;
      int lengths[8];
      int offsets[10] = '{-4, -3, -2, -1, 0, 1, 3, 6, 10, 15};
      int offset = offsets[(round / 4) % 10];
      bit [31:0] idle_before;
      bit push_initial;
      longint start;
      string what = $sformatf("flush round %0d", round);

      round_start(run_before, idle_before, push_initial);
      staggered(round / 4, lengths);
      foreach (lengths[l]) lengths[l] += 12;
      start = cycle + 20;
      run_log_start();
      send_next(run_event(next_tag, lengths), start);
      send_next(even_event(next_tag, 8), start + 400);
      send_next(even_event(next_tag, 8), start + 420);
      while (cycle < start + offset) @(negedge clk);
      ctrl_start({30'h0, 1'b1, run_after});
      ctrl_finish();
      wait_flush_done();
      round_end(what);
      judge_round(what, run_before, push_initial, idle_before);
    end
    flush_exact = 0;
  endtask

  // Random traffic with output stalls, stopped by a CTRL write at a random
  // cycle while words are still queued, with or without the counter clear.
  // The run is set again, with or without the clear, once the block is idle
  // and the lanes are held, because a restart under traffic would leave the
  // event that takes the join drops to the block's start timing.
  task automatic test_random_run(); /*verilator no_inline_task*/
    int events = 200;
    int stops = 0;
    int cleared = 0;
    void'($value$plusargs("events=%d", events));
    max_cycles = 200000 + 4000 * events;
    random_tables();
    track_ready_percent = urange(60, 95);
    mon_ready_percent = urange(60, 95);
    bring_up(PATTERNS, mode0(6, 8'h0, 1, 1, 1, 1, 16, 0), mode1(16'h0, 256), 8000);
    for (int sent = 0; sent < events;) begin
      int burst = urange(3, 12);
      bit clear = chance(50);
      random_events(burst, 5, 0, 60);
      sent += burst;
      clocks(urange(0, 300));
      if (queued_words() == 0 || chance(15)) continue;
      stops++;
      reg_write(`TAK_R_CTRL, clear ? 32'h4 : 32'h0);
      cleared += clear;
      if (verbose) $display("cycle %0d: run cleared%0s, %0d words still queued", cycle, clear ? " with the clear" : "",
                            queued_words());
      if (chance(50)) random_events(urange(1, 4), 5, 0, 60);
      wait_sent();
      drain_or_end($sformatf("stop %0d", stops));
      wait_status_idle();
      check_counters($sformatf("stop %0d", stops));
      clear = chance(50);
      hit_hold = 1;
      reg_write(`TAK_R_CTRL, clear ? 32'h5 : 32'h1);
      cleared += clear;
      hit_hold = 0;
    end
    wait_drained(100);
    check_counters("end");
    $display("random_run: %0d events, %0d stops, %0d CTRL writes with the clear", events, stops, cleared);
    if (stops < events / 20) sb.error($sformatf("only %0d stops in %0d events", stops, events));
  endtask

  function automatic bit run_test_name(string name);
    return name == "run_at" || name == "random_run";
  endfunction

  task automatic run_run_test(string name);
    if (name == "run_at") test_run_at();
    else test_random_run();
  endtask

  task automatic test_run_at(); /*verilator no_inline_task*/
    string part = "stop";
    int rounds = 0;
    bit clear = $test$plusargs("clear");
    void'($value$plusargs("part=%s", part));
    void'($value$plusargs("rounds=%d", rounds));
    max_cycles = 400000;
    random_tables();
    bring_up(PATTERNS, mode0(6, 8'h0, 1, 1, 1, 1, 16, 0), mode1(16'h0, 256), 8000);
    random_events(4, 4, 0, 20);
    wait_drained(50);
    run_met_before = 0;
    run_met_at = 0;
    case (part)
      "stop": run_stop_at(rounds > 0 ? rounds : 42, clear);
      "start": run_start_at(rounds > 0 ? rounds : 40, clear);
      "resume": run_resume_at(rounds > 0 ? rounds : 44);
      "flush": run_flush_at(rounds > 0 ? rounds : 40);
      default: $fatal(1, "TEST FAILED: unknown part %s", part);
    endcase
    $display("boundary words taken in the cycle before a CTRL write took effect %0d times, in its cycle %0d times",
             run_met_before, run_met_at);
    if (run_met_before == 0 || (part != "flush" && run_met_at == 0))
      sb.error("no boundary word met a CTRL write in the cycle before it took effect or in its cycle");
    wait_drained(50);
    if (!tb_run) set_run_quiet(1);
    random_events(4, 4, 0, 20);
  endtask
