// One layer's input FIFO. Words sit in a one-read one-write RAM, and a
// three-word prefetch in flops holds the head. A RAM read is started whenever
// the prefetch plus the read in flight hold at most two words, so the head can
// be popped every cycle without the pop feeding the RAM read enable.
`include "tak_defs.vh"

module tak_ingress_fifo #(
    parameter FIFO_DEPTH = `TAK_FIFO_DEPTH,
    parameter ADDR_W     = 9,
    parameter COUNT_W    = 10,
    parameter WORD_W     = 42
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              clear,
    input  wire              push,
    input  wire [WORD_W-1:0] push_word,
    output wire              head_valid,
    output wire [WORD_W-1:0] head_word,
    input  wire              pop,
    output wire              empty
);

  localparam PREFETCH_DEPTH = 3;
  localparam PREFETCH_CNT_W = 2;

  reg [ADDR_W-1:0] wr_ptr_reg;
  reg [ADDR_W-1:0] rd_ptr_reg;
  reg [COUNT_W-1:0] ram_count_reg;
  reg inflight_reg;

  wire [PREFETCH_CNT_W-1:0] prefetch_count;
  wire [WORD_W-1:0] ram_rd_data;
  // The read rule keeps the prefetch from overflowing, so its ready is only checked
  wire unused_prefetch_ready;

  // read when the prefetch has room for the read in flight and this one
  wire [PREFETCH_CNT_W:0] prefetch_claim = {1'b0, prefetch_count} + {{PREFETCH_CNT_W{1'b0}}, inflight_reg};
  wire rd_issue = (ram_count_reg != {COUNT_W{1'b0}}) && (prefetch_claim < PREFETCH_DEPTH);

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      wr_ptr_reg    <= {ADDR_W{1'b0}};
      rd_ptr_reg    <= {ADDR_W{1'b0}};
      ram_count_reg <= {COUNT_W{1'b0}};
      inflight_reg  <= 1'b0;
    end else begin
      if (push) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
      if (rd_issue) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
      case ({
        push, rd_issue
      })
        2'b10:   ram_count_reg <= ram_count_reg + 1'b1;
        2'b01:   ram_count_reg <= ram_count_reg - 1'b1;
        default: ram_count_reg <= ram_count_reg;
      endcase
      inflight_reg <= rd_issue;
    end
  end

  tak_ram_1r1w #(
      .WIDTH (WORD_W),
      .DEPTH (FIFO_DEPTH),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (push),
      .wr_addr(wr_ptr_reg),
      .wr_data(push_word),
      .rd_en  (rd_issue),
      .rd_addr(rd_ptr_reg),
      .rd_data(ram_rd_data)
  );

  tak_fifo #(
      .WIDTH  (WORD_W),
      .DEPTH  (PREFETCH_DEPTH),
      .COUNT_W(PREFETCH_CNT_W)
  ) u_prefetch (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (clear),
      .s_valid(inflight_reg),
      .s_ready(unused_prefetch_ready),
      .s_data (ram_rd_data),
      .m_valid(head_valid),
      .m_ready(pop),
      .m_data (head_word),
      .count  (prefetch_count)
  );

  assign empty = (ram_count_reg == {COUNT_W{1'b0}}) && !inflight_reg && !head_valid;

endmodule
