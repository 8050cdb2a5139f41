// Bank self-test engine checker
`include "tak_defs.vh"

module tak_csr_selftest_chk (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             start_accept,
    input logic [          `TAK_ROAD_W-1:0] first_merged,
    input logic                             next_ctx,
    input logic                             busy_reg,
    input logic                             done_reg,
    input logic                             abort,
    input logic [                     12:0] end_reg,
    input logic [                     12:0] current,
    // Read-ahead and copy port
    input logic                             ahead1_valid_reg,
    input logic                             ahead2_valid_reg,
    input logic [          `TAK_ROAD_W-1:0] ahead2_addr_reg,
    input logic                             zero,
    input logic                             push,
    input logic                             lookup1_reg,
    input logic                             copy_rd_en,
    // Ring and issue
    input logic [                      2:0] head_reg,
    input logic [                      2:0] issue_reg,
    input logic [                      2:0] tail_reg,
    input logic [                      2:0] ring_count,
    input logic [                      1:0] inflight_reg,
    input logic                             issue_go,
    input logic                             tree_valid,
    input logic [          `TAK_KIND_W-1:0] tree_kind,
    input logic [          `TAK_LAYERS-1:0] tree_lane_valid,
    input logic [`TAK_LAYERS*`TAK_SL_W-1:0] tree_data,
    // Fired stream and commit
    input logic                             road_valid,
    input logic [          `TAK_ROAD_W-1:0] road,
    input logic                             road_done,
    input logic [          `TAK_ROAD_W-1:0] checked_addr,
    input logic                             commit,
    input logic                             error_flag,
    // Record FIFO
    input logic                             record_pop,
    input logic                             record_ready,
    input logic [                      4:0] record_write_reg,
    input logic [                      4:0] record_commit_reg,
    input logic [                      4:0] record_read_reg,
    input logic                             keep_reg,
    input logic                             keep0,
    input logic                             keep1,
    input logic [                      1:0] record_count,
    input logic [                      1:0] kept_count,
    input logic [                     15:0] errors_reg,
    input logic                             lost_reg
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  wire skip = ahead2_valid_reg && zero;
  wire header = tree_valid && (tree_kind == `TAK_K_HDR);

  // Run state kept by the checker
  logic ctx_reg;
  logic [`TAK_ROAD_W-1:0] first_reg;
  logic [4095:0] resolved_reg;
  logic [12:0] resolved_count_reg;
  logic any_road_reg;
  logic [`TAK_ROAD_W-1:0] last_road_reg;
  logic dropped_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctx_reg            <= 1'b0;
      first_reg          <= '0;
      resolved_reg       <= '0;
      resolved_count_reg <= '0;
      any_road_reg       <= 1'b0;
      last_road_reg      <= '0;
      dropped_reg        <= 1'b0;
    end else if (start_accept) begin
      ctx_reg            <= next_ctx;
      first_reg          <= first_merged;
      resolved_reg       <= '0;
      resolved_count_reg <= '0;
      any_road_reg       <= 1'b0;
      dropped_reg        <= 1'b0;
    end else begin
      if (header) ctx_reg <= !ctx_reg;
      if (busy_reg && skip) resolved_reg[ahead2_addr_reg] <= 1'b1;
      if (busy_reg && commit) resolved_reg[checked_addr] <= 1'b1;
      resolved_count_reg <= resolved_count_reg + 13'(busy_reg && skip) + 13'(busy_reg && commit);
      if (!busy_reg || road_done) begin
        any_road_reg <= 1'b0;
      end else if (road_valid) begin
        any_road_reg  <= 1'b1;
        last_road_reg <= road;
      end
      if (record_count > kept_count) dropped_reg <= 1'b1;
    end
  end

  // Start and check beats
  a_start_idle :
  assert property (start_accept |-> !busy_reg);
  a_tree_busy :
  assert property ((tree_valid |-> busy_reg) &&
      (tree_valid || (tree_kind == 2'd0 && tree_lane_valid == 8'd0 && tree_data == '0)));
  a_tree_frame :
  assert property (disable iff (!rst_n || abort)
      issue_go |=> header ##1 tree_valid && tree_kind == `TAK_K_DATA && tree_lane_valid == 8'hFF
      ##1 tree_valid && tree_kind == `TAK_K_TRL);
  a_header_ctx :
  assert property (header |-> tree_data[`TAK_D_CTX] == ctx_reg && tree_data[`TAK_D_SELFTEST] &&
      tree_data[`TAK_D_CHECK]);

  // Ring, copy port and the fired stream
  a_ring_bounds :
  assert property (inflight_reg <= 2'd2 && ring_count <= 3'd4 && 3'(issue_reg - head_reg) <= ring_count
      && 3'(tail_reg - issue_reg) <= ring_count);
  a_port_one :
  assert property (!(lookup1_reg && ahead1_valid_reg) && (copy_rd_en == (lookup1_reg || ahead1_valid_reg))
      && (!copy_rd_en || busy_reg));
  a_roads_inflight :
  assert property (busy_reg && (road_valid || road_done) |-> inflight_reg != 2'd0);
  a_roads_order :
  assert property (busy_reg && road_valid && any_road_reg |-> road > last_road_reg);
  a_roads_gap :
  assert property (busy_reg && road_done |=> !(busy_reg && road_valid) ##1 !(busy_reg && road_valid));

  // Each address of the range is resolved once, all of them by done
  a_resolve_once :
  assert property (busy_reg && (skip || commit) |->
      (!skip || (13'(ahead2_addr_reg) >= 13'(first_reg) && 13'(ahead2_addr_reg) < end_reg &&
                 !resolved_reg[ahead2_addr_reg])) &&
      (!commit || (13'(checked_addr) >= 13'(first_reg) && 13'(checked_addr) < end_reg &&
                   !resolved_reg[checked_addr])) &&
      !(skip && commit && ahead2_addr_reg == checked_addr));
  a_done_complete :
  assert property ($past(rst_n) && done_reg && !$past(done_reg) |->
      resolved_count_reg == 13'(end_reg - 13'(first_reg)) && current == end_reg);
  a_current_rises :
  assert property ($past(rst_n) && $past(busy_reg) |-> current >= $past(current));

  // Record FIFO and the counts
  a_read_committed :
  assert property (5'(record_commit_reg - record_read_reg) <= 5'(record_write_reg - record_read_reg) &&
      5'(record_write_reg - record_read_reg) <= 5'd16 &&
      (!$past(rst_n) || $past(start_accept) ||
       record_read_reg == 5'($past(record_read_reg) + 5'($past(record_pop && record_ready)))));
  a_errors_commit :
  assert property ($past(rst_n) && errors_reg != $past(errors_reg) |-> $past(commit || start_accept));
  a_lost_commit :
  assert property ($past(rst_n) && lost_reg != $past(lost_reg) |-> $past(commit || start_accept));
  a_flag_commit :
  assert property (error_flag |-> commit);
  a_abort_discard :
  assert property (abort && !commit |=> record_write_reg == record_commit_reg && !busy_reg);
  a_idle_quiet :
  assert property (!busy_reg |-> !keep0 && !keep1 && !commit && !push && !skip);
  a_keep_prefix :
  assert property ((dropped_reg || !keep_reg) |-> kept_count == 2'd0);

endmodule

bind tak_csr_selftest tak_csr_selftest_chk u_chk (.*);
