// =============================================================================
// mpsn_node_smoke_tb.sv : directed smoke test of one ring node
// =============================================================================

module mpsn_node_smoke_tb;

  timeunit 1ps; timeprecision 1ps;

  import mpsn_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int CorePeriod = 2222;
  localparam int InstPeriod = 8888;
  localparam int WatchdogMax = 20000;
  localparam int AnswerWait = 600;
  localparam node_t NodeId = 6'd5;
  localparam int NodeLatency = 2;
  localparam int TrafficPkts = 10;

  typedef logic [8*PktBytes-1:0] pkt_bytes_t;

  // ===========================================================================
  // Clocks, reset and the node
  // ===========================================================================

  logic                 clk;
  logic                 rst_n;
  logic                 inst_clk;
  logic                 inst_rst_n;
  byte_t                ring_in;
  byte_t                ring_out;
  logic                 inst_req;
  logic                 inst_write;
  logic  [InstRegW-1:0] inst_addr;
  word_t                inst_wdata;
  logic                 inst_ack;
  word_t                inst_rdata;
  logic                 inst_side_effect;

  initial begin
    clk = 1'b0;
    forever #(CorePeriod / 2) clk = !clk;
  end

  initial begin
    inst_clk = 1'b0;
    #1300;
    forever #(InstPeriod / 2) inst_clk = !inst_clk;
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
  // Instrument
  // ===========================================================================

  // Registers at InstClearOnRead clear when read and flag the side effect
  localparam logic [InstRegW-1:0] InstClearOnRead = 15'h0100;

  word_t inst_mem      [logic [InstRegW-1:0]];
  int    inst_writes   [logic [InstRegW-1:0]];
  int    inst_accesses;
  int    ack_delay;
  bit    inst_hold;

  initial begin
    inst_hold        = 1'b0;
    inst_ack         = 1'b0;
    inst_rdata       = '0;
    inst_side_effect = 1'b0;
    inst_accesses    = 0;
    ack_delay        = 0;
  end

  function automatic word_t inst_value(logic [InstRegW-1:0] addr);
    return inst_mem.exists(addr) ? inst_mem[addr] : '0;
  endfunction

  always @(posedge inst_clk) begin
    inst_ack         <= 1'b0;
    inst_side_effect <= 1'b0;
    if (inst_req && !inst_ack && !inst_hold) begin
      if (ack_delay == 0) begin
        inst_ack      <= 1'b1;
        inst_accesses <= inst_accesses + 1;
        ack_delay     <= $urandom_range(3, 0);
        if (inst_write) begin
          inst_mem[inst_addr] = inst_wdata;
          if (inst_writes.exists(inst_addr)) begin
            inst_writes[inst_addr] = inst_writes[inst_addr] + 1;
          end else begin
            inst_writes[inst_addr] = 1;
          end
        end else begin
          inst_rdata <= inst_value(inst_addr);
          if (inst_addr == InstClearOnRead) begin
            inst_side_effect <= 1'b1;
            inst_mem[inst_addr] = '0;
          end
        end
      end else begin
        ack_delay <= ack_delay - 1;
      end
    end
  end

  function automatic int write_count(logic [InstRegW-1:0] addr);
    return inst_writes.exists(addr) ? inst_writes[addr] : 0;
  endfunction

  // ===========================================================================
  // Packets
  // ===========================================================================

  function automatic hdr_t make_hdr(kind_e kind, node_t node, tag_t tag, host_t host, pkt_op_e op,
                                    logic retry, seq_t seq, reg_addr_t addr);
    hdr_t h;
    h.kind  = kind;
    h.node  = node;
    h.tag   = tag;
    h.host  = host;
    h.op    = op;
    h.retry = retry;
    h.seq   = seq;
    h.addr  = addr;
    return h;
  endfunction

  function automatic pkt_bytes_t make_pkt(hdr_t h, logic [8*PayloadBytes-1:0] plain);
    logic [              15:0] seed;
    logic [8*PayloadBytes-1:0] wire_payload;
    seed         = crc16_hdr(h);
    wire_payload = plain ^ scramble_key(seed);
    return {h, hec_of(h), wire_payload, crc16_payload(seed, wire_payload)};
  endfunction

  function automatic logic [8*PayloadBytes-1:0] rsp_plain(logic final_rsp, node_code_e code,
                                                          logic effect, logic replay, word_t data);
    rsp_status_t status;
    status             = '0;
    status.final_rsp   = final_rsp;
    status.code        = code;
    status.side_effect = effect;
    status.replay      = replay;
    return {status, 8'h00, data, 16'h0000};
  endfunction

  function automatic hdr_t as_response(hdr_t h);
    hdr_t r;
    r      = h;
    r.kind = KindResponse;
    return r;
  endfunction

  function automatic byte_t pkt_byte(pkt_bytes_t p, int index);
    return p[8*PktBytes-1-8*index-:8];
  endfunction

  function automatic bit crc_ok(pkt_bytes_t p);
    hdr_t                      h;
    logic [8*PayloadBytes-1:0] wire_payload;
    h            = p[8*PktBytes-1-:8*HdrBytes];
    wire_payload = p[8*PayloadBytes+15:16];
    return crc16_payload(crc16_hdr(h), wire_payload) == p[15:0];
  endfunction

  function automatic bit hec_ok(pkt_bytes_t p);
    return hec_of(p[8*PktBytes-1-:8*HdrBytes]) == pkt_byte(p, HdrBytes);
  endfunction

  // ===========================================================================
  // Checks
  // ===========================================================================

  int failures;
  int cycle;

  task automatic check(bit condition, string what);
    if (!condition) begin
      failures++;
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  // ===========================================================================
  // Ring driver and monitor
  // ===========================================================================

  pkt_bytes_t tx_queue       [          $];
  pkt_bytes_t rx_pkts        [          $];
  int         rx_cycles      [          $];
  int         tx_cycles      [pkt_bytes_t];
  pkt_bytes_t tx_by_cycle    [int];
  pkt_bytes_t tx_current;
  pkt_bytes_t rx_current;
  int         tx_index;
  int         index_hist1;
  int         index_hist2;
  int         rx_start_cycle;
  bit         running;

  localparam pkt_bytes_t IdlePkt = 128'h0000000000555444D71314C971200068;

  initial begin
    ring_in     = '0;
    running     = 1'b0;
    tx_index    = 0;
    index_hist1 = -1;
    index_hist2 = -1;
    cycle       = 0;
  end

  always @(negedge clk) begin
    cycle++;
    if (running) begin
      // Sample the byte driven two cycles earlier
      if (index_hist2 >= 0) begin
        if (index_hist2 == 0) begin
          rx_start_cycle = cycle;
        end
        rx_current[8*PktBytes-1-8*index_hist2-:8] = ring_out;
        if (index_hist2 == PktBytes - 1) begin
          rx_pkts.push_back(rx_current);
          rx_cycles.push_back(rx_start_cycle);
        end
      end
      index_hist2 = index_hist1;
      index_hist1 = tx_index;

      if (tx_index == 0) begin
        tx_current = (tx_queue.size() != 0) ? tx_queue.pop_front() : IdlePkt;
        tx_cycles[tx_current] = cycle;
        tx_by_cycle[cycle]    = tx_current;
      end
      ring_in  = pkt_byte(tx_current, tx_index);
      tx_index = (tx_index + 1) % PktBytes;
    end
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle > WatchdogMax) begin
      $display("ERROR: watchdog after %0d cycles", cycle);
      $display("TEST FAILED");
      $fatal(1, "watchdog");
    end
  end

  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  // Wait for an exact packet on the ring output from list position mark on
  task automatic expect_pkt(pkt_bytes_t want, int mark, string what, output int position);
    int waited;
    position = -1;
    waited   = 0;
    while ((position < 0) && (waited < AnswerWait)) begin
      for (int i = mark; i < rx_pkts.size(); i++) begin
        if ((position < 0) && (rx_pkts[i] === want)) begin
          position = i;
        end
      end
      if (position < 0) begin
        @(negedge clk);
        waited++;
      end
    end
    check(position >= 0, $sformatf("%s: %032h not seen", what, want));
    if (position >= 0) begin
      $display("NOTE    cycle %0d: %s seen", cycle, what);
    end
  endtask

  // Wait for a packet whose first six bytes match
  task automatic expect_header(pkt_bytes_t want, int mark, string what, output pkt_bytes_t got);
    int waited;
    bit found;
    found  = 1'b0;
    waited = 0;
    got    = '0;
    while (!found && (waited < AnswerWait)) begin
      for (int i = mark; i < rx_pkts.size(); i++) begin
        if (!found && (rx_pkts[i][8*PktBytes-1-:48] === want[8*PktBytes-1-:48])) begin
          found = 1'b1;
          got   = rx_pkts[i];
        end
      end
      if (!found) begin
        @(negedge clk);
        waited++;
      end
    end
    check(found, $sformatf("%s: header %012h not seen", what, want[8*PktBytes-1-:48]));
  endtask

  function automatic int count_header(pkt_bytes_t want, int mark);
    int n;
    n = 0;
    for (int i = mark; i < rx_pkts.size(); i++) begin
      if (rx_pkts[i][8*PktBytes-1-:48] === want[8*PktBytes-1-:48]) begin
        n++;
      end
    end
    return n;
  endfunction

  function automatic int count_pkt(pkt_bytes_t want, int mark);
    int n;
    n = 0;
    for (int i = mark; i < rx_pkts.size(); i++) begin
      if (rx_pkts[i] === want) begin
        n++;
      end
    end
    return n;
  endfunction

  // One request answered in place with the given payload
  task automatic transact_final(hdr_t h, logic [8*PayloadBytes-1:0] req_payload,
                                logic [8*PayloadBytes-1:0] answer, string what);
    int mark;
    int position;
    mark = rx_pkts.size();
    tx_queue.push_back(make_pkt(h, req_payload));
    expect_pkt(make_pkt(as_response(h), answer), mark, what, position);
  endtask

  // One request answered PENDING in place and then by an inserted FINAL
  task automatic transact_pending(hdr_t h, logic [8*PayloadBytes-1:0] req_payload,
                                  logic [8*PayloadBytes-1:0] answer, string what);
    int mark;
    int pending_at;
    int final_at;
    mark = rx_pkts.size();
    tx_queue.push_back(make_pkt(h, req_payload));
    expect_pkt(make_pkt(as_response(h), '0), mark, {what, " PENDING"}, pending_at);
    expect_pkt(make_pkt(as_response(h), answer), mark, {what, " FINAL"}, final_at);
    check(final_at > pending_at, {what, ": FINAL before PENDING"});
  endtask

  function automatic int find_pkt(pkt_bytes_t want);
    for (int i = 0; i < rx_pkts.size(); i++) begin
      if (rx_pkts[i] === want) begin
        return i;
      end
    end
    return -1;
  endfunction

  // A write whose FINAL meets alternating traffic and idles. The packet that
  // follows the displaced one must keep two cycles when an idle was displaced,
  // and must be delayed by one packet otherwise.
  task automatic insert_amid_traffic(seq_t seq, reg_addr_t addr, int pairs);
    hdr_t       h;
    pkt_bytes_t traffic;
    pkt_bytes_t displaced;
    pkt_bytes_t behind;
    int         mark;
    int         position;
    int         final_at;
    int         start;
    int         behind_at;
    h    = make_hdr(KindRequest, NodeId, 4'd0, 2'd2, PktWrite, 1'b0, seq, addr);
    mark = rx_pkts.size();
    tx_queue.push_back(make_pkt(h, {16'h0, addr, 32'h0}));
    for (int i = 0; i < pairs; i++) begin
      traffic =
          make_pkt(make_hdr(KindRequest, 6'd9, 4'(i), 2'd1, PktWrite, 1'b0, seq, addr), {i, 32'h0});
      tx_queue.push_back(traffic);
      tx_queue.push_back(IdlePkt);
    end
    expect_pkt(make_pkt(as_response(h), rsp_plain(1'b1, NodeOk, 1'b0, 1'b0, '0)), mark, $sformatf(
               "write %04h FINAL", addr), final_at);
    wait_cycles(PktBytes * (2 * pairs + 4));
    if (final_at >= 0) begin
      start     = rx_cycles[final_at];
      displaced = tx_by_cycle[start-NodeLatency];
      behind    = tx_by_cycle[start-NodeLatency+PktBytes];
      if (behind != IdlePkt) begin
        behind_at = find_pkt(behind);
        check(behind_at >= 0, "packet behind the insertion lost");
        if (behind_at >= 0) begin
          check(
              rx_cycles[behind_at] - tx_cycles[behind] ==
                ((displaced == IdlePkt) ? NodeLatency : NodeLatency + PktBytes),
              $sformatf(
              "latency %0d behind an insertion over %s",
              rx_cycles[behind_at] - tx_cycles[behind],
              (displaced == IdlePkt) ? "an idle" : "traffic"
              ));
        end
      end
      $display("NOTE    insertion over %s", (displaced == IdlePkt) ? "an idle" : "traffic");
    end
    check(inst_value(addr[InstRegW-1:0]) == 32'(addr), "write amid traffic not applied");
  endtask

  // Host 1 reads RECORD[0], which a read by another host leaves as it is
  task automatic check_record0(seq_t seq, word_t want, string what);
    hdr_t h;
    h = make_hdr(KindRequest, NodeId, 4'd9, 2'd1, PktRead, 1'b0, seq, 16'h8010);
    transact_final(h, '0, rsp_plain(1'b1, NodeOk, 1'b0, 1'b0, want), what);
  endtask

  function automatic word_t record_word(logic done, seq_t seq);
    return {23'h0, 1'b1, done, seq};
  endfunction

  // ===========================================================================
  // Worked vectors
  // ===========================================================================

  task automatic check_vectors();
    hdr_t       h2;
    hdr_t       h5;
    hdr_t       h6;
    hdr_t       h7;
    pkt_bytes_t bent;
    pkt_bytes_t marked;
    h2 = make_hdr(KindRequest, 6'd5, 4'd3, 2'd0, PktWrite, 1'b0, 7'd5, 16'h0010);
    h5 = make_hdr(KindResponse, 6'd63, 4'd15, 2'd1, PktRead, 1'b1, 7'd127, 16'h8000);
    h6 = make_hdr(KindBroadcast, 6'd2, 4'd7, 2'd2, PktWrite, 1'b0, 7'd9, 16'h0123);
    h7 = make_hdr(KindRequest, 6'd9, 4'd0, 2'd0, PktCas, 1'b0, 7'd33, 16'h0042);
    check(make_pkt('0, '0) == 128'h0000000000555444D71314C971200068, "vector V1");
    check(make_pkt(h2, {32'h12345678, 32'h0}) == 128'h45310500107F38CAA47AEE521100F5C7,
          "vector V2");
    check(make_pkt(as_response(h2), '0) == 128'h853105001020D426CCF15AB46267C53E, "vector V3");
    check(make_pkt(as_response(h2), rsp_plain(1'b1, NodeOk, 1'b0, 1'b0, '0)
          ) == 128'h8531050010205426CCF15AB4626738BF, "vector V4");
    check(make_pkt(h5, rsp_plain(1'b1, NodeOk, 1'b0, 1'b0, 32'hCAFEF00D)
          ) == 128'hBFF4FF800062C8C31355D4924D3259EF, "vector V5");
    check(make_pkt(h6, {32'h0000ABCD, 32'h0}) == 128'hC2790901239C82A006032D9AF77C1E8B,
          "vector V6");
    check(make_pkt(h7, {32'h10, 32'h11}) == 128'h49022100422B456686BE60D23C12E529, "vector V7");
    check(IdlePkt == make_pkt('0, '0), "idle packet");

    // V2 with header byte 3 corrupted before node 5, converted and marked
    bent = make_pkt(h2, {32'h12345678, 32'h0});
    bent = bent ^ {24'h0, 8'h10, 96'h0};
    marked = bent ^ {KindFlipMask, 32'h0, HecKindFix, 80'h0};
    marked[15:0] = crc16_payload(crc16_hdr(marked[8*PktBytes-1-:8*HdrBytes]),
                                 marked[8*PayloadBytes+15:16]) ^ CrcFailMark;
    check(marked == 128'h85310510102038CAA47AEE521100D4E2, "vector V8");
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    hdr_t       h;
    pkt_bytes_t bad;
    pkt_bytes_t got;
    hdr_t       held;
    int         mark;
    int         position;
    int         accesses;
    int         final_at;
    int         latency;
    int         buffered;
    int         previous;
    pkt_bytes_t traffic  [TrafficPkts];

    failures   = 0;
    previous   = -1;
    // A high start then a fall gives the asynchronous resets an edge to act
    // on, whatever value the random start gave the flops
    rst_n      = 1'b1;
    inst_rst_n = 1'b1;
    #1;
    rst_n      = 1'b0;
    inst_rst_n = 1'b0;

    check_vectors();

    // Reset, then idles until the node is in SYNC
    running = 1'b1;
    wait_cycles(20);
    rst_n      = 1'b1;
    inst_rst_n = 1'b1;
    wait_cycles(16 * 12);
    check(dut.delin_state == DelinSync, "node not in SYNC after idles");

    // Sync op of host 0, proposing sequence 0 and broadcast sequence 0
    h = make_hdr(KindRequest, NodeId, 4'd1, 2'd0, PktSync, 1'b0, 7'd0, 16'h0000);
    transact_final(h, '0, rsp_plain(1'b1, NodeOk, 1'b0, 1'b0, 32'h0000_0100), "sync op");

    // Write, then read back
    h = make_hdr(KindRequest, NodeId, 4'd2, 2'd0, PktWrite, 1'b0, 7'd1, 16'h0010);
    transact_pending(h, {32'h12345678, 32'h0}, rsp_plain(1'b1, NodeOk, 1'b0, 1'b0, '0), "write");
    check(inst_value(15'h0010) == 32'h12345678, "write not applied");
    h = make_hdr(KindRequest, NodeId, 4'd3, 2'd0, PktRead, 1'b0, 7'd2, 16'h0010);
    transact_pending(h, '0, rsp_plain(1'b1, NodeOk, 1'b0, 1'b0, 32'h12345678), "read back");

    // Compare-and-write, match then mismatch
    h = make_hdr(KindRequest, NodeId, 4'd4, 2'd0, PktCas, 1'b0, 7'd3, 16'h0010);
    transact_pending(h, {32'h12345678, 32'hAAAA5555}, rsp_plain(
                     1'b1, NodeOk, 1'b0, 1'b0, 32'h12345678), "cas match");
    check(inst_value(15'h0010) == 32'hAAAA5555, "cas match not applied");
    h = make_hdr(KindRequest, NodeId, 4'd5, 2'd0, PktCas, 1'b0, 7'd4, 16'h0010);
    transact_pending(h, {32'h0, 32'h1}, rsp_plain(1'b1, NodeCasMismatch, 1'b0, 1'b0, 32'hAAAA5555),
                     "cas mismatch");
    check(inst_value(15'h0010) == 32'hAAAA5555, "cas mismatch wrote");

    // Retry of the mismatch, answered from the cache
    accesses = inst_accesses;
    h.retry  = 1'b1;
    transact_final(h, {32'h0, 32'h1}, rsp_plain(1'b1, NodeCasMismatch, 1'b0, 1'b1, 32'hAAAA5555),
                   "cas retry from cache");
    wait_cycles(100);
    check(inst_accesses == accesses, "cached retry reached the instrument");

    // Retry of a write after the register changed is not applied again
    h = make_hdr(KindRequest, NodeId, 4'd6, 2'd0, PktWrite, 1'b0, 7'd5, 16'h0030);
    transact_pending(h, {32'h0BADF00D, 32'h0}, rsp_plain(1'b1, NodeOk, 1'b0, 1'b0, '0), "write 30");
    inst_mem[15'h0030] = 32'h11111111;
    h.retry = 1'b1;
    transact_final(h, {32'h0BADF00D, 32'h0}, rsp_plain(1'b1, NodeOk, 1'b0, 1'b1, '0),
                   "write retry from cache");
    wait_cycles(100);
    check(inst_value(15'h0030) == 32'h11111111, "write retry applied twice");
    check(write_count(15'h0030) == 1, "write 30 count");

    // Node-local registers
    h = make_hdr(KindRequest, NodeId, 4'd7, 2'd0, PktWrite, 1'b0, 7'd6, 16'h8001);
    transact_final(h, {32'h4, 32'h0}, rsp_plain(1'b1, NodeOk, 1'b0, 1'b0, '0), "GROUP_MASK write");
    h = make_hdr(KindRequest, NodeId, 4'd8, 2'd0, PktRead, 1'b0, 7'd7, 16'h8001);
    transact_final(h, '0, rsp_plain(1'b1, NodeOk, 1'b0, 1'b0, 32'h4), "GROUP_MASK read");
    h = make_hdr(KindRequest, NodeId, 4'd9, 2'd0, PktRead, 1'b0, 7'd8, 16'h8000);
    transact_final(h, '0, rsp_plain(1'b1, NodeOk, 1'b0, 1'b0, {16'h0, 8'd1, 2'b00, NodeId}),
                   "NODE_INFO read");
    h = make_hdr(KindRequest, NodeId, 4'd10, 2'd0, PktWrite, 1'b0, 7'd9, 16'h8000);
    transact_final(h, {32'h1, 32'h0}, rsp_plain(1'b1, NodeBadReg, 1'b0, 1'b0, '0),
                   "NODE_INFO write");
    h = make_hdr(KindRequest, NodeId, 4'd11, 2'd0, PktCas, 1'b0, 7'd10, 16'h8001);
    transact_pending(h, {32'h4, 32'h6}, rsp_plain(1'b1, NodeOk, 1'b0, 1'b0, 32'h4),
                     "GROUP_MASK cas");
    h = make_hdr(KindRequest, NodeId, 4'd12, 2'd0, PktRead, 1'b0, 7'd11, 16'h8001);
    transact_final(h, '0, rsp_plain(1'b1, NodeOk, 1'b0, 1'b0, 32'h6), "GROUP_MASK read 2");

    // A payload corrupted upstream leaves with a bad CRC-16 and no effect
    h = make_hdr(KindRequest, NodeId, 4'd13, 2'd0, PktWrite, 1'b0, 7'd12, 16'h0020);
    bad = make_pkt(h, {32'hDEADBEEF, 32'h0});
    bad[8*(PktBytes-9)] = !bad[8*(PktBytes-9)];
    mark = rx_pkts.size();
    tx_queue.push_back(bad);
    expect_header(make_pkt(as_response(h), '0), mark, "corrupted write", got);
    check(hec_ok(got), "corrupted write: HEC of the response");
    check(!crc_ok(got), "corrupted write: response CRC-16 good");
    wait_cycles(AnswerWait);
    check(count_header(make_pkt(as_response(h), '0), mark) == 1, "corrupted write answered");
    check(write_count(15'h0020) == 0, "corrupted write applied");
    h.retry = 1'b1;
    transact_pending(h, {32'hDEADBEEF, 32'h0}, rsp_plain(1'b1, NodeOk, 1'b0, 1'b0, '0),
                     "corrupted write retry");
    check(inst_value(15'h0020) == 32'hDEADBEEF, "retried write not applied");
    h = make_hdr(KindRequest, NodeId, 4'd14, 2'd0, PktRead, 1'b0, 7'd13, 16'h8006);
    transact_final(h, '0, rsp_plain(1'b1, NodeOk, 1'b0, 1'b0, 32'h1), "CRC_ERRORS read");

    // Broadcast to group 2, then its retry
    h    = make_hdr(KindBroadcast, 6'd2, 4'd7, 2'd2, PktWrite, 1'b0, 7'd9, 16'h0123);
    mark = rx_pkts.size();
    tx_queue.push_back(make_pkt(h, {32'h0000ABCD, 32'h0}));
    expect_pkt(make_pkt(h, {32'h0000ABCD, 32'h0}), mark, "broadcast passes", position);
    h.kind = KindResponse;
    h.node = NodeId;
    expect_pkt(make_pkt(h, rsp_plain(1'b1, NodeOk, 1'b0, 1'b0, '0)), mark, "broadcast ack",
               position);
    check(inst_value(15'h0123) == 32'h0000ABCD, "broadcast not applied");
    h.kind  = KindBroadcast;
    h.node  = 6'd2;
    h.retry = 1'b1;
    mark    = rx_pkts.size();
    tx_queue.push_back(make_pkt(h, {32'h0000ABCD, 32'h0}));
    h.kind = KindResponse;
    h.node = NodeId;
    expect_pkt(make_pkt(h, rsp_plain(1'b1, NodeOk, 1'b0, 1'b0, '0)), mark, "broadcast ack again",
               position);
    check(write_count(15'h0123) == 1, "broadcast applied twice");

    // Clear-on-read register through host 1
    inst_mem[InstClearOnRead] = 32'h77;
    h = make_hdr(KindRequest, NodeId, 4'd0, 2'd1, PktRead, 1'b0, 7'd0, {1'b0, InstClearOnRead});
    transact_pending(h, '0, rsp_plain(1'b1, NodeOk, 1'b1, 1'b0, 32'h77), "clear-on-read");
    check(inst_value(InstClearOnRead) == '0, "clear-on-read not cleared");

    // A FINAL inserted ahead of traffic for another node fills the buffer,
    // which delays that traffic by one packet until an idle is dropped
    h    = make_hdr(KindRequest, NodeId, 4'd15, 2'd0, PktWrite, 1'b0, 7'd14, 16'h0040);
    mark = rx_pkts.size();
    tx_queue.push_back(make_pkt(h, {32'h40404040, 32'h0}));
    for (int i = 0; i < TrafficPkts; i++) begin
      traffic[i] = make_pkt(
          make_hdr(KindRequest, 6'd9, 4'(i), 2'd1, PktRead, 1'b0, 7'(40 + i), 16'h0044), '0);
      tx_queue.push_back(traffic[i]);
    end
    expect_pkt(make_pkt(as_response(h), '0), mark, "write 40 PENDING", position);
    expect_pkt(make_pkt(as_response(h), rsp_plain(1'b1, NodeOk, 1'b0, 1'b0, '0)), mark,
               "write 40 FINAL", final_at);
    buffered = 0;
    for (int i = 0; i < TrafficPkts; i++) begin
      expect_pkt(traffic[i], mark, $sformatf("traffic %0d", i), position);
      if (position >= 0) begin
        latency = rx_cycles[position] - tx_cycles[traffic[i]];
        check((latency == NodeLatency) || (latency == NodeLatency + PktBytes), $sformatf(
              "traffic %0d latency %0d", i, latency));
        if (latency == NodeLatency + PktBytes) begin
          buffered++;
        end
        check(position > previous, $sformatf("traffic %0d out of order", i));
        previous = position;
      end
    end
    check(buffered != 0, "insertion buffer never used");
    check(inst_value(15'h0040) == 32'h40404040, "write 40 not applied");

    for (int i = 0; i < 6; i++) begin
      insert_amid_traffic(7'(i), 16'h0050 + 16'(i), 4);
    end

    // Access held in the bridge: a queued request leaves done clear, a sync
    // op waits, and a BUSY refusal is cached and left alone by the completion
    inst_hold = 1'b1;
    h = make_hdr(KindRequest, NodeId, 4'd1, 2'd0, PktWrite, 1'b0, 7'd20, 16'h0080);
    mark = rx_pkts.size();
    tx_queue.push_back(make_pkt(h, {32'h80, 32'h0}));
    expect_pkt(make_pkt(as_response(h), '0), mark, "held write PENDING", position);
    check_record0(7'd10, record_word(1'b0, 7'd20), "RECORD[0] while queued");
    held = h;
    h = make_hdr(KindRequest, NodeId, 4'd2, 2'd0, PktSync, 1'b0, 7'd0, 16'h0005);
    transact_final(h, '0, '0, "sync op while queued");
    check(dut.bcast_records[0].seq == 7'd0 && dut.bcast_records[0].valid,
          "sync op while queued changed the broadcast record");
    h = make_hdr(KindRequest, NodeId, 4'd3, 2'd0, PktWrite, 1'b0, 7'd21, 16'h0084);
    transact_final(h, {32'h84, 32'h0}, rsp_plain(1'b1, NodeBusy, 1'b0, 1'b0, '0), "BUSY");
    check_record0(7'd11, record_word(1'b1, 7'd21), "RECORD[0] after BUSY");
    mark = rx_pkts.size();
    inst_hold = 1'b0;
    expect_pkt(make_pkt(as_response(held), rsp_plain(1'b1, NodeOk, 1'b0, 1'b0, '0)), mark,
               "held write FINAL after BUSY", position);
    check(inst_value(15'h0080) == 32'h80, "held write not applied");
    check_record0(7'd12, record_word(1'b1, 7'd21), "RECORD[0] after a late completion");
    h.retry = 1'b1;
    transact_final(h, {32'h84, 32'h0}, rsp_plain(1'b1, NodeBusy, 1'b0, 1'b1, '0),
                   "BUSY replayed to its retry");
    wait_cycles(100);
    check(write_count(15'h0084) == 0, "refused write applied");
    h = make_hdr(KindRequest, NodeId, 4'd4, 2'd0, PktSync, 1'b0, 7'd0, 16'h0000);
    transact_final(h, '0, rsp_plain(1'b1, NodeOk, 1'b0, 1'b0, record_word(1'b1, 7'd21)),
                   "sync op after the entry freed");

    // A retry that matches the record in sequence number alone is not replayed
    h = make_hdr(KindRequest, NodeId, 4'd5, 2'd0, PktRead, 1'b0, 7'd22, 16'h0010);
    transact_pending(h, '0, rsp_plain(1'b1, NodeOk, 1'b0, 1'b0, 32'hAAAA5555), "read 10");
    h = make_hdr(KindRequest, NodeId, 4'd5, 2'd0, PktWrite, 1'b1, 7'd22, 16'h0010);
    transact_pending(h, {32'h22222222, 32'h0}, rsp_plain(1'b1, NodeOk, 1'b0, 1'b0, '0),
                     "retry with another op");
    check(inst_value(15'h0010) == 32'h22222222, "retry with another op not applied");
    accesses = inst_accesses;
    transact_final(h, {32'h22222222, 32'h0}, rsp_plain(1'b1, NodeOk, 1'b0, 1'b1, '0),
                   "retry with the same op and address");
    h.addr = 16'h0014;
    transact_pending(h, {32'h14141414, 32'h0}, rsp_plain(1'b1, NodeOk, 1'b0, 1'b0, '0),
                     "retry with another address");
    check(inst_value(15'h0014) == 32'h14141414, "retry with another address not applied");
    check(inst_accesses == accesses + 1, "retries of read 10 access count");

    // A sync op drops the response of its host still waiting for insertion.
    // The first FINAL fills the buffer, traffic keeps it full, so the second
    // FINAL waits in its slot.
    h    = make_hdr(KindRequest, NodeId, 4'd6, 2'd2, PktWrite, 1'b0, 7'd30, 16'h0090);
    mark = rx_pkts.size();
    tx_queue.push_back(make_pkt(h, {32'h90, 32'h0}));
    held = make_hdr(KindRequest, NodeId, 4'd7, 2'd0, PktWrite, 1'b0, 7'd23, 16'h0094);
    tx_queue.push_back(make_pkt(held, {32'h94, 32'h0}));
    for (int i = 0; i < 3 * TrafficPkts; i++) begin
      tx_queue.push_back(
          make_pkt(make_hdr(KindRequest, 6'd9, 4'(i), 2'd1, PktRead, 1'b0, 7'(i), 16'h0044), '0));
    end
    expect_pkt(make_pkt(as_response(h), rsp_plain(1'b1, NodeOk, 1'b0, 1'b0, '0)), mark,
               "host 2 FINAL", position);
    wait_cycles(100);
    check(inst_value(15'h0094) == 32'h94, "host 0 write not applied");
    check(dut.u_ring.u_insert.slot_valid_q[0], "host 0 FINAL not waiting");
    h = make_hdr(KindRequest, NodeId, 4'd8, 2'd0, PktSync, 1'b0, 7'd0, 16'h0000);
    tx_queue.push_front(make_pkt(h, '0));
    expect_pkt(make_pkt(
               as_response(h), rsp_plain(1'b1, NodeOk, 1'b0, 1'b0, record_word(1'b1, 7'd23))), mark,
               "sync op over a waiting FINAL", position);
    wait_cycles(PktBytes * (3 * TrafficPkts + 4));
    check(count_pkt(make_pkt(as_response(held), '0), mark) == 1, "host 0 write PENDING");
    check(count_pkt(make_pkt(as_response(held), rsp_plain(1'b1, NodeOk, 1'b0, 1'b0, '0)), mark
          ) == 0, "host 0 write: the FINAL dropped by the sync op was inserted");
    held.retry = 1'b1;
    transact_final(held, {32'h94, 32'h0}, rsp_plain(1'b1, NodeOk, 1'b0, 1'b1, '0),
                   "retry after the sync op");

    // Instrument reset alone: requests are answered INST_RESET, and the
    // refusal is replayed to a retry after the reset ends
    inst_rst_n = 1'b0;
    wait_cycles(40);
    h = make_hdr(KindRequest, NodeId, 4'd1, 2'd0, PktWrite, 1'b0, 7'd15, 16'h0060);
    transact_final(h, {32'h60, 32'h0}, rsp_plain(1'b1, NodeInstReset, 1'b0, 1'b0, '0),
                   "write in instrument reset");
    inst_rst_n = 1'b1;
    wait_cycles(100);
    h.retry = 1'b1;
    transact_final(h, {32'h60, 32'h0}, rsp_plain(1'b1, NodeInstReset, 1'b0, 1'b1, '0),
                   "INST_RESET replayed to its retry");
    wait_cycles(100);
    check(write_count(15'h0060) == 0, "write in instrument reset applied");

    // Ring-side reset: a request for this node passes unconverted, and a
    // retry after the reset finds no record
    rst_n = 1'b0;
    wait_cycles(3);
    h    = make_hdr(KindRequest, NodeId, 4'd2, 2'd0, PktWrite, 1'b0, 7'd16, 16'h0070);
    mark = rx_pkts.size();
    tx_queue.push_back(make_pkt(h, {32'h70, 32'h0}));
    expect_pkt(make_pkt(h, {32'h70, 32'h0}), mark, "request during ring reset", position);
    if (position >= 0) begin
      check(rx_cycles[position] - tx_cycles[make_pkt(h, {32'h70, 32'h0})] == NodeLatency,
            "latency during ring reset");
    end
    rst_n = 1'b1;
    wait_cycles(16 * 10);
    check(dut.delin_state == DelinSync, "node not in SYNC after ring reset");
    h.retry = 1'b1;
    transact_final(h, {32'h70, 32'h0}, rsp_plain(1'b1, NodeNoRecord, 1'b0, 1'b0, '0),
                   "retry after ring reset");
    check(write_count(15'h0070) == 0, "write during ring reset applied");
    h = make_hdr(KindRequest, NodeId, 4'd3, 2'd0, PktRead, 1'b0, 7'd17, 16'h8010);
    transact_final(h, '0, rsp_plain(1'b1, NodeOk, 1'b0, 1'b0, '0), "RECORD[0] after NO_RECORD");

    // A request for another node passes unchanged on the two-cycle path
    wait_cycles(16 * 8);
    h    = make_hdr(KindRequest, 6'd9, 4'd0, 2'd0, PktCas, 1'b0, 7'd33, 16'h0042);
    mark = rx_pkts.size();
    tx_queue.push_back(make_pkt(h, {32'h10, 32'h11}));
    expect_pkt(make_pkt(h, {32'h10, 32'h11}), mark, "pass-through", position);
    if (position >= 0) begin
      check(
          rx_cycles[position] - tx_cycles[make_pkt(h, {32'h10, 32'h11})] == NodeLatency, $sformatf(
          "pass-through latency %0d", rx_cycles[position] - tx_cycles[make_pkt(h, {32'h10, 32'h11})]
          ));
    end

    wait_cycles(32);
    if (failures == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("%0d failures", failures);
      $display("TEST FAILED");
      $fatal(1, "node smoke test");
    end
  end

endmodule
