// Write side of one input layer. An accepted word is registered, checked for
// parity and then pushed into the layer FIFO or dropped by the joining rules:
// a layer pushes only in push mode and enters it at an event boundary. After
// run is cleared every layer pushes up to the stop tag's tlast, joining at a
// boundary if it was out, and then leaves push mode. A pushing layer drops a
// later word on the way and keeps pushing. The tlast of the stop tag is known
// by its own tag or by the tag of its event's first word.
// The occupancy count covers the input register too, so tready falls only when
// every place is taken. The FIFO keeps the whole word for the spy, and the read
// side only looks at the low 24 bits, the parity result, the tag and tlast.
`include "tak_defs.vh"

module tak_ingress_port #(
    parameter FIFO_DEPTH = `TAK_FIFO_DEPTH,
    parameter ADDR_W     = 9,
    parameter COUNT_W    = 10,
    parameter WORD_W     = 42
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  dp_flush,
    input  wire                  flush_busy,
    input  wire                  run,
    input  wire [          31:0] s_tdata,
    input  wire [`TAK_TAG_W-1:0] s_tuser,
    input  wire                  s_tlast,
    input  wire                  s_tvalid,
    output wire                  s_tready,
    input  wire [`TAK_TAG_W-1:0] stop_tag,
    input  wire                  stop_valid,
    input  wire                  stop_moved,
    input  wire                  forget,
    input  wire [`TAK_TAG_W-1:0] expected_tag,
    input  wire                  expected_known,
    output wire                  push,
    output wire [`TAK_TAG_W-1:0] push_tag,
    output wire                  join_drop,
    output wire                  idle_drop,
    output wire                  push_mode,
    output wire                  push_live,
    output wire                  end_valid,
    output wire [`TAK_TAG_W-1:0] end_tag,
    output wire                  head_valid,
    output wire [    WORD_W-1:0] head_word,
    input  wire                  pop,
    output wire                  popped,
    output wire                  empty,
    output wire                  queued
);

  // FIFO word
  localparam W_COORD_LSB = 0;
  localparam W_PERR = 24;
  localparam W_TAG_LSB = 25;
  localparam W_LAST = 33;
  localparam W_HIGH_LSB = 34;

  // Input register
  reg                   in_valid_reg;
  reg                   in_run_reg;
  reg  [          31:0] in_data_reg;
  reg  [`TAK_TAG_W-1:0] in_tag_reg;
  reg                   in_last_reg;

  // Joining state
  reg                   in_event_reg;
  reg                   push_mode_reg;
  reg                   push_mode_next;
  reg                   last_own_end_reg;
  reg                   last_first_end_reg;
  reg  [`TAK_TAG_W-1:0] last_own_reg;
  reg  [`TAK_TAG_W-1:0] last_first_reg;
  reg                   stop_passed_reg;

  // Word taken at the event boundary
  reg  [`TAK_TAG_W-1:0] first_tag_reg;

  // Event of the newest end-event word taken
  reg                   end_valid_reg;
  reg  [`TAK_TAG_W-1:0] end_tag_reg;
  reg                   end_early_reg;

  // Occupancy
  reg  [   COUNT_W-1:0] count_reg;
  reg  [   COUNT_W-1:0] count_next;
  reg                   space_reg;

  reg                   push_word;
  reg                   drop_word;

  wire                  fifo_empty;

  assign s_tready = space_reg && !flush_busy && rst_n;

  wire accept = s_tvalid && s_tready;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg <= 1'b0;
      in_run_reg   <= 1'b0;
    end else begin
      in_valid_reg <= accept;
      in_run_reg   <= run;
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      in_data_reg <= s_tdata;
      in_tag_reg  <= s_tuser;
      in_last_reg <= s_tlast;
    end
  end

  // A word is judged in the cycle after it is taken, and a CTRL write may
  // change run in between. We judge it with run as it was when it was taken,
  // and the stop at a boundary too, so the write side sees run a cycle late
  // throughout. This also keeps run off the path to the newest-tag register.
  wire word_run = in_run_reg;

  // Stop at the common boundary
  wire [`TAK_TAG_W-1:0] event_tag = in_event_reg ? first_tag_reg : in_tag_reg;
  wire [`TAK_TAG_W-1:0] stop_distance = in_tag_reg - stop_tag;
  wire at_or_before_stop = (stop_distance == {`TAK_TAG_W{1'b0}}) || stop_distance[`TAK_TAG_W-1];
  wire stop_tlast = in_last_reg &&
      ((in_tag_reg == stop_tag) || (in_event_reg && (first_tag_reg == stop_tag)));

  // A layer that pushed the tlast of the stop tag before the stop leaves at once, and pushes no
  // word judged in that cycle. Only a pushed tlast counts here, because a later tlast dropped at
  // the stop also clears the in-event bit. Both tags of that tlast are compared with the stop tag,
  // as the layer may have dropped the event's first word at an earlier stop. Both compares lie on
  // the path from the newest tag through the push into the newest-tag lead tree.
  wire last_stop_tlast = (last_own_end_reg && (last_own_reg == stop_tag)) ||
      (last_first_end_reg && (last_first_reg == stop_tag));
  wire stopped_at_boundary = !word_run && !in_event_reg && (!stop_valid || last_stop_tlast);
  wire leaving = push_mode_reg && stopped_at_boundary;
  wire live_push_mode = push_mode_reg && !stopped_at_boundary;

  // A layer outside push mode still owes its words up to the tlast of the stop tag, so it joins
  // at its next boundary unless it has already passed that tlast. The passed bit is kept rather
  // than judged from the tag, because the tags of the dropped traffic come round to at or before
  // the stop tag again after 128 events. It is cleared only when the stop tag moves, so that a
  // run set that pushes nothing leaves a passed layer passed. A layer leaving push mode at this
  // boundary has passed the stop tag too, although its passed bit is set only in the next cycle,
  // so a stale word judged in the first cycle of the stop must not take it back into push mode.
  wire stop_join = !word_run && stop_valid && !stop_passed_reg && !push_mode_reg && !flush_busy &&
      !in_event_reg && at_or_before_stop;

  // At the tlast of the stop tag a pushing layer leaves push mode, and pushes it only if its own
  // tag is at or before the stop tag
  always @(*) begin
    push_word      = 1'b0;
    drop_word      = 1'b0;
    push_mode_next = live_push_mode;
    if (in_valid_reg) begin
      if (live_push_mode) begin
        if (word_run) begin
          push_word = 1'b1;
        end else if (at_or_before_stop) begin
          push_word = 1'b1;
        end else begin
          drop_word = 1'b1;
        end
        if (!word_run && stop_tlast) begin
          push_mode_next = 1'b0;
        end
      end else if (word_run && !flush_busy && !in_event_reg) begin
        push_word      = 1'b1;
        push_mode_next = 1'b1;
      end else if (stop_join) begin
        push_word      = 1'b1;
        push_mode_next = !stop_tlast;
      end else begin
        drop_word = 1'b1;
      end
    end
    // A word in the register at the flush goes with the FIFO, but a drop
    // decided on it stands, so that IDLE_DROPS still counts it
    if (dp_flush) begin
      push_word      = 1'b0;
      push_mode_next = 1'b0;
    end
  end

  // The remembered tag goes once the expected tag has passed it, and a tag that reads as before the
  // expected tag is not taken. E moves one tag per event, so an old tag goes before it could come
  // round, and a port that runs 128 events ahead of a waiting event keeps a tag that still reads
  // as at or after it. A tag taken while E is not known counts only within the ahead limit of the
  // first E, as the relation between the two is unknown beyond it. It is masked at the output
  // too, because the read side judges it in the very cycle in which E becomes known.
  wire [`TAK_TAG_W-1:0] end_distance = end_tag_reg - expected_tag;
  wire [`TAK_TAG_W-1:0] take_distance = event_tag - expected_tag;
  wire end_behind = end_valid_reg && expected_known && (end_distance >= 8'd128);
  wire end_far = end_early_reg && expected_known && (end_distance > `TAK_TAG_AHEAD_LIMIT);
  wire take_end = in_valid_reg && in_last_reg && (word_run || stop_valid) &&
      !(expected_known && (take_distance >= 8'd128));

  // Each tag of a pushed tlast stops counting once the stop tag has passed it, so a tlast of an
  // event 256 tags back is not taken for the tlast of a later stop tag. The stop tag moves at most
  // 127 tags at a time, so it is seen before it. The two tags go apart, because one corrupted tag
  // may lie 128 from the other.
  wire [`TAK_TAG_W-1:0] last_own_distance = last_own_reg - stop_tag;
  wire [`TAK_TAG_W-1:0] last_first_distance = last_first_reg - stop_tag;
  wire last_own_behind = stop_valid && (last_own_distance >= 8'd128);
  wire last_first_behind = stop_valid && (last_first_distance >= 8'd128);

  assign push      = push_word;
  assign push_tag  = in_tag_reg;
  assign join_drop = drop_word && word_run && !dp_flush;
  assign idle_drop = drop_word && !word_run;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_event_reg   <= 1'b0;
      push_mode_reg  <= 1'b0;
      last_own_end_reg   <= 1'b0;
      last_first_end_reg <= 1'b0;
      last_own_reg   <= {`TAK_TAG_W{1'b0}};
      last_first_reg <= {`TAK_TAG_W{1'b0}};
      first_tag_reg  <= {`TAK_TAG_W{1'b0}};
      end_valid_reg  <= 1'b0;
      end_tag_reg    <= {`TAK_TAG_W{1'b0}};
      end_early_reg  <= 1'b0;
    end else begin
      if (in_valid_reg) begin
        in_event_reg <= !in_last_reg;
      end
      if (in_valid_reg && !in_event_reg) begin
        first_tag_reg <= in_tag_reg;
      end
      push_mode_reg <= push_mode_next;

      // Newest pushed word
      if (dp_flush || forget) begin
        last_own_end_reg   <= 1'b0;
        last_first_end_reg <= 1'b0;
      end else if (push_word) begin
        last_own_end_reg   <= in_last_reg;
        last_first_end_reg <= in_last_reg;
        last_own_reg       <= in_tag_reg;
        last_first_reg     <= event_tag;
      end else begin
        if (last_own_behind) begin
          last_own_end_reg <= 1'b0;
        end
        if (last_first_behind) begin
          last_first_end_reg <= 1'b0;
        end
      end

      // Idle traffic after a stop leaves no tag
      if (dp_flush || forget) begin
        end_valid_reg <= 1'b0;
      end else if (take_end) begin
        end_valid_reg <= 1'b1;
        end_tag_reg   <= event_tag;
      end else if (end_behind || end_far) begin
        end_valid_reg <= 1'b0;
      end
      if (take_end) begin
        end_early_reg <= !expected_known;
      end else if (expected_known) begin
        end_early_reg <= 1'b0;
      end
    end
  end

  // Stop tag passed, only by words taken while run is clear. A later word passes it only for a
  // layer out of push mode.
  wire passing = in_valid_reg && !word_run && stop_valid &&
      (stop_tlast || (!at_or_before_stop && !push_mode_reg));

  always @(posedge clk) begin
    if (!rst_n || stop_moved) begin
      stop_passed_reg <= 1'b0;
    end else if (passing || leaving) begin
      stop_passed_reg <= 1'b1;
    end
  end

  // Occupancy and tready
  wire in_leaves = in_valid_reg && (dp_flush || drop_word);
  wire pop_taken = pop && head_valid && !dp_flush;

  always @(*) begin
    if (dp_flush) begin
      count_next = {{(COUNT_W - 1) {1'b0}}, accept};
    end else begin
      count_next = count_reg + {{(COUNT_W - 1) {1'b0}}, accept} -
          {{(COUNT_W - 1) {1'b0}}, in_leaves} - {{(COUNT_W - 1) {1'b0}}, pop_taken};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= {COUNT_W{1'b0}};
      space_reg <= 1'b1;
    end else begin
      count_reg <= count_next;
      space_reg <= (count_next < FIFO_DEPTH);
    end
  end

  // Parity is checked here so that the read side sees one error bit
  wire [WORD_W-1:0] fifo_word;
  assign fifo_word[W_COORD_LSB+:`TAK_IL_W] = in_data_reg[`TAK_HIT_LOW];
  assign fifo_word[W_PERR]                 = ^in_data_reg;
  assign fifo_word[W_TAG_LSB+:8]           = in_tag_reg;
  assign fifo_word[W_LAST]                 = in_last_reg;
  assign fifo_word[W_HIGH_LSB+:8]          = in_data_reg[`TAK_HIT_HIGH];

  tak_ingress_fifo #(
      .FIFO_DEPTH(FIFO_DEPTH),
      .ADDR_W    (ADDR_W),
      .COUNT_W   (COUNT_W),
      .WORD_W    (WORD_W)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (dp_flush),
      .push      (push_word),
      .push_word (fifo_word),
      .head_valid(head_valid),
      .head_word (head_word),
      .pop       (pop_taken),
      .empty     (fifo_empty)
  );

  assign empty     = fifo_empty && !in_valid_reg;
  // A word of an event is in the FIFO or being pushed, so a word that is being dropped is not
  assign queued    = !fifo_empty || push_word;
  assign popped    = pop_taken;
  assign push_mode = push_mode_reg;
  // less a layer that leaves push mode at this boundary
  assign push_live = live_push_mode;
  assign end_valid = end_valid_reg && !end_far;
  assign end_tag   = end_tag_reg;

endmodule
