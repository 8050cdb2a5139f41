// One bank of patterns: the bank stage of the fan-out tree, the groups and the bank's candidate
// queue. The queue holds the bank's lowest unread roads in two registers and refills from the
// lowest group candidate whenever its second entry is free, so the leaf encoders are only ever
// taken from inside the bank. tak_penc sees the registered head and takes it, and the take only
// moves the queue.
`include "tak_defs.vh"

module tak_bank_slice #(
    parameter BANK_PATTERNS  = 512,
    parameter GROUP_PATTERNS = 32,
    // Derived, never overridden
    parameter GROUPS         = BANK_PATTERNS / GROUP_PATTERNS,
    parameter ADDR_W         = $clog2(BANK_PATTERNS),
    parameter INDEX_W        = $clog2(GROUP_PATTERNS)
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      dp_flush_next,
    input  wire                      selftest_clear,
    // Tree input from the top stage
    input  wire [   `TAK_LAYERS-1:0] in_hit,
    input  wire                      in_init,
    input  wire                      in_wr,
    input  wire                      in_ctx,
    input  wire [        ADDR_W-1:0] in_addr,
    input  wire [`TAK_PATTERN_W-1:0] in_payload,
    input  wire                      in_rd_ctx,
    input  wire [               3:0] in_threshold,
    input  wire [   `TAK_LAYERS-1:0] in_required,
    input  wire [   `TAK_LAYERS-1:0] in_active,
    // Bank candidate to tak_penc
    input  wire                      leaf_load,
    input  wire                      head_take,
    output wire                      head_valid,
    output wire [        ADDR_W-1:0] head_index,
    output wire [ `TAK_BITMAP_W-1:0] head_bitmap
);

  // Copy of dp_flush, registered here from its next value. A self-test abort by run clears what
  // a flush clears.
  reg dp_flush_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      dp_flush_reg <= 1'b0;
    end else begin
      dp_flush_reg <= dp_flush_next;
    end
  end

  wire                            dp_flush = dp_flush_reg || selftest_clear;

  wire [         `TAK_LAYERS-1:0] stage_hit;
  wire                            stage_init;
  wire                            stage_wr;
  wire                            stage_ctx;
  wire [              ADDR_W-1:0] stage_addr;
  wire [      `TAK_PATTERN_W-1:0] stage_payload;
  wire                            stage_rd_ctx;
  wire [                     3:0] stage_threshold;
  wire [         `TAK_LAYERS-1:0] stage_required;
  wire [         `TAK_LAYERS-1:0] stage_active;

  wire [              GROUPS-1:0] group_valid;
  wire [      GROUPS*INDEX_W-1:0] group_index;
  wire [GROUPS*`TAK_BITMAP_W-1:0] group_bitmap;
  wire [       GROUPS*ADDR_W-1:0] group_address;
  wire [              GROUPS-1:0] group_take;

  reg                             load_reg;
  reg                             head_valid_reg;
  reg  [              ADDR_W-1:0] head_index_reg;
  reg  [       `TAK_BITMAP_W-1:0] head_bitmap_reg;
  reg                             tail_valid_reg;
  reg  [              ADDR_W-1:0] tail_index_reg;
  reg  [       `TAK_BITMAP_W-1:0] tail_bitmap_reg;

  // Bank stage of the tree
  tak_bank_stage #(
      .ADDR_W(ADDR_W)
  ) u_stage (
      .clk          (clk),
      .rst_n        (rst_n),
      .dp_flush     (dp_flush),
      .in_hit       (in_hit),
      .in_init      (in_init),
      .in_wr        (in_wr),
      .in_ctx       (in_ctx),
      .in_addr      (in_addr),
      .in_payload   (in_payload),
      .in_rd_ctx    (in_rd_ctx),
      .in_threshold (in_threshold),
      .in_required  (in_required),
      .in_active    (in_active),
      .out_hit      (stage_hit),
      .out_init     (stage_init),
      .out_wr       (stage_wr),
      .out_ctx      (stage_ctx),
      .out_addr     (stage_addr),
      .out_payload  (stage_payload),
      .out_rd_ctx   (stage_rd_ctx),
      .out_threshold(stage_threshold),
      .out_required (stage_required),
      .out_active   (stage_active)
  );

  // The leaf load is registered here, so that tak_penc drives one flop per bank and not every
  // leaf encoder of the array
  always @(posedge clk) begin
    if (!rst_n || dp_flush) begin
      load_reg <= 1'b0;
    end else begin
      load_reg <= leaf_load;
    end
  end

  // Groups
  genvar g;
  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_group
      wire group_wr;
      if (GROUPS > 1) begin : g_decode
        localparam [ADDR_W-INDEX_W-1:0] GROUP_ID = g;
        assign group_wr = stage_wr && (stage_addr[ADDR_W-1:INDEX_W] == GROUP_ID);
        assign group_address[g*ADDR_W+:ADDR_W] = {GROUP_ID, group_index[g*INDEX_W+:INDEX_W]};
      end else begin : g_single
        assign group_wr = stage_wr;
        assign group_address[g*ADDR_W+:ADDR_W] = group_index[g*INDEX_W+:INDEX_W];
      end

      tak_bank_group #(
          .WIDTH  (GROUP_PATTERNS),
          .INDEX_W(INDEX_W)
      ) u_group (
          .clk           (clk),
          .rst_n         (rst_n),
          .dp_flush_next (dp_flush_next),
          .selftest_clear(selftest_clear),
          .in_hit        (stage_hit),
          .in_init       (stage_init),
          .in_wr         (group_wr),
          .in_ctx        (stage_ctx),
          .in_addr       (stage_addr[INDEX_W-1:0]),
          .in_payload    (stage_payload),
          .in_rd_ctx     (stage_rd_ctx),
          .in_threshold  (stage_threshold),
          .in_required   (stage_required),
          .in_active     (stage_active),
          .leaf_load     (load_reg),
          .leaf_take     (group_take[g]),
          .cand_valid    (group_valid[g]),
          .cand_index    (group_index[g*INDEX_W+:INDEX_W]),
          .cand_bitmap   (group_bitmap[g*`TAK_BITMAP_W+:`TAK_BITMAP_W])
      );
    end
  endgenerate

  // Lowest group with a candidate
  wire [GROUPS-1:0] group_pick = group_valid & (~group_valid + {{(GROUPS - 1) {1'b0}}, 1'b1});
  reg [ADDR_W-1:0] pick_index;
  reg [`TAK_BITMAP_W-1:0] pick_bitmap;

  integer j;
  always @* begin
    pick_index  = {ADDR_W{1'b0}};
    pick_bitmap = {`TAK_BITMAP_W{1'b0}};
    for (j = 0; j < GROUPS; j = j + 1) begin
      if (group_pick[j]) begin
        pick_index  = pick_index | group_address[j*ADDR_W+:ADDR_W];
        pick_bitmap = pick_bitmap | group_bitmap[j*`TAK_BITMAP_W+:`TAK_BITMAP_W];
      end
    end
  end

  // The refill never looks at this cycle's take, which keeps the take out of the leaf loop.
  // With two entries a bank that holds one road still refills every cycle.
  wire refill = (|group_valid) && !tail_valid_reg;
  wire head_load = head_take || !head_valid_reg;

  assign group_take = {GROUPS{refill}} & group_pick;

  // Candidate queue
  always @(posedge clk) begin
    if (!rst_n || dp_flush) begin
      head_valid_reg <= 1'b0;
      tail_valid_reg <= 1'b0;
    end else begin
      if (head_load) begin
        head_valid_reg <= tail_valid_reg || refill;
      end
      tail_valid_reg <= !head_take && (tail_valid_reg || (refill && head_valid_reg));
    end
  end

  always @(posedge clk) begin
    if (head_load) begin
      head_index_reg  <= tail_valid_reg ? tail_index_reg : pick_index;
      head_bitmap_reg <= tail_valid_reg ? tail_bitmap_reg : pick_bitmap;
    end
    if (refill) begin
      tail_index_reg  <= pick_index;
      tail_bitmap_reg <= pick_bitmap;
    end
  end

  assign head_valid  = head_valid_reg;
  assign head_index  = head_index_reg;
  assign head_bitmap = head_bitmap_reg;

endmodule
