`include "tak_defs.vh"

// Upstream write side. Every word accepted on s_chain is checked here, a road word with
// bitmap-follows is written at once but committed only with its bitmap word, and a broken
// packet is discarded again. The queue then holds whole items only, each packed into 32 bits
// with flags for the form faults seen since the item before, a frame cut and the state of an
// end word.
module tak_chain_up #(
    parameter COUNT_W = $clog2(`TAK_CHAIN_UP_DEPTH) + 1
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               dp_flush,
    input  wire               flushing,
    input  wire               up_idle,
    // Upstream port
    input  wire [       31:0] s_chain_tdata,
    input  wire               s_chain_tlast,
    input  wire               s_chain_tvalid,
    output wire               s_chain_tready,
    output wire               accept,
    // Upstream queue
    output wire               queue_clear,
    output wire               push,
    output wire [       31:0] push_data,
    output wire               discard,
    output wire               commit,
    input  wire               queue_full,
    input  wire [COUNT_W-1:0] queue_count,
    // Counts from the merge and to tak_csr
    input  wire [        1:0] merge_drops,
    output wire               frame_open,
    output wire [        1:0] drop_count,
    output wire               idle_drop
);

  // Entries are packed into 32 bits so that the queue takes half the macros. A packet word
  // always has bit 31 clear and even parity, so a road entry carries its flags there and the
  // merge makes the parity again. An end entry keeps its flags in the chain fault bits, which the
  // merge never reads from an upstream end word.
  //
  //   road    [31] form  [30] 0  [29] cut  [28:0] word
  //   bitmap  [31] 0     [30] 1  [29] 0    [28:0] word
  //   end     [31] form  [30] 1  [29] 1    [25] mismatch  [24] good  [23:0] word
  localparam E_FORM = 31;
  localparam E_KIND = 30;
  localparam E_CUT_END = 29;
  localparam E_MISMATCH = 25;
  localparam E_GOOD = 24;

  localparam PENDING_W = COUNT_W + 2;

  reg open_reg;
  reg tail_reg;
  reg hold_reg;
  reg [`TAK_TAG_W-1:0] hold_tag_reg;
  reg frame_reg;
  reg [`TAK_TAG_W-1:0] frame_tag_reg;
  reg form_reg;
  reg [2:0] new_drops_reg;
  reg [PENDING_W-1:0] pending_drops_reg;
  reg [1:0] drop_count_reg;
  reg idle_drop_reg;

  // A word is never taken in the flush cycle itself, so it cannot fall between the queue clear
  // and the frame tail
  assign s_chain_tready = rst_n && !flushing && !dp_flush && !queue_full;
  assign accept = s_chain_tvalid && s_chain_tready;
  assign queue_clear = dp_flush || up_idle;

  // Word classes
  wire [1:0] kind = s_chain_tdata[`TAK_MON_TYPE];
  wire good = !(^s_chain_tdata) && (kind != 2'd3);
  wire [`TAK_TAG_W-1:0] word_tag = s_chain_tdata[`TAK_MR_TAG];
  wire [`TAK_TAG_W-1:0] end_tag = s_chain_tdata[`TAK_ME_TAG];
  wire follows = s_chain_tdata[`TAK_MR_BITMAP_FOLLOWS];

  wire idle_word = accept && up_idle;
  wire lost_word = accept && !up_idle && tail_reg;
  wire checked = accept && !up_idle && !tail_reg;

  wire end_word = checked && s_chain_tlast;
  wire end_good = good && (kind == `TAK_MON_T_END);
  wire end_mismatch = end_good && frame_reg && (end_tag != frame_tag_reg);
  wire pair_word = checked && !s_chain_tlast && hold_reg && good && (kind == `TAK_MON_T_BITMAP) &&
      (word_tag == hold_tag_reg);
  wire road_word = checked && !s_chain_tlast && !hold_reg && good && (kind == `TAK_MON_T_ROAD);
  wire form_word = checked && !s_chain_tlast && !pair_word && !road_word;
  wire cut = frame_reg && (word_tag != frame_tag_reg);

  // Queue writes
  reg [31:0] entry;
  always @(*) begin
    entry = s_chain_tdata;
    if (end_word) begin
      entry[E_FORM] = form_reg || hold_reg || !end_good;
      entry[E_KIND] = 1'b1;
      entry[E_CUT_END] = 1'b1;
      entry[E_MISMATCH] = end_mismatch;
      entry[E_GOOD] = end_good;
    end else if (road_word) begin
      entry[E_FORM] = form_reg;
      entry[E_CUT_END] = cut;
    end else begin
      entry[E_CUT_END] = 1'b0;
    end
  end

  assign push = end_word || pair_word || road_word;
  assign push_data = entry;
  assign discard = hold_reg && (end_word || form_word);
  assign commit = end_word || pair_word || (road_word && !follows);

  // Frame and packet state
  always @(posedge clk) begin
    if (!rst_n || queue_clear) begin
      hold_reg  <= 1'b0;
      frame_reg <= 1'b0;
      form_reg  <= 1'b0;
    end else if (end_word) begin
      hold_reg  <= 1'b0;
      frame_reg <= 1'b0;
      form_reg  <= 1'b0;
    end else if (pair_word) begin
      hold_reg  <= 1'b0;
      frame_reg <= 1'b1;
      form_reg  <= 1'b0;
    end else if (road_word) begin
      hold_reg  <= follows;
      frame_reg <= frame_reg || !follows;
      form_reg  <= form_reg && follows;
    end else if (form_word) begin
      hold_reg <= 1'b0;
      form_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (road_word) begin
      hold_tag_reg <= word_tag;
    end
    if ((road_word && !follows) || pair_word) begin
      frame_tag_reg <= pair_word ? hold_tag_reg : word_tag;
    end
  end

  // Write-side frame bit and the tail of a frame cut by a flush
  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg <= 1'b0;
      tail_reg <= 1'b0;
    end else begin
      if (accept) begin
        open_reg <= !s_chain_tlast;
      end
      if (dp_flush) begin
        tail_reg <= open_reg;
      end else if (accept && s_chain_tlast) begin
        tail_reg <= 1'b0;
      end
    end
  end

  // Dropped words, at most three reported per cycle. An idle clear can drop a whole queue at
  // once, so the rest waits in pending_drops_reg. The drops of this cycle are registered first
  // to keep the merge decision off the adder.
  wire [1:0] write_drops = {1'b0, lost_word} + {1'b0, form_word} + {1'b0, discard};
  wire [PENDING_W-1:0] cleared = (up_idle && !dp_flush) ?
      {{(PENDING_W - COUNT_W) {1'b0}}, queue_count} : {PENDING_W{1'b0}};
  wire [PENDING_W-1:0] drops_total = pending_drops_reg + cleared +
      {{(PENDING_W - 3) {1'b0}}, new_drops_reg};
  wire [1:0] drops_now = (drops_total > 3) ? 2'd3 : drops_total[1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      new_drops_reg <= 3'd0;
      pending_drops_reg <= {PENDING_W{1'b0}};
      drop_count_reg <= 2'd0;
      idle_drop_reg <= 1'b0;
    end else begin
      new_drops_reg <= {1'b0, write_drops} + {1'b0, merge_drops};
      pending_drops_reg <= drops_total - {{(PENDING_W - 2) {1'b0}}, drops_now};
      drop_count_reg <= drops_now;
      idle_drop_reg <= idle_word;
    end
  end

  assign frame_open = open_reg;
  assign drop_count = drop_count_reg;
  assign idle_drop  = idle_drop_reg;

endmodule
