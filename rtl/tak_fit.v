// Linearized track fitter
//
// The front end (tak_fit_prod) forms every hit's column products once per road, and two
// combination slots (tak_fit_slot) sum and finish up to two combinations of the road per
// cycle in a 23-cycle pipeline that never stalls. Every item that enters the back end, be it
// a combination, header or trailer, first takes a credit of the track FIFO at the output,
// so the FIFO cannot overflow. The earlier combination of a beat, or a lone one, always
// takes slot 0 and slot 0 is written to the FIFO first, so dedup sees combination order.
`include "tak_defs.vh"

module tak_fit (
    input  wire                                 clk,
    input  wire                                 rst_n,
    input  wire                                 dp_flush_next,
    output wire                                 idle,
    // road hits from comb
    input  wire                                 ch_valid,
    output wire                                 ch_ready,
    input  wire                                 ch_first,
    input  wire                                 ch_last,
    input  wire [           `TAK_CH_ROAD_W-1:0] ch_road,
    input  wire [              `TAK_LAYERS-1:0] ch_hit_valid,
    input  wire [`TAK_LAYERS*`TAK_CH_HIT_W-1:0] ch_hit,
    // combinations and framing from comb
    input  wire                                 cc_valid,
    output wire                                 cc_ready,
    input  wire [              `TAK_KIND_W-1:0] cc_kind,
    input  wire [           `TAK_CC_DATA_W-1:0] cc_data,
    // constant store write
    input  wire                                 cst_wr_en,
    input  wire [            `TAK_SECTOR_W-1:0] cst_wr_addr,
    input  wire [                          4:0] cst_wr_word,
    input  wire [                         63:0] cst_wr_data,
    // tracks and framing to dedup
    output wire [                          1:0] fd_valid,
    input  wire [                          1:0] fd_ready,
    output wire [            2*`TAK_KIND_W-1:0] fd_kind,
    output wire [           2*`TAK_TRACK_W-1:0] fd_data
);

  localparam LAYERS = `TAK_LAYERS;
  localparam ROWS = `TAK_ROWS;
  localparam CW = `TAK_CONST_W;
  localparam PW = CW + `TAK_COORD_W;
  localparam EW = `TAK_EXP_W;
  localparam SH_W = EW + 1;
  localparam RES = `TAK_RES_ROWS;
  localparam PARAMS = `TAK_PARAMS;
  localparam RW = `TAK_PARAM_W;
  localparam KW = `TAK_KIND_W;
  localparam INFO_W = `TAK_INFO_W;
  localparam TRACK_W = `TAK_TRACK_W;
  localparam ENTRY_W = KW + TRACK_W;
  localparam LAST_STAGE = 23;

  // Track FIFO size. An item holds its credit for 25 cycles from entry to pop, so 50 credits
  // carry two items per cycle.
  localparam FIFO_DEPTH = 64;
  localparam FIFO_PTR_W = 6;
  localparam COUNT_W = 7;
  localparam [COUNT_W-1:0] CREDITS = FIFO_DEPTH;

  // CC data item
  localparam CC_COMB_LSB = 3;
  localparam COMB_W = `TAK_CC_COMB_W;
  localparam FIELD_W = `TAK_CC_LAYER_W;
  localparam SELECT_W = 5;

  // Track fields of one combination kept to the output: hit indices, then bitmap
  localparam HIDX_ALL_W = LAYERS * `TAK_HIDX_W;
  localparam COMB_FIELDS_W = HIDX_ALL_W + LAYERS;

  genvar c;
  genvar l;
  integer s;

  // Flush copy, taken from the next-state value of the control register so that the broadcast
  // has a whole cycle to reach this unit. The product front end and the track FIFO register
  // their own copies, as each is a partition of its own.
  reg dp_flush_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      dp_flush_reg <= 1'b0;
    end else begin
      dp_flush_reg <= dp_flush_next;
    end
  end

  // Credits and entry
  reg [COUNT_W-1:0] credit_reg;
  wire [1:0] fifo_pop;
  wire road_ready;
  wire read_buffer;

  wire cc_is_data = (cc_kind == `TAK_K_DATA);
  wire [1:0] cc_comb_valid = {cc_data[1] & cc_data[0], cc_data[0]};
  wire [1:0] cc_items = cc_is_data ? cc_comb_valid : 2'b01;
  wire [COUNT_W-1:0] cc_need = {{(COUNT_W - 1) {1'b0}}, cc_items[0]}
                             + {{(COUNT_W - 1) {1'b0}}, cc_items[1]};
  wire credit_ok = (credit_reg >= cc_need);

  assign cc_ready = credit_ok && (!cc_is_data || road_ready);

  wire cc_take = cc_valid && cc_ready;
  wire road_done = cc_take && cc_is_data && cc_data[2];
  wire [1:0] entered = cc_take ? cc_items : 2'b00;
  wire [COUNT_W-1:0] credit_taken = cc_take ? cc_need : {COUNT_W{1'b0}};
  wire [COUNT_W-1:0] credit_returned = {{(COUNT_W - 1) {1'b0}}, fifo_pop[0]}
                                     + {{(COUNT_W - 1) {1'b0}}, fifo_pop[1]};

  always @(posedge clk) begin
    if (!rst_n || dp_flush_reg) begin
      credit_reg <= CREDITS;
    end else begin
      credit_reg <= credit_reg - credit_taken + credit_returned;
    end
  end

  // Item valid and kind, stages 1 to 23
  reg [1:0] items_reg[1:LAST_STAGE];
  reg [KW-1:0] kind_reg[1:LAST_STAGE];

  always @(posedge clk) begin
    if (!rst_n || dp_flush_reg) begin
      for (s = 1; s <= LAST_STAGE; s = s + 1) begin
        items_reg[s] <= 2'b00;
      end
    end else begin
      items_reg[1] <= entered;
      for (s = 2; s <= LAST_STAGE; s = s + 1) begin
        items_reg[s] <= items_reg[s-1];
      end
    end
  end

  always @(posedge clk) begin
    kind_reg[1] <= cc_kind;
    for (s = 2; s <= LAST_STAGE; s = s + 1) begin
      kind_reg[s] <= kind_reg[s-1];
    end
  end

  // Stage 1: the item and the buffer it reads
  reg [`TAK_CC_DATA_W-1:0] data_s1_reg;
  reg                      buffer_s1_reg;

  always @(posedge clk) begin
    data_s1_reg   <= cc_data;
    buffer_s1_reg <= read_buffer;
  end

  wire [2*LAYERS*SELECT_W-1:0] select_s1;
  wire [INFO_W-1:0] payload_s1;

  generate
    for (c = 0; c < 2; c = c + 1) begin : g_select
      for (l = 0; l < LAYERS; l = l + 1) begin : g_layer
        wire [FIELD_W-1:0] field = data_s1_reg[CC_COMB_LSB+COMB_W*c+FIELD_W*l+:FIELD_W];
        assign select_s1[(LAYERS*c+l)*SELECT_W+:SELECT_W] = field[SELECT_W-1:0];
        assign payload_s1[COMB_FIELDS_W*c+`TAK_HIDX_W*l+:`TAK_HIDX_W] =
            field[0] ? field[FIELD_W-1:SELECT_W] : {`TAK_HIDX_W{1'b0}};
        assign payload_s1[COMB_FIELDS_W*c+HIDX_ALL_W+l] = field[0];
      end
    end
  endgenerate

  // Products and road context
  wire [2*LAYERS*ROWS*PW-1:0] prod_s2;
  wire [`TAK_ROAD_W-1:0] road_s2;
  wire [`TAK_SECTOR_W-1:0] sector_s2;
  wire majority_s2;
  wire [`TAK_LAYER_W-1:0] missing_s2;
  wire road_hits_s2;
  wire comb_cap_s2;
  wire [RES*EW-1:0] res_shift_s2;
  wire [RES*EW-1:0] chi_shift_s2;
  wire [PARAMS*SH_W-1:0] param_shift_s2;
  wire [ROWS*CW-1:0] offset_s2;
  wire [ROWS*CW-1:0] column_s2;
  wire [`TAK_REC_W-1:0] recip_s2;
  wire [`TAK_REC_EXP_W-1:0] recip_shift_s2;
  wire prod_idle;

  tak_fit_prod u_prod (
      .clk           (clk),
      .rst_n         (rst_n),
      .dp_flush_next (dp_flush_next),
      .idle          (prod_idle),
      .ch_valid      (ch_valid),
      .ch_ready      (ch_ready),
      .ch_first      (ch_first),
      .ch_last       (ch_last),
      .ch_road       (ch_road),
      .ch_hit_valid  (ch_hit_valid),
      .ch_hit        (ch_hit),
      .cst_wr_en     (cst_wr_en),
      .cst_wr_addr   (cst_wr_addr),
      .cst_wr_word   (cst_wr_word),
      .cst_wr_data   (cst_wr_data),
      .road_ready    (road_ready),
      .read_buffer   (read_buffer),
      .road_done     (road_done),
      .rd_buffer_s1  (buffer_s1_reg),
      .rd_select_s1  (select_s1),
      .prod_s2       (prod_s2),
      .road_s2       (road_s2),
      .sector_s2     (sector_s2),
      .majority_s2   (majority_s2),
      .missing_s2    (missing_s2),
      .road_hits_s2  (road_hits_s2),
      .comb_cap_s2   (comb_cap_s2),
      .res_shift_s2  (res_shift_s2),
      .chi_shift_s2  (chi_shift_s2),
      .param_shift_s2(param_shift_s2),
      .offset_s2     (offset_s2),
      .column_s2     (column_s2),
      .recip_s2      (recip_s2),
      .recip_shift_s2(recip_shift_s2)
  );

  // Item fields to the output: road fields and, per kind, the hit indices and bitmaps of
  // both combinations or the header or trailer record
  localparam META_W = `TAK_ROAD_W + `TAK_SECTOR_W + 1 + `TAK_LAYER_W + 2;
  localparam SIDE_W = META_W + INFO_W;

  reg  [INFO_W-1:0] payload_s2_reg;
  wire [SIDE_W-1:0] side_s2;
  wire [SIDE_W-1:0] side_s23;

  always @(posedge clk) begin
    payload_s2_reg <= (kind_reg[1] == `TAK_K_DATA) ? payload_s1 : data_s1_reg[INFO_W-1:0];
  end

  assign side_s2 = {
    comb_cap_s2, road_hits_s2, missing_s2, majority_s2, sector_s2, road_s2, payload_s2_reg
  };

  tak_fit_delay #(
      .WIDTH (SIDE_W),
      .DELAY (LAST_STAGE - 2),
      .ADDR_W(5)
  ) u_side_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(items_reg[2][0]),
      .in_data (side_s2),
      .out_data(side_s23)
  );

  // Road constants to the stages that use them. The residual rows of the offsets and of the
  // missing column go in flops, the rest waits in RAM delay lines.
  reg [RES*EW-1:0] res_shift_pipe_reg[3:5];
  reg [RES*CW-1:0] res_offset_pipe_reg[3:6];
  reg [RES*CW-1:0] res_column_pipe_reg[3:7];
  reg [`TAK_REC_W-1:0] recip_pipe_reg[3:10];
  reg [`TAK_REC_EXP_W-1:0] recip_shift_pipe_reg[3:13];
  reg majority_pipe_reg[3:14];
  reg [ROWS*CW-1:0] offset_s19_reg;

  always @(posedge clk) begin
    res_shift_pipe_reg[3]   <= res_shift_s2;
    res_offset_pipe_reg[3]  <= offset_s2[RES*CW-1:0];
    res_column_pipe_reg[3]  <= column_s2[RES*CW-1:0];
    recip_pipe_reg[3]       <= recip_s2;
    recip_shift_pipe_reg[3] <= recip_shift_s2;
    majority_pipe_reg[3]    <= majority_s2;
    for (s = 4; s <= 5; s = s + 1) begin
      res_shift_pipe_reg[s] <= res_shift_pipe_reg[s-1];
    end
    for (s = 4; s <= 6; s = s + 1) begin
      res_offset_pipe_reg[s] <= res_offset_pipe_reg[s-1];
    end
    for (s = 4; s <= 7; s = s + 1) begin
      res_column_pipe_reg[s] <= res_column_pipe_reg[s-1];
    end
    for (s = 4; s <= 10; s = s + 1) begin
      recip_pipe_reg[s] <= recip_pipe_reg[s-1];
    end
    for (s = 4; s <= 13; s = s + 1) begin
      recip_shift_pipe_reg[s] <= recip_shift_pipe_reg[s-1];
    end
    for (s = 4; s <= 14; s = s + 1) begin
      majority_pipe_reg[s] <= majority_pipe_reg[s-1];
    end
  end

  wire [ROWS*CW-1:0] column_s15;
  wire [ROWS*CW-1:0] offset_s18;
  wire [RES*EW-1:0] chi_shift_s18;
  wire [PARAMS*SH_W-1:0] param_shift_s18;

  tak_fit_delay #(
      .WIDTH (ROWS * CW),
      .DELAY (13),
      .ADDR_W(4)
  ) u_column_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(items_reg[2][0]),
      .in_data (column_s2),
      .out_data(column_s15)
  );

  tak_fit_delay #(
      .WIDTH (ROWS * CW + RES * EW + PARAMS * SH_W),
      .DELAY (16),
      .ADDR_W(4)
  ) u_late_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(items_reg[2][0]),
      .in_data ({param_shift_s2, chi_shift_s2, offset_s2}),
      .out_data({param_shift_s18, chi_shift_s18, offset_s18})
  );

  always @(posedge clk) begin
    offset_s19_reg <= offset_s18;
  end

  // Combination slots
  wire [PARAMS*RW-1:0] param_s23[0:1];
  wire [PARAMS-1:0] psat_s23[0:1];
  wire [`TAK_CHI2_W-1:0] chi2_s23[0:1];
  wire chi2_sat_s23[0:1];
  wire [`TAK_COORD_W-1:0] restored_s23[0:1];
  wire rest_sat_s23[0:1];

  generate
    for (c = 0; c < 2; c = c + 1) begin : g_slot
      tak_fit_slot u_slot (
          .clk            (clk),
          .rst_n          (rst_n),
          .prod_s2        (prod_s2[c*LAYERS*ROWS*PW+:LAYERS*ROWS*PW]),
          .res_shift_s5   (res_shift_pipe_reg[5]),
          .res_offset_s6  (res_offset_pipe_reg[6]),
          .res_column_s7  (res_column_pipe_reg[7]),
          .recip_s10      (recip_pipe_reg[10]),
          .recip_shift_s13(recip_shift_pipe_reg[13]),
          .majority_s14   (majority_pipe_reg[14]),
          .column_s15     (column_s15),
          .chi_shift_s18  (chi_shift_s18),
          .param_shift_s18(param_shift_s18),
          .offset_s19     (offset_s19_reg),
          .param_s23      (param_s23[c]),
          .psat_s23       (psat_s23[c]),
          .chi2_s23       (chi2_s23[c]),
          .chi2_sat_s23   (chi2_sat_s23[c]),
          .restored_s23   (restored_s23[c]),
          .rest_sat_s23   (rest_sat_s23[c])
      );
    end
  endgenerate

  // Track words, stage 23
  wire [1:0] items_s23 = items_reg[LAST_STAGE];
  wire [KW-1:0] kind_s23 = kind_reg[LAST_STAGE];
  wire data_s23 = (kind_s23 == `TAK_K_DATA);
  wire [INFO_W-1:0] payload_s23 = side_s23[INFO_W-1:0];
  wire [META_W-1:0] meta_s23 = side_s23[SIDE_W-1:INFO_W];
  reg [`TAK_TAG_W-1:0] tag_reg;
  reg event_sat_reg;
  wire [TRACK_W-1:0] track_s23[0:1];
  wire [1:0] track_sat;

  generate
    for (c = 0; c < 2; c = c + 1) begin : g_track
      wire [TRACK_W-1:0] word;
      assign word[`TAK_TK_ROAD] = meta_s23[`TAK_ROAD_W-1:0];
      assign word[`TAK_TK_SECTOR] = meta_s23[`TAK_ROAD_W+:`TAK_SECTOR_W];
      assign word[`TAK_TK_PARAMS] = param_s23[c];
      assign word[`TAK_TK_CHI2] = chi2_s23[c];
      assign word[`TAK_TK_BITMAP] = payload_s23[COMB_FIELDS_W*c+HIDX_ALL_W+:LAYERS];
      assign word[`TAK_TK_HIDX] = payload_s23[COMB_FIELDS_W*c+:HIDX_ALL_W];
      assign word[`TAK_TK_RESTORED] = restored_s23[c];
      assign word[`TAK_TK_MISSING] = meta_s23[`TAK_ROAD_W+`TAK_SECTOR_W+1+:`TAK_LAYER_W];
      assign word[`TAK_TK_MAJORITY] = meta_s23[`TAK_ROAD_W+`TAK_SECTOR_W];
      assign word[`TAK_TK_TAG] = tag_reg;
      assign word[`TAK_TK_PSAT] = psat_s23[c];
      assign word[`TAK_TK_CHI2_SAT] = chi2_sat_s23[c];
      assign word[`TAK_TK_REST_SAT] = rest_sat_s23[c];
      assign word[`TAK_TK_ROAD_HITS] = meta_s23[META_W-2];
      assign word[`TAK_TK_COMB_CAP] = meta_s23[META_W-1];
      assign word[TRACK_W-1:`TAK_TK_COMB_CAP+1] = {(TRACK_W - `TAK_TK_COMB_CAP - 1) {1'b0}};
      assign track_s23[c] = word;
      assign track_sat[c] = items_s23[c] && data_s23
                          && (|psat_s23[c] || chi2_sat_s23[c] || rest_sat_s23[c]);
    end
  endgenerate

  // Header sets the tag of the tracks that follow, trailer takes FIT_SAT
  wire [INFO_W-1:0] trailer_s23 = payload_s23
                                | ({{(INFO_W - 1) {1'b0}}, event_sat_reg} << `TAK_F_FIT_SAT);
  wire [TRACK_W-1:0] frame_s23 = {
    {(TRACK_W - INFO_W) {1'b0}}, (kind_s23 == `TAK_K_TRL) ? trailer_s23 : payload_s23
  };

  always @(posedge clk) begin
    if (!rst_n || dp_flush_reg) begin
      event_sat_reg <= 1'b0;
    end else if (items_s23[0] && !data_s23) begin
      event_sat_reg <= 1'b0;
    end else if (|track_sat) begin
      event_sat_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (items_s23[0] && (kind_s23 == `TAK_K_HDR)) begin
      tag_reg <= payload_s23[`TAK_D_TAG];
    end
  end

  // Track FIFO
  wire [ENTRY_W-1:0] fifo_in0 = {kind_s23, data_s23 ? track_s23[0] : frame_s23};
  wire [ENTRY_W-1:0] fifo_in1 = {kind_s23, track_s23[1]};
  wire [ENTRY_W-1:0] fifo_out0;
  wire [ENTRY_W-1:0] fifo_out1;
  wire [COUNT_W-1:0] fifo_count;

  tak_fit_trkfifo #(
      .WIDTH  (ENTRY_W),
      .DEPTH  (FIFO_DEPTH),
      .PTR_W  (FIFO_PTR_W),
      .COUNT_W(COUNT_W)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear_next(dp_flush_next),
      .wr_en     (items_s23),
      .wr_data0  (fifo_in0),
      .wr_data1  (fifo_in1),
      .rd_valid  (fd_valid),
      .rd_ready  (fd_ready),
      .rd_data0  (fifo_out0),
      .rd_data1  (fifo_out1),
      .count     (fifo_count)
  );

  assign fifo_pop = fd_valid & fd_ready & {fd_ready[0], 1'b1};
  assign fd_kind  = {fifo_out1[ENTRY_W-1:TRACK_W], fifo_out0[ENTRY_W-1:TRACK_W]};
  assign fd_data  = {fifo_out1[TRACK_W-1:0], fifo_out0[TRACK_W-1:0]};

  // Idle
  reg pipe_busy;

  always @(*) begin
    pipe_busy = 1'b0;
    for (s = 1; s <= LAST_STAGE; s = s + 1) begin
      pipe_busy = pipe_busy | items_reg[s][0];
    end
  end

  assign idle = prod_idle && !pipe_busy && (fifo_count == {COUNT_W{1'b0}});

endmodule
