// Track FIFO of the fitter, two writes and two reads per cycle from two register-file banks
//
// Ring entry n is kept in bank n[0] at word n[PTR_W-1:1], so the two items of a cycle always fall
// into different banks and each bank takes at most one write and one read per cycle. Every item
// is written to its bank. Per bank, a head register holds a copy of the bank's oldest item and the
// item after it sits in a next register or in the bank's read data, so the two oldest items show
// at the output in the cycle after their write, with the timing of a flop array.
module tak_fit_trkfifo #(
    parameter WIDTH   = 258,
    parameter DEPTH   = 64,
    parameter PTR_W   = 6,
    parameter COUNT_W = 7
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               clear_next,
    input  wire [        1:0] wr_en,
    input  wire [  WIDTH-1:0] wr_data0,
    input  wire [  WIDTH-1:0] wr_data1,
    output wire [        1:0] rd_valid,
    input  wire [        1:0] rd_ready,
    output wire [  WIDTH-1:0] rd_data0,
    output wire [  WIDTH-1:0] rd_data1,
    output wire [COUNT_W-1:0] count
);

  // Entry 1 of either side is used only together with entry 0, so the write and read pointers
  // advance by 0, 1 or 2 and slot 0 always lands first in order. DEPTH must be a power of two.
  // The writer is credit based and never writes into a full FIFO.
  localparam BANK_DEPTH = DEPTH / 2;
  localparam BANK_AW = PTR_W - 1;
  localparam BANK_COUNT_W = COUNT_W - 1;
  localparam [BANK_AW-1:0] THIRD = 2;
  localparam [BANK_COUNT_W-1:0] ONE = 1;
  localparam [BANK_COUNT_W-1:0] TWO = 2;
  localparam [BANK_COUNT_W-1:0] THREE = 3;

  // Registered clear
  reg clear_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      clear_reg <= 1'b0;
    end else begin
      clear_reg <= clear_next;
    end
  end

  reg  [    PTR_W-1:0] wr_ptr_reg;
  reg  [    PTR_W-1:0] rd_ptr_reg;
  reg  [  COUNT_W-1:0] count_reg;

  wire [          1:0] push = {wr_en[1] & wr_en[0], wr_en[0]};
  wire [          1:0] pop = rd_valid & rd_ready & {rd_ready[0], 1'b1};
  wire [          1:0] push_count = {1'b0, push[0]} + {1'b0, push[1]};
  wire [          1:0] pop_count = {1'b0, pop[0]} + {1'b0, pop[1]};

  // Bank ports, bank b in bits b
  wire [          1:0] bank_write;
  wire [          1:0] bank_read;
  wire [2*BANK_AW-1:0] bank_wr_addr;
  wire [2*BANK_AW-1:0] bank_rd_addr;
  wire [    WIDTH-1:0] head_data                                       [0:1];

  assign rd_valid[0] = (count_reg != {COUNT_W{1'b0}});
  assign rd_valid[1] = (count_reg > {{(COUNT_W - 1) {1'b0}}, 1'b1});
  assign rd_data0    = rd_ptr_reg[0] ? head_data[1] : head_data[0];
  assign rd_data1    = rd_ptr_reg[0] ? head_data[0] : head_data[1];
  assign count       = count_reg;

  // Banks
  genvar b;
  generate
    for (b = 0; b < 2; b = b + 1) begin : g_bank
      localparam [0:0] PARITY = b;
      wire first_wr = (wr_ptr_reg[0] == PARITY);
      wire first_rd = (rd_ptr_reg[0] == PARITY);
      wire [BANK_AW-1:0] wr_word = wr_ptr_reg[PTR_W-1:1]
                                 + {{(BANK_AW - 1) {1'b0}}, wr_ptr_reg[0] & !first_wr};
      wire [BANK_AW-1:0] head_word = rd_ptr_reg[PTR_W-1:1]
                                   + {{(BANK_AW - 1) {1'b0}}, rd_ptr_reg[0] & !first_rd};
      wire [WIDTH-1:0] wr_data = first_wr ? wr_data0 : wr_data1;
      wire push_one = first_wr ? push[0] : push[1];
      wire pop_one = first_rd ? pop[0] : pop[1];

      // The bank of the oldest entry holds the odd one of an odd count
      wire [BANK_COUNT_W-1:0] held = count_reg[COUNT_W-1:1]
                                   + {{(BANK_COUNT_W - 1) {1'b0}}, first_rd & count_reg[0]};
      wire [BANK_COUNT_W-1:0] left = held - {{(BANK_COUNT_W - 1) {1'b0}}, pop_one};
      wire has_next = (held >= TWO);
      wire has_third = (held >= THREE);

      reg [WIDTH-1:0] head_reg;
      reg [WIDTH-1:0] next_reg;
      reg next_in_ram_reg;
      wire [WIDTH-1:0] ram_data;
      wire [WIDTH-1:0] next_data = next_in_ram_reg ? ram_data : next_reg;

      // The third item of the bank is read in every cycle it exists, so it is ready in the read
      // data should the head pop. An item written in the cycle before cannot be read yet and
      // goes to the next register instead.
      assign bank_write[b] = push_one;
      assign bank_read[b] = has_third;
      assign bank_wr_addr[b*BANK_AW+:BANK_AW] = wr_word;
      assign bank_rd_addr[b*BANK_AW+:BANK_AW] = head_word + THIRD;
      assign head_data[b] = head_reg;

      tak_ram_1r1w #(
          .WIDTH (WIDTH),
          .DEPTH (BANK_DEPTH),
          .ADDR_W(BANK_AW)
      ) u_ram (
          .clk    (clk),
          .wr_en  (bank_write[b]),
          .wr_addr(bank_wr_addr[b*BANK_AW+:BANK_AW]),
          .wr_data(wr_data),
          .rd_en  (bank_read[b]),
          .rd_addr(bank_rd_addr[b*BANK_AW+:BANK_AW]),
          .rd_data(ram_data)
      );

      // Prefetch registers
      always @(posedge clk) begin
        if (pop_one && has_next) begin
          head_reg <= next_data;
        end else if (push_one && (left == {BANK_COUNT_W{1'b0}})) begin
          head_reg <= wr_data;
        end
      end

      always @(posedge clk) begin
        if (!pop_one && has_next) begin
          next_reg <= next_data;
        end else if (push_one && (left == ONE)) begin
          next_reg <= wr_data;
        end
      end

      always @(posedge clk) begin
        if (!rst_n || clear_reg) begin
          next_in_ram_reg <= 1'b0;
        end else begin
          next_in_ram_reg <= pop_one && has_third;
        end
      end
    end
  endgenerate

  // Pointers and count
  always @(posedge clk) begin
    if (!rst_n || clear_reg) begin
      wr_ptr_reg <= {PTR_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
      count_reg  <= {COUNT_W{1'b0}};
    end else begin
      wr_ptr_reg <= wr_ptr_reg + {{(PTR_W - 2) {1'b0}}, push_count};
      rd_ptr_reg <= rd_ptr_reg + {{(PTR_W - 2) {1'b0}}, pop_count};
      count_reg  <= count_reg + {{(COUNT_W - 2) {1'b0}}, push_count}
                              - {{(COUNT_W - 2) {1'b0}}, pop_count};
    end
  end

endmodule
