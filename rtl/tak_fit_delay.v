// Fixed delay line in a one-read one-write RAM
module tak_fit_delay #(
    parameter WIDTH  = 32,
    parameter DELAY  = 8,
    parameter ADDR_W = 5
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             in_valid,
    input  wire [WIDTH-1:0] in_data,
    output wire [WIDTH-1:0] out_data
);

  // The word written in cycle t is read in cycle t + DELAY - 1 and appears on out_data in
  // cycle t + DELAY. DELAY must lie in 2 .. 2^ADDR_W so that the read never meets its own
  // write and the slot is not reused before it is read. Slots of invalid cycles are left
  // unwritten and read back stale, so the user must carry its own valid bits.
  localparam integer LAG = DELAY - 1;
  localparam [ADDR_W-1:0] READ_LAG = LAG[ADDR_W-1:0];

  reg  [ADDR_W-1:0] ptr_reg;
  wire [ADDR_W-1:0] rd_addr = ptr_reg - READ_LAG;

  always @(posedge clk) begin
    if (!rst_n) begin
      ptr_reg <= {ADDR_W{1'b0}};
    end else begin
      ptr_reg <= ptr_reg + 1'b1;
    end
  end

  tak_ram_1r1w #(
      .WIDTH (WIDTH),
      .DEPTH (1 << ADDR_W),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (in_valid),
      .wr_addr(ptr_reg),
      .wr_data(in_data),
      .rd_en  (1'b1),
      .rd_addr(rd_addr),
      .rd_data(out_data)
  );

endmodule
