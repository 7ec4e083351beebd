// Register block testbench, full build
module tb_regs_full;

  tb_regs #(.Cfg(kls_pkg::KlsCfgFull)) u_tb ();

endmodule
