// Monitor formatter checker
`include "tak_defs.vh"

module tak_mon_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        dp_flush,
    input logic        rm_valid,
    input logic        rm_ready,
    input logic [31:0] m_mon_tdata,
    input logic        m_mon_tvalid,
    input logic        m_mon_tready,
    input logic        m_mon_tlast,
    input logic        mon_flush_busy,
    input logic        close_reg,
    input logic        flush_busy_reg
);

  default clocking cb @(posedge clk);
  endclocking

  // The port keeps a held beat through a flush
  a_hold :
  assert property (disable iff (!rst_n) m_mon_tvalid && !m_mon_tready |=> m_mon_tvalid && $stable(
      {m_mon_tdata, m_mon_tlast}
  ));

  // tlast exactly on end-event words, and only defined types and bits
  a_tlast :
  assert property (disable iff (!rst_n)
                   m_mon_tvalid |-> m_mon_tlast == (m_mon_tdata[31:30] == `TAK_MON_T_END));
  a_type :
  assert property (disable iff (!rst_n) m_mon_tvalid |-> m_mon_tdata[31:30] != 2'd3);
  a_zero_bits :
  assert property (disable iff (!rst_n)
                   m_mon_tvalid |-> m_mon_tdata[29:23] == '0 &&
                   (m_mon_tdata[31:30] != `TAK_MON_T_ROAD || m_mon_tdata[22:21] == '0) &&
                   (m_mon_tdata[31:30] != `TAK_MON_T_BITMAP || m_mon_tdata[22:8] == '0));

  // No input taken while a flush is busy
  a_flush_input :
  assert property (disable iff (!rst_n) mon_flush_busy |-> !rm_ready);
  a_busy_close :
  assert property (disable iff (!rst_n) close_reg |-> flush_busy_reg);

  // End-event word counts the road words of its frame, and every word of a frame
  // carries the same tag
  logic [12:0] roads_seen;
  logic [ 7:0] frame_tag;
  logic        frame_open;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      roads_seen <= '0;
      frame_open <= 1'b0;
    end else if (m_mon_tvalid && m_mon_tready) begin
      if (m_mon_tlast) begin
        roads_seen <= '0;
        frame_open <= 1'b0;
      end else begin
        frame_open <= 1'b1;
        if (m_mon_tdata[31:30] == `TAK_MON_T_ROAD) begin
          roads_seen <= roads_seen + 1'b1;
          frame_tag  <= m_mon_tdata[`TAK_MR_TAG];
        end
      end
    end
  end

  a_end_count :
  assert property (disable iff (!rst_n)
                   m_mon_tvalid && m_mon_tlast |-> m_mon_tdata[`TAK_ME_ROADS] == roads_seen);
  a_end_tag :
  assert property (disable iff (!rst_n)
                   m_mon_tvalid && m_mon_tlast && frame_open |->
                   m_mon_tdata[`TAK_ME_TAG] == frame_tag);
  a_road_tag :
  assert property (disable iff (!rst_n)
                   m_mon_tvalid && m_mon_tdata[31:30] == `TAK_MON_T_ROAD && frame_open |->
                   m_mon_tdata[`TAK_MR_TAG] == frame_tag);

  c_flush_close :
  cover property (m_mon_tvalid && m_mon_tlast && m_mon_tdata[`TAK_ME_FLUSHED]);
  c_flush_held :
  cover property (dp_flush && m_mon_tvalid && !m_mon_tready);

endmodule

bind tak_mon tak_mon_chk u_chk (.*);
