// tak_ingress_event with the layers it has finished brought out while an event or its timer runs
`include "tak_defs.vh"

module tak_ingress_event_open #(
    parameter WORD_W = 42
) (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire                              dp_flush,
    input  wire [                      15:0] timeout,
    input  wire                              tag_forget,
    output wire                              forgetting,
    input  wire                              port_run,
    input  wire [           `TAK_LAYERS-1:0] push_mode,
    input  wire [           `TAK_LAYERS-1:0] port_empty,
    input  wire [           `TAK_LAYERS-1:0] end_valid,
    input  wire [`TAK_LAYERS*`TAK_TAG_W-1:0] end_tags,
    input  wire                              bank_held,
    input  wire [           `TAK_LAYERS-1:0] head_valid,
    input  wire [    `TAK_LAYERS*WORD_W-1:0] head_word,
    output wire [           `TAK_LAYERS-1:0] pop,
    input  wire [           `TAK_LAYERS-1:0] join_drops,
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
    input  wire [                       1:0] ctx_release,
    input  wire [                       1:0] page_release,
    output wire                              next_ctx,
    output wire                              ig_valid,
    output wire [           `TAK_KIND_W-1:0] ig_kind,
    output wire [           `TAK_LAYERS-1:0] ig_lane_valid,
    output wire [ `TAK_LAYERS*`TAK_IL_W-1:0] ig_data,
    output wire                              event_idle,
    output wire [`TAK_LAYERS*`TAK_TAG_W-1:0] pop_event,
    output wire [           `TAK_LAYERS-1:0] pop_first,
    output wire [           `TAK_LAYERS-1:0] finished_open
);

  tak_ingress_event #(
      .WORD_W(WORD_W)
  ) u_event (
      .clk           (clk),
      .rst_n         (rst_n),
      .dp_flush      (dp_flush),
      .timeout       (timeout),
      .tag_forget    (tag_forget),
      .forgetting    (forgetting),
      .port_run      (port_run),
      .push_mode     (push_mode),
      .port_empty    (port_empty),
      .end_valid     (end_valid),
      .end_tags      (end_tags),
      .bank_held     (bank_held),
      .head_valid    (head_valid),
      .head_word     (head_word),
      .pop           (pop),
      .join_drops    (join_drops),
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
      .pop_event     (pop_event),
      .pop_first     (pop_first)
  );

  // Lemma for the induction, matched by name in both copies
  assign finished_open = (u_event.ev_open_reg || u_event.timer_on_reg) ?
      u_event.finished_reg : {`TAK_LAYERS{1'b0}};

endmodule
