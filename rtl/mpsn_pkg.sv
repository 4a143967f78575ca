// =============================================================================
// mpsn_pkg.sv : Marengo-PSN shared types and check functions
// =============================================================================

package mpsn_pkg;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned NumRings     = 4;
  localparam int unsigned NumNodes     = 64;
  localparam int unsigned NumTags      = 16;
  localparam int unsigned NumHosts     = 3;
  localparam int unsigned NumGroups    = 32;
  localparam int unsigned PktBytes     = 16;
  localparam int unsigned HdrBytes     = 5;
  localparam int unsigned PayloadBytes = 8;

  localparam int unsigned RingW    = 2;
  localparam int unsigned NodeW    = 6;
  localparam int unsigned TagW     = 4;
  localparam int unsigned HostW    = 2;
  localparam int unsigned SeqW     = 7;
  localparam int unsigned RegW     = 16;
  localparam int unsigned InstRegW = 15;
  localparam int unsigned DataW    = 32;
  localparam int unsigned TicketW  = 8;
  localparam int unsigned PhaseW   = 4;
  localparam int unsigned CountW   = 7;
  localparam int unsigned TickW    = 16;

  typedef logic [RingW-1:0]   ring_t;
  typedef logic [NodeW-1:0]   node_t;
  typedef logic [TagW-1:0]    tag_t;
  typedef logic [HostW-1:0]   host_t;
  typedef logic [SeqW-1:0]    seq_t;
  typedef logic [RegW-1:0]    reg_addr_t;
  typedef logic [DataW-1:0]   word_t;
  typedef logic [TicketW-1:0] ticket_t;
  typedef logic [PhaseW-1:0]  phase_t;
  typedef logic [7:0]         byte_t;

  // ===========================================================================
  // Fixed values
  // ===========================================================================

  localparam byte_t     HecCoset       = 8'h55;
  localparam byte_t     HecKindFix     = 8'h5F;
  localparam byte_t     KindFlipMask   = 8'hC0;
  localparam logic [15:0] Crc16Init    = 16'hFFFF;
  localparam logic [15:0] Crc16Poly    = 16'h1021;
  localparam logic [15:0] CrcFailMark  = 16'h5AC3;
  localparam int unsigned KeyTap       = 13;
  localparam byte_t     Crc8Poly       = 8'h07;
  localparam logic [3:0] AlphaDefault  = 4'd7;
  localparam logic [3:0] DeltaDefault  = 4'd6;
  localparam host_t     HostApb        = 2'd0;
  localparam host_t     HostTap        = 2'd1;
  localparam host_t     HostSeq        = 2'd2;

  // ===========================================================================
  // Packet fields
  // ===========================================================================

  typedef enum logic [1:0] {
    KindIdle      = 2'd0,
    KindRequest   = 2'd1,
    KindResponse  = 2'd2,
    KindBroadcast = 2'd3
  } kind_e;

  typedef enum logic [1:0] {
    PktRead  = 2'd0,
    PktWrite = 2'd1,
    PktCas   = 2'd2,
    PktSync  = 2'd3
  } pkt_op_e;

  // Bytes 0 to 4, most significant byte first on the wire
  typedef struct packed {
    kind_e     kind;
    node_t     node;
    tag_t      tag;
    host_t     host;
    pkt_op_e   op;
    logic      retry;
    seq_t      seq;
    reg_addr_t addr;
  } hdr_t;

  typedef enum logic [3:0] {
    NodeOk          = 4'h0,
    NodeCasMismatch = 4'h1,
    NodeBusy        = 4'h2,
    NodeStalled     = 4'h3,
    NodeBridgeTmo   = 4'h4,
    NodeInstReset   = 4'h5,
    NodeNoRecord    = 4'h6,
    NodeBadReg      = 4'h7
  } node_code_e;

  // Byte 6 of a response
  typedef struct packed {
    logic       final_rsp;
    node_code_e code;
    logic       side_effect;
    logic       replay;
    logic       reserved;
  } rsp_status_t;

  // Bytes 6 to 13 of a request
  typedef struct packed {
    word_t word0;
    word_t word1;
  } req_payload_t;

  // Bytes 6 to 13 of a response
  typedef struct packed {
    rsp_status_t status;
    byte_t       info;
    word_t       data;
    logic [15:0] reserved;
  } rsp_payload_t;

  typedef struct packed {
    hdr_t                     hdr;
    logic [8*PayloadBytes-1:0] payload;
  } pkt_t;

  // Sync op answer in the data word
  typedef struct packed {
    logic [22:0] reserved;
    logic        valid;
    logic        done;
    seq_t        seq;
  } sync_record_t;

  // Payload key byte and the key register after its eight steps
  typedef struct packed {
    byte_t       key;
    logic [15:0] state;
  } key_step_t;

  // ===========================================================================
  // Host requests and completions
  // ===========================================================================

  typedef enum logic [2:0] {
    OpRead      = 3'd0,
    OpWrite     = 3'd1,
    OpRmw       = 3'd2,
    OpPoll      = 3'd3,
    OpBroadcast = 3'd4,
    OpReserve   = 3'd5,
    OpRelease   = 3'd6,
    OpInvalid   = 3'd7
  } host_op_e;

  typedef enum logic [3:0] {
    CplOk          = 4'h0,
    CplConflict    = 4'h1,
    CplTimeout     = 4'h2,
    CplNotSent     = 4'h3,
    CplBusy        = 4'h4,
    CplBridgeTmo   = 4'h5,
    CplInstReset   = 4'h6,
    CplNoRecord    = 4'h7,
    CplBadReg      = 4'h8,
    CplReserved    = 4'h9,
    CplNodeFailed  = 4'hA,
    CplRingDown    = 4'hB,
    CplPollTimeout = 4'hC,
    CplPartial     = 4'hD,
    CplUnsupported = 4'hE,
    CplCoreReset   = 4'hF
  } cpl_code_e;

  typedef struct packed {
    host_op_e       op;
    ring_t          ring;
    node_t          node;
    reg_addr_t      addr;
    word_t          data;
    word_t          mask;
    logic [TickW-1:0] poll_interval;
    logic [TickW-1:0] poll_timeout;
    logic [CountW-1:0] ack_expected;
    host_t          host;
    ticket_t        ticket;
  } host_req_t;

  typedef struct packed {
    host_t     host;
    ring_t     ring;
    ticket_t   ticket;
    cpl_code_e code;
    logic      has_data;
    word_t     data;
  } host_cpl_t;

  // ===========================================================================
  // Delineation
  // ===========================================================================

  typedef enum logic [1:0] {
    DelinHunt    = 2'd0,
    DelinPresync = 2'd1,
    DelinSync    = 2'd2
  } delin_state_e;

  // ===========================================================================
  // Ring controller internals
  // ===========================================================================

  typedef enum logic [1:0] {
    TagFree       = 2'd0,
    TagWaiting    = 2'd1,
    TagQuarantine = 2'd2
  } tag_state_e;

  typedef struct packed {
    tag_state_e state;
    logic       bcast;
    node_t      node;
    host_t      host;
    pkt_op_e    op;
    seq_t       seq;
    reg_addr_t  addr;
  } tag_view_t;

  typedef enum logic [1:0] {
    RxFinal     = 2'd0,
    RxUnserved  = 2'd1,
    RxBroadcast = 2'd2,
    RxAck       = 2'd3
  } rx_kind_e;

  typedef struct packed {
    rx_kind_e    kind;
    hdr_t        hdr;
    rsp_status_t status;
    word_t       data;
  } rx_evt_t;

  typedef struct packed {
    logic hec_bad;
    logic crc_bad;
    logic stale;
    logic duplicate;
    logic unserved;
    logic retransmit;
    logic phase_timeout;
    logic sync_lost;
  } ring_events_t;

  localparam int unsigned TimeW = 24;

  typedef struct packed {
    logic [TimeW-1:0] attempt_time;
    logic [3:0]       retry_limit;
    logic [TimeW-1:0] quarantine_time;
    logic [3:0]       fail_limit;
    logic [3:0]       rmw_limit;
    logic [4:0]       idle_min;
    logic [7:0]       flush_len;
    logic [3:0]       alpha;
    logic [3:0]       delta;
    logic [TimeW-1:0] down_time;
    logic [CountW-1:0] node_count;
  } ring_cfg_t;

  typedef struct packed {
    delin_state_e      delin;
    logic              down;
    logic              resync;
    logic [4:0]        tags_in_use;
    logic [NumNodes-1:0] failed;
    logic [NumNodes-1:0] reserved;
    logic [NumNodes-1:0] bcast_map;
  } ring_status_t;

  // ===========================================================================
  // Node internals
  // ===========================================================================

  typedef struct packed {
    pkt_op_e                op;
    logic [InstRegW-1:0]    addr;
    word_t                  word0;
    word_t                  word1;
  } bridge_req_t;

  typedef struct packed {
    node_code_e code;
    logic       side_effect;
    word_t      data;
  } bridge_rsp_t;

  // ===========================================================================
  // Check functions
  // ===========================================================================

  // CRC-8, x^8+x^2+x+1, most significant bit first, no reflection
  function automatic byte_t crc8_byte(byte_t crc, byte_t data);
    byte_t c;
    c = crc ^ data;
    for (int i = 0; i < 8; i++) begin
      c = c[7] ? ((c << 1) ^ Crc8Poly) : (c << 1);
    end
    return c;
  endfunction

  function automatic byte_t hec_of(logic [8*HdrBytes-1:0] hdr_bytes);
    byte_t c;
    c = 8'h00;
    for (int i = HdrBytes - 1; i >= 0; i--) begin
      c = crc8_byte(c, hdr_bytes[8*i+:8]);
    end
    return c ^ HecCoset;
  endfunction

  // CRC-16, x^16+x^12+x^5+1, most significant bit first, no reflection
  function automatic logic [15:0] crc16_byte(logic [15:0] crc, byte_t data);
    logic [15:0] c;
    c = crc ^ {data, 8'h00};
    for (int i = 0; i < 8; i++) begin
      c = c[15] ? ((c << 1) ^ Crc16Poly) : (c << 1);
    end
    return c;
  endfunction

  // Header part of the CRC-16, which also seeds the payload key
  function automatic logic [15:0] crc16_hdr(hdr_t hdr);
    logic [8*HdrBytes-1:0] bytes;
    logic [15:0] c;
    bytes = hdr;
    c = Crc16Init;
    for (int i = HdrBytes - 1; i >= 0; i--) begin
      c = crc16_byte(c, bytes[8*i+:8]);
    end
    return c;
  endfunction

  // Payload key. The key register steps as the CRC-16 register does, with its
  // own bit KeyTap as data, so over a zero plain payload it holds the CRC-16
  // state of the bytes sent, which is never zero for a nonzero seed. A packet
  // cut by a constant tail then checks good for one seed in 65,536 only.
  function automatic logic [8*PayloadBytes-1:0] scramble_key(logic [15:0] seed);
    logic [15:0] state;
    logic [8*PayloadBytes-1:0] key;
    state = seed;
    for (int i = 8 * PayloadBytes - 1; i >= 0; i--) begin
      key[i] = state[KeyTap];
      state  = (state[15] ^ state[KeyTap]) ? ((state << 1) ^ Crc16Poly) : (state << 1);
    end
    return key;
  endfunction

  // One payload byte of the key, from the key register as it stands
  function automatic key_step_t scramble_step(logic [15:0] state);
    key_step_t step;
    step.state = state;
    for (int i = 7; i >= 0; i--) begin
      step.key[i] = step.state[KeyTap];
      step.state  = (step.state[15] ^ step.state[KeyTap]) ? ((step.state << 1) ^ Crc16Poly)
                                                          : (step.state << 1);
    end
    return step;
  endfunction

  function automatic logic [15:0] crc16_payload(logic [15:0] seed,
                                                logic [8*PayloadBytes-1:0] wire_payload);
    logic [15:0] c;
    c = seed;
    for (int i = PayloadBytes - 1; i >= 0; i--) begin
      c = crc16_byte(c, wire_payload[8*i+:8]);
    end
    return c;
  endfunction

endpackage
