// One register stage of the bank fan-out tree, used at the bank and at the group level
`include "tak_defs.vh"

module tak_bank_stage #(
    parameter ADDR_W = 9
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      dp_flush,
    // Tree input
    input  wire [   `TAK_LAYERS-1:0] in_hit,
    input  wire                      in_init,
    input  wire                      in_wr,
    input  wire                      in_ctx,
    input  wire [        ADDR_W-1:0] in_addr,
    input  wire [`TAK_PATTERN_W-1:0] in_payload,
    input  wire                      in_rd_ctx,
    input  wire [               3:0] in_threshold,
    input  wire [   `TAK_LAYERS-1:0] in_required,
    input  wire [   `TAK_LAYERS-1:0] in_active,
    // Tree output, one cycle later
    output wire [   `TAK_LAYERS-1:0] out_hit,
    output wire                      out_init,
    output wire                      out_wr,
    output wire                      out_ctx,
    output wire [        ADDR_W-1:0] out_addr,
    output wire [`TAK_PATTERN_W-1:0] out_payload,
    output wire                      out_rd_ctx,
    output wire [               3:0] out_threshold,
    output wire [   `TAK_LAYERS-1:0] out_required,
    output wire [   `TAK_LAYERS-1:0] out_active
);

  reg [   `TAK_LAYERS-1:0] hit_reg;
  reg                      init_reg;
  reg                      wr_reg;
  reg                      ctx_reg;
  reg [        ADDR_W-1:0] addr_reg;
  reg [`TAK_PATTERN_W-1:0] payload_reg;
  reg                      rd_ctx_reg;
  reg [               3:0] threshold_reg;
  reg [   `TAK_LAYERS-1:0] required_reg;
  reg [   `TAK_LAYERS-1:0] active_reg;

  // Hits and the context clear
  always @(posedge clk) begin
    if (!rst_n || dp_flush) begin
      hit_reg  <= {`TAK_LAYERS{1'b0}};
      init_reg <= 1'b0;
    end else begin
      hit_reg  <= in_hit;
      init_reg <= in_init;
    end
  end

  // A pattern write in flight is kept through a flush, since tables survive it
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_reg <= 1'b0;
    end else begin
      wr_reg <= in_wr;
    end
  end

  // Data and firing rule
  always @(posedge clk) begin
    ctx_reg       <= in_ctx;
    addr_reg      <= in_addr;
    payload_reg   <= in_payload;
    rd_ctx_reg    <= in_rd_ctx;
    threshold_reg <= in_threshold;
    required_reg  <= in_required;
    active_reg    <= in_active;
  end

  assign out_hit       = hit_reg;
  assign out_init      = init_reg;
  assign out_wr        = wr_reg;
  assign out_ctx       = ctx_reg;
  assign out_addr      = addr_reg;
  assign out_payload   = payload_reg;
  assign out_rd_ctx    = rd_ctx_reg;
  assign out_threshold = threshold_reg;
  assign out_required  = required_reg;
  assign out_active    = active_reg;

endmodule
