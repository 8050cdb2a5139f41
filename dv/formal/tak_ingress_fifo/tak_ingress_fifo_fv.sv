// Layer FIFO harness. The port pushes only while the words held stay within FIFO_DEPTH, and
// the read side pops only a valid head.
module tak_ingress_fifo_fv #(
    parameter int FIFO_DEPTH = 8,
    parameter int ADDR_W     = 3,
    parameter int COUNT_W    = 4,
    parameter int WORD_W     = 1
) (
    input wire              clk,
    input wire              rst_n,
    input wire              clear,
    input wire              push,
    input wire [WORD_W-1:0] push_word,
    input wire              pop,
    input wire              pick
);

  wire              head_valid;
  wire [WORD_W-1:0] head_word;
  wire              empty;

  tak_ingress_fifo #(
      .FIFO_DEPTH(FIFO_DEPTH),
      .ADDR_W    (ADDR_W),
      .COUNT_W   (COUNT_W),
      .WORD_W    (WORD_W)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .push      (push),
      .push_word (push_word),
      .head_valid(head_valid),
      .head_word (head_word),
      .pop       (pop),
      .empty     (empty)
  );

  tak_ingress_fifo_ref_chk #(
      .FIFO_DEPTH(FIFO_DEPTH),
      .COUNT_W   (COUNT_W),
      .WORD_W    (WORD_W)
  ) u_chk (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .push      (push),
      .push_word (push_word),
      .head_valid(head_valid),
      .head_word (head_word),
      .pop       (pop),
      .empty     (empty),
      .pick      (pick)
  );

  // Lemmas on the RAM pointers, the prefetch and the place of the tracked word, so that
  // k-induction closes at a small depth
  wire [1:0] prefetch_count = u_fifo.prefetch_count;
  wire [1:0] prefetch_rd = u_fifo.u_prefetch.rd_ptr_reg;
  wire [1:0] prefetch_wr = u_fifo.u_prefetch.wr_ptr_reg;
  wire inflight = u_fifo.inflight_reg;
  wire [COUNT_W:0] in_ram = u_chk.ahead_reg - prefetch_count - inflight;
  wire [ADDR_W-1:0] ram_slot = u_fifo.rd_ptr_reg + in_ram[ADDR_W-1:0];
  wire [1:0] prefetch_slot = (prefetch_rd + u_chk.ahead_reg[1:0]) % 3;

  always @(posedge clk) begin
    if (rst_n && !clear) begin
      assert (u_fifo.ram_count_reg <= FIFO_DEPTH);
      assert (u_fifo.wr_ptr_reg == u_fifo.rd_ptr_reg + u_fifo.ram_count_reg[ADDR_W-1:0]);
      assert (u_fifo.ram_count_reg + prefetch_count + inflight == u_chk.held_reg);
      assert (prefetch_count + inflight <= 3);
      assert (prefetch_rd < 3 && prefetch_wr < 3);
      assert (prefetch_wr == (prefetch_rd + prefetch_count) % 3);
      if (u_chk.wait_reg != 2'd0) assert (head_valid || inflight);
      if (u_chk.wait_reg == 2'd2) assert (head_valid);
      if (u_chk.tracking_reg) begin
        if (u_chk.ahead_reg < prefetch_count)
          assert (u_fifo.u_prefetch.mem_reg[prefetch_slot] == u_chk.tracked_reg);
        else if (u_chk.ahead_reg == prefetch_count && inflight)
          assert (u_fifo.u_ram.g_flops.u_model.rd_data_reg == u_chk.tracked_reg);
        else
          assert (u_fifo.u_ram.g_flops.u_model.mem_reg[ram_slot] == u_chk.tracked_reg);
      end
    end
  end

  // Environment
  reg first_reg = 1'b1;
  always @(posedge clk) first_reg <= 1'b0;

  always @(posedge clk) begin
    if (first_reg) assume (!rst_n);
    if (pop) assume (head_valid);
    if (rst_n) assume (u_chk.held_reg + push - pop <= FIFO_DEPTH);
  end

endmodule
