// Slice data buffer
`include "kls_types.svh"

module kls_data_buf #(
    parameter kls_pkg::kls_cfg_t Cfg = kls_pkg::KlsCfgSmall,
    localparam int unsigned Slots = Cfg.trackers + Cfg.wb_entries,
    localparam int unsigned SlotWidth = kls_pkg::clog2_min1(Slots),
    localparam int unsigned Beats = kls_pkg::BeatsPerLine,
    localparam int unsigned BeatIndexWidth = $clog2(kls_pkg::BeatsPerLine)
) (
    input logic clk_i,
    input logic rst_ni,

    // Memory read beats, one queue per bank
    input  logic                          rbeat_valid_i,
    input  logic [         SlotWidth-1:0] rbeat_slot_i,
    input  logic [    BeatIndexWidth-1:0] rbeat_index_i,
    input  logic [kls_pkg::BeatWidth-1:0] rbeat_data_i,
    input  logic                          rbeat_poison_i,
    output logic [             Beats-1:0] rbeat_ready_o,

    // I/O write beats, one queue per bank
    input  logic                          iobeat_valid_i,
    input  logic [         SlotWidth-1:0] iobeat_slot_i,
    input  logic [    BeatIndexWidth-1:0] iobeat_index_i,
    input  logic [kls_pkg::BeatWidth-1:0] iobeat_data_i,
    input  logic                          iobeat_poison_i,
    output logic [             Beats-1:0] iobeat_ready_o,

    // Pulled core lines through the skid register
    input  logic                          cline_valid_i,
    input  logic [         SlotWidth-1:0] cline_slot_i,
    input  logic [kls_pkg::LineWidth-1:0] cline_data_i,
    input  logic [             Beats-1:0] cline_poison_i,
    output logic                          cline_ready_o,

    // Line queue reservations
    output logic       line_avail_o,
    output logic       line_avail2_o,
    input  logic [1:0] line_reserve_i,
    input  logic       line_release_i,

    // Line queue writes, S5 lines ahead of ack lines
    input logic                          pline_valid_i,
    input logic [         SlotWidth-1:0] pline_slot_i,
    input logic [kls_pkg::LineWidth-1:0] pline_data_i,
    input logic [             Beats-1:0] pline_poison_i,
    input logic                          fline_valid_i,
    input logic [         SlotWidth-1:0] fline_slot_i,
    input logic [kls_pkg::LineWidth-1:0] fline_data_i,
    input logic [             Beats-1:0] fline_poison_i,
    input logic                          aline_valid_i,
    input logic [         SlotWidth-1:0] aline_slot_i,
    input logic [kls_pkg::LineWidth-1:0] aline_data_i,
    input logic [             Beats-1:0] aline_poison_i,

    // Slots with writes still on their way to the banks
    output logic [Slots-1:0] slot_busy_o,

    // Whole-line read at S3, data at S4
    input  logic                          pipe_rd_valid_i,
    input  logic [         SlotWidth-1:0] pipe_rd_slot_i,
    output logic [             Beats-1:0] pipe_rd_stored_o,
    output logic [kls_pkg::LineWidth-1:0] pipe_rd_data_o,
    output logic [             Beats-1:0] pipe_rd_poison_o,
    input  logic                          pipe_rd_used_i,

    // Core data reader, a whole line
    input  logic                          core_rd_valid_i,
    input  logic [         SlotWidth-1:0] core_rd_slot_i,
    output logic                          core_rd_ready_o,
    output logic                          core_out_valid_o,
    output logic [kls_pkg::LineWidth-1:0] core_out_data_o,
    output logic [             Beats-1:0] core_out_poison_o,
    input  logic                          core_out_ready_i,

    // AXI W reader, beats in order
    input  logic                          w_rd_valid_i,
    input  logic [         SlotWidth-1:0] w_rd_slot_i,
    output logic                          w_rd_ready_o,
    output logic                          w_out_valid_o,
    output logic [kls_pkg::BeatWidth-1:0] w_out_data_o,
    output logic                          w_out_poison_o,
    output logic                          w_out_last_o,
    input  logic                          w_out_ready_i,

    // I/O read data reader, beats in order
    input  logic                          io_rd_valid_i,
    input  logic [         SlotWidth-1:0] io_rd_slot_i,
    output logic                          io_rd_ready_o,
    output logic                          io_out_valid_o,
    output logic [kls_pkg::BeatWidth-1:0] io_out_data_o,
    output logic [    BeatIndexWidth-1:0] io_out_index_o,
    output logic                          io_out_poison_o,
    output logic                          io_out_last_o,
    input  logic                          io_out_ready_i,

    // ECC error reports
    output logic                 error_valid_o,
    output logic                 error_uncorrectable_o,
    output logic [SlotWidth-1:0] error_slot_o,
    output logic [          1:0] error_reader_o
);

  localparam int unsigned Words = kls_pkg::WordsPerBeat;
  localparam int unsigned WordWidth = kls_pkg::WordWidth;
  localparam int unsigned CheckWidth = kls_lib_pkg::kls_secded_check_width(WordWidth);
  localparam int unsigned CodeWidth = WordWidth + CheckWidth;
  localparam int unsigned BankWidth = Words * CodeWidth + 1;
  localparam int unsigned BeatQueueDepth = 2;
  localparam int unsigned LineDepth = 4;
  localparam int unsigned LinePtrWidth = $clog2(LineDepth);
  localparam int unsigned LineCountWidth = $clog2(LineDepth + 1);
  localparam int unsigned Readers = 3;
  localparam int unsigned RequestDepth = 2;
  localparam int unsigned OutDepth = 2;

  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [BeatIndexWidth-1:0] beat_index_t;
  typedef logic [kls_pkg::BeatWidth-1:0] beat_t;
  typedef logic [Beats-1:0][kls_pkg::BeatWidth-1:0] beats_t;
  typedef logic [BankWidth-1:0] bank_word_t;
  typedef logic [LinePtrWidth-1:0] line_ptr_t;
  typedef logic [LineCountWidth-1:0] line_count_t;

  typedef struct packed {
    slot_t slot;
    logic  poison;
    beat_t data;
  } beat_entry_t;

  typedef struct packed {
    slot_t            slot;
    logic [Beats-1:0] poison;
    beats_t           data;
  } line_entry_t;

  typedef struct packed {
    logic  poison;
    beat_t data;
  } out_beat_t;

  // Reader numbers in error reports, and the bank read owners
  typedef enum logic [1:0] {
    ReaderPipe = 2'd0,
    ReaderCore = 2'd1,
    ReaderW    = 2'd2,
    ReaderIo   = 2'd3
  } reader_e;

  if (Slots > (1 << SlotWidth) || Slots > 64) begin : gen_slot_check
    $error("kls_data_buf: %0d slots do not fit the buffer", Slots);
  end

  // Per-bank beat queues
  beat_entry_t [Beats-1:0][BeatQueueDepth-1:0] rq_q;
  logic        [Beats-1:0][BeatQueueDepth-1:0] rq_valid_q;
  beat_entry_t [Beats-1:0][BeatQueueDepth-1:0] ioq_q;
  logic        [Beats-1:0][BeatQueueDepth-1:0] ioq_valid_q;
  logic        [Beats-1:0]                     rq_push;
  logic        [Beats-1:0]                     rq_pop;
  logic        [Beats-1:0]                     ioq_push;
  logic        [Beats-1:0]                     ioq_pop;
  beat_entry_t                                 rbeat_entry;
  beat_entry_t                                 iobeat_entry;

  assign rbeat_entry  = '{slot: rbeat_slot_i, poison: rbeat_poison_i, data: rbeat_data_i};
  assign iobeat_entry = '{slot: iobeat_slot_i, poison: iobeat_poison_i, data: iobeat_data_i};

  for (genvar bank = 0; bank < Beats; bank++) begin : gen_beat_queue
    assign rbeat_ready_o[bank] = !rq_valid_q[bank][BeatQueueDepth-1];
    assign iobeat_ready_o[bank] = !ioq_valid_q[bank][BeatQueueDepth-1];
    assign rq_push[bank] = rbeat_valid_i && rbeat_ready_o[bank] &&
        rbeat_index_i == beat_index_t'(bank);
    assign ioq_push[bank] = iobeat_valid_i && iobeat_ready_o[bank] &&
        iobeat_index_i == beat_index_t'(bank);
  end

  // Shift the beat queues towards entry 0
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rq_valid_q  <= '0;
      ioq_valid_q <= '0;
    end else begin
      for (int unsigned bank = 0; bank < Beats; bank++) begin
        rq_valid_q[bank]  <= next_valid(rq_valid_q[bank], rq_push[bank], rq_pop[bank]);
        ioq_valid_q[bank] <= next_valid(ioq_valid_q[bank], ioq_push[bank], ioq_pop[bank]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned bank = 0; bank < Beats; bank++) begin
      if (rq_pop[bank]) begin
        rq_q[bank][0] <= rq_q[bank][1];
      end
      if (rq_push[bank]) begin
        rq_q[bank][push_place(rq_valid_q[bank], rq_pop[bank])] <= rbeat_entry;
      end
      if (ioq_pop[bank]) begin
        ioq_q[bank][0] <= ioq_q[bank][1];
      end
      if (ioq_push[bank]) begin
        ioq_q[bank][push_place(ioq_valid_q[bank], ioq_pop[bank])] <= iobeat_entry;
      end
    end
  end

  function automatic logic [BeatQueueDepth-1:0] next_valid(logic [BeatQueueDepth-1:0] valid,
                                                           logic push, logic pop);
    logic [BeatQueueDepth-1:0] shifted;
    shifted = pop ? {1'b0, valid[BeatQueueDepth-1:1]} : valid;
    if (push) begin
      shifted = {shifted[BeatQueueDepth-2:0], 1'b1};
    end
    return shifted;
  endfunction

  function automatic logic push_place(logic [BeatQueueDepth-1:0] valid, logic pop);
    return pop ? valid[1] : valid[0];
  endfunction

  // Skid register for a pulled line
  logic                    skid_valid_q;
  line_entry_t             skid_q;
  logic        [Beats-1:0] skid_left_q;
  logic        [Beats-1:0] skid_write;
  logic                    cline_take;

  assign cline_ready_o = !skid_valid_q;
  assign cline_take = cline_valid_i && cline_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_valid_q <= 1'b0;
      skid_left_q  <= '0;
    end else if (cline_take) begin
      skid_valid_q <= 1'b1;
      skid_left_q  <= '1;
    end else begin
      skid_left_q  <= skid_left_q & ~skid_write;
      skid_valid_q <= (skid_left_q & ~skid_write) != '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cline_take) begin
      skid_q <= '{slot: cline_slot_i, poison: cline_poison_i, data: cline_data_i};
    end
  end

  // Line queue with one read pointer per bank
  line_entry_t [LineDepth-1:0]            line_q;
  logic        [LineDepth-1:0][Beats-1:0] line_left_q;
  line_ptr_t                              line_head_q;
  line_ptr_t                              line_tail_q;
  line_count_t                            line_used_q;
  line_count_t                            line_reserved_q;
  line_ptr_t   [    Beats-1:0]            line_bank_ptr_q;
  logic        [    Beats-1:0]            line_bank_valid;
  logic        [    Beats-1:0]            line_write;
  logic                                   line_pop;
  line_count_t                            line_pushes;
  line_count_t                            line_free;

  line_ptr_t                              fline_place;
  line_ptr_t                              aline_place;

  assign line_pushes = line_count_t'(pline_valid_i) + line_count_t'(fline_valid_i) +
      line_count_t'(aline_valid_i);
  assign fline_place = line_tail_q + line_ptr_t'(pline_valid_i);
  assign aline_place = fline_place + line_ptr_t'(fline_valid_i);
  assign line_free = line_count_t'(LineDepth) - line_used_q - line_reserved_q;
  assign line_avail_o = line_free >= line_count_t'(2);
  assign line_avail2_o = line_free >= line_count_t'(3);
  assign line_pop = (line_used_q != '0) && ((line_left_q[line_head_q] & ~line_write) == '0);

  for (genvar bank = 0; bank < Beats; bank++) begin : gen_line_bank
    assign line_bank_valid[bank] = line_left_q[line_bank_ptr_q[bank]][bank];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_left_q     <= '0;
      line_head_q     <= '0;
      line_tail_q     <= '0;
      line_used_q     <= '0;
      line_reserved_q <= '0;
      line_bank_ptr_q <= '0;
    end else begin
      for (int unsigned bank = 0; bank < Beats; bank++) begin
        if (line_write[bank]) begin
          line_left_q[line_bank_ptr_q[bank]][bank] <= 1'b0;
          line_bank_ptr_q[bank] <= line_bank_ptr_q[bank] + 1'b1;
        end
      end
      if (pline_valid_i) begin
        line_left_q[line_tail_q] <= '1;
      end
      if (fline_valid_i) begin
        line_left_q[fline_place] <= '1;
      end
      if (aline_valid_i) begin
        line_left_q[aline_place] <= '1;
      end
      line_tail_q <= line_tail_q + line_ptr_t'(line_pushes);
      line_head_q <= line_head_q + line_ptr_t'(line_pop);
      line_used_q <= line_used_q + line_pushes - line_count_t'(line_pop);
      line_reserved_q <= line_reserved_q + line_count_t'(line_reserve_i) -
          line_count_t'(pline_valid_i) - line_count_t'(fline_valid_i) -
          line_count_t'(line_release_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (pline_valid_i) begin
      line_q[line_tail_q] <= '{slot: pline_slot_i, poison: pline_poison_i, data: pline_data_i};
    end
    if (fline_valid_i) begin
      line_q[fline_place] <= '{slot: fline_slot_i, poison: fline_poison_i, data: fline_data_i};
    end
    if (aline_valid_i) begin
      line_q[aline_place] <= '{slot: aline_slot_i, poison: aline_poison_i, data: aline_data_i};
    end
  end

  // Pick one write per bank, the line queue first
  // Ack lines take no reservation. The line queue drains a line in every cycle in which it holds
  // one, and S3 reserves only while two entries are free, so an ack line always finds room.
  logic       [Beats-1:0] bank_we;
  slot_t      [Beats-1:0] bank_waddr;
  logic       [Beats-1:0] write_poison;
  beat_t      [Beats-1:0] write_data;
  bank_word_t [Beats-1:0] bank_wdata;

  always_comb begin
    for (int unsigned bank = 0; bank < Beats; bank++) begin
      rq_pop[bank]       = 1'b0;
      ioq_pop[bank]      = 1'b0;
      line_write[bank]   = 1'b0;
      skid_write[bank]   = 1'b0;
      bank_we[bank]      = 1'b1;
      bank_waddr[bank]   = skid_q.slot;
      write_poison[bank] = skid_q.poison[bank];
      write_data[bank]   = skid_q.data[bank];
      if (line_bank_valid[bank]) begin
        line_write[bank]   = 1'b1;
        bank_waddr[bank]   = line_q[line_bank_ptr_q[bank]].slot;
        write_poison[bank] = line_q[line_bank_ptr_q[bank]].poison[bank];
        write_data[bank]   = line_q[line_bank_ptr_q[bank]].data[bank];
      end else if (rq_valid_q[bank][0]) begin
        rq_pop[bank]       = 1'b1;
        bank_waddr[bank]   = rq_q[bank][0].slot;
        write_poison[bank] = rq_q[bank][0].poison;
        write_data[bank]   = rq_q[bank][0].data;
      end else if (ioq_valid_q[bank][0]) begin
        ioq_pop[bank]      = 1'b1;
        bank_waddr[bank]   = ioq_q[bank][0].slot;
        write_poison[bank] = ioq_q[bank][0].poison;
        write_data[bank]   = ioq_q[bank][0].data;
      end else if (skid_left_q[bank]) begin
        skid_write[bank] = 1'b1;
      end else begin
        bank_we[bank] = 1'b0;
      end
    end
  end

  // Encode each beat at its bank
  for (genvar bank = 0; bank < Beats; bank++) begin : gen_encode
    for (genvar word = 0; word < Words; word++) begin : gen_word
      logic [ WordWidth-1:0] data_word;
      logic [CheckWidth-1:0] check_word;

      assign data_word = write_data[bank][word*WordWidth+:WordWidth];

      kls_secded_enc #(
          .DataWidth(WordWidth)
      ) u_enc (
          .data_i (data_word),
          .check_o(check_word)
      );

      assign bank_wdata[bank][word*CodeWidth+:CodeWidth] = {check_word, data_word};
    end
    assign bank_wdata[bank][BankWidth-1] = write_poison[bank];
  end

  // Keep each beat's written poison bit beside the banks for the S3 decision
  logic [Slots-1:0][Beats-1:0] stored_poison_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stored_poison_q <= '0;
    end else begin
      for (int unsigned bank = 0; bank < Beats; bank++) begin
        if (bank_we[bank]) begin
          stored_poison_q[bank_waddr[bank]][bank] <= write_poison[bank];
        end
      end
    end
  end

  assign pipe_rd_stored_o = stored_poison_q[pipe_rd_slot_i];

  // Mark slots with writes on their way
  always_comb begin
    slot_busy_o = '0;
    for (int unsigned bank = 0; bank < Beats; bank++) begin
      for (int unsigned place = 0; place < BeatQueueDepth; place++) begin
        if (rq_valid_q[bank][place]) begin
          slot_busy_o[rq_q[bank][place].slot] = 1'b1;
        end
        if (ioq_valid_q[bank][place]) begin
          slot_busy_o[ioq_q[bank][place].slot] = 1'b1;
        end
      end
    end
    for (int unsigned entry = 0; entry < LineDepth; entry++) begin
      if (line_left_q[entry] != '0) begin
        slot_busy_o[line_q[entry].slot] = 1'b1;
      end
    end
    if (skid_valid_q) begin
      slot_busy_o[skid_q.slot] = 1'b1;
    end
  end

  // Reader request queues
  slot_t [Readers-1:0][RequestDepth-1:0] request_q;
  logic  [Readers-1:0][RequestDepth-1:0] request_valid_q;
  logic  [Readers-1:0]                   request_push;
  slot_t [Readers-1:0]                   request_slot;
  logic  [Readers-1:0]                   request_pop;
  logic  [Readers-1:0]                   request_ready;

  assign request_push[0] = core_rd_valid_i && request_ready[0];
  assign request_push[1] = w_rd_valid_i && request_ready[1];
  assign request_push[2] = io_rd_valid_i && request_ready[2];
  assign request_slot[0] = core_rd_slot_i;
  assign request_slot[1] = w_rd_slot_i;
  assign request_slot[2] = io_rd_slot_i;
  assign core_rd_ready_o = request_ready[0];
  assign w_rd_ready_o = request_ready[1];
  assign io_rd_ready_o = request_ready[2];

  for (genvar reader = 0; reader < Readers; reader++) begin : gen_request
    assign request_ready[reader] = !request_valid_q[reader][RequestDepth-1];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_valid_q <= '0;
    end else begin
      for (int unsigned reader = 0; reader < Readers; reader++) begin
        request_valid_q[reader] <=
            next_valid(request_valid_q[reader], request_push[reader], request_pop[reader]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned reader = 0; reader < Readers; reader++) begin
      if (request_pop[reader]) begin
        request_q[reader][0] <= request_q[reader][1];
      end
      if (request_push[reader]) begin
        request_q[reader][push_place(request_valid_q[reader], request_pop[reader])] <=
            request_slot[reader];
      end
    end
  end

  // Decide which beats of its line each reader may read
  // A reader reads any beat of its current line whose bank is free, so it catches up after a
  // cycle lost to an S3 read. Each beat position keeps two beats, so a reader never runs more
  // than one line ahead of its output.
  logic [Readers-1:0][Beats-1:0] issued_q;
  logic [Readers-1:0][Beats-1:0] position_room;
  logic [Readers-1:0][Beats-1:0] reader_wants;
  logic [Readers-1:0][Beats-1:0] reader_grant;
  logic [Readers-1:0][Beats-1:0] inflight_q;
  logic [Readers-1:0][Beats-1:0][OutDepth-1:0] position_valid_q;

  for (genvar reader = 0; reader < Readers; reader++) begin : gen_wants
    for (genvar bank = 0; bank < Beats; bank++) begin : gen_bank_wants
      assign position_room[reader][bank] = inflight_q[reader][bank] ?
          !position_valid_q[reader][bank][0] : !position_valid_q[reader][bank][OutDepth-1];
      assign reader_wants[reader][bank] = request_valid_q[reader][0] &&
          !issued_q[reader][bank] && position_room[reader][bank] &&
          !slot_busy_o[request_q[reader][0]];
    end
    assign request_pop[reader] = request_valid_q[reader][0] &&
        ((issued_q[reader] | reader_grant[reader]) == '1);
  end

  // Grant each bank's read port, the S3 read first, then round robin
  logic    [Beats-1:0][1:0] bank_last_q;
  logic    [Beats-1:0]      bank_re;
  slot_t   [Beats-1:0]      bank_raddr;
  reader_e [Beats-1:0]      bank_owner;

  always_comb begin
    reader_grant = '0;
    for (int unsigned bank = 0; bank < Beats; bank++) begin
      logic found;
      bank_re[bank]    = pipe_rd_valid_i;
      bank_raddr[bank] = pipe_rd_slot_i;
      bank_owner[bank] = ReaderPipe;
      found            = 1'b0;
      if (!pipe_rd_valid_i) begin
        for (int unsigned reader = 0; reader < Readers; reader++) begin
          if (!found && reader_wants[reader][bank] && reader > 32'(bank_last_q[bank])) begin
            found                      = 1'b1;
            reader_grant[reader][bank] = 1'b1;
            bank_re[bank]              = 1'b1;
            bank_raddr[bank]           = request_q[reader][0];
            bank_owner[bank]           = reader_e'(reader + 1);
          end
        end
        for (int unsigned reader = 0; reader < Readers; reader++) begin
          if (!found && reader_wants[reader][bank] && reader <= 32'(bank_last_q[bank])) begin
            found                      = 1'b1;
            reader_grant[reader][bank] = 1'b1;
            bank_re[bank]              = 1'b1;
            bank_raddr[bank]           = request_q[reader][0];
            bank_owner[bank]           = reader_e'(reader + 1);
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned bank = 0; bank < Beats; bank++) begin
        bank_last_q[bank] <= 2'(Readers - 1);
      end
      issued_q   <= '0;
      inflight_q <= '0;
    end else begin
      for (int unsigned bank = 0; bank < Beats; bank++) begin
        for (int unsigned reader = 0; reader < Readers; reader++) begin
          if (reader_grant[reader][bank]) begin
            bank_last_q[bank] <= 2'(reader);
          end
        end
      end
      for (int unsigned reader = 0; reader < Readers; reader++) begin
        issued_q[reader] <= request_pop[reader] ? '0 : (issued_q[reader] | reader_grant[reader]);
      end
      inflight_q <= reader_grant;
    end
  end

  // Banks
  bank_word_t [Beats-1:0] bank_rdata;

  for (genvar bank = 0; bank < Beats; bank++) begin : gen_bank
    kls_ram_1r1w #(
        .Depth(Slots),
        .Width(BankWidth)
    ) u_ram (
        .clk_i  (clk_i),
        .re_i   (bank_re[bank]),
        .raddr_i(bank_raddr[bank]),
        .rdata_o(bank_rdata[bank]),
        .we_i   (bank_we[bank]),
        .waddr_i(bank_waddr[bank]),
        .wdata_i(bank_wdata[bank])
    );
  end

  // Remember who read each bank
  logic    [Beats-1:0] read_valid_q;
  reader_e [Beats-1:0] read_owner_q;
  slot_t   [Beats-1:0] read_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= '0;
      read_owner_q <= {Beats{ReaderPipe}};
      read_slot_q  <= '0;
    end else begin
      read_valid_q <= bank_re;
      read_owner_q <= bank_owner;
      read_slot_q  <= bank_raddr;
    end
  end

  // Correct each bank's read
  beats_t             read_data;
  logic   [Beats-1:0] read_poison;
  logic   [Beats-1:0] read_corrected;
  logic   [Beats-1:0] read_uncorrectable;

  for (genvar bank = 0; bank < Beats; bank++) begin : gen_decode
    logic [Words-1:0] single_error;
    logic [Words-1:0] double_error;
    logic [Words-1:0][CheckWidth-1:0] syndrome;

    for (genvar word = 0; word < Words; word++) begin : gen_word
      kls_secded_dec #(
          .DataWidth(WordWidth)
      ) u_dec (
          .data_i        (bank_rdata[bank][word*CodeWidth+:WordWidth]),
          .check_i       (bank_rdata[bank][word*CodeWidth+WordWidth+:CheckWidth]),
          .data_o        (read_data[bank][word*WordWidth+:WordWidth]),
          .syndrome_o    (syndrome[word]),
          .single_error_o(single_error[word]),
          .double_error_o(double_error[word])
      );
    end

    // Report an S3 read only when the pipeline uses its line
    logic reported;

    assign reported = read_valid_q[bank] && (read_owner_q[bank] != ReaderPipe || pipe_rd_used_i);
    assign read_uncorrectable[bank] = reported && (|double_error);
    assign read_corrected[bank] = reported && (|single_error) && !(|double_error);
    assign read_poison[bank] = bank_rdata[bank][BankWidth-1] || (|double_error);

    logic unused_syndrome;
    assign unused_syndrome = ^syndrome;
  end

  assign pipe_rd_data_o   = read_data;
  assign pipe_rd_poison_o = read_poison;

  // Keep each read beat at its position, two deep, for its reader
  out_beat_t [Readers-1:0][Beats-1:0][OutDepth-1:0] position_q;
  logic      [Readers-1:0][Beats-1:0]               position_push;
  logic      [Readers-1:0][Beats-1:0]               position_pop;
  out_beat_t [  Beats-1:0]                          landed_beat;

  for (genvar bank = 0; bank < Beats; bank++) begin : gen_landed
    assign landed_beat[bank] = '{poison: read_poison[bank], data: read_data[bank]};
    for (genvar reader = 0; reader < Readers; reader++) begin : gen_landed_reader
      assign position_push[reader][bank] = read_valid_q[bank] &&
          read_owner_q[bank] == reader_e'(reader + 1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      position_valid_q <= '0;
    end else begin
      for (int unsigned reader = 0; reader < Readers; reader++) begin
        for (int unsigned bank = 0; bank < Beats; bank++) begin
          position_valid_q[reader][bank] <= next_valid(
              position_valid_q[reader][bank],
              position_push[reader][bank],
              position_pop[reader][bank]
          );
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned reader = 0; reader < Readers; reader++) begin
      for (int unsigned bank = 0; bank < Beats; bank++) begin
        if (position_pop[reader][bank]) begin
          position_q[reader][bank][0] <= position_q[reader][bank][1];
        end
        if (position_push[reader][bank]) begin
          position_q[reader][bank][push_place(position_valid_q[reader][bank],
                                              position_pop[reader][bank])] <= landed_beat[bank];
        end
      end
    end
  end

  // Offer a whole line to the core data channel
  logic core_pop;

  always_comb begin
    core_out_valid_o = 1'b1;
    for (int unsigned bank = 0; bank < Beats; bank++) begin
      core_out_valid_o &= position_valid_q[0][bank][0];
      core_out_data_o[bank*kls_pkg::BeatWidth+:kls_pkg::BeatWidth] = position_q[0][bank][0].data;
      core_out_poison_o[bank] = position_q[0][bank][0].poison;
    end
  end

  assign core_pop = core_out_valid_o && core_out_ready_i;
  assign position_pop[0] = {Beats{core_pop}};

  // Offer the W and I/O beats in order
  beat_index_t [1:0] out_beat_q;
  logic        [1:0] beat_pop;

  for (genvar port = 0; port < 2; port++) begin : gen_beat_out
    always_comb begin
      position_pop[port+1] = '0;
      position_pop[port+1][out_beat_q[port]] = beat_pop[port];
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        out_beat_q[port] <= '0;
      end else if (beat_pop[port]) begin
        out_beat_q[port] <= out_beat_q[port] + 1'b1;
      end
    end
  end

  assign w_out_valid_o   = position_valid_q[1][out_beat_q[0]][0];
  assign w_out_data_o    = position_q[1][out_beat_q[0]][0].data;
  assign w_out_poison_o  = position_q[1][out_beat_q[0]][0].poison;
  assign w_out_last_o    = out_beat_q[0] == beat_index_t'(Beats - 1);
  assign beat_pop[0]     = w_out_valid_o && w_out_ready_i;
  assign io_out_valid_o  = position_valid_q[2][out_beat_q[1]][0];
  assign io_out_data_o   = position_q[2][out_beat_q[1]][0].data;
  assign io_out_index_o  = out_beat_q[1];
  assign io_out_poison_o = position_q[2][out_beat_q[1]][0].poison;
  assign io_out_last_o   = out_beat_q[1] == beat_index_t'(Beats - 1);
  assign beat_pop[1]     = io_out_valid_o && io_out_ready_i;

  // Report one error a cycle, an uncorrectable one first
  logic    error_valid_q;
  logic    error_uncorrectable_q;
  slot_t   error_slot_q;
  reader_e error_reader_q;
  logic    error_found;
  logic    error_fatal;
  slot_t   error_slot;
  reader_e error_reader;

  always_comb begin
    error_found  = 1'b0;
    error_fatal  = 1'b0;
    error_slot   = '0;
    error_reader = ReaderPipe;
    for (int bank = Beats - 1; bank >= 0; bank--) begin
      if (read_corrected[bank] && !(|read_uncorrectable)) begin
        error_found  = 1'b1;
        error_slot   = read_slot_q[bank];
        error_reader = read_owner_q[bank];
      end
    end
    for (int bank = Beats - 1; bank >= 0; bank--) begin
      if (read_uncorrectable[bank]) begin
        error_found  = 1'b1;
        error_fatal  = 1'b1;
        error_slot   = read_slot_q[bank];
        error_reader = read_owner_q[bank];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_valid_q         <= 1'b0;
      error_uncorrectable_q <= 1'b0;
      error_slot_q          <= '0;
      error_reader_q        <= ReaderPipe;
    end else begin
      error_valid_q         <= error_found;
      error_uncorrectable_q <= error_fatal;
      error_slot_q          <= error_slot;
      error_reader_q        <= error_reader;
    end
  end

  assign error_valid_o         = error_valid_q;
  assign error_uncorrectable_o = error_uncorrectable_q;
  assign error_slot_o          = error_slot_q;
  assign error_reader_o        = error_reader_q;

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {
        rbeat_valid_i,
        iobeat_valid_i,
        cline_valid_i,
        pline_valid_i,
        aline_valid_i,
        fline_valid_i,
        pipe_rd_valid_i,
        core_rd_valid_i,
        w_rd_valid_i,
        io_rd_valid_i,
        line_reserve_i,
        line_release_i
      }
  ))
  else $error("kls_data_buf: unknown valid");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   line_reserve_i != '0 |-> line_avail_o && (line_reserve_i == 2'd1 || line_avail2_o))
  else $error("kls_data_buf: %0d line-queue entries reserved while not available", line_reserve_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) line_reserve_i != 2'd3)
  else $error("kls_data_buf: three line-queue entries reserved in one cycle");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   line_count_t'(pline_valid_i) + line_count_t'(fline_valid_i) +
                   line_count_t'(line_release_i) <= line_reserved_q)
  else $error("kls_data_buf: S5 line written or released without a reservation");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pipe_rd_valid_i |-> 32'(pipe_rd_slot_i) < Slots)
  else $error("kls_data_buf: S3 read of slot %0d", pipe_rd_slot_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rbeat_valid_i |-> 32'(rbeat_slot_i) < Slots && !$isunknown(
      rbeat_index_i
  ))
  else $error("kls_data_buf: memory beat for slot %0d", rbeat_slot_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   iobeat_valid_i |-> 32'(iobeat_slot_i) < Slots && !$isunknown(
      iobeat_index_i
  ))
  else $error("kls_data_buf: I/O beat for slot %0d", iobeat_slot_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   cline_valid_i |-> 32'(cline_slot_i) < Slots)
  else $error("kls_data_buf: pulled line for slot %0d", cline_slot_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pline_valid_i |-> 32'(pline_slot_i) < Slots)
  else $error("kls_data_buf: S5 line for slot %0d", pline_slot_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fline_valid_i |-> 32'(fline_slot_i) < Slots)
  else $error("kls_data_buf: forwarded line for slot %0d", fline_slot_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   aline_valid_i |-> 32'(aline_slot_i) < Slots)
  else $error("kls_data_buf: ack line for slot %0d", aline_slot_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   core_rd_valid_i |-> 32'(core_rd_slot_i) < Slots)
  else $error("kls_data_buf: core read of slot %0d", core_rd_slot_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_rd_valid_i |-> 32'(w_rd_slot_i) < Slots)
  else $error("kls_data_buf: W read of slot %0d", w_rd_slot_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) io_rd_valid_i |-> 32'(io_rd_slot_i) < Slots)
  else $error("kls_data_buf: I/O read of slot %0d", io_rd_slot_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(line_used_q) <= LineDepth)
  else $error("kls_data_buf: line queue holds %0d lines", line_used_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   w_out_valid_o && !w_out_ready_i |=> w_out_valid_o && $stable(
      {w_out_data_o, w_out_poison_o, w_out_last_o}
  ))
  else $error("kls_data_buf: W beat changed before it was taken");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   core_out_valid_o && !core_out_ready_i |=> core_out_valid_o && $stable(
      {core_out_data_o, core_out_poison_o}
  ))
  else $error("kls_data_buf: core line changed before it was taken");
`endif

endmodule
