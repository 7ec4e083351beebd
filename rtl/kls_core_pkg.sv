// Slice core encodings
package kls_core_pkg;

  // Outcome of a pass at S3
  typedef enum logic [1:0] {
    OutCommit = 2'd0,
    OutSleep  = 2'd1,
    OutRetry  = 2'd2
  } outcome_e;

  // What a sleeping tracker waits for
  typedef enum logic [3:0] {
    SlpNone    = 4'd0,
    SlpRsp     = 4'd1,
    SlpData    = 4'd2,
    SlpWbEvict = 4'd3,
    SlpWbOther = 4'd4,
    SlpSnoop   = 4'd5,
    SlpTracker = 4'd6,
    SlpPending = 4'd7,
    SlpWbHit   = 4'd8,
    SlpWbBound = 4'd9
  } sleep_e;

  // Tracker states
  typedef enum logic [2:0] {
    TrkFree    = 3'd0,
    TrkLink    = 3'd1,
    TrkChained = 3'd2,
    TrkReady   = 3'd3,
    TrkPipe    = 3'd4,
    TrkSleep   = 3'd5,
    TrkWait    = 3'd6
  } trk_state_e;

endpackage
