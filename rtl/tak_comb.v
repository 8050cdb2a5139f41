// Road hit fetch and combination builder. Each kept road looks up its sector,
// is classed as full, majority or unfit, and sends one request to each of the
// eight layer fetch engines, which walk the road's buckets in the hit buffer
// in parallel. The gathered hits go out once on CH and the combinations on CC,
// and the event's page is released when its trailer is accepted on CC.
`include "tak_defs.vh"

module tak_comb (
    input  wire                                   clk,
    input  wire                                   rst_n,
    input  wire                                   dp_flush_next,
    // RC stream
    input  wire                                   rc_valid,
    output wire                                   rc_ready,
    input  wire [                `TAK_KIND_W-1:0] rc_kind,
    input  wire [           `TAK_ROAD_ITEM_W-1:0] rc_data,
    // sector table write port
    input  wire                                   sec_wr_en,
    input  wire [                `TAK_ROAD_W-1:0] sec_wr_addr,
    input  wire [              `TAK_SECTOR_W-1:0] sec_wr_data,
    // hitbuf reads
    output wire [                `TAK_LAYERS-1:0] hb_head_rd_en,
    output wire [                `TAK_LAYERS-1:0] hb_head_rd_page,
    output wire [  `TAK_LAYERS*`TAK_BUCKET_W-1:0] hb_head_rd_bucket,
    input  wire [ `TAK_LAYERS*`TAK_HB_HEAD_W-1:0] hb_head_rd_data,
    output wire [              `TAK_LAYERS*2-1:0] hb_hit_rd_en,
    output wire [              `TAK_LAYERS*2-1:0] hb_hit_rd_page,
    output wire [  `TAK_LAYERS*2*`TAK_HIDX_W-1:0] hb_hit_rd_addr,
    input  wire [`TAK_LAYERS*2*`TAK_HB_HIT_W-1:0] hb_hit_rd_data,
    // CH stream
    output wire                                   ch_valid,
    input  wire                                   ch_ready,
    output wire                                   ch_first,
    output wire                                   ch_last,
    output wire [             `TAK_CH_ROAD_W-1:0] ch_road,
    output wire [                `TAK_LAYERS-1:0] ch_hit_valid,
    output wire [  `TAK_LAYERS*`TAK_CH_HIT_W-1:0] ch_hit,
    // CC stream
    output wire                                   cc_valid,
    input  wire                                   cc_ready,
    output wire [                `TAK_KIND_W-1:0] cc_kind,
    output wire [             `TAK_CC_DATA_W-1:0] cc_data,
    output wire [                            1:0] page_release,
    output wire                                   idle
);

  localparam LAYERS = `TAK_LAYERS;
  localparam INFO_W = 48;
  localparam INFO_DEPTH = 15;
  localparam FRAME_DEPTH = 5;
  localparam CHQ_W = `TAK_COMB_CHQ_W;
  localparam CCQ_W = `TAK_COMB_CCQ_W;
  localparam UNFIT_W = 13;

  // Flush copy, taken from the next-state value of the control register so that the broadcast
  // has a whole cycle to reach this unit. Each fetch engine registers its own copy, as it is a
  // partition of its own.
  reg dp_flush_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      dp_flush_reg <= 1'b0;
    end else begin
      dp_flush_reg <= dp_flush_next;
    end
  end

  // Dispatch stage
  reg                         disp_valid_reg;
  reg  [     `TAK_KIND_W-1:0] disp_kind_reg;
  reg  [`TAK_ROAD_ITEM_W-1:0] disp_data_reg;
  wire                        disp_leave;
  wire [   `TAK_SECTOR_W-1:0] sector;

  assign rc_ready = !disp_valid_reg || disp_leave;
  wire rc_take = rc_valid && rc_ready;

  always @(posedge clk) begin
    if (!rst_n || dp_flush_reg) begin
      disp_valid_reg <= 1'b0;
    end else if (rc_ready) begin
      disp_valid_reg <= rc_valid;
    end
  end

  always @(posedge clk) begin
    if (rc_take) begin
      disp_kind_reg <= rc_kind;
      disp_data_reg <= rc_data;
    end
  end

  // The sector word stays on the RAM output while the road waits in dispatch,
  // because the next read is issued only when the road leaves.
  tak_ram_1r1w #(
      .WIDTH (`TAK_SECTOR_W),
      .DEPTH (`TAK_SECTOR_TABLE),
      .ADDR_W(`TAK_ROAD_W)
  ) u_sector (
      .clk    (clk),
      .wr_en  (sec_wr_en),
      .wr_addr(sec_wr_addr),
      .wr_data(sec_wr_data),
      .rd_en  (rc_take && (rc_kind == `TAK_K_DATA)),
      .rd_addr(rc_data[`TAK_RI_ROAD]),
      .rd_data(sector)
  );

  // Event settings, taken from the header as it leaves dispatch
  reg                event_page_reg;
  reg                event_eight_reg;
  reg                event_recovery_reg;
  reg  [        8:0] event_cap_reg;
  reg  [`TAK_M1_DCW] event_dcw_reg;

  wire               disp_road = disp_valid_reg && (disp_kind_reg == `TAK_K_DATA);
  wire               disp_hdr = disp_valid_reg && (disp_kind_reg == `TAK_K_HDR);
  wire               disp_trl = disp_valid_reg && (disp_kind_reg == `TAK_K_TRL);

  always @(posedge clk) begin
    if (!rst_n || dp_flush_reg) begin
      event_page_reg     <= 1'b0;
      event_eight_reg    <= 1'b1;
      event_recovery_reg <= 1'b0;
      event_cap_reg      <= 9'd16;
      event_dcw_reg      <= 16'd0;
    end else if (disp_hdr && disp_leave) begin
      event_page_reg     <= disp_data_reg[`TAK_D_CTX];
      event_eight_reg    <= disp_data_reg[`TAK_D_EIGHT];
      event_recovery_reg <= disp_data_reg[`TAK_D_RECOVERY_EN];
      event_cap_reg      <= {disp_data_reg[`TAK_D_CAP] == 8'd0, disp_data_reg[`TAK_D_CAP]};
      event_dcw_reg      <= disp_data_reg[`TAK_D_DCW];
    end
  end

  // Road class
  wire    [`TAK_BITMAP_W-1:0] active = event_eight_reg ? 8'hFF : 8'h3F;
  wire    [`TAK_BITMAP_W-1:0] fired = disp_data_reg[`TAK_RI_BITMAP] & active;
  wire    [`TAK_BITMAP_W-1:0] absent = active & ~fired;
  reg     [              3:0] fired_count;
  reg     [              3:0] absent_count;
  reg     [ `TAK_LAYER_W-1:0] missing;
  integer                     l;
  always @(*) begin
    fired_count  = 4'd0;
    absent_count = 4'd0;
    missing      = {`TAK_LAYER_W{1'b0}};
    for (l = 0; l < LAYERS; l = l + 1) begin
      fired_count  = fired_count + {3'd0, fired[l]};
      absent_count = absent_count + {3'd0, absent[l]};
      if (absent[l]) begin
        missing = l[`TAK_LAYER_W-1:0];
      end
    end
  end
  wire majority = (absent_count == 4'd1);
  wire fits = (absent_count == 4'd0) || (majority && event_recovery_reg);
  wire [4:0] spare = 5'd16 - {1'b0, fired_count};

  // Queues
  wire [LAYERS-1:0] req_ready;
  wire info_space;
  wire frame_space;
  wire send_road = disp_road && fits;
  assign disp_leave = disp_valid_reg && (disp_road ? (!fits || ((&req_ready) && info_space)) :
      (info_space && frame_space));
  wire send_requests = send_road && disp_leave;
  wire send_info = disp_leave && (!disp_road || fits);
  wire send_frame = disp_leave && !disp_road;

  // Unfit roads of the event, written into its trailer
  reg [UNFIT_W-1:0] unfit_reg;
  always @(posedge clk) begin
    if (!rst_n || dp_flush_reg) begin
      unfit_reg <= {UNFIT_W{1'b0}};
    end else if (disp_trl && disp_leave) begin
      unfit_reg <= {UNFIT_W{1'b0}};
    end else if (disp_road && disp_leave && !fits) begin
      unfit_reg <= unfit_reg + 1'b1;
    end
  end

  reg [`TAK_INFO_W-1:0] frame_in;
  always @(*) begin
    frame_in = disp_data_reg[`TAK_INFO_W-1:0];
    if (disp_kind_reg == `TAK_K_TRL) begin
      frame_in[`TAK_T_ROADS_UNFIT] = unfit_reg;
    end
  end

  // Fetch engines
  wire [                  LAYERS-1:0] res_valid;
  wire                                res_ready;
  wire [                LAYERS*4-1:0] res_count;
  wire [                  LAYERS-1:0] res_over;
  wire [LAYERS*`TAK_FETCH_HITS_W-1:0] res_hits;
  wire [                  LAYERS-1:0] fetch_idle;

  genvar g;
  generate
    for (g = 0; g < LAYERS; g = g + 1) begin : g_fetch
      wire [`TAK_LWORD_W-1:0] word = disp_data_reg[20+`TAK_LWORD_W*g+:`TAK_LWORD_W];
      wire [1:0] width = event_dcw_reg[2*g+:2];
      reg [`TAK_DC_W-1:0] mask;
      reg [`TAK_BUCKET_W-1:0] bucket;
      always @(*) begin
        case (width)
          2'd0: begin
            mask   = 2'b00;
            bucket = word[`TAK_BUCKET_W-1:0];
          end
          2'd1: begin
            mask   = {1'b0, word[`TAK_PW_DC_LSB]};
            bucket = word[`TAK_BUCKET_W:1];
          end
          default: begin
            mask   = word[`TAK_PW_DC];
            bucket = word[`TAK_BUCKET_W+1:2];
          end
        endcase
      end

      tak_comb_fetch u_fetch (
          .clk           (clk),
          .rst_n         (rst_n),
          .clear_next    (dp_flush_next),
          .req_valid     (send_requests),
          .req_ready     (req_ready[g]),
          .req_fire      (fired[g]),
          .req_page      (event_page_reg),
          .req_bucket    (bucket),
          .req_ss        (word[`TAK_PW_SS]),
          .req_mask      (mask),
          .head_rd_en    (hb_head_rd_en[g]),
          .head_rd_page  (hb_head_rd_page[g]),
          .head_rd_bucket(hb_head_rd_bucket[`TAK_BUCKET_W*g+:`TAK_BUCKET_W]),
          .head_rd_data  (hb_head_rd_data[`TAK_HB_HEAD_W*g+:`TAK_HB_HEAD_W]),
          .hit_rd_en_a   (hb_hit_rd_en[2*g]),
          .hit_rd_page_a (hb_hit_rd_page[2*g]),
          .hit_rd_addr_a (hb_hit_rd_addr[`TAK_HIDX_W*2*g+:`TAK_HIDX_W]),
          .hit_rd_data_a (hb_hit_rd_data[`TAK_HB_HIT_W*2*g+:`TAK_HB_HIT_W]),
          .hit_rd_en_b   (hb_hit_rd_en[2*g+1]),
          .hit_rd_page_b (hb_hit_rd_page[2*g+1]),
          .hit_rd_addr_b (hb_hit_rd_addr[`TAK_HIDX_W*(2*g+1)+:`TAK_HIDX_W]),
          .hit_rd_data_b (hb_hit_rd_data[`TAK_HB_HIT_W*(2*g+1)+:`TAK_HB_HIT_W]),
          .res_valid     (res_valid[g]),
          .res_ready     (res_ready),
          .res_count     (res_count[4*g+:4]),
          .res_over      (res_over[g]),
          .res_hits      (res_hits[`TAK_FETCH_HITS_W*g+:`TAK_FETCH_HITS_W]),
          .idle          (fetch_idle[g])
      );
    end
  endgenerate

  // Road and marker queue
  wire                   info_valid;
  wire                   info_ready;
  wire [     INFO_W-1:0] info_data;
  wire [            3:0] info_count;
  wire [`TAK_ROAD_W-1:0] disp_road_id = disp_data_reg[`TAK_RI_ROAD];

  tak_fifo #(
      .WIDTH  (INFO_W),
      .DEPTH  (INFO_DEPTH),
      .COUNT_W(4)
  ) u_info (
      .clk(clk),
      .rst_n(rst_n),
      .clear(dp_flush_reg),
      .s_valid(send_info),
      .s_ready(info_space),
      .s_data({
        spare, event_cap_reg, missing, majority, fired, sector, disp_road_id, disp_kind_reg
      }),
      .m_valid(info_valid),
      .m_ready(info_ready),
      .m_data(info_data),
      .count(info_count)
  );

  // Header and trailer queue
  wire                   frame_valid;
  wire                   frame_pop;
  wire [`TAK_INFO_W-1:0] frame_data;
  wire [            2:0] frame_count;

  tak_fifo #(
      .WIDTH  (`TAK_INFO_W),
      .DEPTH  (FRAME_DEPTH),
      .COUNT_W(3)
  ) u_frame (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (dp_flush_reg),
      .s_valid(send_frame),
      .s_ready(frame_space),
      .s_data (frame_in),
      .m_valid(frame_valid),
      .m_ready(frame_pop),
      .m_data (frame_data),
      .count  (frame_count)
  );

  // Gather and pack
  wire             chq_push;
  wire             chq_space;
  wire [CHQ_W-1:0] chq_in;
  wire             ccq_push;
  wire             ccq_space;
  wire [CCQ_W-1:0] ccq_in;
  wire             gather_idle;

  tak_comb_gather u_gather (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (dp_flush_reg),
      .info_valid   (info_valid),
      .info_ready   (info_ready),
      .info_kind    (info_data[`TAK_CI_KIND]),
      .info_road    (info_data[`TAK_CI_ROAD]),
      .info_sector  (info_data[`TAK_CI_SECTOR]),
      .info_layers  (info_data[`TAK_CI_LAYERS]),
      .info_majority(info_data[`TAK_CI_MAJORITY]),
      .info_missing (info_data[`TAK_CI_MISSING]),
      .info_cap     (info_data[`TAK_CI_CAP]),
      .info_spare   (info_data[`TAK_CI_SPARE]),
      .res_valid    (res_valid),
      .res_ready    (res_ready),
      .res_count    (res_count),
      .res_over     (res_over),
      .res_hits     (res_hits),
      .ch_push      (chq_push),
      .ch_space     (chq_space),
      .ch_entry     (chq_in),
      .cc_push      (ccq_push),
      .cc_space     (ccq_space),
      .cc_entry     (ccq_in),
      .idle         (gather_idle)
  );

  wire             chq_valid;
  wire             chq_pop;
  wire [CHQ_W-1:0] chq_entry;
  wire [      1:0] chq_count;

  tak_fifo #(
      .WIDTH  (CHQ_W),
      .DEPTH  (3),
      .COUNT_W(2)
  ) u_chq (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (dp_flush_reg),
      .s_valid(chq_push),
      .s_ready(chq_space),
      .s_data (chq_in),
      .m_valid(chq_valid),
      .m_ready(chq_pop),
      .m_data (chq_entry),
      .count  (chq_count)
  );

  wire             ccq_valid;
  wire             ccq_pop;
  wire [CCQ_W-1:0] ccq_entry;
  wire [      2:0] ccq_count;

  tak_fifo #(
      .WIDTH  (CCQ_W),
      .DEPTH  (7),
      .COUNT_W(3)
  ) u_ccq (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (dp_flush_reg),
      .s_valid(ccq_push),
      .s_ready(ccq_space),
      .s_data (ccq_in),
      .m_valid(ccq_valid),
      .m_ready(ccq_pop),
      .m_data (ccq_entry),
      .count  (ccq_count)
  );

  // Output streams
  wire emit_idle;

  tak_comb_emit u_emit (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (dp_flush_reg),
      .chq_valid   (chq_valid),
      .chq_pop     (chq_pop),
      .chq_entry   (chq_entry),
      .ccq_valid   (ccq_valid),
      .ccq_pop     (ccq_pop),
      .ccq_entry   (ccq_entry),
      .frame_valid (frame_valid),
      .frame_pop   (frame_pop),
      .frame_data  (frame_data),
      .ch_valid    (ch_valid),
      .ch_ready    (ch_ready),
      .ch_first    (ch_first),
      .ch_last     (ch_last),
      .ch_road     (ch_road),
      .ch_hit_valid(ch_hit_valid),
      .ch_hit      (ch_hit),
      .cc_valid    (cc_valid),
      .cc_ready    (cc_ready),
      .cc_kind     (cc_kind),
      .cc_data     (cc_data),
      .page_release(page_release),
      .idle        (emit_idle)
  );

  assign idle = !disp_valid_reg && (&fetch_idle) && (info_count == 4'd0) &&
      (frame_count == 3'd0) && gather_idle && (chq_count == 2'd0) && (ccq_count == 3'd0) &&
      emit_idle;

endmodule
