// =============================================================================
// mpsn_txrx_tb.sv : transmitter to receiver loop through a ring model
// =============================================================================

`timescale 1ns / 1ps

// Packet fields are taken apart whole and only some of them are read
/* verilator lint_off UNUSEDSIGNAL */

module mpsn_txrx_tb;

  import mpsn_pkg::*;

  localparam int WatchdogCycles = 200000;
  localparam int Transactions = 1500;
  localparam int RingDelay = 37;
  localparam int IdleMin = 6;
  localparam int FlushLen = 5;

  typedef logic [8*PktBytes-1:0] pkt_bits_t;

  // ===========================================================================
  // Clock, reset and devices
  // ===========================================================================

  logic                       clk;
  logic                       rst_n;
  logic                       pkt_valid;
  pkt_t                       pkt;
  logic                       pkt_ready;
  logic                       flush;
  logic                       flush_busy;
  byte_t                      tx_data;
  byte_t                      rx_data;
  tag_view_t    [NumTags-1:0] tag_view;
  logic                       evt_valid;
  rx_evt_t                    evt;
  delin_state_e               rx_state;
  logic                       hec_bad;
  logic                       crc_bad;
  logic                       stale;
  logic                       unserved;
  logic                       sync_lost;
  logic         [        3:0] delta_cfg;

  initial clk = 1'b0;
  always #1.111 clk = ~clk;

  mpsn_tx u_tx (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .idle_min_i  (5'(IdleMin)),
      .flush_len_i (8'(FlushLen)),
      .pkt_valid_i (pkt_valid),
      .pkt_i       (pkt),
      .pkt_ready_o (pkt_ready),
      .flush_i     (flush),
      .flush_busy_o(flush_busy),
      .tx_data_o   (tx_data)
  );

  mpsn_rx u_rx (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .rx_data_i  (rx_data),
      .alpha_i    (AlphaDefault),
      .delta_i    (delta_cfg),
      .tag_view_i (tag_view),
      .evt_valid_o(evt_valid),
      .evt_o      (evt),
      .state_o    (rx_state),
      .hec_bad_o  (hec_bad),
      .crc_bad_o  (crc_bad),
      .stale_o    (stale),
      .unserved_o (unserved),
      .sync_lost_o(sync_lost)
  );

  int errors;
  int cycle;

  function automatic void fail(string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
  endfunction

  // ===========================================================================
  // Packet rules
  // ===========================================================================

  // The checks are computed here bit by bit from the packet format, apart
  // from the package functions that the receiver uses
  function automatic logic [15:0] ref_crc16(logic [15:0] crc, byte_t data);
    for (int i = 7; i >= 0; i--) begin
      crc = {crc[14:0], 1'b0} ^ ((crc[15] ^ data[i]) ? 16'h1021 : 16'h0000);
    end
    return crc;
  endfunction

  function automatic byte_t ref_hec(logic [39:0] hdr);
    byte_t r;
    r = 8'h00;
    for (int i = 39; i >= 0; i--) begin
      r = {r[6:0], 1'b0} ^ ((r[7] ^ hdr[i]) ? 8'h07 : 8'h00);
    end
    return r ^ 8'h55;
  endfunction

  // Header part of the CRC-16, kind bits included
  function automatic logic [15:0] ref_hdr_crc(logic [39:0] hdr);
    logic [15:0] crc;
    crc = 16'hFFFF;
    for (int i = 4; i >= 0; i--) crc = ref_crc16(crc, hdr[8*i+:8]);
    return crc;
  endfunction

  function automatic logic [63:0] ref_key(logic [15:0] seed);
    logic [63:0] key;
    for (int i = 63; i >= 0; i--) begin
      key[i] = seed[13];
      seed   = {seed[14:0], 1'b0} ^ ((seed[15] ^ seed[13]) ? 16'h1021 : 16'h0000);
    end
    return key;
  endfunction

  function automatic logic [15:0] ref_payload_crc(logic [15:0] seed, logic [63:0] wire_payload);
    for (int i = 7; i >= 0; i--) seed = ref_crc16(seed, wire_payload[8*i+:8]);
    return seed;
  endfunction

  function automatic pkt_bits_t build(hdr_t hdr, logic [63:0] plain);
    logic [15:0] seed;
    logic [63:0] wire_payload;
    seed = ref_hdr_crc(hdr);
    wire_payload = plain ^ ref_key(seed);
    return {hdr, ref_hec(hdr), wire_payload, ref_payload_crc(seed, wire_payload)};
  endfunction

  function automatic bit checks_good(pkt_bits_t p);
    logic [15:0] seed;
    seed = ref_hdr_crc(p[127:88]);
    return (p[87:80] == ref_hec(p[127:88])) && (p[15:0] == ref_payload_crc(seed, p[79:16]));
  endfunction

  function automatic bit parse(pkt_bits_t p, output hdr_t hdr, output logic [63:0] plain);
    hdr   = p[127:88];
    plain = p[79:16] ^ ref_key(ref_hdr_crc(hdr));
    return checks_good(p);
  endfunction

  // Worked vectors of the packet format in wire order. V1 and V2 are rebuilt
  // whole, V3 to V7 must check good, and V8, which is marked, must fail.
  localparam pkt_bits_t VectorIdle = 128'h00000000_00555444_D71314C9_71200068;
  localparam pkt_bits_t VectorWrite = 128'h45310500_107F38CA_A47AEE52_1100F5C7;
  localparam pkt_bits_t VectorGood[5] = '{
      128'h85310500_1020D426_CCF15AB4_6267C53E,
      128'h85310500_10205426_CCF15AB4_626738BF,
      128'hBFF4FF80_0062C8C3_1355D492_4D3259EF,
      128'hC2790901_239C82A0_06032D9A_F77C1E8B,
      128'h49022100_422B4566_86BE60D2_3C12E529
  };
  localparam pkt_bits_t VectorMarked = 128'h85310510_102038CA_A47AEE52_1100D4E2;

  task automatic check_model();
    hdr_t        h;
    logic [63:0] plain;
    h      = '0;
    h.kind = KindRequest;
    h.node = node_t'(5);
    h.tag  = tag_t'(3);
    h.op   = PktWrite;
    h.seq  = seq_t'(5);
    h.addr = reg_addr_t'(16'h0010);
    if (build('0, '0) != VectorIdle) fail("model differs from vector V1");
    if (build(h, 64'h12345678_00000000) != VectorWrite) fail("model differs from vector V2");
    foreach (VectorGood[i]) begin
      if (!checks_good(VectorGood[i])) fail($sformatf("model fails vector V%0d", i + 3));
    end
    if (checks_good(VectorMarked)) fail("model passes the marked vector V8");
    void'(parse(VectorGood[1], h, plain));
    if (plain[63:56] != 8'h80) fail("model reads vector V4 as other than FINAL OK");
  endtask

  function automatic logic [63:0] final_payload(word_t data);
    rsp_payload_t r;
    r = '0;
    r.status.final_rsp = 1'b1;
    r.status.code = NodeOk;
    r.data = data;
    return r;
  endfunction

  // ===========================================================================
  // Engine stand-in
  // ===========================================================================

  typedef struct {
    bit   waiting;
    bit   bcast;
    hdr_t hdr;
    int   acks_left;
    bit   acked[NumNodes];
    int   id;
  } tag_t_rec;

  tag_t_rec tags       [NumTags];
  pkt_t     send_q     [      $];
  pkt_t     offered_q  [      $];
  int       created;
  int       completed;
  int       done_count [int];
  seq_t     next_seq;
  int       next_id;
  bit       traffic_on;

  // Ring model outputs the node data it chose, keyed by transaction
  word_t    chosen_data[int];

  function automatic void publish_view();
    foreach (tags[t]) begin
      tag_view[t].state = tags[t].waiting ? TagWaiting : TagFree;
      tag_view[t].bcast = tags[t].bcast;
      tag_view[t].node  = tags[t].hdr.node;
      tag_view[t].host  = tags[t].hdr.host;
      tag_view[t].op    = tags[t].hdr.op;
      tag_view[t].seq   = tags[t].hdr.seq;
      tag_view[t].addr  = tags[t].hdr.addr;
    end
  endfunction

  function automatic void create_transaction();
    int   free_tag;
    pkt_t p;
    free_tag = -1;
    foreach (tags[t]) if (!tags[t].waiting && free_tag < 0) free_tag = t;
    if (free_tag < 0) return;
    p = '0;
    p.hdr.tag = tag_t'(free_tag);
    p.hdr.host = host_t'($urandom_range(0, 2));
    p.hdr.seq = next_seq;
    p.hdr.addr = 16'($urandom());
    next_seq++;
    tags[free_tag].bcast = ($urandom_range(0, 7) == 0);
    if (tags[free_tag].bcast) begin
      p.hdr.kind = KindBroadcast;
      p.hdr.node = node_t'($urandom_range(0, 31));
      p.hdr.op   = PktWrite;
    end else begin
      p.hdr.kind = KindRequest;
      p.hdr.node = node_t'($urandom());
      p.hdr.op   = pkt_op_e'($urandom_range(0, 2));
    end
    p.payload = {$urandom(), $urandom()};
    tags[free_tag].waiting = 1;
    tags[free_tag].hdr = p.hdr;
    tags[free_tag].id = next_id;
    tags[free_tag].acks_left = -1;
    for (int n = 0; n < NumNodes; n++) tags[free_tag].acked[n] = 0;
    done_count[next_id] = 0;
    next_id++;
    created++;
    send_q.push_back(p);
  endfunction

  function automatic void finish_tag(int t);
    done_count[tags[t].id]++;
    completed++;
    tags[t].waiting = 0;
  endfunction

  // Events are applied at the edge after they are seen
  function automatic void engine_event();
    int t;
    t = int'(evt.hdr.tag);
    if (!tags[t].waiting) begin
      fail($sformatf("event %s for tag %0d that is not waiting", evt.kind.name(), t));
      return;
    end
    case (evt.kind)
      RxFinal: begin
        if (tags[t].bcast) fail("final event for a broadcast tag");
        if (evt.data !== chosen_data[tags[t].id]) begin
          fail($sformatf("tag %0d data %08h, node sent %08h", t, evt.data, chosen_data[tags[t].id]
               ));
        end
        finish_tag(t);
      end
      RxAck: begin
        if (!tags[t].bcast) fail("acknowledgement for a unicast tag");
        if (tags[t].acked[evt.hdr.node]) fail("acknowledgement delivered twice");
        tags[t].acked[evt.hdr.node] = 1;
        tags[t].acks_left--;
        if (tags[t].acks_left == 0) finish_tag(t);
      end
      RxUnserved: begin
        pkt_t p;
        p.hdr = evt.hdr;
        p.hdr.retry = 1'b1;
        p.payload = {$urandom(), $urandom()};
        send_q.push_back(p);
      end
      RxBroadcast: begin
      end
      default: fail("unknown event kind");
    endcase
  endfunction

  // ===========================================================================
  // Ring model
  // ===========================================================================

  typedef enum int {
    OutNone,
    OutFinal,
    OutAck,
    OutUnserved,
    OutBroadcast,
    OutStale,
    OutHecBad,
    OutCrcBad
  } outcome_e;

  typedef struct {
    outcome_e kind;
    int       tag;
  } expect_t;

  // Mirror of the tag table as the receiver must see it
  typedef struct {
    bit   waiting;
    bit   bcast;
    hdr_t hdr;
    int   id;
    int   acks_left;
  } mirror_t;

  mirror_t          mirror        [NumTags];
  expect_t          expect_q      [      $];
  pkt_bits_t        insert_q      [      $];
  int               insert_id_q   [      $];
  byte_t            out_q         [      $];
  logic      [47:0] hunt_window;
  int               ring_pos;
  bit               ring_locked;
  pkt_bits_t        ring_pkt;
  int               busy_run;
  int               ring_count;
  int               flush_from;
  int               flush_engine;
  int               flush_expect;
  int               model_hec_bad;
  int               model_crc_bad;
  int               model_stale;
  int               model_events;
  int               corrupted;
  bit               escape_on;
  int               escaped;
  bit               kind_swap_on;
  int               kind_swapped;

  // Transaction id of each tag as the ring sees it
  int               ring_id       [NumTags];

  function automatic bit fields_match(mirror_t m, hdr_t h, bit with_node);
    return m.waiting && (m.hdr.host == h.host) && (m.hdr.seq == h.seq) && (m.hdr.op == h.op)
        && (m.hdr.addr == h.addr) && (!with_node || (m.hdr.node == h.node));
  endfunction

  function automatic void expect_outcome(outcome_e kind, int tag);
    expect_t e;
    e.kind = kind;
    e.tag  = tag;
    expect_q.push_back(e);
  endfunction

  // Decides what the receiver must do with a packet that leaves the ring
  function automatic void classify(pkt_bits_t p, bit hdr_hit, bit pay_hit);
    hdr_t                h;
    logic         [63:0] plain;
    rsp_payload_t        r;
    int                  t;
    if (hdr_hit) begin
      expect_outcome(OutHecBad, -1);
      model_hec_bad++;
      return;
    end
    if (pay_hit) begin
      expect_outcome(OutCrcBad, -1);
      model_crc_bad++;
      return;
    end
    void'(parse(p, h, plain));
    r = plain;
    t = int'(h.tag);
    case (h.kind)
      KindIdle: begin
      end
      KindResponse: begin
        if (r.status.final_rsp) begin
          if (mirror[t].bcast && fields_match(mirror[t], h, 0)) begin
            expect_outcome(OutAck, t);
            mirror[t].acks_left--;
            if (mirror[t].acks_left == 0) mirror[t].waiting = 0;
          end else if (!mirror[t].bcast && fields_match(mirror[t], h, 1)) begin
            expect_outcome(OutFinal, t);
            mirror[t].waiting = 0;
          end else begin
            expect_outcome(OutStale, t);
            model_stale++;
          end
        end
      end
      KindRequest: begin
        if (!mirror[t].bcast && fields_match(mirror[t], h, 1)) begin
          expect_outcome(OutUnserved, t);
        end else begin
          expect_outcome(OutStale, t);
          model_stale++;
        end
      end
      default: begin
        if (mirror[t].bcast && fields_match(mirror[t], h, 1)) begin
          expect_outcome(OutBroadcast, t);
        end else begin
          expect_outcome(OutStale, t);
          model_stale++;
        end
      end
    endcase
  endfunction

  // One bit is flipped in one packet in ten once the receiver is in SYNC.
  // A node keeps a copy of every answer and sends it again when it was hit.
  function automatic void emit(pkt_bits_t p, bit keep_copy);
    bit hdr_hit;
    bit pay_hit;
    int pos;
    pkt_bits_t sent;
    hdr_hit = 0;
    pay_hit = 0;
    sent = p;

    // The HEC generator shifted inside header and HEC passes the HEC, and
    // only the CRC-16 over the header, kind bits included, can catch it
    if (escape_on && traffic_on && keep_copy && $urandom_range(0, 5) == 0) begin
      sent[127:80] ^= 48'h107 << $urandom_range(0, 39);
      if (sent[87:80] != ref_hec(sent[127:88])) fail("escape pattern broke the HEC");
      pay_hit = 1;
      escaped++;
      insert_q.push_back(p);
    end else if (traffic_on && $urandom_range(0, 9) == 0) begin
      pos = $urandom_range(0, PktBytes - 1);
      sent[8*(PktBytes-pos)-1-$urandom_range(0, 7)] ^= 1'b1;
      hdr_hit = (pos < 6);
      pay_hit = (pos >= 6);
      corrupted++;
      if (keep_copy) insert_q.push_back(p);
    end
    classify(sent, hdr_hit, pay_hit);
    for (int i = 0; i < PktBytes; i++) out_q.push_back(sent[8*(PktBytes-i)-1-:8]);
  endfunction

  // A request turned into a response with its request check bytes kept, as
  // a node would send it that flipped the kind and fixed only the HEC. The
  // CRC-16 over the kind bits must reject it.
  function automatic void emit_request_as_response(pkt_bits_t p);
    pkt_bits_t sent;
    hdr_t      request_hdr;
    hdr_t      response_hdr;
    sent = p;
    sent[127:126] ^= 2'b11;
    sent[87:80] ^= 8'h5F;
    request_hdr  = p[127:88];
    response_hdr = sent[127:88];
    if (!checks_good(p) || request_hdr.kind != KindRequest) fail("no good request to turn");
    if (response_hdr.kind != KindResponse) fail("kind flip did not give a response");
    if (sent[87:80] != ref_hec(response_hdr)) fail("request as response has a bad HEC");
    kind_swapped++;
    classify(sent, 0, 1);
    for (int i = 0; i < PktBytes; i++) out_q.push_back(sent[8*(PktBytes-i)-1-:8]);
  endfunction

  function automatic void ring_packet(pkt_bits_t p);
    hdr_t             h;
    logic      [63:0] plain;
    pkt_t             want;
    pkt_bits_t        rsp;
    int               t;
    word_t            data;

    // Transmitter format and order
    if (!parse(p, h, plain)) fail($sformatf("transmitter packet %032h fails its checks", p));
    if (h.kind == KindIdle) begin
      if (h != '0 || plain != '0) fail("idle packet with nonzero content");
      busy_run = 0;
      if (flush_expect > 0) flush_expect--;
    end else begin
      busy_run++;
      if (busy_run >= IdleMin) fail($sformatf("%0d packets in a row without an idle", busy_run));
      if (flush_expect > 0) fail("engine packet sent during a flush");
      // The flush takes FLUSH_LEN whole slots from the next slot start on
      if (ring_count >= flush_from && ring_count <= flush_from + FlushLen) begin
        if (ring_count != flush_from && ring_count != flush_from + FlushLen) begin
          fail($sformatf("engine packet %0d sent during a flush from %0d", ring_count, flush_from));
        end
        flush_engine++;
      end
      if (offered_q.size() == 0) begin
        fail("packet sent that was never taken");
      end else begin
        want = offered_q.pop_front();
        if (want.hdr != h || want.payload != plain) fail("sent packet differs from the one taken");
      end
    end

    ring_count++;
    t = int'(h.tag);
    case (h.kind)
      KindIdle: begin
        if (insert_q.size() != 0) begin
          emit(insert_q.pop_front(), 1);
        end else begin
          emit(p, 0);
        end
      end
      KindRequest: begin
        if (!h.retry || !mirror[t].waiting) begin
          mirror[t].waiting = 1;
          mirror[t].bcast = 0;
          mirror[t].hdr = h;
          mirror[t].id = ring_id[t];
        end
        if (!h.retry && $urandom_range(0, 9) == 0) begin
          emit(p, 1);
        end else begin
          data = $urandom();
          chosen_data[mirror[t].id] = data;
          h.kind = KindResponse;
          rsp = build(h, final_payload(data));
          if (kind_swap_on && $urandom_range(0, 3) == 0) begin
            emit_request_as_response(p);
            insert_q.push_back(rsp);
          end else if ($urandom_range(0, 4) == 0) begin
            // Answered PENDING now, FINAL later in an idle slot
            emit(build(h, '0), 0);
            insert_q.push_back(rsp);
          end else if ($urandom_range(0, 9) == 0) begin
            // A FINAL that differs from the waiting tag in one field, then
            // the right one later
            hdr_t w;
            w = h;
            case ($urandom_range(
                0, 4
            ))
              0: w.seq = w.seq + seq_t'(1);
              1: w.node = w.node ^ node_t'(1 << $urandom_range(0, 5));
              2: w.host = w.host ^ host_t'($urandom_range(1, 3));
              3: w.op = pkt_op_e'(w.op ^ 2'($urandom_range(1, 3)));
              default: w.addr = w.addr ^ reg_addr_t'(1 << $urandom_range(0, 15));
            endcase
            emit(build(w, final_payload(data)), 0);
            insert_q.push_back(rsp);
          end else begin
            emit(rsp, 1);
          end
          if ($urandom_range(0, 5) == 0) insert_q.push_back(rsp);
          // A response that differs from the tag in one field
          if ($urandom_range(0, 9) == 0) begin
            case ($urandom_range(
                0, 4
            ))
              0: h.seq = h.seq + seq_t'(1);
              1: h.node = h.node ^ node_t'(1 << $urandom_range(0, 5));
              2: h.host = h.host ^ host_t'($urandom_range(1, 3));
              3: h.op = pkt_op_e'(h.op ^ 2'($urandom_range(1, 3)));
              default: h.addr = h.addr ^ reg_addr_t'(1 << $urandom_range(0, 15));
            endcase
            insert_q.push_back(build(h, final_payload(data)));
          end
        end
      end
      KindBroadcast: begin
        int members;
        mirror[t].waiting = 1;
        mirror[t].bcast = 1;
        mirror[t].hdr = h;
        members = $urandom_range(1, 3);
        mirror[t].acks_left = members;
        tags[t].acks_left = members;
        emit(p, 0);
        for (int m = 0; m < members; m++) begin
          hdr_t a;
          a = h;
          a.kind = KindResponse;
          a.node = node_t'(m * 17 + t);
          insert_q.push_back(build(a, final_payload('0)));
        end
      end
      default: fail("transmitter sent a response");
    endcase
  endfunction

  // Hunts the transmitter stream once, after which it stays aligned
  task automatic ring_byte(byte_t b);
    if (!ring_locked) begin
      hunt_window = {hunt_window[39:0], b};
      if (hunt_window[7:0] == ref_hec(hunt_window[47:8]) && hunt_window[47:8] == '0) begin
        ring_locked = 1;
        ring_pos = 6;
        ring_pkt = '0;
        ring_pkt[127:80] = hunt_window;
        repeat (RingDelay) out_q.push_back(8'h00);
      end
      return;
    end
    ring_pkt[8*(PktBytes-ring_pos)-1-:8] = b;
    ring_pos++;
    if (ring_pos == PktBytes) begin
      ring_packet(ring_pkt);
      ring_pos = 0;
    end
  endtask

  // ===========================================================================
  // Receiver outcomes against the model
  // ===========================================================================

  function automatic void check_outcome(outcome_e kind, int tag);
    expect_t e;
    if (expect_q.size() == 0) begin
      fail($sformatf("receiver reported %s with nothing expected", kind.name()));
      return;
    end
    e = expect_q.pop_front();
    if (e.kind != kind || (tag >= 0 && e.tag != tag)) begin
      fail($sformatf(
           "receiver reported %s tag %0d, model expected %s tag %0d",
           kind.name(),
           tag,
           e.kind.name(),
           e.tag
           ));
    end
  endfunction

  function automatic void sample_receiver();
    if (hec_bad) check_outcome(OutHecBad, -1);
    if (crc_bad) check_outcome(OutCrcBad, -1);
    if (stale) check_outcome(OutStale, -1);
    if (unserved && !(evt_valid && evt.kind == RxUnserved)) fail("unserved pulse without event");
    if (evt_valid) begin
      model_events++;
      case (evt.kind)
        RxFinal:    check_outcome(OutFinal, int'(evt.hdr.tag));
        RxAck:      check_outcome(OutAck, int'(evt.hdr.tag));
        RxUnserved: check_outcome(OutUnserved, int'(evt.hdr.tag));
        default:    check_outcome(OutBroadcast, int'(evt.hdr.tag));
      endcase
      engine_event();
    end
    if (sync_lost) fail("receiver lost SYNC");
  endfunction

  // ===========================================================================
  // Cycle loop
  // ===========================================================================

  // ===========================================================================
  // Repeated register data and a byte slip
  // ===========================================================================

  // Unscrambled, this write data holds a good header at byte 6
  localparam word_t FalseData = 32'h0000_00F5;

  int   fp_sent;
  hdr_t fp_hdr      [int];
  int   fp_reported [int];
  int   fp_report_at[int];
  int   fp_bad_at   [$];

  // Packet n is a write request whose tag waits for it, so the receiver
  // reports it unserved when it frames the packet at the true phase
  function automatic hdr_t fp_header(int n);
    hdr_t h;
    h      = '0;
    h.kind = KindRequest;
    h.node = node_t'(n * 5);
    h.tag  = tag_t'(n);
    h.host = host_t'(n % 3);
    h.op   = PktWrite;
    h.seq  = seq_t'(n);
    h.addr = reg_addr_t'(n);
    return h;
  endfunction

  // One packet, with byte drop_at left out when it is 1 to 15
  task automatic fp_packet(int drop_at);
    hdr_t        h;
    logic [63:0] plain;
    pkt_bits_t   p;
    h     = fp_header(fp_sent);
    plain = {FalseData, 32'h0};
    if (serial_check(plain[63:24]) != plain[23:16]) fail("write data holds no good header");
    p = build(h, plain);
    fp_hdr[fp_sent] = h;
    for (int i = 0; i < PktBytes; i++) begin
      if (i == drop_at) continue;
      @(negedge clk);
      if (i == 0) begin
        tags[int'(h.tag)].waiting = 1;
        tags[int'(h.tag)].bcast   = 0;
        tags[int'(h.tag)].hdr     = h;
        publish_view();
      end
      rx_data = p[8*(PktBytes-i)-1-:8];
    end
    fp_sent++;
  endtask

  function automatic byte_t serial_check(logic [39:0] bits);
    byte_t r;
    r = 8'h00;
    for (int i = 39; i >= 0; i--) begin
      r = {r[6:0], 1'b0} ^ ((r[7] ^ bits[i]) ? 8'h07 : 8'h00);
    end
    return r ^ 8'h55;
  endfunction

  // Every packet from first to last reported once, none before first
  function automatic int fp_first_after(int from, int upto);
    for (int n = from; n <= upto; n++) begin
      if (fp_reported.exists(n)) return n;
    end
    return -1;
  endfunction

  task automatic fp_check_run(string what, int from, int first, int last);
    int limit;
    limit = from + int'(DeltaDefault);
    if (first < 0 || first > limit) begin
      fail($sformatf("%s: first packet framed is %0d, limit %0d (DELTA+1 packet times)", what,
                     first, limit));
      return;
    end
    $display("NOTE    %s: first packet framed %0d packet times after the disturbance", what,
             first - from + 1);
    for (int n = first; n <= last; n++) begin
      if (!fp_reported.exists(n)) fail($sformatf("%s: packet %0d not framed after SYNC", what, n));
    end
  endtask

  // Receiver reports: only unserved events with a header that was sent
  task automatic fp_monitor();
    fork
      forever begin
        @(posedge clk);
        #0.1;
        if (evt_valid) begin
          int n;
          n = int'(evt.hdr.addr);
          if (evt.kind != RxUnserved || !fp_hdr.exists(n) || evt.hdr != fp_hdr[n]) begin
            fail($sformatf("receiver reported %s with header %010h, which was never sent",
                           evt.kind.name(), evt.hdr));
          end else if (fp_reported.exists(n)) begin
            fail($sformatf("packet %0d reported twice", n));
          end else begin
            fp_reported[n]  = 1;
            fp_report_at[n] = cycle;
          end
        end
        if (hec_bad || crc_bad || stale) fp_bad_at.push_back(cycle);
        cycle++;
      end
    join_none
  endtask

  task automatic run_false_phase();
    int slip_index;
    int first;
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n   = 1'b1;
    fp_sent = 0;
    fp_monitor();

    // From reset
    repeat (30) fp_packet(-1);
    first = fp_first_after(0, 29);
    fp_check_run("from reset", 0, first, 27);

    // A byte dropped from bytes 1 to 5 of one request, 16 packets after it
    for (int trial = 0; trial < 10; trial++) begin
      int position;
      int bad_after;
      position = 1 + trial % 5;
      repeat (8) fp_packet(-1);
      fp_bad_at.delete();
      slip_index = fp_sent;
      fp_packet(position);
      repeat (16) fp_packet(-1);
      repeat (2) fp_packet(-1);
      first = fp_first_after(slip_index + 1, slip_index + 16);

      // Nothing bad or stale is framed once SYNC has returned
      bad_after = 0;
      if (first >= 0) begin
        foreach (fp_bad_at[i]) bad_after += (fp_bad_at[i] > fp_report_at[first]);
      end
      fp_check_run($sformatf("byte %0d dropped", position), slip_index + 1, first,
                   slip_index + 16);
      for (int n = slip_index - 8; n < slip_index; n++) begin
        if (!fp_reported.exists(n)) fail($sformatf("packet %0d before the slip not framed", n));
      end
      if (bad_after != 0) begin
        fail($sformatf("byte %0d dropped: %0d bad or stale packets framed after SYNC returned",
                       position, bad_after));
      end
    end
    if (rx_state != DelinSync) fail("receiver not in SYNC at the end");
  endtask

  // ===========================================================================
  // A packet that starts as the lock moves
  // ===========================================================================

  // At DELTA 1, seven bytes of garbage between two packets put the packets
  // seven bytes later. The old phase fails at its second bad header, when
  // the new phase is ready, and the lock moves in the cycle that byte 0 of
  // the second packet after the garbage arrives.
  task automatic run_move_start();
    int moved_at_first;
    int start_index;
    rst_n     = 1'b0;
    delta_cfg = 4'd1;
    repeat (5) @(negedge clk);
    rst_n   = 1'b1;
    fp_sent = 0;
    fp_monitor();
    moved_at_first = 0;
    fork
      forever begin
        @(posedge clk);
        #0.1;
        if (u_rx.lock_moved && u_rx.byte_index == '0) moved_at_first++;
      end
    join_none

    repeat (12) fp_packet(-1);
    for (int trial = 0; trial < 6; trial++) begin
      repeat (7) begin
        @(negedge clk);
        rx_data = 8'hA5;
      end
      start_index = fp_sent + 1;
      repeat (8) fp_packet(-1);
      if (!fp_reported.exists(start_index)) begin
        fail($sformatf("trial %0d: the packet that starts as the lock moves was not framed",
                       trial));
      end
      for (int n = start_index + 1; n < fp_sent - 1; n++) begin
        if (!fp_reported.exists(n)) fail($sformatf("trial %0d: packet %0d not framed", trial, n));
      end
    end
    if (moved_at_first != 6) begin
      fail($sformatf("the lock moved at byte 0 of a packet %0d times in 6 trials", moved_at_first));
    end
    if (rx_state != DelinSync) fail("receiver not in SYNC at the end");
  endtask

  int flush_at;

  initial begin
    errors = 0;
    cycle = 0;
    created = 0;
    completed = 0;
    next_seq = '0;
    next_id = 0;
    traffic_on = 0;
    ring_locked = 0;
    hunt_window = '0;
    busy_run = 0;
    ring_count = 0;
    flush_from = 1 << 30;
    flush_engine = 0;
    flush_expect = 0;
    model_hec_bad = 0;
    model_crc_bad = 0;
    model_stale = 0;
    model_events = 0;
    corrupted = 0;
    escaped = 0;
    escape_on = $test$plusargs("HEC_ESCAPE");
    kind_swap_on = $test$plusargs("KIND_SWAP");
    kind_swapped = 0;
    flush_at = 0;
    foreach (tags[t]) tags[t].waiting = 0;
    foreach (mirror[t]) mirror[t].waiting = 0;
    publish_view();
    rst_n = 1'b0;
    pkt_valid = 1'b0;
    pkt = '0;
    flush = 1'b0;
    rx_data = '0;
    delta_cfg = DeltaDefault;
    check_model();

    if ($test$plusargs("FALSE_PHASE") || $test$plusargs("MOVE_START")) begin
      if ($test$plusargs("MOVE_START")) run_move_start();
      else run_false_phase();
      if (errors == 0) begin
        $display("TEST PASSED");
      end else begin
        $display("TEST FAILED");
        $error("%0d errors", errors);
      end
      $finish;
    end

    repeat (5) begin
      @(negedge clk);
      if (tx_data !== 8'h00) fail("transmitter byte not zero in reset");
      if (pkt_ready !== 1'b0) fail("transmitter ready in reset");
    end
    rst_n = 1'b1;

    // Flush first, as the recovery manager does after reset
    @(negedge clk);
    flush = 1'b1;
    flush_expect = FlushLen;
    @(negedge clk);
    flush = 1'b0;

    while (cycle < WatchdogCycles) begin
      @(posedge clk);
      cycle++;

      // Sampled at the edge, before this edge's updates are seen
      if (pkt_valid && pkt_ready) begin
        offered_q.push_back(send_q.pop_front());
        ring_id[int'(pkt.hdr.tag)] = tags[int'(pkt.hdr.tag)].id;
      end
      if (rst_n) begin
        sample_receiver();
        ring_byte(tx_data);
      end

      @(negedge clk);
      rx_data = (out_q.size() != 0) ? out_q.pop_front() : 8'h00;
      if (rx_state == DelinSync) traffic_on = 1;
      if (traffic_on && created < Transactions && $urandom_range(0, 3) == 0) begin
        create_transaction();
      end
      publish_view();
      pkt_valid = (send_q.size() != 0);
      pkt = pkt_valid ? send_q[0] : '0;

      // A flush in mid-traffic
      if (created == Transactions / 2 && flush_at == 0) begin
        flush_at = cycle;
        flush = 1'b1;
        flush_from = ring_count + 1;
      end else begin
        flush = 1'b0;
      end
      if (flush_at == cycle - 1) begin
        if (!flush_busy) fail("flush_busy not raised after the flush pulse");
      end

      if (created == Transactions && completed == created && insert_q.size() == 0
          && expect_q.size() == 0 && out_q.size() <= RingDelay + 2 * PktBytes) begin
        break;
      end
    end

    if (cycle >= WatchdogCycles) fail("watchdog expired");

    // Every transaction ends exactly once
    foreach (done_count[id]) begin
      if (done_count[id] != 1)
        fail($sformatf("transaction %0d ended %0d times", id, done_count[id]));
    end
    $display("NOTE    %0d transactions, %0d events, %0d packets hit, %0d stale, %0d cycles",
             created, model_events, corrupted, model_stale, cycle);
    $display("NOTE    bad headers %0d, bad payloads %0d, headers past the HEC %0d", model_hec_bad,
             model_crc_bad, escaped);
    if (escape_on && escaped < 20) fail($sformatf("only %0d headers corrupted past the HEC", escaped));
    if (kind_swap_on) begin
      $display("NOTE    requests sent as responses %0d", kind_swapped);
      if (kind_swapped < 20) fail($sformatf("only %0d requests sent as responses", kind_swapped));
    end
    if (flush_engine > 1) fail("flush shorter than FLUSH_LEN");
    if (created != Transactions || completed != created) fail("not every transaction completed");
    if (model_hec_bad == 0 || model_crc_bad == 0 || model_stale == 0)
      fail("an error class was not exercised");

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $error("%0d errors", errors);
    end
    $finish;
  end

endmodule

/* verilator lint_on UNUSEDSIGNAL */
