// =============================================================================
// mpsn_tests_outages.svh : core resets, stopped clocks and absent nodes
// =============================================================================

// Cycles an APB completion poll adds to the arrival of a completion
localparam int CplPollSlack = 8;

// Completion presented to its host after the end of its phase
localparam int CplPresent = 32;

// =============================================================================
// reset_cut_write: a core reset cuts a window write after each byte
// =============================================================================

localparam int          CutRing   = 0;
localparam int          CutNode   = 1;
localparam logic [15:0] CutAddr   = 16'h0022;
localparam logic [31:0] CutData   = 32'h0000_1234;
localparam int          CutHold   = 4;
localparam int          CutSettle = 300;

bit cut_phase_known;

// Bytes sent so far of the first attempt of a host-0 write to node n
function automatic bit cut_prefix_ok(logic [7:0] sent [$], int n, logic [15:0] addr);
  hdr_bits_t hdr;
  for (int i = 0; i < sent.size(); i++) begin
    case (i)
      0: if (sent[i] != {2'(KindRequest), 6'(n)}) return 1'b0;
      1: if (sent[i][3:0] != {2'(HostApb), 2'(PktWrite)}) return 1'b0;
      2: if (sent[i][7]) return 1'b0;
      3: if (sent[i] != addr[15:8]) return 1'b0;
      4: if (sent[i] != addr[7:0]) return 1'b0;
      5: begin
        hdr = {sent[0], sent[1], sent[2], sent[3], sent[4]};
        if (sent[i] != tb_hec(hdr)) return 1'b0;
      end
      default: ;
    endcase
  end
  return 1'b1;
endfunction

// Between two edges ring_tx holds the byte the first node takes at the next
// edge. The packet phase is learnt from an idle packet. The reset is
// asynchronous and zeroes the port at once, so it is asserted after the edge
// at which the first node takes byte cut-1 of the write, and held for CutHold
// edges. The bytes the
// first node took from byte 0 of the write on are returned.
task automatic cut_by_core_reset(int r, int n, logic [15:0] addr, int cut,
                                 output logic [7:0] taken [$]);
  pkt_bits_t       window;
  int              pos;
  logic [7:0]      value;
  logic [7:0]      sent [$];
  longint unsigned start;
  window = '0;
  pos    = -1;
  start  = cycle;
  taken.delete();
  forever begin
    @(posedge clk);
    #1;
    value  = ring_tx[r];
    window = {window[8*PktLen-9:0], value};
    pos    = (pos < 0) ? -1 : (pos + 1) % PktLen;
    if (window == tb_idle()) begin
      pos             = PktLen - 1;
      cut_phase_known = 1'b1;
    end

    if (pos == 0) begin
      sent.delete();
    end
    if (pos >= 0 && sent.size() == pos) begin
      sent.push_back(value);
      if (!cut_prefix_ok(sent, n, addr)) begin
        sent.delete();
      end
    end
    if (sent.size() == cut) begin
      break;
    end
    if (cycle - start > 20000) begin
      tb_error($sformatf("no write to node %0d.%0d seen on the transmit port", r, n));
      return;
    end
  end

  @(posedge clk);
  #1;
  core_rst_hold = 1'b1;
  taken         = sent;
  fork
    begin
      #1;
      taken.push_back(ring_tx[r]);
      while (taken.size() < PktLen) begin
        @(posedge clk);
        #1;
        taken.push_back(ring_tx[r]);
      end
    end
    begin
      repeat (CutHold) @(posedge clk);
      #1;
      core_reset_release();
    end
  join
endtask

