// Ingress read side checker
`include "tak_defs.vh"

module tak_ingress_event_chk (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   dp_flush,
    input logic [            1:0] ctx_release,
    input logic [            1:0] page_release,
    input logic [            1:0] ctx_busy_reg,
    input logic [            1:0] page_busy_reg,
    input logic                   start,
    input logic                   evnum_reg,
    input logic                   ev_open_reg,
    input logic                   ending,
    input logic                   fire,
    input logic [`TAK_LAYERS-1:0] pop,
    input logic [`TAK_LAYERS-1:0] head_valid,
    input logic [`TAK_LAYERS-1:0] keep,
    input logic [`TAK_LAYERS-1:0] active_reg,
    input logic [`TAK_LAYERS-1:0] finished_reg,
    input logic                   bank_held
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || dp_flush);

  // Releases only for busy contexts and pages
  a_ctx_release :
  assert property ((ctx_release & ~ctx_busy_reg) == '0);
  a_page_release :
  assert property ((page_release & ~page_busy_reg) == '0);

  // Start only into a free context and page, and never inside an event
  a_start_free :
  assert property (start |-> !ctx_busy_reg[evnum_reg] && !page_busy_reg[evnum_reg] && !ev_open_reg);

  // No event starts while check-pattern or the self-test holds the bank
  a_start_held :
  assert property (start |-> !bank_held);

  a_pop_head :
  assert property ((pop & ~head_valid) == '0);
  a_keep_pop :
  assert property ((keep & ~pop) == '0);
  a_keep_active :
  assert property ((keep & ~active_reg) == '0);
  a_no_keep_finished :
  assert property ((keep & finished_reg) == '0);
  a_fire_open :
  assert property (fire |-> ev_open_reg && !ending);
  a_end_closes :
  assert property (ending |=> !ev_open_reg);

endmodule

bind tak_ingress_event tak_ingress_event_chk u_chk (.*);
