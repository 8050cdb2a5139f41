// Monitor output stage: a four-word buffer that takes a whole packet per push, and the m_mon
// register behind it
module tak_chain_out (
    input  wire        clk,
    input  wire        rst_n,
    // From the merge, word_0 first
    input  wire        push,
    input  wire        push_two,
    input  wire [33:0] word_0,
    input  wire [33:0] word_1,
    output wire        room,
    output wire        empty,
    output wire        drained,
    // Monitor port
    output wire [31:0] m_mon_tdata,
    output wire        m_mon_tlast,
    output wire        m_mon_tvalid,
    input  wire        m_mon_tready,
    output wire        m_mon_upstream
);

  reg [33:0] buffer_reg[0:3];
  reg [1:0] rd_reg;
  reg [2:0] count_reg;

  reg [31:0] tdata_reg;
  reg tlast_reg;
  reg upstream_reg;
  reg tvalid_reg;

  wire [1:0] wr_0 = rd_reg + count_reg[1:0];
  wire [1:0] wr_1 = wr_0 + 2'd1;
  wire load = (count_reg != 3'd0) && (!tvalid_reg || m_mon_tready);
  wire [2:0] push_count = push ? (push_two ? 3'd2 : 3'd1) : 3'd0;

  always @(posedge clk) begin
    if (push) begin
      buffer_reg[wr_0] <= word_0;
    end
    if (push && push_two) begin
      buffer_reg[wr_1] <= word_1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_reg    <= 2'd0;
      count_reg <= 3'd0;
    end else begin
      rd_reg    <= rd_reg + {1'b0, load};
      count_reg <= count_reg + push_count - {2'b00, load};
    end
  end

  // Port register
  always @(posedge clk) begin
    if (!rst_n) begin
      tvalid_reg <= 1'b0;
    end else if (load) begin
      tvalid_reg <= 1'b1;
    end else if (m_mon_tready) begin
      tvalid_reg <= 1'b0;
    end
  end

  // tlast is reset with tvalid, so every control output is known from the first cycle after reset
  always @(posedge clk) begin
    if (!rst_n) begin
      tlast_reg <= 1'b0;
    end else if (load) begin
      tlast_reg <= buffer_reg[rd_reg][32];
    end
  end

  always @(posedge clk) begin
    if (load) begin
      {upstream_reg, tdata_reg} <= {buffer_reg[rd_reg][33], buffer_reg[rd_reg][31:0]};
    end
  end

  assign room = (count_reg < 3'd3);
  assign empty = (count_reg == 3'd0) && !tvalid_reg;
  assign drained = (count_reg == 3'd0) && (!tvalid_reg || m_mon_tready);

  assign m_mon_tdata = tdata_reg;
  assign m_mon_tlast = tlast_reg;
  // The port is quiet from the first cycle of a reset, before the register clears
  assign m_mon_tvalid = tvalid_reg && rst_n;
  assign m_mon_upstream = upstream_reg;

endmodule
