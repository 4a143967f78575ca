// =============================================================================
// mpsn_fault_pkg.sv : fault record types of the error log
// =============================================================================

package mpsn_fault_pkg;

  import mpsn_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned FaultDepth = 32;
  localparam int unsigned FaultPtrW = $clog2(FaultDepth);
  localparam int unsigned FaultLevelW = FaultPtrW + 1;
  localparam int unsigned OverflowW = 16;
  localparam int unsigned FaultSources = 5;
  localparam int unsigned SourceW = $clog2(FaultSources + 1);
  localparam int unsigned StageDepth = 8;
  localparam int unsigned StagePtrW = $clog2(StageDepth);
  localparam int unsigned StageLevelW = StagePtrW + 1;

  // Lost in one cycle: every record of every ring at its staging queue, and
  // every moving record at the FIFO
  localparam int unsigned LostW = $clog2(NumRings * (FaultSources + 1) + 1);

  // Sources of one ring
  localparam int unsigned SourceDeadline = 0;
  localparam int unsigned SourceAnswer = 1;
  localparam int unsigned SourceFailed = 2;
  localparam int unsigned SourceDown = 3;
  localparam int unsigned SourceSync = 4;

  // ===========================================================================
  // Records
  // ===========================================================================

  typedef enum logic [3:0] {
    FaultNone       = 4'd0,
    FaultTimeout    = 4'd1,
    FaultNotSent    = 4'd2,
    FaultNodeFailed = 4'd3,
    FaultRingDown   = 4'd4,
    FaultSyncLost   = 4'd5,
    FaultNoRecord   = 4'd6,
    FaultPartial    = 4'd7,
    FaultBridge     = 4'd8
  } fault_cause_e;

  typedef struct packed {
    fault_cause_e cause;
    node_t        node;
    tag_t         tag;
  } fault_rec_t;

  // Records of one ring in one cycle, one place a source
  typedef struct packed {
    logic [FaultSources-1:0]       valid;
    fault_rec_t [FaultSources-1:0] rec;
  } ring_fault_t;

  typedef struct packed {
    ring_t      ring;
    fault_rec_t rec;
  } fault_entry_t;

  // Engine records of one cycle, one from an answer and one from a deadline
  typedef struct packed {
    logic       answer_valid;
    fault_rec_t answer;
    logic       deadline_valid;
    fault_rec_t deadline;
  } engine_fault_t;

endpackage