task automatic test_reset_cut_write();
  int applied;
  init_controller();
  env.model.clean = 1'b0;
  applied         = 0;
  for (int cut = 1; cut < PktLen; cut++) begin
    mpsn_txn         read;
    mpsn_txn         write;
    logic [7:0]      taken [$];
    string           text;
    longint unsigned from;
    int              own;

    // Pair synchronized by a read, then the write cut by a core reset
    from = cycle;
    env.read_wait(CutRing, CutNode, CutAddr, read);
    write           = env.make(OpWrite, CutRing, CutNode, CutAddr, CutData);
    write.allowed   = CodesAny;
    cut_phase_known = 1'b0;
    fork
      cut_by_core_reset(CutRing, CutNode, CutAddr, cut, taken);
      begin
        wait (cut_phase_known);
        env.issue(write, 1'b1);
      end
    join
    if (taken.size() != PktLen) begin
      return;
    end
    text = "";
    foreach (taken[i]) begin
      text = {text, $sformatf(" %02h", taken[i])};
    end

    // Held requests and completions dropped without a record
    env.csr_write(RegNodeCount, {8'(Nodes3), 8'(Nodes2), 8'(Nodes1), 8'(Nodes0)});
    wait_rings_sync(40000);
    env.csr_expect(RegCplLevel, 32'h0, 32'h0000_FFFF);
    env.csr_expect(RegTicket, 32'h0, 32'h0000_00FF);
    wait_cycles(CutSettle);

    // Node 1 applies the write with its own data or not at all
    own = 0;
    foreach (inst_log[CutRing][CutNode][i]) begin
      inst_access_t a;
      a = inst_log[CutRing][CutNode][i];
      if (!a.write || a.addr != CutAddr[14:0] || a.at < from) begin
        continue;
      end
      if (a.data != CutData) begin
        tb_error($sformatf("core reset as byte %0d of a write of %08h to %04h would leave: node %0d.%0d took%s and applied %08h",
                           cut, CutData, CutAddr, CutRing, CutNode, text, a.data));
      end else begin
        own++;
      end
    end
    if (own > 1) begin
      tb_error($sformatf("core reset as byte %0d would leave: the write was applied %0d times",
                         cut, own));
    end
    applied += own;
    tb_note($sformatf("core reset as byte %0d would leave: node took%s, write applied %0d times",
                      cut, text, own));
  end
  env.drain();
  $display("NOTE    %0d of %0d cut writes were applied, each with its own data", applied,
           PktLen - 1);
endtask

// =============================================================================
// clock_stop_queued, clock_stop_raised: a stopped instrument clock behind an
// access that was not raised, and behind one that was
// =============================================================================

localparam int StopRing     = 2;
localparam int StopNode     = 1;
localparam int StopAttempt  = 1500;
localparam int StopDelay    = 8;
localparam int StopSeen     = 64;
localparam int StopSettle   = 4000;
localparam int RaisedAck    = 6;
localparam int RaisedPause  = 2500;

// Cycle at which the first attempt of a host-0 write of one value left the
// controller, 0 while it has not
function automatic longint unsigned write_sent_at(int r, int n, logic [31:0] data,
                                                  longint unsigned since);
  foreach (tx_req[r][n][i]) begin
    if (tx_req[r][n][i].hdr.host == HostApb && tx_req[r][n][i].hdr.op == PktWrite
        && !tx_req[r][n][i].hdr.retry && tx_req[r][n][i].plain[63:32] == data
        && tx_req[r][n][i].at >= since) begin
      return tx_req[r][n][i].at;
    end
  end
  return 0;
endfunction

task automatic wait_write_sent(int r, int n, logic [31:0] data, longint unsigned since,
                               output longint unsigned at);
  longint unsigned start;
  start = cycle;
  at    = write_sent_at(r, n, data, since);
  while (at == 0) begin
    if (cycle - start > 20000) begin
      tb_error($sformatf("write of %08h to node %0d.%0d never sent", data, r, n));
      return;
    end
    @(posedge clk);
    at = write_sent_at(r, n, data, since);
  end
endtask

task automatic test_clock_stop_queued();
  mpsn_txn         t;
  mpsn_txn         first;
  logic [31:0]     queued;
  logic [31:0]     refused;
  longint unsigned since;
  longint unsigned sent_at;
  longint unsigned stopped_at;
  longint unsigned limit;
  longint unsigned used;
  int              timeout;
  init_controller();
  tap_setup();
  env.model.clean = 1'b0;
  env.csr_write(RegAttempt, 32'(StopAttempt));

  // BRIDGE_TIMEOUT at its reset value, read through the pair it synchronizes
  env.read_wait(StopRing, StopNode, 16'h8003, t);
  timeout = int'(env.model.bridge_tmo[StopRing][StopNode]);

  // The clock stops once the node has taken the whole write, before the
  // instrument side can raise it four instrument cycles after the hand-over
  queued = unique_data();
  first  = env.make(OpWrite, StopRing, StopNode, 16'(InstScratch) + 16'h11, queued);
  first.allowed = CodesAny;
  since  = cycle;
  env.issue(first, 1'b1);
  wait_write_sent(StopRing, StopNode, queued, since, sent_at);
  while (cycle < sent_at + PktLen - 1 + 2 * StopNode + StopDelay) begin
    @(posedge clk);
  end
  if (g_ring[StopRing].g_node[StopNode].inst_req !== 1'b0) begin
    tb_error("the write was raised on inst_req_o before the clock stopped, case not reached");
    return;
  end
  inst_clk_stop[StopRing][StopNode] = 1'b1;
  stopped_at = cycle;
  tb_note($sformatf("instrument clock of node %0d.%0d stopped %0d cycles after the write left",
                    StopRing, StopNode, stopped_at - sent_at));

  // Ended within BRIDGE_TIMEOUT and the time to see the stop, not applied.
  // Measured at the controller, the bound adds the ring's round trip, the
  // request up to its decision and the response each a packet long, a wait
  // for a packet boundary to insert at and one packet time for the hand-over.
  env.wait_done(first, 8 * StopAttempt);
  if (!first.done) begin
    return;
  end
  limit = longint'(timeout) + StopSeen + ring_trip_max[StopRing] + 4 * PktLen + CplPresent
        + CplPollSlack;
  used  = first.cpl_at - sent_at;
  if (!(first.code inside {CplBridgeTmo, CplInstReset})) begin
    tb_error($sformatf("write queued before its instrument clock stopped ended %s %0d cycles after its packet, expected BRIDGE_TIMEOUT or INST_RESET within %0d",
                       code_name(first.code), used, limit));
  end else if (used > limit) begin
    tb_error($sformatf("write queued before its instrument clock stopped ended %s %0d cycles after its packet, bound %0d",
                       code_name(first.code), used, limit));
  end
  tb_note($sformatf("queued write ended %s %0d cycles after its packet, bound %0d",
                    code_name(first.code), used, limit));

  // Every host reaches the node while the clock stays stopped
  env.model.inst_down[StopRing][StopNode] = 1'b1;
  t = env.make(OpRead, StopRing, StopNode, 16'h8008);
  t.allowed = CodesAny;
  host_do(HostApb, t);
  expect_code("NODE_STATUS read by host 0 with the clock stopped", t, CplOk);
  refused   = unique_data();
  t         = env.make(OpWrite, StopRing, StopNode, 16'(InstScratch) + 16'h12, refused);
  t.allowed = CodesAny;
  host_do(HostApb, t);
  expect_code("write of host 0 with the clock stopped", t, CplInstReset);
  t         = tap_make(OpRead, StopRing, StopNode, 16'h0020);
  t.allowed = CodesAny;
  host_do(HostTapId, t);
  expect_code("read of host 1 with the clock stopped", t, CplInstReset);
  t         = env.make(OpRead, StopRing, StopNode, 16'h8008);
  t.allowed = CodesAny;
  host_do(HostSeqId, t);
  expect_code("NODE_STATUS read by host 2 with the clock stopped", t, CplOk);

  // Clock back: nothing of the stop is applied, and the node serves again.
  // The specification gives no time for the crossing to come back, so
  // NODE_STATUS is read until bit 5 clears.
  inst_clk_stop[StopRing][StopNode] = 1'b0;
  env.model.inst_down[StopRing][StopNode] = 1'b0;
  since = cycle;
  do begin
    env.read_wait(StopRing, StopNode, 16'h8008, t);
  end while (t.done && t.cpl_data[5] && cycle - since < StopSettle);
  if (t.done && t.cpl_data[5]) begin
    tb_error($sformatf("NODE_STATUS %08h %0d cycles after the clock returned", t.cpl_data,
                       cycle - since));
  end
  if (applied_count(StopRing, StopNode, queued) != 0) begin
    tb_error($sformatf("the write that ended %s was applied", code_name(first.code)));
  end
  if (applied_count(StopRing, StopNode, refused) != 0) begin
    tb_error("the write refused while the clock was stopped was applied");
  end
  env.write(StopRing, StopNode, 16'(InstScratch) + 16'h11, unique_data());
  env.read(StopRing, StopNode, 16'(InstScratch) + 16'h11);
  env.drain();
  env.tap_drain();
endtask

task automatic test_clock_stop_raised();
  mpsn_txn         t;
  mpsn_txn         raised;
  logic [31:0]     data;
  longint unsigned since;
  longint unsigned start;
  longint unsigned stopped_at;
  longint unsigned restart_at;
  init_controller();
  env.model.clean = 1'b0;
  env.csr_write(RegAttempt, 32'(StopAttempt));
  env.read_wait(StopRing, StopNode, 16'(InstScratch) + 16'h13, t);

  // The clock stops in the cycle the write is raised, before its acknowledge
  inst_ack_delay[StopRing][StopNode] = RaisedAck;
  data           = unique_data();
  raised         = env.make(OpWrite, StopRing, StopNode, 16'(InstScratch) + 16'h13, data);
  raised.allowed = CodesAny;
  since          = cycle;
  env.issue(raised, 1'b1);
  start = cycle;
  while (g_ring[StopRing].g_node[StopNode].inst_req !== 1'b1) begin
    if (cycle - start > 5000) begin
      tb_error("the write was never raised on inst_req_o");
      return;
    end
    @(g_ring[StopRing].g_node[StopNode].inst_req or posedge clk);
  end
  inst_clk_stop[StopRing][StopNode] = 1'b1;
  stopped_at = cycle;
  if (applied_count(StopRing, StopNode, data) != 0) begin
    tb_error("the write was acknowledged before the clock stopped, case not reached");
    return;
  end

  // Longer than BRIDGE_TIMEOUT and the time to see the stop, shorter than
  // the retry budget
  wait_cycles(RaisedPause);
  foreach (host_arrivals[HostApb][i]) begin
    if (host_arrivals[HostApb][i].ticket == raised.ticket) begin
      tb_error($sformatf("the raised write completed %s while its clock was stopped",
                         code_name(host_arrivals[HostApb][i].code)));
    end
  end
  inst_clk_stop[StopRing][StopNode] = 1'b0;
  restart_at = cycle;

  // Completed once, after the clock returned, with its own data
  env.wait_done(raised, 8 * StopAttempt);
  expect_code("write raised when the clock stopped", raised, CplOk);
  if (applied_count(StopRing, StopNode, data) != 1) begin
    tb_error($sformatf("the raised write was applied %0d times",
                       applied_count(StopRing, StopNode, data)));
  end else if (applied_at(StopRing, StopNode, data) < restart_at) begin
    tb_error("the raised write was applied while its clock was stopped");
  end
  foreach (rx_fin[StopRing][StopNode][i]) begin
    mon_pkt_t p;
    p = rx_fin[StopRing][StopNode][i];
    if (p.at >= since && p.hdr.host == HostApb && p.hdr.op == PktWrite
        && p.hdr.addr == raised.addr && p.plain[62:59] != NodeOk) begin
      tb_error($sformatf("the raised write was answered with node code %0d at %0d",
                         p.plain[62:59], p.at));
    end
  end
  tb_note($sformatf("raised write stopped %0d cycles, completed %s %0d cycles after the clock returned",
                    restart_at - stopped_at, code_name(raised.code), raised.cpl_at - restart_at));
  inst_ack_delay[StopRing][StopNode] = -1;
  env.read(StopRing, StopNode, 16'(InstScratch) + 16'h13);
  env.write(StopRing, StopNode, 16'(InstScratch) + 16'h14, unique_data());
  env.drain();
endtask

// =============================================================================
// bcast_absent_node: a host's first broadcast on a ring whose NODE_COUNT
// names one node more than the ring carries
// =============================================================================

localparam int AbsentRing       = 1;
localparam int AbsentGroup      = 0;
localparam int AbsentAttempt    = 500;
localparam int AbsentRetry      = 1;
localparam int AbsentQuarantine = 600;

task automatic test_bcast_absent_node();
  mpsn_txn         t;
  logic [31:0]     data;
  logic [31:0]     word;
  longint unsigned phase_time;
  longint unsigned limit;
  longint unsigned used;
  int              fail_limit;
  int              counted;
  int              members;
  int              phases;
  int              sent;
  int              syncs;
  if (!$value$plusargs("FAIL_LIMIT=%d", fail_limit)) begin
    fail_limit = 2;
  end
  init_controller();
  env.model.clean = 1'b0;
  members         = ring_nodes[AbsentRing];
  counted         = members + 1;
  for (int n = 0; n < members; n++) begin
    env.write(AbsentRing, n, 16'h8001, 32'h1 << AbsentGroup);
  end
  env.drain();
  env.csr_write(RegNodeCount, {8'(Nodes3), 8'(Nodes2), 8'(counted), 8'(Nodes0)});
  env.csr_write(RegAttempt, 32'(AbsentAttempt));
  env.csr_write(RegRetry, 32'(AbsentRetry));
  env.csr_write(RegQuar, 32'(AbsentQuarantine));
  env.csr_write(RegFailLimit, 32'(fail_limit));

  // Every member answers its one sync phase. The absent node takes
  // FAIL_LIMIT sync phases to its failed mark, and the broadcast phase
  // follows. With FAIL_LIMIT 0 its one sync phase ends the broadcast.
  phases     = (fail_limit == 0) ? members + 1 : members + fail_limit + 1;
  phase_time = longint'(AbsentRetry + 1) * AbsentAttempt + 16 + ring_trip_max[AbsentRing];
  limit      = longint'(phases) * phase_time + CplPresent + CplPollSlack;
  data           = unique_data();
  t              = env.make(OpBroadcast, AbsentRing, AbsentGroup, 16'(InstScratch) + 16'h40,
                            data);
  t.ack_expected = members;
  t.allowed      = CodesAny;
  env.issue(t);
  env.wait_done(t, 2 * limit + 20000);
  if (!t.done) begin
    return;
  end
  used = t.cpl_at - t.push_at;

  sent = 0;
  foreach (tx_bc[AbsentRing][i]) begin
    if (tx_bc[AbsentRing][i].hdr.host == HostApb && !tx_bc[AbsentRing][i].hdr.retry
        && tx_bc[AbsentRing][i].at >= t.push_at && tx_bc[AbsentRing][i].at <= t.cpl_at) begin
      sent++;
    end
  end
  // Sync phases to the absent node, told apart by tag and sequence number
  // since unserved resends repeat a packet unchanged
  syncs = 0;
  begin
    bit phase_seen [int];
    foreach (tx_req[AbsentRing][counted-1][i]) begin
      mon_pkt_t p;
      p = tx_req[AbsentRing][counted-1][i];
      if (p.hdr.host == HostApb && p.hdr.op == PktSync && p.at >= t.push_at
          && p.at <= t.cpl_at && !phase_seen.exists({p.hdr.tag, p.hdr.seq})) begin
        phase_seen[{p.hdr.tag, p.hdr.seq}] = 1'b1;
        syncs++;
      end
    end
  end
  tb_note($sformatf("FAIL_LIMIT %0d: broadcast ended %s data %0d, %0d cycles after the push, bound %0d, %0d broadcast packets, %0d sync phases to the absent node",
                    fail_limit, code_name(t.code), t.cpl_data, used, limit, sent, syncs));

  // Nothing sent is never an unknown outcome, and nothing hangs
  if (sent == 0 && t.code inside {CplTimeout, CplNoRecord}) begin
    tb_error($sformatf("broadcast ended %s %0d cycles after the push with no broadcast packet sent",
                       code_name(t.code), used));
  end
  if (used > limit) begin
    tb_error($sformatf("broadcast ended %s %0d cycles after the push, bound %0d for %0d phases",
                       code_name(t.code), used, limit, phases));
  end
  for (int n = 0; n < members; n++) begin
    int count;
    count = applied_count(AbsentRing, n, data, t.push_at);
    if (count > 1 || (count != 0 && (sent == 0 || t.code inside {CplNotSent, CplReserved,
                                                                CplNodeFailed, CplRingDown,
                                                                CplUnsupported}))) begin
      tb_error($sformatf("broadcast ended %s with %0d packets sent, member %0d applied it %0d times",
                         code_name(t.code), sent, n, count));
    end
  end

  // With a failed mark the absent node ends the wait, and the broadcast is
  // sent once and acknowledged by every member
  if (fail_limit != 0) begin
    expect_code("first broadcast with an absent node", t, CplOk);
    if (t.cpl_data != members) begin
      tb_error($sformatf("broadcast counted %0d acknowledgements, %0d members", t.cpl_data,
                         members));
    end
    if (sent != 1) begin
      tb_error($sformatf("%0d broadcast packets sent first, one expected", sent));
    end
    env.csr_expect(RegBcastMap + 8 * AbsentRing, 32'((64'h1 << members) - 1));
    env.csr_read(RegFailed + 8 * AbsentRing, word);
    if (!word[counted-1]) begin
      tb_error($sformatf("FAILED[%0d] %08h does not mark the absent node %0d", AbsentRing, word,
                         counted - 1));
    end
  end

  // With no failed mark the absent node's one sync phase ends the broadcast
  // NOT_SENT, its write sent to no node
  if (fail_limit == 0) begin
    expect_code("first broadcast with an absent node and FAIL_LIMIT 0", t, CplNotSent);
    if (sent != 0) begin
      tb_error($sformatf("broadcast ended %s after %0d broadcast packets were sent",
                         code_name(t.code), sent));
    end
    env.csr_read(RegFailed + 8 * AbsentRing, word);
    if (word[counted-1]) begin
      tb_error($sformatf("FAILED[%0d] %08h marks node %0d with FAIL_LIMIT 0", AbsentRing, word,
                         counted - 1));
    end
  end

  // Ring back to its own size, each member read back
  env.csr_write(RegNodeCount, {8'(Nodes3), 8'(Nodes2), 8'(Nodes1), 8'(Nodes0)});
  env.csr_write(RegFailed + 8 * AbsentRing, 32'hFFFF_FFFF);
  env.csr_write(RegFailed + 8 * AbsentRing + 4, 32'hFFFF_FFFF);
  env.csr_write(RegFailLimit, 32'd4);
  for (int n = 0; n < members; n++) begin
    env.read(AbsentRing, n, 16'(InstScratch) + 16'h40);
  end
  env.drain();
endtask

// =============================================================================
// Test selection
// =============================================================================

task automatic run_test_outages(string name, output bit found);
  found = 1'b1;
  case (name)
    "reset_cut_write":   test_reset_cut_write();
    "clock_stop_queued": test_clock_stop_queued();
    "clock_stop_raised": test_clock_stop_raised();
    "bcast_absent_node": test_bcast_absent_node();
    default: found = 1'b0;
  endcase
endtask
