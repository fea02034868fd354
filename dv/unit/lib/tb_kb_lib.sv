module tb_kb_lib;

  logic clk;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  kb_lib_tb_core u_core (.clk_i(clk));

endmodule
