// Writeback bound, full build
module kls_wb_bound_full #(
    localparam kls_pkg::kls_cfg_t Cfg = kls_pkg::KlsCfgFull
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                                           take_valid_i,
    input logic [kls_pkg::clog2_min1(Cfg.wb_entries)-1:0] take_idx_i,
    input logic [           kls_pkg::part_width(Cfg)-1:0] take_part_i,
    input logic [                     Cfg.wb_entries-1:0] free_i,

    output logic [Cfg.partitions-1:0] full_o,
    output logic [Cfg.partitions-1:0] freed_o
);

  kls_wb_bound #(
      .Cfg(Cfg)
  ) u_wb_bound (
      .*
  );

endmodule
