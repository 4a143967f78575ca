// =============================================================================
// mpsn_seq_pkg.sv : command-list sequencer types and registers
// =============================================================================

package mpsn_seq_pkg;

  import mpsn_pkg::*;
  import mpsn_host_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned ListDepth = 512;
  localparam int unsigned QueueDepth = 512;
  localparam int unsigned NumTickets = 256;
  localparam int unsigned IndexW = 9;
  localparam int unsigned NextW = 10;
  localparam int unsigned SkipW = 9;
  localparam int unsigned QueueLevelW = 10;
  localparam int unsigned InFlightW = 9;
  localparam int unsigned ListWords = 5;

  typedef logic [IndexW-1:0] list_index_t;
  typedef logic [NextW-1:0] next_index_t;
  typedef logic [QueueLevelW-1:0] queue_level_t;
  typedef logic [InFlightW-1:0] in_flight_t;

  // ===========================================================================
  // Register word indices, offsets 0x400 and up
  // ===========================================================================

  localparam csr_index_t RegSeqCtrl = 10'h100;
  localparam csr_index_t RegSeqStatus = 10'h101;
  localparam csr_index_t RegSeqRange = 10'h102;
  localparam csr_index_t RegSeqListAddr = 10'h103;
  localparam csr_index_t RegSeqListWord = 10'h104;
  localparam csr_index_t RegSeqListWrite = 10'h109;
  localparam csr_index_t RegSeqCqHead = 10'h10C;
  localparam csr_index_t RegSeqCqData = 10'h10D;
  localparam csr_index_t RegSeqCqLevel = 10'h10E;

  localparam list_index_t RangeLastDefault = list_index_t'(ListDepth - 1);

  // ===========================================================================
  // List entry, packed from the five list words
  // ===========================================================================

  typedef struct packed {
    host_op_e          op;
    ring_t             ring;
    node_t             node;
    logic [CountW-1:0] ack_expected;
    logic              fence;
    logic              skip_on_timeout;
    logic [SkipW-1:0]  skip_count;
    reg_addr_t         addr;
    word_t             data;
    word_t             mask;
    logic [TickW-1:0]  poll_interval;
    logic [TickW-1:0]  poll_timeout;
  } seq_entry_t;

  typedef word_t [ListWords-1:0] list_words_t;

  function automatic seq_entry_t entry_of_words(list_words_t words);
    seq_entry_t entry;
    entry.op              = host_op_e'(words[0][2:0]);
    entry.ring            = words[0][5:4];
    entry.node            = words[0][13:8];
    entry.ack_expected    = words[0][22:16];
    entry.fence           = words[0][24];
    entry.skip_on_timeout = words[0][25];
    entry.addr            = words[1][15:0];
    entry.skip_count      = words[1][24:16];
    entry.data            = words[2];
    entry.mask            = words[3];
    entry.poll_interval   = words[4][15:0];
    entry.poll_timeout    = words[4][31:16];
    return entry;
  endfunction

  // A poll with a skip count waits for every earlier entry, and later
  // entries wait for it.
  function automatic logic entry_skips(host_op_e op, logic [SkipW-1:0] skip_count);
    return (op == OpPoll) && (skip_count != '0);
  endfunction

  // ===========================================================================
  // Completion queue entry
  // ===========================================================================

  typedef struct packed {
    list_index_t index;
    ring_t       ring;
    cpl_code_e   code;
    logic        has_data;
    word_t       data;
  } seq_cpl_t;

  // ===========================================================================
  // Control
  // ===========================================================================

  typedef enum logic [1:0] {
    SeqIdle    = 2'd0,
    SeqRun     = 2'd1,
    SeqStopped = 2'd2,
    SeqEnding  = 2'd3
  } seq_state_e;

endpackage
