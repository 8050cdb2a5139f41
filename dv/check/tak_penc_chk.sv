// Assertions on the readout: PE handshake, framing, road order and single take per road
`include "tak_defs.vh"

module tak_penc_chk #(
    parameter int NUM_BANKS     = 8,
    parameter int BANK_PATTERNS = 512
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        dp_flush,
    input logic                        selftest_busy,
    input logic                        selftest_clear,
    input logic                        pe_valid,
    input logic                        pe_ready,
    input logic [     `TAK_KIND_W-1:0] pe_kind,
    input logic [`TAK_ROAD_ITEM_W-1:0] pe_data,
    input logic [                 1:0] ctx_release,
    input logic [                 1:0] ctx_done,
    input logic                        fire_valid,
    input logic                        rd_ctx,
    input logic                        rd_ctx_reg,
    input logic                        flip_reg,
    input logic                        leaf_load,
    input logic [       NUM_BANKS-1:0] leaf_take,
    input logic [       NUM_BANKS-1:0] cand_valid,
    input logic                        push,
    input logic                        fifo_ready,
    input logic [                 1:0] state_reg,
    input logic                        take,
    input logic [     `TAK_ROAD_W-1:0] sel_road,
    input logic                        send_trailer,
    input logic [                12:0] count_reg,
    input logic                        check_event,
    input logic                        chk_valid,
    input logic                        chk_done,
    input logic [                 1:0] chk_release
);

  localparam logic [1:0] S_WAIT = 2'd0;
  localparam logic [1:0] S_ROADS = 2'd2;

  logic [         4095:0] taken_reg;
  logic                   any_road_reg;
  logic [`TAK_ROAD_W-1:0] last_road_reg;
  logic [            1:0] out_state_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || dp_flush || selftest_clear) begin
      taken_reg    <= '0;
      any_road_reg <= 1'b0;
    end else if (send_trailer) begin
      taken_reg    <= '0;
      any_road_reg <= 1'b0;
    end else if (take) begin
      taken_reg[sel_road] <= 1'b1;
      any_road_reg        <= 1'b1;
      last_road_reg       <= sel_road;
    end
  end

  // Output framing: 0 expects a header, 1 roads or trailer
  always_ff @(posedge clk) begin
    if (!rst_n || dp_flush) out_state_reg <= 2'd0;
    else if (pe_valid && pe_ready) begin
      if (pe_kind == `TAK_K_HDR) out_state_reg <= 2'd1;
      if (pe_kind == `TAK_K_TRL) out_state_reg <= 2'd0;
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || dp_flush || selftest_clear);

  // PE handshake
  a_pe_hold :
  assert property (pe_valid && !pe_ready |=> pe_valid && $stable(pe_kind) && $stable(pe_data));
  a_pe_kind :
  assert property (pe_valid |-> pe_kind != 2'd3);
  a_pe_hdr_first :
  assert property (pe_valid && out_state_reg == 2'd0 |-> pe_kind == `TAK_K_HDR);
  a_pe_hdr_once :
  assert property (pe_valid && out_state_reg == 2'd1 |-> pe_kind != `TAK_K_HDR);
  a_push_room :
  assert property (push |-> fifo_ready);

  // Takes: one bank at a time, a bank with a candidate, each road once, ascending
  a_take_onehot :
  assert property ($onehot0(leaf_take));
  a_take_state :
  assert property (take |-> state_reg == S_ROADS && (leaf_take != '0));
  a_take_valid :
  assert property ((leaf_take & ~cand_valid) == '0);
  a_take_once :
  assert property (take |-> !taken_reg[sel_road]);
  a_take_order :
  assert property (take && any_road_reg |-> sel_road > last_road_reg);
  a_road_in_build :
  assert property (take |-> (sel_road / 512) < NUM_BANKS && (sel_road % 512) < BANK_PATTERNS);
  a_trailer_empty :
  assert property (send_trailer |-> cand_valid == '0);
  a_count :
  assert property (count_reg <= NUM_BANKS * BANK_PATTERNS);

  // Leaves load only on a finished context with settled fired flops
  a_load :
  assert property (leaf_load |-> fire_valid && ctx_done[rd_ctx] && cand_valid == '0);
  a_release_one :
  assert property (ctx_release != 2'b11);

  // A check context never reaches PE, and its roads and release go to the csr
  a_check_no_push :
  assert property (push && state_reg != 2'd0 |-> !check_event);
  a_check_roads :
  assert property (chk_valid |-> $past(take && check_event));
  a_check_release :
  assert property (chk_release != 2'b11 && (chk_release & ctx_release) == 2'b00);
  a_check_done :
  assert property (chk_done == (chk_release != 2'b00));

  // Self-test: the flip is 0 outside a run, and an abort by run leaves penc waiting
  a_flip_idle :
  assert property (disable iff (!rst_n) !selftest_busy |=> !flip_reg);
  a_clear_idle :
  assert property (disable iff (!rst_n)
      selftest_clear |=> state_reg == S_WAIT && !chk_valid && chk_release == 2'b00);
  a_read_ctx :
  assert property (rd_ctx == (rd_ctx_reg ^ flip_reg));

endmodule

bind tak_penc tak_penc_chk #(
    .NUM_BANKS    (NUM_BANKS),
    .BANK_PATTERNS(BANK_PATTERNS)
) u_chk (.*);
