`include "tak_defs.vh"

// Monitor formatter. Each road from rw becomes a road word, with a bitmap word after it when the
// event's bitmap enable is set, and the trailer becomes the end-event word, each with its parity,
// on the local stream to the chain merge. Road and bitmap words need the monitor enable, but an
// event with a chain bit set always sends its end-event word. A flush drops the held word,
// because the merge closes the port frame.
module tak_mon (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        dp_flush_next,
    output wire                        idle,
    // Roads from rw
    input  wire                        rm_valid,
    output wire                        rm_ready,
    input  wire [     `TAK_KIND_W-1:0] rm_kind,
    input  wire [`TAK_ROAD_ITEM_W-1:0] rm_data,
    // Local words to the merge
    output wire                        local_valid,
    input  wire                        local_ready,
    output wire [                31:0] local_data,
    output wire                        local_up
);

  // Copy of dp_flush, registered here from its next value
  reg dp_flush_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      dp_flush_reg <= 1'b0;
    end else begin
      dp_flush_reg <= dp_flush_next;
    end
  end

  wire dp_flush = dp_flush_reg;

  localparam COUNT_W = `TAK_ME_ROADS_W;

  // Event state
  reg in_event_reg;
  reg mon_en_reg;
  reg bitmap_en_reg;
  reg end_en_reg;
  reg up_reg;
  reg [`TAK_CH_ID] chip_reg;
  reg [`TAK_TAG_W-1:0] tag_reg;
  reg [COUNT_W-1:0] road_count_reg;
  reg bitmap_phase_reg;

  // Output register
  reg [31:0] data_reg;
  reg valid_reg;
  reg up_out_reg;

  // Fields of the road item, descriptor and trailer that the monitor does not use
  wire unused_rm_data = |{rm_data[`TAK_ROAD_ITEM_W-1:`TAK_D_SPARE_LSB],
                          rm_data[`TAK_D_SELFTEST:`TAK_D_MON_EN+1],
                          rm_data[`TAK_D_RECOVERY_EN],
                          rm_data[`TAK_D_BITMAP_EN-1:`TAK_RI_DROPPED+1]};

  wire out_free = !valid_reg || local_ready;
  wire is_hdr = (rm_kind == `TAK_K_HDR);
  wire is_trl = (rm_kind == `TAK_K_TRL);
  wire is_road = (rm_kind == `TAK_K_DATA);

  // Headers, and items of an event that sends nothing for them, pass without an output slot
  wire needs_out = is_trl ? end_en_reg : (is_road && mon_en_reg);
  wire accept = rm_valid && !dp_flush && (!needs_out || out_free);
  wire road_word = accept && needs_out && is_road && !bitmap_phase_reg;
  wire bitmap_word = accept && needs_out && is_road && bitmap_phase_reg;
  wire end_word = accept && needs_out && is_trl;
  wire hold_road = road_word && bitmap_en_reg;

  assign rm_ready = accept && !hold_road;

  // Words
  reg [31:0] word;
  always @(*) begin
    word = 32'd0;
    if (end_word) begin
      word[`TAK_MON_TYPE] = `TAK_MON_T_END;
      word[`TAK_ME_TAG]   = tag_reg;
      word[`TAK_ME_ROADS] = road_count_reg;
      word[`TAK_ME_ERROR] = |rm_data[`TAK_EVENT_FLAGS-1:0];
    end else if (bitmap_word) begin
      word[`TAK_MON_TYPE]  = `TAK_MON_T_BITMAP;
      word[`TAK_MB_BITMAP] = rm_data[`TAK_RI_BITMAP];
      word[`TAK_MB_TAG]    = tag_reg;
    end else begin
      word[`TAK_MON_TYPE] = `TAK_MON_T_ROAD;
      word[`TAK_MR_ROAD] = rm_data[`TAK_RI_ROAD];
      word[`TAK_MR_DROPPED] = rm_data[`TAK_RI_DROPPED];
      word[`TAK_MR_TAG] = tag_reg;
      word[`TAK_MR_CHIP] = chip_reg;
      word[`TAK_MR_BITMAP_FOLLOWS] = bitmap_en_reg;
    end
    word[`TAK_MON_PARITY] = ^word;
  end

  wire load = road_word || bitmap_word || end_word;

  // Output register
  always @(posedge clk) begin
    if (!rst_n || dp_flush) begin
      valid_reg <= 1'b0;
    end else if (load) begin
      valid_reg <= 1'b1;
    end else if (local_ready) begin
      valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      data_reg   <= word;
      up_out_reg <= up_reg;
    end
  end

  // Event tracking
  always @(posedge clk) begin
    if (!rst_n) begin
      in_event_reg     <= 1'b0;
      mon_en_reg       <= 1'b0;
      bitmap_en_reg    <= 1'b0;
      end_en_reg       <= 1'b0;
      road_count_reg   <= {COUNT_W{1'b0}};
      bitmap_phase_reg <= 1'b0;
    end else if (dp_flush) begin
      in_event_reg     <= 1'b0;
      bitmap_phase_reg <= 1'b0;
    end else begin
      if (accept && is_hdr) begin
        in_event_reg <= 1'b1;
        mon_en_reg <= rm_data[`TAK_D_MON_EN];
        bitmap_en_reg <= rm_data[`TAK_D_BITMAP_EN];
        end_en_reg     <= rm_data[`TAK_D_MON_EN] || rm_data[`TAK_D_CHAIN_UP] ||
            rm_data[`TAK_D_CHAIN_DOWN];
        road_count_reg <= {COUNT_W{1'b0}};
      end
      if (accept && is_trl) begin
        in_event_reg <= 1'b0;
      end
      // The count holds at its largest value
      if (road_word) begin
        road_count_reg   <= road_count_reg + {{(COUNT_W - 1) {1'b0}}, ~&road_count_reg};
        bitmap_phase_reg <= bitmap_en_reg;
      end
      if (bitmap_word) begin
        bitmap_phase_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (accept && is_hdr) begin
      tag_reg  <= rm_data[`TAK_D_TAG];
      chip_reg <= rm_data[`TAK_D_CHAIN_ID];
      up_reg   <= rm_data[`TAK_D_CHAIN_UP];
    end
  end

  assign local_valid = valid_reg;
  assign local_data = data_reg;
  assign local_up = up_out_reg;
  assign idle = !in_event_reg && !valid_reg;

endmodule
