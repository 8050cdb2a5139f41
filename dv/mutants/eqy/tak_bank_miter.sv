// Miter of the bank and penc against a copy with a tree stage mutant
`include "tak_defs.vh"

module tak_bank_miter #(
    parameter BANK_PATTERNS = 2,
    parameter ADDR_W        = 1
) (
    input wire                             clk,
    input wire                             rst_n,
    input wire                             dp_flush_next,
    input wire                             sm_valid,
    input wire [          `TAK_KIND_W-1:0] sm_kind,
    input wire [          `TAK_LAYERS-1:0] sm_lane_valid,
    input wire [`TAK_LAYERS*`TAK_SL_W-1:0] sm_data,
    input wire                             pat_wr_en,
    input wire [          `TAK_ROAD_W-1:0] pat_wr_addr,
    input wire [       `TAK_PATTERN_W-1:0] pat_wr_data,
    input wire                             pe_ready
);

  // Both sides register the flush from dp_flush_next, and the environment follows the same copy
  reg  dp_flush_reg;
  always @(posedge clk) dp_flush_reg <= rst_n && dp_flush_next;
  wire dp_flush = dp_flush_reg;

  localparam PL = BANK_PATTERNS * `TAK_LAYERS;

  // Ports of the partition
  wire gold_bank_idle, gate_bank_idle;
  wire gold_penc_idle, gate_penc_idle;
  wire gold_pe_valid, gate_pe_valid;
  wire [`TAK_KIND_W-1:0] gold_pe_kind, gate_pe_kind;
  wire [`TAK_ROAD_ITEM_W-1:0] gold_pe_data, gate_pe_data;
  wire [1:0] gold_ctx_release, gate_ctx_release;
  wire gold_chk_valid, gate_chk_valid;
  wire [`TAK_ROAD_W-1:0] gold_chk_road, gate_chk_road;
  wire gold_chk_done, gate_chk_done;
  wire [1:0] gold_chk_release, gate_chk_release;

  // State
  wire [4095:0] gold_same, gate_same;
  wire [`TAK_LAYERS-1:0] gold_bank_hit, gate_bank_hit;
  wire gold_bank_init, gate_bank_init;
  wire [`TAK_LAYERS-1:0] gold_group_hit, gate_group_hit;
  wire gold_group_init, gate_group_init;
  wire bank_ctx, group_ctx, top_init, top_end, top_ctx;
  wire bank_end, bank_end_ctx, group_end, group_end_ctx, load_ctx;
  wire [1:0] ctx_done;
  wire rd_ctx, bank_rd_ctx, stage_rd_ctx, group_rd_ctx;
  wire [1:0] settle, state, fill;
  wire slice_load, leaf_valid, head_valid, tail_valid;
  wire [1:0] fifo_rd, fifo_wr;
  wire [PL-1:0] gold_match0, gate_match0, gold_match1, gate_match1;
  wire [BANK_PATTERNS-1:0] gold_kill0, gate_kill0, gold_kill1, gate_kill1;
  wire [BANK_PATTERNS-1:0] gold_fired, gate_fired;
  wire [ADDR_W-1:0] gold_leaf_index, gate_leaf_index;
  wire [`TAK_BITMAP_W-1:0] gold_leaf_bitmap, gate_leaf_bitmap;
  wire [BANK_PATTERNS-1:0] gold_leaf_onehot, gate_leaf_onehot;

  gold_side u_gold (
      .clk          (clk),
      .rst_n        (rst_n),
      .dp_flush_next(dp_flush_next),
      .sm_valid     (sm_valid),
      .sm_kind      (sm_kind),
      .sm_lane_valid(sm_lane_valid),
      .sm_data      (sm_data),
      .pat_wr_en    (pat_wr_en),
      .pat_wr_addr  (pat_wr_addr),
      .pat_wr_data  (pat_wr_data),
      .pe_ready     (pe_ready),
      .bank_idle    (gold_bank_idle),
      .penc_idle    (gold_penc_idle),
      .pe_valid     (gold_pe_valid),
      .pe_kind      (gold_pe_kind),
      .pe_data      (gold_pe_data),
      .ctx_release  (gold_ctx_release),
      .chk_valid    (gold_chk_valid),
      .chk_road     (gold_chk_road),
      .chk_done     (gold_chk_done),
      .chk_release  (gold_chk_release),
      .same         (gold_same),
      .bank_hit     (gold_bank_hit),
      .bank_init    (gold_bank_init),
      .bank_ctx     (bank_ctx),
      .group_hit    (gold_group_hit),
      .group_init   (gold_group_init),
      .group_ctx    (group_ctx),
      .top_init     (top_init),
      .top_end      (top_end),
      .top_ctx      (top_ctx),
      .bank_end     (bank_end),
      .bank_end_ctx (bank_end_ctx),
      .group_end    (group_end),
      .group_end_ctx(group_end_ctx),
      .load_ctx     (load_ctx),
      .ctx_done     (ctx_done),
      .rd_ctx       (rd_ctx),
      .bank_rd_ctx  (bank_rd_ctx),
      .stage_rd_ctx (stage_rd_ctx),
      .group_rd_ctx (group_rd_ctx),
      .settle       (settle),
      .state        (state),
      .fill         (fill),
      .slice_load   (slice_load),
      .leaf_valid   (leaf_valid),
      .head_valid   (head_valid),
      .tail_valid   (tail_valid),
      .fifo_rd      (fifo_rd),
      .fifo_wr      (fifo_wr),
      .match0       (gold_match0),
      .match1       (gold_match1),
      .kill0        (gold_kill0),
      .kill1        (gold_kill1),
      .fired        (gold_fired),
      .leaf_index   (gold_leaf_index),
      .leaf_bitmap  (gold_leaf_bitmap),
      .leaf_onehot  (gold_leaf_onehot)
  );

  // Control of the mutant is read through its share of the state vector
  gate_side u_gate (
      .clk          (clk),
      .rst_n        (rst_n),
      .dp_flush_next(dp_flush_next),
      .sm_valid     (sm_valid),
      .sm_kind      (sm_kind),
      .sm_lane_valid(sm_lane_valid),
      .sm_data      (sm_data),
      .pat_wr_en    (pat_wr_en),
      .pat_wr_addr  (pat_wr_addr),
      .pat_wr_data  (pat_wr_data),
      .pe_ready     (pe_ready),
      .bank_idle    (gate_bank_idle),
      .penc_idle    (gate_penc_idle),
      .pe_valid     (gate_pe_valid),
      .pe_kind      (gate_pe_kind),
      .pe_data      (gate_pe_data),
      .ctx_release  (gate_ctx_release),
      .chk_valid    (gate_chk_valid),
      .chk_road     (gate_chk_road),
      .chk_done     (gate_chk_done),
      .chk_release  (gate_chk_release),
      .same         (gate_same),
      .bank_hit     (gate_bank_hit),
      .bank_init    (gate_bank_init),
      .bank_ctx     (),
      .group_hit    (gate_group_hit),
      .group_init   (gate_group_init),
      .group_ctx    (),
      .top_init     (),
      .top_end      (),
      .top_ctx      (),
      .bank_end     (),
      .bank_end_ctx (),
      .group_end    (),
      .group_end_ctx(),
      .load_ctx     (),
      .ctx_done     (),
      .rd_ctx       (),
      .bank_rd_ctx  (),
      .stage_rd_ctx (),
      .group_rd_ctx (),
      .settle       (),
      .state        (),
      .fill         (),
      .slice_load   (),
      .leaf_valid   (),
      .head_valid   (),
      .tail_valid   (),
      .fifo_rd      (),
      .fifo_wr      (),
      .match0       (gate_match0),
      .match1       (gate_match1),
      .kill0        (gate_kill0),
      .kill1        (gate_kill1),
      .fired        (gate_fired),
      .leaf_index   (gate_leaf_index),
      .leaf_bitmap  (gate_leaf_bitmap),
      .leaf_onehot  (gate_leaf_onehot)
  );

  wire running = rst_n && !dp_flush;
  wire sm_hdr = sm_valid && (sm_kind == `TAK_K_HDR);
  wire sm_trl = sm_valid && (sm_kind == `TAK_K_TRL);

  // Events restart with a header after the port reset and after a flush
  reg  first_reg = 1'b1;
  reg  open_reg = 1'b0;
  always @(posedge clk) begin
    first_reg <= 1'b0;
    if (!running) begin
      open_reg <= 1'b0;
    end else if (sm_hdr) begin
      open_reg <= 1'b1;
    end
  end

  always @* begin
    if (first_reg) begin
      assume (!rst_n);
    end
    if (running && sm_trl) begin
      assume (open_reg);
    end
  end

  // Cycles since the last reset or flush, up to 2, and the contexts whose match and kill flops
  // an init has cleared since then. Both copies power up in the same state, so every context
  // starts clean.
  reg [1:0] age_reg = 2'd2;
  reg [1:0] clean_reg = 2'b11;
  reg fired_ok_reg = 1'b1;
  always @(posedge clk) begin
    if (!running) begin
      age_reg <= 2'd0;
    end else if (age_reg != 2'd2) begin
      age_reg <= age_reg + 2'd1;
    end
    if (!running) begin
      clean_reg <= 2'b00;
    end else if (gold_group_init) begin
      clean_reg[group_ctx] <= 1'b1;
    end
    fired_ok_reg <= clean_reg[group_rd_ctx];
  end

  // An init on its way to the patterns
  wire [1:0] init_top = {2{top_init}} & {top_ctx, !top_ctx};
  wire [1:0] init_bank = {2{gold_bank_init}} & {bank_ctx, !bank_ctx};
  wire [1:0] init_group = {2{gold_group_init}} & {group_ctx, !group_ctx};

  always @* begin
    // Same power-up state
    if (first_reg) begin
      assume (gold_same == gate_same);
      assume (gold_bank_hit == gate_bank_hit && gold_bank_init == gate_bank_init);
      assume (gold_group_hit == gate_group_hit && gold_group_init == gate_group_init);
      assume (gold_match0 == gate_match0 && gold_match1 == gate_match1);
      assume (gold_kill0 == gate_kill0 && gold_kill1 == gate_kill1 && gold_fired == gate_fired);
      assume (gold_leaf_index == gate_leaf_index && gold_leaf_bitmap == gate_leaf_bitmap &&
              gold_leaf_onehot == gate_leaf_onehot);
    end

    // Every lemma holds from the end of the first reset cycle on
    if (!first_reg) begin
      // Ports
      assert (gold_bank_idle == gate_bank_idle);
      assert (gold_penc_idle == gate_penc_idle);
      assert (gold_pe_valid == gate_pe_valid);
      assert (gold_pe_kind == gate_pe_kind);
      assert (gold_pe_data == gate_pe_data);
      assert (gold_ctx_release == gate_ctx_release);
      assert (gold_chk_valid == gate_chk_valid);
      assert (gold_chk_road == gate_chk_road);
      assert (gold_chk_done == gate_chk_done);
      assert (gold_chk_release == gate_chk_release);

      // Shared state and the tree stages
      assert (gold_same == gate_same);
      if (age_reg == 2'd0) begin
        assert (gold_bank_hit == 8'd0 && !gold_bank_init && gold_group_hit == 8'd0 && !gold_group_init);
      end
      if (age_reg == 2'd1) begin
        assert (gold_group_hit == 8'd0 && !gold_group_init);
      end
      if (age_reg != 2'd0) begin
        assert (gold_bank_hit == gate_bank_hit && gold_bank_init == gate_bank_init);
      end
      if (age_reg == 2'd2) begin
        assert (gold_group_hit == gate_group_hit && gold_group_init == gate_group_init);
      end
      assert (age_reg != 2'd3);

      // Clean contexts
      if (clean_reg != 2'b00) begin
        assert (age_reg == 2'd2);
      end
      if (clean_reg[0]) begin
        assert (gold_match0 == gate_match0 && gold_kill0 == gate_kill0);
      end
      if (clean_reg[1]) begin
        assert (gold_match1 == gate_match1 && gold_kill1 == gate_kill1);
      end
      if (fired_ok_reg) begin
        assert (gold_fired == gate_fired);
      end
      if (leaf_valid) begin
        assert (gold_leaf_index == gate_leaf_index && gold_leaf_bitmap == gate_leaf_bitmap &&
                gold_leaf_onehot == gate_leaf_onehot);
      end

      // A context with an end marker or done has been cleared, or its header's init is ahead
      if (running && open_reg) begin
        assert (clean_reg[load_ctx] || init_top[load_ctx] || init_bank[load_ctx] || init_group[load_ctx]);
      end
      if (top_end) begin
        assert (clean_reg[top_ctx] || init_bank[top_ctx] || init_group[top_ctx]);
      end
      if (bank_end) begin
        assert (clean_reg[bank_end_ctx] || init_group[bank_end_ctx]);
      end
      if (group_end) begin
        assert (clean_reg[group_end_ctx]);
      end
      assert ((ctx_done & ~clean_reg) == 2'b00);

      // Readout sequence, PE FIFO, candidate queue and leaf
      assert (fifo_rd != 2'd3 && fifo_wr != 2'd3);
      if (state != 2'd0) begin
        assert (ctx_done[rd_ctx]);
      end
      if (state == 2'd2 || state == 2'd3) begin
        assert (bank_rd_ctx == rd_ctx && stage_rd_ctx == rd_ctx && group_rd_ctx == rd_ctx);
        assert (fired_ok_reg);
      end
      assert (fill == 2'd0 || (state == 2'd3 && fill == 2'd1) || (state == 2'd2 && fill == 2'd2));
      if (state == 2'd0 || state == 2'd1) begin
        assert (!slice_load && !leaf_valid && !head_valid && !tail_valid);
      end
      if (state == 2'd3 && fill == 2'd0) begin
        assert (slice_load && !leaf_valid && !head_valid && !tail_valid);
      end
      if (state == 2'd3 && fill == 2'd1) begin
        assert (!slice_load && !head_valid && !tail_valid);
      end
      if (state == 2'd2) begin
        assert (!slice_load);
        if (tail_valid) begin
          assert (head_valid);
        end
        if (leaf_valid) begin
          assert (head_valid);
        end
      end
    end
  end

endmodule
