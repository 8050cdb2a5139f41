// Miter of the ingress port against a copy with a mutant of its remembered end-event tag
module tak_ingress_port_miter (
    input wire        clk,
    input wire        rst_n,
    input wire        dp_flush,
    input wire        flush_busy,
    input wire        run,
    input wire [31:0] s_tdata,
    input wire [ 7:0] s_tuser,
    input wire        s_tlast,
    input wire        s_tvalid,
    input wire [ 7:0] stop_tag,
    input wire        stop_valid,
    input wire        stop_moved,
    input wire        forget,
    input wire        pop,
    input wire        start,
    input wire        ending,
    input wire [ 7:0] first_tag
);

  // Expected tag as tak_ingress_event drives it. It reads 0 until a start makes it known, and the
  // start takes the tag of the first word. While it is known a start keeps it, as the ending of
  // the event before has already moved it on, and an ending moves it one tag on. A flush, or a
  // forget without a start, makes it unknown again. Start and ending are left free here, which
  // covers every order the event logic can give them.
  reg       e_known_reg;
  reg [7:0] e_tag_reg;

  always @(posedge clk) begin
    if (!rst_n || dp_flush) begin
      e_known_reg <= 1'b0;
      e_tag_reg   <= 8'd0;
    end else if (start) begin
      e_known_reg <= 1'b1;
      if (!e_known_reg) begin
        e_tag_reg <= first_tag;
      end
    end else if (forget) begin
      e_known_reg <= 1'b0;
      e_tag_reg   <= 8'd0;
    end else if (ending && e_known_reg) begin
      e_tag_reg <= e_tag_reg + 8'd1;
    end
  end

  wire [68:0] gold_outputs;
  wire [92:0] gold_state;
  wire        gold_end_valid_reg;
  wire [ 7:0] gold_end_tag_reg;
  wire        gold_end_early_reg;
  wire [45:0] gold_fifo_in;
  wire [43:0] gold_fifo_out;

  wire [68:0] gate_outputs;
  wire [92:0] gate_state;
  wire        gate_end_valid_reg;
  wire [ 7:0] gate_end_tag_reg;
  wire        gate_end_early_reg;
  wire [45:0] gate_fifo_in;
  wire [43:0] gate_fifo_out;

  gold_side u_gold (
      .clk           (clk),
      .rst_n         (rst_n),
      .dp_flush      (dp_flush),
      .flush_busy    (flush_busy),
      .run           (run),
      .s_tdata       (s_tdata),
      .s_tuser       (s_tuser),
      .s_tlast       (s_tlast),
      .s_tvalid      (s_tvalid),
      .stop_tag      (stop_tag),
      .stop_valid    (stop_valid),
      .stop_moved    (stop_moved),
      .forget        (forget),
      .expected_tag  (e_tag_reg),
      .expected_known(e_known_reg),
      .pop           (pop),
      .outputs       (gold_outputs),
      .state         (gold_state),
      .end_valid_reg (gold_end_valid_reg),
      .end_tag_reg   (gold_end_tag_reg),
      .end_early_reg (gold_end_early_reg),
      .fifo_in       (gold_fifo_in),
      .fifo_out      (gold_fifo_out)
  );

  gate_side u_gate (
      .clk           (clk),
      .rst_n         (rst_n),
      .dp_flush      (dp_flush),
      .flush_busy    (flush_busy),
      .run           (run),
      .s_tdata       (s_tdata),
      .s_tuser       (s_tuser),
      .s_tlast       (s_tlast),
      .s_tvalid      (s_tvalid),
      .stop_tag      (stop_tag),
      .stop_valid    (stop_valid),
      .stop_moved    (stop_moved),
      .forget        (forget),
      .expected_tag  (e_tag_reg),
      .expected_known(e_known_reg),
      .pop           (pop),
      .outputs       (gate_outputs),
      .state         (gate_state),
      .end_valid_reg (gate_end_valid_reg),
      .end_tag_reg   (gate_end_tag_reg),
      .end_early_reg (gate_end_early_reg),
      .fifo_in       (gate_fifo_in),
      .fifo_out      (gate_fifo_out)
  );

  // The lemmas of the product's remembered tag. A tag kept while E is known and not taken early
  // lies 0 to 127 tags after E, or one tag before it in the cycle before it goes. A tag kept
  // while E is not known was taken early.
  wire [7:0] distance = gold_end_tag_reg - e_tag_reg;
  wire in_reach = (distance < 8'd128) || (distance == 8'd255);

  reg first_reg = 1'b1;
  always @(posedge clk) begin
    first_reg <= 1'b0;
  end

  // Both copies start from one power-up state, in a reset cycle
  always @* begin
    if (first_reg) begin
      assume (!rst_n && gold_state == gate_state);
    end
    assume (gold_fifo_out == gate_fifo_out);
    assert (gold_state == gate_state);
    assert (gold_outputs == gate_outputs);
    assert (gold_fifo_in == gate_fifo_in);
    if (!first_reg) begin
      assert (!(gold_end_valid_reg && e_known_reg && !gold_end_early_reg) || in_reach);
      assert (!(gold_end_valid_reg && !e_known_reg) || gold_end_early_reg);
    end
  end

endmodule
