// Data array
`include "kls_types.svh"

module kls_data_array #(
    parameter kls_pkg::kls_cfg_t Cfg = kls_pkg::KlsCfgSmall,
    localparam int unsigned RowWidth = kls_pkg::set_width(Cfg) + kls_pkg::way_width(Cfg)
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             req_i,
    input  logic                             we_i,
    input  logic [             RowWidth-1:0] row_i,
    input  logic [   kls_pkg::LineWidth-1:0] wdata_i,
    output logic [   kls_pkg::LineWidth-1:0] rdata_o,
    output logic                             corrected_o,
    output logic [kls_pkg::BeatsPerLine-1:0] uncorrectable_o,
    output logic [             RowWidth-1:0] error_row_o
);

  `KLS_SLICE_TYPES(Cfg)

  localparam int unsigned Banks = kls_pkg::BeatsPerLine;
  localparam int unsigned Words = kls_pkg::WordsPerBeat;
  localparam int unsigned WordWidth = kls_pkg::WordWidth;
  localparam int unsigned CheckWidth = kls_lib_pkg::kls_secded_check_width(WordWidth);
  localparam int unsigned CodeWidth = WordWidth + CheckWidth;
  localparam int unsigned BankWidth = Words * CodeWidth;
  localparam int unsigned Rows = Cfg.sets * Cfg.ways;

  typedef logic [RowWidth-1:0] row_t;

  // Reject way counts that leave holes in the row space
  if ((1 << kls_pkg::way_width(Cfg)) != Cfg.ways) begin : gen_ways_check
    $error("kls_data_array: %0d ways do not pack into {set, way} rows", Cfg.ways);
  end

  line_t                                            wdata;
  logic  [Banks-1:0][BankWidth-1:0]                 bank_wdata;
  logic  [Banks-1:0][BankWidth-1:0]                 bank_rdata;
  logic  [Banks-1:0][    Words-1:0]                 single_error;
  logic  [Banks-1:0][    Words-1:0]                 double_error;
  logic  [Banks-1:0][    Words-1:0][CheckWidth-1:0] syndrome;
  line_t                                            rdata;
  logic                                             read_q;
  row_t                                             row_q;

  assign wdata = wdata_i;

  for (genvar bank = 0; bank < Banks; bank++) begin : gen_bank
    for (genvar word = 0; word < Words; word++) begin : gen_word
      localparam int unsigned DataLsb = (bank * Words + word) * WordWidth;

      logic [ WordWidth-1:0] write_word;
      logic [CheckWidth-1:0] write_check;
      logic [ WordWidth-1:0] read_word;
      logic [CheckWidth-1:0] read_check;

      // Encode the word on its way in
      assign write_word = wdata[DataLsb+:WordWidth];

      kls_secded_enc #(
          .DataWidth(WordWidth)
      ) u_enc (
          .data_i (write_word),
          .check_o(write_check)
      );

      assign bank_wdata[bank][word*CodeWidth+:CodeWidth] = {write_check, write_word};

      // Correct the word on its way out
      assign read_word = bank_rdata[bank][word*CodeWidth+:WordWidth];
      assign read_check = bank_rdata[bank][word*CodeWidth+WordWidth+:CheckWidth];

      kls_secded_dec #(
          .DataWidth(WordWidth)
      ) u_dec (
          .data_i        (read_word),
          .check_i       (read_check),
          .data_o        (rdata[DataLsb+:WordWidth]),
          .syndrome_o    (syndrome[bank][word]),
          .single_error_o(single_error[bank][word]),
          .double_error_o(double_error[bank][word])
      );
    end

    kls_ram_1rw #(
        .Depth(Rows),
        .Width(BankWidth)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (req_i),
        .we_i   (we_i),
        .addr_i (row_i),
        .wdata_i(bank_wdata[bank]),
        .rdata_o(bank_rdata[bank])
    );

    assign uncorrectable_o[bank] = read_q && (|double_error[bank]);
  end

  assign rdata_o = rdata;
  assign corrected_o = read_q && (|single_error);
  assign error_row_o = row_q;

  // Track the read in flight
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
    end else begin
      read_q <= req_i && !we_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_i && !we_i) begin
      row_q <= row_i;
    end
  end

  logic unused_syndrome;
  assign unused_syndrome = ^syndrome;

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(req_i))
  else $error("kls_data_array: unknown request");
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i |-> !$isunknown({we_i, row_i}))
  else $error("kls_data_array: unknown command or row");
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i |-> 32'(row_i) < Rows)
  else $error("kls_data_array: row %0d past %0d rows", row_i, Rows);
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i && we_i |-> !$isunknown(wdata_i))
  else $error("kls_data_array: unknown write data");
`endif

endmodule
