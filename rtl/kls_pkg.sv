// Cache configuration and encodings
package kls_pkg;

  // Build configuration
  typedef struct packed {
    int unsigned slices;
    int unsigned ways;
    int unsigned sets;
    int unsigned cores;
    int unsigned cluster_cores;
    int unsigned partitions;
    int unsigned pool_entries;
    int unsigned trackers;
    int unsigned wb_entries;
    int unsigned wb_evict_reserved;
    int unsigned wb_delete_reserved;
    int unsigned pending_writes;
    int unsigned ingress_entries;
    int unsigned suspect_entries;
    int unsigned suspect_tick_shift;
    int unsigned addr_width;
    int unsigned txn_id_width;
  } kls_cfg_t;

  localparam kls_cfg_t KlsCfgFull = '{
      slices: 8,
      ways: 16,
      sets: 1024,
      cores: 32,
      cluster_cores: 4,
      partitions: 16,
      pool_entries: 1024,
      trackers: 48,
      wb_entries: 16,
      wb_evict_reserved: 4,
      wb_delete_reserved: 1,
      pending_writes: 48,
      ingress_entries: 64,
      suspect_entries: 16,
      suspect_tick_shift: 16,
      addr_width: 48,
      txn_id_width: 8
  };

  localparam kls_cfg_t KlsCfgSmall = '{
      slices: 2,
      ways: 8,
      sets: 1024,
      cores: 8,
      cluster_cores: 4,
      partitions: 4,
      pool_entries: 256,
      trackers: 48,
      wb_entries: 16,
      wb_evict_reserved: 4,
      wb_delete_reserved: 1,
      pending_writes: 48,
      ingress_entries: 64,
      suspect_entries: 16,
      suspect_tick_shift: 16,
      addr_width: 48,
      txn_id_width: 8
  };

  // Fixed geometry
  localparam int unsigned LineOffsetWidth = 7;
  localparam int unsigned BeatWidth = 256;
  localparam int unsigned BeatsPerLine = 4;
  localparam int unsigned LineWidth = BeatWidth * BeatsPerLine;
  localparam int unsigned WordWidth = 64;
  localparam int unsigned WordsPerBeat = BeatWidth / WordWidth;
  localparam int unsigned AxiIdWidth = 6;

  // Core request opcodes
  typedef enum logic [2:0] {
    CoreReadShared  = 3'd0,
    CoreReadUnique  = 3'd1,
    CoreCleanUnique = 3'd2,
    CoreWriteBack   = 3'd3,
    CoreEvict       = 3'd4
  } core_op_e;

  // Core response types, dataless
  typedef enum logic [1:0] {
    RspComp   = 2'd0,
    RspPull   = 2'd1,
    RspWbComp = 2'd2
  } core_rsp_e;

  // Core data response types
  typedef enum logic [1:0] {
    DataShared    = 2'd0,
    DataExclusive = 2'd1,
    DataUnique    = 2'd2
  } core_data_e;

  // Snoop opcodes
  typedef enum logic [1:0] {
    SnpInvalidate = 2'd0,
    SnpShared     = 2'd1,
    SnpStashHint  = 2'd2
  } snp_op_e;

  // Snoop ack and CompAck types
  typedef enum logic [1:0] {
    AckNoData   = 2'd0,
    AckData     = 2'd1,
    CompAck     = 2'd2,
    CompAckData = 2'd3
  } ack_e;

  // I/O request opcodes
  typedef enum logic [1:0] {
    IoWrite = 2'd0,
    IoRead  = 2'd1
  } io_op_e;

  // I/O response types
  typedef enum logic [1:0] {
    IoRspPull = 2'd0,
    IoRspComp = 2'd1,
    IoRspData = 2'd2
  } io_rsp_e;

  // Directory modes in a tag entry
  typedef enum logic [1:0] {
    DirNone    = 2'd0,
    DirOwner   = 2'd1,
    DirCluster = 2'd2,
    DirPool    = 2'd3
  } dir_mode_e;

  // Event kinds
  typedef enum logic [2:0] {
    EvNone     = 3'd0,
    EvCommit   = 3'd1,
    EvDeleted  = 3'd2,
    EvError    = 3'd3,
    EvInitDone = 3'd4,
    EvNoAlloc  = 3'd5
  } event_e;

  // Error codes of the error log and of error events
  typedef enum logic [3:0] {
    ErrNone          = 4'd0,
    ErrTagCorrected  = 4'd1,
    ErrTagFatal      = 4'd2,
    ErrDataCorrected = 4'd3,
    ErrDataPoisoned  = 4'd4,
    ErrPoolCorrected = 4'd5,
    ErrPoolFatal     = 4'd6,
    ErrMapCorrected  = 4'd7,
    ErrMapFatal      = 4'd8,
    ErrAxiRead       = 4'd9,
    ErrAxiWrite      = 4'd10,
    ErrBadOpcode     = 4'd11,
    ErrBadAck        = 4'd12,
    ErrBadWriteData  = 4'd13,
    ErrSuspectFull   = 4'd14,
    ErrSuspectDelete = 4'd15
  } err_e;

  // Error report sources of a slice, in queue order
  // A new source goes in before ErrSourceCount, which sizes the queue's inputs.
  typedef enum int unsigned {
    ErrSourceTag,
    ErrSourceData,
    ErrSourceCoreWriteData,
    ErrSourceIoWriteData,
    ErrSourceAck,
    ErrSourceDirectory,
    ErrSourceMemory,
    ErrSourceIngress,
    ErrSourcePool,
    ErrSourceSuspectFull,
    ErrSourceSuspectDelete,
    ErrSourceCount
  } err_source_e;

  // Source count, and the width of the count that one cycle drops
  localparam int unsigned ErrSources = int'(ErrSourceCount);
  localparam int unsigned ErrDropWidth = $clog2(ErrSources + 1);


  // Unified request opcodes inside a slice
  typedef enum logic [3:0] {
    ReqReadShared  = 4'd0,
    ReqReadUnique  = 4'd1,
    ReqCleanUnique = 4'd2,
    ReqWriteBack   = 4'd3,
    ReqEvict       = 4'd4,
    ReqIoWrite     = 4'd5,
    ReqIoRead      = 4'd6,
    ReqDelete      = 4'd7
  } req_op_e;

  // Pipeline pass kinds
  typedef enum logic [2:0] {
    PassLookup   = 3'd0,
    PassFill     = 3'd1,
    PassComplete = 3'd2,
    PassInit     = 3'd3,
    PassMaint    = 3'd4,
    PassScrub    = 3'd5
  } pass_e;

  // Resources an operation can sleep on
  typedef enum logic [2:0] {
    ResRspSlot   = 3'd0,
    ResDataSlot  = 3'd1,
    ResWbEntry   = 3'd2,
    ResPoolEntry = 3'd3,
    ResSnoopSlot = 3'd4
  } resource_e;


  // Maintenance commands from the registers to a slice
  typedef enum logic [1:0] {
    MaintDelete  = 2'd0,
    MaintReadTag = 2'd1,
    MaintReadMap = 2'd2,
    MaintRestore = 2'd3
  } maint_op_e;

  typedef struct packed {
    maint_op_e  op;
    logic [9:0] set;
    logic [3:0] way;
  } maint_cmd_t;

  // Derived widths
  function automatic int unsigned clog2_min1(int unsigned value);
    return (value > 1) ? $clog2(value) : 1;
  endfunction

  function automatic int unsigned max3(int unsigned a, int unsigned b, int unsigned c);
    int unsigned result;
    result = (a > b) ? a : b;
    return (result > c) ? result : c;
  endfunction

  function automatic int unsigned way_width(kls_cfg_t cfg);
    return clog2_min1(cfg.ways);
  endfunction

  function automatic int unsigned set_width(kls_cfg_t cfg);
    return clog2_min1(cfg.sets);
  endfunction

  function automatic int unsigned core_width(kls_cfg_t cfg);
    return clog2_min1(cfg.cores);
  endfunction

  function automatic int unsigned cluster_count(kls_cfg_t cfg);
    return cfg.cores / cfg.cluster_cores;
  endfunction

  function automatic int unsigned part_width(kls_cfg_t cfg);
    return clog2_min1(cfg.partitions);
  endfunction

  function automatic int unsigned pool_index_width(kls_cfg_t cfg);
    return clog2_min1(cfg.pool_entries);
  endfunction

  function automatic int unsigned tracker_width(kls_cfg_t cfg);
    return clog2_min1(cfg.trackers);
  endfunction

  function automatic int unsigned line_addr_width(kls_cfg_t cfg);
    return cfg.addr_width - LineOffsetWidth;
  endfunction

  function automatic int unsigned tag_width(kls_cfg_t cfg);
    return line_addr_width(cfg) - set_width(cfg);
  endfunction

  function automatic int unsigned dir_payload_width(kls_cfg_t cfg);
    return max3(core_width(cfg), cluster_count(cfg), pool_index_width(cfg));
  endfunction

  function automatic int unsigned plru_width(kls_cfg_t cfg);
    return cfg.ways - 1;
  endfunction

endpackage
