// Control and status registers
`include "kls_types.svh"

module kls_regs #(
    parameter kls_pkg::kls_cfg_t Cfg = kls_pkg::KlsCfgSmall,
    parameter type event_t = logic,
    parameter type part_cfg_t = logic,
    localparam int unsigned DropWidth = kls_pkg::ErrDropWidth
) (
    input logic clk_i,
    input logic rst_ni,

    // APB
    input  logic        apb_psel_i,
    input  logic        apb_penable_i,
    input  logic        apb_pwrite_i,
    input  logic [15:0] apb_paddr_i,
    input  logic [31:0] apb_pwdata_i,
    input  logic [ 3:0] apb_pstrb_i,
    // Every access is served alike, whatever its protection type.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [ 2:0] apb_pprot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        apb_pready_o,
    output logic [31:0] apb_prdata_o,
    output logic        apb_pslverr_o,
    output logic        irq_o,

    // Configuration and status
    output logic                                                 enable_o,
    output part_cfg_t                                            part_cfg_o     [Cfg.partitions],
    input  logic      [Cfg.slices-1:0]                           init_done_i,
    input  logic      [Cfg.slices-1:0][Cfg.partitions-1:0][15:0] occupancy_i,
    input  logic      [Cfg.slices-1:0][Cfg.partitions-1:0][10:0] pool_used_i,
    input  logic      [Cfg.slices-1:0]                           event_valid_i,
    input  event_t    [Cfg.slices-1:0]                           event_i,
    input  logic      [Cfg.slices-1:0][     DropWidth-1:0]       error_dropped_i,

    // Maintenance
    output logic                [Cfg.slices-1:0]       maint_valid_o,
    output kls_pkg::maint_cmd_t                        maint_cmd_o,
    input  logic                [Cfg.slices-1:0]       maint_ready_i,
    input  logic                [Cfg.slices-1:0]       maint_rsp_valid_i,
    input  logic                [Cfg.slices-1:0][63:0] maint_rsp_data_i,

    // Suspect tables
    output logic [3:0] suspect_index_o,
    input logic [Cfg.slices-1:0][31:0] suspect_entry_i,
    input logic [Cfg.slices-1:0][15:0] suspect_drops_i
);

  `KLS_SLICE_TYPES(Cfg)

  localparam int unsigned Slices = Cfg.slices;
  localparam int unsigned Partitions = Cfg.partitions;
  localparam int unsigned SliceWidth = kls_pkg::clog2_min1(Slices);
  localparam int unsigned PartWidth = kls_pkg::part_width(Cfg);
  localparam int unsigned SetWidth = kls_pkg::set_width(Cfg);
  localparam int unsigned WayWidth = kls_pkg::way_width(Cfg);
  localparam int unsigned RspDepth = 4;
  localparam int unsigned RspCountWidth = $clog2(RspDepth + 1);
  localparam int unsigned ErrCountWidth = 16;

  typedef logic [SliceWidth-1:0] slice_t;
  typedef logic [31:0] word_t;
  typedef logic [RspCountWidth-1:0] rsp_count_t;

  // Register kinds
  typedef enum logic [4:0] {
    RegNone,
    RegId,
    RegGeometry,
    RegAgents,
    RegBuffers,
    RegCtrl,
    RegStatus,
    RegIrqStatus,
    RegMaintCmd,
    RegPartWayMask,
    RegPartLines,
    RegPartTrackers,
    RegPartEntries,
    RegPartWeight,
    RegPartQuotas,
    RegPartStashPermit,
    RegSliceErr,
    RegSliceErrCount,
    RegSliceErrDropped,
    RegSliceStatus,
    RegSliceRspLow,
    RegSliceRspHigh,
    RegSliceMaintStatus,
    RegSliceSuspectOverflow,
    RegSliceSuspect,
    RegOccupancy,
    RegPoolUsed,
    RegHits,
    RegMisses,
    RegStashes,
    RegStashMemory
  } reg_e;

  typedef struct packed {
    reg_e   kind;
    part_t  part;
    slice_t slice;
  } decode_t;

  // Global offsets
  localparam logic [15:0] AddrId = 16'h0000;
  localparam logic [15:0] AddrGeometry = 16'h0004;
  localparam logic [15:0] AddrAgents = 16'h0008;
  localparam logic [15:0] AddrBuffers = 16'h000C;
  localparam logic [15:0] AddrCtrl = 16'h0010;
  localparam logic [15:0] AddrStatus = 16'h0014;
  localparam logic [15:0] AddrIrqStatus = 16'h0018;
  localparam logic [15:0] AddrMaintCmd = 16'h0020;

  // Block bases and strides
  localparam logic [15:0] PartBase = 16'h0100;
  localparam int unsigned PartStrideBits = 5;
  localparam int unsigned SliceStrideBits = 12;
  localparam logic [11:0] CounterBase = 12'h100;

  // Identification
  localparam logic [15:0] BlockId = 16'h4B4C;
  localparam logic [15:0] BlockVersion = 16'h0001;

  // Field positions
  localparam int unsigned CtrlEnableBit = 0;
  localparam int unsigned CtrlIrqEnableBit = 1;
  localparam int unsigned MaintSetLsb = 0;
  localparam int unsigned MaintWayLsb = 16;
  localparam int unsigned MaintOpLsb = 24;
  localparam int unsigned MaintSliceLsb = 28;
  localparam int unsigned MaintSliceWidth = 3;
  localparam int unsigned MaintGoBit = 31;
  localparam int unsigned ErrWayLsb = 8;
  localparam int unsigned ErrSetLsb = 16;
  localparam int unsigned ErrValidBit = 31;
  localparam int unsigned RspCountLsb = 4;

  if (Slices > (1 << MaintSliceWidth)) begin : gen_slice_check
    $error("kls_regs: %0d slices do not fit the command register", Slices);
  end

  // Reset values of the partition configuration
  localparam logic [15:0] MaxLinesReset = 16'(Cfg.sets * Cfg.ways);
  localparam logic [5:0] ReservedTrackersReset = 6'd2;
  localparam logic [5:0] MaxTrackersReset = 6'd40;
  localparam logic [6:0] ReservedEntriesReset = 7'd2;
  localparam logic [6:0] MaxEntriesReset = 7'd32;
  localparam logic [3:0] WeightReset = 4'd1;
  localparam logic [10:0] PoolQuotaReset = 11'(Cfg.pool_entries / Cfg.partitions);

  // Control state
  logic enable_q;
  logic irq_enable_q;
  logic [Slices-1:0] irq_status_q;
  logic irq_q;
  part_cfg_t part_cfg_q[Partitions];
  kls_pkg::maint_cmd_t maint_cmd_q;
  logic [MaintSliceWidth-1:0] maint_slice_q;
  logic [Slices-1:0] maint_pending_q;

  // Per-slice state for reads
  logic [Slices-1:0] ev_error;
  logic [Slices-1:0] err_valid;
  kls_pkg::err_e [Slices-1:0] err_code;
  set_t [Slices-1:0] err_set;
  way_t [Slices-1:0] err_way;
  logic [Slices-1:0][ErrCountWidth-1:0] err_count;
  logic [Slices-1:0][ErrCountWidth-1:0] err_dropped;
  logic [Slices-1:0][Partitions-1:0][31:0] hits;
  logic [Slices-1:0][Partitions-1:0][31:0] misses;
  logic [Slices-1:0][Partitions-1:0][31:0] stashes;
  logic [Slices-1:0][Partitions-1:0][31:0] stash_memory;
  rsp_count_t [Slices-1:0] maint_outstanding;

  // APB access
  logic ready_q;
  logic setup;
  logic access;
  logic write;
  decode_t decode;
  logic decode_error;
  word_t read_image;
  decode_t decode_q;
  logic error_q;
  word_t rdata_q;
  word_t strobe_mask;
  word_t write_image;
  word_t clear_bits;

  // Maintenance responses
  logic [Slices-1:0] rsp_pop;
  logic [Slices-1:0] rsp_valid;
  logic [Slices-1:0][63:0] rsp_data;
  rsp_count_t [Slices-1:0] rsp_count;
  logic maint_issue;
  slice_t write_slice;
  logic [MaintSliceWidth-1:0] write_field;

  // Merge byte strobes
  always_comb begin
    for (int byte_index = 0; byte_index < 4; byte_index++) begin
      strobe_mask[8*byte_index+:8] = {8{apb_pstrb_i[byte_index]}};
    end
  end

  // Hold transfers off while in reset
  // PREADY comes from a flop that reset clears, so an access begun during reset waits until the
  // cycle after reset and is decoded again in its waited access phase.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign setup = apb_psel_i && (!apb_penable_i || !ready_q);
  assign access = apb_psel_i && apb_penable_i && ready_q;
  assign write = access && apb_pwrite_i && !error_q;
  assign write_image = (rdata_q & ~strobe_mask) | (apb_pwdata_i & strobe_mask);
  assign clear_bits = apb_pwdata_i & strobe_mask;
  assign write_field = write_image[MaintSliceLsb+:MaintSliceWidth];
  assign write_slice = slice_t'(write_field);

  // Decode the address in the setup phase
  always_comb begin
    logic [PartStrideBits+PartWidth-1:0] part_offset;
    logic [3:0] slice_field;
    logic [11:0] local_offset;
    logic [11:0] counter_offset;
    decode = '0;
    decode.kind = RegNone;
    part_offset = (PartStrideBits + PartWidth)'(apb_paddr_i - PartBase);
    slice_field = apb_paddr_i[15:SliceStrideBits] - 4'd1;
    local_offset = apb_paddr_i[SliceStrideBits-1:0];
    counter_offset = local_offset - CounterBase;
    if (apb_paddr_i[1:0] != 2'b00) begin
      decode.kind = RegNone;
    end else if (apb_paddr_i < PartBase) begin
      case (apb_paddr_i)
        AddrId: decode.kind = RegId;
        AddrGeometry: decode.kind = RegGeometry;
        AddrAgents: decode.kind = RegAgents;
        AddrBuffers: decode.kind = RegBuffers;
        AddrCtrl: decode.kind = RegCtrl;
        AddrStatus: decode.kind = RegStatus;
        AddrIrqStatus: decode.kind = RegIrqStatus;
        AddrMaintCmd: decode.kind = RegMaintCmd;
        default: decode.kind = RegNone;
      endcase
    end else if (apb_paddr_i < PartBase + 16'(Partitions << PartStrideBits)) begin
      decode.part = part_t'(part_offset[PartStrideBits+:PartWidth]);
      case (part_offset[PartStrideBits-1:0])
        5'h00:   decode.kind = RegPartWayMask;
        5'h04:   decode.kind = RegPartLines;
        5'h08:   decode.kind = RegPartTrackers;
        5'h0C:   decode.kind = RegPartEntries;
        5'h10:   decode.kind = RegPartWeight;
        5'h14:   decode.kind = RegPartQuotas;
        5'h18:   decode.kind = RegPartStashPermit;
        default: decode.kind = RegNone;
      endcase
    end else if (apb_paddr_i[15:SliceStrideBits] != 4'd0 && 32'(slice_field) < Slices) begin
      decode.slice = slice_t'(slice_field);
      if (local_offset < CounterBase) begin
        case (local_offset)
          12'h000: decode.kind = RegSliceErr;
          12'h004: decode.kind = RegSliceErrCount;
          12'h008: decode.kind = RegSliceStatus;
          12'h00C: decode.kind = RegSliceErrDropped;
          12'h010: decode.kind = RegSliceRspLow;
          12'h014: decode.kind = RegSliceRspHigh;
          12'h018: decode.kind = RegSliceMaintStatus;
          12'h01C: decode.kind = RegSliceSuspectOverflow;
          default: decode.kind = (local_offset[11:6] == 6'h01) ? RegSliceSuspect : RegNone;
        endcase
      end else if (counter_offset < 12'(Partitions << PartStrideBits)) begin
        decode.part = part_t'(counter_offset[PartStrideBits+:PartWidth]);
        case (counter_offset[PartStrideBits-1:0])
          5'h00:   decode.kind = RegOccupancy;
          5'h04:   decode.kind = RegPoolUsed;
          5'h08:   decode.kind = RegHits;
          5'h0C:   decode.kind = RegMisses;
          5'h10:   decode.kind = RegStashes;
          5'h14:   decode.kind = RegStashMemory;
          default: decode.kind = RegNone;
        endcase
      end
    end
  end

  // Address the suspect entry of the access, in every slice
  assign suspect_index_o = apb_paddr_i[5:2];

  // Refuse unmapped addresses and maintenance writes that cannot be taken
  // A command register write is refused while a command waits, and a go is refused unless the
  // slice can hold every response to its commands.
  always_comb begin
    slice_t go_slice;
    logic [MaintSliceWidth-1:0] go_slice_field;
    go_slice_field = apb_pwdata_i[MaintSliceLsb+:MaintSliceWidth];
    go_slice = slice_t'(go_slice_field);
    decode_error = (decode.kind == RegNone);
    if (decode.kind == RegMaintCmd && apb_pwrite_i) begin
      if (maint_pending_q != '0) begin
        decode_error = 1'b1;
      end else if (apb_pstrb_i[3] && apb_pwdata_i[MaintGoBit]) begin
        if (32'(go_slice_field) >= Slices) begin
          decode_error = 1'b1;
        end else if (32'(maint_outstanding[go_slice]) + 32'(rsp_count[go_slice]) >= RspDepth) begin
          decode_error = 1'b1;
        end
      end
    end
  end

  // Build the read value of the decoded register
  always_comb begin
    read_image = '0;
    case (decode.kind)
      RegId: read_image = {BlockId, BlockVersion};
      RegGeometry: read_image = {16'(Cfg.sets), 8'(Cfg.ways), 8'(Cfg.slices)};
      RegAgents:
      read_image = {8'(Cfg.trackers), 8'(Cfg.partitions), 8'(Cfg.cluster_cores), 8'(Cfg.cores)};
      RegBuffers: read_image = {8'(Cfg.wb_entries), 8'(Cfg.ingress_entries), 16'(Cfg.pool_entries)};
      RegCtrl: begin
        read_image[CtrlEnableBit] = enable_q;
        read_image[CtrlIrqEnableBit] = irq_enable_q;
      end
      RegStatus: read_image[Slices-1:0] = init_done_i;
      RegIrqStatus: read_image[Slices-1:0] = irq_status_q;
      RegMaintCmd: begin
        read_image[MaintSetLsb+:10] = maint_cmd_q.set;
        read_image[MaintWayLsb+:4] = maint_cmd_q.way;
        read_image[MaintOpLsb+:2] = maint_cmd_q.op;
        read_image[MaintSliceLsb+:MaintSliceWidth] = maint_slice_q;
        read_image[MaintGoBit] = (maint_pending_q != '0);
      end
      RegPartWayMask: read_image[Cfg.ways-1:0] = part_cfg_q[decode.part].way_mask;
      RegPartLines:
      read_image = {part_cfg_q[decode.part].max_lines, part_cfg_q[decode.part].min_lines};
      RegPartTrackers: begin
        read_image[5:0]  = part_cfg_q[decode.part].reserved_trackers;
        read_image[13:8] = part_cfg_q[decode.part].max_trackers;
      end
      RegPartEntries: begin
        read_image[6:0]  = part_cfg_q[decode.part].reserved_entries;
        read_image[14:8] = part_cfg_q[decode.part].max_entries;
      end
      RegPartWeight: read_image[3:0] = part_cfg_q[decode.part].weight;
      RegPartQuotas: begin
        read_image[10:0]  = part_cfg_q[decode.part].pool_quota;
        read_image[20:16] = part_cfg_q[decode.part].stash_quota;
      end
      RegPartStashPermit: read_image[Partitions-1:0] = part_cfg_q[decode.part].stash_permit;
      RegSliceErr: begin
        read_image[4:0] = err_code[decode.slice];
        read_image[ErrWayLsb+:WayWidth] = err_way[decode.slice];
        read_image[ErrSetLsb+:SetWidth] = err_set[decode.slice];
        read_image[ErrValidBit] = err_valid[decode.slice];
      end
      RegSliceErrCount: read_image[ErrCountWidth-1:0] = err_count[decode.slice];
      RegSliceErrDropped: read_image[ErrCountWidth-1:0] = err_dropped[decode.slice];
      RegSliceStatus: read_image[0] = init_done_i[decode.slice];
      RegSliceRspLow: if (rsp_valid[decode.slice]) read_image = rsp_data[decode.slice][31:0];
      RegSliceRspHigh: if (rsp_valid[decode.slice]) read_image = rsp_data[decode.slice][63:32];
      RegSliceMaintStatus: begin
        read_image[0] = rsp_valid[decode.slice];
        read_image[RspCountLsb+:RspCountWidth] = rsp_count[decode.slice];
      end
      RegSliceSuspectOverflow: read_image[15:0] = suspect_drops_i[decode.slice];
      RegSliceSuspect: read_image = suspect_entry_i[decode.slice];
      RegOccupancy: read_image[15:0] = occupancy_i[decode.slice][decode.part];
      RegPoolUsed: read_image[10:0] = pool_used_i[decode.slice][decode.part];
      RegHits: read_image = hits[decode.slice][decode.part];
      RegMisses: read_image = misses[decode.slice][decode.part];
      RegStashes: read_image = stashes[decode.slice][decode.part];
      RegStashMemory: read_image = stash_memory[decode.slice][decode.part];
      default: read_image = '0;
    endcase
  end

  // Capture the decode for the access phase
  // Read data and errors are registered in the setup phase, so the read path never reaches the
  // APB outputs combinationally.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decode_q <= '0;
      error_q  <= 1'b0;
      rdata_q  <= '0;
    end else if (setup) begin
      decode_q <= decode;
      error_q  <= decode_error;
      rdata_q  <= read_image;
    end
  end

  assign apb_pready_o = ready_q;
  assign apb_prdata_o = rdata_q;
  assign apb_pslverr_o = access && error_q;

  // Write control and configuration
  assign maint_issue = write && decode_q.kind == RegMaintCmd && apb_pstrb_i[3] &&
      apb_pwdata_i[MaintGoBit];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
      irq_enable_q <= 1'b0;
      maint_cmd_q <= '0;
      maint_slice_q <= '0;
      maint_pending_q <= '0;
      for (int part = 0; part < Partitions; part++) begin
        part_cfg_q[part].way_mask <= '1;
        part_cfg_q[part].min_lines <= '0;
        part_cfg_q[part].max_lines <= MaxLinesReset;
        part_cfg_q[part].reserved_trackers <= ReservedTrackersReset;
        part_cfg_q[part].max_trackers <= MaxTrackersReset;
        part_cfg_q[part].reserved_entries <= ReservedEntriesReset;
        part_cfg_q[part].max_entries <= MaxEntriesReset;
        part_cfg_q[part].weight <= WeightReset;
        part_cfg_q[part].pool_quota <= PoolQuotaReset;
        part_cfg_q[part].stash_quota <= '0;
        part_cfg_q[part].stash_permit <= part_vec_t'(1) << part;
      end
    end else begin
      maint_pending_q <= maint_pending_q & ~maint_ready_i;
      if (write) begin
        case (decode_q.kind)
          RegCtrl: begin
            enable_q <= write_image[CtrlEnableBit];
            irq_enable_q <= write_image[CtrlIrqEnableBit];
          end
          RegMaintCmd: begin
            maint_cmd_q.set <= write_image[MaintSetLsb+:10];
            maint_cmd_q.way <= write_image[MaintWayLsb+:4];
            maint_cmd_q.op  <= kls_pkg::maint_op_e'(write_image[MaintOpLsb+:2]);
            maint_slice_q   <= write_field;
            if (maint_issue) begin
              maint_pending_q[write_slice] <= 1'b1;
            end
          end
          RegPartWayMask: part_cfg_q[decode_q.part].way_mask <= write_image[Cfg.ways-1:0];
          RegPartLines: begin
            part_cfg_q[decode_q.part].min_lines <= write_image[15:0];
            part_cfg_q[decode_q.part].max_lines <= write_image[31:16];
          end
          RegPartTrackers: begin
            part_cfg_q[decode_q.part].reserved_trackers <= write_image[5:0];
            part_cfg_q[decode_q.part].max_trackers <= write_image[13:8];
          end
          RegPartEntries: begin
            part_cfg_q[decode_q.part].reserved_entries <= write_image[6:0];
            part_cfg_q[decode_q.part].max_entries <= write_image[14:8];
          end
          RegPartWeight: part_cfg_q[decode_q.part].weight <= write_image[3:0];
          RegPartQuotas: begin
            part_cfg_q[decode_q.part].pool_quota  <= write_image[10:0];
            part_cfg_q[decode_q.part].stash_quota <= write_image[20:16];
          end
          RegPartStashPermit: part_cfg_q[decode_q.part].stash_permit <= write_image[Partitions-1:0];
          default: ;
        endcase
      end
    end
  end

  // Per-slice logs, counters and responses
  for (genvar slice = 0; slice < Slices; slice++) begin : gen_slice
    logic slice_write;
    logic clear_log;
    logic hits_write;
    logic misses_write;
    logic stashes_write;
    logic stash_memory_write;

    // Decode the writes to this slice
    assign slice_write = write && decode_q.slice == slice_t'(slice);
    assign clear_log = slice_write && decode_q.kind == RegSliceErr && clear_bits[ErrValidBit];
    assign hits_write = slice_write && decode_q.kind == RegHits;
    assign misses_write = slice_write && decode_q.kind == RegMisses;
    assign stashes_write = slice_write && decode_q.kind == RegStashes;
    assign stash_memory_write = slice_write && decode_q.kind == RegStashMemory;
    assign rsp_pop[slice] = write && decode_q.kind == RegSliceMaintStatus &&
        decode_q.slice == slice_t'(slice) && clear_bits[0] && rsp_valid[slice];

    kls_regs_slice #(
        .Cfg          (Cfg),
        .event_t      (event_t),
        .ErrCountWidth(ErrCountWidth),
        .RspDepth     (RspDepth)
    ) u_slice (
        .clk_i               (clk_i),
        .rst_ni              (rst_ni),
        .event_valid_i       (event_valid_i[slice]),
        .event_i             (event_i[slice]),
        .error_dropped_i     (error_dropped_i[slice]),
        .clear_log_i         (clear_log),
        .hits_write_i        (hits_write),
        .misses_write_i      (misses_write),
        .stashes_write_i     (stashes_write),
        .stash_memory_write_i(stash_memory_write),
        .write_part_i        (decode_q.part),
        .write_data_i        (write_image),
        .error_o             (ev_error[slice]),
        .err_valid_o         (err_valid[slice]),
        .err_code_o          (err_code[slice]),
        .err_set_o           (err_set[slice]),
        .err_way_o           (err_way[slice]),
        .err_count_o         (err_count[slice]),
        .err_dropped_o       (err_dropped[slice]),
        .hits_o              (hits[slice]),
        .misses_o            (misses[slice]),
        .stashes_o           (stashes[slice]),
        .stash_memory_o      (stash_memory[slice]),
        .cmd_taken_i         (maint_pending_q[slice] && maint_ready_i[slice]),
        .rsp_valid_i         (maint_rsp_valid_i[slice]),
        .rsp_data_i          (maint_rsp_data_i[slice]),
        .rsp_pop_i           (rsp_pop[slice]),
        .rsp_valid_o         (rsp_valid[slice]),
        .rsp_data_o          (rsp_data[slice]),
        .rsp_count_o         (rsp_count[slice]),
        .outstanding_o       (maint_outstanding[slice])
    );
  end

  // Raise and clear interrupt causes, new causes first
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
    end else if (write && decode_q.kind == RegIrqStatus) begin
      irq_status_q <= (irq_status_q & ~clear_bits[Slices-1:0]) | ev_error;
    end else begin
      irq_status_q <= irq_status_q | ev_error;
    end
  end

  // Raise the interrupt
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= irq_enable_q && (irq_status_q != '0);
    end
  end

  assign irq_o = irq_q;
  assign enable_o = enable_q;
  assign part_cfg_o = part_cfg_q;
  assign maint_valid_o = maint_pending_q;
  assign maint_cmd_o = maint_cmd_q;

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(maint_pending_q))
  else $error("kls_regs: more than one maintenance command waiting");
  assert property (@(posedge clk_i) disable iff (!rst_ni) access |-> $past(apb_psel_i))
  else $error("kls_regs: APB access phase without a setup phase");
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(ready_q) |-> apb_pready_o)
  else $error("kls_regs: wait state after the first cycle out of reset");
  assert property (@(posedge clk_i) disable iff (!rst_ni) access |-> $stable(
      apb_paddr_i
  ) && $stable(
      apb_pwrite_i
  ))
  else $error("kls_regs: APB address or direction changed in the access phase");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({apb_psel_i, apb_penable_i}))
  else $error("kls_regs: unknown APB handshake");
`endif

endmodule
