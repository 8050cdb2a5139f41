// tak_ingress_port with its flops, the remembered end tag and the cut FIFO's ports brought out
`include "tak_defs.vh"

module tak_ingress_port_side (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  dp_flush,
    input  wire                  flush_busy,
    input  wire                  run,
    input  wire [          31:0] s_tdata,
    input  wire [`TAK_TAG_W-1:0] s_tuser,
    input  wire                  s_tlast,
    input  wire                  s_tvalid,
    input  wire [`TAK_TAG_W-1:0] stop_tag,
    input  wire                  stop_valid,
    input  wire                  stop_moved,
    input  wire                  forget,
    input  wire [`TAK_TAG_W-1:0] expected_tag,
    input  wire                  expected_known,
    input  wire                  pop,
    output wire [          68:0] outputs,
    output wire [          92:0] state,
    output wire                  end_valid_reg,
    output wire [`TAK_TAG_W-1:0] end_tag_reg,
    output wire                  end_early_reg,
    output wire [          45:0] fifo_in,
    output wire [          43:0] fifo_out
);

  wire                  s_tready;
  wire                  push;
  wire [`TAK_TAG_W-1:0] push_tag;
  wire                  join_drop;
  wire                  idle_drop;
  wire                  push_mode;
  wire                  push_live;
  wire                  end_valid;
  wire [`TAK_TAG_W-1:0] end_tag;
  wire                  head_valid;
  wire [          41:0] head_word;
  wire                  popped;
  wire                  empty;
  wire                  queued;

  tak_ingress_port u_port (
      .clk           (clk),
      .rst_n         (rst_n),
      .dp_flush      (dp_flush),
      .flush_busy    (flush_busy),
      .run           (run),
      .s_tdata       (s_tdata),
      .s_tuser       (s_tuser),
      .s_tlast       (s_tlast),
      .s_tvalid      (s_tvalid),
      .s_tready      (s_tready),
      .stop_tag      (stop_tag),
      .stop_valid    (stop_valid),
      .stop_moved    (stop_moved),
      .forget        (forget),
      .expected_tag  (expected_tag),
      .expected_known(expected_known),
      .push          (push),
      .push_tag      (push_tag),
      .join_drop     (join_drop),
      .idle_drop     (idle_drop),
      .push_mode     (push_mode),
      .push_live     (push_live),
      .end_valid     (end_valid),
      .end_tag       (end_tag),
      .head_valid    (head_valid),
      .head_word     (head_word),
      .pop           (pop),
      .popped        (popped),
      .empty         (empty),
      .queued        (queued)
  );

  assign outputs = {
    s_tready,
    push,
    push_tag,
    join_drop,
    idle_drop,
    push_mode,
    push_live,
    end_valid,
    end_tag,
    head_valid,
    head_word,
    popped,
    empty,
    queued
  };

  // Every flop of the port outside the FIFO
  assign state = {
    u_port.in_valid_reg,
    u_port.in_run_reg,
    u_port.in_data_reg,
    u_port.in_tag_reg,
    u_port.in_last_reg,
    u_port.in_event_reg,
    u_port.push_mode_reg,
    u_port.last_own_end_reg,
    u_port.last_first_end_reg,
    u_port.last_own_reg,
    u_port.last_first_reg,
    u_port.stop_passed_reg,
    u_port.first_tag_reg,
    u_port.end_valid_reg,
    u_port.end_tag_reg,
    u_port.end_early_reg,
    u_port.count_reg,
    u_port.space_reg
  };

  assign end_valid_reg = u_port.end_valid_reg;
  assign end_tag_reg = u_port.end_tag_reg;
  assign end_early_reg = u_port.end_early_reg;

  assign fifo_in = {
    u_port.u_fifo.rst_n,
    u_port.u_fifo.clear,
    u_port.u_fifo.push,
    u_port.u_fifo.push_word,
    u_port.u_fifo.pop
  };
  assign fifo_out = {u_port.u_fifo.head_valid, u_port.u_fifo.head_word, u_port.u_fifo.empty};

endmodule
