// Track FIFO harness: free stimulus within the writer's rules, reset in the first cycle
module tak_fit_trkfifo_fv #(
    parameter int WIDTH   = 2,
    parameter int DEPTH   = 64,
    parameter int PTR_W   = 6,
    parameter int COUNT_W = 7
) (
    input wire             clk,
    input wire             rst_n,
    input wire             clear_next,
    input wire [      1:0] wr_en,
    input wire [WIDTH-1:0] wr_data0,
    input wire [WIDTH-1:0] wr_data1,
    input wire [      1:0] rd_ready
);

  localparam int BANK_AW = PTR_W - 1;

  wire [        1:0] rd_valid;
  wire [  WIDTH-1:0] rd_data0;
  wire [  WIDTH-1:0] rd_data1;
  wire [COUNT_W-1:0] count;

  tak_fit_trkfifo #(
      .WIDTH  (WIDTH),
      .DEPTH  (DEPTH),
      .PTR_W  (PTR_W),
      .COUNT_W(COUNT_W)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear_next(clear_next),
      .wr_en     (wr_en),
      .wr_data0  (wr_data0),
      .wr_data1  (wr_data1),
      .rd_valid  (rd_valid),
      .rd_ready  (rd_ready),
      .rd_data0  (rd_data0),
      .rd_data1  (rd_data1),
      .count     (count)
  );

  tak_fit_trkfifo_chk #(
      .WIDTH  (WIDTH),
      .DEPTH  (DEPTH),
      .PTR_W  (PTR_W),
      .COUNT_W(COUNT_W)
  ) u_chk (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear_reg   (u_fifo.clear_reg),
      .wr_en       (wr_en),
      .wr_data0    (wr_data0),
      .wr_data1    (wr_data1),
      .rd_valid    (rd_valid),
      .rd_ready    (rd_ready),
      .rd_data0    (rd_data0),
      .rd_data1    (rd_data1),
      .count       (count),
      .bank_write  (u_fifo.bank_write),
      .bank_read   (u_fifo.bank_read),
      .bank_wr_addr(u_fifo.bank_wr_addr),
      .bank_rd_addr(u_fifo.bank_rd_addr)
  );

  // The writer pairs slot 1 with slot 0 and holds a credit for every item
  always @(posedge clk) begin
    assume (!wr_en[1] || wr_en[0]);
    assume (u_chk.no_overflow);
  end

  // Lemmas on the pointers, the banks and the prefetch registers, for k-induction
  wire [PTR_W-1:0] wr_expect = u_fifo.rd_ptr_reg + PTR_W'(count);
  wire [PTR_W-1:0] head_entry0 = u_fifo.rd_ptr_reg + PTR_W'(u_fifo.rd_ptr_reg[0]);
  wire [PTR_W-1:0] head_entry1 = u_fifo.rd_ptr_reg + PTR_W'(!u_fifo.rd_ptr_reg[0]);
  wire [WIDTH-1:0] ram_word0[DEPTH/2];
  wire [WIDTH-1:0] ram_word1[DEPTH/2];

  genvar w;
  for (w = 0; w < DEPTH / 2; w = w + 1) begin : g_word
    assign ram_word0[w] = u_fifo.g_bank[0].u_ram.g_flops.u_model.mem_reg[w];
    assign ram_word1[w] = u_fifo.g_bank[1].u_ram.g_flops.u_model.mem_reg[w];
  end

  // An entry is live while its distance from the read pointer is below the count
  integer e;
  reg [PTR_W-1:0] behind;
  always @(posedge clk) begin
    if (rst_n && !u_fifo.clear_reg) begin
      assert (u_chk.tail_reg == u_fifo.wr_ptr_reg);
      assert (u_chk.head_reg == u_fifo.rd_ptr_reg);
      assert (u_fifo.wr_ptr_reg == wr_expect);
      assert (count <= COUNT_W'(DEPTH));
      for (e = 0; e < DEPTH; e = e + 1) begin
        behind = PTR_W'(e) - u_fifo.rd_ptr_reg;
        if (COUNT_W'(behind) < count || count == COUNT_W'(DEPTH)) begin
          if (e % 2 == 1) assert (ram_word1[e/2] == u_chk.shadow_reg[e]);
          else assert (ram_word0[e/2] == u_chk.shadow_reg[e]);
        end
      end
      if (u_fifo.g_bank[0].held >= 1) assert (u_fifo.g_bank[0].head_reg == u_chk.shadow_reg[head_entry0]);
      if (u_fifo.g_bank[1].held >= 1) assert (u_fifo.g_bank[1].head_reg == u_chk.shadow_reg[head_entry1]);
      if (u_fifo.g_bank[0].held >= 2)
        assert (u_fifo.g_bank[0].next_data == u_chk.shadow_reg[PTR_W'(head_entry0 + 2)]);
      if (u_fifo.g_bank[1].held >= 2)
        assert (u_fifo.g_bank[1].next_data == u_chk.shadow_reg[PTR_W'(head_entry1 + 2)]);
    end
  end

  reg first_reg = 1'b1;
  always @(posedge clk) first_reg <= 1'b0;
  always @(posedge clk) if (first_reg) assume (!rst_n);

endmodule
