`include "tak_defs.vh"

// Road chain merge. Local monitor words and upstream words from s_chain wait in
// their own queues, and the merge forwards whole packets of the local event being
// merged and of the upstream frame with the same tag, then one merged end-event
// word. This first cut has the ports only and passes the local words straight on.
module tak_chain #(
    parameter LOCAL_DEPTH = `TAK_CHAIN_LOCAL_DEPTH,
    parameter UP_DEPTH    = `TAK_CHAIN_UP_DEPTH
) (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire                            dp_flush,
    input  wire                            flushing,
    input  wire                            run,
    input  wire                            run_start,
    input  wire [           `TAK_CH_W-1:0] active_setting,
    input  wire [`TAK_CHAIN_TIMEOUT_W-1:0] timeout,
    input  wire                            level_clear,
    input  wire                            datapath_empty,
    // Local monitor words from tak_mon
    input  wire                            local_valid,
    output wire                            local_ready,
    input  wire [                    31:0] local_data,
    input  wire                            local_up,
    // Upstream port
    input  wire [                    31:0] s_chain_tdata,
    input  wire                            s_chain_tlast,
    input  wire                            s_chain_tvalid,
    output wire                            s_chain_tready,
    // Monitor port
    output wire [                    31:0] m_mon_tdata,
    output wire                            m_mon_tlast,
    output wire                            m_mon_tvalid,
    input  wire                            m_mon_tready,
    output wire                            m_mon_upstream,
    // Status and counts
    output wire                            idle,
    output wire                            flush_busy,
    output wire                            lost,
    output wire                            joined,
    output wire                            frame_open,
    output wire [                    15:0] local_peak,
    output wire [                    15:0] up_peak,
    output wire [                     1:0] drop_count,
    output wire                            idle_drop
);

  wire unused_inputs = ^{clk, dp_flush, flushing, run, run_start, active_setting, timeout, level_clear,
                         datapath_empty, local_up, s_chain_tdata, s_chain_tlast, s_chain_tvalid};

  localparam integer DEPTHS = LOCAL_DEPTH + UP_DEPTH;
  wire unused_depths = DEPTHS[0];

  assign local_ready = rst_n && m_mon_tready;
  assign s_chain_tready = rst_n;
  assign m_mon_tdata = local_data;
  assign m_mon_tlast = local_data[31];
  assign m_mon_tvalid = local_valid && rst_n;
  assign m_mon_upstream = 1'b0;
  assign idle = 1'b1;
  assign flush_busy = 1'b0;
  assign lost = 1'b0;
  assign joined = 1'b0;
  assign frame_open = 1'b0;
  assign local_peak = 16'd0;
  assign up_peak = 16'd0;
  assign drop_count = 2'd0;
  assign idle_drop = s_chain_tvalid && rst_n;

endmodule
