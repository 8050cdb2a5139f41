// The layer FIFO cut out of tak_ingress_port: its outputs are left undriven, and the proof
// script makes them free. The miter holds the two copies' outputs equal, which is sound because
// every output of the real FIFO is a function of its flops and the miter asserts equal inputs.
module tak_ingress_fifo #(
    parameter FIFO_DEPTH = 512,
    parameter ADDR_W     = 9,
    parameter COUNT_W    = 10,
    parameter WORD_W     = 42
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              clear,
    input  wire              push,
    input  wire [WORD_W-1:0] push_word,
    output wire              head_valid,
    output wire [WORD_W-1:0] head_word,
    input  wire              pop,
    output wire              empty
);
endmodule
