// CSR checker: AXI4-Lite handshakes, strobes, check-pattern start, the holds of the self-test, the
// spy read and the chain setting and flags
`include "tak_defs.vh"

module tak_csr_chk (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 dp_flush,
    input logic                 s_axil_bvalid,
    input logic                 s_axil_bready,
    input logic                 s_axil_rvalid,
    input logic                 s_axil_rready,
    input logic [         31:0] s_axil_rdata,
    input logic                 s_axil_arready,
    input logic                 write_fire,
    input logic                 write_commit,
    input logic                 write_ctrl,
    input logic [          3:0] w_strb_reg,
    input logic                 run_reg,
    input logic                 dp_idle,
    input logic                 flush_busy,
    input logic                 load_open,
    input logic                 load_allow,
    input logic                 check_start,
    input logic                 check_busy,
    input logic                 selftest_busy,
    input logic                 copy_walk_busy,
    input logic                 bank_held,
    input logic                 check_road_valid,
    input logic                 check_road_done,
    input logic                 spy_wait_reg,
    input logic                 spy_rd_req,
    input logic                 spy_rd_valid,
    input logic                 spy_read,
    input logic                 run_start,
    input logic [`TAK_CH_W-1:0] chain_setting,
    input logic                 mon_valid,
    input logic [         31:0] mon_data,
    input logic                 mon_last,
    input logic [         31:0] sticky_reg
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Responses hold until taken
  a_bvalid_hold :
  assert property (s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid);
  a_rvalid_hold :
  assert property (s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(s_axil_rdata));

  // Command writes need their bytes
  a_commit_strobes :
  assert property (write_commit |-> w_strb_reg[1:0] == 2'b11);
  a_ctrl_strobe :
  assert property (write_ctrl |-> w_strb_reg[0]);

  // A check starts only on a stopped, idle block and holds the load port
  a_check_start :
  assert property (check_start |-> !run_reg && dp_idle && !flush_busy && !load_open && !check_busy &&
      !selftest_busy && !copy_walk_busy);
  a_check_load :
  assert property (check_busy |-> !load_allow);
  a_load_held :
  assert property (check_busy || selftest_busy || copy_walk_busy |-> !load_allow);

  // Fired addresses come only while check-pattern or the self-test holds the bank
  a_roads_held :
  assert property (disable iff (!rst_n || dp_flush)
      (check_road_valid || check_road_done) |-> bank_held);

  // A flush waits for the self-test it aborts
  a_flush_end :
  assert property (flush_busy && selftest_busy |=> flush_busy);

  // A SPY_DATA read issues one request and holds the read channel until the spy answers
  a_spy_request :
  assert property (spy_read |=> spy_rd_req && spy_wait_reg);
  a_spy_hold :
  assert property (spy_wait_reg |-> !s_axil_arready && !s_axil_rvalid);
  a_spy_one :
  assert property (spy_rd_req |-> !$past(spy_rd_req));
  a_spy_answer :
  assert property (spy_wait_reg && spy_rd_valid |=> s_axil_rvalid && !spy_wait_reg);


  // The active setting changes only where a run starts, which is where run rises. At the first
  // edge after a reset $stable would compare with the state from before it, so the setting is
  // checked from the second edge on.
  a_run_start :
  assert property (run_start <-> run_reg && !$past(run_reg));
  a_setting_still :
  assert property ($past(rst_n) && !run_start |-> $stable(chain_setting));

  // A chain fault of a merged end-event word accepted on m_mon sets its sticky flag, and nothing
  // else sets one
  wire mon_end = mon_valid && mon_last && mon_data[`TAK_MON_TYPE] == `TAK_MON_T_END;
  logic [`TAK_CHAIN_FAULTS-1:0] faults_prev;
  logic [`TAK_CHAIN_FAULTS-1:0] sticky_prev;
  always_ff @(posedge clk) begin
    faults_prev <= mon_end ? mon_data[`TAK_ME_FAULTS] : '0;
    sticky_prev <= sticky_reg[`TAK_F_CHAIN];
  end

  a_fault_set :
  assert property ((sticky_reg[`TAK_F_CHAIN] & faults_prev) == faults_prev);
  a_fault_cause :
  assert property ((sticky_reg[`TAK_F_CHAIN] & ~sticky_prev & ~faults_prev) == '0);

  c_fault :
  cover property (mon_end && mon_data[`TAK_ME_FAULTS] != '0);

endmodule

bind tak_csr tak_csr_chk u_chk (.*);
