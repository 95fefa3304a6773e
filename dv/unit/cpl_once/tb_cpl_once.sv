// The sx_cpl random testbench with the exactly-once completion checker bound in.
module tb_cpl_once;

  tb_cpl u_tb ();

endmodule
