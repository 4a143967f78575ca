// =============================================================================
// mpsn_tests_faultlog.svh : top-level tests of the fault log and TAP tickets
// =============================================================================

// =============================================================================
// Fault log steps
// =============================================================================

localparam logic [31:0] FaultIrqMask = 32'h300;

task automatic fault_read(output fault_seen_t seen [$], output int overflow);
  logic [31:0] value;
  seen.delete();
  for (int i = 0; i <= 2 * FaultFifoDepth; i++) begin
    fault_seen_t s;
    env.csr_read(RegFaultHead, value);
    if (!value[31]) begin
      break;
    end
    s.ring  = int'(value[25:24]);
    s.node  = int'(value[21:16]);
    s.tag   = int'(value[11:8]);
    s.cause = int'(value[3:0]);
    seen.push_back(s);
  end
  env.csr_read(RegFaultOvf, value);
  overflow = int'(value[15:0]);
endtask

// Compares the fault log, FAULT_OVERFLOW and the interrupt with the model,
// then clears the interrupt causes. Failed marks follow their timeouts, so
// the log is read a little after the last completion.
task automatic fault_check(string what);
  fault_seen_t seen [$];
  int          overflow;
  logic [31:0] status;
  logic [31:0] value;
  wait_cycles(300);
  fault_read(seen, overflow);
  void'(env.model.fault_compare(seen, overflow, what));

  // Status and pin
  env.csr_read(RegIrqStatus, status);
  if (status[9:0] !== env.model.fault_irq) begin
    tb_error($sformatf("%s: IRQ_STATUS %03h, model %03h", what, status[9:0],
                       env.model.fault_irq));
  end
  wait_cycles(2);
  if (irq !== |(env.model.fault_irq & FaultIrqMask[9:0])) begin
    tb_error($sformatf("%s: irq_o %b with IRQ_STATUS %03h and mask %03h", what, irq, status[9:0],
                       FaultIrqMask[9:0]));
  end
  env.csr_write(RegIrqStatus, 32'h3FF);
  wait_cycles(3);
  if (irq !== 1'b0) begin
    tb_error($sformatf("%s: irq_o still high after the causes were cleared", what));
  end

  // FAULT_OVERFLOW cleared by its read, FIFO empty
  env.csr_read(RegFaultOvf, value);
  if (value[15:0] != 16'h0) begin
    tb_error($sformatf("%s: FAULT_OVERFLOW %0d on the read after the one that cleared it", what,
                       value[15:0]));
  end
  env.csr_read(RegFaultHead, value);
  if (value[31]) begin
    tb_error($sformatf("%s: FAULT_HEAD %08h valid after the log was emptied", what, value));
  end
endtask

task automatic fault_start();
  init_controller();
  env.model.clean       = 1'b0;
  env.model.fault_track = 1'b1;
  env.csr_write(RegIrqStatus, 32'h7FF);
  env.csr_write(RegIrqMask, FaultIrqMask);
  fault_check("after reset");
endtask

function automatic int code_total(int code);
  return int'(env.model.code_count[code]);
endfunction

task automatic hold_node_resets(bit [3:0] rings, int first, int last, bit hold);
  for (int r = 0; r < NumRings; r++) begin
    if (rings[r]) begin
      for (int n = first; n <= last; n++) begin
        node_rst_hold[r][n] = hold;
        if (!hold) begin
          env.model.reset_node_regs(r, n);
        end
      end
    end
  end
endtask

task automatic clear_failed(bit [3:0] rings);
  for (int r = 0; r < NumRings; r++) begin
    if (rings[r]) begin
      env.csr_write(RegFailed + 8 * r, 32'hFFFF_FFFF);
      env.csr_write(RegFailed + 8 * r + 4, 32'hFFFF_FFFF);
    end
  end
endtask

// =============================================================================
// faultlog_causes: every record cause, one at a time
// =============================================================================

task automatic fault_timeout_mark();
  mpsn_txn t;
  env.csr_write(RegAttempt, 32'd300);
  env.csr_write(RegRetry, 32'd0);
  env.csr_write(RegFailLimit, 32'd2);
  hold_node_resets(4'b0010, 2, 2, 1'b1);
  wait_cycles(100);

  // Two timeouts in a row reach FAIL_LIMIT, the third request is not sent
  for (int i = 0; i < 3; i++) begin
    t = env.make(OpWrite, 1, 2, 16'(InstScratch) + 16'h40, unique_data());
    t.allowed = (i < 2) ? (1 << CplTimeout) : (1 << CplNodeFailed);
    env.issue(t, 1'b1);
    env.wait_done(t);
  end
  fault_check("timeouts and failed mark of node 1.2");

  hold_node_resets(4'b0010, 2, 2, 1'b0);
  clear_failed(4'b0010);
  env.csr_write(RegFailLimit, 32'd4);
  wait_cycles(400);
  env.write(1, 2, 16'(InstScratch) + 16'h41, unique_data());
  env.drain();
  fault_check("node 1.2 back");
endtask

// Phases allocated together on one ring, each answered by no node, with a
// budget shorter than the transmitter needs to send them all
task automatic fault_not_sent();
  int not_sent;
  not_sent = code_total(CplNotSent);
  env.csr_write(RegAttempt, 32'd20);
  env.csr_write(RegRetry, 32'd0);
  env.csr_write(RegFailLimit, 32'd0);
  env.csr_write(RegQuar, 32'd256);
  hold_node_resets(4'b0100, 0, ring_nodes[2] - 1, 1'b1);
  wait_cycles(100);
  for (int round = 0; round < 4; round++) begin
    for (int n = 0; n < ring_nodes[2]; n++) begin
      mpsn_txn t;
      t = env.make(OpWrite, 2, n, 16'(InstScratch) + 16'h42, unique_data());
      t.allowed = (1 << CplTimeout) | (1 << CplNotSent);
      env.issue(t, 1'b1);
    end
    env.drain();
    fault_check($sformatf("phases of ring 2 past their deadline, round %0d", round));
  end
  not_sent = code_total(CplNotSent) - not_sent;
  tb_note($sformatf("%0d phases ended NOT_SENT", not_sent));
  if (not_sent == 0) begin
    tb_error("no phase ended NOT_SENT, the case was not reached");
  end
  hold_node_resets(4'b0100, 0, ring_nodes[2] - 1, 1'b0);
  env.csr_write(RegAttempt, 32'h1000);
  env.csr_write(RegRetry, 32'd3);
  env.csr_write(RegFailLimit, 32'd4);
  wait_cycles(400);
  for (int n = 0; n < ring_nodes[2]; n++) begin
    env.write(2, n, 16'(InstScratch) + 16'h43, unique_data());
  end
  env.drain();
  fault_check("ring 2 back");
endtask

// A ring-side reset of the node between the first attempt and its retry
// leaves the node without a record of the host
task automatic fault_no_record();
  mpsn_txn t;
  bit      found;
  env.csr_write(RegAttempt, 32'd3000);
  env.csr_write(RegRetry, 32'd2);
  env.read(3, 1, 16'(InstScratch) + 16'h44);
  env.drain();
  inst_ack_delay[3][1] = 600;
  t = env.make(OpWrite, 3, 1, 16'(InstScratch) + 16'h44, unique_data());
  t.allowed = 1 << CplNoRecord;
  env.issue(t, 1'b1);
  wait_host_request(HostApb, 3, 1, int'(PktWrite), t.push_at, 2000, found);
  wait_cycles(300);
  hold_node_resets(4'b1000, 1, 1, 1'b1);
  wait_cycles(40);
  hold_node_resets(4'b1000, 1, 1, 1'b0);
  env.wait_done(t);
  inst_ack_delay[3][1] = -1;
  wait_cycles(3000);
  env.read(3, 1, 16'(InstScratch) + 16'h45);
  env.drain();
  fault_check("NO_RECORD answer of node 3.1");
endtask

// INST_RESET answers, then a bridge timeout shorter than the hand-over
task automatic fault_bridge();
  mpsn_txn t;
  int      bridge_timeouts;
  inst_rst_hold[0][3] = 1'b1;
  wait_cycles(200);
  t = env.make(OpRead, 0, 3, 16'(InstScratch) + 16'h46);
  t.allowed = 1 << CplInstReset;
  env.issue(t);
  env.wait_done(t);
  t = env.make(OpWrite, 0, 3, 16'(InstScratch) + 16'h46, unique_data());
  t.allowed = 1 << CplInstReset;
  env.issue(t, 1'b1);
  env.wait_done(t);
  inst_rst_hold[0][3] = 1'b0;
  wait_cycles(300);
  fault_check("INST_RESET answers of node 0.3");

  bridge_timeouts = code_total(CplBridgeTmo);
  env.write(0, 2, 16'h8003, 32'h1);
  env.drain();
  inst_ack_delay[0][2] = 40;
  for (int i = 0; i < 4; i++) begin
    t = env.make(OpWrite, 0, 2, 16'(InstScratch) + 16'h47, unique_data());
    t.allowed = CodeOk | (1 << CplBridgeTmo) | (1 << CplBusy);
    env.issue(t, 1'b1);
    env.wait_done(t);
    wait_cycles(600);
  end
  inst_ack_delay[0][2] = -1;
  env.write(0, 2, 16'h8003, 32'h400, CodeOk | (1 << CplBusy));
  env.drain();
  wait_cycles(600);
  env.write(0, 2, 16'h8003, 32'h400);
  env.drain();
  tb_note($sformatf("%0d writes to node 0.2 ended BRIDGE_TIMEOUT",
                    code_total(CplBridgeTmo) - bridge_timeouts));
  fault_check("bridge timeouts of node 0.2");
endtask

// A member whose instrument clock is stopped, then one in instrument reset
task automatic fault_partial();
  localparam int Group = 5;
  mpsn_txn t;
  for (int n = 0; n < ring_nodes[3]; n++) begin
    env.write(3, n, 16'h8001, 32'h1 << Group);
  end
  env.drain();
  t = env.make(OpBroadcast, 3, Group, 16'(InstScratch) + 16'h48, unique_data());
  t.ack_expected = ring_nodes[3];
  env.issue(t);
  env.wait_done(t);

  // Ends at its last deadline, member 2 holding the write on its stopped
  // instrument clock
  inst_ack_delay[3][2] = HeldAckDelay;
  t = env.make(OpBroadcast, 3, Group, 16'(InstScratch) + 16'h49, unique_data());
  t.ack_expected = ring_nodes[3];
  t.allowed      = 1 << CplPartial;
  env.issue(t);
  stop_when_raised(3, 2);
  env.wait_done(t);
  inst_clk_stop[3][2] = 1'b0;
  wait_cycles(4000);
  inst_ack_delay[3][2] = -1;
  env.model.make_loose(3, 2);
  fault_check("broadcast with a silent member");

  // Ends at the INST_RESET acknowledgement, which gives no record of its own
  inst_rst_hold[3][3] = 1'b1;
  wait_cycles(200);
  t = env.make(OpBroadcast, 3, Group, 16'(InstScratch) + 16'h4A, unique_data());
  t.ack_expected = ring_nodes[3];
  t.allowed      = 1 << CplPartial;
  env.issue(t);
  env.wait_done(t);
  inst_rst_hold[3][3] = 1'b0;
  wait_cycles(300);
  env.model.make_loose(3, 3);
  fault_check("broadcast with a member in instrument reset");
endtask

// Garbage into the controller receiver of ring 0, longer than DOWN_TIME
task automatic fault_ring_down();
  localparam int DownTime = 2000;
  localparam int Garbage  = 6000;
  localparam int LeaveMax = 600;
  longint unsigned garbage_at;
  int              left_sync;
  env.csr_write(RegDownTime, 32'(DownTime));
  garbage_at = cycle;
  link_ctl[0][ring_nodes[0]].garbage_len = Garbage;
  link_ctl[0][ring_nodes[0]].garbage_cmd++;
  left_sync = env.model.fault_event(0, FaultSyncLost, garbage_at, garbage_at + LeaveMax, -1,
                               "garbage into the receiver of ring 0");
  void'(env.model.fault_event(0, FaultRingDown, garbage_at + DownTime,
                              garbage_at + LeaveMax + DownTime + 64, left_sync,
                              "ring 0 out of SYNC for DOWN_TIME"));
  wait_cycles(Garbage + 200);
  env.csr_write(RegRingCtrl, 32'h1);
  wait_rings_sync(40000, 4'b0001);
  env.csr_write(RegDownTime, 32'h0001_0000);
  fault_check("ring 0 down");
  env.write(0, 1, 16'(InstScratch) + 16'h4B, unique_data());
  env.drain();
  fault_check("ring 0 back");
endtask

task automatic test_faultlog_causes();
  fault_start();
  fault_timeout_mark();
  fault_not_sent();
  fault_no_record();
  fault_bridge();
  fault_partial();
  fault_ring_down();
  env.csr_write(RegQuar, 32'h1000);
  random_traffic(4'hF, 100, CodeOk);
  env.drain();
  fault_check("clean traffic at the end");
endtask

// =============================================================================
// faultlog_coincide: records of several sources in the same cycles
// =============================================================================

// One round on each ring of the mask. Writes to nodes 1 to last, held in
// ring-side reset, time out and mark their nodes failed, while a read of
// node 0, held in instrument reset, is answered INST_RESET near those
// deadlines. With garbage set, the receivers also leave SYNC near them.
task automatic coincide_round(bit [3:0] rings, int last, int gap, int answer_delay,
                              int garbage_delay, string what);
  int unsigned phase_codes;
  phase_codes = (1 << CplTimeout) | (1 << CplNotSent);
  fork
    begin
      for (int n = 1; n <= last; n++) begin
        for (int r = 0; r < NumRings; r++) begin
          if (rings[r]) begin
            mpsn_txn t;
            t = env.make(OpWrite, r, n, 16'(InstScratch) + 16'h50, unique_data());
            t.allowed = (garbage_delay >= 0) ? phase_codes : (1 << CplTimeout);
            env.issue(t, 1'b1);
            wait_cycles(gap);
          end
        end
      end
    end
    begin
      wait_cycles(answer_delay);
      for (int r = 0; r < NumRings; r++) begin
        if (rings[r]) begin
          mpsn_txn t;
          t = env.make(OpRead, r, 0, 16'(InstScratch) + 16'h51);
          t.allowed = (garbage_delay >= 0) ? (phase_codes | (1 << CplInstReset))
                                           : (1 << CplInstReset);
          env.issue(t);
        end
      end
    end
    begin
      if (garbage_delay >= 0) begin
        longint unsigned garbage_at;
        wait_cycles(garbage_delay);
        garbage_at = cycle;
        for (int r = 0; r < NumRings; r++) begin
          if (rings[r]) begin
            link_ctl[r][ring_nodes[r]].garbage_len = 200;
            link_ctl[r][ring_nodes[r]].garbage_cmd++;
            void'(env.model.fault_event(r, FaultSyncLost, garbage_at, garbage_at + 600, -1,
                                        $sformatf("garbage into the receiver of ring %0d", r)));
          end
        end
      end
    end
  join
  env.drain();
  if (garbage_delay >= 0) begin
    wait_rings_sync(20000, rings);
  end
  clear_failed(rings);
  fault_check(what);
endtask

task automatic test_faultlog_coincide();
  localparam int Rounds = 12;
  fault_start();
  env.csr_write(RegAttempt, 32'd200);
  env.csr_write(RegRetry, 32'd0);
  env.csr_write(RegFailLimit, 32'd1);
  env.csr_write(RegQuar, 32'd256);
  for (int r = 0; r < NumRings; r++) begin
    inst_rst_hold[r][0] = 1'b1;
  end
  hold_node_resets(4'hF, 1, 3, 1'b1);
  wait_cycles(200);

  for (int round = 0; round < Rounds; round++) begin
    coincide_round(4'b0010, 3, round % 4, 60 + 8 * round, -1,
                   $sformatf("ring 1, round %0d", round));
  end
  for (int round = 0; round < Rounds; round++) begin
    coincide_round(4'hF, 3, round % 3, 40 + 8 * round, -1,
                   $sformatf("four rings, round %0d", round));
  end
  for (int round = 0; round < 6; round++) begin
    coincide_round(4'hF, 2, round % 2, 60 + 10 * round, 150 + 20 * round,
                   $sformatf("four rings with loss of SYNC, round %0d", round));
  end

  // Every node back
  hold_node_resets(4'hF, 1, 3, 1'b0);
  for (int r = 0; r < NumRings; r++) begin
    inst_rst_hold[r][0] = 1'b0;
  end
  clear_failed(4'hF);
  env.csr_write(RegAttempt, 32'h1000);
  env.csr_write(RegRetry, 32'd3);
  env.csr_write(RegFailLimit, 32'd4);
  env.csr_write(RegQuar, 32'h1000);
  wait_cycles(400);
  random_traffic(4'hF, 100, CodeOk);
  env.drain();
  fault_check("clean traffic at the end");
endtask

// =============================================================================
// faultlog_overflow: the FIFO fills and FAULT_OVERFLOW counts
// =============================================================================

task automatic fault_answers(int count);
  for (int i = 0; i < count; i++) begin
    mpsn_txn t;
    int      n;
    n = $urandom_range(0, ring_nodes[2] - 1);
    if ($urandom_range(0, 1) == 0) begin
      t = env.make(OpRead, 2, n, 16'(InstScratch) + 16'h52);
      t.allowed = 1 << CplInstReset;
      env.issue(t);
    end else begin
      t = env.make(OpWrite, 2, n, 16'(InstScratch) + 16'h52, unique_data());
      t.allowed = 1 << CplInstReset;
      env.issue(t, 1'b1);
    end
    env.wait_done(t);
  end
endtask

task automatic test_faultlog_overflow();
  fault_start();
  for (int n = 0; n < ring_nodes[2]; n++) begin
    inst_rst_hold[2][n] = 1'b1;
  end
  wait_cycles(200);
  fault_answers(FaultFifoDepth + 9);
  fault_check("FIFO filled by INST_RESET answers");
  fault_answers(5);
  fault_check("answers after the FIFO was emptied");
  fault_answers(FaultFifoDepth);
  fault_check("FIFO filled exactly");
  for (int n = 0; n < ring_nodes[2]; n++) begin
    inst_rst_hold[2][n] = 1'b0;
  end
  wait_cycles(300);
  random_traffic(4'b0100, 50, CodeOk);
  env.drain();
  fault_check("clean traffic at the end");
endtask

// =============================================================================
// tap_ticket_wrap: no TAP ticket is issued twice
// =============================================================================

// One TAP request is held on a stopped instrument clock while 300 more go to
// other nodes. The request that wraps onto its ticket is refused until the
// completion of the held one is captured.
task automatic test_tap_ticket_wrap();
  localparam int StuckRing = 0;
  localparam int StuckNode = 2;
  localparam int Further   = 300;
  localparam int WrapTries = 4;
  mpsn_txn stuck;
  mpsn_txn t;
  bit      found;
  bit      ok;
  int      wrap_refused;
  int      wrap_index;
  init_controller();
  env.model.clean = 1'b0;
  tap_setup();
  env.csr_write(RegAttempt, 32'hFF_FFFF);
  env.csr_write(RegRetry, 32'd3);

  inst_ack_delay[StuckRing][StuckNode] = HeldAckDelay;
  stuck = tap_make(OpWrite, StuckRing, StuckNode, 16'(InstScratch) + 16'h60, unique_data());
  stuck.allowed = CodeOk;
  env.tap_issue(stuck);
  wait_host_request(HostTapId, StuckRing, StuckNode, int'(PktWrite), stuck.push_at, 20000, found);
  stop_when_raised(StuckRing, StuckNode);
  tb_note($sformatf("TAP request on ticket %0d held by the stopped clock of node %0d.%0d",
                    stuck.ticket, StuckRing, StuckNode));

  wrap_refused = 0;
  wrap_index   = -1;
  for (int i = 0; i < Further; i++) begin
    int          r;
    int          n;
    logic [15:0] addr;
    r    = 1 + i % 3;
    n    = (i / 3) % ring_nodes[r];
    addr = 16'(InstScratch) + 16'h61 + 16'((i / 12) % 8);
    if (i % 2 == 0 || i == 255) begin
      t = tap_make(OpWrite, r, n, addr, unique_data());
    end else begin
      t = tap_make(OpRead, r, n, addr);
    end

    // The next ticket is the held request's
    if (env.tap_pending.exists(env.tap_next_ticket) && !stuck.done) begin
      wrap_index = i;
      tb_note($sformatf("request %0d wraps onto outstanding ticket %0d", i,
                        env.tap_next_ticket));
      for (int k = 0; k < WrapTries; k++) begin
        int refusals;
        refusals = env.tap_guard_refused;
        env.tap_try(t, ok);
        if (ok) begin
          break;
        end
        wrap_refused += env.tap_guard_refused - refusals;
      end
      if (stuck.done) begin
        tb_error("the held TAP request completed while its clock was stopped");
      end
      inst_clk_stop[StuckRing][StuckNode] = 1'b0;
      env.tap_wait_done(stuck);
      if (!ok) begin
        env.tap_issue(t);
        if (t.ticket != stuck.ticket) begin
          tb_error($sformatf("request after the refusals took ticket %0d, expected %0d",
                             t.ticket, stuck.ticket));
        end
      end
    end else begin
      env.tap_issue(t);
    end
  end
  inst_clk_stop[StuckRing][StuckNode] = 1'b0;
  env.tap_wait_done(stuck);
  env.tap_drain();
  inst_ack_delay[StuckRing][StuckNode] = -1;

  tb_note($sformatf("request %0d met the outstanding ticket, refused %0d times; held request ended %s",
                    wrap_index, wrap_refused, code_name(stuck.code)));
  if (wrap_index < 0) begin
    tb_error("no request wrapped onto the held ticket, the case was not reached");
  end else if (wrap_refused != WrapTries) begin
    tb_error($sformatf("TAP refused the request on outstanding ticket %0d %0d times in %0d tries",
                       stuck.ticket, wrap_refused, WrapTries));
  end

  // The held node works again
  wait_cycles(2000);
  t = tap_make(OpWrite, StuckRing, StuckNode, 16'(InstScratch) + 16'h69, unique_data());
  t.allowed = CodeOk | (1 << CplBusy);
  env.tap_issue(t);
  env.tap_drain();
endtask

// =============================================================================
// Test selection
// =============================================================================

task automatic run_test_faultlog(string name, output bit found);
  found = 1'b1;
  case (name)
    "faultlog_causes":   test_faultlog_causes();
    "faultlog_coincide": test_faultlog_coincide();
    "faultlog_overflow": test_faultlog_overflow();
    "tap_ticket_wrap":   test_tap_ticket_wrap();
    default: found = 1'b0;
  endcase
endtask
