// Assertions on the bank: item framing on SM, context ownership and pattern writes
`include "tak_defs.vh"

module tak_bank_chk (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             dp_flush,
    input logic                             selftest_clear,
    input logic                             idle,
    input logic                             sm_valid,
    input logic [          `TAK_KIND_W-1:0] sm_kind,
    input logic [`TAK_LAYERS*`TAK_SL_W-1:0] sm_data,
    input logic                             pat_wr_en,
    input logic                             load_ctx_reg,
    input logic [                      1:0] ctx_busy_reg,
    input logic [                      1:0] ctx_done_reg,
    input logic [                      1:0] ctx_read,
    input logic [                      1:0] ctx_release,
    input logic                             rd_ctx,
    input logic                             fire_valid
);

  logic open_reg;
  logic next_ctx_reg;

  wire  sm_hdr = sm_valid && (sm_kind == `TAK_K_HDR);
  wire  sm_trl = sm_valid && (sm_kind == `TAK_K_TRL);

  always_ff @(posedge clk) begin
    if (!rst_n || dp_flush) begin
      open_reg     <= 1'b0;
      next_ctx_reg <= 1'b0;
    end else if (selftest_clear) begin
      open_reg <= 1'b0;
    end else begin
      if (sm_hdr) begin
        open_reg <= 1'b1;
        if (!sm_data[`TAK_D_CHECK]) next_ctx_reg <= !next_ctx_reg;
      end
      if (sm_trl) open_reg <= 1'b0;
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || dp_flush);

  // SM framing
  a_kind_known :
  assert property (sm_valid |-> sm_kind != 2'd3);
  a_hdr_closed :
  assert property (sm_hdr |-> !open_reg);
  a_item_open :
  assert property (sm_valid && !sm_hdr |-> open_reg);

  // Events alternate contexts and start only in a free one, and a check borrows the next one.
  // Self-test checks take both contexts in turn.
  a_ctx_order :
  assert property (sm_hdr && !sm_data[`TAK_D_SELFTEST] |-> sm_data[`TAK_D_CTX] == next_ctx_reg);
  a_ctx_free :
  assert property (sm_hdr |-> !ctx_busy_reg[sm_data[`TAK_D_CTX]]);
  a_load_busy :
  assert property (open_reg |-> ctx_busy_reg[load_ctx_reg]);
  a_clear_free :
  assert property (selftest_clear |=> ctx_busy_reg == 2'b00);

  // Done, read and release follow the context's life
  a_done_busy :
  assert property ((ctx_done_reg & ~ctx_busy_reg) == 2'b00);
  a_read_done :
  assert property ((ctx_read & ~ctx_done_reg) == 2'b00);
  a_release_busy :
  assert property ((ctx_release & ~ctx_busy_reg) == 2'b00);
  a_release_one :
  assert property (ctx_release != 2'b11);
  a_read_one :
  assert property (ctx_read != 2'b11);
  a_fire_done :
  assert property (fire_valid |-> ctx_done_reg[rd_ctx]);

  // Pattern writes only into an idle bank
  a_write_idle :
  assert property (pat_wr_en |-> ctx_busy_reg == 2'b00 && !sm_valid);

endmodule

bind tak_bank tak_bank_chk u_chk (.*);
