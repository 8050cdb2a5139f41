`include "tak_defs.vh"

// Chain registers. CHAIN and CHAIN_TIMEOUT are written at any time, and CHAIN is copied into the
// active setting by a CTRL write that sets run while run is clear. The words accepted on m_mon
// give the chain faults of each merged end-event word and the upstream road words for the
// sticky flags and counters.
module tak_csr_chain (
    input  wire                            clk,
    input  wire                            rst_n,
    // Register access
    input  wire                            chain_write,
    input  wire                            timeout_write,
    input  wire [                    31:0] write_data,
    input  wire [                    31:0] write_bytes,
    input  wire                            run_starting,
    output wire [                    31:0] chain_value,
    output wire [                    31:0] timeout_value,
    output wire [                    31:0] status_value,
    output wire [                    31:0] level_value,
    // Merge state
    input  wire                            lost,
    input  wire                            joined,
    input  wire                            frame_open,
    input  wire [                    15:0] local_peak,
    input  wire [                    15:0] up_peak,
    output wire [           `TAK_CH_W-1:0] active_setting,
    output wire [`TAK_CHAIN_TIMEOUT_W-1:0] timeout,
    // Words accepted on m_mon
    input  wire                            mon_valid,
    input  wire [                    31:0] mon_data,
    input  wire                            mon_last,
    input  wire                            mon_upstream,
    output wire [   `TAK_CHAIN_FAULTS-1:0] faults,
    output wire                            upstream_road
);

  localparam CH_W = `TAK_CH_W;
  localparam TIMEOUT_W = `TAK_CHAIN_TIMEOUT_W;
  // Chip ID, upstream enable and downstream
  localparam [CH_W-1:0] CHAIN_BITS = 10'h30F;

  reg [CH_W-1:0] chain_reg;
  reg [CH_W-1:0] active_reg;
  reg [TIMEOUT_W-1:0] timeout_reg;

  function [31:0] merge;
    input [31:0] old_value;
    input [31:0] new_value;
    input [31:0] bytes;
    begin
      merge = (old_value & ~bytes) | (new_value & bytes);
    end
  endfunction

  wire [31:0] chain_merged = merge({{(32 - CH_W) {1'b0}}, chain_reg}, write_data, write_bytes);
  wire [31:0] timeout_merged = merge(
      {{(32 - TIMEOUT_W) {1'b0}}, timeout_reg}, write_data, write_bytes
  );
  wire unused_merged = |{chain_merged[31:CH_W], timeout_merged[31:TIMEOUT_W]};

  // Registers and the active setting
  always @(posedge clk) begin
    if (!rst_n) begin
      chain_reg   <= {CH_W{1'b0}};
      active_reg  <= {CH_W{1'b0}};
      timeout_reg <= `TAK_CHAIN_TIMEOUT_RESET;
    end else begin
      if (chain_write) begin
        chain_reg <= chain_merged[CH_W-1:0] & CHAIN_BITS;
      end
      if (timeout_write) begin
        timeout_reg <= timeout_merged[TIMEOUT_W-1:0];
      end
      if (run_starting) begin
        active_reg <= chain_reg;
      end
    end
  end

  // Merged end-event words and upstream road words on m_mon
  wire [1:0] mon_type = mon_data[`TAK_MON_TYPE];
  wire unused_mon_data = |{mon_data[`TAK_MON_PARITY], mon_data[`TAK_ME_CHAIN_ERROR:0]};
  wire end_word = mon_valid && mon_last && (mon_type == `TAK_MON_T_END);

  assign faults = end_word ? mon_data[`TAK_ME_FAULTS] : {`TAK_CHAIN_FAULTS{1'b0}};
  assign upstream_road = mon_valid && mon_upstream && (mon_type == `TAK_MON_T_ROAD);

  // Read values
  reg [31:0] status_word;
  always @(*) begin
    status_word = 32'd0;
    status_word[`TAK_CHS_ACTIVE] = active_reg;
    status_word[`TAK_CHS_LOST] = lost;
    status_word[`TAK_CHS_JOINED] = joined;
    status_word[`TAK_CHS_OPEN] = frame_open;
  end

  assign chain_value    = {{(32 - CH_W) {1'b0}}, chain_reg};
  assign timeout_value  = {{(32 - TIMEOUT_W) {1'b0}}, timeout_reg};
  assign status_value   = status_word;
  assign level_value    = {up_peak, local_peak};
  assign active_setting = active_reg;
  assign timeout        = timeout_reg;

endmodule
