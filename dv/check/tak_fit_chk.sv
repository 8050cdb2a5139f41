// Assertions of the fitter, bound into tak_fit
`include "tak_defs.vh"

module tak_fit_chk #(
    parameter CREDITS = 64
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      dp_flush_reg,
    input logic                      ch_valid,
    input logic                      ch_ready,
    input logic                      ch_first,
    input logic                      ch_last,
    input logic [`TAK_CH_ROAD_W-1:0] ch_road,
    input logic                      cc_valid,
    input logic                      cc_ready,
    input logic [               1:0] cc_kind,
    input logic [`TAK_CC_DATA_W-1:0] cc_data,
    input logic                      cst_wr_en,
    input logic [               1:0] fd_valid,
    input logic [               1:0] fd_ready,
    input logic [               3:0] fd_kind,
    input logic [             511:0] fd_data,
    input logic [               6:0] credit_reg,
    input logic [               6:0] credit_taken,
    input logic [               1:0] entered,
    input logic [               1:0] fifo_pop,
    input logic [               6:0] fifo_count,
    input logic [               1:0] items_s23,
    input logic                      road_done,
    input logic                      road_ready
);

  int   outstanding;
  logic in_road;

  // Items holding a credit: entered and not yet popped
  always_ff @(posedge clk) begin
    if (!rst_n || dp_flush_reg) begin
      outstanding <= 0;
    end else begin
      outstanding <= outstanding + int'(entered[0]) + int'(entered[1])
                   - int'(fifo_pop[0]) - int'(fifo_pop[1]);
    end
  end

  // CH framing as seen at the port
  always_ff @(posedge clk) begin
    if (!rst_n || dp_flush_reg) begin
      in_road <= 1'b0;
    end else if (ch_valid && ch_ready) begin
      in_road <= !ch_last;
    end
  end

  // Credits
  a_credit_not_negative :
  assert property (@(posedge clk) disable iff (!rst_n) credit_taken <= credit_reg);
  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) credit_reg <= 7'(CREDITS));
  a_credit_conserved :
  assert property (@(posedge clk) disable iff (!rst_n || dp_flush_reg)
    int'(credit_reg) + outstanding == CREDITS);

  // Track FIFO
  a_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(fifo_count) + int'(items_s23[0]) + int'(items_s23[1]) <= CREDITS
        + int'(fifo_pop[0]) + int'(fifo_pop[1]));
  a_fifo_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_count <= 7'(CREDITS));

  // Slot 0 before slot 1
  a_entry_slot_order :
  assert property (@(posedge clk) disable iff (!rst_n) entered[1] |-> entered[0]);
  a_write_slot_order :
  assert property (@(posedge clk) disable iff (!rst_n) items_s23[1] |-> items_s23[0]);
  a_read_slot_order :
  assert property (@(posedge clk) disable iff (!rst_n) fd_valid[1] |-> fd_valid[0]);
  a_framing_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
    cc_valid && cc_ready && cc_kind != 2'd0 |-> entered == 2'b01);

  // FD holds an offered item until it is taken
  a_fd_hold :
  assert property (@(posedge clk) disable iff (!rst_n || dp_flush_reg)
    fd_valid[0] && !fd_ready[0] |=> fd_valid[0] && $stable(
      fd_data[255:0]
  ) && $stable(
      fd_kind[1:0]
  ));

  // Product buffers are released only when full, constants are never written under a read
  a_release_full :
  assert property (@(posedge clk) disable iff (!rst_n) road_done |-> road_ready);
  a_cst_write_alone :
  assert property (@(posedge clk) disable iff (!rst_n) cst_wr_en |-> !ch_ready);

  // Stream rules the sender must keep
  a_fd_ready_order :
  assert property (@(posedge clk) disable iff (!rst_n) fd_ready[1] |-> fd_ready[0]);
  a_cc_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
    cc_valid && cc_kind == 2'd0 && cc_data[1] |-> cc_data[0]);
  a_cc_hold :
  assert property (@(posedge clk) disable iff (!rst_n || dp_flush_reg)
    cc_valid && !cc_ready |=> cc_valid && $stable(
      cc_data
  ) && $stable(
      cc_kind
  ));
  a_ch_hold :
  assert property (@(posedge clk) disable iff (!rst_n || dp_flush_reg)
    ch_valid && !ch_ready |=> ch_valid && $stable(
      ch_road
  ) && $stable(
      ch_first
  ) && $stable(
      ch_last
  ));
  a_ch_first :
  assert property (@(posedge clk) disable iff (!rst_n || dp_flush_reg)
    ch_valid |-> ch_first == !in_road);

endmodule

bind tak_fit tak_fit_chk u_chk (.*);
