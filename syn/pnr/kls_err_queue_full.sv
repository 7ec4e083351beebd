// Error queue, full build
module kls_err_queue_full #(
    localparam kls_pkg::kls_cfg_t Cfg = kls_pkg::KlsCfgFull,
    localparam int unsigned Sources = kls_pkg::ErrSources,
    localparam int unsigned Depth = 8,
    localparam int unsigned ReportWidth = $bits(kls_pkg::err_e) + kls_pkg::set_width(Cfg)
        + kls_pkg::way_width(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [Sources-1:0]                  report_valid_i,
    input logic [Sources-1:0][ReportWidth-1:0] report_i,

    output logic                           valid_o,
    output logic [        ReportWidth-1:0] report_o,
    output logic [kls_pkg::ErrDropWidth-1:0] dropped_o
);

  // Match the slice's report layout: code, set and way
  typedef struct packed {
    kls_pkg::err_e                          code;
    logic [kls_pkg::set_width(Cfg)-1:0] set;
    logic [kls_pkg::way_width(Cfg)-1:0] way;
  } error_report_t;

  error_report_t [Sources-1:0] reports;
  error_report_t               report;

  assign reports  = report_i;
  assign report_o = report;

  kls_err_queue #(
      .report_t(error_report_t),
      .Sources (Sources),
      .Depth   (Depth)
  ) u_err_queue (
      .clk_i,
      .rst_ni,
      .report_valid_i,
      .report_i (reports),
      .valid_o,
      .report_o (report),
      .dropped_o
  );

endmodule
