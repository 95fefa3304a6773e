// The sx_ctl testbench with the drain end checker bound in.
module tb_ctl_drain;

  tb_ctl u_tb ();

endmodule
