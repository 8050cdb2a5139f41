// Product front end of the fitter
//
// Each road's hits arrive on CH, eight per beat, and the road's sector constants are read
// from the constant store as one 1,536-bit word. Each hit place of a beat has its own unit
// (tak_fit_prod_hit), which takes the layer's column of eight constants into eight 18x16
// multipliers, so the 64 products of a beat are formed in one cycle and written, exact, into
// one half of a double-buffered product store of 16 hits. The back end reads any hit's
// products for two combinations per cycle from the other half. A buffer is handed over with
// the road's context when its last beat is written and is given back after the road's last
// combination beat has been taken.
`include "tak_defs.vh"

module tak_fit_prod #(
    parameter SLOTS = `TAK_ROAD_HITS
) (
    input  wire                                                           clk,
    input  wire                                                           rst_n,
    input  wire                                                           dp_flush_next,
    output wire                                                           idle,
    // road hits
    input  wire                                                           ch_valid,
    output wire                                                           ch_ready,
    input  wire                                                           ch_first,
    input  wire                                                           ch_last,
    input  wire [                                     `TAK_CH_ROAD_W-1:0] ch_road,
    input  wire [                                        `TAK_LAYERS-1:0] ch_hit_valid,
    input  wire [                          `TAK_LAYERS*`TAK_CH_HIT_W-1:0] ch_hit,
    // constant store write
    input  wire                                                           cst_wr_en,
    input  wire [                                      `TAK_SECTOR_W-1:0] cst_wr_addr,
    input  wire [                                                    4:0] cst_wr_word,
    input  wire [                                                   63:0] cst_wr_data,
    // buffer hand-over to the back end
    output wire                                                           road_ready,
    output wire                                                           read_buffer,
    input  wire                                                           road_done,
    // product read, slot s layer l select {position[3:0], present} at [(8s+l)*5 +: 5]
    input  wire                                                           rd_buffer_s1,
    input  wire [                                    2*`TAK_LAYERS*5-1:0] rd_select_s1,
    output wire [2*`TAK_LAYERS*`TAK_ROWS*(`TAK_CONST_W+`TAK_COORD_W)-1:0] prod_s2,
    // road context of the read beat
    output wire [                                        `TAK_ROAD_W-1:0] road_s2,
    output wire [                                      `TAK_SECTOR_W-1:0] sector_s2,
    output wire                                                           majority_s2,
    output wire [                                       `TAK_LAYER_W-1:0] missing_s2,
    output wire                                                           road_hits_s2,
    output wire                                                           comb_cap_s2,
    output wire [                           `TAK_RES_ROWS*`TAK_EXP_W-1:0] res_shift_s2,
    output wire [                           `TAK_RES_ROWS*`TAK_EXP_W-1:0] chi_shift_s2,
    output wire [                         `TAK_PARAMS*(`TAK_EXP_W+1)-1:0] param_shift_s2,
    output wire [                             `TAK_ROWS*`TAK_CONST_W-1:0] offset_s2,
    output wire [                             `TAK_ROWS*`TAK_CONST_W-1:0] column_s2,
    output wire [                                         `TAK_REC_W-1:0] recip_s2,
    output wire [                                     `TAK_REC_EXP_W-1:0] recip_shift_s2
);

  localparam LAYERS = `TAK_LAYERS;
  localparam ROWS = `TAK_ROWS;
  localparam CW = `TAK_CONST_W;
  localparam XW = `TAK_COORD_W;
  localparam PW = CW + XW;  // exact product, 34
  localparam ENTRY_W = ROWS * PW;  // products of one hit
  localparam SLOT_W = $clog2(SLOTS);
  localparam HIT_W = `TAK_CH_HIT_W;
  localparam EW = `TAK_EXP_W;
  localparam SH_W = EW + 1;
  localparam RES = `TAK_RES_ROWS;
  localparam PARAMS = `TAK_PARAMS;
  localparam WORDS = `TAK_CSET_WORDS;
  localparam [EW-1:0] RES_FRAC = `TAK_RES_FRAC;
  localparam [EW-1:0] REST_FRAC = `TAK_REST_FRAC;

  // Road fields kept from CH, in the front-end stages
  localparam ROAD_F_SECTOR = `TAK_ROAD_W;
  localparam ROAD_F_MAJORITY = ROAD_F_SECTOR + `TAK_SECTOR_W;
  localparam ROAD_F_MISSING = ROAD_F_MAJORITY + 1;
  localparam ROAD_F_HITS = ROAD_F_MISSING + `TAK_LAYER_W;
  localparam ROAD_F_CAP = ROAD_F_HITS + 1;
  localparam ROAD_F_W = ROAD_F_CAP + 1;

  // Road context, one copy per buffer
  localparam CTX_ROAD = 0;
  localparam CTX_SECTOR = CTX_ROAD + `TAK_ROAD_W;
  localparam CTX_MAJORITY = CTX_SECTOR + `TAK_SECTOR_W;
  localparam CTX_MISSING = CTX_MAJORITY + 1;
  localparam CTX_ROAD_HITS = CTX_MISSING + `TAK_LAYER_W;
  localparam CTX_COMB_CAP = CTX_ROAD_HITS + 1;
  localparam CTX_RES_SHIFT = CTX_COMB_CAP + 1;
  localparam CTX_CHI_SHIFT = CTX_RES_SHIFT + RES * EW;
  localparam CTX_PARAM_SHIFT = CTX_CHI_SHIFT + RES * EW;
  localparam CTX_OFFSET = CTX_PARAM_SHIFT + PARAMS * SH_W;
  localparam CTX_COLUMN = CTX_OFFSET + ROWS * CW;
  localparam CTX_RECIP = CTX_COLUMN + ROWS * CW;
  localparam CTX_RECIP_SHIFT = CTX_RECIP + `TAK_REC_W;
  localparam CTX_W = CTX_RECIP_SHIFT + `TAK_REC_EXP_W;

  genvar i;
  genvar k;
  genvar r;
  genvar b;
  genvar p;

  // Registered flush
  reg dp_flush_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      dp_flush_reg <= 1'b0;
    end else begin
      dp_flush_reg <= dp_flush_next;
    end
  end

  // Buffer state
  reg  [             1:0] full_reg;
  reg                     fill_buffer_reg;
  reg                     read_buffer_reg;

  // Stage registers, f1 to f4
  reg                     f1_valid_reg;
  reg                     f1_first_reg;
  reg                     f1_last_reg;
  reg                     f1_beat_reg;
  reg  [    ROAD_F_W-1:0] f1_road_reg;
  reg  [LAYERS*HIT_W-1:0] f1_hit_reg;
  reg                     f2_valid_reg;
  reg                     f2_last_reg;
  reg                     f2_beat_reg;
  reg  [    ROAD_F_W-1:0] f2_road_reg;
  reg  [LAYERS*HIT_W-1:0] f2_hit_reg;
  reg  [ `TAK_CSET_W-1:0] cst_reg;
  reg                     f3_valid_reg;
  reg                     f3_last_reg;
  reg                     f3_beat_reg;
  reg  [       CTX_W-1:0] f3_ctx_reg;
  reg                     f4_valid_reg;
  reg                     f4_last_reg;
  reg                     f4_beat_reg;
  reg  [       CTX_W-1:0] f4_ctx_reg;
  reg                     next_beat_reg;

  // The whole front end stalls while its last stage waits for a free buffer.
  wire                    advance = !(f4_valid_reg && full_reg[fill_buffer_reg]);
  wire                    store_write = f4_valid_reg && advance;

  // A constant write holds off CH so that no RAM is read and written in one cycle.
  assign ch_ready = advance && !cst_wr_en;
  wire ch_take = ch_valid && ch_ready;
  wire beat_index = ch_first ? 1'b0 : next_beat_reg;

  // Constant store
  wire [`TAK_CSET_W-1:0] cst_rd_data;
  wire cst_read = ch_take && ch_first;
  wire [`TAK_SECTOR_W-1:0] cst_addr = cst_wr_en ? cst_wr_addr : ch_road[`TAK_CR_SECTOR];

  generate
    for (i = 0; i < WORDS; i = i + 1) begin : g_cst_ram
      localparam [4:0] WORD = i;
      wire word_write = cst_wr_en && (cst_wr_word == WORD);
      tak_ram_1p #(
          .WIDTH (64),
          .DEPTH (`TAK_SECTORS),
          .ADDR_W(`TAK_SECTOR_W)
      ) u_ram (
          .clk    (clk),
          .en     (word_write || cst_read),
          .wr     (word_write),
          .addr   (cst_addr),
          .wr_data(cst_wr_data),
          .rd_data(cst_rd_data[64*i+:64])
      );
    end
  endgenerate

  // The combinations name their hits, so the road's layer mask and hit count are not needed.
  wire [ROAD_F_W-1:0] road_fields = {
    ch_road[`TAK_CR_COMB_CAP],
    ch_road[`TAK_CR_ROAD_HITS],
    ch_road[`TAK_CR_MISSING],
    ch_road[`TAK_CR_MAJORITY],
    ch_road[`TAK_CR_SECTOR],
    ch_road[`TAK_CR_ROAD]
  };
  wire unused_road_fields = ^{ch_road[`TAK_CR_LAYERS], ch_road[`TAK_CR_NHITS]};

  // Empty hit places carry coordinate 0, so their store entries hold zero products.
  wire [LAYERS*HIT_W-1:0] hit_mask;

  generate
    for (k = 0; k < LAYERS; k = k + 1) begin : g_hit_mask
      assign hit_mask[k*HIT_W+:HIT_W] = {HIT_W{ch_hit_valid[k]}};
    end
  endgenerate

  // Stage control
  always @(posedge clk) begin
    if (!rst_n || dp_flush_reg) begin
      f1_valid_reg  <= 1'b0;
      f2_valid_reg  <= 1'b0;
      f3_valid_reg  <= 1'b0;
      f4_valid_reg  <= 1'b0;
      next_beat_reg <= 1'b0;
    end else if (advance) begin
      f1_valid_reg <= ch_take;
      f2_valid_reg <= f1_valid_reg;
      f3_valid_reg <= f2_valid_reg;
      f4_valid_reg <= f3_valid_reg;
      if (ch_take) begin
        next_beat_reg <= beat_index + 1'b1;
      end
    end
  end

  // f1: beat captured, constants on the RAM output
  always @(posedge clk) begin
    if (advance) begin
      f1_first_reg <= ch_first;
      f1_last_reg  <= ch_last;
      f1_beat_reg  <= beat_index;
      f1_road_reg  <= road_fields;
      f1_hit_reg   <= ch_hit & hit_mask;
    end
  end

  // f2: constants held for the road
  always @(posedge clk) begin
    if (advance) begin
      f2_last_reg <= f1_last_reg;
      f2_beat_reg <= f1_beat_reg;
      f2_road_reg <= f1_road_reg;
      f2_hit_reg  <= f1_hit_reg;
      if (f1_valid_reg && f1_first_reg) begin
        cst_reg <= cst_rd_data;
      end
    end
  end

  // f3: road context
  wire [`TAK_LAYER_W-1:0] missing = f2_road_reg[ROAD_F_MISSING+:`TAK_LAYER_W];
  wire [31:0] missing_index = {{(32 - `TAK_LAYER_W) {1'b0}}, missing};
  wire road_majority = f2_road_reg[ROAD_F_MAJORITY];
  wire [CTX_W-1:0] road_context;

  assign road_context[CTX_ROAD+:`TAK_ROAD_W] = f2_road_reg[`TAK_ROAD_W-1:0];
  assign road_context[CTX_SECTOR+:`TAK_SECTOR_W] = f2_road_reg[ROAD_F_SECTOR+:`TAK_SECTOR_W];
  assign road_context[CTX_MAJORITY] = road_majority;
  assign road_context[CTX_MISSING+:`TAK_LAYER_W] = road_majority ? missing : {`TAK_LAYER_W{1'b0}};
  assign road_context[CTX_ROAD_HITS] = f2_road_reg[ROAD_F_HITS];
  assign road_context[CTX_COMB_CAP] = f2_road_reg[ROAD_F_CAP];
  assign road_context[CTX_RECIP+:`TAK_REC_W] = cst_reg[`TAK_CS_R_LSB+`TAK_REC_W*missing+:`TAK_REC_W];
  assign road_context[CTX_RECIP_SHIFT+:`TAK_REC_EXP_W] =
      cst_reg[`TAK_CS_Q_LSB+`TAK_REC_EXP_W*missing+:`TAK_REC_EXP_W];

  generate
    for (r = 0; r < ROWS; r = r + 1) begin : g_context_row
      assign road_context[CTX_OFFSET+r*CW+:CW] = cst_reg[`TAK_CS_O_LSB+CW*r+:CW];
      assign road_context[CTX_COLUMN+r*CW+:CW] = cst_reg[CW*(8*r+missing_index)+:CW];
    end
    for (r = 0; r < RES; r = r + 1) begin : g_context_res
      wire [EW-1:0] exponent = cst_reg[`TAK_CS_E_LSB+EW*r+:EW];
      wire [EW-1:0] shift = (exponent > RES_FRAC) ? exponent - RES_FRAC : {EW{1'b0}};
      assign road_context[CTX_RES_SHIFT+r*EW+:EW] = shift;
      assign road_context[CTX_CHI_SHIFT+r*EW+:EW] = shift + REST_FRAC;
    end
    for (r = 0; r < PARAMS; r = r + 1) begin : g_context_param
      wire [EW-1:0] exponent = cst_reg[`TAK_CS_E_LSB+EW*(RES+r)+:EW];
      assign road_context[CTX_PARAM_SHIFT+r*SH_W+:SH_W] = {1'b0, exponent} + {1'b0, REST_FRAC};
    end
  endgenerate

  // f3 and f4 of every hit place: column select, row copies and exact products
  wire [LAYERS*ENTRY_W-1:0] beat_products;

  generate
    for (k = 0; k < LAYERS; k = k + 1) begin : g_hit
      tak_fit_prod_hit u_hit (
          .clk         (clk),
          .advance     (advance),
          .coefficients(cst_reg[`TAK_CS_C_LSB+:ROWS*LAYERS*CW]),
          .hit         (f2_hit_reg[k*HIT_W+:HIT_W]),
          .products    (beat_products[k*ENTRY_W+:ENTRY_W])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (advance) begin
      f3_last_reg <= f2_last_reg;
      f3_beat_reg <= f2_beat_reg;
      f3_ctx_reg  <= road_context;
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      f4_last_reg <= f3_last_reg;
      f4_beat_reg <= f3_beat_reg;
      f4_ctx_reg  <= f3_ctx_reg;
    end
  end

  // Product store, buffer b position p at [(SLOTS*b+p)*ENTRY_W +: ENTRY_W]. SLOTS is 16 in the
  // product. A layout may set a smaller power of two, at least 2, which keeps only the first SLOTS
  // hits of a road.
  wire [2*SLOTS*ENTRY_W-1:0] store_flat;
  reg [CTX_W-1:0] ctx_reg[0:1];

  generate
    for (b = 0; b < 2; b = b + 1) begin : g_buffer
      for (p = 0; p < SLOTS; p = p + 1) begin : g_entry
        localparam [0:0] BEAT = (p >= LAYERS);
        reg [ENTRY_W-1:0] entry_reg;
        always @(posedge clk) begin
          if (store_write && (fill_buffer_reg == b) && (f4_beat_reg == BEAT)) begin
            entry_reg <= beat_products[(p%LAYERS)*ENTRY_W+:ENTRY_W];
          end
        end
        assign store_flat[(SLOTS*b+p)*ENTRY_W+:ENTRY_W] = entry_reg;
      end
      always @(posedge clk) begin
        if (store_write && (fill_buffer_reg == b)) begin
          ctx_reg[b] <= f4_ctx_reg;
        end
      end
    end
  endgenerate

  // Buffer hand-over. The back end reads a buffer in the cycle after it takes the road's
  // last beat, and the earliest refill write comes in that same cycle, so the read still
  // sees the old products.
  always @(posedge clk) begin
    if (!rst_n || dp_flush_reg) begin
      full_reg        <= 2'b00;
      fill_buffer_reg <= 1'b0;
      read_buffer_reg <= 1'b0;
    end else begin
      if (store_write && f4_last_reg) begin
        full_reg[fill_buffer_reg] <= 1'b1;
        fill_buffer_reg <= !fill_buffer_reg;
      end
      if (road_done) begin
        full_reg[read_buffer_reg] <= 1'b0;
        read_buffer_reg <= !read_buffer_reg;
      end
    end
  end

  assign road_ready  = full_reg[read_buffer_reg];
  assign read_buffer = read_buffer_reg;

  // Product read for two combinations
  reg [2*LAYERS*ENTRY_W-1:0] prod_s2_reg;
  reg [CTX_W-1:0] ctx_s2_reg;

  generate
    for (i = 0; i < 2 * LAYERS; i = i + 1) begin : g_read
      wire present = rd_select_s1[5*i];
      wire [3:0] position = rd_select_s1[5*i+1+:4];
      wire [SLOT_W:0] entry_index = {rd_buffer_s1, position[SLOT_W-1:0]};
      always @(posedge clk) begin
        prod_s2_reg[i*ENTRY_W+:ENTRY_W] <= present ? store_flat[entry_index*ENTRY_W+:ENTRY_W]
                                                   : {ENTRY_W{1'b0}};
      end
    end
  endgenerate

  always @(posedge clk) begin
    ctx_s2_reg <= ctx_reg[rd_buffer_s1];
  end

  assign prod_s2 = prod_s2_reg;
  assign road_s2 = ctx_s2_reg[CTX_ROAD+:`TAK_ROAD_W];
  assign sector_s2 = ctx_s2_reg[CTX_SECTOR+:`TAK_SECTOR_W];
  assign majority_s2 = ctx_s2_reg[CTX_MAJORITY];
  assign missing_s2 = ctx_s2_reg[CTX_MISSING+:`TAK_LAYER_W];
  assign road_hits_s2 = ctx_s2_reg[CTX_ROAD_HITS];
  assign comb_cap_s2 = ctx_s2_reg[CTX_COMB_CAP];
  assign res_shift_s2 = ctx_s2_reg[CTX_RES_SHIFT+:RES*EW];
  assign chi_shift_s2 = ctx_s2_reg[CTX_CHI_SHIFT+:RES*EW];
  assign param_shift_s2 = ctx_s2_reg[CTX_PARAM_SHIFT+:PARAMS*SH_W];
  assign offset_s2 = ctx_s2_reg[CTX_OFFSET+:ROWS*CW];
  assign column_s2 = ctx_s2_reg[CTX_COLUMN+:ROWS*CW];
  assign recip_s2 = ctx_s2_reg[CTX_RECIP+:`TAK_REC_W];
  assign recip_shift_s2 = ctx_s2_reg[CTX_RECIP_SHIFT+:`TAK_REC_EXP_W];

  assign idle = !(f1_valid_reg || f2_valid_reg || f3_valid_reg || f4_valid_reg)
              && (full_reg == 2'b00);

endmodule
