// Flop FIFO with valid/ready on both sides
module tak_fifo #(
    parameter WIDTH   = 32,
    parameter DEPTH   = 4,
    parameter COUNT_W = 3
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               clear,
    input  wire               s_valid,
    output wire               s_ready,
    input  wire [  WIDTH-1:0] s_data,
    output wire               m_valid,
    input  wire               m_ready,
    output wire [  WIDTH-1:0] m_data,
    output wire [COUNT_W-1:0] count
);

  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer LAST_INDEX = DEPTH - 1;
  localparam [PTR_W-1:0] LAST = LAST_INDEX[PTR_W-1:0];

  // The full compare cuts DEPTH to COUNT_W bits, so a depth of 2^COUNT_W or more would never
  // read full. Such an instance names a module that does not exist, which stops elaboration.
  generate
    if (DEPTH >= (1 << COUNT_W)) begin : g_depth_check
      tak_fifo_depth_needs_wider_count u_depth_check ();
    end
  endgenerate

  reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
  reg [COUNT_W-1:0] count_reg;
  reg [PTR_W-1:0] rd_ptr_reg;
  reg [PTR_W-1:0] wr_ptr_reg;

  wire push = s_valid && s_ready;
  wire pop = m_valid && m_ready;

  assign s_ready = (count_reg != DEPTH[COUNT_W-1:0]);
  assign m_valid = (count_reg != {COUNT_W{1'b0}});
  assign m_data  = mem_reg[rd_ptr_reg];
  assign count   = count_reg;

  function [PTR_W-1:0] next_ptr;
    input [PTR_W-1:0] ptr;
    begin
      if (ptr == LAST) begin
        next_ptr = {PTR_W{1'b0}};
      end else begin
        next_ptr = ptr + 1'b1;
      end
    end
  endfunction

  always @(posedge clk) begin
    if (push) begin
      mem_reg[wr_ptr_reg] <= s_data;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      count_reg  <= {COUNT_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
      wr_ptr_reg <= {PTR_W{1'b0}};
    end else begin
      if (push) begin
        wr_ptr_reg <= next_ptr(wr_ptr_reg);
      end
      if (pop) begin
        rd_ptr_reg <= next_ptr(rd_ptr_reg);
      end
      case ({
        push, pop
      })
        2'b10:   count_reg <= count_reg + 1'b1;
        2'b01:   count_reg <= count_reg - 1'b1;
        default: count_reg <= count_reg;
      endcase
    end
  end

endmodule
