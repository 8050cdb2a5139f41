// Copy RAM reads and upsets of tb_tak_top on the netlist
module tak_gls_copy_port (
    input wire clk
);

  import "DPI-C" function int tak_gls_copy_place(input string scope);
  import "DPI-C" function int tak_gls_copy_poll(input int place, output int line, output bit [38:0] word);
  import "DPI-C" function void tak_gls_copy_seen(input int place, input bit [38:0] word);

  int place = -1;
  int action;
  int line;
  bit [38:0] word;

  initial place = tak_gls_copy_place($sformatf("%m"));

  // Same falling edge as the deposit of the RTL run, away from every write of the RAM
  always @(negedge clk)
    if (place >= 0) begin
      action = tak_gls_copy_poll(place, line, word);
      if (action == 2) fakeram7_2048x39.u_core.mem_reg[line] = word;
      if (action != 0) tak_gls_copy_seen(place, fakeram7_2048x39.u_core.mem_reg[line]);
    end

endmodule

// The netlist keeps no RTL names for the copy RAM, but its macros are still behavioural models, so
// the testbench reaches their arrays from inside
bind fakeram7_2048x39 tak_gls_copy_port u_gls_copy (.clk(clk));
