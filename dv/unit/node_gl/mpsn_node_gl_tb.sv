// =============================================================================
// mpsn_node_gl_tb.sv : ring node netlist test from unknown state
// =============================================================================

module mpsn_node_gl_tb;

  timeunit 1ps; timeprecision 1ps;

  import mpsn_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int CorePeriod = 2222;
  localparam int InstPeriod = 8888;
  localparam int WatchdogMax = 12000;
  localparam int AnswerWait = 600;
  localparam int ResetCycles = 20;
  localparam node_t NodeId = 6'd5;
  localparam int NodeLatency = 2;

  typedef logic [8*PktBytes-1:0] pkt_bytes_t;

  localparam pkt_bytes_t IdlePkt = 128'h0000000000555444D71314C971200068;

  // ===========================================================================
  // Clocks, reset and the netlist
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
  // Checks
  // ===========================================================================

  int failures;
  int cycle;
  int unknown_reports;

  task automatic check(bit condition, string what);
    if (!condition) begin
      failures++;
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  // Control outputs must be known while reset is asserted and ever after.
  // The ring output is retimed from a known input, so it must be known from
  // the end of reset on.
  bit ring_known_due;

  always @(negedge clk) begin
    if (cycle > 1 && unknown_reports < 10) begin
      if ($isunknown({inst_req, inst_write})) begin
        unknown_reports++;
        check(1'b0, $sformatf("instrument control unknown (req %b, write %b)", inst_req,
                              inst_write));
      end
      if (ring_known_due && $isunknown(ring_out)) begin
        unknown_reports++;
        check(1'b0, $sformatf("ring output unknown (%b)", ring_out));
      end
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

  // ===========================================================================
  // Instrument
  // ===========================================================================

  word_t inst_mem     [logic [InstRegW-1:0]];
  int    inst_writes  [logic [InstRegW-1:0]];
  int    inst_accesses;

  initial begin
    inst_ack         = 1'b0;
    inst_rdata       = '0;
    inst_side_effect = 1'b0;
    inst_accesses    = 0;
  end

  function automatic word_t inst_value(logic [InstRegW-1:0] addr);
    return inst_mem.exists(addr) ? inst_mem[addr] : '0;
  endfunction

  function automatic int write_count(logic [InstRegW-1:0] addr);
    return inst_writes.exists(addr) ? inst_writes[addr] : 0;
  endfunction

  always @(posedge inst_clk) begin
    inst_ack         <= 1'b0;
    inst_side_effect <= 1'b0;
    if (inst_req === 1'b1 && !inst_ack) begin
      inst_ack      <= 1'b1;
      inst_accesses <= inst_accesses + 1;
      check(!$isunknown(inst_addr), "instrument address unknown at a request");
      if (inst_write) begin
        check(!$isunknown(inst_wdata), "instrument write data unknown at a write");
        inst_mem[inst_addr]    = inst_wdata;
        inst_writes[inst_addr] = write_count(inst_addr) + 1;
      end else begin
        inst_rdata <= inst_value(inst_addr);
      end
    end
  end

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

  function automatic logic [8*PayloadBytes-1:0] rsp_plain(node_code_e code, logic replay,
                                                          word_t data);
    rsp_status_t status;
    status           = '0;
    status.final_rsp = 1'b1;
    status.code      = code;
    status.replay    = replay;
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

  // Worked vectors of the packet format, so that the packet functions
  // above are checked against fixed values before the netlist is
  task automatic check_vectors();
    hdr_t h2;
    hdr_t h7;
    h2 = make_hdr(KindRequest, 6'd5, 4'd3, 2'd0, PktWrite, 1'b0, 7'd5, 16'h0010);
    h7 = make_hdr(KindRequest, 6'd9, 4'd0, 2'd0, PktCas, 1'b0, 7'd33, 16'h0042);
    check(make_pkt('0, '0) == IdlePkt, "vector V1");
    check(make_pkt(h2, {32'h12345678, 32'h0}) == 128'h45310500107F38CAA47AEE521100F5C7,
          "vector V2");
    check(make_pkt(as_response(h2), '0) == 128'h853105001020D426CCF15AB46267C53E, "vector V3");
    check(make_pkt(as_response(h2), rsp_plain(NodeOk, 1'b0, '0)
          ) == 128'h8531050010205426CCF15AB4626738BF, "vector V4");
    check(make_pkt(h7, {32'h10, 32'h11}) == 128'h49022100422B456686BE60D23C12E529, "vector V7");
  endtask

  // ===========================================================================
  // Ring driver and monitor
  // ===========================================================================

  pkt_bytes_t tx_queue    [$];
  pkt_bytes_t rx_pkts     [$];
  int         rx_cycles   [$];
  int         tx_cycles   [pkt_bytes_t];
  pkt_bytes_t tx_current;
  pkt_bytes_t rx_current;
  int         tx_index;
  int         index_hist1;
  int         index_hist2;
  int         rx_start_cycle;
  bit         running;

  initial begin
    ring_in         = '0;
    running         = 1'b0;
    ring_known_due  = 1'b0;
    tx_index        = 0;
    index_hist1     = -1;
    index_hist2     = -1;
    cycle           = 0;
    unknown_reports = 0;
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
      end
      ring_in  = pkt_byte(tx_current, tx_index);
      tx_index = (tx_index + 1) % PktBytes;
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

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    hdr_t       h;
    pkt_bytes_t pass;
    int         mark;
    int         position;
    int         accesses;

    failures   = 0;
    rst_n      = 1'b0;
    inst_rst_n = 1'b0;

    check_vectors();

    // Reset from unknown state, then idles until the node is in SYNC
    running = 1'b1;
    wait_cycles(ResetCycles);
    rst_n          = 1'b1;
    inst_rst_n     = 1'b1;
    ring_known_due = 1'b1;
    wait_cycles(16 * 12);

    // Sync op of host 0, proposing sequence 0 and broadcast sequence 0
    h = make_hdr(KindRequest, NodeId, 4'd1, 2'd0, PktSync, 1'b0, 7'd0, 16'h0000);
    transact_final(h, '0, rsp_plain(NodeOk, 1'b0, 32'h0000_0100), "sync op");

    // Write, then read back
    h = make_hdr(KindRequest, NodeId, 4'd2, 2'd0, PktWrite, 1'b0, 7'd1, 16'h0010);
    transact_pending(h, {32'h12345678, 32'h0}, rsp_plain(NodeOk, 1'b0, '0), "write");
    check(inst_value(15'h0010) == 32'h12345678, "write not applied");
    h = make_hdr(KindRequest, NodeId, 4'd3, 2'd0, PktRead, 1'b0, 7'd2, 16'h0010);
    transact_pending(h, '0, rsp_plain(NodeOk, 1'b0, 32'h12345678), "read back");

    // Compare-and-write, match then mismatch
    h = make_hdr(KindRequest, NodeId, 4'd4, 2'd0, PktCas, 1'b0, 7'd3, 16'h0010);
    transact_pending(h, {32'h12345678, 32'hAAAA5555}, rsp_plain(NodeOk, 1'b0, 32'h12345678),
                     "cas match");
    check(inst_value(15'h0010) == 32'hAAAA5555, "cas match not applied");
    h = make_hdr(KindRequest, NodeId, 4'd5, 2'd0, PktCas, 1'b0, 7'd4, 16'h0010);
    transact_pending(h, {32'h0, 32'h1}, rsp_plain(NodeCasMismatch, 1'b0, 32'hAAAA5555),
                     "cas mismatch");
    check(inst_value(15'h0010) == 32'hAAAA5555, "cas mismatch wrote");

    // Retry of the mismatch, answered from the cache
    accesses = inst_accesses;
    h.retry  = 1'b1;
    transact_final(h, {32'h0, 32'h1}, rsp_plain(NodeCasMismatch, 1'b1, 32'hAAAA5555),
                   "cas retry from cache");
    wait_cycles(100);
    check(inst_accesses == accesses, "cached retry reached the instrument");
    check(write_count(15'h0010) == 2, "register 10 write count");

    // A request for another node passes unchanged on the two-cycle path
    h    = make_hdr(KindRequest, 6'd9, 4'd0, 2'd0, PktCas, 1'b0, 7'd33, 16'h0042);
    pass = make_pkt(h, {32'h10, 32'h11});
    mark = rx_pkts.size();
    tx_queue.push_back(pass);
    expect_pkt(pass, mark, "pass-through", position);
    if (position >= 0) begin
      check(rx_cycles[position] - tx_cycles[pass] == NodeLatency, $sformatf(
            "pass-through latency %0d", rx_cycles[position] - tx_cycles[pass]));
    end

    wait_cycles(32);
    if (failures == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("%0d failures", failures);
      $display("TEST FAILED");
      $fatal(1, "node netlist test");
    end
  end

endmodule
