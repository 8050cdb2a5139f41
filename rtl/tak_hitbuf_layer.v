// One layer of the hit buffer: two pages, each with a bucket head RAM and
// two copies of the hit store. A hit is inserted at the head of its bucket by a
// read-modify-write of the head RAM, with a bypass for a hit of the same bucket
// in the cycle before, and its next-but-one pointer is the old second pointer.
`include "tak_defs.vh"


module tak_hitbuf_layer (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      clear_next,
    // insertion, one hit per cycle
    input  wire                      wr_valid,
    input  wire                      wr_page,
    input  wire [ `TAK_BUCKET_W-1:0] wr_bucket,
    input  wire [   `TAK_HIDX_W-1:0] wr_addr,
    input  wire [     `TAK_SS_W-1:0] wr_ss,
    input  wire [  `TAK_COORD_W-1:0] wr_coord,
    input  wire                      page_release_0,
    input  wire                      page_release_1,
    // bucket head read
    input  wire                      head_rd_en,
    input  wire                      head_rd_page,
    input  wire [ `TAK_BUCKET_W-1:0] head_rd_bucket,
    output wire [`TAK_HB_HEAD_W-1:0] head_rd_data,
    // hit reads, copy a and copy b
    input  wire                      hit_rd_en_a,
    input  wire                      hit_rd_page_a,
    input  wire [   `TAK_HIDX_W-1:0] hit_rd_addr_a,
    output wire [ `TAK_HB_HIT_W-1:0] hit_rd_data_a,
    input  wire                      hit_rd_en_b,
    input  wire                      hit_rd_page_b,
    input  wire [   `TAK_HIDX_W-1:0] hit_rd_addr_b,
    output wire [ `TAK_HB_HIT_W-1:0] hit_rd_data_b,
    output wire                      busy
);

  localparam HEAD_W = `TAK_HB_HEAD_W;
  localparam HIT_W = `TAK_HB_HIT_W;
  localparam PTR_W = `TAK_HIDX_W;
  localparam BUCKETS = `TAK_BUCKETS;
  localparam HITS = `TAK_HITS_PER_LAYER;

  // Head word fields
  localparam H_PTR0_LSB = 0;
  localparam H_V0 = 8;
  localparam H_PTR1_LSB = 9;
  localparam H_V1 = 17;

  // Registered clear
  reg clear_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      clear_reg <= 1'b0;
    end else begin
      clear_reg <= clear_next;
    end
  end

  // Stage 1 of insertion (head data returned)
  reg s1_valid_reg;
  reg s1_page_reg;
  reg [`TAK_BUCKET_W-1:0] s1_bucket_reg;
  reg [PTR_W-1:0] s1_addr_reg;
  reg [`TAK_SS_W-1:0] s1_ss_reg;
  reg [`TAK_COORD_W-1:0] s1_coord_reg;

  // Last head written, for the back-to-back bypass
  reg last_valid_reg;
  reg last_page_reg;
  reg [`TAK_BUCKET_W-1:0] last_bucket_reg;
  reg [HEAD_W-1:0] last_head_reg;

  // Bucket valid bits per page
  reg [BUCKETS-1:0] bucket_valid_reg[0:1];

  // Comb read side state
  reg head_page_q_reg;
  reg head_valid_q_reg;
  reg hit_page_a_q_reg;
  reg hit_page_b_q_reg;

  wire [HEAD_W-1:0] head_ram_rd_data[0:1];
  wire [HIT_W-1:0] hit_ram_rd_data_a[0:1];
  wire [HIT_W-1:0] hit_ram_rd_data_b[0:1];

  // Old head of the bucket being inserted
  wire s1_bucket_seen = bucket_valid_reg[s1_page_reg][s1_bucket_reg];
  wire s1_bypass = last_valid_reg && (last_page_reg == s1_page_reg) &&
      (last_bucket_reg == s1_bucket_reg);
  reg [HEAD_W-1:0] old_head;
  always @(*) begin
    if (s1_bypass) begin
      old_head = last_head_reg;
    end else if (s1_bucket_seen) begin
      old_head = head_ram_rd_data[s1_page_reg];
    end else begin
      old_head = {HEAD_W{1'b0}};
    end
  end

  wire [HEAD_W-1:0] new_head = {old_head[H_V0], old_head[H_PTR0_LSB+:PTR_W], 1'b1, s1_addr_reg};
  wire [HIT_W-1:0] new_hit = {old_head[H_V1], old_head[H_PTR1_LSB+:PTR_W], s1_ss_reg, s1_coord_reg};

  // Insertion pipeline
  always @(posedge clk) begin
    if (!rst_n || clear_reg) begin
      s1_valid_reg   <= 1'b0;
      last_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg   <= wr_valid;
      last_valid_reg <= s1_valid_reg;
    end
  end

  always @(posedge clk) begin
    s1_page_reg   <= wr_page;
    s1_bucket_reg <= wr_bucket;
    s1_addr_reg   <= wr_addr;
    s1_ss_reg     <= wr_ss;
    s1_coord_reg  <= wr_coord;
    if (s1_valid_reg) begin
      last_page_reg   <= s1_page_reg;
      last_bucket_reg <= s1_bucket_reg;
      last_head_reg   <= new_head;
    end
  end

  // Bucket valid bits, cleared in one cycle at page release
  always @(posedge clk) begin
    if (!rst_n || clear_reg) begin
      bucket_valid_reg[0] <= {BUCKETS{1'b0}};
      bucket_valid_reg[1] <= {BUCKETS{1'b0}};
    end else begin
      if (page_release_0) begin
        bucket_valid_reg[0] <= {BUCKETS{1'b0}};
      end
      if (page_release_1) begin
        bucket_valid_reg[1] <= {BUCKETS{1'b0}};
      end
      if (s1_valid_reg) begin
        bucket_valid_reg[s1_page_reg][s1_bucket_reg] <= 1'b1;
      end
    end
  end

  // Read side registers
  always @(posedge clk) begin
    if (head_rd_en) begin
      head_page_q_reg  <= head_rd_page;
      head_valid_q_reg <= bucket_valid_reg[head_rd_page][head_rd_bucket];
    end
    if (hit_rd_en_a) begin
      hit_page_a_q_reg <= hit_rd_page_a;
    end
    if (hit_rd_en_b) begin
      hit_page_b_q_reg <= hit_rd_page_b;
    end
  end

  assign head_rd_data  = head_valid_q_reg ? head_ram_rd_data[head_page_q_reg] : {HEAD_W{1'b0}};
  assign hit_rd_data_a = hit_ram_rd_data_a[hit_page_a_q_reg];
  assign hit_rd_data_b = hit_ram_rd_data_b[hit_page_b_q_reg];

  // RAMs per page. The writer reads the head RAM of the page being filled and
  // comb reads the page being read out, so each read port has one user at a time.
  genvar p;
  generate
    for (p = 0; p < 2; p = p + 1) begin : g_page
      wire wr_here = s1_valid_reg && (s1_page_reg == p);
      wire head_wr_rd = wr_valid && (wr_page == p);
      wire head_comb_rd = head_rd_en && (head_rd_page == p);

      tak_ram_1r1w #(
          .WIDTH (HEAD_W),
          .DEPTH (BUCKETS),
          .ADDR_W(`TAK_BUCKET_W)
      ) u_head (
          .clk    (clk),
          .wr_en  (wr_here),
          .wr_addr(s1_bucket_reg),
          .wr_data(new_head),
          .rd_en  (head_wr_rd || head_comb_rd),
          .rd_addr(head_wr_rd ? wr_bucket : head_rd_bucket),
          .rd_data(head_ram_rd_data[p])
      );

      tak_ram_1r1w #(
          .WIDTH (HIT_W),
          .DEPTH (HITS),
          .ADDR_W(PTR_W)
      ) u_hit_a (
          .clk    (clk),
          .wr_en  (wr_here),
          .wr_addr(s1_addr_reg),
          .wr_data(new_hit),
          .rd_en  (hit_rd_en_a && (hit_rd_page_a == p)),
          .rd_addr(hit_rd_addr_a),
          .rd_data(hit_ram_rd_data_a[p])
      );

      tak_ram_1r1w #(
          .WIDTH (HIT_W),
          .DEPTH (HITS),
          .ADDR_W(PTR_W)
      ) u_hit_b (
          .clk    (clk),
          .wr_en  (wr_here),
          .wr_addr(s1_addr_reg),
          .wr_data(new_hit),
          .rd_en  (hit_rd_en_b && (hit_rd_page_b == p)),
          .rd_addr(hit_rd_addr_b),
          .rd_data(hit_ram_rd_data_b[p])
      );
    end
  endgenerate

  assign busy = s1_valid_reg;

endmodule
