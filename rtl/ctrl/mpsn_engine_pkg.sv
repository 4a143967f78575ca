// =============================================================================
// mpsn_engine_pkg.sv : transaction engine internal types
// =============================================================================

package mpsn_engine_pkg;

  import mpsn_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned QueueDepth = 8;
  localparam int unsigned WindowSize = 4;
  localparam int unsigned LevelW = 4;
  localparam int unsigned PosW = 2;
  localparam int unsigned AttemptW = 2;
  localparam int unsigned CasCountW = 4;
  localparam int unsigned NumPolls = 4;
  localparam int unsigned PollW = 2;

  // Unanswered sync phases of a broadcast to one node, as wide as FAIL_LIMIT
  localparam int unsigned MissW = 4;

  // Broadcasts of a host between two syncs of every node, half the number space
  localparam int unsigned BcastCountW = 7;
  localparam logic [BcastCountW-1:0] BcastLimit = BcastCountW'(64);

  // Host fields are two bits wide for three hosts. Arrays read with a host
  // field are padded to four entries, the last one constant.
  localparam int unsigned HostSlots = 1 << $bits(host_t);

  typedef logic [PosW-1:0] pos_t;
  typedef logic [PollW-1:0] poll_t;

  // ===========================================================================
  // Tag slots
  // ===========================================================================

  // Next holds a loaded phase that is not yet known to the recovery manager,
  // Hold is a reserve that waits for other hosts to leave the node
  typedef enum logic [2:0] {
    SlotFree = 3'd0,
    SlotNext = 3'd1,
    SlotWait = 3'd2,
    SlotQuar = 3'd3,
    SlotHold = 3'd4
  } slot_state_e;

  typedef enum logic [1:0] {
    StepSync  = 2'd0,
    StepMain  = 2'd1,
    StepCas   = 2'd2,
    StepBcast = 2'd3
  } step_e;

  typedef struct packed {
    slot_state_e          state;
    step_e                step;
    logic                 cont;
    logic                 tx_pending;
    logic                 sent;
    logic                 retry;
    logic                 returned;
    logic [AttemptW-1:0]  attempts;
    logic [CasCountW-1:0] cas_count;
    poll_t                poll;
    node_t                group;
    logic [CountW-1:0]    acks;
    logic [CountW-1:0]    wanted;
    host_op_e             op;
    host_t                host;
    ring_t                ring;
    node_t                node;
    reg_addr_t            addr;
    reg_addr_t            phase_addr;
    seq_t                 seq;
    word_t                data;
    word_t                mask;
    word_t                value;
    ticket_t              ticket;
    cpl_code_e            code;
    logic                 has_data;
  } slot_t;

  // Admission decision handed from the allocator to the tag table
  typedef enum logic [1:0] {
    AdmitPhase    = 2'd0,
    AdmitComplete = 2'd1,
    AdmitHold     = 2'd2,
    AdmitPoll     = 2'd3
  } admit_e;

  // Reservation and failure of one node, looked up for admission
  typedef struct packed {
    logic  reserved;
    host_t owner;
    logic  failed;
  } node_look_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic node_look_t look_of(node_t node, logic [NumNodes-1:0] reserved,
                                         host_t [NumNodes-1:0] owner, logic [NumNodes-1:0] failed);
    node_look_t look;
    look.reserved = reserved[node];
    look.owner    = owner[node];
    look.failed   = failed[node];
    return look;
  endfunction

  function automatic pkt_op_e pkt_op_of(step_e step, host_op_e op);
    pkt_op_e pkt_op;
    case (step)
      StepSync:  pkt_op = PktSync;
      StepCas:   pkt_op = PktCas;
      StepBcast: pkt_op = PktWrite;
      default:   pkt_op = (op == OpWrite) ? PktWrite : PktRead;
    endcase
    return pkt_op;
  endfunction

  function automatic cpl_code_e cpl_of(node_code_e code);
    cpl_code_e cpl;
    case (code)
      NodeOk:          cpl = CplOk;
      NodeCasMismatch: cpl = CplConflict;
      NodeBusy:        cpl = CplBusy;
      NodeStalled:     cpl = CplBusy;
      NodeBridgeTmo:   cpl = CplBridgeTmo;
      NodeInstReset:   cpl = CplInstReset;
      NodeNoRecord:    cpl = CplNoRecord;
      default:         cpl = CplBadReg;
    endcase
    return cpl;
  endfunction

  function automatic word_t merge_of(word_t old, word_t data, word_t mask);
    return (old & ~mask) | (data & mask);
  endfunction

endpackage
