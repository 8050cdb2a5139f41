// Output side of comb. The CH side sends each road's packed hits, eight per
// beat, and the CC side sends headers, trailers and each road's combinations,
// two per beat from an odometer that counts by two. A road's first CC beat waits
// until its last CH beat has been accepted, so the two streams stay paired.
`include "tak_defs.vh"

module tak_comb_emit (
    input  wire                                 clk,
    input  wire                                 rst_n,
    input  wire                                 clear,
    // CH queue
    input  wire                                 chq_valid,
    output wire                                 chq_pop,
    input  wire [          `TAK_COMB_CHQ_W-1:0] chq_entry,
    // CC queue
    input  wire                                 ccq_valid,
    output wire                                 ccq_pop,
    input  wire [          `TAK_COMB_CCQ_W-1:0] ccq_entry,
    // header and trailer queue
    input  wire                                 frame_valid,
    output wire                                 frame_pop,
    input  wire [              `TAK_INFO_W-1:0] frame_data,
    // CH stream
    output wire                                 ch_valid,
    input  wire                                 ch_ready,
    output wire                                 ch_first,
    output wire                                 ch_last,
    output wire [           `TAK_CH_ROAD_W-1:0] ch_road,
    output wire [              `TAK_LAYERS-1:0] ch_hit_valid,
    output wire [`TAK_LAYERS*`TAK_CH_HIT_W-1:0] ch_hit,
    // CC stream
    output wire                                 cc_valid,
    input  wire                                 cc_ready,
    output wire [              `TAK_KIND_W-1:0] cc_kind,
    output wire [           `TAK_CC_DATA_W-1:0] cc_data,
    output wire [                          1:0] page_release,
    output wire                                 idle
);

  localparam LAYERS = `TAK_LAYERS;
  localparam BEAT = 8;
  localparam POS_W = `TAK_ROAD_HPOS_W;
  localparam FIELD_W = `TAK_CC_LAYER_W;
  localparam COMB_W = `TAK_CC_COMB_W;
  localparam DONE_W = 4;

  // CH queue entry fields
  localparam CQ_ROAD_LSB = 0;
  localparam CQ_SECTOR_LSB = 12;
  localparam CQ_LAYERS_LSB = 20;
  localparam CQ_MAJORITY = 28;
  localparam CQ_MISSING_LSB = 29;
  localparam CQ_ROAD_HITS = 32;
  localparam CQ_COMBS_LSB = 33;
  localparam CQ_CAP_LSB = 42;
  localparam CQ_NHITS_LSB = 51;
  localparam CQ_HITS_LSB = 56;

  // CC queue entry fields
  localparam KQ_ROAD_HITS = 0;
  localparam KQ_COMBS_LSB = 1;
  localparam KQ_CAP_LSB = 10;
  localparam KQ_KEEP_LSB = 19;
  localparam KQ_BASE_LSB = 51;
  localparam KQ_HIDX_LSB = 83;
  localparam KQ_KIND_LSB = 211;

  // ---------------------------------------------------------------------
  // CH side

  reg                             ch_valid_reg;
  reg                             ch_first_reg;
  reg                             ch_last_reg;
  reg  [      `TAK_CH_ROAD_W-1:0] ch_road_reg;
  reg  [              LAYERS-1:0] ch_hit_valid_reg;
  reg  [LAYERS*`TAK_CH_HIT_W-1:0] ch_hit_reg;
  reg                             ch_beat_reg;

  wire                            ch_load = !ch_valid_reg || ch_ready;
  wire [                     4:0] ch_nhits = chq_entry[CQ_NHITS_LSB+:5];
  wire                            ch_beat_last = ch_beat_reg || (ch_nhits <= BEAT);
  wire                            ch_send = ch_load && chq_valid;
  assign chq_pop = ch_send && ch_beat_last;

  wire [8:0] ch_combs = chq_entry[CQ_COMBS_LSB+:9];
  wire [8:0] ch_cap = chq_entry[CQ_CAP_LSB+:9];
  reg [`TAK_CH_ROAD_W-1:0] ch_road_next;
  always @(*) begin
    ch_road_next                    = {`TAK_CH_ROAD_W{1'b0}};
    ch_road_next[`TAK_CR_ROAD]      = chq_entry[CQ_ROAD_LSB+:`TAK_ROAD_W];
    ch_road_next[`TAK_CR_SECTOR]    = chq_entry[CQ_SECTOR_LSB+:`TAK_SECTOR_W];
    ch_road_next[`TAK_CR_LAYERS]    = chq_entry[CQ_LAYERS_LSB+:`TAK_BITMAP_W];
    ch_road_next[`TAK_CR_MAJORITY]  = chq_entry[CQ_MAJORITY];
    ch_road_next[`TAK_CR_MISSING]   = chq_entry[CQ_MISSING_LSB+:`TAK_LAYER_W];
    ch_road_next[`TAK_CR_ROAD_HITS] = chq_entry[CQ_ROAD_HITS];
    ch_road_next[`TAK_CR_COMB_CAP]  = (ch_combs > ch_cap);
    ch_road_next[`TAK_CR_NHITS]     = ch_nhits;
  end

  reg [LAYERS-1:0] ch_hit_valid_next;
  integer k;
  always @(*) begin
    for (k = 0; k < BEAT; k = k + 1) begin
      ch_hit_valid_next[k] = ({1'b0, ch_beat_reg, k[2:0]} < ch_nhits);
    end
  end
  wire [BEAT*`TAK_CH_HIT_W-1:0] ch_hit_next = ch_beat_reg ? chq_entry[CQ_HITS_LSB+BEAT*`TAK_CH_HIT_W+:BEAT*`TAK_CH_HIT_W] :
      chq_entry[CQ_HITS_LSB+:BEAT*`TAK_CH_HIT_W];

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      ch_valid_reg <= 1'b0;
      ch_beat_reg  <= 1'b0;
    end else if (ch_load) begin
      ch_valid_reg <= chq_valid;
      if (ch_send) begin
        ch_beat_reg <= !ch_beat_last;
      end
    end
  end

  always @(posedge clk) begin
    if (ch_send) begin
      ch_first_reg     <= !ch_beat_reg;
      ch_last_reg      <= ch_beat_last;
      ch_road_reg      <= ch_road_next;
      ch_hit_valid_reg <= ch_hit_valid_next;
      ch_hit_reg       <= ch_hit_next;
    end
  end

  assign ch_valid     = ch_valid_reg;
  assign ch_first     = ch_first_reg;
  assign ch_last      = ch_last_reg;
  assign ch_road      = ch_road_reg;
  assign ch_hit_valid = ch_hit_valid_reg;
  assign ch_hit       = ch_hit_reg;

  wire ch_road_done = ch_valid_reg && ch_ready && ch_last_reg;

  // ---------------------------------------------------------------------
  // CC side

  reg cc_valid_reg;
  reg [`TAK_KIND_W-1:0] cc_kind_reg;
  reg [`TAK_CC_DATA_W-1:0] cc_data_reg;
  reg [2:0] digit_reg[0:LAYERS-1];
  reg [8:0] remaining_reg;
  reg started_reg;
  reg [DONE_W-1:0] ch_done_reg;
  reg [15:0] combs_acc_reg;
  reg road_hits_acc_reg;
  reg comb_cap_acc_reg;
  reg page_reg;
  reg [1:0] page_release_reg;

  wire cc_load = !cc_valid_reg || cc_ready;
  wire [`TAK_KIND_W-1:0] head_kind = ccq_entry[KQ_KIND_LSB+:`TAK_KIND_W];
  wire head_road = (head_kind == `TAK_K_DATA);
  wire [8:0] head_combs = ccq_entry[KQ_COMBS_LSB+:9];
  wire [8:0] head_cap = ccq_entry[KQ_CAP_LSB+:9];
  wire [8:0] road_combs = (head_combs > head_cap) ? head_cap : head_combs;
  wire road_start = !started_reg && (ch_done_reg != {DONE_W{1'b0}});
  wire road_ok = started_reg || road_start;

  wire cc_send = cc_load && ccq_valid && (head_road ? road_ok : frame_valid);
  wire send_road = cc_send && head_road;
  wire send_frame = cc_send && !head_road;
  wire send_start = send_road && !started_reg;

  // Odometer, lowest layer slowest
  reg [2:0] digit_now[0:LAYERS-1];
  reg [2:0] digit_one[0:LAYERS-1];
  reg [2:0] digit_two[0:LAYERS-1];
  reg carry_one;
  reg carry_two;
  reg [3:0] keep_of[0:LAYERS-1];
  integer l;
  always @(*) begin
    carry_one = 1'b1;
    carry_two = 1'b1;
    for (l = 0; l < LAYERS; l = l + 1) begin
      keep_of[l]   = ccq_entry[KQ_KEEP_LSB+4*l+:4];
      digit_now[l] = started_reg ? digit_reg[l] : 3'd0;
    end
    for (l = LAYERS - 1; l >= 0; l = l - 1) begin
      digit_one[l] = digit_now[l];
      if (carry_one && (keep_of[l] != 4'd0)) begin
        if ({1'b0, digit_now[l]} + 4'd1 == keep_of[l]) begin
          digit_one[l] = 3'd0;
        end else begin
          digit_one[l] = digit_now[l] + 3'd1;
          carry_one    = 1'b0;
        end
      end
    end
    for (l = LAYERS - 1; l >= 0; l = l - 1) begin
      digit_two[l] = digit_one[l];
      if (carry_two && (keep_of[l] != 4'd0)) begin
        if ({1'b0, digit_one[l]} + 4'd1 == keep_of[l]) begin
          digit_two[l] = 3'd0;
        end else begin
          digit_two[l] = digit_one[l] + 3'd1;
          carry_two    = 1'b0;
        end
      end
    end
  end

  // Layer fields of the two combinations
  reg [COMB_W-1:0] comb0;
  reg [COMB_W-1:0] comb1;
  reg [ POS_W-1:0] pos0;
  reg [ POS_W-1:0] pos1;
  always @(*) begin
    for (l = 0; l < LAYERS; l = l + 1) begin
      pos0 = ccq_entry[KQ_BASE_LSB+POS_W*l+:POS_W] + {1'b0, digit_now[l]};
      pos1 = ccq_entry[KQ_BASE_LSB+POS_W*l+:POS_W] + {1'b0, digit_one[l]};
      if (keep_of[l] != 4'd0) begin
        comb0[FIELD_W*l+:FIELD_W] = {
          ccq_entry[KQ_HIDX_LSB+`TAK_HIDX_W*pos0+:`TAK_HIDX_W], pos0, 1'b1
        };
        comb1[FIELD_W*l+:FIELD_W] = {
          ccq_entry[KQ_HIDX_LSB+`TAK_HIDX_W*pos1+:`TAK_HIDX_W], pos1, 1'b1
        };
      end else begin
        comb0[FIELD_W*l+:FIELD_W] = {FIELD_W{1'b0}};
        comb1[FIELD_W*l+:FIELD_W] = {FIELD_W{1'b0}};
      end
    end
  end

  wire [8:0] remaining_now = started_reg ? remaining_reg : road_combs;
  wire two = (remaining_now >= 9'd2);
  wire road_last = (remaining_now <= 9'd2);
  assign ccq_pop   = send_frame || (send_road && road_last);
  assign frame_pop = send_frame;

  // Trailer with this unit's counts and flags
  reg [`TAK_INFO_W-1:0] trailer;
  always @(*) begin
    trailer = frame_data;
    trailer[`TAK_T_COMBS] = combs_acc_reg;
    trailer[`TAK_F_ROAD_HITS] = frame_data[`TAK_F_ROAD_HITS] || road_hits_acc_reg;
    trailer[`TAK_F_COMB_CAP] = frame_data[`TAK_F_COMB_CAP] || comb_cap_acc_reg;
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      cc_valid_reg <= 1'b0;
      started_reg  <= 1'b0;
    end else begin
      if (cc_load) begin
        cc_valid_reg <= cc_send;
      end
      if (send_road) begin
        started_reg <= !road_last;
      end
    end
  end

  always @(posedge clk) begin
    if (send_road) begin
      remaining_reg <= remaining_now - 9'd2;
      for (l = 0; l < LAYERS; l = l + 1) begin
        digit_reg[l] <= digit_two[l];
      end
    end
    if (cc_send) begin
      cc_kind_reg <= head_kind;
      if (head_road) begin
        cc_data_reg <= {two ? comb1 : {COMB_W{1'b0}}, comb0, road_last, two, 1'b1};
      end else if (head_kind == `TAK_K_TRL) begin
        cc_data_reg <= {{(`TAK_CC_DATA_W - `TAK_INFO_W) {1'b0}}, trailer};
      end else begin
        cc_data_reg <= {{(`TAK_CC_DATA_W - `TAK_INFO_W) {1'b0}}, frame_data};
      end
    end
  end

  // Roads whose hits have gone out and whose combinations have not started
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      ch_done_reg <= {DONE_W{1'b0}};
    end else begin
      ch_done_reg <= ch_done_reg + {{(DONE_W - 1) {1'b0}}, ch_road_done} -
          {{(DONE_W - 1) {1'b0}}, send_start};
    end
  end

  // Event counts, cleared when the trailer goes out
  wire send_trailer = send_frame && (head_kind == `TAK_K_TRL);
  wire [16:0] combs_sum = {1'b0, combs_acc_reg} + {8'd0, road_combs};
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      combs_acc_reg     <= 16'd0;
      road_hits_acc_reg <= 1'b0;
      comb_cap_acc_reg  <= 1'b0;
    end else if (send_trailer) begin
      combs_acc_reg     <= 16'd0;
      road_hits_acc_reg <= 1'b0;
      comb_cap_acc_reg  <= 1'b0;
    end else if (send_start) begin
      combs_acc_reg     <= combs_sum[16] ? 16'hFFFF : combs_sum[15:0];
      road_hits_acc_reg <= road_hits_acc_reg || ccq_entry[KQ_ROAD_HITS];
      comb_cap_acc_reg  <= comb_cap_acc_reg || (head_combs > head_cap);
    end
  end

  // Page release when the trailer is accepted downstream
  wire trailer_taken = cc_valid_reg && cc_ready && (cc_kind_reg == `TAK_K_TRL);
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      page_reg         <= 1'b0;
      page_release_reg <= 2'b00;
    end else begin
      if (send_frame && (head_kind == `TAK_K_HDR)) begin
        page_reg <= frame_data[`TAK_D_CTX];
      end
      page_release_reg <= {trailer_taken && page_reg, trailer_taken && !page_reg};
    end
  end

  assign cc_valid     = cc_valid_reg;
  assign cc_kind      = cc_kind_reg;
  assign cc_data      = cc_data_reg;
  assign page_release = page_release_reg;

  assign idle         = !ch_valid_reg && !cc_valid_reg && (page_release_reg == 2'b00);

endmodule
