`include "tak_defs.vh"

// Monitor formatter. Each road from rw becomes a road word on m_mon, followed by a
// bitmap word when the event's bitmap enable is set, and the trailer becomes the
// end-event word with tlast. Events with monitor enable clear are consumed silently.
// A flush leaves the output register alone and closes a frame that has already put
// a word on the port with a flushed end-event word.
module tak_mon (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        dp_flush,
    output wire                        idle,
    // Roads from rw
    input  wire                        rm_valid,
    output wire                        rm_ready,
    input  wire [     `TAK_KIND_W-1:0] rm_kind,
    input  wire [`TAK_ROAD_ITEM_W-1:0] rm_data,
    // Monitor port
    output wire [                31:0] m_mon_tdata,
    output wire                        m_mon_tvalid,
    input  wire                        m_mon_tready,
    output wire                        m_mon_tlast,
    output wire                        mon_flush_busy
);

  localparam COUNT_W = 13;

  // Event state
  reg in_event_reg;
  reg mon_en_reg;
  reg bitmap_en_reg;
  reg [`TAK_TAG_W-1:0] tag_reg;
  reg [COUNT_W-1:0] road_count_reg;
  reg frame_open_reg;
  reg bitmap_phase_reg;

  // Flush state
  reg flush_busy_reg;
  reg close_reg;

  // Output register
  reg [31:0] tdata_reg;
  reg tvalid_reg;
  reg tlast_reg;

  // Fields of the road item, descriptor and trailer that the monitor does not use
  wire unused_rm_data = |{rm_data[`TAK_ROAD_ITEM_W-1:`TAK_D_MON_EN+1],
                          rm_data[`TAK_D_RECOVERY_EN],
                          rm_data[`TAK_D_BITMAP_EN-1:`TAK_RI_DROPPED+1]};

  wire out_free = !tvalid_reg || m_mon_tready;
  wire is_hdr = (rm_kind == `TAK_K_HDR);
  wire is_trl = (rm_kind == `TAK_K_TRL);
  wire is_road = (rm_kind == `TAK_K_DATA);

  // Headers and disabled events pass without a port slot
  wire needs_port = mon_en_reg && !is_hdr;
  wire accept = rm_valid && !dp_flush && !flush_busy_reg && (!needs_port || out_free);
  wire road_word = accept && needs_port && is_road && !bitmap_phase_reg;
  wire bitmap_word = accept && needs_port && is_road && bitmap_phase_reg;
  wire end_word = accept && needs_port && is_trl;
  wire close_word = flush_busy_reg && close_reg && out_free;
  wire hold_road = road_word && bitmap_en_reg;

  assign rm_ready = accept && !hold_road;

  // Words
  reg [31:0] word;
  always @(*) begin
    word = 32'd0;
    if (close_word) begin
      word[`TAK_MON_TYPE] = `TAK_MON_T_END;
      word[`TAK_ME_TAG] = tag_reg;
      word[`TAK_ME_ROADS] = road_count_reg;
      word[`TAK_ME_FLUSHED] = 1'b1;
    end else if (end_word) begin
      word[`TAK_MON_TYPE] = `TAK_MON_T_END;
      word[`TAK_ME_TAG]   = tag_reg;
      word[`TAK_ME_ROADS] = road_count_reg;
      word[`TAK_ME_ERROR] = |rm_data[`TAK_EVENT_FLAGS-1:0];
    end else if (bitmap_word) begin
      word[`TAK_MON_TYPE]  = `TAK_MON_T_BITMAP;
      word[`TAK_MB_BITMAP] = rm_data[`TAK_RI_BITMAP];
    end else begin
      word[`TAK_MON_TYPE] = `TAK_MON_T_ROAD;
      word[`TAK_MR_ROAD] = rm_data[`TAK_RI_ROAD];
      word[`TAK_MR_DROPPED] = rm_data[`TAK_RI_DROPPED];
      word[`TAK_MR_TAG] = tag_reg;
    end
  end

  wire load = road_word || bitmap_word || end_word || close_word;

  // Output register, never cleared by a flush
  always @(posedge clk) begin
    if (!rst_n) begin
      tvalid_reg <= 1'b0;
      tlast_reg  <= 1'b0;
    end else if (load) begin
      tvalid_reg <= 1'b1;
      tlast_reg  <= end_word || close_word;
    end else if (m_mon_tready) begin
      tvalid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      tdata_reg <= word;
    end
  end

  // Event tracking
  always @(posedge clk) begin
    if (!rst_n) begin
      in_event_reg     <= 1'b0;
      mon_en_reg       <= 1'b0;
      bitmap_en_reg    <= 1'b0;
      road_count_reg   <= {COUNT_W{1'b0}};
      frame_open_reg   <= 1'b0;
      bitmap_phase_reg <= 1'b0;
    end else if (dp_flush) begin
      in_event_reg     <= 1'b0;
      bitmap_phase_reg <= 1'b0;
    end else begin
      if (accept && is_hdr) begin
        in_event_reg   <= 1'b1;
        mon_en_reg     <= rm_data[`TAK_D_MON_EN];
        bitmap_en_reg  <= rm_data[`TAK_D_BITMAP_EN];
        road_count_reg <= {COUNT_W{1'b0}};
      end
      if (accept && is_trl) begin
        in_event_reg <= 1'b0;
      end
      if (road_word) begin
        road_count_reg   <= road_count_reg + 1'b1;
        frame_open_reg   <= 1'b1;
        bitmap_phase_reg <= bitmap_en_reg;
      end
      if (bitmap_word) begin
        bitmap_phase_reg <= 1'b0;
      end
      if (end_word || close_word) begin
        frame_open_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (accept && is_hdr) begin
      tag_reg <= rm_data[`TAK_D_TAG];
    end
  end

  // Flush: close an open frame, then wait for the port to drain
  always @(posedge clk) begin
    if (!rst_n) begin
      flush_busy_reg <= 1'b0;
      close_reg      <= 1'b0;
    end else if (dp_flush) begin
      flush_busy_reg <= 1'b1;
      close_reg      <= frame_open_reg;
    end else if (flush_busy_reg) begin
      if (close_word) begin
        close_reg <= 1'b0;
      end else if (!close_reg && (!tvalid_reg || m_mon_tready)) begin
        flush_busy_reg <= 1'b0;
      end
    end
  end

  assign m_mon_tdata = tdata_reg;
  // The port is quiet from the first cycle of a reset, before the register clears
  assign m_mon_tvalid = tvalid_reg && rst_n;
  assign m_mon_tlast = tlast_reg;
  assign mon_flush_busy = dp_flush || flush_busy_reg;
  assign idle = !in_event_reg && !tvalid_reg && !flush_busy_reg;

endmodule
