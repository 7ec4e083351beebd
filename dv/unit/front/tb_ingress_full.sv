// Ingress testbench, full build
module tb_ingress_full;

  tb_ingress #(.Cfg(kls_pkg::KlsCfgFull)) u_tb ();

endmodule
