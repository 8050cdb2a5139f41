// Hit ingress: eight layer ports with their FIFOs, the run-stop tag tracker
// and the event read side. Every port accepts at full rate until its FIFO is
// full, and the read side aligns the layers by event tag and sends each event
// as header, hits and trailer on the IG bus.
`include "tak_defs.vh"

module tak_ingress #(
    parameter FIFO_DEPTH = `TAK_FIFO_DEPTH
) (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire                              dp_flush_next,
    input  wire                              flush_busy_next,
    input  wire                              run_next,
    input  wire [                      15:0] timeout,
    // s_hit
    input  wire [        `TAK_LAYERS*32-1:0] s_hit_tdata,
    input  wire [`TAK_LAYERS*`TAK_TAG_W-1:0] s_hit_tuser,
    input  wire [           `TAK_LAYERS-1:0] s_hit_tlast,
    input  wire [           `TAK_LAYERS-1:0] s_hit_tvalid,
    output wire [           `TAK_LAYERS-1:0] s_hit_tready,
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
    input  wire [             `TAK_CH_W-1:0] chain_setting,
    // context and page status
    input  wire [                       1:0] ctx_release,
    input  wire [                       1:0] page_release,
    output wire [                       3:0] idle_drops,
    // check-pattern or the self-test holds the bank and event starts, and borrows the next context
    input  wire                              bank_held,
    output wire                              next_ctx,
    // spy taps, every word popped from a layer FIFO
    output wire [           `TAK_LAYERS-1:0] tap_valid,
    output wire [        `TAK_LAYERS*32-1:0] tap_data,
    output wire [`TAK_LAYERS*`TAK_TAG_W-1:0] tap_tag,
    output wire [           `TAK_LAYERS-1:0] tap_last,
    output wire [`TAK_LAYERS*`TAK_TAG_W-1:0] tap_event,
    output wire [           `TAK_LAYERS-1:0] tap_first,
    // IG stream
    output wire                              ig_valid,
    output wire [           `TAK_KIND_W-1:0] ig_kind,
    output wire [           `TAK_LAYERS-1:0] ig_lane_valid,
    output wire [ `TAK_LAYERS*`TAK_IL_W-1:0] ig_data,
    output wire                              idle,
    output wire                              events_idle
);

  localparam LAYERS = `TAK_LAYERS;
  localparam WORD_W = 42;
  localparam W_COORD_LSB = 0;
  localparam W_TAG_LSB = 25;
  localparam W_LAST = 33;
  localparam W_HIGH_LSB = 34;
  localparam ADDR_W = $clog2(FIFO_DEPTH);
  localparam COUNT_W = ADDR_W + 1;

  // Copies of run and the flush, registered here from their next values
  reg run_reg;
  reg dp_flush_reg;
  reg flush_busy_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg        <= 1'b0;
      dp_flush_reg   <= 1'b0;
      flush_busy_reg <= 1'b0;
    end else begin
      run_reg        <= run_next;
      dp_flush_reg   <= dp_flush_next;
      flush_busy_reg <= flush_busy_next;
    end
  end

  wire                         run = run_reg;
  wire                         dp_flush = dp_flush_reg;
  wire                         flush_busy = flush_busy_reg;

  wire [           LAYERS-1:0] push;
  wire [LAYERS*`TAK_TAG_W-1:0] push_tags;
  wire [           LAYERS-1:0] join_drop;
  wire [           LAYERS-1:0] idle_drop;
  wire [           LAYERS-1:0] push_mode;
  wire [           LAYERS-1:0] push_live;
  wire [           LAYERS-1:0] end_valid;
  wire [LAYERS*`TAK_TAG_W-1:0] end_tags;
  wire [           LAYERS-1:0] head_valid;
  wire [    LAYERS*WORD_W-1:0] head_word;
  wire [           LAYERS-1:0] pop;
  wire [           LAYERS-1:0] port_empty;
  wire [           LAYERS-1:0] port_queued;
  wire [       `TAK_TAG_W-1:0] stop_tag;
  wire                         stop_valid;
  wire                         stop_moved;
  wire                         forgetting;
  wire                         expected_known;
  wire                         event_idle;

  reg  [           LAYERS-1:0] join_drop_reg;
  reg  [                  3:0] idle_drops_reg;

  genvar g;
  generate
    for (g = 0; g < LAYERS; g = g + 1) begin : g_layer
      tak_ingress_port #(
          .FIFO_DEPTH(FIFO_DEPTH),
          .ADDR_W    (ADDR_W),
          .COUNT_W   (COUNT_W),
          .WORD_W    (WORD_W)
      ) u_port (
          .clk           (clk),
          .rst_n         (rst_n),
          .dp_flush      (dp_flush),
          .flush_busy    (flush_busy),
          .run           (run),
          .s_tdata       (s_hit_tdata[32*g+:32]),
          .s_tuser       (s_hit_tuser[`TAK_TAG_W*g+:`TAK_TAG_W]),
          .s_tlast       (s_hit_tlast[g]),
          .s_tvalid      (s_hit_tvalid[g]),
          .s_tready      (s_hit_tready[g]),
          .stop_tag      (stop_tag),
          .stop_valid    (stop_valid),
          .stop_moved    (stop_moved),
          .forget        (forgetting),
          .expected_tag  (expected_tag),
          .expected_known(expected_known),
          .push          (push[g]),
          .push_tag      (push_tags[`TAK_TAG_W*g+:`TAK_TAG_W]),
          .join_drop     (join_drop[g]),
          .idle_drop     (idle_drop[g]),
          .push_mode     (push_mode[g]),
          .push_live     (push_live[g]),
          .end_valid     (end_valid[g]),
          .end_tag       (end_tags[`TAK_TAG_W*g+:`TAK_TAG_W]),
          .head_valid    (head_valid[g]),
          .head_word     (head_word[WORD_W*g+:WORD_W]),
          .pop           (pop[g]),
          .popped        (tap_valid[g]),
          .empty         (port_empty[g]),
          .queued        (port_queued[g])
      );

      wire [WORD_W-1:0] word = head_word[WORD_W*g+:WORD_W];
      assign tap_data[32*g+:32] = {word[W_HIGH_LSB+:8], word[W_COORD_LSB+:`TAK_IL_W]};
      assign tap_tag[`TAK_TAG_W*g+:`TAK_TAG_W] = word[W_TAG_LSB+:`TAK_TAG_W];
      assign tap_last[g] = word[W_LAST];
    end
  endgenerate

  // The newest tag is forgotten with the expected tag. A pushed tag moves it only when it lies 0 to
  // 127 tags ahead, so a restart at an unrelated tag would otherwise keep the old run's stop tag.
  tak_ingress_newest u_newest (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (dp_flush || forgetting),
      .push        (push),
      .push_tags   (push_tags),
      .newest_tag  (stop_tag),
      .newest_valid(stop_valid),
      .moved       (stop_moved)
  );

  // Drop bits for the counters. tak_csr discards two cycles of idle drops at
  // a counter clear to cover this register and the port's, so a stage added
  // on this path must be added there too.
  integer l;
  reg [3:0] idle_count;
  always @(*) begin
    idle_count = 4'd0;
    for (l = 0; l < LAYERS; l = l + 1) begin
      idle_count = idle_count + {3'd0, idle_drop[l]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      join_drop_reg  <= {LAYERS{1'b0}};
      idle_drops_reg <= 4'd0;
    end else begin
      join_drop_reg  <= join_drop;
      idle_drops_reg <= idle_count;
    end
  end

  // Once run is clear, every layer has stopped and everything pushed is gone, the
  // next traffic may start at any tag. The ports see run a cycle late, and so
  // must this, or a clear followed two cycles later by a set would never meet
  // the stopped layers and the tag would be kept. A layer leaving push mode at
  // the clear counts as stopped already, so that a clear of one cycle forgets.
  // A word that is being dropped does not hold the forget back, so this reads
  // the queued words and not the empty ports.
  reg port_run_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      port_run_reg <= 1'b0;
    end else begin
      port_run_reg <= run;
    end
  end

  wire tag_forget = !port_run_reg && (push_live == {LAYERS{1'b0}}) && !(|port_queued);

  tak_ingress_event #(
      .WORD_W(WORD_W)
  ) u_event (
      .clk           (clk),
      .rst_n         (rst_n),
      .dp_flush      (dp_flush),
      .timeout       (timeout),
      .tag_forget    (tag_forget),
      .forgetting    (forgetting),
      .bank_held     (bank_held),
      .head_valid    (head_valid),
      .head_word     (head_word),
      .pop           (pop),
      .join_drops    (join_drop_reg),
      .port_run      (port_run_reg),
      .push_mode     (push_mode),
      .port_empty    (port_empty),
      .end_valid     (end_valid),
      .end_tags      (end_tags),
      .pend_valid    (pend_valid),
      .pend_by_tag   (pend_by_tag),
      .pend_tag      (pend_tag),
      .pend_mode0    (pend_mode0),
      .pend_mode1    (pend_mode1),
      .pend_gen      (pend_gen),
      .pend_taken    (pend_taken),
      .taken_tag     (taken_tag),
      .act_mode0     (act_mode0),
      .act_mode1     (act_mode1),
      .act_gen       (act_gen),
      .expected_tag  (expected_tag),
      .expected_known(expected_known),
      .chain_setting (chain_setting),
      .ctx_release   (ctx_release),
      .page_release  (page_release),
      .next_ctx      (next_ctx),
      .ig_valid      (ig_valid),
      .ig_kind       (ig_kind),
      .ig_lane_valid (ig_lane_valid),
      .ig_data       (ig_data),
      .event_idle    (event_idle),
      .pop_event     (tap_event),
      .pop_first     (tap_first)
  );

  assign idle_drops  = idle_drops_reg;
  assign idle        = (&port_empty) && event_idle;
  assign events_idle = !(|port_queued) && event_idle;

endmodule
