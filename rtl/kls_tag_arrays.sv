// Tag, replacement and deletion-map arrays
`include "kls_types.svh"
`include "kls_core_types.svh"

module kls_tag_arrays #(
    parameter kls_pkg::kls_cfg_t Cfg = kls_pkg::KlsCfgSmall,
    parameter type row_t = logic,
    parameter type entry_t = logic
) (
    input logic clk_i,
    input logic rst_ni,

    // Read at S0
    input logic                               read_i,
    input logic [kls_pkg::set_width(Cfg)-1:0] read_set_i,

    // Raw entries at S1, before their check
    output entry_t [Cfg.ways-1:0] raw_o,

    // Decoded row at S2
    input  logic                s1_valid_i,
    output row_t                row_o,
    output logic [Cfg.ways-1:0] tag_corrected_o,
    output logic                map_corrected_o,

    // Write at S4
    input logic                                     write_set_valid_i,
    input logic   [    kls_pkg::set_width(Cfg)-1:0] write_set_i,
    input logic   [                   Cfg.ways-1:0] tag_we_i,
    input entry_t [                   Cfg.ways-1:0] tags_i,
    input logic                                     repl_we_i,
    input logic   [Cfg.partitions*(Cfg.ways-1)-1:0] repl_i,
    input logic                                     map_we_i,
    input logic   [                   Cfg.ways-1:0] map_i
);

  `KLS_SLICE_TYPES(Cfg)
  `KLS_CORE_TYPES(Cfg)

  localparam int unsigned Ways = Cfg.ways;
  localparam int unsigned Sets = Cfg.sets;
  localparam int unsigned TagBits = $bits(tag_entry_t);
  localparam int unsigned TagCheckBits = kls_lib_pkg::kls_secded_check_width(TagBits);
  localparam int unsigned MapCheckBits = kls_lib_pkg::kls_secded_check_width(Ways);
  localparam int unsigned ReplBits = Cfg.partitions * (Ways - 1);

  typedef logic [TagBits+TagCheckBits-1:0] tag_word_t;
  typedef logic [Ways+MapCheckBits-1:0] map_word_t;

  tag_word_t  [Ways-1:0] tag_rdata;
  tag_word_t  [Ways-1:0] tag_raw_q;
  map_word_t             map_rdata;
  map_word_t             map_raw_q;
  repl_row_t             repl_rdata;
  repl_row_t             repl_raw_q;
  map_word_t             map_wdata;
  way_mask_t             tag_fatal;
  tag_entry_t [Ways-1:0] tags_fixed;
  way_mask_t             map_data;
  logic                  map_single;
  logic                  map_double;

  // Tag array, one RAM per way
  for (genvar way = 0; way < Ways; way++) begin : gen_way
    logic       [TagCheckBits-1:0] check;
    logic       [TagCheckBits-1:0] syndrome;
    tag_entry_t                    corrected;
    logic                          single_error;
    logic                          double_error;

    kls_secded_enc #(
        .DataWidth(TagBits)
    ) u_enc (
        .data_i (tags_i[way]),
        .check_o(check)
    );

    kls_ram_1r1w #(
        .Depth(Sets),
        .Width(TagBits + TagCheckBits)
    ) u_ram (
        .clk_i  (clk_i),
        .re_i   (read_i),
        .raddr_i(read_set_i),
        .rdata_o(tag_rdata[way]),
        .we_i   (write_set_valid_i && tag_we_i[way]),
        .waddr_i(write_set_i),
        .wdata_i({check, tags_i[way]})
    );

    kls_secded_dec #(
        .DataWidth(TagBits)
    ) u_dec (
        .data_i        (tag_raw_q[way][TagBits-1:0]),
        .check_i       (tag_raw_q[way][TagBits+:TagCheckBits]),
        .data_o        (corrected),
        .syndrome_o    (syndrome),
        .single_error_o(single_error),
        .double_error_o(double_error)
    );

    // Drop an entry that cannot be corrected
    assign tags_fixed[way] = double_error ? '0 : corrected;

    assign tag_corrected_o[way] = single_error;
    assign tag_fatal[way] = double_error;

    logic unused_syndrome;
    assign unused_syndrome = ^syndrome;
  end

  // Replacement array, not protected
  kls_ram_1r1w #(
      .Depth(Sets),
      .Width(ReplBits)
  ) u_repl_ram (
      .clk_i  (clk_i),
      .re_i   (read_i),
      .raddr_i(read_set_i),
      .rdata_o(repl_rdata),
      .we_i   (write_set_valid_i && repl_we_i),
      .waddr_i(write_set_i),
      .wdata_i(repl_i)
  );

  // Deletion map with its check bits
  kls_secded_enc #(
      .DataWidth(Ways)
  ) u_map_enc (
      .data_i (map_i),
      .check_o(map_wdata[Ways+:MapCheckBits])
  );

  assign map_wdata[Ways-1:0] = map_i;

  kls_ram_1r1w #(
      .Depth(Sets),
      .Width(Ways + MapCheckBits)
  ) u_map_ram (
      .clk_i  (clk_i),
      .re_i   (read_i),
      .raddr_i(read_set_i),
      .rdata_o(map_rdata),
      .we_i   (write_set_valid_i && map_we_i),
      .waddr_i(write_set_i),
      .wdata_i(map_wdata)
  );

  logic [MapCheckBits-1:0] map_syndrome;

  kls_secded_dec #(
      .DataWidth(Ways)
  ) u_map_dec (
      .data_i        (map_raw_q[Ways-1:0]),
      .check_i       (map_raw_q[Ways+:MapCheckBits]),
      .data_o        (map_data),
      .syndrome_o    (map_syndrome),
      .single_error_o(map_single),
      .double_error_o(map_double)
  );

  // Pass the raw entries to the pool lookup
  for (genvar way = 0; way < Ways; way++) begin : gen_raw
    assign raw_o[way] = entry_t'(tag_rdata[way][TagBits-1:0]);
  end

  // Hold the raw words for the S2 decode
  always_ff @(posedge clk_i) begin
    if (s1_valid_i) begin
      tag_raw_q  <= tag_rdata;
      map_raw_q  <= map_rdata;
      repl_raw_q <= repl_rdata;
    end
  end

  set_row_t row;

  assign row_o = row_t'(row);
  assign row = '{
          tags: tags_fixed,
          fatal: tag_fatal,
          repl: repl_raw_q,
          deleted: map_data,
          map_fatal: map_double
      };
  assign map_corrected_o = map_single;

  logic unused_signals;
  assign unused_signals = ^map_syndrome;

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({read_i, write_set_valid_i}))
  else $error("kls_tag_arrays: unknown read or write enable");

  assert property (@(posedge clk_i) disable iff (!rst_ni) write_set_valid_i |-> !$isunknown(
      {write_set_i, tag_we_i, repl_we_i, map_we_i}
  ))
  else $error("kls_tag_arrays: unknown write address or enables");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_set_valid_i |-> (tag_we_i != '0 || repl_we_i || map_we_i))
  else $error("kls_tag_arrays: write without enables");
`endif

endmodule
