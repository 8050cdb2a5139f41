// Top-level checker: the bank and penc around the bank self-test, the chain ports, the ports in the
// reset and the copies of run and the flush in every unit
`include "tak_defs.vh"

module tak_top_chk #(
    parameter int NUM_BANKS     = 8,
    parameter int BANK_PATTERNS = 512
) (
    input logic clk,
    input logic rst_n,
    input logic selftest_busy,
    input logic bank_held,
    input logic bank_idle,
    input logic penc_idle,
    input logic sm_valid,
    input logic s_chain_tready,
    input logic m_mon_tvalid,
    input logic [7:0] s_hit_tready,
    input logic s_load_tready,
    input logic m_track_tvalid,
    input logic s_axil_awready,
    input logic s_axil_wready,
    input logic s_axil_arready,
    input logic s_axil_bvalid,
    input logic s_axil_rvalid,
    input logic dp_flush_reg
);

  localparam int GROUP_PATTERNS = (BANK_PATTERNS < 32) ? BANK_PATTERNS : 32;
  localparam int GROUPS = BANK_PATTERNS / GROUP_PATTERNS;
  localparam int LAYERS = `TAK_LAYERS;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Registers of tak_csr
  wire csr_run = u_csr.run_reg;
  wire csr_dp_flush = u_csr.dp_flush;
  wire csr_flush_busy = u_csr.flush_busy;

  // A run ends, normally or by an abort, with the bank and penc idle
  a_selftest_free :
  assert property (!selftest_busy && $past(selftest_busy) |-> bank_idle && penc_idle);

  // No SM item reaches the bank mux while check-pattern or the self-test holds it
  a_bank_quiet :
  assert property (bank_held |-> !sm_valid);

  // s_chain takes nothing while a flush is busy, and both chain ports are quiet in the reset
  a_chain_flush :
  assert property (csr_flush_busy |-> !s_chain_tready);
  a_chain_reset :
  assert property (disable iff (1'b0) !rst_n |-> !s_chain_tready && !m_mon_tvalid);

  // Every other handshake output is quiet in every cycle with rst_n low, the first one included,
  // before an edge has sampled the reset
  a_ports_reset :
  assert property (disable iff (1'b0) !rst_n |-> s_hit_tready == '0 && !s_load_tready &&
      !m_track_tvalid && !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid &&
      !s_axil_rvalid);

  // Each unit registers run and the flush from the next values of tak_csr, so its copy equals
  // the register of tak_csr in every cycle
  a_copy_glue :
  assert property (dp_flush_reg == csr_dp_flush);
  a_copy_ingress :
  assert property ({u_ingress.run_reg, u_ingress.dp_flush_reg, u_ingress.flush_busy_reg} ==
                   {csr_run, csr_dp_flush, csr_flush_busy});
  a_copy_chain :
  assert property ({u_chain.run_reg, u_chain.dp_flush_reg, u_chain.flush_busy_reg} ==
                   {csr_run, csr_dp_flush, csr_flush_busy});
  a_copy_ssmap :
  assert property (u_ssmap.dp_flush_reg == csr_dp_flush);
  a_copy_hitbuf :
  assert property (u_hitbuf.dp_flush_reg == csr_dp_flush);
  a_copy_bank :
  assert property (u_bank.dp_flush_reg == csr_dp_flush);
  a_copy_penc :
  assert property (u_penc.dp_flush_reg == csr_dp_flush);
  a_copy_rw :
  assert property (u_rw.dp_flush_reg == csr_dp_flush);
  a_copy_mon :
  assert property (u_mon.dp_flush_reg == csr_dp_flush);
  a_copy_comb :
  assert property (u_comb.dp_flush_reg == csr_dp_flush);
  a_copy_fit :
  assert property (u_fit.dp_flush_reg == csr_dp_flush);
  a_copy_prod :
  assert property (u_fit.u_prod.dp_flush_reg == csr_dp_flush);
  a_copy_trkfifo :
  assert property (u_fit.u_fifo.clear_reg == csr_dp_flush);
  a_copy_dedup :
  assert property (u_dedup.dp_flush_reg == csr_dp_flush);

  // Units repeated per layer and per bank
  for (genvar l = 0; l < LAYERS; l++) begin : g_layer
    a_copy_hitbuf_layer :
    assert property (u_hitbuf.g_layer[l].u_layer.clear_reg == csr_dp_flush);
    a_copy_fetch :
    assert property (u_comb.g_fetch[l].u_fetch.clear_reg == csr_dp_flush);
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    a_copy_slice :
    assert property (u_bank.g_bank[b].u_slice.dp_flush_reg == csr_dp_flush);
    for (genvar g = 0; g < GROUPS; g++) begin : g_group
      a_copy_group :
      assert property (u_bank.g_bank[b].u_slice.g_group[g].u_group.dp_flush_reg == csr_dp_flush);
    end
  end

endmodule

bind tak_top tak_top_chk #(
    .NUM_BANKS    (NUM_BANKS),
    .BANK_PATTERNS(BANK_PATTERNS)
) u_top_chk (
    .*
);
