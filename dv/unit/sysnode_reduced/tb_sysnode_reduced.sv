// The system node testbench with tri_ctrl at its reduced layout size.
module tb_sysnode_reduced;

  tb_sysnode tb ();

endmodule
