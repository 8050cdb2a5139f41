`include "tak_defs.vh"

// Road chain merge. The local monitor words and the upstream words from s_chain wait in queues
// of their own. tak_chain_up checks the upstream words and queues whole items, tak_chain_merge
// forwards the packets of the local event and of the upstream frame with its tag and then one
// merged end-event word, and tak_chain_out holds the m_mon register.
module tak_chain #(
    parameter LOCAL_DEPTH = `TAK_CHAIN_LOCAL_DEPTH,
    parameter UP_DEPTH    = `TAK_CHAIN_UP_DEPTH
) (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire                            dp_flush_next,
    input  wire                            flush_busy_next,
    input  wire                            run_next,
    input  wire                            run_start,
    input  wire [           `TAK_CH_W-1:0] active_setting,
    input  wire [`TAK_CHAIN_TIMEOUT_W-1:0] timeout,
    input  wire                            level_clear,
    input  wire                            datapath_empty,
    // Local monitor words from tak_mon
    input  wire                            local_valid,
    output wire                            local_ready,
    input  wire [                    31:0] local_data,
    input  wire                            local_up,
    // Upstream port
    input  wire [                    31:0] s_chain_tdata,
    input  wire                            s_chain_tlast,
    input  wire                            s_chain_tvalid,
    output wire                            s_chain_tready,
    // Monitor port
    output wire [                    31:0] m_mon_tdata,
    output wire                            m_mon_tlast,
    output wire                            m_mon_tvalid,
    input  wire                            m_mon_tready,
    output wire                            m_mon_upstream,
    // Status and counts
    output wire                            idle,
    output wire                            flush_busy,
    output wire                            lost,
    output wire                            joined,
    output wire                            frame_open,
    output wire [                    15:0] local_peak,
    output wire [                    15:0] up_peak,
    output wire [                     1:0] drop_count,
    output wire                            idle_drop
);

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

  wire run = run_reg;
  wire dp_flush = dp_flush_reg;
  wire flushing = flush_busy_reg;

  localparam LOCAL_ADDR_W = $clog2(LOCAL_DEPTH);
  localparam LOCAL_COUNT_W = LOCAL_ADDR_W + 1;
  localparam UP_ADDR_W = $clog2(UP_DEPTH);
  localparam UP_COUNT_W = UP_ADDR_W + 1;

  // A two-word packet must fit in the upstream queue beside nothing else, so a depth below 2
  // names a module that does not exist
  generate
    if (UP_DEPTH < 2 || LOCAL_DEPTH < 2) begin : g_depth_check
      tak_chain_depth_must_be_two_or_more u_depth_check ();
    end
  endgenerate

  // Only the upstream enable of the active setting matters here
  wire unused_setting = ^{active_setting[`TAK_CH_DOWN], active_setting[`TAK_CH_UP-1:0]};

  // Local queue
  wire local_push = local_valid && local_ready;
  wire local_full;
  wire [LOCAL_COUNT_W-1:0] local_count;
  wire local_visible_empty;
  wire local_head_valid;
  wire [32:0] local_head;
  wire local_next_valid;
  wire [32:0] local_next;
  wire local_pop_one;
  wire local_pop_two;

  // Upstream queue
  wire up_accept;
  wire up_idle;
  wire up_clear;
  wire up_push;
  wire [31:0] up_push_data;
  wire up_discard;
  wire up_commit;
  wire up_full;
  wire [UP_COUNT_W-1:0] up_count;
  wire up_visible_empty;
  wire up_head_valid;
  wire [31:0] up_head;
  wire up_next_valid;
  wire [31:0] up_next;
  wire up_pop_one;
  wire up_pop_two;
  wire [1:0] merge_drops;

  // Output stage
  wire out_room;
  wire out_empty;
  wire out_drained;
  wire out_push;
  wire out_push_two;
  wire [33:0] out_word_0;
  wire [33:0] out_word_1;

  // Merge state. Only at_merge is used here, the rest is for the bound checker.
  wire at_merge;
  /* verilator lint_off UNUSEDSIGNAL */
  wire event_open;
  wire event_up;
  wire [`TAK_TAG_W-1:0] event_tag;
  wire local_done;
  wire up_done;
  wire end_push;
  wire close_push;
  wire timeout_fire;
  wire lost_close;
  wire up_missing;
  wire up_cut;
  wire up_end_taken;
  /* verilator lint_on UNUSEDSIGNAL */

  // The local words of a flushed event are dropped with the queue
  wire unused_local = ^{local_visible_empty, local_next[32]};

  assign local_ready = rst_n && !local_full;

  // A local word keeps local_up in its parity slot, and the parity is made again at the head.
  // The queue is then 32 bits wide, so two words share a macro line and it takes half the macros.
  function [32:0] unpack;
    input [31:0] word;
    begin
      unpack = {word[`TAK_MON_PARITY], word[31:30], ^{word[31:30], word[28:0]}, word[28:0]};
    end
  endfunction

  wire [31:0] local_packed = {local_data[31:30], local_up, local_data[28:0]};
  wire unused_local_parity = local_data[`TAK_MON_PARITY];
  wire [31:0] local_head_packed;
  wire [31:0] local_next_packed;
  assign local_head = unpack(local_head_packed);
  assign local_next = unpack(local_next_packed);

  tak_chain_queue #(
      .WIDTH  (32),
      .DEPTH  (LOCAL_DEPTH),
      .ADDR_W (LOCAL_ADDR_W),
      .COUNT_W(LOCAL_COUNT_W)
  ) u_local_queue (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (dp_flush),
      .push         (local_push),
      .push_data    (local_packed),
      .discard      (1'b0),
      .commit       (1'b1),
      .full         (local_full),
      .count        (local_count),
      .visible_empty(local_visible_empty),
      .head_valid   (local_head_valid),
      .head_data    (local_head_packed),
      .next_valid   (local_next_valid),
      .next_data    (local_next_packed),
      .pop_one      (local_pop_one),
      .pop_two      (local_pop_two)
  );

  tak_chain_up #(
      .COUNT_W(UP_COUNT_W)
  ) u_up (
      .clk           (clk),
      .rst_n         (rst_n),
      .dp_flush      (dp_flush),
      .flushing      (flushing),
      .up_idle       (up_idle),
      .s_chain_tdata (s_chain_tdata),
      .s_chain_tlast (s_chain_tlast),
      .s_chain_tvalid(s_chain_tvalid),
      .s_chain_tready(s_chain_tready),
      .accept        (up_accept),
      .queue_clear   (up_clear),
      .push          (up_push),
      .push_data     (up_push_data),
      .discard       (up_discard),
      .commit        (up_commit),
      .queue_full    (up_full),
      .queue_count   (up_count),
      .merge_drops   (merge_drops),
      .frame_open    (frame_open),
      .drop_count    (drop_count),
      .idle_drop     (idle_drop)
  );

  tak_chain_queue #(
      .WIDTH  (32),
      .DEPTH  (UP_DEPTH),
      .ADDR_W (UP_ADDR_W),
      .COUNT_W(UP_COUNT_W)
  ) u_up_queue (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (up_clear),
      .push         (up_push),
      .push_data    (up_push_data),
      .discard      (up_discard),
      .commit       (up_commit),
      .full         (up_full),
      .count        (up_count),
      .visible_empty(up_visible_empty),
      .head_valid   (up_head_valid),
      .head_data    (up_head),
      .next_valid   (up_next_valid),
      .next_data    (up_next),
      .pop_one      (up_pop_one),
      .pop_two      (up_pop_two)
  );

  tak_chain_merge #(
      .LOCAL_COUNT_W(LOCAL_COUNT_W)
  ) u_merge (
      .clk             (clk),
      .rst_n           (rst_n),
      .dp_flush        (dp_flush),
      .run             (run),
      .run_start       (run_start),
      .active_up       (active_setting[`TAK_CH_UP]),
      .timeout         (timeout),
      .datapath_empty  (datapath_empty),
      .local_valid     (local_valid),
      .up_accept       (up_accept),
      .local_head_valid(local_head_valid),
      .local_head      (local_head),
      .local_next_valid(local_next_valid),
      .local_next_word (local_next[31:0]),
      .local_count     (local_count),
      .local_pop_one   (local_pop_one),
      .local_pop_two   (local_pop_two),
      .up_head_valid   (up_head_valid),
      .up_head         (up_head),
      .up_next_valid   (up_next_valid),
      .up_next         (up_next),
      .up_visible_empty(up_visible_empty),
      .up_pop_one      (up_pop_one),
      .up_pop_two      (up_pop_two),
      .up_idle         (up_idle),
      .merge_drops     (merge_drops),
      .out_room        (out_room),
      .out_drained     (out_drained),
      .out_push        (out_push),
      .out_push_two    (out_push_two),
      .out_word_0      (out_word_0),
      .out_word_1      (out_word_1),
      .at_merge        (at_merge),
      .flush_busy      (flush_busy),
      .lost            (lost),
      .joined          (joined),
      .event_open      (event_open),
      .event_up        (event_up),
      .event_tag       (event_tag),
      .local_done      (local_done),
      .up_done         (up_done),
      .end_push        (end_push),
      .close_push      (close_push),
      .timeout_fire    (timeout_fire),
      .lost_close      (lost_close),
      .up_missing      (up_missing),
      .up_cut          (up_cut),
      .up_end_taken    (up_end_taken)
  );

  tak_chain_out u_out (
      .clk           (clk),
      .rst_n         (rst_n),
      .push          (out_push),
      .push_two      (out_push_two),
      .word_0        (out_word_0),
      .word_1        (out_word_1),
      .room          (out_room),
      .empty         (out_empty),
      .drained       (out_drained),
      .m_mon_tdata   (m_mon_tdata),
      .m_mon_tlast   (m_mon_tlast),
      .m_mon_tvalid  (m_mon_tvalid),
      .m_mon_tready  (m_mon_tready),
      .m_mon_upstream(m_mon_upstream)
  );

  // Queue peaks for CHAIN_LEVEL
  reg [LOCAL_COUNT_W-1:0] local_peak_reg;
  reg [UP_COUNT_W-1:0] up_peak_reg;

  always @(posedge clk) begin
    if (!rst_n || level_clear) begin
      local_peak_reg <= {LOCAL_COUNT_W{1'b0}};
      up_peak_reg <= {UP_COUNT_W{1'b0}};
    end else begin
      if (local_count > local_peak_reg) begin
        local_peak_reg <= local_count;
      end
      if (up_count > up_peak_reg) begin
        up_peak_reg <= up_count;
      end
    end
  end

  assign local_peak = {{(16 - LOCAL_COUNT_W) {1'b0}}, local_peak_reg};
  assign up_peak = {{(16 - UP_COUNT_W) {1'b0}}, up_peak_reg};
  assign idle = !at_merge && (local_count == {LOCAL_COUNT_W{1'b0}}) && out_empty && !flush_busy;

endmodule
