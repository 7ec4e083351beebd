// Request ingress
`include "kls_types.svh"

module kls_ingress #(
    parameter kls_pkg::kls_cfg_t Cfg = kls_pkg::KlsCfgSmall,
    parameter type core_req_t = logic,
    parameter type io_req_t = logic,
    parameter type part_cfg_t = logic,
    parameter type admit_t = logic
) (
    input logic clk_i,
    input logic rst_ni,

    // Requests
    input  logic                           core_req_valid_i,
    input  core_req_t                      core_req_i,
    output logic      [Cfg.partitions-1:0] core_req_ready_o,
    input  logic                           io_req_valid_i,
    input  io_req_t                        io_req_i,
    output logic      [Cfg.partitions-1:0] io_req_ready_o,

    // Configuration
    input logic      enable_i,
    input logic      init_done_i,
    input part_cfg_t part_cfg_i [Cfg.partitions],

    // Admission
    input  logic                                     free_valid_i,
    input  logic   [kls_pkg::tracker_width(Cfg)-1:0] free_tracker_i,
    // The maintenance tracker is kept out of free_valid_i, so nothing here waits on it yet.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                     maint_busy_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic   [             Cfg.partitions-1:0] pool_available_i,
    output logic                                     admit_valid_o,
    output admit_t                                   admit_o,
    input  logic                                     retire_valid_i,
    input  logic   [   kls_pkg::part_width(Cfg)-1:0] retire_part_i,

    // Errors
    output logic          error_valid_o,
    output kls_pkg::err_e error_o
);

  `KLS_SLICE_TYPES(Cfg)

  localparam int unsigned Partitions = Cfg.partitions;
  localparam int unsigned Entries = Cfg.ingress_entries;
  localparam int unsigned IndexWidth = kls_pkg::clog2_min1(Entries);
  localparam int unsigned CountWidth = $clog2(Entries + 1);
  localparam int unsigned WeightWidth = 4;
  localparam int unsigned OpWidth = 3;

  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [CountWidth-1:0] count_t;
  typedef logic [Entries-1:0] entry_vec_t;

  // One buffered request
  // The partition is the queue's own, so it is not stored. A core request keeps its core in
  // core and an I/O request its target core, which keeps the array within flip-flop size.
  typedef struct packed {
    logic [OpWidth-1:0] op;
    line_addr_t         addr;
    txn_t               txn_id;
    core_t              core;
    logic               target_core_valid;
    part_t              target_part;
  } entry_t;

  if (Entries * $bits(entry_t) > kls_lib_pkg::RamFlopMaxBits) begin : gen_size_check
    $error(
        "kls_ingress: %0d entries of %0d bits do not fit in flip-flops", Entries, $bits(entry_t)
    );
  end

  if ((1 << kls_pkg::part_width(Cfg)) != Partitions) begin : gen_part_check
    $error("kls_ingress: %0d partitions is not a power of two", Partitions);
  end

  // Buffer and queue state
  entry_t                                       entry_q         [Entries];
  index_t                                       next_q          [Entries];
  entry_vec_t                                   free_q;
  count_t                                       free_count_q;
  index_t                                       core_slot_q;
  index_t                                       io_slot_q;
  index_t     [Partitions-1:0]                  head_q;
  index_t     [Partitions-1:0]                  tail_q;

  // Admission stage and errors
  logic                                         out_valid_q;
  admit_t                                       out_q;
  logic                                         error_valid_q;

  // Request decode
  logic                                         core_known;
  logic                                         io_known;
  entry_t                                       core_entry;
  entry_t                                       io_entry;
  part_t                                        core_part;
  part_t                                        io_part;
  logic                                         core_take;
  logic                                         io_take;
  logic                                         core_push;
  logic                                         io_push;
  (* keep *)
  part_vec_t                                    core_arrive;
  (* keep *)
  part_vec_t                                    io_arrive;
  logic       [           1:0]                  push_count;

  // Arbitration
  logic                                         grant_enable;
  logic                                         grant_valid;
  part_vec_t                                    grant;
  part_t                                        grant_part;
  part_vec_t                                    candidate;
  part_vec_t                                    arrive_idle;
  index_t                                       grant_index;
  entry_t                                       grant_entry;
  logic                                         admit;

  // Accounting
  count_t     [Partitions-1:0]                  queue_count_q;
  part_vec_t                                    nonempty_q;
  part_vec_t                                    core_ready_q;
  part_vec_t                                    io_ready_q;
  part_vec_t                                    credit_q;
  logic       [Partitions-1:0][WeightWidth-1:0] weights_q;

  // Next state
  index_t     [Partitions-1:0]                  next_of_head;
  part_vec_t                                    emptied;
  index_t     [Partitions-1:0]                  head_d;
  index_t     [Partitions-1:0]                  tail_d;
  logic                                         link_core;
  logic                                         link_io;
  index_t                                       link_core_index;
  index_t                                       link_io_index;
  entry_vec_t                                   free_avail;
  index_t                                       core_slot_d;
  index_t                                       io_slot_d;
  count_t                                       free_after;

  // Decode the core request
  // The line offset (address bits 6:0) is not used inside the slice.
  always_comb begin
    core_known = 1'b1;
    core_entry = '0;
    case (core_req_i.opcode)
      kls_pkg::CoreReadShared: core_entry.op = OpWidth'(kls_pkg::ReqReadShared);
      kls_pkg::CoreReadUnique: core_entry.op = OpWidth'(kls_pkg::ReqReadUnique);
      kls_pkg::CoreCleanUnique: core_entry.op = OpWidth'(kls_pkg::ReqCleanUnique);
      kls_pkg::CoreWriteBack: core_entry.op = OpWidth'(kls_pkg::ReqWriteBack);
      kls_pkg::CoreEvict: core_entry.op = OpWidth'(kls_pkg::ReqEvict);
      default: core_known = 1'b0;
    endcase
    core_entry.addr = core_req_i.addr[Cfg.addr_width-1:kls_pkg::LineOffsetWidth];
    core_entry.txn_id = core_req_i.txn_id;
    core_entry.core = core_req_i.core;
    core_entry.target_part = core_req_i.part;
  end

  // Decode the I/O request
  always_comb begin
    io_known = 1'b1;
    io_entry = '0;
    case (io_req_i.opcode)
      kls_pkg::IoWrite: io_entry.op = OpWidth'(kls_pkg::ReqIoWrite);
      kls_pkg::IoRead: io_entry.op = OpWidth'(kls_pkg::ReqIoRead);
      default: io_known = 1'b0;
    endcase
    io_entry.addr = io_req_i.addr[Cfg.addr_width-1:kls_pkg::LineOffsetWidth];
    io_entry.txn_id = io_req_i.txn_id;
    io_entry.core = io_req_i.target_core;
    io_entry.target_core_valid = io_req_i.target_core_valid;
    io_entry.target_part = io_req_i.target_part;
  end

  // Take transfers
  // A request with an unknown opcode is taken and dropped, so a bad sender never blocks its port.
  assign core_part = core_req_i.part;
  assign io_part = io_req_i.source_part;
  assign core_take = core_req_valid_i && core_ready_q[core_part];
  assign io_take = io_req_valid_i && io_ready_q[io_part];
  assign core_push = core_take && core_known;
  assign io_push = io_take && io_known;
  assign push_count = 2'(core_push) + 2'(io_push);

  // Decode each arrival against its own partition's ready bit
  // The arrival bits are kept as nets, so synthesis does not rebuild them from the ready mux, and
  // the accounting only selects among outcomes after the request ports.
  always_comb begin
    for (int part = 0; part < Partitions; part++) begin
      core_arrive[part] = core_req_valid_i && core_known && core_ready_q[part] &&
          (core_part == part_t'(part));
      io_arrive[part] = io_req_valid_i && io_known && io_ready_q[part] && (io_part == part_t'(part));
      arrive_idle[part] = (core_arrive[part] || io_arrive[part]) && !nonempty_q[part];
    end
  end

  // Arbitrate among eligible queue heads
  // A new grant is taken while the admission stage is empty or hands its request over.
  assign candidate = nonempty_q & credit_q;
  assign grant_enable = !out_valid_q || free_valid_i;
  assign admit = out_valid_q && free_valid_i;

  kls_wdrr #(
      .Cfg(Cfg)
  ) u_wdrr (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .enable_i     (grant_enable),
      .request_i    (candidate),
      .backlog_i    (nonempty_q),
      .arrive_idle_i(arrive_idle),
      .weight_i     (weights_q),
      .grant_valid_o(grant_valid),
      .grant_o      (grant),
      .grant_part_o (grant_part)
  );

  // Read the granted head
  assign grant_index = head_q[grant_part];
  assign grant_entry = entry_q[grant_index];

  // Follow each queue's head link
  always_comb begin
    for (int part = 0; part < Partitions; part++) begin
      next_of_head[part] = next_q[head_q[part]];
      emptied[part] = (queue_count_q[part] == count_t'(grant[part]));
    end
  end

  // Link arrivals behind their queue tails
  // Both requests of one cycle may join one queue, the core request first.
  always_comb begin
    link_core = core_push && !emptied[core_part];
    link_core_index = tail_q[core_part];
    link_io = 1'b0;
    link_io_index = tail_q[io_part];
    if (io_push) begin
      if (core_push && (core_part == io_part)) begin
        link_io = 1'b1;
        link_io_index = core_slot_q;
      end else begin
        link_io = !emptied[io_part];
      end
    end
  end

  // Move heads and tails
  always_comb begin
    for (int part = 0; part < Partitions; part++) begin
      head_d[part] = grant[part] ? next_of_head[part] : head_q[part];
      tail_d[part] = tail_q[part];
      if (core_arrive[part] || io_arrive[part]) begin
        if (emptied[part]) begin
          head_d[part] = core_arrive[part] ? core_slot_q : io_slot_q;
        end
        tail_d[part] = io_arrive[part] ? io_slot_q : core_slot_q;
      end
    end
  end

  // Count entries and trackers per partition
  assign free_after = free_count_q - count_t'(push_count);

  kls_ingress_account #(
      .Cfg       (Cfg),
      .part_cfg_t(part_cfg_t)
  ) u_account (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .enable_i      (enable_i),
      .init_done_i   (init_done_i),
      .part_cfg_i    (part_cfg_i),
      .weight_o      (weights_q),
      .core_arrive_i (core_arrive),
      .io_arrive_i   (io_arrive),
      .grant_i       (grant),
      .free_count_i  (free_count_q),
      .retire_valid_i(retire_valid_i),
      .retire_part_i (retire_part_i),
      .queue_count_o (queue_count_q),
      .nonempty_o    (nonempty_q),
      .core_ready_o  (core_ready_q),
      .io_ready_o    (io_ready_q),
      .credit_o      (credit_q)
  );

  // Pick the free slots of the next arrivals
  // The core channel takes the lowest free entry and the I/O channel the highest, so the two
  // differ whenever the I/O port is open.
  assign free_avail = free_q &
      ~(core_push ? entry_vec_t'(1) << core_slot_q : '0) &
      ~(io_push ? entry_vec_t'(1) << io_slot_q : '0);

  always_comb begin
    core_slot_d = '0;
    io_slot_d   = '0;
    for (int entry = Entries - 1; entry >= 0; entry--) begin
      if (free_avail[entry]) begin
        core_slot_d = index_t'(entry);
      end
    end
    for (int entry = 0; entry < Entries; entry++) begin
      if (free_avail[entry]) begin
        io_slot_d = index_t'(entry);
      end
    end
  end

  // Store arrivals
  always_ff @(posedge clk_i) begin
    if (core_push) begin
      entry_q[core_slot_q] <= core_entry;
    end
    if (io_push) begin
      entry_q[io_slot_q] <= io_entry;
    end
  end

  // Update the links
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int entry = 0; entry < Entries; entry++) begin
        next_q[entry] <= '0;
      end
    end else begin
      if (link_core) begin
        next_q[link_core_index] <= core_slot_q;
      end
      if (link_io) begin
        next_q[link_io_index] <= io_slot_q;
      end
    end
  end

  // Update the queues
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '1;
      free_count_q <= count_t'(Entries);
      core_slot_q <= '0;
      io_slot_q <= index_t'(Entries - 1);
      head_q <= '0;
      tail_q <= '0;
    end else begin
      free_q <= free_avail | (grant_valid ? entry_vec_t'(1) << grant_index : '0);
      free_count_q <= free_after + count_t'(grant_valid);
      core_slot_q <= core_slot_d;
      io_slot_q <= io_slot_d;
      head_q <= head_d;
      tail_q <= tail_d;
    end
  end

  // Hold the granted request until a tracker is free
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_q <= '0;
    end else begin
      if (grant_valid) begin
        out_valid_q <= 1'b1;
        out_q.tracker <= '0;
        out_q.op <= kls_pkg::req_op_e'({1'b0, grant_entry.op});
        out_q.addr <= grant_entry.addr;
        out_q.part <= grant_part;
        out_q.target_part <= grant_entry.target_part;
        out_q.target_core_valid <= grant_entry.target_core_valid;
        out_q.txn_id <= grant_entry.txn_id;
        if (grant_entry.op >= OpWidth'(kls_pkg::ReqIoWrite)) begin
          out_q.core <= '0;
          out_q.target_core <= grant_entry.core;
        end else begin
          out_q.core <= grant_entry.core;
          out_q.target_core <= '0;
        end
      end else if (admit) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  // Report dropped requests
  // Two bad requests in one cycle are reported once.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_valid_q <= 1'b0;
    end else begin
      error_valid_q <= (core_take && !core_known) || (io_take && !io_known);
    end
  end

  // Drive the outputs
  assign core_req_ready_o = core_ready_q;
  assign io_req_ready_o = io_ready_q;
  assign admit_valid_o = admit;
  // Take a pool credit for a ReadShared while its partition has one
  always_comb begin
    admit_o = out_q;
    admit_o.tracker = free_tracker_i;
    admit_o.pool_credit = out_q.op == kls_pkg::ReqReadShared && pool_available_i[out_q.part];
  end
  assign error_valid_o = error_valid_q;
  assign error_o = error_valid_q ? kls_pkg::ErrBadOpcode : kls_pkg::ErrNone;

`ifndef SYNTHESIS
  count_t queued_total;
  count_t free_total;

  always_comb begin
    queued_total = '0;
    free_total   = '0;
    for (int part = 0; part < Partitions; part++) begin
      queued_total = queued_total + queue_count_q[part];
    end
    for (int entry = 0; entry < Entries; entry++) begin
      free_total = free_total + count_t'(free_q[entry]);
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) free_total == free_count_q)
  else $error("kls_ingress: free count %0d, free entries %0d", free_count_q, free_total);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   queued_total + free_count_q == count_t'(Entries))
  else $error("kls_ingress: %0d queued and %0d free entries", queued_total, free_count_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) core_push |-> free_q[core_slot_q])
  else $error("kls_ingress: core request written over a used entry");
  assert property (@(posedge clk_i) disable iff (!rst_ni) io_push |-> free_q[io_slot_q])
  else $error("kls_ingress: I/O request written over a used entry");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (core_push && io_push) |-> (core_slot_q != io_slot_q))
  else $error("kls_ingress: both channels written to one entry");
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_valid |-> !free_q[grant_index])
  else $error("kls_ingress: grant of a free entry");
  assert property (@(posedge clk_i) disable iff (!rst_ni) admit_valid_o |-> free_valid_i)
  else $error("kls_ingress: admission without a free tracker");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {core_req_valid_i, io_req_valid_i, free_valid_i, retire_valid_i}
  ))
  else $error("kls_ingress: unknown handshake");

  // Keep each partition's buffered requests in arrival order, the core request of a cycle first
  entry_t queued_q[Partitions][$];
  logic grant_oldest;

  always_comb begin
    grant_oldest = 1'b1;
    if (grant_valid) begin
      grant_oldest = queued_q[grant_part].size() != 0 && grant_entry === queued_q[grant_part][0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int part = 0; part < Partitions; part++) begin
        queued_q[part].delete();
      end
    end else begin
      if (grant_valid && queued_q[grant_part].size() != 0) begin
        void'(queued_q[grant_part].pop_front());
      end
      if (core_push) begin
        queued_q[core_part].push_back(core_entry);
      end
      if (io_push) begin
        queued_q[io_part].push_back(io_entry);
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_oldest)
  else $error("kls_ingress: grant of partition %0d is not its oldest request", grant_part);

  for (genvar part = 0; part < Partitions; part++) begin : gen_order_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     32'(queue_count_q[part]) == queued_q[part].size())
    else
      $error(
          "kls_ingress: partition %0d counts %0d requests, %0d buffered",
          part,
          queue_count_q[part],
          queued_q[part].size()
      );
  end
`endif

endmodule
