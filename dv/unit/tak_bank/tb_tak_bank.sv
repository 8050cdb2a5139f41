// Bank and penc unit test: one bank of 512, two banks, eight banks of 32, and the 16-pattern formal size
module tb_tak_bank;

  logic clk = 1'b0;
  int   banks;
  int   patterns;

  always #1 clk = ~clk;

  initial begin
    if (!$value$plusargs("banks=%d", banks)) banks = 1;
    if (!$value$plusargs("patterns=%d", patterns)) patterns = 512;
  end

  tb_tak_bank_env #(
      .NUM_BANKS    (1),
      .BANK_PATTERNS(512)
  ) u_one (
      .clk   (clk),
      .enable(banks == 1 && patterns == 512)
  );

  tb_tak_bank_env #(
      .NUM_BANKS    (2),
      .BANK_PATTERNS(512)
  ) u_two (
      .clk   (clk),
      .enable(banks == 2 && patterns == 512)
  );

  tb_tak_bank_env #(
      .NUM_BANKS    (8),
      .BANK_PATTERNS(32)
  ) u_eight (
      .clk   (clk),
      .enable(banks == 8 && patterns == 32)
  );

  tb_tak_bank_env #(
      .NUM_BANKS    (1),
      .BANK_PATTERNS(16)
  ) u_small (
      .clk   (clk),
      .enable(banks == 1 && patterns == 16)
  );

endmodule
