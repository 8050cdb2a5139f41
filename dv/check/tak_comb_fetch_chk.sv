// Assertions of tak_comb_fetch
module tak_comb_fetch_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       clear_reg,
    input logic       res_push,
    input logic       res_in_ready,
    input logic       walk_active_reg,
    input logic       walk_pend_a_reg,
    input logic       walk_pend_b_reg,
    input logic [3:0] walk_count_reg,
    input logic       head_valid_reg,
    input logic       take,
    input logic       res_valid,
    input logic [3:0] res_count,
    input logic       res_over
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || clear_reg);

  // Room for a result was reserved when the road was taken
  a_result_room :
  assert property (res_push |-> res_in_ready);

  // Chains are read in pairs: the second copy only with the first
  a_pair :
  assert property (walk_pend_b_reg |-> walk_pend_a_reg && walk_active_reg);
  a_count :
  assert property (walk_count_reg <= 4'd9);
  a_take :
  assert property (take |-> head_valid_reg);
  a_result :
  assert property (res_valid |-> res_count <= 4'd8 && (!res_over || res_count == 4'd8));

endmodule

bind tak_comb_fetch tak_comb_fetch_chk u_chk (.*);
