// Road assembly. A road leaves the fetch engines once every layer has its
// result, the fill rule trims it to at most sixteen hits, and the next stage
// packs the kept hits in store order (layer by layer, each in chain order) and
// forms the combination count. Headers and trailers pass in order as markers.
`include "tak_defs.vh"

module tak_comb_gather (
    input  wire                                     clk,
    input  wire                                     rst_n,
    input  wire                                     clear,
    // road and marker queue
    input  wire                                     info_valid,
    output wire                                     info_ready,
    input  wire [                  `TAK_KIND_W-1:0] info_kind,
    input  wire [                  `TAK_ROAD_W-1:0] info_road,
    input  wire [                `TAK_SECTOR_W-1:0] info_sector,
    input  wire [                `TAK_BITMAP_W-1:0] info_layers,
    input  wire                                     info_majority,
    input  wire [                 `TAK_LAYER_W-1:0] info_missing,
    input  wire [                              8:0] info_cap,
    input  wire [                              4:0] info_spare,
    // fetch results
    input  wire [                  `TAK_LAYERS-1:0] res_valid,
    output wire                                     res_ready,
    input  wire [                `TAK_LAYERS*4-1:0] res_count,
    input  wire [                  `TAK_LAYERS-1:0] res_over,
    input  wire [`TAK_LAYERS*`TAK_FETCH_HITS_W-1:0] res_hits,
    // CH queue
    output wire                                     ch_push,
    input  wire                                     ch_space,
    output wire [              `TAK_COMB_CHQ_W-1:0] ch_entry,
    // CC queue
    output wire                                     cc_push,
    input  wire                                     cc_space,
    output wire [              `TAK_COMB_CCQ_W-1:0] cc_entry,
    output wire                                     idle
);

  localparam LAYERS = `TAK_LAYERS;
  localparam KEEP = `TAK_ROAD_HITS_LAYER;
  localparam ENTRY_W = `TAK_HIDX_W + `TAK_COORD_W;
  localparam SLOTS = `TAK_ROAD_HITS;
  localparam POS_W = `TAK_ROAD_HPOS_W;
  localparam SUM_W = 7;

  // Road head: fill rule on the hit counts
  wire road_head = info_valid && (info_kind == `TAK_K_DATA);
  wire pack_ready;
  wire go = info_valid && (!road_head || (&res_valid)) && pack_ready;
  assign info_ready = go;
  assign res_ready  = go && road_head;

  // The spare places go greedily from layer 7 down, so the layers at and above
  // l take min(spare, S[l]) of them, where S[l] is the sum of (hits - 1) over
  // those layers. Keep counts and store positions both follow from that
  // without a ripple through the layers.
  reg [3:0] count[0:LAYERS-1];
  reg [3:0] count_less[0:LAYERS-1];
  reg [LAYERS-1:0] present;
  reg [SUM_W-1:0] suffix[0:3][0:LAYERS-1];
  reg [POS_W:0] taken[0:LAYERS];
  reg [POS_W:0] below[0:LAYERS];
  reg [SUM_W-1:0] spare;
  reg [3:0] keep[0:LAYERS-1];
  reg [POS_W:0] base[0:LAYERS];
  integer l;
  integer step;
  always @(*) begin
    spare = {2'd0, info_spare};
    for (l = 0; l < LAYERS; l = l + 1) begin
      count[l] = info_layers[l] ? res_count[4*l+:4] : 4'd0;
      count_less[l] = count[l] - 4'd1;
      present[l] = (count[l] != 4'd0);
      suffix[0][l] = present[l] ? {3'd0, count_less[l]} : {SUM_W{1'b0}};
    end

    // Log-depth suffix sums
    for (step = 1; step < 4; step = step + 1) begin
      for (l = 0; l < LAYERS; l = l + 1) begin
        if (l + (1 << (step - 1)) < LAYERS) begin
          suffix[step][l] = suffix[step-1][l] + suffix[step-1][l+(1<<(step-1))];
        end else begin
          suffix[step][l] = suffix[step-1][l];
        end
      end
    end

    // Spare places taken at and above each layer, layers present below it
    taken[LAYERS] = {(POS_W + 1) {1'b0}};
    below[0] = {(POS_W + 1) {1'b0}};
    for (l = 0; l < LAYERS; l = l + 1) begin
      taken[l]   = (suffix[3][l] < spare) ? suffix[3][l][POS_W:0] : spare[POS_W:0];
      below[l+1] = {(POS_W + 1) {1'b0}};
    end
    for (l = 1; l <= LAYERS; l = l + 1) begin
      for (step = 0; step < l; step = step + 1) begin
        below[l] = below[l] + {{POS_W{1'b0}}, present[step]};
      end
    end

    for (l = 0; l < LAYERS; l = l + 1) begin
      keep[l] = present[l] ? (4'd1 + taken[l][3:0] - taken[l+1][3:0]) : 4'd0;
    end
    for (l = 0; l <= LAYERS; l = l + 1) begin
      base[l] = below[l] + taken[0] - taken[l];
    end
  end

  wire road_hits = (|(res_over & info_layers)) || (suffix[3][0] > spare);

  // Pack stage registers
  reg pack_valid_reg;
  reg [`TAK_KIND_W-1:0] pack_kind_reg;
  reg [`TAK_ROAD_W-1:0] pack_road_reg;
  reg [`TAK_SECTOR_W-1:0] pack_sector_reg;
  reg [`TAK_BITMAP_W-1:0] pack_layers_reg;
  reg pack_majority_reg;
  reg [`TAK_LAYER_W-1:0] pack_missing_reg;
  reg [8:0] pack_cap_reg;
  reg pack_road_hits_reg;
  reg [3:0] pack_keep_reg[0:LAYERS-1];
  reg [POS_W:0] pack_base_reg[0:LAYERS];
  reg [LAYERS*KEEP*ENTRY_W-1:0] pack_hits_reg;

  wire pack_road = (pack_kind_reg == `TAK_K_DATA);
  wire [8:0] combinations;
  wire pack_move = pack_valid_reg && cc_space && (!pack_road || ch_space);
  assign pack_ready = !pack_valid_reg || pack_move;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      pack_valid_reg <= 1'b0;
    end else if (pack_ready) begin
      pack_valid_reg <= go;
    end
  end

  always @(posedge clk) begin
    if (go) begin
      pack_kind_reg      <= info_kind;
      pack_road_reg      <= info_road;
      pack_sector_reg    <= info_sector;
      pack_layers_reg    <= info_layers;
      pack_majority_reg  <= info_majority;
      pack_missing_reg   <= info_missing;
      pack_cap_reg       <= info_cap;
      pack_road_hits_reg <= road_hits;
      pack_hits_reg      <= res_hits;
      for (l = 0; l < LAYERS; l = l + 1) begin
        pack_keep_reg[l] <= keep[l];
      end
      for (l = 0; l <= LAYERS; l = l + 1) begin
        pack_base_reg[l] <= base[l];
      end
    end
  end

  // Combination count. The fill rule keeps at most sixteen hits, so the
  // product is at most 324 and every partial product fits in nine bits.
  reg [3:0] factor[0:LAYERS-1];
  always @(*) begin
    for (l = 0; l < LAYERS; l = l + 1) begin
      factor[l] = pack_layers_reg[l] ? pack_keep_reg[l] : 4'd1;
    end
  end
  wire [ 6:0] pair0 = factor[0] * factor[1];
  wire [ 6:0] pair1 = factor[2] * factor[3];
  wire [ 6:0] pair2 = factor[4] * factor[5];
  wire [ 6:0] pair3 = factor[6] * factor[7];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [13:0] quad0 = pair0 * pair1;
  wire [13:0] quad1 = pair2 * pair3;
  wire [17:0] product = quad0[8:0] * quad1[8:0];
  /* verilator lint_on UNUSEDSIGNAL */
  assign combinations = product[8:0];

  // Crossbar from layer results to store positions
  reg [ENTRY_W-1:0] packed_hit[0:SLOTS-1];
  reg [`TAK_LAYER_W-1:0] packed_layer[0:SLOTS-1];
  reg [ENTRY_W-1:0] layer_hit[0:LAYERS*KEEP-1];
  reg [2:0] offset;
  integer p;
  always @(*) begin
    for (p = 0; p < LAYERS * KEEP; p = p + 1) begin
      layer_hit[p] = pack_hits_reg[p*ENTRY_W+:ENTRY_W];
    end
    for (p = 0; p < SLOTS; p = p + 1) begin
      packed_hit[p]   = {ENTRY_W{1'b0}};
      packed_layer[p] = {`TAK_LAYER_W{1'b0}};
      for (l = 0; l < LAYERS; l = l + 1) begin
        offset = p[2:0] - pack_base_reg[l][2:0];
        if ((p[POS_W:0] >= pack_base_reg[l]) && (p[POS_W:0] < pack_base_reg[l+1])) begin
          packed_hit[p]   = layer_hit[{l[2:0], offset}];
          packed_layer[p] = l[`TAK_LAYER_W-1:0];
        end
      end
    end
  end

  // Queue entries
  wire [SLOTS*`TAK_CH_HIT_W-1:0] ch_hits;
  wire [SLOTS*`TAK_HIDX_W-1:0] cc_hidx;
  wire [LAYERS*4-1:0] cc_keep;
  wire [LAYERS*POS_W-1:0] cc_base;
  genvar g;
  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_slot
      assign ch_hits[`TAK_CH_HIT_W*g+:`TAK_CH_HIT_W] = {
        packed_layer[g], packed_hit[g][`TAK_COORD_W-1:0]
      };
      assign cc_hidx[`TAK_HIDX_W*g+:`TAK_HIDX_W] = packed_hit[g][ENTRY_W-1:`TAK_COORD_W];
    end
    for (g = 0; g < LAYERS; g = g + 1) begin : g_layer
      assign cc_keep[4*g+:4] = pack_layers_reg[g] ? pack_keep_reg[g] : 4'd0;
      assign cc_base[POS_W*g+:POS_W] = pack_base_reg[g][POS_W-1:0];
    end
  endgenerate

  assign ch_entry = {
    ch_hits,
    pack_base_reg[LAYERS],
    pack_cap_reg,
    combinations,
    pack_road_hits_reg,
    pack_missing_reg,
    pack_majority_reg,
    pack_layers_reg,
    pack_sector_reg,
    pack_road_reg
  };
  assign cc_entry = {
    pack_kind_reg, cc_hidx, cc_base, cc_keep, pack_cap_reg, combinations, pack_road_hits_reg
  };

  wire road_fits = (combinations != 9'd0);
  assign ch_push = pack_move && pack_road && road_fits;
  assign cc_push = pack_move && (!pack_road || road_fits);

  assign idle = !pack_valid_reg;

endmodule
