// Ingress lockstep testbench, full build
module tb_ingress_lockstep_full;

  tb_ingress_lockstep #(.Cfg(kls_pkg::KlsCfgFull)) u_tb ();

endmodule
