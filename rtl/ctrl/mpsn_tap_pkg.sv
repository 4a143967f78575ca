// =============================================================================
// mpsn_tap_pkg.sv : TAP host port types
// =============================================================================

package mpsn_tap_pkg;

  import mpsn_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned IrW = 4;
  localparam int unsigned IdcodeW = 32;
  localparam int unsigned PacketW = 144;
  localparam int unsigned TapSlots = 8;
  localparam int unsigned SlotW = 3;

  typedef logic [IrW-1:0] ir_t;
  typedef logic [SlotW-1:0] slot_t;

  // ===========================================================================
  // Instructions and fixed values
  // ===========================================================================

  localparam ir_t IrIdcode = 4'b0001;
  localparam ir_t IrPacket = 4'b1000;
  localparam ir_t IrCaptureValue = 4'b0001;
  localparam logic [IdcodeW-1:0] IdcodeValue = 32'h1D50_0001;

  // ===========================================================================
  // TAP controller states, with the codes of IEEE 1149.1
  // ===========================================================================

  typedef enum logic [3:0] {
    TapExit2Dr    = 4'h0,
    TapExit1Dr    = 4'h1,
    TapShiftDr    = 4'h2,
    TapPauseDr    = 4'h3,
    TapSelectIr   = 4'h4,
    TapUpdateDr   = 4'h5,
    TapCaptureDr  = 4'h6,
    TapSelectDr   = 4'h7,
    TapExit2Ir    = 4'h8,
    TapExit1Ir    = 4'h9,
    TapShiftIr    = 4'hA,
    TapPauseIr    = 4'hB,
    TapRunIdle    = 4'hC,
    TapUpdateIr   = 4'hD,
    TapCaptureIr  = 4'hE,
    TapLogicReset = 4'hF
  } tap_state_e;

  typedef enum logic [1:0] {
    DrBypass = 2'd0,
    DrIdcode = 2'd1,
    DrPacket = 2'd2
  } dr_select_e;

  // ===========================================================================
  // PACKET data register
  // ===========================================================================

  // Bits 137 to 0 of an update, host_req_t without its host field. The
  // ticket bits are ignored, because the port assigns the ticket.
  typedef struct packed {
    host_op_e          op;
    ring_t             ring;
    node_t             node;
    reg_addr_t         addr;
    word_t             data;
    word_t             mask;
    logic [TickW-1:0]  poll_interval;
    logic [TickW-1:0]  poll_timeout;
    logic [CountW-1:0] ack_expected;
    ticket_t           ticket;
  } tap_req_t;

  typedef struct packed {
    logic       go;
    logic [4:0] reserved;
    tap_req_t   req;
  } tap_update_t;

  // Capture value, with host_cpl_t of the oldest completion in bits 48 to 0
  typedef struct packed {
    logic        cpl_valid;
    logic        core_reset;
    logic        refused;
    logic        pending;
    logic [90:0] reserved;
    host_cpl_t   cpl;
  } tap_status_t;

  // ===========================================================================
  // Crossings
  // ===========================================================================

  // TAP to core, one request and its completion entry
  typedef struct packed {
    logic     session;
    slot_t    slot;
    logic     gen;
    tap_req_t req;
  } tap_xfer_t;

  // One completion as held in the core
  typedef struct packed {
    slot_t     slot;
    cpl_code_e code;
    logic      has_data;
    word_t     data;
  } tap_result_t;

  // Core to TAP, the answer to a completion fetch
  typedef struct packed {
    logic        valid;
    logic        gen;
    tap_result_t result;
  } tap_fetch_t;

  // ===========================================================================
  // Completion entries
  // ===========================================================================

  typedef enum logic [1:0] {
    StoreFree = 2'd0,
    StoreSend = 2'd1,
    StoreWait = 2'd2,
    StoreDone = 2'd3
  } store_state_e;

  typedef enum logic [1:0] {
    EntryFree = 2'd0,
    EntryBusy = 2'd1,
    EntryDone = 2'd2
  } entry_state_e;

endpackage
