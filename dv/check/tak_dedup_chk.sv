// Duplicate track removal checker
`include "tak_defs.vh"

module tak_dedup_chk (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    dp_flush_reg,
    input logic [             1:0] fd_valid,
    input logic [             1:0] fd_ready,
    input logic [             3:0] fd_kind,
    input logic [`TAK_TRACK_W-1:0] m_track_tdata,
    input logic                    m_track_tvalid,
    input logic                    m_track_tready,
    input logic                    m_track_tlast,
    input logic                    ee_valid,
    input logic                    trk_flush_busy,
    input logic [             1:0] pair_pend_reg,
    input logic [             3:0] pair_kind_reg,
    input logic [             6:0] wr_seq_reg,
    input logic [             6:0] store_count,
    input logic                    q_valid_reg,
    input logic                    out_ready,
    input logic                    mark_valid,
    input logic                    mark_is_trl,
    input logic                    mark_due,
    input logic                    take_two,
    input logic                    take_track,
    input logic                    head_read,
    input logic                    close_reg,
    input logic                    flush_busy_reg
);

  default clocking cb @(posedge clk);
  endclocking

  // Port beat held through anything but the port reset
  a_hold :
  assert property (disable iff (!rst_n)
                   m_track_tvalid && !m_track_tready |=> m_track_tvalid && $stable(
      {m_track_tdata, m_track_tlast}
  ));
  a_tlast :
  assert property (disable iff (!rst_n)
                   m_track_tvalid |-> m_track_tlast == m_track_tdata[`TAK_EE_TYPE]);
  a_ee_valid :
  assert property (disable iff (!rst_n)
                   ee_valid == (m_track_tvalid && m_track_tready && m_track_tlast));

  // Input pair protocol
  a_fd_order :
  assert property (disable iff (!rst_n) fd_valid[1] |-> fd_valid[0]);
  a_fd_ready :
  assert property (disable iff (!rst_n) fd_ready[1] |-> fd_ready[0]);
  a_fd_flush :
  assert property (disable iff (!rst_n) trk_flush_busy |-> fd_ready == 2'b00);

  // Positions entering the window are consecutive: every track taken from the
  // fitter gets the next position, item 0 before item 1, none skipped or reused
  logic [6:0] fd_tracks;
  logic [1:0] pend_tracks;
  always_comb begin
    pend_tracks = 2'd0;
    if (pair_pend_reg[0] && pair_kind_reg[1:0] == `TAK_K_DATA) pend_tracks += 2'd1;
    if (pair_pend_reg[1] && pair_kind_reg[3:2] == `TAK_K_DATA) pend_tracks += 2'd1;
  end
  always_ff @(posedge clk) begin
    if (!rst_n || dp_flush_reg) begin
      fd_tracks <= '0;
    end else begin
      fd_tracks <= fd_tracks + 7'((fd_valid[0] && fd_ready[0] && fd_kind[1:0] == `TAK_K_DATA) +
                                  (fd_valid[1] && fd_ready[1] && fd_kind[3:2] == `TAK_K_DATA));
    end
  end
  a_positions :
  assert property (disable iff (!rst_n || dp_flush_reg) fd_tracks == 7'(wr_seq_reg + pend_tracks));
  a_pair_first :
  assert property (disable iff (!rst_n || dp_flush_reg)
                   take_two |-> pair_pend_reg == 2'b11 && take_track);

  // Store and output FIFO bounds
  a_store_bound :
  assert property (disable iff (!rst_n) store_count <= 7'd64);
  a_out_room :
  assert property (disable iff (!rst_n) q_valid_reg |-> out_ready);

  // A header never waits at the head while tracks are still stored before it
  a_mark_order :
  assert property (disable iff (!rst_n || dp_flush_reg) mark_valid && !mark_is_trl |-> mark_due);

  a_busy_close :
  assert property (disable iff (!rst_n) close_reg |-> flush_busy_reg);

  c_two :
  cover property (take_two);
  c_flush_close :
  cover property (m_track_tvalid && m_track_tlast && m_track_tdata[16+`TAK_F_FLUSHED]);
  c_read :
  cover property (head_read);

endmodule

bind tak_dedup tak_dedup_chk u_chk (.*);
