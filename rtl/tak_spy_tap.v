// One spy buffer. While recording, each word of the tap goes into the RAM at the next write
// position. An event begins at a word marked by the spy top or at the first word after a reset
// or restart, and its tag and start position are shifted into a list of the last EVENTS
// events, newest first. Each kept event has a lapped bit, set when the write position comes
// back to its start. The list is searched for the failing tag every cycle and the result is
// registered, so the spy top only picks one tap's result.
`include "tak_defs.vh"

module tak_spy_tap #(
    parameter ENTRY_W = 41,
    parameter DEPTH   = 256,
    parameter ADDR_W  = 8,
    parameter EVENTS  = 16
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  restart,
    input  wire                  hold,
    // Recording
    input  wire                  record,
    input  wire [   ENTRY_W-1:0] record_entry,
    input  wire                  record_begin,
    input  wire [`TAK_TAG_W-1:0] record_tag,
    // Reading while frozen
    input  wire                  read,
    input  wire [    ADDR_W-1:0] read_pos,
    output wire [   ENTRY_W-1:0] read_entry,
    // State and failing event
    input  wire [`TAK_TAG_W-1:0] fail_tag,
    output wire [    ADDR_W-1:0] next_pos,
    output wire                  wrapped,
    output wire                  fail_found,
    output wire [    ADDR_W-1:0] fail_pos,
    output wire                  fail_lapped
);

  localparam TAG_W = `TAK_TAG_W;
  localparam integer LAST_POS = DEPTH - 1;

  reg [ADDR_W-1:0] pos_reg;
  reg wrapped_reg;
  reg starting_reg;

  // Kept events, entry 0 newest
  reg [EVENTS-1:0] event_valid_reg;
  reg [EVENTS-1:0] event_lapped_reg;
  reg [EVENTS*TAG_W-1:0] event_tag_reg;
  reg [EVENTS*ADDR_W-1:0] event_start_reg;

  reg found_reg;
  reg [ADDR_W-1:0] found_pos_reg;
  reg found_lapped_reg;

  wire last_pos = (pos_reg == LAST_POS[ADDR_W-1:0]);
  wire begin_event = record && (starting_reg || record_begin);

  // A write at a kept start position overwrites that event's first word
  reg [EVENTS-1:0] lapping;
  integer i;
  always @(*) begin
    for (i = 0; i < EVENTS; i = i + 1) begin
      lapping[i] = record && event_valid_reg[i] && (event_start_reg[i*ADDR_W+:ADDR_W] == pos_reg);
    end
  end

  wire [EVENTS-1:0] lapped_next = event_lapped_reg | lapping;

  // Position and event list
  always @(posedge clk) begin
    if (!rst_n || restart) begin
      pos_reg          <= {ADDR_W{1'b0}};
      wrapped_reg      <= 1'b0;
      starting_reg     <= 1'b1;
      event_valid_reg  <= {EVENTS{1'b0}};
      event_lapped_reg <= {EVENTS{1'b0}};
    end else if (record) begin
      pos_reg      <= last_pos ? {ADDR_W{1'b0}} : pos_reg + 1'b1;
      starting_reg <= 1'b0;
      if (last_pos) begin
        wrapped_reg <= 1'b1;
      end
      if (begin_event) begin
        event_valid_reg  <= {event_valid_reg[EVENTS-2:0], 1'b1};
        event_lapped_reg <= {lapped_next[EVENTS-2:0], 1'b0};
      end else begin
        event_lapped_reg <= lapped_next;
      end
    end
  end

  always @(posedge clk) begin
    if (begin_event) begin
      event_tag_reg   <= {event_tag_reg[(EVENTS-1)*TAG_W-1:0], record_tag};
      event_start_reg <= {event_start_reg[(EVENTS-1)*ADDR_W-1:0], pos_reg};
    end
  end

  // Failing tag search, newest match first
  wire [EVENTS-1:0] match;
  genvar g;
  generate
    for (g = 0; g < EVENTS; g = g + 1) begin : g_match
      assign match[g] = event_valid_reg[g] && (event_tag_reg[g*TAG_W+:TAG_W] == fail_tag);
    end
  endgenerate

  wire [EVENTS-1:0] newest = match & (~match + 1'b1);

  reg  [ADDR_W-1:0] newest_pos;
  always @(*) begin
    newest_pos = {ADDR_W{1'b0}};
    for (i = 0; i < EVENTS; i = i + 1) begin
      newest_pos = newest_pos | (event_start_reg[i*ADDR_W+:ADDR_W] & {ADDR_W{newest[i]}});
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      found_reg        <= 1'b0;
      found_pos_reg    <= {ADDR_W{1'b0}};
      found_lapped_reg <= 1'b0;
    end else begin
      found_reg        <= |match;
      found_pos_reg    <= newest_pos;
      found_lapped_reg <= |(newest & event_lapped_reg);
    end
  end

  // Buffer RAM, written while recording and read only while held
  tak_ram_1p #(
      .WIDTH (ENTRY_W),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk    (clk),
      .en     (record || read),
      .wr     (record),
      .addr   (hold ? read_pos : pos_reg),
      .wr_data(record_entry),
      .rd_data(read_entry)
  );

  assign next_pos    = pos_reg;
  assign wrapped     = wrapped_reg;
  assign fail_found  = found_reg;
  assign fail_pos    = found_pos_reg;
  assign fail_lapped = found_lapped_reg;

endmodule
