// Road warrior checker
`include "tak_defs.vh"

module tak_rw_chk #(
    parameter int WINDOW = 64,
    parameter int SEQ_W  = 7
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        dp_flush,
    input logic                        pe_valid,
    input logic                        pe_ready,
    input logic                        rc_valid,
    input logic                        rc_ready,
    input logic [     `TAK_KIND_W-1:0] rc_kind,
    input logic [`TAK_ROAD_ITEM_W-1:0] rc_data,
    input logic                        rm_valid,
    input logic                        rm_ready,
    input logic [     `TAK_KIND_W-1:0] rm_kind,
    input logic [`TAK_ROAD_ITEM_W-1:0] rm_data,
    input logic [           SEQ_W-1:0] ring_count,
    input logic [          WINDOW-1:0] ring_open_reg,
    input logic                        head_pop,
    input logic                        road_write,
    input logic                        ring_full,
    input logic                        mark_due,
    input logic                        mark_pop,
    input logic                        out_space,
    input logic                        walk_wr,
    input logic                        pat_wr_en,
    input logic                        copy_rd_en,
    input logic                        pat_rd_en
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || dp_flush);

  // Held outputs stay stable
  a_rc_hold :
  assert property (rc_valid && !rc_ready |=> rc_valid && $stable({rc_kind, rc_data}));
  a_rm_hold :
  assert property (rm_valid && !rm_ready |=> rm_valid && $stable({rm_kind, rm_data}));

  // Ring bounds: WINDOW roads at most, and no open slot beyond the stored roads
  a_ring_bound :
  assert property (ring_count <= SEQ_W'(WINDOW));
  a_open_bound :
  assert property ($countones(ring_open_reg) <= ring_count);
  a_full_write :
  assert property (road_write && ring_full |-> head_pop);
  a_one_out :
  assert property (!(head_pop && mark_pop));
  a_out_space :
  assert property ((head_pop || mark_pop) |-> out_space);

  // One user of the pattern copy port per cycle: the walk, a load, the self-test or a road
  a_copy_one :
  assert property ($onehot0({walk_wr, pat_wr_en, copy_rd_en, pat_rd_en}));

  // Framing: HDR, roads, TRL on each output
  logic rc_in_event;
  logic rm_in_event;
  always_ff @(posedge clk) begin
    if (!rst_n || dp_flush) begin
      rc_in_event <= 1'b0;
      rm_in_event <= 1'b0;
    end else begin
      if (rc_valid && rc_ready) rc_in_event <= (rc_kind != `TAK_K_TRL);
      if (rm_valid && rm_ready) rm_in_event <= (rm_kind != `TAK_K_TRL);
    end
  end

  a_rc_frame :
  assert property (rc_valid |-> (rc_kind == `TAK_K_HDR) == !rc_in_event && rc_kind != 2'd3);
  a_rm_frame :
  assert property (rm_valid |-> (rm_kind == `TAK_K_HDR) == !rm_in_event && rm_kind != 2'd3);

  c_full_flow :
  cover property (road_write && ring_full);
  c_dropped :
  cover property (rm_valid && rm_ready && rm_kind == `TAK_K_DATA && rm_data[`TAK_RI_DROPPED]);

endmodule

bind tak_rw tak_rw_chk #(
    .WINDOW(WINDOW),
    .SEQ_W (SEQ_W)
) u_chk (.*);
