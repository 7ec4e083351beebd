// Register block testbench
`include "kls_unit.svh"
`include "kls_types.svh"

module tb_regs #(
    parameter kls_pkg::kls_cfg_t Cfg = kls_pkg::KlsCfgSmall
);

  `KLS_CHANNEL_TYPES(Cfg)
  `KLS_SLICE_TYPES(Cfg)
  `KLS_PORT_TYPES(Cfg)

  localparam int unsigned Slices = Cfg.slices;
  localparam int unsigned Partitions = Cfg.partitions;
  localparam int unsigned RspDepth = 4;
  localparam int unsigned DropWidth = kls_pkg::ErrDropWidth;
  localparam longint unsigned WatchdogCycles = 600_000;

  // Register kinds of the map
  typedef enum int unsigned {
    KindRo,
    KindRw,
    KindErr,
    KindIrq,
    KindMaintCmd,
    KindMaintStatus,
    KindLive
  } kind_e;

  // One register of the map, as the register map gives it
  typedef struct {
    logic [15:0] addr;
    string       name;
    kind_e       kind;
    logic [31:0] reset;
    logic [31:0] rw_mask;
  } reg_t;

  // Clock, reset and cycle count
  `KLS_UNIT_CLOCK("tb_regs", 5, WatchdogCycles)

  // Device under test
  logic                                                   psel;
  logic                                                   penable;
  logic                                                   pwrite;
  logic                [      15:0]                       paddr;
  logic                [      31:0]                       pwdata;
  logic                [       3:0]                       pstrb;
  logic                                                   pready;
  logic                [      31:0]                       prdata;
  logic                                                   pslverr;
  logic                                                   irq;
  logic                                                   enable;
  part_cfg_t                                              part_cfg        [Partitions];
  logic                [Slices-1:0]                       init_done;
  logic                [Slices-1:0][Partitions-1:0][15:0] occupancy;
  logic                [Slices-1:0][Partitions-1:0][10:0] pool_used;
  logic                [Slices-1:0]                       event_valid;
  event_t              [Slices-1:0]                       events;
  logic                [Slices-1:0][ DropWidth-1:0]       error_dropped;
  logic                [Slices-1:0]                       maint_valid;
  kls_pkg::maint_cmd_t                                    maint_cmd;
  logic                [Slices-1:0]                       maint_ready;
  logic                [Slices-1:0]                       maint_rsp_valid;
  logic                [Slices-1:0][          63:0]       maint_rsp_data;

  // Suspect tables, read through the entry index the block drives
  logic                [       3:0]                       suspect_index;
  logic                [Slices-1:0][          31:0]       suspect_entry;
  logic                [Slices-1:0][          15:0]       suspect_drops;
  logic                [      31:0]                       suspect_words   [    Slices] [16];

  always_comb begin
    for (int slice = 0; slice < Slices; slice++) begin
      suspect_entry[slice] = suspect_words[slice][suspect_index];
    end
  end

  kls_regs #(
      .Cfg       (Cfg),
      .event_t   (event_t),
      .part_cfg_t(part_cfg_t)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .apb_psel_i       (psel),
      .apb_penable_i    (penable),
      .apb_pwrite_i     (pwrite),
      .apb_paddr_i      (paddr),
      .apb_pwdata_i     (pwdata),
      .apb_pstrb_i      (pstrb),
      .apb_pprot_i      (3'b000),
      .apb_pready_o     (pready),
      .apb_prdata_o     (prdata),
      .apb_pslverr_o    (pslverr),
      .irq_o            (irq),
      .enable_o         (enable),
      .part_cfg_o       (part_cfg),
      .init_done_i      (init_done),
      .occupancy_i      (occupancy),
      .pool_used_i      (pool_used),
      .event_valid_i    (event_valid),
      .event_i          (events),
      .error_dropped_i  (error_dropped),
      .maint_valid_o    (maint_valid),
      .maint_cmd_o      (maint_cmd),
      .maint_ready_i    (maint_ready),
      .maint_rsp_valid_i(maint_rsp_valid),
      .maint_rsp_data_i (maint_rsp_data),
      .suspect_index_o  (suspect_index),
      .suspect_entry_i  (suspect_entry),
      .suspect_drops_i  (suspect_drops)
  );

  // Check bookkeeping
  `KLS_UNIT_CASES("tb_regs", 30, cycle)
  bit                         allow_waits = 1'b0;

  // Register map and the values the testbench expects
  reg_t                       map                  [     $];
  logic                [31:0] model                [int];

  // Counts the testbench expects
  int unsigned                hits_expected        [Slices] [Partitions];
  int unsigned                misses_expected      [Slices] [Partitions];
  int unsigned                stashes_expected     [Slices] [Partitions];
  int unsigned                stash_memory_expected[Slices] [Partitions];

  // Slice models for maintenance commands
  bit                         slice_auto;
  bit                         slice_hold;
  logic                [63:0] model_rsp            [Slices] [         $];
  kls_pkg::maint_cmd_t        model_cmd            [Slices] [         $];
  logic                [63:0] rsp_queue            [Slices] [         $];
  longint unsigned            rsp_due              [Slices] [         $];

  // Add one register to the map
  function automatic void add(logic [15:0] addr, string name, kind_e kind, logic [31:0] reset,
                              logic [31:0] rw_mask);
    reg_t entry;
    entry.addr = addr;
    entry.name = name;
    entry.kind = kind;
    entry.reset = reset;
    entry.rw_mask = rw_mask;
    map.push_back(entry);
  endfunction

  // Build the register map
  function automatic void build_map();
    logic [15:0] base;
    map.delete();
    add(16'h0000, "ID", KindRo, 32'h4B4C_0001, '0);
    add(16'h0004, "GEOMETRY", KindRo, {16'(Cfg.sets), 8'(Cfg.ways), 8'(Cfg.slices)}, '0);
    add(16'h0008, "AGENTS", KindRo, {
        8'(Cfg.trackers), 8'(Cfg.partitions), 8'(Cfg.cluster_cores), 8'(Cfg.cores)}, '0);
    add(16'h000C, "BUFFERS", KindRo, {
        8'(Cfg.wb_entries), 8'(Cfg.ingress_entries), 16'(Cfg.pool_entries)}, '0);
    add(16'h0010, "CTRL", KindRw, '0, 32'h0000_0003);
    add(16'h0014, "STATUS", KindLive, '0, '0);
    add(16'h0018, "IRQ_STATUS", KindIrq, '0, '0);
    add(16'h0020, "MAINT_CMD", KindMaintCmd, '0, '0);
    for (int part = 0; part < Partitions; part++) begin
      base = 16'h0100 + 16'(32 * part);
      add(base + 16'h00, $sformatf("PART%0d_WAY_MASK", part), KindRw, (32'd1 << Cfg.ways) - 1,
          (32'd1 << Cfg.ways) - 1);
      add(base + 16'h04, $sformatf("PART%0d_LINES", part), KindRw, {16'(Cfg.sets * Cfg.ways), 16'd0
          }, 32'hFFFF_FFFF);
      add(base + 16'h08, $sformatf("PART%0d_TRACKERS", part), KindRw, 32'h0000_2802, 32'h0000_3F3F);
      add(base + 16'h0C, $sformatf("PART%0d_ENTRIES", part), KindRw, 32'h0000_2002, 32'h0000_7F7F);
      add(base + 16'h10, $sformatf("PART%0d_WEIGHT", part), KindRw, 32'h0000_0001, 32'h0000_000F);
      add(base + 16'h14, $sformatf("PART%0d_QUOTAS", part), KindRw,
          32'(Cfg.pool_entries / Cfg.partitions), 32'h001F_07FF);
      add(base + 16'h18, $sformatf("PART%0d_STASH_PERMIT", part), KindRw, 32'd1 << part,
          (32'd1 << Partitions) - 1);
    end
    for (int slice = 0; slice < Slices; slice++) begin
      base = 16'h1000 + 16'(4096 * slice);
      add(base + 16'h000, $sformatf("SLICE%0d_ERR", slice), KindErr, '0, '0);
      add(base + 16'h004, $sformatf("SLICE%0d_ERR_COUNT", slice), KindRo, '0, '0);
      add(base + 16'h008, $sformatf("SLICE%0d_STATUS", slice), KindLive, '0, '0);
      add(base + 16'h00C, $sformatf("SLICE%0d_ERR_DROPPED", slice), KindRo, '0, '0);
      add(base + 16'h010, $sformatf("SLICE%0d_MAINT_RSP_LO", slice), KindRo, '0, '0);
      add(base + 16'h014, $sformatf("SLICE%0d_MAINT_RSP_HI", slice), KindRo, '0, '0);
      add(base + 16'h018, $sformatf("SLICE%0d_MAINT_STATUS", slice), KindMaintStatus, '0, '0);
      add(base + 16'h01C, $sformatf("SLICE%0d_SUSPECT_OVERFLOW", slice), KindLive, '0, '0);
      for (int entry = 0; entry < 16; entry++) begin
        add(base + 16'h040 + 16'(4 * entry), $sformatf("SLICE%0d_SUSPECT%0d", slice, entry),
            KindLive, '0, '0);
      end
      for (int part = 0; part < Partitions; part++) begin
        add(base + 16'h100 + 16'(32 * part) + 16'h00, $sformatf(
            "SLICE%0d_PART%0d_OCCUPANCY", slice, part), KindLive, '0, '0);
        add(base + 16'h100 + 16'(32 * part) + 16'h04, $sformatf(
            "SLICE%0d_PART%0d_POOL_USED", slice, part), KindLive, '0, '0);
        add(base + 16'h100 + 16'(32 * part) + 16'h08, $sformatf("SLICE%0d_PART%0d_HITS", slice, part
            ), KindRw, '0, '1);
        add(base + 16'h100 + 16'(32 * part) + 16'h0C, $sformatf(
            "SLICE%0d_PART%0d_MISSES", slice, part), KindRw, '0, '1);
        add(base + 16'h100 + 16'(32 * part) + 16'h10, $sformatf(
            "SLICE%0d_PART%0d_STASHES", slice, part), KindRw, '0, '1);
        add(base + 16'h100 + 16'(32 * part) + 16'h14, $sformatf(
            "SLICE%0d_PART%0d_STASH_MEMORY", slice, part), KindRw, '0, '1);
      end
    end
  endfunction

  // Find a register of the map
  function automatic int find(logic [15:0] addr);
    foreach (map[index]) begin
      if (map[index].addr == addr) begin
        return index;
      end
    end
    return -1;
  endfunction

  // Counter addresses
  function automatic logic [15:0] counter_addr(int slice, int part, int offset);
    return 16'h1000 + 16'(4096 * slice) + 16'h100 + 16'(32 * part) + 16'(offset);
  endfunction

  // Drive nothing on the slice side
  function automatic void idle_inputs();
    event_valid = '0;
    events = '0;
    error_dropped = '0;
    maint_ready = '0;
    maint_rsp_valid = '0;
    maint_rsp_data = '0;
  endfunction

  // APB transfers
  task automatic apb(bit write, logic [15:0] addr, logic [31:0] data, logic [3:0] strobe,
                     output logic [31:0] rdata, output logic error);
    int unsigned waits;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = strobe;
    @(negedge clk);
    penable = 1'b1;
    #1;
    waits = 0;
    while (!pready && waits < 20) begin
      @(negedge clk);
      #1;
      waits++;
    end
    check(pready && (waits == 0 || allow_waits), $sformatf("%0d wait states", waits));
    rdata = prdata;
    error = pslverr;
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  task automatic apb_write(logic [15:0] addr, logic [31:0] data, logic [3:0] strobe = 4'hF,
                           bit expect_error = 1'b0);
    logic [31:0] rdata;
    logic        error;
    apb(1'b1, addr, data, strobe, rdata, error);
    check(error == expect_error, $sformatf(
          "write %h to %h: PSLVERR %b, expected %b", data, addr, error, expect_error));
  endtask

  task automatic apb_read(logic [15:0] addr, output logic [31:0] data, input bit expect_error = 0);
    logic error;
    apb(1'b0, addr, '0, '0, data, error);
    check(error == expect_error, $sformatf(
          "read %h: PSLVERR %b, expected %b", addr, error, expect_error));
  endtask

  task automatic expect_read(logic [15:0] addr, logic [31:0] expected, string what);
    logic [31:0] data;
    apb_read(addr, data);
    check(data == expected, $sformatf("%s at %h reads %h, expected %h", what, addr, data, expected
          ));
  endtask

  // Reset the block
  task automatic reset_dut();
    @(negedge clk);
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    idle_inputs();
    init_done = '0;
    occupancy = '0;
    pool_used = '0;
    suspect_drops = '0;
    for (int slice = 0; slice < Slices; slice++) begin
      for (int entry = 0; entry < 16; entry++) begin
        suspect_words[slice][entry] = '0;
      end
    end
    slice_auto = 1'b0;
    for (int slice = 0; slice < Slices; slice++) begin
      rsp_queue[slice].delete();
      rsp_due[slice].delete();
      for (int part = 0; part < Partitions; part++) begin
        hits_expected[slice][part] = 0;
        misses_expected[slice][part] = 0;
        stashes_expected[slice][part] = 0;
        stash_memory_expected[slice][part] = 0;
      end
    end
    model.delete();
    foreach (map[index]) begin
      model[int'(map[index].addr)] = map[index].reset;
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Every register holds its reset value and nothing else is mapped
  task automatic case_reset_and_map();
    logic        [31:0] data;
    logic               error;
    int                 mapped;
    int unsigned        unmapped;
    begin_case("reset values and address map");
    reset_dut();
    foreach (map[index]) begin
      expect_read(map[index].addr, map[index].reset, map[index].name);
    end
    check(enable == 1'b0 && irq == 1'b0 && maint_valid == '0, "control outputs active at reset");
    for (int part = 0; part < Partitions; part++) begin
      check(
          part_cfg[part].way_mask == '1 && part_cfg[part].min_lines == '0 &&
            part_cfg[part].max_lines == 16'(Cfg.sets * Cfg.ways) &&
            part_cfg[part].reserved_trackers == 6'd2 && part_cfg[part].max_trackers == 6'd40 &&
            part_cfg[part].reserved_entries == 7'd2 && part_cfg[part].max_entries == 7'd32 &&
            part_cfg[part].weight == 4'd1 &&
            part_cfg[part].pool_quota == 11'(Cfg.pool_entries / Cfg.partitions) &&
            part_cfg[part].stash_quota == '0 &&
            part_cfg[part].stash_permit == part_vec_t'(1) << part,
          $sformatf("partition %0d configuration output is not at its reset value", part));
    end

    // Sweep the whole address space
    unmapped = 0;
    for (int addr = 0; addr < 65536; addr += 4) begin
      mapped = find(16'(addr));
      apb(1'b0, 16'(addr), '0, '0, data, error);
      check(error == (mapped < 0), $sformatf("read %h: PSLVERR %b", addr, error));
      unmapped += int'(mapped < 0);
    end
    for (int attempt = 0; attempt < 200; attempt++) begin
      logic [15:0] addr;
      addr = 16'($urandom);
      addr[1:0] = 2'($urandom_range(3, 1));
      apb(1'b0, addr, '0, '0, data, error);
      check(error, $sformatf("misaligned read %h: no PSLVERR", addr));
      apb(1'b1, addr, '1, 4'hF, data, error);
      check(error, $sformatf("misaligned write %h: no PSLVERR", addr));
    end
    $display("tb_regs: %0d registers mapped, %0d aligned addresses unmapped", map.size(), unmapped);

    // Unmapped writes change nothing
    for (int attempt = 0; attempt < 500; attempt++) begin
      logic [15:0] addr;
      addr = 16'($urandom) & 16'hFFFC;
      if (find(addr) < 0) begin
        apb_write(addr, $urandom, 4'hF, 1'b1);
      end
    end
    foreach (map[index]) begin
      expect_read(map[index].addr, map[index].reset, {map[index].name, " after unmapped writes"});
    end
    end_case();
  endtask

  // Check the configuration output against the model
  function automatic void check_part_cfg();
    for (int part = 0; part < Partitions; part++) begin
      logic [31:0] lines;
      logic [31:0] trackers;
      logic [31:0] entries;
      logic [31:0] quotas;
      int base;
      base = 32'h0100 + 32 * part;
      lines = model[base+4];
      trackers = model[base+8];
      entries = model[base+12];
      quotas = model[base+20];
      check(
          part_cfg[part].way_mask == way_mask_t'(model[base]) &&
            part_cfg[part].min_lines == lines[15:0] && part_cfg[part].max_lines == lines[31:16] &&
            part_cfg[part].reserved_trackers == trackers[5:0] &&
            part_cfg[part].max_trackers == trackers[13:8] &&
            part_cfg[part].reserved_entries == entries[6:0] &&
            part_cfg[part].max_entries == entries[14:8] &&
            part_cfg[part].weight == model[base+16][3:0] &&
            part_cfg[part].pool_quota == quotas[10:0] &&
            part_cfg[part].stash_quota == quotas[20:16] &&
            part_cfg[part].stash_permit == part_vec_t'(model[base+24]),
          $sformatf("partition %0d configuration output differs from its registers", part));
    end
  endfunction

  // Read-write registers keep what is written, by byte
  task automatic case_read_write();
    logic [31:0] value;
    logic [31:0] strobe_mask;
    logic [ 3:0] strobe;
    logic [31:0] data;
    begin_case("read-write registers");
    reset_dut();
    for (int round = 0; round < 3; round++) begin
      foreach (map[index]) begin
        if (map[index].kind == KindRw) begin
          value  = $urandom;
          strobe = (round == 0) ? 4'hF : 4'($urandom);
          for (int byte_index = 0; byte_index < 4; byte_index++) begin
            strobe_mask[8*byte_index+:8] = {8{strobe[byte_index]}};
          end
          apb_write(map[index].addr, value, strobe);
          model[int'(map[index].addr)] = (model[int'(map[index].addr)] & ~strobe_mask) |
              (value & strobe_mask & map[index].rw_mask);
        end
      end
      foreach (map[index]) begin
        if (map[index].kind == KindRw) begin
          expect_read(map[index].addr, model[int'(map[index].addr)], map[index].name);
        end
      end
      check(enable == model[16'h0010][0], "enable output differs from CTRL");
      check_part_cfg();
    end

    // Read-only registers ignore writes
    foreach (map[index]) begin
      if (map[index].kind == KindRo) begin
        apb_write(map[index].addr, $urandom);
        expect_read(map[index].addr, map[index].reset, {map[index].name, " after a write"});
      end
    end
    end_case();
  endtask

  // Live inputs read through
  task automatic case_live_inputs();
    begin_case("live status inputs");
    reset_dut();
    for (int round = 0; round < 4; round++) begin
      @(negedge clk);
      init_done = Slices'($urandom);
      for (int slice = 0; slice < Slices; slice++) begin
        for (int part = 0; part < Partitions; part++) begin
          occupancy[slice][part] = 16'($urandom);
          pool_used[slice][part] = 11'($urandom);
        end
        suspect_drops[slice] = 16'($urandom);
        for (int entry = 0; entry < 16; entry++) begin
          suspect_words[slice][entry] = $urandom;
        end
      end
      expect_read(16'h0014, 32'(init_done), "STATUS");
      for (int slice = 0; slice < Slices; slice++) begin
        expect_read(16'h1008 + 16'(4096 * slice), 32'(init_done[slice]), "SLICE_STATUS");
        for (int part = 0; part < Partitions; part++) begin
          expect_read(counter_addr(slice, part, 0), 32'(occupancy[slice][part]), "OCCUPANCY");
          expect_read(counter_addr(slice, part, 4), 32'(pool_used[slice][part]), "POOL_USED");
        end
        expect_read(16'h101C + 16'(4096 * slice), 32'(suspect_drops[slice]),
                    "SLICE_SUSPECT_OVERFLOW");
        for (int entry = 0; entry < 16; entry++) begin
          expect_read(16'h1040 + 16'(4096 * slice) + 16'(4 * entry), suspect_words[slice][entry],
                      $sformatf("SLICE_SUSPECT %0d", entry));
        end
      end
    end
    end_case();
  endtask

  // Random event of a slice
  function automatic event_t random_event();
    event_t value;
    value = event_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
    case ($urandom_range(
        10
    ))
      0: value.kind = kls_pkg::EvNone;
      1: value.kind = kls_pkg::EvDeleted;
      2: value.kind = kls_pkg::EvError;
      3: value.kind = kls_pkg::EvInitDone;
      4: value.kind = kls_pkg::EvNoAlloc;
      default: value.kind = kls_pkg::EvCommit;
    endcase
    value.opcode = kls_pkg::req_op_e'(4'($urandom_range(7)));
    value.err = ($urandom_range(9) < 8) ? kls_pkg::ErrNone :
        kls_pkg::err_e'(4'($urandom_range(14, 1)));
    return value;
  endfunction

  // Count an event the way the register map defines
  function automatic void count_event(int slice, event_t value);
    bit read_op;
    read_op = value.opcode inside {kls_pkg::ReqReadShared, kls_pkg::ReqReadUnique,
                                   kls_pkg::ReqCleanUnique};
    if (value.kind == kls_pkg::EvNoAlloc && read_op) begin
      misses_expected[slice][value.req_part]++;
    end else if (value.kind == kls_pkg::EvNoAlloc && value.opcode == kls_pkg::ReqIoWrite) begin
      stash_memory_expected[slice][value.line_part]++;
    end
    if (value.kind != kls_pkg::EvCommit) begin
      return;
    end
    if (read_op && value.hit) begin
      hits_expected[slice][value.req_part]++;
    end else if (read_op && value.alloc) begin
      misses_expected[slice][value.req_part]++;
    end else if (value.opcode == kls_pkg::ReqIoWrite && value.line_valid && value.line_stash) begin
      stashes_expected[slice][value.line_part]++;
    end
  endfunction

  // Counters follow the events of every slice
  task automatic case_counters();
    logic [31:0] data;
    int unsigned total;
    begin_case("event counters");
    reset_dut();
    for (int step_index = 0; step_index < 4000; step_index++) begin
      @(negedge clk);
      for (int slice = 0; slice < Slices; slice++) begin
        event_valid[slice] = ($urandom_range(3) != 0);
        events[slice] = random_event();
        events[slice].err = kls_pkg::ErrNone;
        if (event_valid[slice]) begin
          count_event(slice, events[slice]);
        end
      end
    end
    @(negedge clk);
    idle_inputs();
    repeat (3) @(negedge clk);
    total = 0;
    for (int slice = 0; slice < Slices; slice++) begin
      for (int part = 0; part < Partitions; part++) begin
        expect_read(counter_addr(slice, part, 8), hits_expected[slice][part], "HITS");
        expect_read(counter_addr(slice, part, 12), misses_expected[slice][part], "MISSES");
        expect_read(counter_addr(slice, part, 16), stashes_expected[slice][part], "STASHES");
        expect_read(counter_addr(slice, part, 20), stash_memory_expected[slice][part],
                    "STASH_MEMORY");
        total += hits_expected[slice][part] + misses_expected[slice][part] +
            stashes_expected[slice][part] + stash_memory_expected[slice][part];
      end
    end
    $display("tb_regs: %0d counted events over %0d slices", total, Slices);
    check(total > 1000, "too few counted events");

    // A write wins over an event in its own cycle
    // The event is driven in the setup phase, so it reaches the counter with the write.
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = counter_addr(0, 0, 8);
    pwdata = 32'd100;
    pstrb = 4'hF;
    event_valid[0] = 1'b1;
    events[0] = '0;
    events[0].kind = kls_pkg::EvCommit;
    events[0].opcode = kls_pkg::ReqReadShared;
    events[0].hit = 1'b1;
    @(negedge clk);
    penable = 1'b1;
    idle_inputs();
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    repeat (2) @(negedge clk);
    expect_read(counter_addr(0, 0, 8), 32'd100, "HITS after a write with an event");

    // A valid event that is not a commit is not counted
    @(negedge clk);
    event_valid[0] = 1'b1;
    @(negedge clk);
    idle_inputs();
    repeat (3) @(negedge clk);
    expect_read(counter_addr(0, 0, 8), 32'd100, "HITS after a non-commit event");
    end_case();
  endtask

  // Drive one error event
  task automatic error_event(int slice, kls_pkg::err_e code, int set, int way, bit valid = 1'b1);
    @(negedge clk);
    event_valid[slice] = valid;
    events[slice] = random_event();
    events[slice].err = code;
    events[slice].err_set = set_t'(set);
    events[slice].err_way = way_t'(way);
    @(negedge clk);
    idle_inputs();
  endtask

  function automatic logic [31:0] err_value(kls_pkg::err_e code, int set, int way);
    return {1'b1, 5'd0, 10'(set), 4'd0, 4'(way), 4'd0, 4'(code)};
  endfunction

  // Error logs, interrupt status and interrupt
  task automatic case_error_log();
    logic [15:0] err_addr;
    logic [15:0] count_addr;
    logic [31:0] data;
    begin_case("error log and interrupt");
    reset_dut();
    for (int slice = 0; slice < Slices; slice++) begin
      err_addr   = 16'h1000 + 16'(4096 * slice);
      count_addr = err_addr + 16'h4;

      // First error is kept, all are counted
      error_event(slice, kls_pkg::ErrDataCorrected, 5 + slice, 2, 1'b1);
      repeat (2) @(negedge clk);
      expect_read(err_addr, err_value(kls_pkg::ErrDataCorrected, 5 + slice, 2), "ERR");
      expect_read(count_addr, 32'd1, "ERR_COUNT");
      error_event(slice, kls_pkg::ErrTagFatal, 7, 1);
      error_event(slice, kls_pkg::ErrAxiWrite, 9, 0, 1'b0);
      error_event(slice, kls_pkg::ErrNone, 9, 0);
      repeat (2) @(negedge clk);
      expect_read(err_addr, err_value(kls_pkg::ErrDataCorrected, 5 + slice, 2), "ERR");
      expect_read(count_addr, 32'd2, "ERR_COUNT");

      // Other slices are untouched
      for (int other = 0; other < Slices; other++) begin
        if (other > slice) begin
          expect_read(16'h1000 + 16'(4096 * other), 32'd0, "ERR of another slice");
        end
      end
      expect_read(16'h0018, (32'd1 << (slice + 1)) - 1, "IRQ_STATUS");
      check(!irq, "interrupt raised while disabled");

      // Write zero, then one without its strobe, then one, to the valid bit
      apb_write(err_addr, 32'h7FFF_FFFF);
      apb_write(err_addr, 32'hFFFF_FFFF, 4'h7);
      expect_read(err_addr, err_value(kls_pkg::ErrDataCorrected, 5 + slice, 2),
                  "ERR after a clear without its strobe");
      expect_read(count_addr, 32'd2, "ERR_COUNT after writing zero to valid");
      apb_write(err_addr, 32'h8000_0000);
      expect_read(err_addr, 32'd0, "ERR after clearing");
      expect_read(count_addr, 32'd0, "ERR_COUNT after clearing");
    end

    // Interrupt follows its enable and its causes
    apb_write(16'h0018, 32'hFFFF_FFFF, 4'h0);
    expect_read(16'h0018, (32'd1 << Slices) - 1, "IRQ_STATUS after a clear without strobes");
    apb_write(16'h0010, 32'h2);
    repeat (2) @(negedge clk);
    check(irq, "interrupt not raised when enabled");
    apb_write(16'h0018, (32'd1 << Slices) - 2);
    repeat (2) @(negedge clk);
    check(irq, "interrupt cleared by the wrong bits");
    apb_write(16'h0018, 32'd1);
    repeat (2) @(negedge clk);
    check(!irq, "interrupt still raised after every cause was cleared");
    expect_read(16'h0018, 32'd0, "IRQ_STATUS after clearing");
    error_event(Slices - 1, kls_pkg::ErrBadOpcode, 0, 0);
    repeat (3) @(negedge clk);
    check(irq, "interrupt not raised by a new error");
    apb_write(16'h0010, 32'h0);
    repeat (2) @(negedge clk);
    check(!irq, "interrupt raised while disabled");

    // An error in the clearing cycle becomes the new first error
    err_addr = 16'h1000;
    error_event(0, kls_pkg::ErrAxiRead, 3, 3);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = err_addr;
    pwdata = 32'h8000_0000;
    pstrb = 4'hF;
    event_valid[0] = 1'b1;
    events[0] = '0;
    events[0].err = kls_pkg::ErrMapFatal;
    events[0].err_set = set_t'(11);
    events[0].err_way = way_t'(1);
    @(negedge clk);
    penable = 1'b1;
    idle_inputs();
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    repeat (2) @(negedge clk);
    expect_read(err_addr, err_value(kls_pkg::ErrMapFatal, 11, 1),
                "ERR after clearing with an error");
    expect_read(err_addr + 16'h4, 32'd1, "ERR_COUNT after clearing with an error");

    // The count stops at its maximum
    apb_write(err_addr, 32'h8000_0000);
    @(negedge clk);
    for (int event_index = 0; event_index < 65540; event_index++) begin
      event_valid[0] = 1'b1;
      events[0].err  = kls_pkg::ErrDataCorrected;
      @(negedge clk);
    end
    idle_inputs();
    repeat (3) @(negedge clk);
    expect_read(err_addr + 16'h4, 32'h0000_FFFF, "ERR_COUNT after 65540 errors");
    end_case();
  endtask

  // Drive drop counts for a number of cycles and add them to the expected counts
  task automatic drive_drops(int unsigned cycles, int unsigned least, int unsigned most,
                             inout longint unsigned expected[Slices]);
    for (int step_index = 0; step_index < cycles; step_index++) begin
      @(negedge clk);
      for (int slice = 0; slice < Slices; slice++) begin
        error_dropped[slice] = DropWidth'($urandom_range(most, least));
        expected[slice] += longint'(error_dropped[slice]);
      end
    end
    @(negedge clk);
    error_dropped = '0;
  endtask

  function automatic logic [31:0] saturated(longint unsigned count);
    return (count > 64'h0000_FFFF) ? 32'h0000_FFFF : 32'(count);
  endfunction

  // Dropped error counts add up, saturate, survive reads and clear with the log
  task automatic case_dropped_errors();
    longint unsigned expected[Slices];
    logic [15:0] err_addr;
    begin_case("dropped error counts");
    reset_dut();
    for (int slice = 0; slice < Slices; slice++) begin
      expected[slice] = 0;
    end

    // Sum random drops of every slice, and read twice
    drive_drops(300, 0, (1 << DropWidth) - 1, expected);
    repeat (2) @(negedge clk);
    for (int round = 0; round < 2; round++) begin
      for (int slice = 0; slice < Slices; slice++) begin
        expect_read(16'h100C + 16'(4096 * slice), saturated(expected[slice]), "ERR_DROPPED");
      end
    end
    check(expected[0] > 300, "too few drops driven");

    // Writes leave it, and clearing one slice's log clears only that count
    apb_write(16'h100C, 32'hFFFF_FFFF);
    expect_read(16'h100C, saturated(expected[0]), "ERR_DROPPED after a write");
    apb_write(16'h1000, 32'h8000_0000, 4'h7);
    expect_read(16'h100C, saturated(expected[0]), "ERR_DROPPED after a clear without its strobe");
    apb_write(16'h1000, 32'h8000_0000);
    expected[0] = 0;
    for (int slice = 0; slice < Slices; slice++) begin
      expect_read(16'h100C + 16'(4096 * slice), saturated(expected[slice]),
                  "ERR_DROPPED after clearing the log of slice 0");
    end

    // Drops in the clearing cycle count after the clear
    err_addr = 16'h1000 + 16'(4096 * (Slices - 1));
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = err_addr;
    pwdata = 32'h8000_0000;
    pstrb = 4'hF;
    error_dropped[Slices-1] = DropWidth'(5);
    @(negedge clk);
    penable = 1'b1;
    idle_inputs();
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    repeat (2) @(negedge clk);
    expect_read(err_addr + 16'hC, 32'd5, "ERR_DROPPED after clearing with drops");

    // The count stops at its maximum
    for (int slice = 0; slice < Slices; slice++) begin
      apb_write(16'h1000 + 16'(4096 * slice), 32'h8000_0000);
      expected[slice] = 0;
    end
    drive_drops(65535 / ((1 << DropWidth) - 1) + 20, (1 << DropWidth) - 1, (1 << DropWidth) - 1,
                expected);
    repeat (2) @(negedge clk);
    for (int slice = 0; slice < Slices; slice++) begin
      check(expected[slice] > 64'h0000_FFFF, "too few drops to saturate");
      expect_read(16'h100C + 16'(4096 * slice), 32'h0000_FFFF, "ERR_DROPPED at its maximum");
    end
    drive_drops(10, 1, (1 << DropWidth) - 1, expected);
    repeat (2) @(negedge clk);
    expect_read(16'h100C, 32'h0000_FFFF, "ERR_DROPPED after more drops at its maximum");
    end_case();
  endtask

  // Slice models answer commands after a delay
  always @(negedge clk) begin
    if (rst_n && slice_auto) begin
      #2;
      for (int slice = 0; slice < Slices; slice++) begin
        maint_rsp_valid[slice] = 1'b0;
        if (rsp_due[slice].size() != 0 && rsp_due[slice][0] <= cycle) begin
          maint_rsp_valid[slice] = 1'b1;
          maint_rsp_data[slice]  = rsp_queue[slice][0];
          void'(rsp_due[slice].pop_front());
          void'(rsp_queue[slice].pop_front());
        end
        maint_ready[slice] = !slice_hold && ($urandom_range(3) == 0);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && slice_auto) begin
      for (int slice = 0; slice < Slices; slice++) begin
        if (maint_valid[slice] && maint_ready[slice]) begin
          logic [63:0] data;
          longint unsigned due;
          data = {$urandom, $urandom};
          due  = cycle + longint'($urandom_range(30, 2));
          if (rsp_due[slice].size() != 0 && rsp_due[slice][$] >= due) begin
            due = rsp_due[slice][$] + 1;
          end
          rsp_queue[slice].push_back(data);
          rsp_due[slice].push_back(due);
          model_rsp[slice].push_back(data);
          model_cmd[slice].push_back(maint_cmd);
        end
      end
    end
  end

  // Maintenance commands and their responses
  task automatic case_maintenance();
    logic [31:0] data;
    logic [31:0] command;
    int unsigned issued;
    int unsigned waited;
    begin_case("maintenance commands");
    reset_dut();
    for (int slice = 0; slice < Slices; slice++) begin
      model_rsp[slice].delete();
      model_cmd[slice].delete();
    end
    slice_auto = 1'b1;
    slice_hold = 1'b0;
    for (int slice = 0; slice < Slices; slice++) begin
      logic [15:0] status_addr;
      status_addr = 16'h1018 + 16'(4096 * slice);

      // Issue one command and follow it
      command = {
        1'b1, 3'(slice), 2'd0, 2'($urandom_range(2)), 4'd0, 4'($urandom), 6'd0, 10'($urandom)
      };
      slice_hold = 1'b1;
      apb_write(16'h0020, command);
      check(
          maint_valid == Slices'(1) << slice && maint_cmd.set == command[9:0] &&
            maint_cmd.way == command[19:16] && maint_cmd.op == kls_pkg::maint_op_e'(command[25:24]),
          "command not offered to its slice");
      apb_read(16'h0020, data);
      check(data == command, $sformatf(
            "MAINT_CMD reads %h while waiting, expected %h", data, command));
      apb_write(16'h0020, command ^ 32'h0000_0155, 4'hF, 1'b1);
      apb_write(16'h0020, command & 32'h7FFF_FFFF, 4'hF, 1'b1);
      repeat (5) @(negedge clk);
      check(maint_valid == Slices'(1) << slice && maint_cmd.set == command[9:0],
            "waiting command changed or dropped");
      slice_hold = 1'b0;
      waited = 0;
      do begin
        apb_read(status_addr, data);
        waited++;
      end while (data[0] == 1'b0 && waited < 100);
      check(model_cmd[slice].size() == 1, "command did not reach its slice once");
      if (model_cmd[slice].size() == 1) begin
        kls_pkg::maint_cmd_t sent;
        sent = model_cmd[slice].pop_front();
        check(
            sent.set == command[9:0] && sent.way == command[19:16] &&
              sent.op == kls_pkg::maint_op_e'(command[25:24]),
            "command fields differ");
      end
      check(data == 32'h0000_0011, $sformatf("MAINT_STATUS %h with one response", data));
      expect_read(status_addr - 16'h8, model_rsp[slice][0][31:0], "MAINT_RSP_LO");
      expect_read(status_addr - 16'h4, model_rsp[slice][0][63:32], "MAINT_RSP_HI");
      apb_write(status_addr, 32'h1, 4'hE);
      expect_read(status_addr, 32'h0000_0011, "MAINT_STATUS after a pop without its strobe");
      apb_write(status_addr, 32'h1);
      void'(model_rsp[slice].pop_front());
      expect_read(status_addr, 32'h0, "MAINT_STATUS after the pop");

      // Fill the response queue, then find the next go refused
      issued = 0;
      for (int attempt = 0; attempt < 40 && issued < RspDepth + 1; attempt++) begin
        logic error;
        apb(1'b1, 16'h0020, command, 4'hF, data, error);
        issued += int'(!error);
      end
      check(issued == RspDepth, $sformatf("%0d commands taken with no response popped", issued));
      repeat (60) @(negedge clk);
      expect_read(status_addr, 32'(RspDepth << 4) | 32'h1, "MAINT_STATUS with a full queue");
      for (int response = 0; response < RspDepth; response++) begin
        expect_read(status_addr - 16'h8, model_rsp[slice][0][31:0], "MAINT_RSP_LO in order");
        expect_read(status_addr - 16'h4, model_rsp[slice][0][63:32], "MAINT_RSP_HI in order");
        apb_write(status_addr, 32'h1);
        void'(model_rsp[slice].pop_front());
      end
      model_cmd[slice].delete();
      expect_read(status_addr, 32'h0, "MAINT_STATUS after popping all");
    end

    // A go to a slice that does not exist is refused
    if (Slices < 8) begin
      apb_write(16'h0020, {1'b1, 3'(Slices), 28'd0}, 4'hF, 1'b1);
    end
    repeat (5) @(negedge clk);
    check(maint_valid == '0, "command sent to no slice");
    slice_auto = 1'b0;
    idle_inputs();
    end_case();
  endtask

  // Reset holds transfers off and clears every register, also under traffic
  task automatic case_reset();
    logic [31:0] data;
    logic        error;
    begin_case("reset");

    // An access begun in reset completes after it
    reset_dut();
    apb_write(16'h0010, 32'h3);
    apb_write(16'h0104, 32'h1234_5678);
    fork
      begin
        allow_waits = 1'b1;
        @(negedge clk);
        rst_n = 1'b0;
        repeat (3) @(negedge clk);
        check(!pready, "PREADY high in reset");
        rst_n = 1'b1;
      end
      begin
        @(negedge clk);
        #2;
        apb(1'b0, 16'h0104, '0, '0, data, error);
        check(!error && data == {16'(Cfg.sets * Cfg.ways), 16'd0}, $sformatf(
              "read begun in reset returned %h", data));
      end
    join
    allow_waits = 1'b0;
    check(!enable, "enable kept through reset");

    // An access in the first cycle after reset has no wait state
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    apb(1'b0, 16'h0000, '0, '0, data, error);
    check(!error && data == 32'h4B4C_0001, "first read after reset");

    // Reset under events, commands and a write
    slice_auto = 1'b1;
    apb_write(16'h0010, 32'h3);
    apb_write(16'h0020, {1'b1, 3'(Slices - 1), 28'd5});
    fork
      begin
        for (int step_index = 0; step_index < 200; step_index++) begin
          @(negedge clk);
          for (int slice = 0; slice < Slices; slice++) begin
            event_valid[slice] = 1'b1;
            events[slice] = random_event();
            error_dropped[slice] = DropWidth'($urandom);
          end
        end
      end
      begin
        repeat (100) @(negedge clk);
        apb_write(16'h0118, 32'hFFFF_FFFF);
        #1;
        rst_n = 1'b0;
      end
    join
    slice_auto = 1'b0;
    idle_inputs();
    repeat (2) @(negedge clk);
    check(!irq && !enable && maint_valid == '0, "outputs active in reset under traffic");
    rst_n = 1'b1;
    foreach (map[index]) begin
      expect_read(map[index].addr, map[index].reset, {map[index].name, " after reset under traffic"
                  });
    end
    end_case();
  endtask

  // Run every case
  initial begin
    build_map();
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    idle_inputs();
    init_done = '0;
    occupancy = '0;
    pool_used = '0;
    suspect_drops = '0;
    for (int slice = 0; slice < Slices; slice++) begin
      for (int entry = 0; entry < 16; entry++) begin
        suspect_words[slice][entry] = '0;
      end
    end
    slice_auto = 1'b0;
    slice_hold = 1'b0;
    case_reset_and_map();
    case_read_write();
    case_live_inputs();
    case_counters();
    case_error_log();
    case_dropped_errors();
    case_maintenance();
    case_reset();
    `KLS_UNIT_VERDICT("tb_regs")
  end

endmodule
