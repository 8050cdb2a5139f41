// Functional coverage of the self-test engine, bound to every instance
`include "tak_defs.vh"

module tak_csr_selftest_cov (
    input logic        clk,
    input logic        rst_n,
    input logic        start_request,
    input logic        start_accept,
    input logic        start_allow,
    input logic [ 3:0] write_strobe,
    input logic [12:0] count_merged,
    input logic        next_ctx,
    input logic        busy_reg,
    input logic        finish,
    input logic        abort,
    input logic        dp_flush,
    input logic        active,
    input logic        request,
    input logic        lookup0,
    input logic [12:0] next_read_reg,
    input logic [12:0] end_reg,
    input logic [ 2:0] ring_count,
    input logic [ 1:0] inflight_reg,
    input logic [ 1:0] issue_state_reg,
    input logic        ahead2_valid_reg,
    input logic        zero,
    input logic        lookup2_reg,
    input logic        missing2_reg,
    input logic        duplicate,
    input logic        keep_reg,
    input logic        first_present,
    input logic        second_present,
    input logic        keep0,
    input logic        keep1,
    input logic        record_pop,
    input logic        record_ready,
    input logic        commit,
    input logic [16:0] errors_sum
);

  // Start writes by outcome, a refused start sorted by its first reason
  covergroup cg_selftest_start with function sample(int outcome, bit partial, bit at_end);
    cp_outcome: coverpoint outcome {
      bins accepted = {0};
      bins not_allowed = {1};
      bins count_zero = {2};
      bins past_end = {3};
    }
    cp_partial: coverpoint partial { bins all_bytes = {0}; bins merged = {1}; }
    cp_at_end: coverpoint at_end { bins refused_at_end = {1}; }
  endgroup

  covergroup cg_selftest_context with function sample(bit ctx);
    cp_first_ctx: coverpoint ctx { bins ctx0 = {0}; bins ctx1 = {1}; }
  endgroup

  // Copy words on the RAM output and the records of a fired stream cycle in stage 2
  covergroup cg_selftest_word with function sample(bit is_zero);
    cp_word: coverpoint is_zero { bins checked = {0}; bins skipped = {1}; }
  endgroup

  covergroup cg_selftest_stage with function sample(int kind);
    cp_stage: coverpoint kind {
      bins duplicate = {0};
      bins missing = {1};
      bins extra = {2};
      bins missing_and_extra = {3};
      bins missing_and_duplicate = {4};
    }
  endgroup

  // Room in the record FIFO, reads and the saturating count
  covergroup cg_selftest_fifo with function sample(int room);
    cp_room: coverpoint room {
      bins kept = {0};
      bins first_no_room = {1};
      bins second_no_room = {2};
      bins after_lost = {3};
    }
  endgroup

  covergroup cg_selftest_pop with function sample(int pop);
    cp_pop: coverpoint pop { bins while_busy = {0}; bins after_run = {1}; bins empty = {2}; }
  endgroup

  covergroup cg_selftest_saturate with function sample(bit saturated);
    cp_saturated: coverpoint saturated { bins saturated = {1}; }
  endgroup

  // What holds a read-ahead request back
  covergroup cg_selftest_flow with function sample(int held);
    cp_held: coverpoint held {
      bins by_lookup = {1};
      bins by_ring = {2};
      bins two_in_flight = {3};
      bins ring_full = {4};
    }
  endgroup

  // Aborts by kind and by what the engine holds at the time
  covergroup cg_selftest_abort with function sample(bit by_run, int phase);
    cp_kind: coverpoint by_run { bins flush = {0}; bins run = {1}; }
    cp_phase: coverpoint phase {
      bins reading = {0};
      bins waiting = {1};
      bins in_flight = {2};
      bins issuing = {3};
      bins committing = {4};
      bins finishing = {5};
    }
    kind_phase: cross cp_kind, cp_phase;
  endgroup

  cg_selftest_start    cov_start = new;
  cg_selftest_context  cov_context = new;
  cg_selftest_word     cov_word = new;
  cg_selftest_stage    cov_stage = new;
  cg_selftest_fifo     cov_fifo = new;
  cg_selftest_pop      cov_pop = new;
  cg_selftest_saturate cov_saturate = new;
  cg_selftest_flow     cov_flow = new;
  cg_selftest_abort    cov_abort = new;

  function automatic int start_outcome();
    if (start_accept) return 0;
    if (!start_allow) return 1;
    if (count_merged == 13'd0) return 2;
    return 3;
  endfunction

  function automatic int abort_phase();
    if (finish) return 5;
    if (commit) return 4;
    if (issue_state_reg != 2'd0) return 3;
    if (inflight_reg != 2'd0) return 2;
    if (ring_count != 3'd0) return 1;
    return 0;
  endfunction

  wire more = next_read_reg != end_reg;

  always @(posedge clk) begin
    if (rst_n) begin
      if (start_request) begin
        cov_start.sample(start_outcome(), write_strobe != 4'hF, !start_accept && finish);
      end
      if (start_accept) cov_context.sample(next_ctx);
      if (busy_reg && ahead2_valid_reg) cov_word.sample(zero);
      if (busy_reg && (lookup2_reg || missing2_reg)) begin
        cov_stage.sample(missing2_reg && lookup2_reg && duplicate ? 4 :
                         {30'd0, lookup2_reg && !duplicate, missing2_reg});
      end
      if (first_present) begin
        cov_fifo.sample(!keep_reg ? 3 : !keep0 ? 1 : second_present && !keep1 ? 2 : 0);
      end
      if (record_pop) cov_pop.sample(!record_ready ? 2 : busy_reg ? 0 : 1);
      if (commit && errors_sum[16]) cov_saturate.sample(1'b1);
      if (active && more && !request) begin
        cov_flow.sample(lookup0 ? 1 : 2);
      end
      if (active && inflight_reg == 2'd2) cov_flow.sample(3);
      if (active && ring_count == 3'd4) cov_flow.sample(4);
      if (abort) cov_abort.sample(!dp_flush, abort_phase());
    end
  end

endmodule

bind tak_csr_selftest tak_csr_selftest_cov u_cov (.*);
