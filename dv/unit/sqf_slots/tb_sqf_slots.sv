// The sx_sqf random testbench with the slot ownership checker bound in.
module tb_sqf_slots;

  tb_sqf u_tb ();

endmodule
