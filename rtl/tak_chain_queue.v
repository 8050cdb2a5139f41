`include "tak_defs.vh"

// Chain queue: one-read one-write RAM with a four-word prefetch whose first two words are shown.
// Words written without commit stay invisible to the read side until a later commit, and a
// discard drops them again, so the upstream side can write a road word before its bitmap word.
// At most one word may wait for its commit.
module tak_chain_queue #(
    parameter WIDTH   = 32,
    parameter DEPTH   = `TAK_CHAIN_LOCAL_DEPTH,
    parameter ADDR_W  = $clog2(DEPTH),
    parameter COUNT_W = ADDR_W + 1
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               clear,
    // Write side
    input  wire               push,
    input  wire [  WIDTH-1:0] push_data,
    input  wire               discard,
    input  wire               commit,
    output wire               full,
    output wire [COUNT_W-1:0] count,
    output wire               visible_empty,
    // Head
    output wire               head_valid,
    output wire [  WIDTH-1:0] head_data,
    output wire               next_valid,
    output wire [  WIDTH-1:0] next_data,
    input  wire               pop_one,
    input  wire               pop_two
);

  localparam PREFETCH_DEPTH = 4;

  // The pointers wrap at 2^ADDR_W and a RAM line holds two words, so any other depth names a
  // module that does not exist
  generate
    if (DEPTH < 4 || DEPTH != (1 << ADDR_W) || DEPTH >= (1 << COUNT_W)) begin : g_depth_check
      tak_chain_queue_depth_must_be_a_power_of_two u_depth_check ();
    end
  endgenerate

  reg [ADDR_W-1:0] wr_ptr_reg;
  reg [ADDR_W-1:0] visible_ptr_reg;
  reg [ADDR_W-1:0] rd_ptr_reg;
  reg [COUNT_W-1:0] count_reg;
  reg [COUNT_W-1:0] pending_reg;
  reg [COUNT_W-1:0] ram_count_reg;
  reg inflight_reg;
  reg [WIDTH-1:0] even_word_reg;
  reg rd_odd_reg;

  reg [WIDTH-1:0] prefetch_reg[0:PREFETCH_DEPTH-1];
  reg [1:0] prefetch_rd_reg;
  reg [2:0] prefetch_count_reg;

  wire [2*WIDTH-1:0] ram_rd_line;

  // Write side
  wire [ADDR_W-1:0] wr_addr = discard ? visible_ptr_reg : wr_ptr_reg;
  wire [ADDR_W-1:0] wr_ptr_next = wr_addr + {{(ADDR_W - 1) {1'b0}}, push};
  wire [COUNT_W-1:0] kept_pending = discard ? {COUNT_W{1'b0}} : pending_reg;
  wire [COUNT_W-1:0] dropped_pending = discard ? pending_reg : {COUNT_W{1'b0}};
  wire [COUNT_W-1:0] push_count = {{(COUNT_W - 1) {1'b0}}, push};
  wire [COUNT_W-1:0] committed = commit ? kept_pending + push_count : {COUNT_W{1'b0}};

  // Read side
  wire [2:0] prefetch_claim = prefetch_count_reg + {2'b00, inflight_reg};
  wire rd_issue = (ram_count_reg != {COUNT_W{1'b0}}) && (prefetch_claim < PREFETCH_DEPTH);
  wire [2:0] pop_count = pop_two ? 3'd2 : {2'b00, pop_one};
  wire [COUNT_W-1:0] pop_words = {{(COUNT_W - 3) {1'b0}}, pop_count};
  wire [COUNT_W-1:0] issue_count = {{(COUNT_W - 1) {1'b0}}, rd_issue};

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      wr_ptr_reg      <= {ADDR_W{1'b0}};
      visible_ptr_reg <= {ADDR_W{1'b0}};
      rd_ptr_reg      <= {ADDR_W{1'b0}};
      count_reg       <= {COUNT_W{1'b0}};
      pending_reg     <= {COUNT_W{1'b0}};
      ram_count_reg   <= {COUNT_W{1'b0}};
      inflight_reg    <= 1'b0;
    end else begin
      wr_ptr_reg <= wr_ptr_next;
      if (commit) begin
        visible_ptr_reg <= wr_ptr_next;
        pending_reg     <= {COUNT_W{1'b0}};
      end else begin
        pending_reg <= kept_pending + push_count;
      end
      count_reg <= count_reg - dropped_pending + push_count - pop_words;
      ram_count_reg <= ram_count_reg + committed - issue_count;
      if (rd_issue) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
      inflight_reg <= rd_issue;
    end
  end

  // Two words per RAM line, always written whole. The wrapper would fold a narrow array the same
  // way but pick the word through the write mask, one net of WIDTH loads per macro, which
  // synthesis leaves unbuffered and which missed the clock by over 10 ns at 2,048 words. Instead
  // we hold the even word of the line and write it again beside the odd word. The held word is
  // still right after a discard because only one word can be pending.
  always @(posedge clk) begin
    if (push && !wr_addr[0]) begin
      even_word_reg <= push_data;
    end
    if (rd_issue) begin
      rd_odd_reg <= rd_ptr_reg[0];
    end
  end

  wire [2*WIDTH-1:0] wr_line = {push_data, wr_addr[0] ? even_word_reg : push_data};
  wire [WIDTH-1:0] ram_rd_data = rd_odd_reg ? ram_rd_line[2*WIDTH-1:WIDTH] : ram_rd_line[WIDTH-1:0];

  tak_ram_1r1w #(
      .WIDTH (2 * WIDTH),
      .DEPTH (DEPTH / 2),
      .ADDR_W(ADDR_W - 1)
  ) u_ram (
      .clk    (clk),
      .wr_en  (push && !clear),
      .wr_addr(wr_addr[ADDR_W-1:1]),
      .wr_data(wr_line),
      .rd_en  (rd_issue),
      .rd_addr(rd_ptr_reg[ADDR_W-1:1]),
      .rd_data(ram_rd_line)
  );

  // Prefetch
  wire [1:0] prefetch_wr = prefetch_rd_reg + prefetch_count_reg[1:0];

  always @(posedge clk) begin
    if (inflight_reg) begin
      prefetch_reg[prefetch_wr] <= ram_rd_data;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      prefetch_rd_reg    <= 2'd0;
      prefetch_count_reg <= 3'd0;
    end else begin
      prefetch_rd_reg    <= prefetch_rd_reg + pop_count[1:0];
      prefetch_count_reg <= prefetch_count_reg + {2'b00, inflight_reg} - pop_count;
    end
  end

  assign head_valid = (prefetch_count_reg != 3'd0);
  assign next_valid = (prefetch_count_reg > 3'd1);
  assign head_data = prefetch_reg[prefetch_rd_reg];
  assign next_data = prefetch_reg[prefetch_rd_reg+2'd1];

  assign full = (count_reg == DEPTH[COUNT_W-1:0]);
  assign count = count_reg;
  assign visible_empty = (count_reg == pending_reg);

endmodule
