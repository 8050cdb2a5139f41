// Newest event tag pushed by any layer, used as the stop tag when run is
// cleared. Tags are compared modulo 256: a tag is newer when it lies 1 to 127
// after the current newest one. Before the first push the lowest pushing layer
// gives the reference.
`include "tak_defs.vh"

module tak_ingress_newest (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire                              clear,
    input  wire [           `TAK_LAYERS-1:0] push,
    input  wire [`TAK_LAYERS*`TAK_TAG_W-1:0] push_tags,
    output wire [            `TAK_TAG_W-1:0] newest_tag,
    output wire                              newest_valid,
    output wire                              moved
);

  localparam REL_W = `TAK_TAG_W - 1;

  reg     [`TAK_TAG_W-1:0] newest_reg;
  reg                      valid_reg;

  reg     [`TAK_TAG_W-1:0] reference;
  reg     [`TAK_TAG_W-1:0] relative;
  reg     [     REL_W-1:0] lead       [0:`TAK_LAYERS-1];
  reg     [     REL_W-1:0] lead_pair  [            0:3];
  reg     [     REL_W-1:0] lead_quad  [            0:1];
  reg     [     REL_W-1:0] lead_max;
  integer                  l;

  // Reference tag
  always @(*) begin
    reference = newest_reg;
    if (!valid_reg) begin
      for (l = `TAK_LAYERS - 1; l >= 0; l = l - 1) begin
        if (push[l]) begin
          reference = push_tags[l*`TAK_TAG_W+:`TAK_TAG_W];
        end
      end
    end
  end

  // Lead of each pushed tag over the reference
  always @(*) begin
    for (l = 0; l < `TAK_LAYERS; l = l + 1) begin
      relative = push_tags[l*`TAK_TAG_W+:`TAK_TAG_W] - reference;
      if (push[l] && !relative[`TAK_TAG_W-1]) begin
        lead[l] = relative[REL_W-1:0];
      end else begin
        lead[l] = {REL_W{1'b0}};
      end
    end
  end

  // Largest lead
  always @(*) begin
    for (l = 0; l < 4; l = l + 1) begin
      lead_pair[l] = (lead[2*l] > lead[2*l+1]) ? lead[2*l] : lead[2*l+1];
    end
    for (l = 0; l < 2; l = l + 1) begin
      lead_quad[l] = (lead_pair[2*l] > lead_pair[2*l+1]) ? lead_pair[2*l] : lead_pair[2*l+1];
    end
    lead_max = (lead_quad[0] > lead_quad[1]) ? lead_quad[0] : lead_quad[1];
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      newest_reg <= {`TAK_TAG_W{1'b0}};
      valid_reg  <= 1'b0;
    end else if (|push) begin
      newest_reg <= reference + {1'b0, lead_max};
      valid_reg  <= 1'b1;
    end
  end

  assign newest_tag   = newest_reg;
  assign newest_valid = valid_reg;
  assign moved        = clear || ((|push) && (!valid_reg || (lead_max != {REL_W{1'b0}})));

endmodule
