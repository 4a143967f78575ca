// =============================================================================
// mpsn_node_pkg.sv : ring node internal types
// =============================================================================

package mpsn_node_pkg;

  import mpsn_pkg::*;

  // ===========================================================================
  // Node-local register map
  // ===========================================================================

  localparam int unsigned LocalIndexW = 5;

  typedef logic [LocalIndexW-1:0] local_index_t;

  localparam local_index_t RegNodeInfo = 5'h00;
  localparam local_index_t RegGroupMask = 5'h01;
  localparam local_index_t RegDelin = 5'h02;
  localparam local_index_t RegBridgeTimeout = 5'h03;
  localparam local_index_t RegInsertLimit = 5'h04;
  localparam local_index_t RegHecErrors = 5'h05;
  localparam local_index_t RegCrcErrors = 5'h06;
  localparam local_index_t RegInsertDrops = 5'h07;
  localparam local_index_t RegNodeStatus = 5'h08;
  localparam local_index_t RegRecord = 5'h10;
  localparam local_index_t RegBcastRecord = 5'h14;

  localparam logic [7:0] NodeVersion = 8'd1;
  localparam logic [15:0] BridgeTimeoutDefault = 16'h0400;
  localparam logic [15:0] InsertLimitDefault = 16'h0400;
  localparam int unsigned CounterW = 16;
  localparam int unsigned NumGroupsW = 5;

  // ===========================================================================
  // Decision rules
  // ===========================================================================

  typedef enum logic [3:0] {
    RuleNone      = 4'd0,
    RuleSync      = 4'd1,
    RuleWait      = 4'd2,
    RuleNoRecord  = 4'd3,
    RuleReplay    = 4'd4,
    RuleLocal     = 4'd5,
    RuleLocalCas  = 4'd6,
    RuleBusy      = 4'd7,
    RuleInstReset = 4'd8,
    RuleStalled   = 4'd9,
    RuleQueue     = 4'd10,
    RuleBadHost   = 4'd11,
    RuleSyncWait  = 4'd12
  } node_rule_e;

  // ===========================================================================
  // Records and queue
  // ===========================================================================

  typedef struct packed {
    node_code_e code;
    logic       side_effect;
    word_t      data;
  } cached_rsp_t;

  typedef struct packed {
    logic        valid;
    seq_t        seq;
    pkt_op_e     op;
    reg_addr_t   addr;
    logic        done;
    cached_rsp_t rsp;
  } host_record_t;

  typedef struct packed {
    logic valid;
    seq_t seq;
    logic applied;
  } bcast_record_t;

  typedef struct packed {
    logic  valid;
    logic  bcast;
    hdr_t  hdr;
    word_t word0;
    word_t word1;
  } queue_entry_t;

  // ===========================================================================
  // Commit and insertion
  // ===========================================================================

  typedef struct packed {
    hdr_t        hdr;
    word_t       word0;
    word_t       word1;
    node_rule_e  rule;
    rsp_status_t status;
    word_t       data;
    word_t       local_value;
    logic        local_writable;
    logic        cas_equal;
  } node_commit_t;

  typedef struct packed {
    hdr_t        hdr;
    rsp_status_t status;
    word_t       data;
  } insert_slot_t;

  typedef enum logic [1:0] {
    OutDirect = 2'd0,
    OutInsert = 2'd1,
    OutBuffer = 2'd2
  } out_sel_e;

  typedef enum logic [2:0] {
    BuildIdle     = 3'd0,
    BuildHeader   = 3'd1,
    BuildScramble = 3'd2,
    BuildCheck    = 3'd3,
    BuildReady    = 3'd4,
    BuildSend     = 3'd5
  } build_state_e;

endpackage
