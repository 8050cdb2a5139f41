// Read side of the ingress. An event starts when its context and page are free
// and an active layer holds a word, and it takes the mode set at that moment.
// Every cycle the head word of each layer is classified by its tag distance to
// the event tag and popped or left, and kept hits leave one per lane between a
// header and a trailer carrying the flags and the dropped count.
`include "tak_defs.vh"

module tak_ingress_event #(
    parameter WORD_W = 42
) (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire                              dp_flush,
    input  wire [                      15:0] timeout,
    input  wire                              tag_forget,
    output wire                              forgetting,
    // check-pattern or the self-test holds the bank
    input  wire                              bank_held,
    // layer heads
    input  wire [           `TAK_LAYERS-1:0] head_valid,
    input  wire [    `TAK_LAYERS*WORD_W-1:0] head_word,
    output reg  [           `TAK_LAYERS-1:0] pop,
    input  wire [           `TAK_LAYERS-1:0] join_drops,
    // port state for a stop
    input  wire                              port_run,
    input  wire [           `TAK_LAYERS-1:0] push_mode,
    input  wire [           `TAK_LAYERS-1:0] port_empty,
    input  wire [           `TAK_LAYERS-1:0] end_valid,
    input  wire [`TAK_LAYERS*`TAK_TAG_W-1:0] end_tags,
    // mode sets
    input  wire                              pend_valid,
    input  wire                              pend_by_tag,
    input  wire [            `TAK_TAG_W-1:0] pend_tag,
    input  wire [                      31:0] pend_mode0,
    input  wire [                      31:0] pend_mode1,
    input  wire [            `TAK_GEN_W-1:0] pend_gen,
    output wire                              pend_taken,
    output wire [            `TAK_TAG_W-1:0] taken_tag,
    output wire [                      31:0] act_mode0,
    output wire [                      31:0] act_mode1,
    output wire [            `TAK_GEN_W-1:0] act_gen,
    output wire [            `TAK_TAG_W-1:0] expected_tag,
    output wire                              expected_known,
    input  wire [             `TAK_CH_W-1:0] chain_setting,
    // context and page status
    input  wire [                       1:0] ctx_release,
    input  wire [                       1:0] page_release,
    output wire                              next_ctx,
    // IG stream
    output wire                              ig_valid,
    output wire [           `TAK_KIND_W-1:0] ig_kind,
    output wire [           `TAK_LAYERS-1:0] ig_lane_valid,
    output wire [ `TAK_LAYERS*`TAK_IL_W-1:0] ig_data,
    output wire                              event_idle,
    // event of each pop, for the spy
    output wire [`TAK_LAYERS*`TAK_TAG_W-1:0] pop_event,
    output wire [           `TAK_LAYERS-1:0] pop_first
);

  // FIFO word
  localparam W_COORD_LSB = 0;
  localparam W_PERR = 24;
  localparam W_TAG_LSB = 25;
  localparam W_LAST = 33;

  localparam TAG_W = `TAK_TAG_W;
  localparam LAYERS = `TAK_LAYERS;
  localparam CAP_W = 9;
  localparam CAP_MAX = 9'd256;
  localparam DROP_W = 16;
  localparam TIMER_W = 16;
  localparam DATA_W = `TAK_LAYERS * `TAK_IL_W;
  localparam [7:0] LAYERS_EIGHT = 8'hFF;
  localparam [7:0] LAYERS_SIX = 8'h3F;
  localparam [TAG_W-1:0] AHEAD_LIMIT = `TAK_TAG_AHEAD_LIMIT;
  localparam [TAG_W-1:0] SIX_SPAN_MAX = 8'd126;

  // Event state
  reg ev_open_reg;
  reg [TAG_W-1:0] tag_reg;
  reg tag_known_reg;
  reg evnum_reg;
  reg [1:0] ctx_busy_reg;
  reg [1:0] page_busy_reg;
  reg [LAYERS-1:0] active_reg;
  reg [CAP_W-1:0] hit_cap_reg;
  reg [LAYERS-1:0] finished_reg;
  reg [CAP_W-1:0] hit_count_reg[0:LAYERS-1];
  reg [7:0] flags_reg;
  reg [DROP_W-1:0] dropped_reg;
  reg [DROP_W-1:0] carry_reg;
  reg join_pend_reg;
  reg [LAYERS-1:0] event_drop_reg;
  reg [LAYERS-1:0] carry_drop_reg;
  reg timer_on_reg;
  reg [TIMER_W-1:0] timer_reg;
  reg [LAYERS-1:0] popped_reg;
  reg [LAYERS-1:0] stop_ready_reg;

  // Late words of a timeout cut, counted
  reg [LAYERS-1:0] cut_valid_reg;
  reg [TAG_W-1:0] cut_tag_reg[0:LAYERS-1];

  // Leftovers of 6-layer events on layers 6 and 7, not counted
  reg [LAYERS-1:0] six_valid_reg;
  reg [TAG_W-1:0] six_first_reg[0:LAYERS-1];
  reg [TAG_W-1:0] six_last_reg[0:LAYERS-1];

  // Mode sets
  reg [31:0] act_mode0_reg;
  reg [31:0] act_mode1_reg;
  reg [`TAK_GEN_W-1:0] act_gen_reg;
  reg [TAG_W-1:0] expected_tag_reg;

  // Output stage
  reg out_valid_reg;
  reg [`TAK_KIND_W-1:0] out_kind_reg;
  reg [LAYERS-1:0] out_lane_valid_reg;
  reg [DATA_W-1:0] out_data_reg;

  // Head classification
  reg [LAYERS-1:0] keep;
  reg [LAYERS-1:0] drop;
  reg [LAYERS-1:0] finish;
  reg [LAYERS-1:0] tlast_pop;
  reg [LAYERS-1:0] cut_clear;
  reg [LAYERS-1:0] six_clear;
  reg [LAYERS-1:0] late_head;
  reg [LAYERS-1:0] leftover_head;
  reg [LAYERS-1:0] six_advance;
  reg [LAYERS-1:0] six_extend;
  reg [LAYERS-1:0] six_full;
  reg [TAG_W-1:0] six_offset;
  reg [TAG_W-1:0] six_span;
  reg [TAG_W-1:0] six_distance;
  reg [7:0] new_flags;
  reg [DATA_W-1:0] lane_data;
  reg [TAG_W-1:0] distance;
  reg [TAG_W-1:0] cut_distance;
  reg [TAG_W-1:0] end_distance;
  reg [LAYERS-1:0] stop_ready;
  reg head_last;
  reg head_perr;
  reg upstream;
  integer l;

  wire all_done = &(finished_reg | ~active_reg);
  wire ending = ev_open_reg && all_done;
  wire in_event = ev_open_reg && !all_done;
  wire fire = in_event && timer_on_reg && (timeout != 16'd0) && (timer_reg >= timeout);

  // While run is clear, a layer out of push mode with nothing held, whose port has taken an
  // end-event word at or after the event's tag, sends no more of the event. The test is
  // registered, and holds only within one event, because no event starts while one is open.
  always @(*) begin
    for (l = 0; l < LAYERS; l = l + 1) begin
      end_distance = end_tags[l*TAG_W+:TAG_W] - tag_reg;
      stop_ready[l] = in_event && !port_run && !push_mode[l] && port_empty[l] && end_valid[l] &&
          !end_distance[TAG_W-1];
    end
  end

  wire [LAYERS-1:0] stop_finish = stop_ready_reg & active_reg & ~finished_reg & {LAYERS{in_event}};

  always @(*) begin
    pop           = {LAYERS{1'b0}};
    keep          = {LAYERS{1'b0}};
    drop          = {LAYERS{1'b0}};
    finish        = {LAYERS{1'b0}};
    tlast_pop     = {LAYERS{1'b0}};
    cut_clear     = {LAYERS{1'b0}};
    six_clear     = {LAYERS{1'b0}};
    late_head     = {LAYERS{1'b0}};
    leftover_head = {LAYERS{1'b0}};
    six_advance   = {LAYERS{1'b0}};
    new_flags     = 8'd0;
    lane_data     = {DATA_W{1'b0}};
    for (l = 0; l < LAYERS; l = l + 1) begin
      head_last = head_word[l*WORD_W+W_LAST];
      head_perr = head_word[l*WORD_W+W_PERR];
      upstream = |head_word[l*WORD_W+W_COORD_LSB+:8];
      distance = head_word[l*WORD_W+W_TAG_LSB+:TAG_W] - tag_reg;
      cut_distance = head_word[l*WORD_W+W_TAG_LSB+:TAG_W] - cut_tag_reg[l];
      six_distance = head_word[l*WORD_W+W_TAG_LSB+:TAG_W] - six_last_reg[l];
      six_offset = head_word[l*WORD_W+W_TAG_LSB+:TAG_W] - six_first_reg[l];
      six_span = six_last_reg[l] - six_first_reg[l];
      lane_data[l*`TAK_IL_W+:`TAK_IL_W] = head_word[l*WORD_W+W_COORD_LSB+:`TAK_IL_W];

      // A cut tag is always older than the 6-layer leftovers kept beside it, so its late words
      // go first.
      if (cut_valid_reg[l] && head_valid[l] && (cut_distance == {TAG_W{1'b0}})) begin
        // late word of a closed layer
        pop[l]       = 1'b1;
        drop[l]      = 1'b1;
        late_head[l] = 1'b1;
        if (head_last) begin
          cut_clear[l] = 1'b1;
        end
      end else if (cut_valid_reg[l] && head_valid[l] && !cut_distance[TAG_W-1]) begin
        cut_clear[l] = 1'b1;
      end else if (six_valid_reg[l] && head_valid[l] && (six_offset <= six_span)) begin
        // leftover of a 6-layer event, up to the tlast of the newest one
        pop[l]           = 1'b1;
        leftover_head[l] = 1'b1;
        if (head_last && (six_distance == {TAG_W{1'b0}})) begin
          six_clear[l] = 1'b1;
        end else if (head_last) begin
          six_advance[l] = 1'b1;
        end
      end else if (six_valid_reg[l] && head_valid[l] && !six_distance[TAG_W-1]) begin
        six_clear[l] = 1'b1;
      end else if (in_event && head_valid[l]) begin
        if (active_reg[l]) begin
          if (!finished_reg[l]) begin
            if (distance == {TAG_W{1'b0}}) begin
              pop[l] = 1'b1;
              if (head_last) begin
                finish[l]    = 1'b1;
                tlast_pop[l] = 1'b1;
                if (head_perr) begin
                  new_flags[`TAK_F_PARITY] = 1'b1;
                end else if (upstream) begin
                  new_flags[`TAK_F_UPSTREAM] = 1'b1;
                end
              end else if (head_perr) begin
                drop[l] = 1'b1;
                new_flags[`TAK_F_PARITY] = 1'b1;
              end else if (hit_count_reg[l] < hit_cap_reg) begin
                keep[l] = 1'b1;
              end else begin
                drop[l] = 1'b1;
                new_flags[`TAK_F_HIT_CAP] = 1'b1;
              end
            end else if (distance[TAG_W-1]) begin
              pop[l] = 1'b1;
              drop[l] = 1'b1;
              new_flags[`TAK_F_TAG_BEHIND] = 1'b1;
            end else if (distance <= AHEAD_LIMIT) begin
              finish[l] = 1'b1;
              new_flags[`TAK_F_TAG_AHEAD] = 1'b1;
            end else begin
              pop[l] = 1'b1;
              drop[l] = 1'b1;
              new_flags[`TAK_F_TAG_BAD] = 1'b1;
            end
          end
        end else if (distance[TAG_W-1]) begin
          // inactive layer: stale words go, this event's words go up to the tlast
          pop[l] = 1'b1;
        end else if ((distance == {TAG_W{1'b0}}) && !finished_reg[l]) begin
          pop[l] = 1'b1;
          if (head_last) begin
            finish[l] = 1'b1;
          end
        end else if ((distance > AHEAD_LIMIT) && !finished_reg[l]) begin
          // A corrupted tag inside this event's words would block the layer
          pop[l] = 1'b1;
        end
      end

      // finished at a stop, holding no word
      if (stop_finish[l]) begin
        finish[l] = 1'b1;
        new_flags[`TAK_F_JOIN_DROP] = 1'b1;
      end
    end
  end

  // The timeout closes layers only in a cycle in which no unfinished layer pops or holds a word,
  // so a word that reaches the head just as the count runs out is still taken. A layer found
  // ahead is finished and not closed, and so is a layer found finished at a stop, whose finish
  // is still a cycle away in its register.
  wire [LAYERS-1:0] closing = active_reg & ~finished_reg & ~finish & ~stop_ready;
  wire stop_at_expire = |(active_reg & ~finished_reg & ~finish & stop_ready);
  wire [LAYERS-1:0] holding = active_reg & ~finished_reg & head_valid & (pop | ~finish);
  wire expire = fire && !(|holding);

  // A 6-layer event that ends while an inactive layer still holds the range of the 6-layer event
  // before it extends that range, so the leftover words of both are dropped without count. The
  // range keeps the last 127 tags and lets its oldest go when full, so the compare stays within
  // half the tag space.
  always @(*) begin
    for (l = 0; l < LAYERS; l = l + 1) begin
      six_extend[l] = six_valid_reg[l] && !six_clear[l] && (tag_reg == six_last_reg[l] + 1'b1);
      six_full[l]   = !six_advance[l] && (six_last_reg[l] - six_first_reg[l] >= SIX_SPAN_MAX);
    end
  end

  // Event start gate
  wire [LAYERS-1:0] gate_layers = act_mode0_reg[`TAK_M0_EIGHT] ? LAYERS_EIGHT : LAYERS_SIX;
  // Late words of a cut and 6-layer leftovers are dropped at the head and never start an event,
  // while a behind word at a cut layer does start one, as on any other layer.
  wire [LAYERS-1:0] startable = head_valid & gate_layers & ~late_head & ~leftover_head;
  wire start = !ev_open_reg && (|startable) && !ctx_busy_reg[evnum_reg] &&
      !page_busy_reg[evnum_reg] && !bank_held && !dp_flush;

  reg [TAG_W-1:0] first_tag;
  always @(*) begin
    first_tag = {TAG_W{1'b0}};
    for (l = LAYERS - 1; l >= 0; l = l - 1) begin
      if (startable[l]) begin
        first_tag = head_word[l*WORD_W+W_TAG_LSB+:TAG_W];
      end
    end
  end

  wire [TAG_W-1:0] start_tag = tag_known_reg ? tag_reg + 1'b1 : first_tag;
  wire apply = pend_valid && (!pend_by_tag || (pend_tag == start_tag));
  wire [31:0] start_mode0 = apply ? pend_mode0 : act_mode0_reg;
  wire [31:0] start_mode1 = apply ? pend_mode1 : act_mode1_reg;
  wire [`TAK_GEN_W-1:0] start_gen = apply ? pend_gen : act_gen_reg;
  wire [CAP_W-1:0] start_cap = (start_mode1[`TAK_M1_HIT_CAP] > CAP_MAX) ? CAP_MAX :
      start_mode1[`TAK_M1_HIT_CAP];

  assign pend_taken = start && apply;
  assign taken_tag  = start_tag;

  wire [`TAK_DESC_W-1:0] descriptor;
  assign descriptor[`TAK_D_TAG]         = start_tag;
  assign descriptor[`TAK_D_GEN]         = start_gen;
  assign descriptor[`TAK_D_CTX]         = evnum_reg;
  assign descriptor[`TAK_D_EIGHT]       = start_mode0[`TAK_M0_EIGHT];
  assign descriptor[`TAK_D_THRESHOLD]   = start_mode0[`TAK_M0_THRESHOLD];
  assign descriptor[`TAK_D_REQUIRED]    = start_mode0[`TAK_M0_REQUIRED];
  assign descriptor[`TAK_D_DCW]         = start_mode1[`TAK_M1_DCW];
  assign descriptor[`TAK_D_BITMAP_EN]   = start_mode0[`TAK_M0_BITMAP_EN];
  assign descriptor[`TAK_D_RECOVERY_EN] = start_mode0[`TAK_M0_RECOVERY_EN];
  assign descriptor[`TAK_D_MON_EN]      = start_mode0[`TAK_M0_MON_EN];
  assign descriptor[`TAK_D_CAP]         = start_mode0[`TAK_M0_CAP];
  assign descriptor[`TAK_D_SHARE]       = start_mode0[`TAK_M0_SHARE];
  assign descriptor[`TAK_D_CHECK]       = 1'b0;
  assign descriptor[`TAK_D_SELFTEST]    = 1'b0;
  assign descriptor[`TAK_D_CHAIN_ID]    = chain_setting[`TAK_CH_ID];
  assign descriptor[`TAK_D_CHAIN_UP]    = chain_setting[`TAK_CH_UP];
  assign descriptor[`TAK_D_CHAIN_DOWN]  = chain_setting[`TAK_CH_DOWN];
  wire unused_chain_setting = |chain_setting[7:4];
  assign descriptor[`TAK_DESC_W-1:`TAK_D_SPARE_LSB] = {(`TAK_DESC_W - `TAK_D_SPARE_LSB) {1'b0}};

  // Dropped word counts
  function [3:0] count_ones;
    input [LAYERS-1:0] bits;
    integer i;
    begin
      count_ones = 4'd0;
      for (i = 0; i < LAYERS; i = i + 1) begin
        count_ones = count_ones + {3'd0, bits[i]};
      end
    end
  endfunction

  function [DROP_W-1:0] add_saturate;
    input [DROP_W-1:0] base;
    input [4:0] increment;
    reg [DROP_W:0] sum;
    begin
      sum = {1'b0, base} + {{(DROP_W - 4) {1'b0}}, increment};
      add_saturate = sum[DROP_W] ? {DROP_W{1'b1}} : sum[DROP_W-1:0];
    end
  endfunction

  wire [DROP_W-1:0] dropped_sum = add_saturate(dropped_reg, {1'b0, count_ones(event_drop_reg)});
  wire [4:0] carry_increment = {1'b0, count_ones(carry_drop_reg)} + {1'b0, count_ones(join_drops)};
  wire [DROP_W-1:0] carry_sum = add_saturate(carry_reg, carry_increment);

  wire [`TAK_TRL_W-1:0] trailer;
  assign trailer[`TAK_T_FLAGS] = {24'd0, flags_reg};
  assign trailer[`TAK_T_DROPPED] = dropped_sum;
  assign trailer[`TAK_TRL_W-1:`TAK_T_HITS_LSB] = {(`TAK_TRL_W - `TAK_T_HITS_LSB) {1'b0}};

  // Control state
  always @(posedge clk) begin
    if (!rst_n || dp_flush) begin
      ev_open_reg    <= 1'b0;
      tag_reg        <= {TAG_W{1'b0}};
      tag_known_reg  <= 1'b0;
      evnum_reg      <= 1'b0;
      ctx_busy_reg   <= 2'b00;
      page_busy_reg  <= 2'b00;
      active_reg     <= LAYERS_EIGHT;
      hit_cap_reg    <= CAP_MAX;
      finished_reg   <= {LAYERS{1'b0}};
      flags_reg      <= 8'd0;
      dropped_reg    <= {DROP_W{1'b0}};
      carry_reg      <= {DROP_W{1'b0}};
      join_pend_reg  <= 1'b0;
      event_drop_reg <= {LAYERS{1'b0}};
      carry_drop_reg <= {LAYERS{1'b0}};
      timer_on_reg   <= 1'b0;
      timer_reg      <= {TIMER_W{1'b0}};
      popped_reg     <= {LAYERS{1'b0}};
      stop_ready_reg <= {LAYERS{1'b0}};
      cut_valid_reg  <= {LAYERS{1'b0}};
      six_valid_reg  <= {LAYERS{1'b0}};
    end else begin
      ctx_busy_reg   <= ctx_busy_reg & ~ctx_release;
      page_busy_reg  <= page_busy_reg & ~page_release;
      stop_ready_reg <= stop_ready;

      // A late word dropped in the start cycle belongs to the event being started
      if (in_event || start) begin
        event_drop_reg <= drop;
        carry_drop_reg <= {LAYERS{1'b0}};
      end else begin
        event_drop_reg <= {LAYERS{1'b0}};
        carry_drop_reg <= drop;
      end

      if (start) begin
        ev_open_reg                 <= 1'b1;
        tag_reg                     <= start_tag;
        tag_known_reg               <= 1'b1;
        evnum_reg                   <= !evnum_reg;
        ctx_busy_reg[evnum_reg]     <= 1'b1;
        page_busy_reg[evnum_reg]    <= 1'b1;
        active_reg                  <= start_mode0[`TAK_M0_EIGHT] ? LAYERS_EIGHT : LAYERS_SIX;
        hit_cap_reg                 <= start_cap;
        finished_reg                <= {LAYERS{1'b0}};
        flags_reg                   <= 8'd0;
        flags_reg[`TAK_F_JOIN_DROP] <= join_pend_reg || (|join_drops);
        dropped_reg                 <= carry_sum;
        carry_reg                   <= {DROP_W{1'b0}};
        join_pend_reg               <= 1'b0;
        timer_on_reg                <= 1'b0;
        timer_reg                   <= {TIMER_W{1'b0}};
        popped_reg                  <= {LAYERS{1'b0}};
      end else begin
        carry_reg     <= carry_sum;
        join_pend_reg <= join_pend_reg || (|join_drops);
        dropped_reg   <= dropped_sum;
        if (ending) begin
          ev_open_reg <= 1'b0;
        end
        if (!ev_open_reg && tag_forget) begin
          tag_known_reg <= 1'b0;
        end
        if (expire) begin
          finished_reg <= finished_reg | active_reg;
        end else begin
          finished_reg <= finished_reg | finish;
        end
        flags_reg <= flags_reg | new_flags;
        if (expire) begin
          flags_reg[`TAK_F_TIMEOUT] <= 1'b1;
        end
        if (expire && stop_at_expire) begin
          flags_reg[`TAK_F_JOIN_DROP] <= 1'b1;
        end
        if (in_event) begin
          popped_reg <= popped_reg | pop;
        end
        if (|tlast_pop) begin
          timer_on_reg <= 1'b1;
        end
        if (timer_on_reg && (|(active_reg & ~finished_reg & ~head_valid)) &&
            (timer_reg != {TIMER_W{1'b1}})) begin
          timer_reg <= timer_reg + 1'b1;
        end
      end

      // Late drop state: closed by the timeout, or left unfinished in a 6-layer event. A cut
      // forgets the 6-layer leftovers of its layer, while a 6-layer event leaves the cut alone.
      for (l = 0; l < LAYERS; l = l + 1) begin
        if (expire && closing[l]) begin
          cut_valid_reg[l] <= 1'b1;
        end else if (cut_clear[l]) begin
          cut_valid_reg[l] <= 1'b0;
        end
        if (LAYERS_SIX[l]) begin
          six_valid_reg[l] <= 1'b0;
        end else if (expire && closing[l]) begin
          six_valid_reg[l] <= 1'b0;
        end else if (ending && !active_reg[l] && !finished_reg[l]) begin
          six_valid_reg[l] <= 1'b1;
        end else if (six_clear[l]) begin
          six_valid_reg[l] <= 1'b0;
        end
      end

      // forgotten with the expected tag
      if (!ev_open_reg && tag_forget) begin
        cut_valid_reg <= {LAYERS{1'b0}};
        six_valid_reg <= {LAYERS{1'b0}};
      end
    end
  end

  // The tlast of an older tag in the range moves its start past that tag
  reg [LAYERS*TAG_W-1:0] advanced_first;
  always @(*) begin
    for (l = 0; l < LAYERS; l = l + 1) begin
      advanced_first[l*TAG_W+:TAG_W] = six_advance[l] ?
          head_word[l*WORD_W+W_TAG_LSB+:TAG_W] + 1'b1 : six_first_reg[l];
    end
  end

  // Datapath state
  always @(posedge clk) begin
    for (l = 0; l < LAYERS; l = l + 1) begin
      if (expire && closing[l]) begin
        cut_tag_reg[l] <= tag_reg;
      end
      if (LAYERS_SIX[l]) begin
        six_last_reg[l]  <= {TAG_W{1'b0}};
        six_first_reg[l] <= {TAG_W{1'b0}};
      end else if (ending && !active_reg[l] && !finished_reg[l]) begin
        six_last_reg[l] <= tag_reg;
        if (!six_extend[l]) begin
          six_first_reg[l] <= tag_reg;
        end else if (six_full[l]) begin
          six_first_reg[l] <= six_first_reg[l] + 1'b1;
        end else begin
          six_first_reg[l] <= advanced_first[l*TAG_W+:TAG_W];
        end
      end else begin
        six_first_reg[l] <= advanced_first[l*TAG_W+:TAG_W];
      end
      if (start) begin
        hit_count_reg[l] <= {CAP_W{1'b0}};
      end else if (keep[l]) begin
        hit_count_reg[l] <= hit_count_reg[l] + 1'b1;
      end
    end
  end

  // Mode sets
  always @(posedge clk) begin
    if (!rst_n) begin
      act_mode0_reg <= `TAK_M0_RESET;
      act_mode1_reg <= `TAK_M1_RESET;
      act_gen_reg   <= {`TAK_GEN_W{1'b0}};
    end else if (start) begin
      act_mode0_reg <= start_mode0;
      act_mode1_reg <= start_mode1;
      act_gen_reg   <= start_gen;
    end
  end

  // Expected tag: the open event's tag, else the next one
  always @(posedge clk) begin
    if (!rst_n || dp_flush) begin
      expected_tag_reg <= {TAG_W{1'b0}};
    end else if (start) begin
      expected_tag_reg <= start_tag;
    end else if (ending) begin
      expected_tag_reg <= tag_reg + 1'b1;
    end else if (!ev_open_reg && tag_forget) begin
      expected_tag_reg <= {TAG_W{1'b0}};
    end
  end

  // Output stage
  always @(posedge clk) begin
    if (!rst_n || dp_flush) begin
      out_valid_reg      <= 1'b0;
      out_kind_reg       <= `TAK_K_DATA;
      out_lane_valid_reg <= {LAYERS{1'b0}};
    end else begin
      out_valid_reg      <= start || ending || (|keep);
      out_lane_valid_reg <= (start || ending) ? {LAYERS{1'b0}} : keep;
      if (start) begin
        out_kind_reg <= `TAK_K_HDR;
      end else if (ending) begin
        out_kind_reg <= `TAK_K_TRL;
      end else begin
        out_kind_reg <= `TAK_K_DATA;
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      out_data_reg <= {{(DATA_W - `TAK_DESC_W) {1'b0}}, descriptor};
    end else if (ending) begin
      out_data_reg <= {{(DATA_W - `TAK_TRL_W) {1'b0}}, trailer};
    end else begin
      out_data_reg <= lane_data;
    end
  end

  assign act_mode0      = act_mode0_reg;
  assign act_mode1      = act_mode1_reg;
  assign act_gen        = act_gen_reg;
  assign expected_tag   = expected_tag_reg;
  assign expected_known = tag_known_reg;
  assign next_ctx       = evnum_reg;
  assign ig_valid       = out_valid_reg;
  assign ig_kind        = out_kind_reg;
  assign ig_lane_valid  = out_lane_valid_reg;
  assign ig_data        = out_data_reg;
  assign event_idle     = !ev_open_reg && !out_valid_reg;
  assign forgetting     = !ev_open_reg && tag_forget;

  // A pop belongs to the current event, or to the event of its own tag when none is current
  genvar g;
  generate
    for (g = 0; g < LAYERS; g = g + 1) begin : g_pop_event
      assign pop_event[g*TAG_W+:TAG_W] = in_event ? tag_reg : head_word[g*WORD_W+W_TAG_LSB+:TAG_W];
      assign pop_first[g] = in_event && !popped_reg[g];
    end
  endgenerate

endmodule
