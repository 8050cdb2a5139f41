// Register reads of tb_tak_top that the netlist run prints for its version check
`include "tak_defs.vh"

module tak_gls_reads (
    input logic        clk,
    input logic [11:0] s_axil_araddr,
    input logic        s_axil_arvalid,
    input logic        s_axil_arready,
    input logic [31:0] s_axil_rdata,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready
);

  logic [11:0] pending[$];

  always @(posedge clk) begin
    if (s_axil_rvalid && s_axil_rready && pending.size() > 0) begin
      case (pending.pop_front())
        `TAK_R_ID: $display("gls read ID %08x", s_axil_rdata);
        `TAK_R_BUILD: $display("gls read BUILD %08x", s_axil_rdata);
        `TAK_R_SIZES: $display("gls read SIZES %08x", s_axil_rdata);
        default: ;
      endcase
    end
    if (s_axil_arvalid && s_axil_arready) pending.push_back(s_axil_araddr);
  end

endmodule

bind tb_tak_top tak_gls_reads u_gls_reads (.*);
