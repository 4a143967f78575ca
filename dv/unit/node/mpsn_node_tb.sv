// =============================================================================
// mpsn_node_tb.sv : self-checking testbench of one ring node
// =============================================================================

module mpsn_node_tb;

  timeunit 1ps; timeprecision 1ps;

  import mpsn_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int    CorePeriod   = 2222;
  localparam int    InstPeriod   = 8888;
  localparam node_t NodeId       = 6'd9;
  localparam int    Latency      = 2;
  localparam int    SeenWindow   = 40;
  localparam int    ResetWindow  = 64;
  localparam int    StallWindow  = 40;
  localparam int    AnswerWait   = 3000;
  localparam int    ClearOnRead  = 'h0100;
  localparam int    ResetSyncCycles = 3;

  typedef logic [127:0] pkt_bytes_t;
  typedef logic [63:0]  plain_t;

  // Answer rules, numbered as in the specification, with 0 for host 3
  localparam int RuleHost3 = 0;
  localparam int RuleSync  = 1;
  localparam int RuleQueued = 2;
  localparam int RuleNoRec = 3;
  localparam int RuleCache = 4;
  localparam int RuleLocal = 5;
  localparam int RuleBusy  = 6;
  localparam int RuleReset = 7;
  localparam int RuleStall = 8;
  localparam int RuleQueue = 9;
  localparam int RuleAny   = 10;
  localparam int RuleSyncWait = 11;

  // Effects of an alternative, applied when the scoreboard matches it
  localparam int EffNone   = 0;
  localparam int EffCancel = 1;
  localparam int EffRefuse = 2;
  localparam int EffSync   = 3;

  // ===========================================================================
  // Clocks, resets and the node
  // ===========================================================================

  logic                clk;
  logic                rst_n;
  logic                inst_clk;
  logic                inst_run;
  logic                inst_rst_n;
  byte_t               ring_in;
  byte_t               ring_out;
  logic                inst_req;
  logic                inst_write;
  logic [InstRegW-1:0] inst_addr;
  word_t               inst_wdata;
  logic                inst_ack;
  word_t               inst_rdata;
  logic                inst_side_effect;

  initial begin
    clk = 1'b0;
    forever #(CorePeriod / 2) clk = !clk;
  end

  // The instrument clock holds its level while stopped. A test may change
  // its half period.
  int inst_half = InstPeriod / 2;

  initial begin
    inst_clk = 1'b0;
    inst_run = 1'b1;
    #1300;
    forever begin
      #(inst_half);
      if (inst_run) begin
        inst_clk = !inst_clk;
      end
    end
  end

  mpsn_node dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .node_id_i         (NodeId),
      .ring_data_i       (ring_in),
      .ring_data_o       (ring_out),
      .inst_clk_i        (inst_clk),
      .inst_rst_ni       (inst_rst_n),
      .inst_req_o        (inst_req),
      .inst_write_o      (inst_write),
      .inst_addr_o       (inst_addr),
      .inst_wdata_o      (inst_wdata),
      .inst_ack_i        (inst_ack),
      .inst_rdata_i      (inst_rdata),
      .inst_side_effect_i(inst_side_effect)
  );

  // ===========================================================================
  // Checks
  // ===========================================================================

  int    failures;
  int    notes;
  int    cycle;
  int    watchdog;
  string test_name;

  task automatic check(bit condition, string what);
    if (!condition) begin
      failures++;
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog) begin
      $display("ERROR: watchdog after %0d cycles in test %s", cycle, test_name);
      $display("TEST FAILED");
      $fatal(1, "watchdog");
    end
  end

  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  // ===========================================================================
  // Packet arithmetic, written apart from the package functions
  // ===========================================================================

  function automatic byte_t crc8_step(byte_t crc, byte_t data);
    logic feedback;
    for (int i = 7; i >= 0; i--) begin
      feedback = crc[7] ^ data[i];
      crc      = {crc[6:0], 1'b0};
      if (feedback) begin
        crc = crc ^ 8'h07;
      end
    end
    return crc;
  endfunction

  function automatic logic [15:0] crc16_step(logic [15:0] crc, byte_t data);
    logic feedback;
    for (int i = 7; i >= 0; i--) begin
      feedback = crc[15] ^ data[i];
      crc      = {crc[14:0], 1'b0};
      if (feedback) begin
        crc = crc ^ 16'h1021;
      end
    end
    return crc;
  endfunction

  function automatic byte_t hec_calc(logic [39:0] header);
    byte_t crc;
    crc = 8'h00;
    for (int i = 0; i < 5; i++) begin
      crc = crc8_step(crc, header[39-8*i-:8]);
    end
    return crc ^ 8'h55;
  endfunction

  function automatic logic [15:0] seed_of(logic [39:0] header);
    logic [15:0] crc;
    crc = 16'hFFFF;
    for (int i = 0; i < 5; i++) begin
      crc = crc16_step(crc, header[39-8*i-:8]);
    end
    return crc;
  endfunction

  function automatic logic [15:0] crc_over(logic [15:0] crc, plain_t wire_bytes);
    for (int i = 0; i < 8; i++) begin
      crc = crc16_step(crc, wire_bytes[63-8*i-:8]);
    end
    return crc;
  endfunction

  function automatic plain_t key_of(logic [15:0] seed);
    logic [15:0] state;
    logic        feedback;
    plain_t      key;
    state = seed;
    for (int i = 63; i >= 0; i--) begin
      key[i]   = state[13];
      feedback = state[15] ^ state[13];
      state    = {state[14:0], 1'b0};
      if (feedback) begin
        state = state ^ 16'h1021;
      end
    end
    return key;
  endfunction

  function automatic pkt_bytes_t build(hdr_t header, plain_t plain);
    logic [39:0] bytes;
    logic [15:0] seed;
    plain_t      wire_bytes;
    bytes      = header;
    seed       = seed_of(bytes);
    wire_bytes = plain ^ key_of(seed);
    return {bytes, hec_calc(bytes), wire_bytes, crc_over(seed, wire_bytes)};
  endfunction

  function automatic byte_t byte_of(pkt_bytes_t packet, int index);
    return packet[127-8*index-:8];
  endfunction

  function automatic pkt_bytes_t flip_byte(pkt_bytes_t packet, int index, byte_t mask);
    packet[127-8*index-:8] = packet[127-8*index-:8] ^ mask;
    return packet;
  endfunction

  function automatic bit hec_good(pkt_bytes_t packet);
    return hec_calc(packet[127:88]) == packet[87:80];
  endfunction

  function automatic bit crc_good(pkt_bytes_t packet);
    return crc_over(seed_of(packet[127:88]), packet[79:16]) == packet[15:0];
  endfunction

  function automatic plain_t plain_of(pkt_bytes_t packet);
    return packet[79:16] ^ key_of(seed_of(packet[127:88]));
  endfunction

  function automatic hdr_t hdr_of(pkt_bytes_t packet);
    return hdr_t'(packet[127:88]);
  endfunction

  function automatic plain_t rsp(bit final_rsp, logic [3:0] code, bit effect, bit replay,
                                 word_t data);
    return {final_rsp, code, effect, replay, 1'b0, 8'h00, data, 16'h0000};
  endfunction

  localparam logic [15:0] FailMark = 16'h5AC3;

  // In-place conversion of a received request, payload rewritten under the
  // response key and fresh check bytes, marked unless verified
  function automatic pkt_bytes_t convert(pkt_bytes_t received, plain_t plain, bit verified);
    pkt_bytes_t  out;
    logic [15:0] seed;
    out          = received;
    out[127:126] = out[127:126] ^ 2'b11;
    out[87:80]   = out[87:80] ^ 8'h5F;
    seed         = seed_of(out[127:88]);
    out[79:16]   = plain ^ key_of(seed);
    out[15:0]    = crc_over(seed, out[79:16]) ^ (verified ? 16'h0000 : FailMark);
    return out;
  endfunction

  // In-place conversion with a bad HEC: payload as received, marked
  function automatic pkt_bytes_t convert_header(pkt_bytes_t received);
    pkt_bytes_t out;
    out          = received;
    out[127:126] = out[127:126] ^ 2'b11;
    out[87:80]   = out[87:80] ^ 8'h5F;
    out[15:0]    = crc_over(seed_of(out[127:88]), out[79:16]) ^ FailMark;
    return out;
  endfunction

  function automatic hdr_t make_hdr(kind_e kind, node_t node, tag_t tag, host_t host,
                                    pkt_op_e op, logic retry, seq_t seq, reg_addr_t addr);
    hdr_t header;
    header.kind  = kind;
    header.node  = node;
    header.tag   = tag;
    header.host  = host;
    header.op    = op;
    header.retry = retry;
    header.seq   = seq;
    header.addr  = addr;
    return header;
  endfunction

  function automatic hdr_t as_response(hdr_t header);
    header.kind = KindResponse;
    return header;
  endfunction

  localparam pkt_bytes_t IdlePkt = 128'h0000000000555444D71314C971200068;

  task automatic check_vectors();
    hdr_t v2;
    hdr_t v5;
    hdr_t v6;
    hdr_t v7;
    v2 = make_hdr(KindRequest, 6'd5, 4'd3, 2'd0, PktWrite, 1'b0, 7'd5, 16'h0010);
    v5 = make_hdr(KindResponse, 6'd63, 4'd15, 2'd1, PktRead, 1'b1, 7'd127, 16'h8000);
    v6 = make_hdr(KindBroadcast, 6'd2, 4'd7, 2'd2, PktWrite, 1'b0, 7'd9, 16'h0123);
    v7 = make_hdr(KindRequest, 6'd9, 4'd0, 2'd0, PktCas, 1'b0, 7'd33, 16'h0042);
    check(build('0, '0) == IdlePkt, "vector V1");
    check(build(v2, {32'h12345678, 32'h0}) == 128'h45310500107F38CAA47AEE521100F5C7, "vector V2");
    check(convert(build(v2, {32'h12345678, 32'h0}), rsp(1'b0, 4'h0, 1'b0, 1'b0, '0), 1'b1) ==
          128'h853105001020D426CCF15AB46267C53E, "vector V3");
    check(build(as_response(v2), rsp(1'b1, 4'h0, 1'b0, 1'b0, '0)) ==
          128'h8531050010205426CCF15AB4626738BF, "vector V4");
    check(build(v5, rsp(1'b1, 4'h0, 1'b0, 1'b0, 32'hCAFEF00D)) ==
          128'hBFF4FF800062C8C31355D4924D3259EF, "vector V5");
    check(build(v6, {32'h0000ABCD, 32'h0}) == 128'hC2790901239C82A006032D9AF77C1E8B, "vector V6");
    check(build(v7, {32'h10, 32'h11}) == 128'h49022100422B456686BE60D23C12E529, "vector V7");
    check(convert_header(flip_byte(build(v2, {32'h12345678, 32'h0}), 3, 8'h10)) ==
          128'h85310510102038CAA47AEE521100D4E2, "vector V8");
  endtask

  // ===========================================================================
  // Instrument model
  // ===========================================================================

  typedef struct {
    int    addr;
    word_t data;
    int    cycle;
  } write_log_t;

  word_t      inst_regs    [int];
  write_log_t write_log    [$];
  int         ack_min;
  int         ack_max;
  int         inst_wait;
  int         inst_edge;
  int         last_done_edge;
  bit         held_valid;
  bit         held_write;
  int         held_addr;
  word_t      held_wdata;
  int         inst_accesses;
  time        ack_time;

  function automatic word_t inst_value(int addr);
    return inst_regs.exists(addr) ? inst_regs[addr] : 32'h0;
  endfunction

  function automatic int writes_of(int addr, word_t data);
    int count;
    count = 0;
    foreach (write_log[i]) begin
      if ((write_log[i].addr == addr) && (write_log[i].data == data)) begin
        count++;
      end
    end
    return count;
  endfunction

  always @(posedge inst_clk or negedge inst_rst_n) begin
    if (!inst_rst_n) begin
      inst_ack         <= 1'b0;
      inst_rdata       <= '0;
      inst_side_effect <= 1'b0;
      if (held_valid) begin
        model_inst_cancel();
      end
      held_valid = 1'b0;
    end else begin
      inst_edge++;
      if (inst_req && inst_ack) begin
        check((inst_write == held_write) && (int'(inst_addr) == held_addr),
              "instrument request changed in its acknowledge cycle");
        inst_accesses++;
        ack_time = $time;
        if (held_write) begin
          inst_regs[held_addr] = held_wdata;
          write_log.push_back('{held_addr, held_wdata, cycle});
          model_inst_done(1'b1, held_addr, held_wdata, 1'b0);
        end else begin
          model_inst_done(1'b0, held_addr, inst_rdata, inst_side_effect);
          if (held_addr == ClearOnRead) begin
            inst_regs[held_addr] = '0;
          end
        end
        inst_ack         <= 1'b0;
        inst_side_effect <= 1'b0;
        held_valid     = 1'b0;
        last_done_edge = inst_edge;
      end else if (inst_req) begin
        if (!held_valid) begin
          held_valid = 1'b1;
          held_write = inst_write;
          held_addr  = int'(inst_addr);
          held_wdata = inst_wdata;
          inst_wait  = $urandom_range(ack_max, ack_min);
          model_inst_raise(inst_write, int'(inst_addr), inst_wdata,
                           inst_edge == last_done_edge + 1);
        end else begin
          check((inst_write == held_write) && (int'(inst_addr) == held_addr) &&
                (!held_write || (inst_wdata == held_wdata)),
                "instrument request not held stable until acknowledged");
        end
        if (inst_wait == 0) begin
          inst_ack         <= 1'b1;
          inst_rdata       <= held_write ? $urandom() : inst_value(held_addr);
          inst_side_effect <= !held_write && (held_addr == ClearOnRead);
        end else begin
          inst_wait--;
        end
      end else begin
        check(!held_valid, "instrument request withdrawn prior its acknowledge");
        held_valid = 1'b0;
      end
    end
  end

  // No request while the instrument side is in reset. The check waits eight
  // core cycles, so at least one instrument edge has passed even where a
  // random start left the synchronized reset low with no edge to act on.
  logic [7:0] inst_rst_history = '1;
  always @(negedge clk) begin
    inst_rst_history <= {inst_rst_history[6:0], inst_rst_n};
    if ((inst_rst_history == '0) && !inst_rst_n) begin
      check(!inst_req, "inst_req_o high during instrument reset");
    end
  end

  // ===========================================================================
  // Node model state
  // ===========================================================================

  typedef struct packed {
    logic       valid;
    seq_t       seq;
    logic [1:0] op;
    reg_addr_t  addr;
    logic       done;
    logic [3:0] code;
    logic       effect;
    word_t      data;
    logic       busy;
    seq_t       busy_seq;
    logic       occupied;
  } host_view_t;

  typedef struct {
    bit         valid;
    bit         maybe;
    bit         bcast;
    hdr_t       rsp_hdr;
    pkt_op_e    op;
    reg_addr_t  addr;
    word_t      word0;
    word_t      word1;
    seq_t       seq;
    int         queued;
    int         handover;
    bit         raised;
    bit         acked;
    bit         cas_read;
    word_t      cas_old;
    bit         reset_hit;
    bit         stop_hit;
  } entry_t;

  typedef struct packed {
    logic valid;
    seq_t seq;
    logic applied;
  } bcast_rec_t;

  host_view_t m_host       [NumHosts];
  host_view_t m_host_before[NumHosts];
  int         m_done_time  [NumHosts];
  bit         m_uncertain  [NumHosts];
  bcast_rec_t m_bcast      [NumHosts];
  entry_t     m_entry      [NumHosts];
  int         m_order      [$];
  int         m_stall_end;

  word_t       m_group;
  logic [3:0]  m_alpha;
  logic [3:0]  m_delta;
  logic [15:0] m_bridge_timeout;
  logic [15:0] m_insert_limit;
  int          m_hec_errors;
  int          m_crc_errors;
  int          m_insert_drops;

  // Instrument reset and clock stop timelines, in core cycles
  int inst_reset_edges[$];
  int inst_stop_edges [$];

  // Expected insertions, one a host, and replaced or dropped ones that may
  // still appear up to their output cycle
  typedef struct {
    pkt_bytes_t packet;
    int         latest;
  } optional_t;

  localparam int NoLimit = 32'h7FFF_FFFF;

  pkt_bytes_t exp_insert      [NumHosts];
  bit         exp_insert_valid[NumHosts];
  int         exp_insert_time [NumHosts];
  optional_t  optional_inserts[$];

  int uncertain_count;
  bit orphan_access;

  function automatic int alpha_value();
    return (m_alpha == 0) ? 1 : int'(m_alpha);
  endfunction

  function automatic int delta_value();
    return (m_delta == 0) ? 1 : int'(m_delta);
  endfunction

  task automatic model_reset();
    for (int h = 0; h < NumHosts; h++) begin
      m_host[h]           = '0;
      m_host_before[h]    = '0;
      m_done_time[h]      = -100000;
      m_uncertain[h]      = 1'b0;
      m_bcast[h]          = '0;
      m_entry[h].valid    = 1'b0;
      exp_insert_valid[h] = 1'b0;
    end
    m_order.delete();
    optional_inserts.delete();
    m_stall_end      = -100000;
    m_group          = '0;
    m_alpha          = 4'd7;
    m_delta          = 4'd6;
    m_bridge_timeout = 16'h0400;
    m_insert_limit   = 16'h0400;
    m_hec_errors     = 0;
    m_crc_errors     = 0;
    m_insert_drops   = 0;
  endtask

  // Level of a timeline at time t: 0, 1, or 2 where an edge is near
  function automatic int timeline_level(ref int edges[$], input int t, input int window,
                                        input int idle_level);
    int level;
    level = idle_level;
    foreach (edges[i]) begin
      if ((edges[i] > t - window) && (edges[i] < t + 4)) begin
        return 2;
      end
      if (edges[i] <= t) begin
        level = 1 - level;
      end
    end
    return level;
  endfunction

  function automatic int inst_reset_at(int t);
    return timeline_level(inst_reset_edges, t, ResetWindow, 1);
  endfunction

  // The node reports the instrument domain in reset while it is reset or its
  // clock is stopped, each seen within ResetWindow cycles
  function automatic int inst_down_at(int t);
    int reset;
    int stop;
    reset = inst_reset_at(t);
    stop  = timeline_level(inst_stop_edges, t, ResetWindow, 0);
    if ((reset == 1) || (stop == 1)) begin
      return 1;
    end
    if ((reset == 2) || (stop == 2)) begin
      return 2;
    end
    return 0;
  endfunction

  function automatic bit clock_stopped_between(int from, int upto);
    int level;
    level = 0;
    foreach (inst_stop_edges[i]) begin
      if (inst_stop_edges[i] <= from) begin
        level = 1 - level;
      end else if (inst_stop_edges[i] <= upto) begin
        return 1'b1;
      end
    end
    return level == 1;
  endfunction

  function automatic int bridge_timeout_cycles();
    return (m_bridge_timeout == 0) ? 1 : int'(m_bridge_timeout);
  endfunction

  // Stalled view at time t: 0, 1, or 2 when the model cannot tell
  function automatic int stalled_at(int t);
    int head;
    int expiry;
    if ((t >= m_stall_end) && (t < m_stall_end + StallWindow)) begin
      return 2;
    end
    if (m_order.size() == 0) begin
      return 0;
    end
    head = m_order[0];
    if (m_entry[head].maybe) begin
      return 0;
    end
    expiry = m_entry[head].handover + bridge_timeout_cycles();
    if (t < expiry - StallWindow) begin
      return 0;
    end
    if (t < expiry + StallWindow) begin
      return 2;
    end
    // An abort may have been confirmed since the clock restarted
    if (!m_entry[head].raised && clock_stopped_between(expiry, t) &&
        !clock_stopped_between(t, t)) begin
      return 2;
    end
    return 1;
  endfunction

  // ===========================================================================
  // Node-local registers
  // ===========================================================================

  // Returns 0 missing, 1 read-only, 2 writable, 3 left open by the specification
  function automatic int local_kind(reg_addr_t addr);
    case (addr)
      16'h8000, 16'h8005, 16'h8006, 16'h8007, 16'h8008: return 1;
      16'h8010, 16'h8011, 16'h8012, 16'h8014, 16'h8015, 16'h8016: return 1;
      16'h8001, 16'h8002, 16'h8003, 16'h8004: return 2;
      16'h8013, 16'h8017: return 3;
      default: return 0;
    endcase
  endfunction

  // Read value, with known clear where the model cannot predict it
  function automatic word_t local_value(reg_addr_t addr, int t, output bit known);
    known = 1'b1;
    case (addr)
      16'h8000: return {16'h0, 8'd1, 2'b00, NodeId};
      16'h8001: return m_group;
      16'h8002: return {20'h0, m_delta, 4'h0, m_alpha};
      16'h8003: return {16'h0, m_bridge_timeout};
      16'h8004: return {16'h0, m_insert_limit};
      16'h8005: return (m_hec_errors > 16'hFFFF) ? 32'hFFFF : 32'(m_hec_errors);
      16'h8006: return (m_crc_errors > 16'hFFFF) ? 32'hFFFF : 32'(m_crc_errors);
      16'h8007: begin
        known = 1'b0;
        return 32'(m_insert_drops);
      end
      16'h8008: begin
        logic [2:0] busy;
        int         stall;
        int         reset;
        for (int h = 0; h < NumHosts; h++) begin
          busy[h] = m_host[h].busy;
          if (m_entry[h].maybe || (m_done_time[h] > t - SeenWindow)) begin
            known = 1'b0;
          end
        end
        stall = stalled_at(t);
        reset = inst_down_at(t);
        if ((stall == 2) || (reset == 2)) begin
          known = 1'b0;
        end
        return {21'h0, busy, 2'b00, reset == 1, stall == 1, 2'b00, 2'(DelinSync)};
      end
      16'h8010, 16'h8011, 16'h8012: begin
        host_view_t v;
        v = m_host[addr[1:0]];
        if (m_uncertain[addr[1:0]] || (m_done_time[addr[1:0]] > t - SeenWindow)) begin
          known = 1'b0;
        end
        return {23'h0, v.valid, v.done, v.seq};
      end
      16'h8014, 16'h8015, 16'h8016: begin
        bcast_rec_t b;
        b = m_bcast[addr[1:0]-2'd0];
        return {23'h0, b.valid, b.applied, b.seq};
      end
      default: begin
        known = 1'b0;
        return '0;
      end
    endcase
  endfunction

  task automatic local_write(reg_addr_t addr, word_t data);
    case (addr)
      16'h8001: m_group = data;
      16'h8002: begin
        m_alpha = data[3:0];
        m_delta = data[11:8];
      end
      16'h8003: m_bridge_timeout = data[15:0];
      16'h8004: m_insert_limit = data[15:0];
      default: ;
    endcase
  endtask

  // ===========================================================================
  // Decision rules
  // ===========================================================================

  typedef struct packed {
    logic [3:0] rule;
    plain_t     plain;
    plain_t     mask;
  } decision_t;

  localparam plain_t FullMask = '1;
  localparam plain_t DataOpen = {16'hFFFF, 32'h0, 16'hFFFF};

  function automatic decision_t decide_view(host_view_t v, hdr_t header, int reset, int stall,
                                            int t);
    decision_t d;
    bit        known;
    word_t     value;
    d.mask = FullMask;
    if (header.host == 2'd3) begin
      d.rule  = RuleHost3;
      d.plain = rsp(1'b1, NodeBusy, 1'b0, 1'b0, '0);
    end else if ((header.op == PktSync) && v.occupied) begin
      d.rule  = RuleSyncWait;
      d.plain = rsp(1'b0, NodeOk, 1'b0, 1'b0, '0);
    end else if (header.op == PktSync) begin
      d.rule  = RuleSync;
      d.plain = v.valid ? rsp(1'b1, NodeOk, 1'b0, 1'b0, {23'h0, 1'b1, v.done, v.seq}) :
          rsp(1'b1, NodeOk, 1'b0, 1'b0, {23'h0, 1'b1, 1'b0, header.seq});
    end else if (v.busy && (v.busy_seq == header.seq)) begin
      d.rule  = RuleQueued;
      d.plain = rsp(1'b0, NodeOk, 1'b0, 1'b0, '0);
    end else if (header.retry && !v.valid) begin
      d.rule  = RuleNoRec;
      d.plain = rsp(1'b1, NodeNoRecord, 1'b0, 1'b0, '0);
    end else if (header.retry && (v.seq == header.seq) && (v.op == header.op) &&
                 (v.addr == header.addr) && v.done) begin
      d.rule  = RuleCache;
      d.plain = rsp(1'b1, v.code, v.effect, 1'b1, v.data);
    end else if (header.addr[15]) begin
      d.rule = RuleLocal;
      case (local_kind(header.addr))
        0: d.plain = rsp(1'b1, NodeBadReg, 1'b0, 1'b0, '0);
        1: begin
          if (header.op == PktRead) begin
            value   = local_value(header.addr, t, known);
            d.plain = rsp(1'b1, NodeOk, 1'b0, 1'b0, value);
            if (!known) begin
              d.mask = DataOpen;
            end
          end else if (header.op == PktWrite) begin
            d.plain = rsp(1'b1, NodeBadReg, 1'b0, 1'b0, '0);
          end else begin
            d.rule  = RuleAny;
            d.plain = '0;
            d.mask  = '0;
          end
        end
        2: begin
          if (header.op == PktRead) begin
            d.plain = rsp(1'b1, NodeOk, 1'b0, 1'b0, local_value(header.addr, t, known));
          end else if (header.op == PktWrite) begin
            d.plain = rsp(1'b1, NodeOk, 1'b0, 1'b0, '0);
          end else begin
            d.plain = rsp(1'b0, NodeOk, 1'b0, 1'b0, '0);
          end
        end
        default: begin
          d.rule  = RuleAny;
          d.plain = '0;
          d.mask  = '0;
        end
      endcase
    end else if (v.occupied) begin
      d.rule  = RuleBusy;
      d.plain = rsp(1'b1, NodeBusy, 1'b0, 1'b0, '0);
    end else if (reset == 1) begin
      d.rule  = RuleReset;
      d.plain = rsp(1'b1, NodeInstReset, 1'b0, 1'b0, '0);
    end else if (stall == 1) begin
      d.rule  = RuleStall;
      d.plain = rsp(1'b1, NodeStalled, 1'b0, 1'b0, '0);
    end else begin
      d.rule  = RuleQueue;
      d.plain = rsp(1'b0, NodeOk, 1'b0, 1'b0, '0);
    end
    return d;
  endfunction

  function automatic host_view_t view_of(int h, int t, output bit ambiguous,
                                         output host_view_t prior);
    ambiguous = 1'b0;
    prior    = m_host_before[h];
    if (m_done_time[h] > t) begin
      return m_host_before[h];
    end
    if (m_done_time[h] > t - SeenWindow) begin
      ambiguous = 1'b1;
    end
    return m_host[h];
  endfunction

  task automatic set_record(int h, hdr_t header, bit done);
    m_host[h].valid = 1'b1;
    m_host[h].seq   = header.seq;
    m_host[h].op    = header.op;
    m_host[h].addr  = header.addr;
    m_host[h].done  = done;
  endtask

  // A refusal in place is cached as the done answer of its request
  task automatic refuse(int h, hdr_t header, logic [3:0] code);
    set_record(h, header, 1'b1);
    cache_response(h, code, 1'b0, '0);
  endtask

  task automatic cache_response(int h, logic [3:0] code, bit effect, word_t data);
    m_host[h].done   = 1'b1;
    m_host[h].code   = code;
    m_host[h].effect = effect;
    m_host[h].data   = data;
  endtask

  task automatic set_insert(int h, pkt_bytes_t packet, int t);
    if (exp_insert_valid[h]) begin
      optional_inserts.push_back('{exp_insert[h], NoLimit});
    end
    exp_insert[h]       = packet;
    exp_insert_valid[h] = 1'b1;
    exp_insert_time[h]  = t;
  endtask

  task automatic enqueue(int h, hdr_t rsp_hdr, bit bcast, pkt_op_e op, reg_addr_t addr,
                         word_t word0, word_t word1, seq_t seq, bit maybe, int t);
    entry_t e;
    e           = m_entry[h];
    e.raised    = 1'b0;
    e.acked     = 1'b0;
    e.cas_read  = 1'b0;
    e.cas_old   = '0;
    e.valid     = 1'b1;
    e.maybe     = maybe;
    e.bcast     = bcast;
    e.rsp_hdr   = rsp_hdr;
    e.op        = op;
    e.addr      = addr;
    e.word0     = word0;
    e.word1     = word1;
    e.seq       = seq;
    e.queued    = t;
    e.handover  = t;
    e.reset_hit = (inst_reset_at(t) != 0);
    e.stop_hit  = clock_stopped_between(t, t);
    if (m_order.size() != 0) begin
      e.handover = 1 << 30;
    end
    m_entry[h] = e;
    m_order.push_back(h);
    m_host[h].occupied = 1'b1;
    if (!bcast) begin
      m_host[h].busy     = 1'b1;
      m_host[h].busy_seq = seq;
    end
  endtask

  // Removes an entry from the service order, the next one handed over at t
  task automatic unqueue(int h, int t);
    int position;
    m_entry[h].valid   = 1'b0;
    m_host[h].occupied = 1'b0;
    position           = -1;
    foreach (m_order[i]) begin
      if (m_order[i] == h) begin
        position = i;
      end
    end
    if (position >= 0) begin
      m_order.delete(position);
    end
    if ((position == 0) && (m_order.size() != 0)) begin
      m_entry[m_order[0]].handover = t;
    end
  endtask

  // A sync op answered FINAL drops the host's response still waiting for
  // insertion. One inserted at the sync op's own boundary is already out.
  task automatic sync_effects(int h, hdr_t header, int c0);
    if (!m_host[h].valid) begin
      set_record(h, header, 1'b0);
    end
    m_bcast[h] = '{valid: 1'b1, seq: header.addr[6:0], applied: 1'b0};
    if (exp_insert_valid[h]) begin
      optional_inserts.push_back('{exp_insert[h], c0 + Latency});
      exp_insert_valid[h] = 1'b0;
    end
    foreach (optional_inserts[i]) begin
      if ((int'(hdr_of(optional_inserts[i].packet).host) == h) &&
          (optional_inserts[i].latest > c0 + Latency)) begin
        optional_inserts[i].latest = c0 + Latency;
      end
    end
  endtask

  // Completion of the entry of host h with its final answer
  task automatic complete(int h, logic [3:0] code, bit effect, word_t data, int t,
                          bit expect_insert);
    entry_t e;
    e                = m_entry[h];
    m_host_before[h] = m_host[h];
    m_done_time[h]   = t;
    unqueue(h, t);
    if (t > e.handover + bridge_timeout_cycles() - StallWindow) begin
      m_stall_end = t;
    end
    if (e.bcast) begin
      if ((code == NodeOk) && m_bcast[h].valid && (m_bcast[h].seq == e.seq)) begin
        m_bcast[h].applied = 1'b1;
      end
      if (expect_insert) begin
        set_insert(h, build(e.rsp_hdr, rsp(1'b1, code, 1'b0, 1'b0, '0)), t);
      end
    end else begin
      m_host[h].busy = 1'b0;
      if (m_host[h].valid && (m_host[h].seq == e.seq)) begin
        cache_response(h, code, effect, (e.op == PktWrite) ? 32'h0 : data);
      end
      if (expect_insert) begin
        set_insert(h, build(e.rsp_hdr, rsp(1'b1, code, effect, 1'b0,
                                           (e.op == PktWrite) ? 32'h0 : data)), t);
      end
    end
  endtask

  // ===========================================================================
  // Instrument events
  // ===========================================================================

  int inst_raise_host;

  function automatic bit access_matches(entry_t e, bit write, int addr, word_t wdata);
    if (addr != int'(e.addr[InstRegW-1:0])) begin
      return 1'b0;
    end
    case (e.op)
      PktRead: return !write;
      PktWrite: return write && (wdata == e.word0);
      PktCas: return e.cas_read ? (write && (wdata == e.word1)) : !write;
      default: return 1'b0;
    endcase
  endfunction

  task automatic model_inst_raise(bit write, int addr, word_t wdata, bit back_to_back);
    int head;
    inst_raise_host = -1;
    if (orphan_access) begin
      return;
    end
    if (m_order.size() == 0) begin
      check(1'b0, $sformatf("instrument access %s %04h data %08h with nothing queued",
                            write ? "write" : "read", addr, wdata));
      return;
    end
    head = m_order[0];
    if (m_entry[head].cas_read) begin
      check(back_to_back, "compare-and-write: write not in the cycle after its read");
    end
    if (!access_matches(m_entry[head], write, addr, wdata)) begin
      check(1'b0, $sformatf(
            "instrument access %s %04h data %08h, expected the entry of host %0d (op %0d addr %04h)",
            write ? "write" : "read", addr, wdata, head, m_entry[head].op, m_entry[head].addr));
      return;
    end
    m_entry[head].maybe  = 1'b0;
    m_entry[head].raised = 1'b1;
    if (m_entry[head].handover > cycle) begin
      m_entry[head].handover = cycle;
    end
    inst_raise_host = head;
  endtask

  task automatic model_inst_done(bit write, int addr, word_t data, bit effect);
    int h;
    h = inst_raise_host;
    inst_raise_host = -1;
    if (orphan_access) begin
      orphan_access = 1'b0;
      return;
    end
    if (h < 0) begin
      return;
    end
    if (m_entry[h].op == PktCas && !m_entry[h].cas_read) begin
      if (data == m_entry[h].word0) begin
        m_entry[h].cas_read = 1'b1;
        m_entry[h].cas_old  = data;
        return;
      end
      m_entry[h].acked = 1'b1;
      complete(h, NodeCasMismatch, 1'b0, data, cycle, 1'b1);
      return;
    end
    m_entry[h].acked = 1'b1;
    if (m_entry[h].op == PktCas) begin
      complete(h, NodeOk, 1'b0, m_entry[h].cas_old, cycle, 1'b1);
    end else if (write) begin
      complete(h, NodeOk, 1'b0, 32'h0, cycle, 1'b1);
    end else begin
      complete(h, NodeOk, effect, data, cycle, 1'b1);
    end
  endtask

  task automatic model_inst_cancel();
    inst_raise_host = -1;
    orphan_access   = 1'b0;
  endtask

  // ===========================================================================
  // Delineation model, one instance on the input and one on the output
  // ===========================================================================

  byte_t dl_window   [2][6];
  int    dl_count    [2][16];
  bit    dl_last     [2][16];
  int    dl_state    [2];
  int    dl_lock     [2];
  int    dl_bad      [2];
  bit    dl_failing  [2];
  bit    dl_moved    [2];
  bit    dl_lock_good[2];

  task automatic dl_reset(int k);
    for (int p = 0; p < 16; p++) begin
      dl_count[k][p] = 0;
      dl_last[k][p]  = 1'b0;
    end
    for (int i = 0; i < 6; i++) begin
      dl_window[k][i] = 8'hFF;
    end
    dl_state[k]     = DelinHunt;
    dl_lock[k]      = -1;
    dl_bad[k]       = 0;
    dl_failing[k]   = 1'b0;
    dl_moved[k]     = 1'b0;
    dl_lock_good[k] = 1'b0;
  endtask

  // A run of more than DELTA good headers, or of 15, holds the lock
  function automatic bit dl_held(int run, int delta);
    return (run > delta) || (run == 15);
  endfunction

  task automatic dl_step(int k, byte_t b, int index, int alpha, int delta);
    logic [39:0] header;
    bit          good;
    bit          any_good;
    int          phase;
    int          best;
    int          run_before;
    for (int i = 0; i < 5; i++) begin
      dl_window[k][i] = dl_window[k][i+1];
    end
    dl_window[k][5] = b;
    header = {dl_window[k][0], dl_window[k][1], dl_window[k][2], dl_window[k][3], dl_window[k][4]};
    good   = hec_calc(header) == dl_window[k][5];
    phase  = (index - 5) & 15;
    dl_last[k][phase] = good;
    dl_moved[k]       = 1'b0;
    run_before        = dl_count[k][phase];
    if (good) begin
      if (dl_count[k][phase] < 15) begin
        dl_count[k][phase]++;
      end
    end else begin
      dl_count[k][phase] = 0;
    end

    // A failing lock moves at its bad header to the next phase at DELTA in
    // byte order, or later at a good header that leaves a phase at DELTA
    if (dl_state[k] == DelinSync) begin
      if (phase == dl_lock[k]) begin
        dl_lock_good[k] = good;
        if (good) begin
          dl_bad[k]     = 0;
          dl_failing[k] = dl_failing[k] && !dl_held(dl_count[k][phase], delta);
        end else begin
          dl_bad[k]++;
          dl_failing[k] = !dl_held(run_before, delta);
          if (k == 0) begin
            m_hec_errors++;
          end
          best = -1;
          for (int step = 1; step < 16; step++) begin
            int q;
            q = (phase + step) & 15;
            if ((best < 0) && dl_failing[k] && (dl_count[k][q] >= delta)) begin
              best = q;
            end
          end
          if (best >= 0) begin
            dl_lock[k]      = best;
            dl_bad[k]       = 0;
            dl_failing[k]   = 1'b0;
            dl_moved[k]     = 1'b1;
            dl_lock_good[k] = 1'b1;
          end else if (dl_bad[k] >= alpha) begin
            dl_lock[k]    = -1;
            dl_bad[k]     = 0;
            dl_failing[k] = 1'b0;
          end
        end
      end else if (good && (dl_count[k][phase] >= delta) && dl_failing[k]) begin
        dl_lock[k]      = phase;
        dl_bad[k]       = 0;
        dl_failing[k]   = 1'b0;
        dl_moved[k]     = 1'b1;
        dl_lock_good[k] = 1'b1;
      end
    end
    if ((dl_state[k] == DelinSync) && (dl_lock[k] < 0)) begin
      dl_state[k] = DelinHunt;
    end
    if (dl_state[k] != DelinSync) begin
      if (good && (dl_count[k][phase] >= delta)) begin
        dl_state[k]     = DelinSync;
        dl_lock[k]      = phase;
        dl_bad[k]       = 0;
        dl_lock_good[k] = 1'b1;
      end else begin
        any_good = 1'b0;
        for (int p = 0; p < 16; p++) begin
          any_good |= dl_last[k][p];
        end
        dl_state[k] = any_good ? DelinPresync : DelinHunt;
      end
    end
  endtask

  // ===========================================================================
  // Expected output items
  // ===========================================================================

  typedef struct {
    bit           is_pkt;
    byte_t        b;
    int           c0;
    pkt_bytes_t   raw;
    bit           converted;
    bit           hec_ok;
    bit           rewrite;
    bit           verified;
    int           n_alt;
    plain_t [2:0] alt_plain;
    plain_t [2:0] alt_mask;
    logic [2:0][1:0] alt_effect;
    bit           droppable;
    bit           insert_ok;
    int           host;
    bit           any;
    bit           keyless;
  } item_t;

  item_t      items[$];
  bit         cur_open;
  int         cur_n;
  int         cur_c0;
  bit         cur_insert_ok;
  bit         cur_convert;
  int         cur_lock;
  int         cur_kept;
  pkt_bytes_t cur_raw;
  pkt_bytes_t keyless_pkts[$];
  int         input_from;
  int         ring_release;

  task automatic push_loose(byte_t b, int c);
    item_t it;
    it        = '{default: '0};
    it.is_pkt = 1'b0;
    it.b      = b;
    it.c0     = c;
    items.push_back(it);
  endtask

  function automatic bit is_droppable(pkt_bytes_t p);
    hdr_t h;
    h = hdr_of(p);
    if (!hec_good(p) || !crc_good(p)) begin
      return 1'b0;
    end
    if (h.kind == KindIdle) begin
      return 1'b1;
    end
    return (h.kind == KindResponse) && !plain_of(p)[63];
  endfunction

  // A conversion of an own request with a good header: the decision
  task automatic decide(ref item_t it);
    hdr_t       header;
    plain_t     plain;
    bit         crc_ok;
    int         t;
    int         h;
    bit         ambiguous;
    host_view_t prior;
    host_view_t now_view;
    int         reset;
    int         stall;
    decision_t  dec   [$];
    decision_t  d;
    bit         seen;
    bit         quiet;
    bit         refusal;
    bit         syncing;
    int         queues;
    header = hdr_of(it.raw);
    plain  = plain_of(it.raw);
    crc_ok = it.verified;
    t      = it.c0 + 5;
    h      = int'(header.host);
    it.host = h;
    if (h == 3) begin
      d = decide_view('0, header, 0, 0, t);
      it.n_alt        = 1;
      it.alt_plain[0] = d.plain;
      it.alt_mask[0]  = d.mask;
      it.alt_effect[0] = EffNone;
      return;
    end
    now_view = view_of(h, t, ambiguous, prior);

    // An entry ended by an instrument reset or a stopped clock leaves no
    // trace at the instrument port, so the model cannot tell when it ended
    if (m_entry[h].valid && !m_entry[h].acked &&
        (m_entry[h].reset_hit || (m_entry[h].stop_hit && !m_entry[h].raised))) begin
      ambiguous      = 1'b1;
      prior          = now_view;
      prior.occupied = 1'b0;
      if (!m_entry[h].bcast) begin
        prior.busy = 1'b0;
        if (now_view.valid && (now_view.seq == m_entry[h].seq)) begin
          prior.done   = 1'b1;
          prior.code   = m_entry[h].reset_hit ? NodeInstReset : NodeBridgeTmo;
          prior.effect = 1'b0;
          prior.data   = '0;
        end
      end
    end
    reset    = inst_down_at(t);
    stall    = stalled_at(t);
    for (int view = 0; view < 2; view++) begin
      for (int r = 0; r < 2; r++) begin
        for (int s = 0; s < 2; s++) begin
          if (((view == 1) && !ambiguous) || ((reset != 2) && (r != reset)) ||
              ((stall != 2) && (s != stall))) begin
            continue;
          end
          d    = decide_view((view == 0) ? now_view : prior, header, r, s, t);
          seen = 1'b0;
          foreach (dec[i]) begin
            if ((dec[i].rule == d.rule) && (dec[i].plain == d.plain)) begin
              seen = 1'b1;
            end
          end
          if (!seen) begin
            dec.push_back(d);
          end
        end
      end
    end
    if (m_uncertain[h] && (header.retry || (header.op == PktSync))) begin
      d.rule  = RuleAny;
      d.plain = '0;
      d.mask  = '0;
      dec.delete();
      dec.push_back(d);
    end

    // Alternatives that timing leaves open, grouped by what they change
    quiet   = 1'b1;
    refusal = 1'b1;
    syncing = 1'b1;
    queues  = 0;
    foreach (dec[i]) begin
      if (!(dec[i].rule inside {RuleQueued, RuleCache})) begin
        quiet = 1'b0;
      end
      if (!(dec[i].rule inside {RuleQueue, RuleBusy, RuleReset, RuleStall})) begin
        refusal = 1'b0;
      end
      if (!(dec[i].rule inside {RuleSync, RuleSyncWait})) begin
        syncing = 1'b0;
      end
      if (dec[i].rule == RuleQueue) begin
        queues++;
      end
    end

    if (dec.size() == 1) begin
      it.n_alt         = 1;
      it.alt_plain[0]  = dec[0].plain;
      it.alt_mask[0]   = dec[0].mask;
      it.alt_effect[0] = EffNone;
      if (dec[0].rule == RuleAny) begin
        it.any = 1'b1;
        uncertain_count++;
      end
      if (crc_ok) begin
        apply_rule(dec[0].rule, h, header, plain, t, 1'b0);
      end
    end else if ((dec.size() <= 3) &&
                 (quiet || syncing || (refusal && ((queues == 0) || ((queues == 1) && !m_entry[h].valid))))) begin
      it.n_alt = dec.size();
      for (int i = 0; i < dec.size(); i++) begin
        it.alt_plain[i]  = dec[i].plain;
        it.alt_mask[i]   = dec[i].mask;
        it.alt_effect[i] = EffNone;
        if (!crc_ok) begin
          continue;
        end
        if (syncing && (dec[i].rule == RuleSync)) begin
          it.alt_effect[i] = EffSync;
        end else if (refusal && (dec[i].rule != RuleQueue)) begin
          it.alt_effect[i] = (queues != 0) ? EffCancel : EffRefuse;
        end
      end

      // A possible queueing is applied at once and cancelled by a refusal
      if (crc_ok && quiet) begin
        apply_rule(RuleQueued, h, header, plain, t, 1'b0);
      end else if (crc_ok && refusal && (queues != 0)) begin
        apply_rule(RuleQueue, h, header, plain, t, 1'b1);
      end
    end else begin
      it.n_alt         = 1;
      it.alt_plain[0]  = '0;
      it.alt_mask[0]   = '0;
      it.alt_effect[0] = EffNone;
      it.any           = 1'b1;
      uncertain_count++;
      m_uncertain[h] = 1'b1;
      $display("NOTE    cycle %0d: answer to host %0d seq %0d left open by timing", cycle, h,
               header.seq);
    end
  endtask

  task automatic apply_rule(int rule, int h, hdr_t header, plain_t plain, int t, bit maybe);
    word_t word0;
    word_t word1;
    word_t value;
    bit    known;
    word0 = plain[63:32];
    word1 = plain[31:0];
    case (rule)
      RuleSync: sync_effects(h, header, t - 5);
      RuleQueued, RuleCache: begin
        m_host[h].valid = 1'b1;
        m_host[h].seq   = header.seq;
        m_host[h].op    = header.op;
        m_host[h].addr  = header.addr;
      end
      RuleLocal: begin
        set_record(h, header, 1'b0);
        case (local_kind(header.addr))
          1: begin
            if (header.op == PktRead) begin
              value = local_value(header.addr, t, known);
              cache_response(h, NodeOk, 1'b0, value);
              if (!known) begin
                m_uncertain[h] = 1'b1;
              end
            end else begin
              cache_response(h, NodeBadReg, 1'b0, '0);
            end
          end
          2: begin
            if (header.op == PktRead) begin
              cache_response(h, NodeOk, 1'b0, local_value(header.addr, t, known));
            end else if (header.op == PktWrite) begin
              local_write(header.addr, word0);
              cache_response(h, NodeOk, 1'b0, '0);
            end else begin
              value = local_value(header.addr, t, known);
              if (value == word0) begin
                local_write(header.addr, word1);
                cache_response(h, NodeOk, 1'b0, value);
                set_insert(h, build(as_response(header), rsp(1'b1, NodeOk, 1'b0, 1'b0, value)),
                           t + 10);
              end else begin
                cache_response(h, NodeCasMismatch, 1'b0, value);
                set_insert(h, build(as_response(header), rsp(
                                    1'b1, NodeCasMismatch, 1'b0, 1'b0, value)), t + 10);
              end
              m_host_before[h] = m_host[h];
              m_done_time[h]   = t + 10;
            end
          end
          default: cache_response(h, NodeBadReg, 1'b0, '0);
        endcase
      end
      RuleBusy:  refuse(h, header, NodeBusy);
      RuleReset: refuse(h, header, NodeInstReset);
      RuleStall: refuse(h, header, NodeStalled);
      RuleQueue: begin
        set_record(h, header, 1'b0);
        enqueue(h, as_response(header), 1'b0, header.op, header.addr, word0, word1, header.seq,
                maybe, t + 10);
      end
      default: ;
    endcase
  endtask

  // A broadcast with good checks at a node in SYNC
  task automatic broadcast(pkt_bytes_t raw, int t);
    hdr_t   header;
    hdr_t   ack;
    plain_t plain;
    int     h;
    bit     member;
    header = hdr_of(raw);
    plain  = plain_of(raw);
    h      = int'(header.host);
    if ((header.op != PktWrite) || (h == 3)) begin
      return;
    end
    member   = (header.node < 32) && m_group[header.node[4:0]];
    ack      = header;
    ack.kind = KindResponse;
    ack.node = NodeId;
    if (header.retry && !m_bcast[h].valid) begin
      if (member) begin
        set_insert(h, build(ack, rsp(1'b1, NodeNoRecord, 1'b0, 1'b0, '0)), t);
      end
    end else if (m_bcast[h].valid && (m_bcast[h].seq == header.seq) && m_bcast[h].applied) begin
      if (member) begin
        set_insert(h, build(ack, rsp(1'b1, NodeOk, 1'b0, 1'b0, '0)), t);
      end
    end else begin
      m_bcast[h] = '{valid: 1'b1, seq: header.seq, applied: 1'b0};
      if (member && header.addr[15]) begin
        if (local_kind(header.addr) == 2) begin
          local_write(header.addr, plain[63:32]);
          m_bcast[h].applied = 1'b1;
          set_insert(h, build(ack, rsp(1'b1, NodeOk, 1'b0, 1'b0, '0)), t);
        end else begin
          set_insert(h, build(ack, rsp(1'b1, NodeBadReg, 1'b0, 1'b0, '0)), t);
        end
      end else if (member && !m_entry[h].valid) begin
        enqueue(h, ack, 1'b1, PktWrite, header.addr, plain[63:32], '0, header.seq, 1'b0, t);
      end
    end
  endtask

  // A packet listed in keyless_pkts is scored on its header and check bytes
  // alone, which do not depend on the payload key, and the model takes no
  // decision on it
  function automatic bit take_keyless(pkt_bytes_t p);
    foreach (keyless_pkts[i]) begin
      if (keyless_pkts[i] == p) begin
        keyless_pkts.delete(i);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic finalize_item();
    item_t it;
    hdr_t  header;
    it           = '{default: '0};
    it.is_pkt    = 1'b1;
    it.c0        = cur_c0;
    it.raw       = cur_raw;
    it.insert_ok = cur_insert_ok;
    it.hec_ok    = hec_good(cur_raw);
    it.droppable = is_droppable(cur_raw);
    it.host      = -1;
    header       = hdr_of(cur_raw);
    if (cur_convert) begin
      // The header counts when the packet was still at the locked phase at
      // the HEC, and the conversion is verified when it stayed there to
      // byte 14 with both check bytes good
      it.converted = 1'b1;
      it.rewrite   = it.hec_ok && (cur_kept > 5);
      it.verified  = it.rewrite && (cur_kept > 14) && crc_good(cur_raw);
      it.keyless   = take_keyless(cur_raw);
      if (it.rewrite && it.keyless) begin
        if (!crc_good(cur_raw)) begin
          m_crc_errors++;
        end
      end else if (it.rewrite) begin
        decide(it);

        // Known at byte 15, after a read of CRC_ERRORS has sent its data
        if (!crc_good(cur_raw)) begin
          m_crc_errors++;
        end

        // An own PENDING answer is taken as a PENDING response that reaches
        // the buffer, so it drains the buffer like one from upstream
        it.droppable = it.verified && !it.any && (it.n_alt > 0);
        for (int i = 0; i < it.n_alt; i++) begin
          if (it.alt_plain[i][63] || (it.alt_mask[i] != FullMask)) begin
            it.droppable = 1'b0;
          end
        end
      end
    end else if ((header.kind == KindBroadcast) && it.hec_ok && crc_good(cur_raw)) begin
      broadcast(cur_raw, cur_c0 + 15);
    end
    items.push_back(it);
  endtask

  // Time of the core edge that takes byte 0 of each boundary at the lock, by
  // its input cycle, and whether the last header at the lock was good there
  bit  timing_on;
  time boundary_time[int];
  bit  boundary_ok  [int];

  // Ring-side result cycle of the access in service, in which the record
  // takes the result as pending, and the cycle of the last request commit
  int  result_cycle;
  int  commit_cycle;
  bit  pending_last;

  always @(negedge clk) begin
    if (dut.u_ring.u_record.rsp_pend_q && !pending_last) begin
      result_cycle = cycle - 1;
    end
    pending_last = dut.u_ring.u_record.rsp_pend_q;
    if (dut.u_ring.commit_request_q) begin
      commit_cycle = cycle;
    end
  end

  // One input byte, called in the cycle it is driven
  task automatic input_byte(byte_t b, int c);
    bit boundary;
    // The node leaves reset through its reset synchronizer
    if (!rst_n) begin
      ring_release = c + ResetSyncCycles;
    end
    if (!rst_n || (c < ring_release)) begin
      dl_reset(0);
      cur_open = 1'b0;
      if (c >= input_from) begin
        push_loose(b, c);
      end
      return;
    end
    // A conversion is followed to its byte 15 whatever the delineator does.
    // The byte after the HEC whose check moved the lock starts no packet.
    boundary = (dl_state[0] == DelinSync) && ((c & 15) == dl_lock[0]) &&
        !(cur_open && cur_convert) && !dl_moved[0];
    if (cur_open && boundary) begin
      for (int i = 0; i < cur_n; i++) begin
        push_loose(byte_of(cur_raw, i), cur_c0 + i);
      end
      cur_open = 1'b0;
    end
    if (boundary) begin
      if (timing_on) begin
        boundary_time[c] = $time + CorePeriod / 2;
        boundary_ok[c]   = dl_lock_good[0];
      end
      cur_open      = 1'b1;
      cur_n         = 0;
      cur_c0        = c;
      cur_insert_ok = dl_lock_good[0];
      cur_convert   = (b[7:6] == 2'(KindRequest)) && (b[5:0] == NodeId);
      cur_lock      = dl_lock[0];
      cur_kept      = 1;
    end

    // The node sees the delineator state one byte later than this model, so
    // the state before byte n here is the state the node sees at byte n+1
    if (cur_open && cur_convert && (cur_kept == cur_n + 1) && (dl_state[0] == DelinSync) &&
        (dl_lock[0] == cur_lock)) begin
      cur_kept = cur_n + 2;
    end
    dl_step(0, b, c, alpha_value(), delta_value());
    if (cur_open) begin
      cur_raw[127-8*cur_n-:8] = b;
      cur_n++;
      if (cur_n == 16) begin
        finalize_item();
        cur_open = 1'b0;
      end
    end else if (c >= input_from) begin
      push_loose(b, c);
    end
  endtask

  // ===========================================================================
  // Scoreboard on the output
  // ===========================================================================

  typedef struct {
    byte_t b;
    int    c;
  } out_byte_t;

  typedef struct {
    hdr_t       header;
    pkt_bytes_t raw;
    plain_t     plain;
    bit         inserted;
    bit         hec_ok;
    bit         crc_ok;
    int         cycle;
  } obs_t;

  out_byte_t out_q     [$];
  obs_t      observed  [$];
  int        occupancy;
  int        output_from;
  int        inserts_seen;
  int        drops_seen;
  int        buffered_seen;
  int        mismatches;
  bit        displaced;
  bit        verbose;
  int        trace_from;
  int        trace_to;

  function automatic bit conv_matches(pkt_bytes_t got, pkt_bytes_t received, bit verified,
                                      plain_t plain, plain_t mask);
    pkt_bytes_t want;
    if (got[127:80] != convert_header(received) >> 80) begin
      return 1'b0;
    end
    want = convert(received, plain_of(got), verified);
    if (got != want) begin
      return 1'b0;
    end
    return ((plain_of(got) ^ plain) & mask) == '0;
  endfunction

  task automatic observe(pkt_bytes_t p, bit inserted, int c);
    obs_t o;
    o.header   = hdr_of(p);
    o.raw      = p;
    o.plain    = plain_of(p);
    o.inserted = inserted;
    o.hec_ok   = hec_good(p);
    o.crc_ok   = crc_good(p);
    o.cycle    = c;
    observed.push_back(o);
  endtask

  task automatic take_insertion(pkt_bytes_t p, int c, output bit taken);
    hdr_t   header;
    plain_t plain;
    int     h;
    entry_t e;
    taken  = 1'b0;
    header = hdr_of(p);
    plain  = plain_of(p);
    if (!hec_good(p) || !crc_good(p) || (header.kind != KindResponse) || (header.node != NodeId) ||
        !plain[63]) begin
      return;
    end
    h = int'(header.host);
    if (h == 3) begin
      return;
    end
    if (exp_insert_valid[h] && (exp_insert[h] == p)) begin
      exp_insert_valid[h] = 1'b0;
      taken = 1'b1;
      return;
    end
    foreach (optional_inserts[i]) begin
      if ((optional_inserts[i].packet == p) && (c <= optional_inserts[i].latest)) begin
        optional_inserts.delete(i);
        taken = 1'b1;
        return;
      end
    end

    // An access acknowledged just before an instrument reset can still end
    // with INST_RESET, because that reset clears the register it wrote
    if (exp_insert_valid[h] && (hdr_of(exp_insert[h]) == header) &&
        (p == build(header, rsp(1'b1, NodeInstReset, 1'b0, 1'b0, '0))) &&
        reset_asserted_within(exp_insert_time[h], ResetWindow)) begin
      exp_insert_valid[h] = 1'b0;
      if (m_host[h].valid && (m_host[h].seq == header.seq)) begin
        cache_response(h, NodeInstReset, 1'b0, '0);
      end
      taken = 1'b1;
      return;
    end

    // An outcome that left no trace at the instrument port
    e = m_entry[h];
    if (e.valid && !e.acked && (header == e.rsp_hdr)) begin
      if (!e.raised && (e.stop_hit || clock_stopped_between(e.handover, c) ||
                        (c - e.handover > bridge_timeout_cycles())) &&
          (p == build(e.rsp_hdr, rsp(1'b1, NodeBridgeTmo, 1'b0, 1'b0, '0)))) begin
        complete(h, NodeBridgeTmo, 1'b0, '0, c - 16, 1'b0);
        taken = 1'b1;
      end else if ((e.reset_hit || (inst_reset_at(c) != 0) ||
                    (timeline_level(inst_reset_edges, e.queued, 0, 1) == 1) ||
                    inst_reset_after(e.queued) || (e.stop_hit && !e.raised)) &&
                   (p == build(e.rsp_hdr, rsp(1'b1, NodeInstReset, 1'b0, 1'b0, '0)))) begin
        complete(h, NodeInstReset, 1'b0, '0, c - 16, 1'b0);
        taken = 1'b1;
      end
    end
  endtask

  function automatic bit reset_asserted_within(int t, int window);
    for (int k = 1; k < inst_reset_edges.size(); k += 2) begin
      if ((inst_reset_edges[k] >= t) && (inst_reset_edges[k] <= t + window)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit inst_reset_after(int t);
    foreach (inst_reset_edges[i]) begin
      if (inst_reset_edges[i] >= t) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // The effect of the alternative the node was seen to take
  task automatic apply_effect(item_t it, int effect, plain_t plain);
    hdr_t header;
    int   h;
    h      = it.host;
    header = hdr_of(it.raw);
    if ((h < 0) || (h > 2)) begin
      return;
    end
    case (effect)
      EffCancel: begin
        if (m_entry[h].valid && !m_entry[h].bcast && (m_entry[h].seq == header.seq)) begin
          check(m_entry[h].maybe, $sformatf(
                "host %0d seq %0d answered code %0d in place, yet its access was raised", h,
                header.seq, plain[62:59]));
          unqueue(h, cycle);
          m_host[h].busy = 1'b0;
          if (m_host[h].valid && (m_host[h].seq == header.seq)) begin
            refuse(h, header, plain[62:59]);
          end
        end
      end
      EffRefuse: refuse(h, header, plain[62:59]);
      EffSync: sync_effects(h, header, it.c0);
      default: ;
    endcase
  endtask

  task automatic scoreboard();
    item_t      it;
    pkt_bytes_t p;
    int         oc;
    bit         matched;
    bit         taken;
    int         effect;
    plain_t     chosen;
    forever begin
      if (items.size() == 0) begin
        break;
      end
      it = items[0];
      if (!it.is_pkt) begin
        if (out_q.size() == 0) begin
          break;
        end
        check(out_q[0].b == it.b, $sformatf("output byte %02h at cycle %0d, expected %02h",
                                            out_q[0].b, out_q[0].c, it.b));
        check(out_q[0].c - it.c0 == Latency + 16 * occupancy, $sformatf(
              "byte latency %0d with %0d packets buffered", out_q[0].c - it.c0, occupancy));
        void'(out_q.pop_front());
        void'(items.pop_front());
        continue;
      end
      if (out_q.size() < 16) begin
        break;
      end
      for (int i = 0; i < 16; i++) begin
        p[127-8*i-:8] = out_q[i].b;
      end
      oc = out_q[0].c;

      // Drain of the insertion buffer. Whether the packet displaced by an
      // insertion may itself be dropped is left open, so both are taken.
      if ((occupancy > 0) && it.droppable &&
          (!displaced || (p != it.raw) || (oc - it.c0 != Latency + 16))) begin
        displaced = 1'b0;
        if (verbose) begin
          $display("SB      cycle %0d: drop %032h (in %0d)", oc, it.raw, it.c0);
        end
        void'(items.pop_front());
        occupancy--;
        drops_seen++;
        continue;
      end

      matched = 1'b0;
      effect  = EffNone;
      chosen  = '0;
      if (!it.converted) begin
        matched = (p == it.raw);
      end else if (!it.rewrite) begin
        matched = (p == convert_header(it.raw));
      end else if (it.keyless) begin
        matched = (p[127:80] == convert_header(it.raw) >> 80) &&
            (p[15:0] == (crc_over(seed_of(p[127:88]), p[79:16]) ^
                         (it.verified ? 16'h0000 : FailMark)));
      end else if (it.any) begin
        matched = conv_matches(p, it.raw, it.verified, '0, '0);
      end else begin
        for (int i = 0; i < it.n_alt; i++) begin
          if (!matched && conv_matches(p, it.raw, it.verified, it.alt_plain[i], it.alt_mask[i])) begin
            matched = 1'b1;
            effect  = it.alt_effect[i];
            chosen  = it.alt_plain[i];
          end
        end
      end
      if (matched) begin
        check(oc - it.c0 == Latency + 16 * occupancy, $sformatf(
              "packet latency %0d with %0d packets buffered (%032h)", oc - it.c0, occupancy, p));
        if ((occupancy > 0) && it.droppable && !displaced) begin
          check(1'b0, $sformatf("droppable packet %032h forwarded while the buffer is occupied",
                                p));
        end
        if (occupancy > 0) begin
          buffered_seen++;
        end
        displaced = 1'b0;
        if (it.converted) begin
          observe(p, 1'b0, oc);
        end
        if (verbose) begin
          $display("SB      cycle %0d: pass %032h (in %0d, buffered %0d)", oc, p, it.c0, occupancy);
        end
        apply_effect(it, effect, chosen);
        for (int i = 0; i < 16; i++) begin
          void'(out_q.pop_front());
        end
        void'(items.pop_front());
        continue;
      end

      if (it.insert_ok && (occupancy == 0)) begin
        take_insertion(p, oc, taken);
        if (taken) begin
          inserts_seen++;
          observe(p, 1'b1, oc);
          if (verbose) begin
            $display("SB      cycle %0d: insert %032h", oc, p);
          end
          occupancy = 1;
          displaced = 1'b1;
          for (int i = 0; i < 16; i++) begin
            void'(out_q.pop_front());
          end
          continue;
        end
      end

      mismatches++;
      if (it.converted) begin
        observe(p, 1'b0, oc);
      end
      if (it.converted && it.rewrite && !it.any) begin
        check(1'b0, $sformatf(
              "cycle %0d: output %032h for request %032h, payload %016h, expected %016h (%0d alternatives)",
              oc, p, it.raw, plain_of(p), it.alt_plain[0], it.n_alt));
      end else begin
        check(1'b0, $sformatf("cycle %0d: output %032h, expected %032h (buffered %0d)", oc, p,
                              it.converted ? convert_header(it.raw) : it.raw, occupancy));
      end
      for (int i = 0; i < 16; i++) begin
        void'(out_q.pop_front());
      end
      void'(items.pop_front());
    end
    if (out_q.size() > 80) begin
      check(1'b0, "output runs ahead of every expected byte");
      out_q.delete();
    end
  endtask

  // ===========================================================================
  // Driver and monitor
  // ===========================================================================

  byte_t drive_q[$];
  int    fill_mode;
  int    fill_idle_every;
  int    fill_count;
  bit    running;

  function automatic pkt_bytes_t foreign_pkt(int kind);
    hdr_t   h;
    node_t  node;
    node = 6'($urandom_range(63, 0));
    if (node == NodeId) begin
      node = NodeId + 6'd1;
    end
    h = make_hdr(KindRequest, node, 4'($urandom()), 2'($urandom_range(2, 0)),
                 pkt_op_e'($urandom_range(2, 0)), 1'($urandom_range(1, 0)), 7'($urandom()),
                 16'($urandom()));
    case (kind)
      0: return build(h, {$urandom(), $urandom()});
      1: begin
        h.kind = KindResponse;
        return build(h, rsp(1'b0, 4'h0, 1'b0, 1'b0, '0));
      end
      default: begin
        h.kind = KindResponse;
        return build(h, rsp(1'b1, 4'($urandom_range(7, 0)), 1'b0, 1'b0, $urandom()));
      end
    endcase
  endfunction

  task automatic send(pkt_bytes_t p);
    for (int i = 0; i < 16; i++) begin
      drive_q.push_back(byte_of(p, i));
    end
  endtask

  task automatic refill();
    if ((fill_mode == 0) || ((fill_idle_every > 0) && (fill_count >= fill_idle_every))) begin
      send(IdlePkt);
      fill_count = 0;
    end else begin
      send(foreign_pkt((fill_mode == 2) ? $urandom_range(2, 0) : 0));
      fill_count++;
    end
  endtask

  always @(negedge clk) begin
    byte_t b;
    if (running) begin
      // Output first: the byte driven two cycles earlier has passed
      if (cycle >= output_from) begin
        out_q.push_back('{ring_out, cycle});
        dl_step(1, ring_out, cycle, 7, 6);
        scoreboard();
      end
      if (drive_q.size() == 0) begin
        refill();
      end
      b       = drive_q.pop_front();
      ring_in <= b;
      if (verbose && (cycle >= trace_from) && (cycle < trace_to)) begin
        $display("TRACE   cycle %0d: in %02h out %02h", cycle, b, ring_out);
      end
      input_byte(b, cycle);
    end
  end

  // ===========================================================================
  // Resets
  // ===========================================================================

  // The scoreboard restarts at a ring-side reset, as the buffer is emptied
  task automatic ring_reset(int length);
    @(negedge clk);
    rst_n = 1'b0;
    items.delete();
    out_q.delete();
    occupancy   = 0;
    cur_open    = 1'b0;
    output_from = cycle + 3;
    input_from  = cycle + 1;
    orphan_access = held_valid || inst_req;
    model_reset();
    dl_reset(0);
    wait_cycles(length);
    rst_n = 1'b1;
  endtask

  task automatic inst_reset(bit level);
    inst_rst_n = level;
    inst_reset_edges.push_back(cycle);
    if (!level) begin
      foreach (m_entry[h]) begin
        if (m_entry[h].valid) begin
          m_entry[h].reset_hit = 1'b1;
        end
      end
    end
  endtask

  task automatic inst_clock(bit run);
    inst_run = run;
    inst_stop_edges.push_back(cycle);
    if (!run) begin
      foreach (m_entry[h]) begin
        if (m_entry[h].valid) begin
          m_entry[h].stop_hit = 1'b1;
        end
      end
    end
  endtask

  // ===========================================================================
  // Host helpers
  // ===========================================================================

  seq_t next_seq[4];
  tag_t next_tag;

  function automatic hdr_t req_hdr(int host, pkt_op_e op, reg_addr_t addr, bit retry, seq_t seq);
    next_tag = next_tag + 4'd1;
    return make_hdr(KindRequest, NodeId, next_tag, 2'(host), op, retry, seq, addr);
  endfunction

  function automatic bit same_request(hdr_t a, hdr_t b);
    return (a.tag == b.tag) && (a.host == b.host) && (a.op == b.op) && (a.retry == b.retry) &&
        (a.seq == b.seq) && (a.addr == b.addr) && (a.node == b.node);
  endfunction

  // Waits for an answer to the request header, FINAL or any
  task automatic wait_answer(hdr_t header, int mark, bit want_final, int timeout, output obs_t o,
                             output bit found);
    int waited;
    found  = 1'b0;
    waited = 0;
    while (!found && (waited < timeout)) begin
      for (int i = mark; i < observed.size(); i++) begin
        if (!found && same_request(observed[i].header, header) &&
            (!want_final || observed[i].plain[63]) && observed[i].hec_ok) begin
          found = 1'b1;
          o     = observed[i];
        end
      end
      if (!found) begin
        @(negedge clk);
        waited++;
      end
    end
  endtask

  task automatic expect_answer(string what, hdr_t header, int mark, bit final_rsp,
                               logic [3:0] code, bit replay, word_t data, bit check_data,
                               output obs_t o);
    bit found;
    wait_answer(header, mark, final_rsp, AnswerWait, o, found);
    check(found, $sformatf("%s: no %s answer", what, final_rsp ? "FINAL" : "PENDING"));
    if (found) begin
      check(o.crc_ok, {what, ": answer fails its CRC-16"});
      check(o.plain[63] == final_rsp, {what, ": FINAL flag"});
      check(o.plain[62:59] == code, $sformatf("%s: code %0d, expected %0d", what, o.plain[62:59],
                                              code));
      check(o.plain[57] == replay, $sformatf("%s: replay flag %0d", what, o.plain[57]));
      if (check_data) begin
        check(o.plain[47:16] == data, $sformatf("%s: data %08h, expected %08h", what,
                                                o.plain[47:16], data));
      end
    end
  endtask

  // A new request, answered FINAL in place or by an insertion
  task automatic access(string what, int host, pkt_op_e op, reg_addr_t addr, word_t word0,
                        word_t word1, logic [3:0] code, word_t data, bit check_data,
                        output hdr_t header);
    obs_t o;
    int   mark;
    header         = req_hdr(host, op, addr, 1'b0, next_seq[host]);
    next_seq[host] = next_seq[host] + 7'd1;
    mark           = observed.size();
    send_logged(header, word0, word1);
    expect_answer(what, header, mark, 1'b1, code, 1'b0, data, check_data, o);
  endtask

  // A sync op answered PENDING is sent again, as the controller does
  task automatic sync_host(int host, seq_t seq, seq_t bseq, output word_t record);
    hdr_t header;
    obs_t o;
    bit   found;
    bit   final_seen;
    int   mark;
    header     = req_hdr(host, PktSync, {9'h0, bseq}, 1'b0, seq);
    final_seen = 1'b0;
    record     = '0;
    for (int attempt = 0; (attempt < 20) && !final_seen; attempt++) begin
      if (attempt != 0) begin
        header.retry = 1'b1;
        wait_cycles(200);
      end
      mark = observed.size();
      send(build(header, '0));
      wait_answer(header, mark, 1'b0, AnswerWait, o, found);
      final_seen = found && o.crc_ok && o.plain[63];
    end
    check(final_seen, $sformatf("sync op of host %0d not answered FINAL", host));
    record = o.plain[47:16];
    next_seq[host] = (final_seen && o.plain[24]) ? o.plain[22:16] + 7'd1 : seq + 7'd1;
  endtask

  task automatic local_read(int host, reg_addr_t addr, output word_t value);
    hdr_t header;
    obs_t o;
    bit   found;
    int   mark;
    header         = req_hdr(host, PktRead, addr, 1'b0, next_seq[host]);
    next_seq[host] = next_seq[host] + 7'd1;
    mark           = observed.size();
    send(build(header, '0));
    wait_answer(header, mark, 1'b1, AnswerWait, o, found);
    check(found, $sformatf("node-local read %04h not answered", addr));
    value = o.plain[47:16];
  endtask

  task automatic set_local(reg_addr_t addr, word_t value);
    hdr_t header;
    access($sformatf("write %04h", addr), 2, PktWrite, addr, value, '0, NodeOk, '0, 1'b0, header);
  endtask

  task automatic wait_sync();
    int waited;
    waited = 0;
    while ((dl_state[0] != DelinSync) && (waited < 4000)) begin
      @(negedge clk);
      waited++;
    end
    check(dl_state[0] == DelinSync, "input model never in SYNC");
    wait_cycles(40);
  endtask

  task automatic drain(int cycles);
    drive_q.delete();
    wait_cycles(cycles);
  endtask

  // Drops the queued packets but lets the one on the wire finish, so the
  // next packet sent starts at the locked phase. Every packet queued is 16
  // bytes, so the bytes left of the one on the wire are the queue size
  // modulo 16.
  task automatic drain_queued(output int rest);
    rest = drive_q.size() % 16;
    while (drive_q.size() > rest) begin
      void'(drive_q.pop_back());
    end
  endtask

  // ===========================================================================
  // End of test checks
  // ===========================================================================

  typedef struct {
    hdr_t  header;
    word_t data;
    bit    broadcast;
  } sent_write_t;

  sent_write_t sent_writes[$];
  word_t       twice_ok   [$];

  function automatic bit allow_twice(word_t data);
    foreach (twice_ok[i]) begin
      if (twice_ok[i] == data) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Sends a request or broadcast and logs a write for the end check
  task automatic send_logged(hdr_t header, word_t word0, word_t word1);
    if ((header.op == PktWrite) && !header.addr[15] && (header.kind != KindIdle)) begin
      sent_writes.push_back('{header, word0, header.kind == KindBroadcast});
    end
    send(build(header, {word0, word1}));
  endtask

  // A write acknowledged shortly before the instrument reset was asserted
  function automatic bit caught_by_reset(int addr, word_t data);
    foreach (write_log[i]) begin
      if ((write_log[i].addr == addr) && (write_log[i].data == data)) begin
        if (reset_asserted_within(write_log[i].cycle, ResetWindow)) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  // Writes answered OK are applied exactly once, others never
  task automatic check_writes();
    foreach (observed[i]) begin
      obs_t  o;
      word_t data;
      int    count;
      o = observed[i];
      if (!o.plain[63] || !o.crc_ok || !o.hec_ok || (o.header.op != PktWrite) ||
          o.header.addr[15]) begin
        continue;
      end
      data = 32'h0;
      foreach (sent_writes[j]) begin
        hdr_t w;
        w = sent_writes[j].header;
        if ((w.host == o.header.host) && (w.seq == o.header.seq) && (w.addr == o.header.addr) &&
            (sent_writes[j].broadcast || (w.node == o.header.node))) begin
          data = sent_writes[j].data;
        end
      end
      count = writes_of(int'(o.header.addr[InstRegW-1:0]), data);
      if (o.plain[62:59] == NodeOk) begin
        check(count == 1 || allow_twice(data), $sformatf(
              "write %04h data %08h answered OK and applied %0d times", o.header.addr, data, count));
      end else if ((o.plain[62:59] == NodeInstReset) && (count == 1) &&
                   caught_by_reset(int'(o.header.addr[InstRegW-1:0]), data)) begin
        // Applied, then caught by the instrument reset that clears the register
      end else if (o.plain[62:59] != NodeCasMismatch) begin
        check(count == 0, $sformatf("write %04h data %08h answered code %0d and applied %0d times",
                                    o.header.addr, data, o.plain[62:59], count));
      end
    end
  endtask

  task automatic finish_checks(bit expect_sync);
    word_t drops;
    int    outstanding;
    fill_mode = 0;
    wait_cycles(400);
    if (expect_sync && (dl_state[0] == DelinSync)) begin
      outstanding = 0;
      foreach (exp_insert_valid[h]) begin
        if (exp_insert_valid[h] && (cycle - exp_insert_time[h] > int'(m_insert_limit) + 64)) begin
          outstanding++;
        end
      end
      local_read(2, 16'h8007, drops);
      check(int'(drops) == m_insert_drops + outstanding, $sformatf(
            "INSERT_DROPS %0d, expected %0d", drops, m_insert_drops + outstanding));
      foreach (exp_insert_valid[h]) begin
        if (exp_insert_valid[h] && (cycle - exp_insert_time[h] <= int'(m_insert_limit) + 64)) begin
          check(1'b0, $sformatf("FINAL of host %0d neither inserted nor dropped: %032h", h,
                                exp_insert[h]));
        end
      end
      check(dl_state[1] == DelinSync, "output stream not in SYNC at the end");
    end
    check_writes();
    check(items.size() < 40, $sformatf("%0d expected items never seen on the output",
                                       items.size()));
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  `include "mpsn_node_tests.svh"

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    int seed;
    failures        = 0;
    cycle           = 0;
    watchdog        = 200000;
    running         = 1'b0;
    // A high start then a fall gives the asynchronous resets an edge to act
    // on, whatever value the random start gave the flops
    rst_n           = 1'b1;
    inst_rst_n      = 1'b1;
    #1;
    rst_n           = 1'b0;
    inst_rst_n      = 1'b0;
    ring_in         = '0;
    ack_min         = 0;
    ack_max         = 3;
    inst_edge       = 0;
    last_done_edge  = -10;
    held_valid      = 1'b0;
    fill_mode       = 0;
    fill_idle_every = 0;
    fill_count      = 0;
    occupancy       = 0;
    output_from     = 4;
    input_from      = 0;
    ring_release    = 0;
    cur_open        = 1'b0;
    next_tag        = '0;
    inst_raise_host = -1;
    orphan_access   = 1'b0;
    uncertain_count = 0;
    mismatches      = 0;
    for (int h = 0; h < 4; h++) begin
      next_seq[h] = '0;
    end
    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "convert";
    end
    void'($value$plusargs("WATCHDOG=%d", watchdog));
    verbose = $test$plusargs("VERBOSE");
    trace_from = 0;
    trace_to   = 0;
    void'($value$plusargs("TRACE_FROM=%d", trace_from));
    void'($value$plusargs("TRACE_TO=%d", trace_to));
    model_reset();
    dl_reset(0);
    dl_reset(1);
    check_vectors();

    wait_cycles(2);
    running = 1'b1;
    wait_cycles(10);
    rst_n = 1'b1;
    inst_reset(1'b1);
    wait_sync();

    case (test_name)
      "convert": test_convert();
      "records": test_records();
      "local":   test_local();
      "insert":  test_insert();
      "bcast":   test_bcast();
      "delin":   test_delin();
      "bridge":  test_bridge();
      "reset":   test_reset();
      "random":  test_random();
      "m3":      test_m3();
      "m5":      test_m5();
      "m6":      test_m6();
      "m7":      test_m7();
      "inst_reset_sweep": test_inst_reset_sweep();
      "clock_stop":       test_clock_stop();
      "stop_queue":       test_stop_queue();
      "hec_escape":       test_hec_escape();
      "reset_sync_retry": test_reset_sync_retry();
      "false_phase":      test_false_phase();
      "hdr_twice":        test_hdr_twice();
      "payload_twice":    test_payload_twice();
      "lock_move":        test_lock_move();
      "move_later":       test_move_later();
      "move_insert":      test_move_insert();
      "insert_timing":    test_insert_timing();
      "fresh_check":      test_fresh_check();
      "counters":         test_counters();
      "reset_cut":        test_reset_cut();
      default:   check(1'b0, {"unknown test ", test_name});
    endcase

    $display("NOTE    %0d insertions, %0d drains, %0d packets buffered, %0d answers left open",
             inserts_seen, drops_seen, buffered_seen, uncertain_count);
    if (failures == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("%0d failures", failures);
      $display("TEST FAILED");
      $fatal(1, "node test %s", test_name);
    end
  end

endmodule
