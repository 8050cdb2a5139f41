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
    input logic                   bank_held,
    input logic                   port_run,
    input logic [`TAK_LAYERS-1:0] push_mode,
    input logic [`TAK_LAYERS-1:0] port_empty,
    input logic [`TAK_LAYERS-1:0] stop_finish,
    input logic                   forgetting,
    input logic [`TAK_LAYERS-1:0] cut_valid_reg,
    input logic [`TAK_LAYERS-1:0] six_valid_reg,
    input logic [`TAK_LAYERS-1:0] end_valid,
    input logic [`TAK_LAYERS*`TAK_TAG_W-1:0] end_tags,
    input logic [ `TAK_TAG_W-1:0] tag_reg,
    input logic                   expire,
    input logic [            7:0] flags_reg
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

  // A layer is finished at a stop only while run is clear, out of push mode and holding no word,
  // neither in the cycle it is found so nor in the cycle it is finished
  a_stop_finish_idle :
  assert property (stop_finish != '0 |->
      $past(!port_run) && ((stop_finish & (push_mode | head_valid)) == '0) &&
      ((stop_finish & ($past(push_mode) | ~$past(port_empty))) == '0));

  // A layer that meets the stop finish in the cycle the timeout expires is finished at the stop,
  // not closed, and the event carries JOIN_DROP and TIMEOUT
  logic [`TAK_LAYERS-1:0] stop_met;
  logic [`TAK_LAYERS-1:0] stop_at_expire_reg;

  always_comb begin
    for (int l = 0; l < `TAK_LAYERS; l++) begin
      logic [`TAK_TAG_W-1:0] lead;
      lead = end_tags[l*`TAK_TAG_W+:`TAK_TAG_W] - tag_reg;
      stop_met[l] = !port_run && !push_mode[l] && port_empty[l] && end_valid[l] &&
          !lead[`TAK_TAG_W-1];
    end
  end

  always_ff @(posedge clk) begin
    stop_at_expire_reg <= (rst_n && expire) ?
        (stop_met & active_reg & ~finished_reg & ~cut_valid_reg) : '0;
  end

  a_stop_not_cut :
  assert property ((stop_at_expire_reg & cut_valid_reg) == '0);
  a_stop_expire_flags :
  assert property (stop_at_expire_reg != '0 |->
      flags_reg[`TAK_F_JOIN_DROP] && flags_reg[`TAK_F_TIMEOUT]);

  // Cut tags and 6-layer leftovers go with the expected tag
  a_forget_late :
  assert property (forgetting |=> cut_valid_reg == '0 && six_valid_reg == '0);

endmodule

bind tak_ingress_event tak_ingress_event_chk u_chk (.*);
