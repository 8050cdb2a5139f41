// Assertions of the fitter front end, bound into tak_fit_prod

module tak_fit_prod_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       dp_flush_reg,
    input logic       ch_take,
    input logic       ch_first,
    input logic       next_beat_reg,
    input logic       cst_wr_en,
    input logic       cst_read,
    input logic       store_write,
    input logic       fill_buffer_reg,
    input logic [1:0] full_reg,
    input logic       road_done,
    input logic       f4_valid_reg,
    input logic       advance
);

  // A road has at most two beats of eight hits
  a_two_beats :
  assert property (@(posedge clk) disable iff (!rst_n || dp_flush_reg)
    ch_take && !ch_first |-> next_beat_reg);

  // Constant RAMs see a read or a write, never both
  a_cst_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(cst_wr_en && cst_read));

  // Products go only into a free buffer, and a waiting beat stalls the front end
  a_store_free :
  assert property (@(posedge clk) disable iff (!rst_n) store_write |-> !full_reg[fill_buffer_reg]);
  a_stall :
  assert property (@(posedge clk) disable iff (!rst_n)
    f4_valid_reg && full_reg[fill_buffer_reg] |-> !advance);
  a_release_full_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) road_done |-> |full_reg);

endmodule

bind tak_fit_prod tak_fit_prod_chk u_chk (.*);
