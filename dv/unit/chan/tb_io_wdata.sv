// I/O write-data stager testbench
`include "kls_types.svh"
`include "kls_unit.svh"

module tb_io_wdata;

  localparam kls_pkg::kls_cfg_t Cfg = kls_pkg::KlsCfgSmall;
  localparam int unsigned Trackers = Cfg.trackers;
  localparam int unsigned RandomBeats = 4000;

  `KLS_CHANNEL_TYPES(Cfg)
  `KLS_UNIT_CLOCK("tb_io_wdata", 5, 100_000)
  `KLS_UNIT_CASES("tb_io_wdata", 20, cycle)

  typedef logic [kls_pkg::tracker_width(Cfg)-1:0] trk_t;

  // Device under test
  logic                         wdata_valid;
  io_wdata_t                    wdata;
  logic                         wdata_ready;
  logic          [Trackers-1:0] open;
  logic          [Trackers-1:0] done_mask;
  logic                         lb_valid;
  trk_t                         lb_trk;
  logic          [         1:0] lb_index;
  logic          [       255:0] lb_data;
  logic                         lb_poison;
  logic                         error_valid;
  kls_pkg::err_e                error_code;

  kls_io_wdata #(
      .Cfg       (Cfg),
      .io_wdata_t(io_wdata_t)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .io_wdata_valid_i(wdata_valid),
      .io_wdata_i      (wdata),
      .io_wdata_ready_o(wdata_ready),
      .open_i          (open),
      .done_mask_o     (done_mask),
      .lb_valid_o      (lb_valid),
      .lb_trk_o        (lb_trk),
      .lb_index_o      (lb_index),
      .lb_data_o       (lb_data),
      .lb_poison_o     (lb_poison),
      .error_valid_o   (error_valid),
      .error_o         (error_code)
  );

  // Reference: beats taken per tracker, and whether the last beat sent was bad
  int taken      [Trackers];
  bit bad_before;

  task automatic reset_dut();
    wdata_valid = 1'b0;
    wdata = '0;
    open = '0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int index = 0; index < int'(Trackers); index++) begin
      taken[index] = 0;
    end
    bad_before = 1'b0;
    @(negedge clk);
  endtask

  // Send one beat and compare the stager's answer with the reference
  task automatic send(int tracker, int beat, bit last, bit poison, logic [255:0] data);
    bit waiting;
    bit placed;
    int place;
    wdata_valid = 1'b1;
    wdata.tracker = trk_t'(tracker);
    wdata.beat = 2'(beat);
    wdata.last = last;
    wdata.poison = poison;
    wdata.data = data;
    #1;
    waiting = tracker < int'(Trackers) && open[tracker];
    place   = waiting ? taken[tracker] : 0;
    placed  = waiting && (beat == place) && (last == (place == 3));
    check(wdata_ready === 1'b1, "write data ready is low");
    check(error_valid === bad_before, $sformatf(
          "error report %b, expected %b", error_valid, bad_before));
    check(lb_valid === waiting, $sformatf(
          "beat for tracker %0d taken %b, expected %b", tracker, lb_valid, waiting));
    if (waiting) begin
      check(lb_trk === trk_t'(tracker) && lb_index === 2'(place) && lb_data === data, $sformatf(
            "beat %0d of tracker %0d written at place %0d, expected %0d",
            beat,
            tracker,
            lb_index,
            place
            ));
      check(lb_poison === (poison || !placed), $sformatf(
            "poison %b for beat %0d at place %0d", lb_poison, beat, place));
      check(done_mask === ((place == 3) ? (Trackers'(1) << tracker) : '0), $sformatf(
            "done mask %h after place %0d of tracker %0d", done_mask, place, tracker));
      taken[tracker] = (place + 1) % 4;
    end else begin
      check(done_mask === '0, "done mask set for a dropped beat");
    end
    bad_before = !placed;
    @(negedge clk);
    // The tracker stops waiting at the edge that takes its last beat
    if (waiting && place == 3) begin
      open[tracker] = 1'b0;
    end
    wdata_valid = 1'b0;
    #1;
    check(error_valid === bad_before, $sformatf(
          "error report %b after the beat, expected %b", error_valid, bad_before));
    bad_before = 1'b0;
    @(negedge clk);
  endtask

  // Cases
  task automatic case_in_order();
    begin_case("in_order");
    reset_dut();
    open[3] = 1'b1;
    for (int beat = 0; beat < 4; beat++) begin
      send(3, beat, beat == 3, beat == 1, {8{32'(beat + 100)}});
    end
    check(open[3] == 1'b0, "tracker 3 did not complete");
    end_case();
  endtask

  task automatic case_out_of_place();
    begin_case("out_of_place");
    reset_dut();
    open[7] = 1'b1;
    send(7, 0, 1'b0, 1'b0, '1);
    send(7, 2, 1'b0, 1'b0, '0);
    send(7, 1, 1'b0, 1'b0, {8{32'h5a5a_5a5a}});
    send(7, 3, 1'b0, 1'b0, {8{32'h1234_5678}});
    end_case();
  endtask

  task automatic case_no_waiting_tracker();
    begin_case("no_waiting_tracker");
    reset_dut();
    open[1] = 1'b1;
    send(2, 0, 1'b0, 1'b0, '1);
    send(Trackers - 1, 0, 1'b0, 1'b0, '1);
    send(1, 0, 1'b0, 1'b0, '0);
    end_case();
  endtask

  task automatic case_interleaved_random();
    int tracker;
    int beat;
    begin_case("interleaved_random");
    reset_dut();
    for (int step = 0; step < int'(RandomBeats); step++) begin
      if ($urandom_range(3) == 0) begin
        open[$urandom_range(Trackers-1)] = 1'b1;
      end
      tracker = $urandom_range(Trackers - 1);
      beat = ($urandom_range(9) == 0) ? int'($urandom_range(3)) : taken[tracker];
      send(tracker, beat, (beat == 3) ^ ($urandom_range(19) == 0), $urandom_range(1), {
           $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
    end
    end_case();
  endtask

  initial begin
    case_in_order();
    case_out_of_place();
    case_no_waiting_tracker();
    case_interleaved_random();
    `KLS_UNIT_VERDICT("tb_io_wdata")
  end

endmodule
