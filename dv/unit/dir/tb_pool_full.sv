// Sharer pool and pool credit testbench, full build
module tb_pool_full;

  tb_pool #(.Cfg(kls_pkg::KlsCfgFull)) u_tb ();

endmodule
