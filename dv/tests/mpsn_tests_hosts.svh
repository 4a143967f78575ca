// =============================================================================
// mpsn_tests_hosts.svh : top-level tests of TAP and sequencer completions
// =============================================================================

// =============================================================================
// Requests through any host
// =============================================================================

function automatic seq_entry_t entry_of(mpsn_txn t);
  seq_entry_t e;
  e          = seq_entry(t.op, t.ring, t.node, t.addr, t.data, t.mask);
  e.interval = t.poll_interval;
  e.timeout  = t.poll_timeout;
  e.acks     = t.ack_expected;
  return e;
endfunction

// Issues a request and returns once its host has accepted it. A sequencer
// request is entry 0 of a list of one, started at once.
task automatic host_start(int host, mpsn_txn t);
  seq_entry_t      list [$];
  logic [31:0]     status;
  longint unsigned start;
  start = cycle;
  case (host)
    HostTapId: begin
      t.host = HostTapId;
      env.tap_issue(t);
    end
    HostSeqId: begin
      do begin
        env.csr_read(RegSeqStatus, status);
      end while ((status[0] || status[2]) && cycle - start < 20000);
      t.host   = HostSeqId;
      t.ticket = 0;
      list.push_back(entry_of(t));
      seq_load(0, list);
      env.csr_write(RegSeqRange, 32'h0);
      env.timing_at_accept(t);
      t.push_at = cycle;
      env.csr_write(RegSeqCtrl, 32'h1);
    end
    default: begin
      env.issue(t, t.op == OpWrite);
    end
  endcase
endtask

// Completion of a sequencer request of host_start, checked like the other
// hosts' completions
task automatic seq_finish(mpsn_txn t, int limit);
  longint unsigned start;
  bit              got;
  int              index;
  int              code;
  int              ring;
  bit              has_data;
  logic [31:0]     data;
  string           msg;
  start = cycle;
  got   = 1'b0;
  while (!got && cycle - start < limit) begin
    env.seq_pop(got, index, code, ring, has_data, data);
  end
  if (!got) begin
    tb_error($sformatf("no sequencer completion after %0d cycles: %s", limit, t.describe()));
    return;
  end
  t.done     = 1'b1;
  t.code     = code;
  t.has_data = has_data;
  t.cpl_data = data;
  t.cpl_at   = cycle;
  if (index != 0 || ring != t.ring) begin
    tb_error($sformatf("sequencer completion of entry %0d on ring %0d for %s", index, ring,
                       t.describe()));
  end
  msg = env.model.check(t);
  if (msg != "") begin
    tb_error($sformatf("%s code %s: %s", t.describe(), code_name(code), msg));
  end
  env.seq_latency(t);
endtask

task automatic host_finish(int host, mpsn_txn t, int limit = 400000);
  case (host)
    HostTapId: env.tap_wait_done(t, limit);
    HostSeqId: seq_finish(t, limit);
    default:   env.wait_done(t, limit);
  endcase
endtask

task automatic host_do(int host, mpsn_txn t);
  host_start(host, t);
  host_finish(host, t);
endtask

function automatic string host_name(int host);
  case (host)
    HostTapId: return "TAP";
    HostSeqId: return "sequencer";
    default:   return "APB";
  endcase
endfunction

// Packets of a host to node r.n sent between two cycles
function automatic int host_packets(int host, int r, int n, longint unsigned from,
                                   longint unsigned upto);
  int count;
  count = 0;
  for (int i = 0; i < tx_req[r][n].size(); i++) begin
    if (int'(tx_req[r][n][i].hdr.host) == host && tx_req[r][n][i].at >= from
        && tx_req[r][n][i].at <= upto) begin
      count++;
    end
  end
  return count;
endfunction

task automatic expect_code(string what, mpsn_txn t, int code);
  if (!t.done) begin
    tb_error($sformatf("%s: no completion", what));
  end else if (t.code != code) begin
    tb_error($sformatf("%s: completed %s, expected %s", what, code_name(t.code),
                       code_name(code)));
  end else begin
    tb_note($sformatf("%s: %s as expected", what, code_name(code)));
  end
endtask

// =============================================================================
// latency_refused, latency_deadline: every host's completions against the
// budget
// =============================================================================

// Every op ends OK through every host, one node each on ring 1
task automatic latency_ok(int host);
  mpsn_txn     t;
  logic [15:0] addr;
  logic [31:0] data;
  int          n;
  n    = host;
  addr = 16'(InstScratch) + 16'hA0;
  data = unique_data();
  t = env.make(OpWrite, 1, n, addr, data);
  host_do(host, t);
  t = env.make(OpRead, 1, n, addr);
  host_do(host, t);
  t = env.make(OpRmw, 1, n, addr, 32'h0000_5A5A, 32'h0000_FFFF);
  host_do(host, t);
  t = env.make(OpPoll, 1, n, addr, {data[31:16], 16'h5A5A}, 32'hFFFF_FFFF);
  t.poll_interval = 2;
  t.poll_timeout  = 20;
  host_do(host, t);
  t = env.make(OpRead, 1, n, 16'h8000);
  host_do(host, t);
endtask

// The holder's write is raised at a slow instrument and its bridge times
// out, so the node is stalled until the access ends. A write of the other
// host decided meanwhile is refused.
task automatic latency_busy(int holder, int refused, int n);
  mpsn_txn t;
  mpsn_txn b;
  bit      found;
  t = env.make(OpRead, 0, n, 16'(InstScratch));
  host_do(holder, t);
  t = env.make(OpRead, 0, n, 16'(InstScratch));
  host_do(refused, t);

  inst_ack_delay[0][n] = 2000;
  t = env.make(OpWrite, 0, n, 16'(InstScratch) + 16'hA1, unique_data());
  host_start(holder, t);
  wait_host_request(holder, 0, n, int'(PktWrite), t.push_at, 20000, found);
  wait_cycles(1400);
  inst_ack_delay[0][n] = -1;
  b = env.make(OpWrite, 0, n, 16'(InstScratch) + 16'hA2, unique_data());
  b.allowed = 1 << CplBusy;
  host_do(refused, b);
  expect_code($sformatf("%s write against a bridge stalled by the %s", host_name(refused),
                        host_name(holder)), b, CplBusy);
  host_finish(holder, t);
  if (applied_count(0, n, b.data) != 0) begin
    tb_error($sformatf("refused %s write was applied", host_name(refused)));
  end
endtask

// A ring-side reset of the node between the first attempt and its retry
task automatic latency_no_record(int host, int n);
  mpsn_txn t;
  bit      found;
  env.csr_write(RegAttempt, 32'd3000);
  env.csr_write(RegRetry, 32'd2);
  t = env.make(OpRead, 3, n, 16'(InstScratch) + 16'hA3);
  host_do(host, t);
  inst_ack_delay[3][n] = 600;
  t = env.make(OpWrite, 3, n, 16'(InstScratch) + 16'hA3, unique_data());
  t.allowed = 1 << CplNoRecord;
  host_start(host, t);
  wait_host_request(host, 3, n, int'(PktWrite), t.push_at, 20000, found);
  wait_cycles(300);
  node_rst_hold[3][n] = 1'b1;
  wait_cycles(40);
  env.model.reset_node_regs(3, n);
  node_rst_hold[3][n] = 1'b0;
  host_finish(host, t);
  inst_ack_delay[3][n] = -1;
  expect_code($sformatf("%s write retried to a node without its record", host_name(host)), t,
              CplNoRecord);
  wait_cycles(3000);
  env.csr_write(RegAttempt, 32'h1000);
  env.csr_write(RegRetry, 32'd3);
endtask

// With IDLE_MIN 1 every packet is idle, so the tag is allocated and never
// sent before its last deadline
task automatic latency_not_sent(int host, int n);
  mpsn_txn t;
  env.csr_write(RegAttempt, 32'd1500);
  env.csr_write(RegRetry, 32'd0);
  env.csr_write(RegIdleMin, 32'd1);
  t = env.make(OpWrite, 2, n, 16'(InstScratch) + 16'hA4, unique_data());
  t.allowed = 1 << CplNotSent;
  host_do(host, t);
  env.csr_write(RegIdleMin, 32'd16);
  env.csr_write(RegAttempt, 32'h1000);
  env.csr_write(RegRetry, 32'd3);
  expect_code($sformatf("%s write held by IDLE_MIN 1", host_name(host)), t, CplNotSent);
  if (host_packets(host, 2, n, t.push_at, t.cpl_at) != 0) begin
    tb_error($sformatf("%s write that ended NOT_SENT left the controller", host_name(host)));
  end
endtask

task automatic latency_poll_timeout(int host, int n);
  mpsn_txn     t;
  logic [15:0] addr;
  logic [31:0] data;
  addr = 16'(InstScratch) + 16'hA5;
  data = unique_data();
  env.write(1, n, addr, data);
  env.drain();
  t = env.make(OpPoll, 1, n, addr, ~data, 32'hFFFF_FFFF);
  t.poll_interval = 2;
  t.poll_timeout  = 6;
  t.allowed       = 1 << CplPollTimeout;
  host_do(host, t);
  expect_code($sformatf("%s poll that never matches", host_name(host)), t, CplPollTimeout);
endtask

// A member that holds the write on its stopped instrument clock answers
// nothing, so the broadcast ends at its last deadline. A member in
// instrument reset answers INST_RESET, which ends it at once.
task automatic latency_partial(int host, int silent, bit in_reset);
  localparam int Group = 6;
  mpsn_txn t;
  if (in_reset) begin
    inst_rst_hold[3][silent] = 1'b1;
  end else begin
    inst_ack_delay[3][silent] = HeldAckDelay;
  end
  wait_cycles(200);
  t = env.make(OpBroadcast, 3, Group, 16'(InstScratch) + 16'hA6, unique_data());
  t.ack_expected = ring_nodes[3];
  t.allowed      = 1 << CplPartial;
  fork
    host_do(host, t);
    if (!in_reset) begin
      stop_when_raised(3, silent);
    end
  join
  inst_rst_hold[3][silent] = 1'b0;
  inst_clk_stop[3][silent] = 1'b0;
  expect_code($sformatf("%s broadcast with member %0d %s", host_name(host), silent,
                        in_reset ? "in instrument reset" : "stopped"), t, CplPartial);
  wait_cycles(4000);
  inst_ack_delay[3][silent] = -1;
  env.model.make_loose(3, silent);
  env.model.loose[3][silent] = 1'b0;
endtask

task automatic latency_start();
  init_controller();
  env.model.clean  = 1'b0;
  env.budget_check = 1'b1;
  tap_setup();
endtask

task automatic latency_end();
  random_traffic(4'hF, 100, CodeOk);
  env.drain();
  env.tap_drain();
  env.budget_check = 1'b0;
endtask

task automatic test_latency_refused();
  int hosts [3];
  hosts = '{HostApb, HostTapId, HostSeqId};
  latency_start();
  latency_busy(HostSeqId, HostApb, 1);
  latency_busy(HostApb, HostTapId, 2);
  latency_busy(HostTapId, HostSeqId, 3);
  foreach (hosts[i]) begin
    latency_no_record(hosts[i], i + 1);
  end
  latency_end();
endtask

task automatic test_latency_deadline();
  int hosts [3];
  hosts = '{HostApb, HostTapId, HostSeqId};
  latency_start();
  foreach (hosts[i]) begin
    latency_ok(hosts[i]);
  end
  env.drain();
  env.tap_drain();
  foreach (hosts[i]) begin
    latency_not_sent(hosts[i], i + 1);
    latency_poll_timeout(hosts[i], i + 1);
  end

  for (int n = 0; n < ring_nodes[3]; n++) begin
    env.write(3, n, 16'h8001, 32'h1 << 6);
  end
  env.drain();
  env.csr_write(RegAttempt, 32'd1500);
  latency_partial(HostApb, 2, 1'b0);
  latency_partial(HostTapId, 1, 1'b1);
  latency_partial(HostSeqId, 3, 1'b0);
  env.csr_write(RegAttempt, 32'h1000);
  latency_end();
endtask

// =============================================================================
// not_sent_ring_down: tags held unsent while their ring goes down
// =============================================================================

// Every packet is idle, so the tags of the three hosts wait unsent. Garbage
// into the receiver of the ring then holds it out of SYNC past DOWN_TIME,
// and each tag reaches its last deadline while the ring is down.
task automatic test_not_sent_ring_down();
  localparam int Ring     = 2;
  localparam int Attempt  = 8000;
  localparam int DownTime = 1000;
  localparam int Garbage  = 12000;
  localparam int LeaveMax = 600;
  mpsn_txn         held [3];
  mpsn_txn         t;
  longint unsigned garbage_at;
  longint unsigned since;
  logic [31:0]     status;
  int              left_sync;
  int              hosts [3];
  hosts = '{HostApb, HostTapId, HostSeqId};
  fault_start();
  env.budget_check = 1'b1;
  tap_setup();

  // Pairs synchronized first, so each tag holds the write itself
  foreach (hosts[i]) begin
    t = env.make(OpRead, Ring, i + 1, 16'(InstScratch) + 16'hB0);
    host_do(hosts[i], t);
  end
  env.drain();
  fault_check("pairs of ring 2 synchronized");

  env.csr_write(RegAttempt, 32'(Attempt));
  env.csr_write(RegRetry, 32'd0);
  env.csr_write(RegDownTime, 32'(DownTime));
  env.csr_write(RegIdleMin, 32'd1);
  foreach (hosts[i]) begin
    held[i] = env.make(OpWrite, Ring, i + 1, 16'(InstScratch) + 16'hB1, unique_data());
    held[i].allowed = 1 << CplNotSent;
    host_start(hosts[i], held[i]);
  end
  do begin
    env.csr_read(RegRingStat + 4 * Ring, status);
  end while (status[12:8] < 3 && cycle - held[0].push_at < 20000);
  if (status[12:8] != 3) begin
    tb_error($sformatf("RING_STATUS[2] %08h, three tags in use expected", status));
  end

  garbage_at = cycle;
  link_ctl[Ring][ring_nodes[Ring]].garbage_len = Garbage;
  link_ctl[Ring][ring_nodes[Ring]].garbage_cmd++;
  left_sync = env.model.fault_event(Ring, FaultSyncLost, garbage_at, garbage_at + LeaveMax, -1,
                                    "garbage into the receiver of ring 2");
  void'(env.model.fault_event(Ring, FaultRingDown, garbage_at + DownTime,
                              garbage_at + LeaveMax + DownTime + 64, left_sync,
                              "ring 2 out of SYNC for DOWN_TIME"));
  wait_cycles(LeaveMax + DownTime + 100);
  env.csr_expect(RegRingStat + 4 * Ring, 32'h0000_0330, 32'h0000_1F30);

  // A request admitted while the ring is down ends at once
  t = env.make(OpRead, Ring, 0, 16'(InstScratch) + 16'hB2);
  t.allowed = 1 << CplRingDown;
  env.issue(t);
  env.wait_done(t);

  foreach (hosts[i]) begin
    host_finish(hosts[i], held[i]);
  end
  env.csr_read(RegRingStat + 4 * Ring, status);
  if (!status[4]) begin
    tb_error($sformatf("ring 2 up again before the tags ended, RING_STATUS %08h", status));
  end
  foreach (hosts[i]) begin
    expect_code($sformatf("%s write unsent while ring 2 went down", host_name(hosts[i])),
                held[i], CplNotSent);
    if (host_packets(hosts[i], Ring, i + 1, held[i].push_at, held[i].cpl_at) != 0) begin
      tb_error($sformatf("%s write that ended NOT_SENT left the controller",
                         host_name(hosts[i])));
    end
    if (held[i].cpl_at > garbage_at + Garbage) begin
      tb_error($sformatf("%s write ended after the garbage stopped", host_name(hosts[i])));
    end
  end
  env.csr_write(RegIdleMin, 32'd16);

  wait_cycles(int'(garbage_at + Garbage - cycle) + 200);
  env.csr_write(RegRingCtrl, 32'h1 << Ring);
  wait_rings_sync(40000, 4'b0100);
  env.csr_write(RegDownTime, 32'h0001_0000);
  env.csr_write(RegAttempt, 32'h1000);
  env.csr_write(RegRetry, 32'd3);
  fault_check("ring 2 down with unsent tags");

  // Each pair left unsynchronized by NOT_SENT starts again with a sync op
  since = cycle;
  foreach (hosts[i]) begin
    t = env.make(OpWrite, Ring, i + 1, 16'(InstScratch) + 16'hB3, unique_data());
    host_do(hosts[i], t);
    env.expect_sync_first(hosts[i], Ring, i + 1, since, "after NOT_SENT");
  end
  random_traffic(4'b0100, 60, CodeOk);
  env.drain();
  fault_check("ring 2 back");
  env.budget_check = 1'b0;
endtask

// =============================================================================
// tap_reset_held: TAP reset with requests held in the core
// =============================================================================

// A TAP poll and a TAP write to a slow instrument are in the core when the
// TAP is reset from Exit1-DR. TMS stays high on the first TCK edge after the
// release, which would be Update-DR had the reset been missed, and an IDCODE
// scan follows at once.
task automatic test_tap_reset_held();
  localparam int          PollTicks   = 40;
  localparam logic [31:0] TailAttempt = 32'h400;
  mpsn_txn         t;
  mpsn_txn         poll;
  mpsn_txn         write;
  mpsn_txn         other;
  mpsn_txn         tail         [NumRings];
  mpsn_txn         reserve;
  packet_dr_t      captured;
  packet_dr_t      stray;
  logic [31:0]     stray_data;
  longint unsigned poll_end;
  longint unsigned released_at;
  longint unsigned accepted_by;
  int              refused;
  int              writes;
  int              timed;
  bit              tail_over;
  bit              ok;
  init_controller();
  env.model.clean = 1'b0;
  tap_setup();

  t = tap_make(OpReserve, 3, 2, 16'h0);
  env.tap_issue(t);
  env.tap_wait_done(t);
  env.csr_expect(RegReserved + 8 * 3, 32'h4);

  env.write(2, 1, 16'h8003, 32'h0000_FFFF);
  env.drain();
  inst_ack_delay[2][1] = 2000;
  write = tap_make(OpWrite, 2, 1, 16'(InstScratch) + 16'hC0, unique_data());
  env.tap_issue(write);
  poll = tap_make(OpPoll, 2, 0, 16'(InstScratch) + 16'hC1, 32'hFFFF_FFFF, 32'hFFFF_FFFF);
  poll.poll_interval = 2;
  poll.poll_timeout  = PollTicks;
  env.tap_issue(poll);
  poll_end = poll.push_at + PollTicks * env.model.csr_field(RegTickDiv);
  inst_ack_delay[2][1] = -1;

  // Reset from Exit1-DR with a request shifted in
  stray_data = unique_data();
  stray = env.tap_request_bits(tap_make(OpWrite, 3, 3, 16'(InstScratch) + 16'hC2, stray_data));
  env.tap_lock();
  env.jtag.dr_shift(PacketLen, stray, captured);
  env.tap_capture(captured);
  @(negedge tck);
  jtag_if.trst_n = 1'b0;
  tb_note($sformatf("TAP reset with %0d TAP requests in the core", env.tap_pending.size()));
  repeat (3) @(negedge tck);
  jtag_if.trst_n = 1'b1;
  released_at = cycle;
  env.jtag.ir = IrIdcode;
  tap_forget_session();
  env.tap_next_ticket = 0;

  // TMS is still high from the shift, then Run-Test/Idle and an IDCODE scan
  env.jtag.idle(1);
  env.jtag.dr_scan(32, '0, captured);
  env.tap_unlock();
  if (captured[31:0] !== 32'h1D50_0001) begin
    tb_error($sformatf("IDCODE read %08h in the first scan after the TAP reset", captured[31:0]));
  end

  // The reservation goes at once, and the earlier session refuses new
  // TAP requests until its last request has completed. Meanwhile APB writes
  // go to node 2 of every ring, the released node 3.2 among them, one at a
  // time per ring, so none of them waits behind a request of its own host.
  // Each is timed from its acceptance against the budget of "Host Requests
  // and Completions", Retry budget, as check_latency takes it for a request
  // whose tag is allocated at once. T is shortened for the tail so that the
  // budget stays below the earlier poll's timeout.
  env.csr_expect(RegReserved + 8 * 3, 32'h0);
  env.csr_write(RegAttempt, TailAttempt);
  env.budget_check = 1'b1;
  env.from_accept  = 1'b1;
  refused   = 0;
  timed     = 0;
  tail_over = 1'b0;
  t = tap_make(OpRead, 3, 1, 16'(InstScratch) + 16'hC4);
  fork
    begin
      while (!tail_over) begin
        for (int r = 0; r < NumRings; r++) begin
          tail[r] = env.make(OpWrite, r, 2, 16'(InstScratch) + 16'hC3, unique_data());
          env.issue(tail[r], 1'b1);
        end
        foreach (tail[r]) begin
          env.wait_done(tail[r]);
        end
        if (timed == 0) begin
          other = tail[3];

          // The released node can be reserved by APB while the TAP port is
          // still held in reset, and the reservation stays
          reserve = env.make(OpReserve, 3, 2, 16'h0);
          env.issue(reserve);
          env.wait_done(reserve);
          expect_code("APB reserve of node 3.2 during the earlier session", reserve, CplOk);
          env.csr_expect(RegReserved + 8 * 3, 32'h4);
          reserve = env.make(OpRelease, 3, 2, 16'h0);
          env.issue(reserve);
          env.wait_done(reserve);
          env.csr_expect(RegReserved + 8 * 3, 32'h0);
        end
        timed += NumRings;
      end
    end
    begin
      forever begin
        env.tap_try(t, ok);
        accepted_by = cycle;
        if (ok) begin
          break;
        end
        refused++;
        if (cycle - released_at > 200000) begin
          tb_error("TAP request still refused 200000 cycles after the TAP reset");
          break;
        end
      end
      tail_over = 1'b1;
    end
  join
  env.budget_check = 1'b0;
  env.from_accept  = 1'b0;
  env.csr_write(RegAttempt, 32'h1000);
  tb_note($sformatf("%0d APB writes on the four rings timed from their acceptance during the earlier session",
                    timed));
  tb_note($sformatf("first TAP request after the reset accepted %0d cycles after the release, %0d refused before it",
                    accepted_by - released_at, refused));
  tb_note($sformatf("APB write to the released node 3.2 ended %s %0d cycles after its acceptance, the earlier poll could end %0d cycles after it",
                    code_name(other.code), other.cpl_at - other.push_at,
                    (poll_end > other.push_at) ? poll_end - other.push_at : 0));
  if (refused == 0) begin
    tb_error("TAP request accepted at once while the earlier session's poll was still running");
  end
  if (other.push_at >= accepted_by) begin
    tb_error("no APB write was accepted while the earlier session still ran");
  end
  if (ok && accepted_by < poll_end) begin
    tb_error($sformatf("TAP request accepted by %0d, before the earlier poll could end at %0d",
                       accepted_by, poll_end));
  end
  if (ok && t.ticket != 0) begin
    tb_error($sformatf("first request after the TAP reset took ticket %0d", t.ticket));
  end
  env.tap_wait_done(t);

  // The write held in the core ran to completion, once, without a record
  writes = applied_count(2, 1, write.data);
  tb_note($sformatf("TAP write of the earlier session applied %0d times", writes));
  if (writes != 1) begin
    tb_error($sformatf("TAP write held at the TAP reset applied %0d times, expected once", writes));
  end
  begin
    mpsn_txn r;
    env.read_wait(2, 1, 16'(InstScratch) + 16'hC0, r);
    if (r.cpl_data != write.data) begin
      tb_error($sformatf("register written by the earlier session reads %08h, expected %08h",
                         r.cpl_data, write.data));
    end
  end
  for (int i = 0; i < inst_log[3][3].size(); i++) begin
    if (inst_log[3][3][i].write && inst_log[3][3][i].data == stray_data) begin
      tb_error("a request shifted before the TAP reset was applied after it");
    end
  end

  t = tap_make(OpWrite, 1, 0, 16'(InstScratch) + 16'hC5, unique_data());
  env.tap_issue(t);
  env.tap_drain();
  env.model.make_loose(2, 0);
  env.model.loose[2][0] = 1'b0;
  env.write(2, 1, 16'h8003, 32'h0000_0400);
  random_traffic(4'hF, 60, CodeOk);
  env.drain();
endtask

// =============================================================================
// Test selection
// =============================================================================

task automatic run_test_hosts(string name, output bit found);
  found = 1'b1;
  case (name)
    "latency_refused":    test_latency_refused();
    "latency_deadline":   test_latency_deadline();
    "not_sent_ring_down": test_not_sent_ring_down();
    "tap_reset_held":     test_tap_reset_held();
    default: found = 1'b0;
  endcase
endtask
