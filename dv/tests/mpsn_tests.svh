// =============================================================================
// mpsn_tests.svh : top-level test programs of the testbench
// =============================================================================

// =============================================================================
// Shared steps
// =============================================================================

int unsigned data_counter = 0;

// Set while a test needs the APB bus for itself; random traffic waits
bit apb_hold = 1'b0;

function automatic logic [31:0] unique_data();
  data_counter++;
  return {data_counter[19:0], 12'($urandom)};
endfunction

// Link settings that must hold from reset
task automatic setup_links(string name);
  if (name == "delin") begin
    for (int l = 0; l <= Nodes2; l++) begin
      link_ctl[2][l].base_delay = PktLen + 4;
    end
  end
endtask

task automatic wait_cycles(int count);
  repeat (count) @(posedge clk);
endtask

// Holds an access on the instrument port of node r.n: the caller sets the
// node's acknowledge delay to HeldAckDelay, and the clock stops once the
// access is raised. The node answers nothing for it until the clock runs
// again, and it completes that many instrument cycles later.
localparam int HeldAckDelay = 400;

task automatic stop_when_raised(int r, int n, int limit = 20000);
  longint unsigned start;
  start = cycle;
  while (!inst_req_high[r][n] && (cycle - start <= limit)) begin
    @(posedge clk);
  end
  if (!inst_req_high[r][n]) begin
    tb_error($sformatf("no access raised at node %0d.%0d within %0d cycles", r, n, limit));
  end
  inst_clk_stop[r][n] = 1'b1;
endtask

task automatic wait_rings_sync(int limit, bit [3:0] rings = 4'hF);
  logic [31:0]     status;
  bit              all_sync;
  longint unsigned start;
  start = cycle;
  forever begin
    all_sync = 1'b1;
    for (int r = 0; r < NumRings; r++) begin
      if (rings[r]) begin
        env.csr_read(RegRingStat + 4 * r, status);
        if (status[1:0] != DelinSync || status[5] || status[4]) begin
          all_sync = 1'b0;
        end
      end
    end
    if (all_sync) begin
      break;
    end
    if (cycle - start > limit) begin
      tb_error($sformatf("rings %b not in SYNC %0d cycles after start, last status %08h", rings,
                         limit, status));
      break;
    end
    wait_cycles(32);
  end
endtask

task automatic init_controller();
  env.csr_expect(RegId, 32'h4D50_0103);
  env.csr_write(RegNodeCount, {8'(Nodes3), 8'(Nodes2), 8'(Nodes1), 8'(Nodes0)});
  wait_rings_sync(40000);
endtask

function automatic logic [15:0] pick_plain_reg(int node);
  int pick;
  pick = $urandom_range(0, 99);
  if (pick < 70) begin
    return 16'(InstScratch) + 16'($urandom_range(0, 15));
  end else if (pick < 85) begin
    return 16'(InstDacBase) + 16'($urandom_range(0, InstDacCount - 1));
  end else if (pick < 95) begin
    return 16'(InstTiaGain);
  end
  return 16'(InstHeater);
endfunction

function automatic logic [15:0] pick_read_reg(int node);
  int pick;
  pick = $urandom_range(0, 99);
  if (pick < 75) begin
    return pick_plain_reg(node);
  end else if (pick < 80) begin
    return 16'(InstStatus);
  end else if (pick < 85) begin
    return 16'(InstMonitor);
  end else if (pick < 90) begin
    return 16'(InstAdcData);
  end else if (pick < 95) begin
    return 16'h8000;
  end
  return 16'(InstDacOutBase) + 16'($urandom_range(0, InstDacCount - 1));
endfunction

// Random reads, writes and read-modify-writes on the rings in the mask
task automatic random_traffic(bit [3:0] rings, int count, int unsigned allowed,
                              int max_pending = 24, int node_mask_ring = -1,
                              int only_node = -1);
  bit got;
  for (int i = 0; i < count; i++) begin
    mpsn_txn t;
    int      r;
    int      n;
    int      kind;
    bit      use_window;
    while (apb_hold) begin
      @(posedge clk);
    end
    do begin
      r = $urandom_range(0, NumRings - 1);
    end while (!rings[r]);
    n = $urandom_range(0, ring_nodes[r] - 1);
    if (r == node_mask_ring && only_node >= 0) begin
      n = only_node;
    end
    kind       = $urandom_range(0, 99);
    use_window = 1'b0;
    if (kind < 40) begin
      t          = env.make(OpWrite, r, n, pick_plain_reg(n), unique_data());
      use_window = 1'b1;
    end else if (kind < 50) begin
      t = env.make(OpWrite, r, n, pick_plain_reg(n), unique_data());
    end else if (kind < 88) begin
      t = env.make(OpRead, r, n, pick_read_reg(n));
    end else begin
      t = env.make(OpRmw, r, n, 16'(InstScratch) + 16'($urandom_range(0, 15)), unique_data(),
                   32'($urandom));
    end
    t.allowed = allowed;
    env.issue(t, use_window);
    while (env.pending.size() > max_pending) begin
      while (apb_hold) begin
        @(posedge clk);
      end
      env.pop_completion(got);
    end
    if ($urandom_range(0, 3) == 0 && !apb_hold) begin
      env.pop_completion(got);
    end
  end
endtask

task automatic check_node_status(bit [3:0] rings);
  mpsn_txn t;
  for (int r = 0; r < NumRings; r++) begin
    if (!rings[r]) begin
      continue;
    end
    for (int n = 0; n < ring_nodes[r]; n++) begin
      env.read_wait(r, n, 16'h8008, t);
      if (t.done && t.code == CplOk && t.cpl_data[1:0] != DelinSync) begin
        tb_error($sformatf("node %0d.%0d NODE_STATUS %08h not in SYNC", r, n, t.cpl_data));
      end
    end
  end
endtask

task automatic read_counters(int ring, output int unsigned counts [8]);
  logic [31:0] value;
  for (int k = 0; k < 8; k++) begin
    env.csr_read(RegCount + 32 * ring + 4 * k, value);
    counts[k] = value[15:0];
  end
endtask

// =============================================================================
// directed: registers, every ring and node, window and descriptor paths
// =============================================================================

task automatic test_directed();
  mpsn_txn     t;
  logic [31:0] value;
  logic [31:0] build;
  bit          slverr;
  int          offsets [16] = '{RegDescOp, RegDescAddr, RegDescData, RegDescMask, RegDescPoll,
                                RegAttempt, RegRetry, RegQuar, RegFailLimit, RegRmwLimit,
                                RegTickDiv, RegIdleMin, RegFlushLen, RegDelin, RegDownTime,
                                RegIrqMask};

  // Reset values, before anything is written
  env.csr_expect(RegId, 32'h4D50_0103);
  foreach (offsets[i]) begin
    env.csr_check(offsets[i]);
  end
  env.csr_check(RegNodeCount);
  env.csr_expect(RegTicket, 32'h0, 32'hFF);
  env.csr_expect(RegCplHead, 32'h0);
  env.csr_expect(RegCplLevel, 32'h0);
  env.csr_expect(RegRingCtrl, 32'h0);
  env.csr_read(RegBuild, build);
  env.csr_expect(RegBuild, 32'h0000_1040, 32'h0000_FFF0);
  tb_note($sformatf("BUILD %08h: TAP %0d sequencer %0d broadcast %0d", build, build[0], build[1],
                    build[2]));
  if (!build[0] && (tdo !== 1'b0 || tdo_en !== 1'b0)) begin
    tb_error("TAP not built but tdo_o or tdo_en_o not low");
  end

  // Writable fields, then the reset values back
  foreach (offsets[i]) begin
    value = $urandom;
    env.csr_write(offsets[i], value);
    env.csr_check(offsets[i]);
  end
  foreach (offsets[i]) begin
    env.csr_write(offsets[i], (offsets[i] == RegDescOp || offsets[i] == RegDescAddr
                               || offsets[i] == RegDescData || offsets[i] == RegDescMask
                               || offsets[i] == RegDescPoll || offsets[i] == RegIrqMask)
                              ? 32'h0 : mpsn_ref_model_reset(offsets[i]));
    env.csr_check(offsets[i]);
  end
  env.desc_last.delete();

  // Refused transfers
  env.apb.xfer(1'b1, RegIrqMask, 32'h7FF, 4'h3, value, slverr);
  if (!slverr) begin
    tb_error("CSR write with pstrb 0011 did not end with pslverr");
  end
  env.csr_check(RegIrqMask);
  env.apb.xfer(1'b0, 32'h0000_1000, 32'h0, 4'h0, value, slverr);
  if (!slverr) begin
    tb_error("read of 0x0000_1000 did not end with pslverr");
  end
  env.apb.xfer(1'b0, 32'h4000_0000, 32'h0, 4'h0, value, slverr);
  if (!slverr) begin
    tb_error("read of 0x4000_0000 did not end with pslverr");
  end
  env.apb.xfer(1'b0, window_addr(0, 0, 16'h0100), 32'h0, 4'h0, value, slverr);
  if (!slverr) begin
    tb_error("read of the instrument window did not end with pslverr");
  end
  env.csr_expect(RegTicket, 32'h0, 32'hFF);

  // Rings and nodes reach SYNC
  init_controller();
  check_node_status(4'hF);

  // Every ring and node, both request paths
  for (int r = 0; r < NumRings; r++) begin
    for (int n = 0; n < ring_nodes[r]; n++) begin
      env.write(r, n, 16'(InstScratch) + 16'(n), unique_data());
      t = env.make(OpWrite, r, n, 16'(InstScratch) + 16'h20 + 16'(n), unique_data());
      env.issue(t);
      env.read(r, n, 16'(InstScratch) + 16'(n));
      env.read(r, n, 16'(InstScratch) + 16'h20 + 16'(n));
      env.write(r, n, 16'(InstDacBase) + 16'd3, $urandom);
      env.read(r, n, 16'(InstDacBase) + 16'd3);
      env.write(r, n, 16'(InstTiaGain), $urandom);
      env.read(r, n, 16'(InstTiaGain));
      env.read(r, n, 16'h8000);
      env.write(r, n, 16'h8001, $urandom);
      env.read(r, n, 16'h8001);
      env.read(r, n, 16'h8003);
      env.read(r, n, 16'h8004);
      env.read(r, n, 16'h8009, 1 << CplBadReg);
      env.write(r, n, 16'h8000, 32'h1, 1 << CplBadReg);
      env.read(r, n, 16'h8011);
      env.read(r, n, 16'h8010);
      env.read(r, n, 16'(InstStatus));
    end
  end
  env.drain();
  env.csr_expect(RegTicket, 32'(env.model.next_ticket), 32'hFF);
  env.csr_expect(RegCplLevel, 32'h0, 32'hFFFF);

  // Read-modify-write on instrument and node-local registers
  for (int r = 0; r < NumRings; r++) begin
    t = env.make(OpRmw, r, 0, 16'(InstScratch) + 16'h40, 32'hA5A5_0000, 32'hFFFF_0000);
    env.issue(t);
    t = env.make(OpRmw, r, ring_nodes[r] - 1, 16'h8001, 32'h0000_00F0, 32'h0000_00FF);
    env.issue(t);
  end
  env.drain();

  // Poll loops on the thermal model and the ADC busy bit
  env.write(0, 0, 16'(InstHeater), 32'h0000_4000);
  t = env.make(OpPoll, 0, 0, 16'(InstThermal), 32'h1, 32'h1);
  t.poll_interval = 1;
  t.poll_timeout  = 400;
  env.issue(t);
  env.write(1, 0, 16'(InstAdcCtrl), 32'h0);
  t = env.make(OpPoll, 1, 0, 16'(InstAdcCtrl), 32'h0, 32'h8000_0000);
  t.poll_interval = 1;
  t.poll_timeout  = 50;
  env.issue(t);
  env.read(1, 0, 16'(InstAdcData));
  env.drain();

  // Poll that never matches ends at its timeout
  begin
    longint unsigned pushed;
    longint unsigned limit_lo;
    t = env.make(OpPoll, 2, 0, 16'(InstScratch) + 16'h41, 32'hFFFF_FFFF, 32'hFFFF_FFFF);
    env.write(2, 0, 16'(InstScratch) + 16'h41, 32'h0);
    env.drain();
    t.poll_interval = 2;
    t.poll_timeout  = 8;
    t.allowed       = 1 << CplPollTimeout;
    env.issue(t);
    pushed = t.push_at;
    env.wait_done(t);
    limit_lo = pushed + 8 * 450;
    if (t.done && t.code == CplPollTimeout && t.cpl_at < limit_lo) begin
      tb_error($sformatf("poll timeout after %0d cycles, programmed %0d", t.cpl_at - pushed,
                         8 * 450));
    end
  end

  // Invalid operation, reserve and release
  t = env.make(OpInvalid, 3, 0, 16'h0100);
  t.allowed = 1 << CplUnsupported;
  env.issue(t);
  t = env.make(OpReserve, 3, 1, 16'h0);
  env.issue(t);
  env.wait_done(t);
  env.csr_expect(RegReserved + 8 * 3, 32'h2);
  env.write(3, 1, 16'(InstScratch), unique_data());
  t = env.make(OpRelease, 3, 1, 16'h0);
  env.issue(t);
  env.wait_done(t);
  env.csr_expect(RegReserved + 8 * 3, 32'h0);

  // Broadcast to a group
  if (build[2]) begin
    for (int n = 0; n < ring_nodes[1]; n++) begin
      env.write(1, n, 16'h8001, (n == 0) ? 32'h0 : 32'h0000_0008);
    end
    env.drain();
    t = env.make(OpBroadcast, 1, 3, 16'(InstScratch) + 16'h50, unique_data());
    t.ack_expected = ring_nodes[1] - 1;
    env.issue(t);
    env.wait_done(t);
    env.csr_expect(RegBcastMap + 8 * 1, 32'((64'h1 << ring_nodes[1]) - 2));
    for (int n = 0; n < ring_nodes[1]; n++) begin
      env.read(1, n, 16'(InstScratch) + 16'h50);
    end
  end
  env.drain();
endtask

function automatic logic [31:0] mpsn_ref_model_reset(int offset);
  mpsn_ref_model fresh;
  fresh = new();
  return fresh.csr_read(offset);
endfunction

// =============================================================================
// random: read and write traffic on all rings with APB idle cycles
// =============================================================================

task automatic test_random();
  int count;
  if (!$value$plusargs("COUNT=%d", count)) begin
    count = 1500;
  end
  init_controller();
  env.apb.idle_pct = 30;
  random_traffic(4'hF, count, CodeOk);
  env.drain();
  check_node_status(4'hF);
  env.drain();
endtask

// =============================================================================
// throughput: acknowledged writes per second on 64-node rings
// =============================================================================

// Every ring keeps one write until the controller accepts it. A refused write
// is tried again at the next turn of its own ring, so a refusal delays a ring
// but never costs it a write. One completion read follows every push attempt.
// A turn is passed while the next APB ticket is still outstanding, as firmware
// must do, because an old and a new request with one ticket on one ring cannot
// be told apart. +TICKET_GUARD=0 pushes anyway.
task automatic throughput_load(bit [3:0] rings, longint unsigned window,
                               output real rates [NumRings]);
  mpsn_txn         held     [NumRings];
  int unsigned     start_ok [NumRings];
  int unsigned     refusals [NumRings];
  int unsigned     start_transfers;
  int unsigned     window_ok;
  longint unsigned start_at;
  longint unsigned span;
  real             total;
  bit              got;
  int              ring;
  int unsigned     guard;
  int unsigned     guarded;

  if (!$value$plusargs("TICKET_GUARD=%d", guard)) begin
    guard = 1;
  end
  guarded = 0;
  ring    = 0;
  while (!rings[ring]) begin
    ring++;
  end
  for (int r = 0; r < NumRings; r++) begin
    held[r]     = null;
    refusals[r] = 0;
    rates[r]    = 0.0;
  end

  // Warm-up, then the measurement window
  for (int phase = 0; phase < 2; phase++) begin
    longint unsigned stop_at;
    if (phase == 1) begin
      start_at        = cycle;
      start_transfers = env.apb.transfers;
      for (int r = 0; r < NumRings; r++) begin
        start_ok[r] = env.ok_writes[r];
      end
    end
    stop_at = cycle + ((phase == 0) ? 4000 : window);
    while (cycle < stop_at) begin
      bit ok;
      if (held[ring] == null) begin
        held[ring] = env.make(OpWrite, ring, $urandom_range(0, ring_nodes[ring] - 1),
                              16'(InstScratch) + 16'($urandom_range(0, 255)), unique_data());
      end
      if (guard != 0 && env.pending.exists(env.model.next_ticket)) begin
        guarded++;
      end else begin
        env.try_window(held[ring], ok);
        if (ok) begin
          held[ring] = null;
        end else if (phase == 1) begin
          refusals[ring]++;
        end
      end
      env.pop_completion(got);
      do begin
        ring = (ring + 1) % NumRings;
      end while (!rings[ring]);
    end
  end
  span = cycle - start_at;

  // Figures of the window
  window_ok = 0;
  total     = 0.0;
  for (int r = 0; r < NumRings; r++) begin
    if (rings[r]) begin
      window_ok += env.ok_writes[r] - start_ok[r];
      rates[r] = real'(env.ok_writes[r] - start_ok[r]) * 450.0 / real'(span);
      total += rates[r];
      $display("THROUGHPUT ring %0d: %0.2f M/s", r, rates[r]);
      $display("NOTE    ring %0d refused pushes %0d", r, refusals[r]);
    end
  end
  $display("NOTE    aggregate %0.2f M/s over %0d cycles, %0.2f APB transfers per write",
           total, span,
           real'(env.apb.transfers - start_transfers) / real'((window_ok == 0) ? 1 : window_ok));
  $display("NOTE    turns passed on an outstanding ticket %0d", guarded);

  // Held writes are issued too, so none is dropped
  for (int r = 0; r < NumRings; r++) begin
    if (held[r] != null) begin
      env.issue(held[r], 1'b1);
    end
  end
  env.drain();
endtask

function automatic void throughput_check(bit [3:0] rings, real rates [NumRings]);
  for (int r = 0; r < NumRings; r++) begin
    if (rings[r] && rates[r] < 20.0) begin
      tb_error($sformatf("ring %0d acknowledged %0.2f M writes/s, target 20 M/s", r, rates[r]));
    end
  end
endfunction

// All four rings loaded at once
task automatic test_throughput();
  longint unsigned window;
  real             rates [NumRings];
  if (!$value$plusargs("WINDOW=%d", window)) begin
    window = 20000;
  end
  init_controller();
  env.final_check = 1'b1;
  throughput_load(4'hF, window, rates);
  throughput_check(4'hF, rates);
  $display("NOTE    max wait states %0d", env.apb.max_wait);
endtask

// One ring loaded at a time, the others idle
task automatic test_throughput_single();
  longint unsigned window;
  real             rates [NumRings];
  real             single [NumRings];
  if (!$value$plusargs("WINDOW=%d", window)) begin
    window = 20000;
  end
  init_controller();
  env.final_check = 1'b1;
  for (int r = 0; r < NumRings; r++) begin
    throughput_load(4'(1 << r), window, rates);
    single[r] = rates[r];
  end
  throughput_check(4'hF, single);
  $display("NOTE    max wait states %0d", env.apb.max_wait);
endtask

// =============================================================================
// errors: one corrupted byte per 10,000 on every ring
// =============================================================================

task automatic set_ring_errors(int every);
  for (int r = 0; r < NumRings; r++) begin
    ring_flip_every[r] = every;
    for (int l = 0; l <= ring_nodes[r]; l++) begin
      link_ctl[r][l].flip_every = (every == 0) ? 0 : every * (ring_nodes[r] + 1);
    end
  end
endtask

task automatic test_errors();
  int          count;
  int unsigned counts [8];
  if (!$value$plusargs("COUNT=%d", count)) begin
    count = 2500;
  end
  init_controller();
  env.model.clean  = 1'b0;
  env.budget_check = 1'b1;
  env.apb.idle_pct = 10;
  set_ring_errors(10000);
  random_traffic(4'hF, count, CodesAny);
  set_ring_errors(0);
  env.drain();
  for (int r = 0; r < NumRings; r++) begin
    int unsigned flips;
    flips = 0;
    for (int l = 0; l <= ring_nodes[r]; l++) begin
      flips += link_flips[r][l];
    end
    read_counters(r, counts);
    $display("NOTE    ring %0d: %0d bytes corrupted, counters hec %0d crc %0d stale %0d dup %0d unserved %0d retx %0d timeout %0d synclost %0d, worst answer %0d cycles",
             r, flips, counts[0], counts[1], counts[2], counts[3], counts[4], counts[5], counts[6],
             counts[7], env.budget_worst[r]);
    if (flips == 0) begin
      tb_error($sformatf("ring %0d: no byte was corrupted, the test did not exercise errors", r));
    end
  end
  wait_rings_sync(40000);
  random_traffic(4'hF, 200, CodeOk);
  env.drain();
endtask

// =============================================================================
// delin: SYNC from reset, recovery after garbage and slips, other rings busy
// =============================================================================

// Last cycle of disturbance at the input of each member of ring 2. Garbage
// that a node forwards reaches the next member after the node and link
// latency, so the later of the two ends counts.
longint unsigned disturbed_until [MaxLinks];

task automatic delin_fault_ends();
  disturbed_until[0] = link_fault_end[2][0];
  for (int l = 1; l <= Nodes2; l++) begin
    longint unsigned forwarded;
    forwarded = disturbed_until[l-1] + 2 + longint'(link_ctl[2][l].base_delay);
    disturbed_until[l] = (link_fault_end[2][l] > forwarded) ? link_fault_end[2][l] : forwarded;
  end
endtask

task automatic delin_measure(string what);
  int limit;
  limit = 7 * PktLen;
  delin_fault_ends();
  for (int n = 0; n < Nodes2; n++) begin
    longint unsigned fault_end;
    fault_end = disturbed_until[n];
    if (probe_first_conv[2][n] == 0) begin
      tb_error($sformatf("%s: node 2.%0d converted no probe after the fault", what, n));
      continue;
    end
    $display("NOTE    %s: node 2.%0d converts a probe %0d bytes after the fault, last refused probe %0d bytes after",
             what, n, longint'(probe_first_conv[2][n]) - longint'(fault_end),
             (probe_last_unconv[2][n] > fault_end) ? probe_last_unconv[2][n] - fault_end : 0);
    if (probe_last_unconv[2][n] >= fault_end + limit) begin
      tb_error($sformatf("%s: node 2.%0d still refused a probe %0d bytes after the fault, limit %0d",
                         what, n, probe_last_unconv[2][n] - fault_end, limit));
    end
  end
endtask

task automatic probes(bit on);
  for (int l = 0; l < Nodes2; l++) begin
    link_ctl[2][l].probe = on;
  end
  if (on) begin
    env.model.probes_used = 1'b1;
  end
endtask

task automatic clear_probe_marks();
  for (int n = 0; n < Nodes2; n++) begin
    probe_first_conv[2][n]  = 0;
    probe_last_unconv[2][n] = 0;
  end
endtask

task automatic slow_instruments(bit [3:0] rings, int delay);
  for (int r = 0; r < NumRings; r++) begin
    if (rings[r]) begin
      for (int n = 0; n < ring_nodes[r]; n++) begin
        inst_ack_delay[r][n] = delay;
      end
    end
  end
endtask

// Window writes to every node of the rings, with slow instruments, so the
// rings stay busy for a while without further APB transfers
task automatic load_other_rings(bit [3:0] rings, int per_node);
  slow_instruments(rings, 30);
  for (int k = 0; k < per_node; k++) begin
    for (int r = 0; r < NumRings; r++) begin
      if (rings[r]) begin
        for (int n = 0; n < ring_nodes[r]; n++) begin
          mpsn_txn t;
          bit      ok;
          t = env.make(OpWrite, r, n, 16'(InstScratch) + 16'($urandom_range(0, 15)),
                       unique_data());
          env.try_window(t, ok);
        end
      end
    end
  end
endtask

function automatic int count_requests(bit [3:0] rings, longint unsigned from,
                                      longint unsigned upto);
  int count;
  count = 0;
  for (int r = 0; r < NumRings; r++) begin
    if (rings[r]) begin
      for (int n = 0; n < ring_nodes[r]; n++) begin
        for (int i = 0; i < tx_req[r][n].size(); i++) begin
          if (tx_req[r][n][i].at >= from && tx_req[r][n][i].at <= upto) begin
            count++;
          end
        end
      end
    end
  end
  return count;
endfunction

// Polls RING_STATUS of ring 2 from the start of a fault and returns the
// first cycle it reads SYNC after its last read outside SYNC
task automatic controller_recovery(int span, output longint unsigned at, output bit left_sync);
  logic [31:0]     status;
  longint unsigned start;
  start     = cycle;
  left_sync = 1'b0;
  at        = 0;
  while (cycle - start < span) begin
    env.csr_read(RegRingStat + 8, status);
    if (status[1:0] != DelinSync) begin
      left_sync = 1'b1;
      at        = 0;
    end else if (at == 0) begin
      at = cycle;
    end
  end
endtask

task automatic test_delin();
  longint unsigned sync_at;
  bit              left_sync;
  bit              traffic_done;
  int              burst;
  init_controller();
  check_node_status(4'hF);
  env.model.clean = 1'b0;
  traffic_done    = 1'b0;
  fork
    begin
      random_traffic(4'b1011, 1200, CodeOk, 12);
      traffic_done = 1'b1;
    end
    begin
      // Garbage on every link of ring 2 at once
      probes(1'b1);
      for (int round = 0; round < 3; round++) begin
        logic [31:0]     lost;
        longint unsigned burst_at;
        int              other_tx;
        wait_cycles(2000);

        // The status loop below is the only APB traffic during the burst. The
        // other rings carry a batch of slow writes queued just before it.
        apb_hold = 1'b1;
        load_other_rings(4'b1011, 8);
        env.csr_read(RegCount + 32 * 2 + 4 * 7, lost);
        clear_probe_marks();
        burst    = $urandom_range(150, 400);
        burst_at = cycle;
        for (int l = 0; l <= Nodes2; l++) begin
          link_ctl[2][l].garbage_len = burst + $urandom_range(0, 15);
          link_ctl[2][l].garbage_cmd++;
        end
        controller_recovery(burst + 2000, sync_at, left_sync);
        env.csr_read(RegCount + 32 * 2 + 4 * 7, lost);
        other_tx = count_requests(4'b1011, burst_at, burst_at + burst);
        apb_hold = 1'b0;
        slow_instruments(4'b1011, -1);
        $display("NOTE    garbage %0d: %0d bytes, loss of SYNC counted %0d, %0d requests sent on the other rings during the burst",
                 round, burst, lost[15:0], other_tx);
        if (lost[15:0] == 0) begin
          tb_error($sformatf("garbage %0d: COUNT[2][7] counted no loss of SYNC", round));
        end
        if (other_tx == 0) begin
          tb_error($sformatf("garbage %0d: the other rings carried no requests during the burst",
                             round));
        end
        delin_measure($sformatf("garbage %0d", round));
        if (sync_at == 0 || !left_sync) begin
          tb_error($sformatf("controller receiver of ring 2: left SYNC %0d, back in SYNC at %0d",
                             left_sync, sync_at));
        end else begin
          $display("NOTE    garbage %0d: controller receiver in SYNC %0d bytes after the burst, left SYNC %0d",
                   round, sync_at - disturbed_until[Nodes2], left_sync);
          if (sync_at > disturbed_until[Nodes2] + 7 * PktLen + 8) begin
            tb_error($sformatf("controller receiver took %0d bytes to return to SYNC",
                               sync_at - disturbed_until[Nodes2]));
          end
        end
      end

      // A slip on each link in turn
      for (int l = 0; l <= Nodes2; l++) begin
        wait_cycles(3000);
        clear_probe_marks();
        link_ctl[2][l].slip_dir = (l % 2 == 0) ? 1 : -1;
        link_ctl[2][l].slip_cmd++;
        wait_cycles(400);
        if (l < Nodes2) begin
          longint unsigned fault_end;
          fault_end = link_fault_end[2][l];
          if (probe_first_conv[2][l] == 0) begin
            tb_error($sformatf("slip on link %0d: node 2.%0d converted no probe", l, l));
          end else begin
            $display("NOTE    slip on link %0d: node 2.%0d converts %0d bytes after the slip",
                     l, l, probe_first_conv[2][l] - fault_end);
            if (probe_last_unconv[2][l] >= fault_end + 7 * PktLen) begin
              tb_error($sformatf("slip on link %0d: node 2.%0d refused a probe %0d bytes after",
                                 l, l, probe_last_unconv[2][l] - fault_end));
            end
          end
        end
      end
      probes(1'b0);
    end
  join
  wait_rings_sync(40000);

  // Firmware resynchronization of ring 2 while the others carry traffic
  fork
    random_traffic(4'b1011, 300, CodeOk, 12);
    begin
      wait_cycles(500);
      env.csr_write(RegRingCtrl, 32'h4);
      wait_cycles(2000);
    end
  join
  wait_rings_sync(40000);
  random_traffic(4'hF, 300, CodeOk);
  env.drain();
  check_node_status(4'hF);
  env.drain();
endtask

// =============================================================================
// Resets in mid-traffic
// =============================================================================

// Pending requests vanish with the controller; their outcome is open
task automatic forget_pending();
  int key;
  if (env.pending.first(key)) begin
    do begin
      mpsn_txn t;
      t = env.pending[key];
      if (t.op inside {OpRead, OpWrite, OpRmw, OpPoll}) begin
        env.model.make_loose(t.ring, t.node);
      end
    end while (env.pending.next(key));
  end
  env.pending.delete();
  for (int r = 0; r < NumRings; r++) begin
    for (int n = 0; n < MaxNodes; n++) begin
      env.node_order[r][n].delete();
    end
  end
endtask

task automatic test_reset_core();
  logic [31:0] value;
  init_controller();
  random_traffic(4'hF, 300, CodeOk, 40);
  env.drain();
  random_traffic(4'hF, 40, CodeOk, 40);

  // Core reset with requests in flight
  @(posedge clk);
  core_rst_hold = 1'b1;
  wait_cycles(30);
  tb_note($sformatf("core reset with %0d requests in flight", env.pending.size()));
  forget_pending();
  env.model.reset_controller();
  env.desc_last.delete();
  core_rst_hold     = 1'b0;
  env.apb.reset_end = cycle;

  // Access in the first cycle after release
  env.csr_read(RegId, value);
  if (value != 32'h4D50_0103) begin
    tb_error($sformatf("first read after core reset returned %08h", value));
  end
  tb_note($sformatf("first transfer after core reset waited %0d states at most",
                    env.apb.max_wait));
  env.csr_expect(RegTicket, 32'h0, 32'hFF);
  env.csr_write(RegNodeCount, {8'(Nodes3), 8'(Nodes2), 8'(Nodes1), 8'(Nodes0)});
  wait_rings_sync(40000);

  // Accesses queued in the nodes before the reset finish on their own
  wait_cycles(6000);
  for (int r = 0; r < NumRings; r++) begin
    for (int n = 0; n < ring_nodes[r]; n++) begin
      env.model.make_loose(r, n);
      env.model.loose[r][n] = 1'b0;
    end
  end
  random_traffic(4'hF, 300, CodeOk);
  env.drain();
endtask

task automatic test_reset_node();
  bit got;
  init_controller();
  env.model.clean = 1'b0;
  random_traffic(4'b0010, 200, CodeOk);
  env.drain();
  fork
    random_traffic(4'b0010, 600, CodeOk | CodesUnknown | (1 << CplBusy), 12, 1, -1);
    begin
      wait_cycles(3000);
      node_rst_hold[1][1] = 1'b1;
      wait_cycles(200);
      env.model.reset_node_regs(1, 1);
      node_rst_hold[1][1] = 1'b0;
      tb_note("node 1.1 ring-side reset released");
    end
  join
  env.drain();

  // Requests straight after the release, then the state is read back
  node_rst_hold[1][1] = 1'b1;
  wait_cycles(50);
  env.model.reset_node_regs(1, 1);
  node_rst_hold[1][1] = 1'b0;
  env.write(1, 1, 16'(InstScratch) + 16'h7, unique_data(), CodeOk | CodesUnknown);
  env.read(1, 1, 16'h8001, CodeOk | CodesUnknown);
  env.drain();
  random_traffic(4'b0010, 200, CodeOk);
  env.drain();
endtask

task automatic test_reset_inst();
  init_controller();
  env.model.clean = 1'b0;
  random_traffic(4'b1000, 200, CodeOk);
  env.drain();
  fork
    random_traffic(4'b1000, 600, CodeOk | (1 << CplInstReset), 12);
    begin
      wait_cycles(3000);
      inst_rst_hold[3][0] = 1'b1;
      wait_cycles(3000);
      inst_rst_hold[3][0] = 1'b0;
      tb_note("node 3.0 instrument reset released");
      env.write(3, 0, 16'(InstScratch) + 16'h9, unique_data(), CodeOk | (1 << CplInstReset));
    end
  join
  env.drain();
  wait_cycles(200);
  env.write(3, 0, 16'(InstScratch) + 16'h9, unique_data());
  env.read(3, 0, 16'(InstScratch) + 16'h9);
  random_traffic(4'b1000, 200, CodeOk);
  env.drain();
endtask

// =============================================================================
// Corner cases
// =============================================================================

// A FINAL that arrives after a retransmission, then after the last deadline
task automatic test_late_response();
  mpsn_txn     t;
  int unsigned counts [8];
  init_controller();
  env.model.clean = 1'b0;
  env.csr_write(RegAttempt, 32'd600);
  env.write(0, 1, 16'h8003, 32'h0000_FFFF);
  env.drain();
  inst_ack_delay[0][1] = 200;
  read_counters(0, counts);

  // Answer after the first retransmission, within the budget
  t = env.make(OpWrite, 0, 1, 16'(InstScratch) + 16'h3, unique_data());
  env.issue(t);
  env.wait_done(t);
  read_counters(0, counts);
  if (counts[5] == 0) begin
    tb_error("no retransmission counted although the answer came after ATTEMPT_TIME");
  end

  // Answer just after the last deadline: TIMEOUT, the late FINAL is refused
  env.csr_write(RegRetry, 32'd0);
  t = env.make(OpWrite, 0, 1, 16'(InstScratch) + 16'h4, unique_data());
  t.allowed = 1 << CplTimeout;
  env.issue(t);
  env.wait_done(t);
  wait_cycles(3000);
  read_counters(0, counts);
  if (counts[2] + counts[3] == 0) begin
    tb_error("the late FINAL of a timed-out tag was not counted as stale or duplicate");
  end
  inst_ack_delay[0][1] = -1;
  env.csr_write(RegRetry, 32'd3);
  for (int i = 0; i < 40; i++) begin
    env.write(0, 1, 16'(InstScratch) + 16'(i % 8), unique_data(), CodeOk | (1 << CplBusy));
    env.read(0, 1, 16'(InstScratch) + 16'(i % 8), CodeOk | (1 << CplBusy));
  end
  env.drain();
  env.csr_write(RegAttempt, 32'h1000);
  env.write(0, 1, 16'h8003, 32'h0000_0400);
  random_traffic(4'hF, 200, CodeOk);
  env.drain();
endtask

// Corruption inside the CRC-16 bytes of requests and responses
task automatic test_crc_corrupt();
  int unsigned counts [8];
  init_controller();
  env.model.clean = 1'b0;
  env.csr_write(RegAttempt, 32'd1500);
  for (int i = 0; i < 8; i++) begin
    int link;
    int kind;
    link = (i % 2 == 0) ? 2 : 3;
    kind = (i % 2 == 0) ? int'(KindRequest) : int'(KindResponse);
    link_ctl[1][link].corrupt_kind   = kind;
    link_ctl[1][link].corrupt_node   = 2;
    link_ctl[1][link].corrupt_offset = 14 + (i / 2) % 2;
    link_ctl[1][link].corrupt_cmd++;
    if (i < 4) begin
      env.write(1, 2, 16'(InstScratch) + 16'(i), unique_data());
    end else begin
      env.read(1, 2, 16'(InstScratch) + 16'(i - 4));
    end
    env.drain();
  end
  read_counters(1, counts);
  if (counts[1] == 0) begin
    tb_error("no bad CRC-16 counted after corrupted check bytes");
  end
  for (int l = 2; l <= 3; l++) begin
    $display("NOTE    link %0d corrupted %0d check bytes", l, link_corrupted[1][l]);
  end
  if (link_corrupted[1][2] + link_corrupted[1][3] != 8) begin
    tb_error("the fault model did not corrupt eight check bytes");
  end
  for (int i = 0; i < 4; i++) begin
    env.read(1, 2, 16'(InstScratch) + 16'(i));
  end
  env.csr_write(RegAttempt, 32'h1000);
  random_traffic(4'hF, 200, CodeOk);
  env.drain();
endtask

// Read-modify-write against a register the instrument updates itself
task automatic test_rmw_race();
  mpsn_txn t;
  init_controller();
  env.model.clean = 1'b0;
  hw_count_run    = 1'b1;
  for (int limit = 1; limit <= 4; limit += 3) begin
    env.csr_write(RegRmwLimit, 32'(limit));
    for (int i = 0; i < 60; i++) begin
      t = env.make(OpRmw, 2, i % ring_nodes[2], 16'(InstHwCount), unique_data(), 32'hFFFF_0000);
      t.allowed = CodeOk | (1 << CplConflict);
      env.issue(t);
    end
    env.drain();
  end
  hw_count_run = 1'b0;
  $display("NOTE    rmw outcomes: OK %0d CONFLICT %0d", env.model.code_count[CplOk],
           env.model.code_count[CplConflict]);
  if (env.model.code_count[CplConflict] == 0) begin
    tb_note("no rmw ended CONFLICT");
  end
  env.csr_write(RegRmwLimit, 32'd4);
endtask

// Broadcast where one member never answers
task automatic test_bcast_silent();
  mpsn_txn     t;
  logic [31:0] build;
  init_controller();
  env.model.clean = 1'b0;
  env.csr_read(RegBuild, build);
  if (!build[2]) begin
    tb_error("broadcast is not built, the test cannot run");
    return;
  end
  for (int n = 0; n < ring_nodes[3]; n++) begin
    env.write(3, n, 16'h8001, 32'h0000_0020);
  end
  env.drain();
  t = env.make(OpBroadcast, 3, 5, 16'(InstScratch) + 16'h60, unique_data());
  t.ack_expected = ring_nodes[3];
  env.issue(t);
  env.wait_done(t);
  env.csr_expect(RegBcastMap + 24, 32'((64'h1 << ring_nodes[3]) - 1));

  // Member 2 holds the write on its stopped instrument clock
  inst_ack_delay[3][2] = HeldAckDelay;
  t = env.make(OpBroadcast, 3, 5, 16'(InstScratch) + 16'h61, unique_data());
  t.ack_expected = ring_nodes[3];
  t.allowed      = 1 << CplPartial;
  env.issue(t);
  stop_when_raised(3, 2);
  env.wait_done(t);
  if (t.done && t.cpl_data != 32'(ring_nodes[3] - 1)) begin
    tb_error($sformatf("broadcast with a silent member counted %0d acknowledgements",
                       t.cpl_data));
  end
  env.csr_expect(RegBcastMap + 24, 32'((64'h1 << ring_nodes[3]) - 1) & ~32'h4);
  inst_clk_stop[3][2] = 1'b0;
  wait_cycles(4000);
  inst_ack_delay[3][2] = -1;
  for (int n = 0; n < ring_nodes[3]; n++) begin
    if (n != 2) begin
      env.read(3, n, 16'(InstScratch) + 16'h61);
    end
  end
  env.drain();
  env.model.make_loose(3, 2);
  env.write(3, 2, 16'(InstScratch) + 16'h62, unique_data(), CodeOk | (1 << CplBusy));
  env.drain();
endtask

// Stopped instrument clock and a node whose output is held
task automatic test_stall();
  mpsn_txn t;
  init_controller();
  env.model.clean = 1'b0;
  env.csr_write(RegAttempt, 32'd1500);

  // Stopped instrument clock: no write is applied that the completion denies,
  // and writes that arrive once the node has seen the stop are refused
  inst_clk_stop[0][2] = 1'b1;
  t = env.make(OpWrite, 0, 2, 16'(InstScratch) + 16'h5, unique_data());
  t.allowed = (1 << CplTimeout) | (1 << CplBridgeTmo) | (1 << CplBusy) | (1 << CplInstReset);
  env.issue(t);
  env.wait_done(t);
  for (int i = 0; i < 4; i++) begin
    env.write(0, 2, 16'(InstScratch) + 16'h6, unique_data(),
              (1 << CplTimeout) | (1 << CplBridgeTmo) | (1 << CplBusy) | (1 << CplNodeFailed) |
              (1 << CplInstReset));
  end
  env.drain();
  inst_clk_stop[0][2] = 1'b0;
  wait_cycles(3000);
  env.csr_write(RegFailed, 32'hFFFF_FFFF);
  env.csr_write(RegFailed + 4, 32'hFFFF_FFFF);
  for (int i = 0; i < 6; i++) begin
    env.write(0, 2, 16'(InstScratch) + 16'h7, unique_data(),
              CodeOk | (1 << CplBusy) | (1 << CplBridgeTmo) | CodesUnknown);
  end
  env.drain();
  env.read(0, 2, 16'(InstScratch) + 16'h7, CodeOk | (1 << CplBusy));
  env.drain();

  // Node 0.1 holds its output for 300 cycles in mid-traffic
  fork
    random_traffic(4'b0001, 300, CodeOk, 12);
    begin
      wait_cycles(2000);
      link_ctl[0][2].stall_len = 300;
      link_ctl[0][2].stall_cmd++;
    end
  join
  env.drain();
  env.csr_write(RegAttempt, 32'h1000);
  random_traffic(4'hF, 200, CodeOk);
  env.drain();
endtask

// =============================================================================
// TAP host
// =============================================================================

// Resets the TAP state machine, checks IDCODE and BYPASS, selects PACKET
task automatic tap_setup();
  packet_dr_t captured;
  env.tap_lock();
  env.jtag.reset_fsm();
  env.jtag.dr_scan(32, '0, captured);
  if (captured[31:0] !== 32'h1D50_0001) begin
    tb_error($sformatf("IDCODE read %08h", captured[31:0]));
  end
  env.jtag.select(4'b1111);
  env.jtag.dr_scan(8, packet_dr_t'(8'hA5), captured);
  if (captured[7:0] !== 8'h4A) begin
    tb_error($sformatf("BYPASS returned %02h for A5, expected 4A", captured[7:0]));
  end
  env.jtag.select(IrPacket);
  env.tap_unlock();
endtask

function automatic mpsn_txn tap_make(host_op_e op, int ring, int node, logic [15:0] addr,
                                     logic [31:0] data = 32'h0, logic [31:0] mask = 32'h0);
  mpsn_txn t;
  t      = env.make(op, ring, node, addr, data, mask);
  t.host = HostTapId;
  return t;
endfunction

// Requests of both hosts on one node, every op, with the model checking both
task automatic tap_smoke();
  mpsn_txn t;
  t = tap_make(OpWrite, 1, 0, 16'(InstScratch) + 16'h20, unique_data());
  env.tap_issue(t);
  t = tap_make(OpRead, 1, 0, 16'(InstScratch) + 16'h20);
  env.tap_issue(t);
  t = tap_make(OpRmw, 1, 0, 16'(InstScratch) + 16'h21, 32'h00FF_0000, 32'h00FF_FF00);
  env.tap_issue(t);
  t = tap_make(OpRead, 1, 0, 16'h8011);
  env.tap_issue(t);
  t = tap_make(OpPoll, 1, 0, 16'(InstScratch) + 16'h20, 32'h0, 32'h0);
  env.tap_issue(t);
  env.tap_drain();
endtask

// Every op through the TAP, an invalid one included
task automatic test_tap_ops();
  mpsn_txn t;
  init_controller();
  tap_setup();
  tap_smoke();
  t = tap_make(OpReserve, 2, 3, 16'h0);
  env.tap_issue(t);
  env.tap_wait_done(t);
  env.csr_expect(RegReserved + 8 * 2, 32'h8);
  t = tap_make(OpRelease, 2, 3, 16'h0);
  env.tap_issue(t);
  env.tap_wait_done(t, 50000);
  env.csr_expect(RegReserved + 8 * 2, 32'h0);
  t = tap_make(OpInvalid, 1, 0, 16'h0);
  t.allowed = 1 << CplUnsupported;
  env.tap_issue(t);
  env.tap_wait_done(t, 50000);
  t = tap_make(OpRead, 1, 0, 16'(InstScratch) + 16'h20);
  env.tap_issue(t);
  env.tap_drain(50000);
endtask

// Bits of a register set by the OK rmws of one round
typedef struct {
  mpsn_txn     t;
  int          bit_index;
} rmw_entry_t;

// Both hosts run read-modify-write on one register, each rmw on a bit of its
// own, so the final value names exactly the rmws that were applied
task automatic test_tap_rmw();
  localparam int         Ring = 1;
  localparam int         Node = 1;
  localparam logic [15:0] Reg = 16'(InstScratch) + 16'h70;
  mpsn_txn     t;
  rmw_entry_t  entries [$];
  int          rounds;
  int          ok_count [2];
  int          conflict_count [2];
  init_controller();
  tap_setup();
  tap_smoke();
  env.drain();
  rounds = 4;
  ok_count       = '{0, 0};
  conflict_count = '{0, 0};
  inst_ack_delay[Ring][Node] = 24;
  for (int round = 0; round < rounds; round++) begin
    int          log_start;
    logic [31:0] expected;
    logic [31:0] value;
    bit          tap_done;
    env.csr_write(RegRmwLimit, (round % 2 == 0) ? 32'd1 : 32'd4);
    env.write(Ring, Node, Reg, 32'h0);
    env.drain();
    env.model.loose[Ring][Node] = 1'b1;
    log_start = inst_log[Ring][Node].size();
    entries.delete();
    tap_done = 1'b0;

    fork
      begin
        for (int i = 0; i < 12; i++) begin
          rmw_entry_t e;
          e.bit_index = 16 + i;
          e.t = tap_make(OpRmw, Ring, Node, Reg, 32'h1 << e.bit_index, 32'h1 << e.bit_index);
          e.t.allowed = CodeOk | (1 << CplConflict);
          env.tap_issue(e.t);
          entries.push_back(e);
        end
        env.tap_drain();
        tap_done = 1'b1;
      end
      begin
        for (int i = 0; i < 16; i++) begin
          rmw_entry_t e;
          while (env.tap_pending.size() == 0 && !tap_done) begin
            @(posedge clk);
          end
          wait_cycles($urandom_range(0, 400));
          e.bit_index = i;
          e.t = env.make(OpRmw, Ring, Node, Reg, 32'h1 << i, 32'h1 << i);
          e.t.allowed = CodeOk | (1 << CplConflict);
          env.issue(e.t);
          entries.push_back(e);
          env.wait_done(e.t);
        end
        env.drain();
      end
    join

    // Final value against the merge of the OK rmws
    expected = 32'h0;
    foreach (entries[i]) begin
      int h;
      h = entries[i].t.host == HostTapId;
      if (entries[i].t.code == CplOk) begin
        expected |= 32'h1 << entries[i].bit_index;
        ok_count[h]++;
      end else if (entries[i].t.code == CplConflict) begin
        conflict_count[h]++;
      end
    end
    rmw_log_check(Ring, Node, Reg[14:0], log_start, entries);
    env.model.make_loose(Ring, Node);
    env.model.loose[Ring][Node] = 1'b0;
    begin
      mpsn_txn r;
      env.read_wait(Ring, Node, Reg, r);
      value = r.cpl_data;
    end
    if (value !== expected) begin
      tb_error($sformatf("round %0d: register holds %08h, the OK rmws merge to %08h", round,
                         value, expected));
    end
  end
  inst_ack_delay[Ring][Node] = -1;
  $display("NOTE    rmw outcomes APB: OK %0d CONFLICT %0d, TAP: OK %0d CONFLICT %0d",
           ok_count[0], conflict_count[0], ok_count[1], conflict_count[1]);
  if (conflict_count[0] + conflict_count[1] == 0) begin
    tb_note("no rmw ended CONFLICT, the hosts did not collide at RMW_LIMIT 1");
  end
  env.csr_write(RegRmwLimit, 32'd4);
  random_traffic(4'b0010, 100, CodeOk);
  env.drain();
endtask

// Instrument accesses of one round: every write is the second half of a
// compare-and-write that kept every bit it found, and each OK rmw wrote once
task automatic rmw_log_check(int r, int n, logic [14:0] addr, int start, rmw_entry_t entries [$]);
  int writes_of [32];
  int writes;
  for (int b = 0; b < 32; b++) begin
    writes_of[b] = 0;
  end
  writes = 0;
  for (int i = start; i < inst_log[r][n].size(); i++) begin
    inst_access_t a;
    inst_access_t prior;
    logic [31:0]  added;
    a = inst_log[r][n][i];
    if (!a.write) begin
      continue;
    end
    writes++;
    if (a.addr != addr) begin
      tb_error($sformatf("write to %04h during the rmw round", a.addr));
      continue;
    end
    prior  = inst_log[r][n][i-1];
    if (prior.write || prior.addr != addr || prior.data != a.prev) begin
      tb_error($sformatf("write %08h at %0d does not follow a read of the value it replaced", a.data,
                         a.at));
    end
    if ((a.data & a.prev) != a.prev) begin
      tb_error($sformatf("compare-and-write overwrote %08h with %08h", a.prev, a.data));
    end
    added = a.data & ~a.prev;
    if ($countones(added) != 1) begin
      tb_error($sformatf("compare-and-write changed %08h to %08h", a.prev, a.data));
    end
    for (int b = 0; b < 32; b++) begin
      if (added[b]) begin
        writes_of[b]++;
      end
    end
  end
  foreach (entries[i]) begin
    int b;
    b = entries[i].bit_index;
    if (entries[i].t.code == CplOk) begin
      if (writes_of[b] != 1) begin
        tb_error($sformatf("OK rmw of bit %0d (%s) wrote %0d times", b, entries[i].t.describe(),
                           writes_of[b]));
      end
      if (!entries[i].t.has_data || !entries[i].t.cpl_data[b]) begin
        tb_error($sformatf("OK rmw of bit %0d returned %08h", b, entries[i].t.cpl_data));
      end
    end else if (writes_of[b] != 0) begin
      tb_error($sformatf("rmw of bit %0d ended %s but wrote", b, code_name(entries[i].t.code)));
    end
  end
endtask

// Outcome of TAP requests dropped by a TAP reset is open
task automatic tap_forget_session();
  int key;
  if (env.tap_pending.first(key)) begin
    do begin
      mpsn_txn t;
      t = env.tap_pending[key];
      if (t.op == OpWrite) begin
        env.model.add_maybe(t.ring, t.node, 1'b1, t.addr[14:0], t.data);
        env.model.loose_reg(t.ring, t.node, t.addr[14:0]);
      end else if (t.op inside {OpRead, OpPoll}) begin
        env.model.add_maybe(t.ring, t.node, 1'b0, t.addr[14:0], 32'h0);
      end else if (t.op == OpRmw) begin
        env.model.make_loose(t.ring, t.node);
        env.model.loose[t.ring][t.node] = 1'b0;
      end
    end while (env.tap_pending.next(key));
  end
  env.tap_pending.delete();
  for (int r = 0; r < NumRings; r++) begin
    for (int n = 0; n < MaxNodes; n++) begin
      env.tap_order[r][n].delete();
    end
  end
endtask

task automatic test_tap_reset();
  mpsn_txn     t;
  mpsn_txn     held [$];
  packet_dr_t  captured;
  packet_dr_t  stray;
  logic [31:0] stray_data;
  bit          ok;
  init_controller();
  env.model.clean = 1'b0;
  tap_setup();

  // A TAP reservation that the reset must release
  t = tap_make(OpReserve, 3, 2, 16'h0);
  env.tap_issue(t);
  env.tap_wait_done(t);
  env.csr_expect(RegReserved + 8 * 3, 32'h4);
  env.write(3, 2, 16'(InstScratch), unique_data(), 1 << CplReserved);
  env.drain();

  // ---------------------------------------------------------------------------
  // TAP reset alone, APB traffic on ring 0 and TAP requests in flight
  // ---------------------------------------------------------------------------
  inst_ack_delay[2][0] = 500;
  fork
    begin
      random_traffic(4'b0001, 300, CodeOk, 12);
      env.drain();
    end
    begin
      t = tap_make(OpWrite, 2, 0, 16'(InstScratch) + 16'h22, unique_data());
      env.tap_issue(t);
      t = tap_make(OpRead, 2, 1, 16'(InstScratch) + 16'h22);
      env.tap_issue(t);
      t = tap_make(OpWrite, 2, 0, 16'(InstScratch) + 16'h23, unique_data());
      env.tap_issue(t);

      // A request shifted in up to Exit1-DR when the reset arrives. The next
      // TCK edge, with TMS high, would be Update-DR if the reset were missed.
      stray_data = unique_data();
      stray = env.tap_request_bits(tap_make(OpWrite, 3, 3, 16'(InstScratch) + 16'h24, stray_data));
      env.tap_lock();
      env.jtag.dr_shift(PacketLen, stray, captured);
      env.tap_capture(captured);
      @(negedge tck);
      jtag_if.trst_n = 1'b0;
      tb_note($sformatf("TAP reset with %0d TAP requests in flight", env.tap_pending.size()));
      repeat (3) @(negedge tck);
      jtag_if.trst_n = 1'b1;
      env.jtag.ir = IrIdcode;
      tap_forget_session();
      env.tap_next_ticket = 0;

      // Update-DR state reached from the first TCK edge after the release:
      // TMS high keeps Test-Logic-Reset, then a request scan follows at once
      env.jtag.dr_update();
      env.tap_unlock();
      inst_ack_delay[2][0] = -1;
      t = tap_make(OpRead, 3, 1, 16'(InstScratch) + 16'h25);
      env.tap_issue(t);
      if (t.ticket != 0) begin
        tb_error($sformatf("first request after the TAP reset took ticket %0d", t.ticket));
      end
      env.tap_wait_done(t);
      t = tap_make(OpWrite, 3, 1, 16'(InstScratch) + 16'h25, unique_data());
      env.tap_issue(t);
      env.tap_drain();
    end
  join
  for (int i = 0; i < inst_log[3][3].size(); i++) begin
    if (inst_log[3][3][i].write && inst_log[3][3][i].data == stray_data) begin
      tb_error("a request shifted before the TAP reset was applied after it");
    end
  end

  // Reservation released once the old session has completed
  wait_cycles(4000);
  env.csr_expect(RegReserved + 8 * 3, 32'h0);
  env.write(3, 2, 16'(InstScratch), unique_data());
  env.drain();

  // ---------------------------------------------------------------------------
  // Core reset with TAP requests in flight
  // ---------------------------------------------------------------------------
  inst_ack_delay[2][0] = 500;
  held.delete();
  t = tap_make(OpWrite, 2, 0, 16'(InstScratch) + 16'h26, unique_data());
  t.allowed = CodeOk | (1 << CplCoreReset);
  env.tap_issue(t);
  held.push_back(t);
  t = tap_make(OpRead, 2, 0, 16'(InstScratch) + 16'h26);
  t.allowed = CodeOk | (1 << CplCoreReset);
  env.tap_issue(t);
  held.push_back(t);
  t = tap_make(OpPoll, 2, 1, 16'(InstScratch) + 16'h27, 32'hFFFF_FFFF, 32'hFFFF_FFFF);
  t.poll_interval = 2;
  t.poll_timeout  = 2000;
  t.allowed       = 1 << CplCoreReset;
  env.tap_issue(t);
  held.push_back(t);
  wait_cycles(200);

  @(posedge clk);
  core_rst_hold = 1'b1;
  tb_note($sformatf("core reset with %0d TAP requests in flight", env.tap_pending.size()));
  env.tap_core_reset_seen = 1'b0;

  // A request offered while the core is in reset is refused
  t = tap_make(OpWrite, 2, 2, 16'(InstScratch) + 16'h28, unique_data());
  env.tap_try(t, ok);
  if (ok) begin
    tb_error("TAP request accepted while the core is in reset");
  end
  if (!env.tap_core_reset_seen) begin
    tb_error("PACKET capture never showed core_reset during the core reset");
  end
  wait_cycles(200);
  forget_pending();
  env.model.reset_controller();
  env.desc_last.delete();
  core_rst_hold     = 1'b0;
  env.apb.reset_end = cycle;
  env.reset_bcast_tracking(cycle);
  inst_ack_delay[2][0] = -1;
  env.tap_drain();
  foreach (held[i]) begin
    tb_note($sformatf("held TAP request %s ended %s", held[i].describe(),
                      code_name(held[i].code)));
  end
  if (held[2].done && held[2].code != CplCoreReset) begin
    tb_error("poll held in the core did not end CORE_RESET");
  end
  env.csr_write(RegNodeCount, {8'(Nodes3), 8'(Nodes2), 8'(Nodes1), 8'(Nodes0)});
  wait_rings_sync(40000);
  wait_cycles(4000);
  env.model.make_loose(2, 0);
  env.model.loose[2][0] = 1'b0;
  t = tap_make(OpWrite, 2, 0, 16'(InstScratch) + 16'h29, unique_data());
  env.tap_issue(t);
  t = tap_make(OpRead, 2, 0, 16'(InstScratch) + 16'h29);
  env.tap_issue(t);
  env.tap_drain();
  random_traffic(4'hF, 100, CodeOk);
  env.drain();
endtask

// =============================================================================
// Sequencer
// =============================================================================

typedef struct {
  host_op_e    op;
  int          ring;
  int          node;
  logic [15:0] addr;
  logic [31:0] data;
  logic [31:0] mask;
  int          interval;
  int          timeout;
  bit          fence;
  bit          on_timeout;
  int          skip;
  int          acks;
} seq_entry_t;

function automatic seq_entry_t seq_entry(host_op_e op, int ring, int node, logic [15:0] addr,
                                         logic [31:0] data = 32'h0, logic [31:0] mask = 32'h0);
  seq_entry_t e;
  e.op         = op;
  e.ring       = ring;
  e.node       = node;
  e.addr       = addr;
  e.data       = data;
  e.mask       = mask;
  e.interval   = 1;
  e.timeout    = 6;
  e.fence      = 1'b0;
  e.on_timeout = 1'b0;
  e.skip       = 0;
  e.acks       = 0;
  return e;
endfunction

function automatic seq_entry_t seq_poll(int ring, int node, logic [15:0] addr, logic [31:0] data,
                                        int skip, bit on_timeout, int timeout = 6);
  seq_entry_t e;
  e            = seq_entry(OpPoll, ring, node, addr, data, 32'hFFFF_FFFF);
  e.fence      = skip > 0;
  e.skip       = skip;
  e.on_timeout = on_timeout;
  e.timeout    = timeout;
  return e;
endfunction

task automatic seq_load(int first, seq_entry_t list [$]);
  foreach (list[i]) begin
    logic [31:0] words [5];
    words[0] = {6'h0, list[i].on_timeout, list[i].fence, 1'b0, 7'(list[i].acks), 2'b00,
                6'(list[i].node), 2'b00, 2'(list[i].ring), 1'b0, 3'(list[i].op)};
    words[1] = {7'h0, 9'(list[i].skip), list[i].addr};
    words[2] = list[i].data;
    words[3] = list[i].mask;
    words[4] = {16'(list[i].timeout), 16'(list[i].interval)};
    env.seq_store(first + i, words);
  end
endtask

// A sweep of writes, reads and fenced polls with skips, predicted entry by
// entry from the register values the list itself writes
task automatic test_seq_sweep();
  seq_entry_t      list [$];
  int              expect_code [int];
  logic [31:0]     expect_data [int];
  logic [31:0]     value [string];
  int              order [$];
  int              last_of_node [string];
  int              index;
  longint unsigned start;
  logic [31:0]     status;
  logic [31:0]     poison [4];
  init_controller();
  env.csr_write(RegTickDiv, 32'd100);
  for (int i = 0; i < 4; i++) begin
    poison[i] = 32'hDEAD_0000 | 32'(i);
  end

  list.push_back(seq_entry(OpWrite, 1, 0, 16'(InstScratch) + 16'h80, unique_data()));
  list.push_back(seq_entry(OpWrite, 1, 1, 16'(InstScratch) + 16'h80, unique_data()));
  list.push_back(seq_entry(OpWrite, 1, 2, 16'(InstScratch) + 16'h81, unique_data()));
  list.push_back(seq_entry(OpRead, 1, 0, 16'(InstScratch) + 16'h80));
  list.push_back(seq_poll(1, 0, 16'(InstScratch) + 16'h80, list[0].data, 2, 1'b0));
  list.push_back(seq_entry(OpWrite, 1, 3, 16'(InstScratch) + 16'h82, poison[0]));
  list.push_back(seq_entry(OpWrite, 1, 0, 16'(InstScratch) + 16'h80, poison[1]));
  list.push_back(seq_entry(OpWrite, 1, 3, 16'(InstScratch) + 16'h82, unique_data()));
  list.push_back(seq_poll(1, 1, 16'(InstScratch) + 16'h80, ~list[1].data, 2, 1'b1));
  list.push_back(seq_entry(OpWrite, 1, 1, 16'(InstScratch) + 16'h80, poison[2]));
  list.push_back(seq_entry(OpWrite, 1, 2, 16'(InstScratch) + 16'h81, poison[3]));
  list.push_back(seq_poll(1, 2, 16'(InstScratch) + 16'h81, list[2].data, 1, 1'b1));
  list.push_back(seq_entry(OpWrite, 1, 2, 16'(InstScratch) + 16'h81, unique_data()));
  list.push_back(seq_poll(1, 3, 16'(InstScratch) + 16'h82, ~list[7].data, 1, 1'b0, 4));
  list.push_back(seq_entry(OpWrite, 1, 3, 16'(InstScratch) + 16'h83, unique_data()));
  list.push_back(seq_entry(OpWrite, 1, 0, 16'(InstScratch) + 16'h84, unique_data()));
  list[15].fence = 1'b1;
  list.push_back(seq_entry(OpRead, 1, 1, 16'(InstScratch) + 16'h80));
  list.push_back(seq_entry(OpWrite, 0, 1, 16'(InstScratch) + 16'h85, unique_data()));
  list.push_back(seq_poll(1, 2, 16'(InstScratch) + 16'h81, list[12].data, 3, 1'b0));
  list.push_back(seq_entry(OpWrite, 1, 0, 16'(InstScratch) + 16'h86, poison[0]));
  list.push_back(seq_entry(OpWrite, 0, 1, 16'(InstScratch) + 16'h86, poison[1]));
  list.push_back(seq_entry(OpWrite, 1, 3, 16'(InstScratch) + 16'h86, poison[2]));
  list.push_back(seq_entry(OpRead, 1, 2, 16'(InstScratch) + 16'h81));
  list.push_back(seq_entry(OpRead, 0, 1, 16'(InstScratch) + 16'h85));
  list.push_back(seq_entry(OpWrite, 1, 3, 16'(InstScratch) + 16'h83, unique_data()));

  // Prediction: registers start at their scratch values
  index = 0;
  while (index < list.size()) begin
    seq_entry_t  e;
    string       key;
    logic [31:0] now;
    e   = list[index];
    key = $sformatf("%0d.%0d.%0h", e.ring, e.node, e.addr);
    now = value.exists(key) ? value[key]
        : inst_scratch_init(e.ring, e.node, int'(e.addr) - int'(InstScratch));
    expect_data[index] = 32'h0;
    case (e.op)
      OpWrite: begin
        expect_code[index] = CplOk;
        value[key]         = e.data;
      end
      OpRead: begin
        expect_code[index] = CplOk;
        expect_data[index] = now;
      end
      default: begin
        expect_code[index] = ((now & e.mask) == (e.data & e.mask)) ? CplOk : CplPollTimeout;
        expect_data[index] = now;
      end
    endcase
    if (e.op == OpPoll && e.skip > 0
        && ((expect_code[index] == CplOk && !e.on_timeout)
            || (expect_code[index] == CplPollTimeout && e.on_timeout))) begin
      index += e.skip;
    end
    index++;
  end

  seq_load(0, list);
  env.csr_write(RegSeqRange, {7'h0, 9'(list.size() - 1), 7'h0, 9'h0});
  env.csr_write(RegIrqStatus, 32'h400);
  env.csr_write(RegSeqCtrl, 32'h1);

  // Completions, checked against the prediction and the instrument log
  start = cycle;
  while (order.size() < expect_code.size() && cycle - start < 200000) begin
    bit          got;
    int          code;
    int          ring;
    bit          has_data;
    logic [31:0] data;
    env.seq_pop(got, index, code, ring, has_data, data);
    if (!got) begin
      continue;
    end
    order.push_back(index);
    if (!expect_code.exists(index)) begin
      tb_error($sformatf("sequencer completed entry %0d, which the list skips", index));
      continue;
    end
    begin
      mpsn_txn     t;
      seq_entry_t  e;
      string       key;
      string       msg;
      e        = list[index];
      t        = env.make(e.op, e.ring, e.node, e.addr, e.data, e.mask);
      t.host   = HostSeqId;
      t.ticket = index;
      t.done   = 1'b1;
      t.code   = code;
      t.has_data = has_data;
      t.cpl_data = data;
      t.cpl_at   = cycle;
      t.allowed  = 1 << expect_code[index];
      if (ring != e.ring) begin
        tb_error($sformatf("entry %0d completed on ring %0d", index, ring));
      end
      if (e.op != OpWrite && data != expect_data[index]) begin
        tb_error($sformatf("entry %0d returned %08h, predicted %08h", index, data,
                           expect_data[index]));
      end
      msg = env.model.check(t);
      if (msg != "") begin
        tb_error($sformatf("entry %0d %s code %s: %s", index, t.describe(), code_name(code), msg));
      end
      key = $sformatf("%0d.%0d", e.ring, e.node);
      if (last_of_node.exists(key) && last_of_node[key] > index) begin
        tb_error($sformatf("entry %0d completed after entry %0d of the same node", index,
                           last_of_node[key]));
      end
      last_of_node[key] = index;
    end
  end
  if (order.size() != expect_code.size()) begin
    tb_error($sformatf("%0d of %0d sequencer completions arrived", order.size(),
                       expect_code.size()));
  end

  // Fences: earlier entries first, and nothing after a skip poll before it
  foreach (order[i]) begin
    seq_entry_t e;
    e = list[order[i]];
    if (!e.fence) begin
      continue;
    end
    for (int j = 0; j < order.size(); j++) begin
      if (j > i && order[j] < order[i]) begin
        tb_error($sformatf("entry %0d completed after the fenced entry %0d", order[j], order[i]));
      end
      if (e.skip > 0 && j < i && order[j] > order[i]) begin
        tb_error($sformatf("entry %0d completed before the skip poll %0d", order[j], order[i]));
      end
    end
  end
  $display("NOTE    sequencer completion order: %p", order);

  // The list ends done with its interrupt cause
  start = cycle;
  do begin
    env.csr_read(RegSeqStatus, status);
  end while (!status[3] && cycle - start < 20000);
  if (!status[3] || status[0] || status[4]) begin
    tb_error($sformatf("SEQ_STATUS %08h after the list, expected done", status));
  end
  env.csr_expect(RegIrqStatus, 32'h400, 32'h400);
  env.csr_expect(RegSeqCqLevel, 32'h0, 32'h01FF_03FF);
  for (int r = 0; r < 2; r++) begin
    for (int n = 0; n < ring_nodes[r]; n++) begin
      for (int i = 0; i < inst_log[r][n].size(); i++) begin
        if (inst_log[r][n][i].write && inst_log[r][n][i].data[31:16] == 16'hDEAD) begin
          tb_error($sformatf("skipped entry applied at node %0d.%0d: %08h", r, n,
                             inst_log[r][n][i].data));
        end
      end
    end
  end
  env.csr_write(RegTickDiv, 32'd450);
  random_traffic(4'b0011, 100, CodeOk);
  env.drain();
endtask

// =============================================================================
// Poll timeout: not before the programmed time, at most one interval after
// =============================================================================

task automatic test_poll_timeout();
  int cases_div      [5] = '{450, 450, 37, 1000, 3};
  int cases_timeout  [5] = '{8, 5, 40, 3, 300};
  int cases_interval [5] = '{1, 3, 7, 2, 50};
  init_controller();
  env.write(0, 0, 16'(InstScratch) + 16'h41, 32'h0);
  env.drain();
  foreach (cases_div[c]) begin
    mpsn_txn         t;
    logic [31:0]     level;
    longint unsigned seen;
    longint unsigned first_tx;
    longint unsigned programmed;
    longint unsigned interval;
    longint signed   early;
    longint signed   late;
    bit              got;
    env.csr_write(RegTickDiv, 32'(cases_div[c]));
    t = env.make(OpPoll, 0, 0, 16'(InstScratch) + 16'h41, 32'hFFFF_FFFF, 32'hFFFF_FFFF);
    t.poll_interval = cases_interval[c];
    t.poll_timeout  = cases_timeout[c];
    t.allowed       = 1 << CplPollTimeout;
    env.issue(t);

    // Nothing else on the bus, so the level is seen within one read
    do begin
      env.csr_read(RegCplLevel, level);
    end while (level[7:0] == 0 && cycle - t.push_at < 2000000);
    seen = cycle;
    env.pop_completion(got);
    first_tx = 0;
    for (int i = 0; i < tx_req[0][0].size(); i++) begin
      if (tx_req[0][0][i].at >= t.push_at && tx_req[0][0][i].hdr.op == PktRead
          && tx_req[0][0][i].hdr.host == HostApb) begin
        first_tx = tx_req[0][0][i].at;
        break;
      end
    end
    programmed = longint'(cases_timeout[c]) * cases_div[c];
    interval   = longint'(cases_interval[c]) * cases_div[c];
    early      = longint'(seen - t.push_at) - longint'(programmed);
    late       = longint'(seen - first_tx) - longint'(programmed);
    $display("NOTE    poll timeout TICK_DIV %0d, %0d ticks, interval %0d: completion seen %0d cycles after the push, %0d after the first read, programmed %0d, error %0d cycles (%0.2f ticks)",
             cases_div[c], cases_timeout[c], cases_interval[c], seen - t.push_at,
             seen - first_tx, programmed, late, real'(late) / cases_div[c]);
    if (!t.done || t.code != CplPollTimeout || first_tx == 0) begin
      tb_error($sformatf("case %0d: poll did not end POLL_TIMEOUT after a read", c));
      continue;
    end
    if (early < 0) begin
      tb_error($sformatf("case %0d: POLL_TIMEOUT %0d cycles before the programmed %0d", c, -early,
                         programmed));
    end

    // Completion presented within 32 cycles, seen within one status read
    if (late > longint'(interval) + 32 + 4) begin
      tb_error($sformatf("case %0d: POLL_TIMEOUT %0d cycles after the programmed time, interval %0d",
                         c, late, interval));
    end
    if (late > longint'(cases_div[c]) + 32 + 4) begin
      tb_error($sformatf("case %0d: POLL_TIMEOUT %0d cycles after the programmed time, more than one tick",
                         c, late));
    end
  end
  env.csr_write(RegTickDiv, 32'd450);
  env.drain();
endtask

// =============================================================================
// Counterexamples of the protocol model
// =============================================================================

// No request leaves the controller before QUARANTINE_TIME after a reset
function automatic void check_quiet_after_reset(longint unsigned release_at, int quarantine);
  for (int r = 0; r < NumRings; r++) begin
    for (int n = 0; n < ring_nodes[r]; n++) begin
      for (int i = 0; i < tx_req[r][n].size(); i++) begin
        if (tx_req[r][n][i].at >= release_at && tx_req[r][n][i].at < release_at + quarantine) begin
          tb_error($sformatf("request %s sent %0d cycles after the core reset, QUARANTINE_TIME %0d",
                             hdr_str(tx_req[r][n][i].hdr), tx_req[r][n][i].at - release_at,
                             quarantine));
          return;
        end
      end
    end
    for (int i = 0; i < tx_bc[r].size(); i++) begin
      if (tx_bc[r][i].at >= release_at && tx_bc[r][i].at < release_at + quarantine) begin
        tb_error("broadcast sent before QUARANTINE_TIME after the core reset");
        return;
      end
    end
  end
endfunction

task automatic core_reset_pulse(int length, output longint unsigned release_at);
  core_rst_hold = 1'b1;
  wait_cycles(length);
  core_reset_release();
  release_at = cycle;
endtask

// Release of a core reset that dropped the requests held in the controller
task automatic core_reset_release();
  forget_held();
  env.model.reset_controller();
  env.desc_last.delete();
  core_rst_hold     = 1'b0;
  env.apb.reset_end = cycle;
  env.reset_bcast_tracking(cycle);
endtask

// Requests lost with the controller: a write may still be applied once
task automatic forget_held();
  int key;
  if (env.pending.first(key)) begin
    do begin
      mpsn_txn t;
      t = env.pending[key];
      if (t.op == OpWrite) begin
        env.model.add_maybe(t.ring, t.node, 1'b1, t.addr[14:0], t.data);
        env.model.loose_reg(t.ring, t.node, t.addr[14:0]);
      end else if (t.op inside {OpRead, OpPoll}) begin
        env.model.add_maybe(t.ring, t.node, 1'b0, t.addr[14:0], 32'h0);
      end else if (t.op == OpRmw) begin
        env.model.make_loose(t.ring, t.node);
        env.model.loose[t.ring][t.node] = 1'b0;
      end
    end while (env.pending.next(key));
  end
  env.pending.delete();
  for (int r = 0; r < NumRings; r++) begin
    for (int n = 0; n < MaxNodes; n++) begin
      env.node_order[r][n].delete();
    end
  end
endtask

task automatic wait_request(int r, int n, int op, longint unsigned since, int limit = 20000);
  longint unsigned start;
  start = cycle;
  forever begin
    for (int i = 0; i < tx_req[r][n].size(); i++) begin
      if (tx_req[r][n][i].at >= since && int'(tx_req[r][n][i].hdr.op) == op
          && tx_req[r][n][i].hdr.host == HostApb) begin
        return;
      end
    end
    if (cycle - start > limit) begin
      tb_error($sformatf("no request of op %0d to node %0d.%0d seen", op, r, n));
      return;
    end
    @(posedge clk);
  end
endtask

// M-1: core reset while a request or a sync op is on the ring or queued in
// a node, then traffic: every write after the reset is applied exactly once
task automatic test_m1_core_reset();
  longint unsigned release_at;
  init_controller();
  env.model.clean = 1'b0;
  random_traffic(4'b0001, 60, CodeOk);
  env.drain();
  for (int round = 0; round < 3; round++) begin
    mpsn_txn         t;
    mpsn_txn         r;
    longint unsigned since;
    logic [31:0]     after_data;
    int              node;
    int              applied;
    logic [15:0]     addr;
    node = round + 1;
    addr = 16'(InstScratch) + 16'h30 + 16'(round);
    if (round == 0) begin
      inst_ack_delay[0][node] = 300;
    end
    if (round == 1) begin
      core_reset_pulse(30, release_at);
      env.csr_write(RegNodeCount, {8'(Nodes3), 8'(Nodes2), 8'(Nodes1), 8'(Nodes0)});
      wait_rings_sync(40000);
    end
    since = cycle;
    t = env.make(OpWrite, 0, node, addr, unique_data());
    t.allowed = CodesAny;
    env.issue(t, 1'b1);
    case (round)
      0: begin
        // The write waits in the node on a slow instrument
        wait_request(0, node, int'(PktWrite), since);
        wait_cycles(40);
        core_reset_pulse(30, release_at);
      end
      1: begin
        // The sync op of a pair left unsynchronized by the last reset
        wait_request(0, node, int'(PktSync), since);
        core_reset_pulse(3, release_at);
      end
      default: begin
        wait_request(0, node, int'(PktWrite), since);
        core_reset_pulse(3, release_at);
      end
    endcase
    tb_note($sformatf("round %0d: core reset released", round));
    inst_ack_delay[0][node] = -1;
    env.csr_write(RegNodeCount, {8'(Nodes3), 8'(Nodes2), 8'(Nodes1), 8'(Nodes0)});

    // Traffic at once to the same node and register
    after_data = unique_data();
    env.write(0, node, addr, after_data);
    env.write(0, node, addr + 16'h1, unique_data());
    env.read_wait(0, node, addr, r);
    if (r.done && r.cpl_data != after_data) begin
      tb_error($sformatf("round %0d: register reads %08h after the write of %08h", round,
                         r.cpl_data, after_data));
    end
    random_traffic(4'b0001, 40, CodeOk);
    env.drain();
    check_quiet_after_reset(release_at, 32'h1000);
    applied = 0;
    for (int i = 0; i < inst_log[0][node].size(); i++) begin
      if (inst_log[0][node][i].write && inst_log[0][node][i].data == after_data) begin
        applied++;
      end
    end
    if (applied != 1) begin
      tb_error($sformatf("round %0d: write after the reset applied %0d times", round, applied));
    end
  end
endtask

// M-2: a node reset clears its broadcast record, then the first attempt of a
// broadcast is corrupted before that node. The retry finds no record there.
task automatic test_m2_bcast_reset();
  localparam int Ring  = 3;
  localparam int Group = 5;
  mpsn_txn         t;
  logic [31:0]     map;
  logic [31:0]     data;
  longint unsigned first_tx;
  int unsigned     corrupted;
  init_controller();
  env.model.clean = 1'b0;
  env.csr_write(RegAttempt, 32'd3000);
  for (int n = 0; n < ring_nodes[Ring]; n++) begin
    env.write(Ring, n, 16'h8001, 32'h1 << Group);
  end
  env.drain();
  t = env.make(OpBroadcast, Ring, Group, 16'(InstScratch) + 16'h60, unique_data());
  t.ack_expected = ring_nodes[Ring];
  env.issue(t);
  env.wait_done(t);

  // Ring-side reset of node 2, then its group membership back
  node_rst_hold[Ring][2] = 1'b1;
  wait_cycles(50);
  env.model.reset_node_regs(Ring, 2);
  node_rst_hold[Ring][2] = 1'b0;
  wait_cycles(300);
  env.write(Ring, 2, 16'h8001, 32'h1 << Group);
  env.drain();

  // First attempt corrupted in its payload on the link into node 2
  corrupted = link_corrupted[Ring][2];
  link_ctl[Ring][2].corrupt_kind   = int'(KindBroadcast);
  link_ctl[Ring][2].corrupt_node   = Group;
  link_ctl[Ring][2].corrupt_offset = 9;
  link_ctl[Ring][2].corrupt_cmd++;
  data = unique_data();
  t = env.make(OpBroadcast, Ring, Group, 16'(InstScratch) + 16'h61, data);
  t.ack_expected = ring_nodes[Ring];
  t.allowed      = CodeOk | (1 << CplPartial);
  env.issue(t);
  env.wait_done(t);
  if (link_corrupted[Ring][2] == corrupted) begin
    tb_error("the broadcast was not corrupted, the case was not reached");
  end
  env.csr_read(RegBcastMap + 8 * Ring, map);
  first_tx = 0;
  for (int i = 0; i < tx_bc[Ring].size(); i++) begin
    if (tx_bc[Ring][i].at >= t.push_at && tx_bc[Ring][i].hdr.host == HostApb) begin
      first_tx = tx_bc[Ring][i].at;
      break;
    end
  end
  tb_note($sformatf("broadcast after the node reset ended %s, %0d acknowledgements, BCAST_MAP %08h, %0d cycles after its first packet",
                    code_name(t.code), t.cpl_data, map, t.cpl_at - first_tx));
  if (t.cpl_data != $countones(map)) begin
    tb_error($sformatf("broadcast counted %0d acknowledgements, BCAST_MAP %08h", t.cpl_data, map));
  end
  for (int n = 0; n < ring_nodes[Ring]; n++) begin
    int applied;
    applied = 0;
    for (int i = 0; i < inst_log[Ring][n].size(); i++) begin
      if (inst_log[Ring][n][i].write && inst_log[Ring][n][i].data == data) begin
        applied++;
      end
    end
    if (map[n] && applied != 1) begin
      tb_error($sformatf("node %0d acknowledged OK but applied the broadcast %0d times", n, applied));
    end
    if (t.code == CplOk && applied != 1) begin
      tb_error($sformatf("broadcast ended OK, node %0d applied it %0d times", n, applied));
    end
    if (applied > 1) begin
      tb_error($sformatf("node %0d applied the broadcast %0d times", n, applied));
    end
  end
  for (int i = 0; i < rx_fin[Ring][2].size(); i++) begin
    if (rx_fin[Ring][2][i].at >= first_tx && rx_fin[Ring][2][i].hdr.host == HostApb
        && rx_fin[Ring][2][i].hdr.addr == 16'(InstScratch) + 16'h61) begin
      tb_note($sformatf("node 2 acknowledgement at %0d: %s, node code %0d",
                        rx_fin[Ring][2][i].at, hdr_str(rx_fin[Ring][2][i].hdr),
                        rx_fin[Ring][2][i].plain[62:59]));
    end
  end
  if (t.code == CplPartial && t.cpl_at - first_tx > 2 * 3000 + 1000) begin
    tb_error($sformatf("PARTIAL %0d cycles after the first packet, not at the refused acknowledgement",
                       t.cpl_at - first_tx));
  end

  // The next broadcast follows a synchronization of every node
  data = unique_data();
  t = env.make(OpBroadcast, Ring, Group, 16'(InstScratch) + 16'h62, data);
  t.ack_expected = ring_nodes[Ring];
  env.issue(t);
  env.wait_done(t);
  env.csr_expect(RegBcastMap + 8 * Ring, 32'((64'h1 << ring_nodes[Ring]) - 1));
  env.csr_write(RegAttempt, 32'h1000);
  for (int n = 0; n < ring_nodes[Ring]; n++) begin
    env.read(Ring, n, 16'(InstScratch) + 16'h62);
  end
  env.drain();
endtask

// Host-0 broadcasts past one sequence number cycle, each checked for the
// synchronization of every node after 64 of them
task automatic test_bcast_sync();
  localparam int Ring  = 1;
  localparam int Group = 4;
  mpsn_txn t;
  init_controller();
  for (int n = 0; n < ring_nodes[Ring]; n++) begin
    env.write(Ring, n, 16'h8001, 32'h1 << Group);
  end
  env.drain();
  for (int i = 0; i < 140; i++) begin
    t = env.make(OpBroadcast, Ring, Group, 16'(InstScratch) + 16'(i % 8), unique_data());
    t.ack_expected = ring_nodes[Ring];
    env.issue(t);
    env.wait_done(t);
    if (i % 16 == 0) begin
      env.read(Ring, i % ring_nodes[Ring], 16'(InstScratch) + 16'(i % 8));
    end
  end
  env.drain();
  $display("NOTE    ring %0d: %0d full synchronizations seen before 140 broadcasts", Ring,
           env.bc_resyncs[Ring]);
  if (env.bc_resyncs[Ring] < 3) begin
    tb_error($sformatf("%0d synchronizations of the ring over 140 broadcasts, at least 3 needed",
                       env.bc_resyncs[Ring]));
  end
endtask

// M-6: a write refused while the bridge is stalled, whose answer is lost, is
// answered again from the cache and never applied later
task automatic test_m6_refusal();
  mpsn_txn     t;
  mpsn_txn     b;
  logic [31:0] words [5];
  logic [31:0] refused_data [2];
  int unsigned corrupted;
  bit          got;
  int          index;
  int          code;
  int          ring;
  bit          has_data;
  logic [31:0] data;
  init_controller();
  env.model.clean = 1'b0;
  tap_setup();
  env.csr_write(RegAttempt, 32'd12000);

  // Pairs synchronized first, so the refused write is the first answer
  env.read(0, 2, 16'(InstScratch));
  env.read(0, 3, 16'(InstScratch));
  env.drain();
  t = tap_make(OpRead, 0, 3, 16'(InstScratch) + 16'h1);
  env.tap_issue(t);
  env.tap_drain();

  // ---------------------------------------------------------------------------
  // Host 2 holds the bridge of node 0.2, host 0 is refused
  // ---------------------------------------------------------------------------
  inst_ack_delay[0][2] = 2000;
  words[0] = {16'h0, 2'b00, 6'd2, 2'b00, 2'd0, 1'b0, 3'(OpWrite)};
  words[1] = {16'h0, 16'(InstScratch) + 16'h30};
  words[2] = unique_data();
  words[3] = 32'h0;
  words[4] = 32'h0;
  env.seq_store(0, words);
  env.csr_write(RegSeqRange, 32'h0);
  env.csr_write(RegSeqCtrl, 32'h1);
  env.model.add_maybe(0, 2, 1'b1, 15'(InstScratch) + 15'h30, words[2]);
  wait_cycles(1600);

  corrupted = link_corrupted[0][3];
  link_ctl[0][3].corrupt_kind   = int'(KindResponse);
  link_ctl[0][3].corrupt_node   = 2;
  link_ctl[0][3].corrupt_offset = 9;
  link_ctl[0][3].corrupt_cmd++;
  refused_data[0] = unique_data();
  b = env.make(OpWrite, 0, 2, 16'(InstScratch) + 16'h31, refused_data[0]);
  b.allowed = CodesRefused;
  env.issue(b, 1'b1);
  inst_ack_delay[0][2] = -1;
  env.wait_done(b, 100000);
  if (link_corrupted[0][3] == corrupted) begin
    tb_error("host 0: the answer to the refused write was not corrupted, the case was not reached");
  end
  tb_note($sformatf("host 0 write against a stalled bridge ended %s", code_name(b.code)));
  got = 1'b0;
  for (int i = 0; i < 2000 && !got; i++) begin
    env.seq_pop(got, index, code, ring, has_data, data);
  end
  if (!got || code != CplOk || index != 0) begin
    tb_error($sformatf("sequencer write: completion %0d index %0d code %s", got, index,
                       code_name(code)));
  end

  // ---------------------------------------------------------------------------
  // Host 0 holds the bridge of node 0.3, the TAP is refused
  // ---------------------------------------------------------------------------
  inst_ack_delay[0][3] = 2000;
  t = env.make(OpWrite, 0, 3, 16'(InstScratch) + 16'h32, unique_data());
  env.issue(t, 1'b1);
  wait_request(0, 3, int'(PktWrite), t.push_at);
  wait_cycles(1400);
  corrupted = link_corrupted[0][4];
  link_ctl[0][4].corrupt_kind   = int'(KindResponse);
  link_ctl[0][4].corrupt_node   = 3;
  link_ctl[0][4].corrupt_offset = 9;
  link_ctl[0][4].corrupt_cmd++;
  refused_data[1] = unique_data();
  b = tap_make(OpWrite, 0, 3, 16'(InstScratch) + 16'h33, refused_data[1]);
  b.allowed = CodesRefused;
  env.tap_issue(b);
  inst_ack_delay[0][3] = -1;
  env.tap_wait_done(b, 100000);
  if (link_corrupted[0][4] == corrupted) begin
    tb_error("host 1: the answer to the refused write was not corrupted, the case was not reached");
  end
  tb_note($sformatf("TAP write against a stalled bridge ended %s", code_name(b.code)));
  env.drain();

  // Retries reached the nodes after the bridges recovered
  wait_cycles(20000);
  for (int k = 0; k < 2; k++) begin
    int retries;
    retries = 0;
    for (int i = 0; i < tx_req[0][2 + k].size(); i++) begin
      if (tx_req[0][2 + k][i].hdr.retry && tx_req[0][2 + k][i].hdr.op == PktWrite
          && tx_req[0][2 + k][i].plain[63:32] == refused_data[k]) begin
        retries++;
      end
    end
    tb_note($sformatf("refused write %0d retransmitted %0d times", k, retries));
    if (retries == 0) begin
      tb_error($sformatf("refused write %0d was never retransmitted, the case was not reached", k));
    end
    for (int i = 0; i < inst_log[0][2 + k].size(); i++) begin
      if (inst_log[0][2 + k][i].write && inst_log[0][2 + k][i].data == refused_data[k]) begin
        tb_error($sformatf("write refused %s was applied at %0d", k == 0 ? "to host 0" : "to the TAP",
                           inst_log[0][2 + k][i].at));
      end
    end
  end
  env.csr_write(RegAttempt, 32'h1000);
  env.model.make_loose(0, 2);
  env.model.loose[0][2] = 1'b0;
  env.model.make_loose(0, 3);
  env.model.loose[0][3] = 1'b0;
  random_traffic(4'b0001, 100, CodeOk);
  env.drain();
endtask

// =============================================================================
// Review findings at the top level
// =============================================================================

// Instrument writes of one value at a node, from a cycle on
function automatic int applied_count(int r, int n, logic [31:0] data, longint unsigned from = 0);
  int count;
  count = 0;
  for (int i = 0; i < inst_log[r][n].size(); i++) begin
    if (inst_log[r][n][i].write && inst_log[r][n][i].data == data && inst_log[r][n][i].at >= from) begin
      count++;
    end
  end
  return count;
endfunction

// Cycle of the last instrument write of one value at a node, 0 if none
function automatic longint unsigned applied_at(int r, int n, logic [31:0] data);
  longint unsigned at;
  at = 0;
  for (int i = 0; i < inst_log[r][n].size(); i++) begin
    if (inst_log[r][n][i].write && inst_log[r][n][i].data == data) begin
      at = inst_log[r][n][i].at;
    end
  end
  return at;
endfunction

// Transmissions of a write of host h carrying one value, with the retries
function automatic int write_attempts(int h, int r, int n, logic [31:0] data, output int retries);
  int count;
  count   = 0;
  retries = 0;
  for (int i = 0; i < tx_req[r][n].size(); i++) begin
    if (int'(tx_req[r][n][i].hdr.host) == h && tx_req[r][n][i].hdr.op == PktWrite
        && tx_req[r][n][i].plain[63:32] == data) begin
      count++;
      if (tx_req[r][n][i].hdr.retry) begin
        retries++;
      end
    end
  end
  return count;
endfunction

// Waits for a request of host h and op to node r.n sent from a cycle on
task automatic wait_host_request(int h, int r, int n, int op, longint unsigned since, int limit,
                                 output bit found);
  longint unsigned start;
  start = cycle;
  found = 1'b0;
  while (!found) begin
    for (int i = 0; i < tx_req[r][n].size(); i++) begin
      if (tx_req[r][n][i].at >= since && int'(tx_req[r][n][i].hdr.op) == op
          && int'(tx_req[r][n][i].hdr.host) == h) begin
        found = 1'b1;
      end
    end
    if (found) begin
      break;
    end
    if (cycle - start > limit) begin
      tb_error($sformatf("no request of host %0d op %0d to node %0d.%0d within %0d cycles", h,
                         op, r, n, limit));
      break;
    end
    @(posedge clk);
  end
endtask

// A pair left unsynchronized continues with a sync op. The FINAL of that sync
// returns the node's record, and the write that follows carries the number
// after the returned one ("Node Behaviour", The record).
function automatic void check_sync_then_write(int h, int r, int n, longint unsigned since,
                                              logic [31:0] data, string what,
                                              output logic [8:0] record, output int seq);
  mon_pkt_t sync;
  mon_pkt_t write;
  bit       have_sync;
  bit       have_write;
  bit       have_record;
  record      = '0;
  seq         = -1;
  have_sync   = 1'b0;
  have_write  = 1'b0;
  have_record = 1'b0;
  env.expect_sync_first(h, r, n, since, what);
  for (int i = 0; i < tx_req[r][n].size() && !have_write; i++) begin
    mon_pkt_t req;
    req = tx_req[r][n][i];
    if (int'(req.hdr.host) != h || req.at < since) begin
      continue;
    end
    if (!have_sync && req.hdr.op == PktSync) begin
      sync      = req;
      have_sync = 1'b1;
    end else if (have_sync && req.hdr.op == PktWrite && !req.hdr.retry
                 && req.plain[63:32] == data) begin
      write      = req;
      have_write = 1'b1;
    end
  end
  if (!have_sync || !have_write) begin
    tb_error($sformatf("%s: no sync op followed by the write of %08h to node %0d.%0d", what, data,
                       r, n));
    return;
  end
  seq = int'(write.hdr.seq);
  for (int k = 0; k < rx_fin[r][n].size(); k++) begin
    mon_pkt_t rsp;
    rsp = rx_fin[r][n][k];
    if (int'(rsp.hdr.host) == h && rsp.hdr.op == PktSync && rsp.hdr.tag == sync.hdr.tag
        && rsp.hdr.seq == sync.hdr.seq && rsp.at > sync.at && rsp.at < write.at) begin
      if (rsp.plain[62:59] != NodeOk) begin
        tb_error($sformatf("%s: sync op answered with node code %0d", what, rsp.plain[62:59]));
      end
      record      = rsp.plain[24:16];
      have_record = 1'b1;
    end
  end
  if (!have_record) begin
    tb_error($sformatf("%s: the write left before a FINAL of its sync op came back", what));
    return;
  end
  tb_note($sformatf("%s: sync proposed %0d, record valid %0d done %0d seq %0d, write seq %0d",
                    what, sync.hdr.seq, record[8], record[7], record[6:0], seq));
  if (!record[8]) begin
    tb_error($sformatf("%s: the sync op returned an invalid record", what));
  end
  if (write.hdr.seq != 7'(record[6:0] + 7'd1)) begin
    tb_error($sformatf("%s: write seq %0d after a sync that returned seq %0d", what, seq,
                       record[6:0]));
  end
endfunction

// -----------------------------------------------------------------------------
// DR-03: a reserve against sequencer writes already admitted
// -----------------------------------------------------------------------------

// Sequencer writes go to one node on a slow instrument, and an APB reserve of
// that node follows the first of them onto the ring. The reserve completes
// after the admitted write, the rest end RESERVED and nothing of host 2 lands
// after the reserve.
task automatic test_reserve_vs_admitted();
  localparam int Ring  = 0;
  localparam int Node  = 1;
  localparam int Count = 6;
  // Cycles from the reserve's push to its wait in the engine
  localparam int PushLatency = 64;
  seq_entry_t      list [$];
  mpsn_txn         rsv;
  mpsn_txn         rel;
  int              code     [Count];
  bit              finished [Count];
  int              done_count;
  int              first_refused;
  longint unsigned since;
  longint unsigned pushed;
  longint unsigned completed_by;
  longint unsigned start;
  bit              found;
  bit              in_flight;
  logic [31:0]     status;
  init_controller();
  env.model.clean = 1'b0;

  for (int i = 0; i < Count; i++) begin
    list.push_back(seq_entry(OpWrite, Ring, Node, 16'(InstScratch) + 16'h40 + 16'(i),
                             unique_data()));
    finished[i] = 1'b0;
    code[i]     = -1;
  end
  seq_load(0, list);
  env.csr_write(RegSeqRange, {7'h0, 9'(Count - 1), 7'h0, 9'h0});
  inst_ack_delay[Ring][Node] = 400;

  // Reserve pushed once the first sequencer write is on the ring
  since = cycle;
  env.csr_write(RegSeqCtrl, 32'h1);
  wait_host_request(HostSeqId, Ring, Node, int'(PktWrite), since, 20000, found);
  rsv = env.make(OpReserve, Ring, Node, 16'h0);
  env.issue(rsv);
  pushed = rsv.push_at;

  // Both completion queues are read back to back, so a completion is seen a
  // few cycles after it is written
  done_count = 0;
  start      = cycle;
  while ((!rsv.done || done_count < Count) && cycle - start < 200000) begin
    bit          got;
    int          index;
    int          entry_code;
    int          ring;
    bit          has_data;
    logic [31:0] data;
    if (!rsv.done) begin
      env.pop_completion(got);
    end
    env.seq_pop(got, index, entry_code, ring, has_data, data);
    if (!got) begin
      continue;
    end
    if (index >= Count || finished[index]) begin
      tb_error($sformatf("sequencer completion for entry %0d, not outstanding", index));
      continue;
    end
    finished[index] = 1'b1;
    code[index]     = entry_code;
    done_count++;
    begin
      mpsn_txn t;
      string   msg;
      t          = env.make(OpWrite, Ring, Node, list[index].addr, list[index].data);
      t.host     = HostSeqId;
      t.ticket   = index;
      t.done     = 1'b1;
      t.code     = entry_code;
      t.has_data = has_data;
      t.cpl_data = data;
      t.cpl_at   = cycle;
      t.allowed  = CodeOk | (1 << CplReserved);
      if (ring != Ring) begin
        tb_error($sformatf("entry %0d completed on ring %0d", index, ring));
      end
      msg = env.model.check(t);
      if (msg != "") begin
        tb_error($sformatf("entry %0d %s code %s: %s", index, t.describe(), code_name(entry_code),
                           msg));
      end
    end
  end
  if (!rsv.done || done_count < Count) begin
    tb_error($sformatf("reserve done %0d, %0d of %0d sequencer writes completed", rsv.done,
                       done_count, Count));
  end
  completed_by = rsv.cpl_at;
  tb_note($sformatf("reserve pushed at %0d, seen complete at %0d, sequencer codes %p", pushed,
                    completed_by, code));

  // Outcomes: the admitted writes OK, then RESERVED in acceptance order
  first_refused = Count;
  for (int i = 0; i < Count; i++) begin
    if (code[i] == CplReserved && first_refused == Count) begin
      first_refused = i;
    end
    if (i >= first_refused && code[i] != CplReserved) begin
      tb_error($sformatf("entry %0d ended %s after entry %0d ended RESERVED", i,
                         code_name(code[i]), first_refused));
    end
  end
  if (first_refused == 0 || first_refused == Count) begin
    tb_error($sformatf("%0d sequencer writes ended OK before the reserve, the case was not reached",
                       first_refused));
  end

  // The first write was in flight when the reserve was pushed
  in_flight = 1'b0;
  for (int k = 0; k < rx_fin[Ring][Node].size(); k++) begin
    if (int'(rx_fin[Ring][Node][k].hdr.host) == HostSeqId
        && rx_fin[Ring][Node][k].hdr.op == PktWrite && rx_fin[Ring][Node][k].at > pushed) begin
      in_flight = 1'b1;
    end
  end
  if (!in_flight) begin
    tb_error("no sequencer write was answered after the reserve was pushed, the case was not reached");
  end

  // Every host-2 tag ended before the reserve completed, none was allocated
  // while it waited, and nothing of host 2 went to the node after it
  for (int k = 0; k < rx_fin[Ring][Node].size(); k++) begin
    if (int'(rx_fin[Ring][Node][k].hdr.host) == HostSeqId
        && rx_fin[Ring][Node][k].at >= completed_by) begin
      tb_error($sformatf("host-2 answer %s at %0d, after the reserve completed",
                         hdr_str(rx_fin[Ring][Node][k].hdr), rx_fin[Ring][Node][k].at));
    end
  end
  for (int i = 0; i < tx_req[Ring][Node].size(); i++) begin
    mon_pkt_t req;
    req = tx_req[Ring][Node][i];
    if (int'(req.hdr.host) != HostSeqId) begin
      continue;
    end
    if (req.at >= completed_by) begin
      tb_error($sformatf("host-2 request %s sent at %0d, after the reserve completed",
                         hdr_str(req.hdr), req.at));
    end else if (!req.hdr.retry && req.at > pushed + PushLatency) begin
      tb_error($sformatf("host-2 request %s allocated at %0d while the reserve waited",
                         hdr_str(req.hdr), req.at));
    end
  end
  env.csr_expect(RegReserved + 8 * Ring, 32'h1 << Node);

  // Writes applied once before the reserve, the refused ones never
  wait_cycles(4000);
  for (int i = 0; i < Count; i++) begin
    int applied;
    applied = applied_count(Ring, Node, list[i].data);
    if (code[i] == CplOk && applied != 1) begin
      tb_error($sformatf("entry %0d ended OK and was applied %0d times", i, applied));
    end
    if (code[i] == CplReserved && applied != 0) begin
      tb_error($sformatf("entry %0d ended RESERVED and was applied %0d times", i, applied));
    end
    if (applied != 0 && applied_at(Ring, Node, list[i].data) >= completed_by) begin
      tb_error($sformatf("entry %0d applied at %0d, after the reserve completed at %0d", i,
                         applied_at(Ring, Node, list[i].data), completed_by));
    end
  end

  // After the release the sequencer reaches the node again
  rel = env.make(OpRelease, Ring, Node, 16'h0);
  env.issue(rel);
  env.wait_done(rel);
  env.csr_expect(RegReserved + 8 * Ring, 32'h0);
  inst_ack_delay[Ring][Node] = -1;
  start = cycle;
  do begin
    env.csr_read(RegSeqStatus, status);
  end while (!status[3] && cycle - start < 20000);
  list.delete();
  list.push_back(seq_entry(OpWrite, Ring, Node, 16'(InstScratch) + 16'h4F, unique_data()));
  seq_load(Count, list);
  env.csr_write(RegSeqRange, {7'h0, 9'(Count), 7'h0, 9'(Count)});
  env.csr_write(RegSeqCtrl, 32'h1);
  begin
    bit          got;
    int          index;
    int          entry_code;
    int          ring;
    bit          has_data;
    logic [31:0] data;
    got   = 1'b0;
    start = cycle;
    while (!got && cycle - start < 40000) begin
      env.seq_pop(got, index, entry_code, ring, has_data, data);
    end
    if (!got || index != Count || entry_code != CplOk) begin
      tb_error($sformatf("sequencer write after the release: completion %0d index %0d code %s",
                         got, index, code_name(entry_code)));
    end
  end
  wait_cycles(200);
  if (applied_count(Ring, Node, list[0].data) != 1) begin
    tb_error("the sequencer write after the release was not applied once");
  end
  env.model.add_maybe(Ring, Node, 1'b1, list[0].addr[14:0], list[0].data);
  random_traffic(4'b0001, 60, CodeOk);
  env.drain();
endtask

// -----------------------------------------------------------------------------
// DR-07: a controller reset against the node's record of a done write
// -----------------------------------------------------------------------------

// A write is done at the node, then the controller is reset. The first write
// after the quarantine has its first attempt corrupted on the link into the
// node, so its retry meets the record of the write before the reset.
task automatic test_ctrl_reset_stale_record();
  localparam int Ring = 0;
  localparam int Node = 2;
  localparam int Quarantine = 32'h1000;
  logic [15:0]     addr;
  logic [31:0]     prior_data;
  logic [31:0]     fresh_data;
  logic [8:0]      record;
  int              old_seq;
  int              new_seq;
  int              retries;
  int              attempts;
  int unsigned     corrupted;
  longint unsigned release_at;
  longint unsigned since;
  mpsn_txn         t;
  mpsn_txn         back;
  init_controller();
  env.model.clean = 1'b0;
  addr = 16'(InstScratch) + 16'h20;

  // The only write to the pair before the reset, done at the node
  prior_data = unique_data();
  env.write(Ring, Node, addr, prior_data);
  env.drain();
  old_seq = -1;
  for (int i = 0; i < tx_req[Ring][Node].size(); i++) begin
    if (tx_req[Ring][Node][i].hdr.host == HostApb && tx_req[Ring][Node][i].hdr.op == PktWrite
        && tx_req[Ring][Node][i].plain[63:32] == prior_data) begin
      old_seq = int'(tx_req[Ring][Node][i].hdr.seq);
    end
  end
  if (old_seq < 0) begin
    tb_error("the write before the reset was not seen on the ring");
  end

  // Core reset, then the quarantine time
  core_reset_pulse(30, release_at);
  env.csr_write(RegNodeCount, {8'(Nodes3), 8'(Nodes2), 8'(Nodes1), 8'(Nodes0)});
  wait_rings_sync(40000);
  while (cycle < release_at + Quarantine + 64) begin
    @(posedge clk);
  end

  // First attempt of the next write corrupted in its payload. The fault is
  // armed after the sync op has passed the link, because it takes the next
  // request header to the node.
  corrupted = link_corrupted[Ring][Node];
  fresh_data = unique_data();
  since     = cycle;
  t         = env.make(OpWrite, Ring, Node, addr, fresh_data);
  fork
    begin
      bit found;
      wait_host_request(HostApb, Ring, Node, int'(PktSync), since, 20000, found);
      link_ctl[Ring][Node].corrupt_kind   = int'(KindRequest);
      link_ctl[Ring][Node].corrupt_node   = Node;
      link_ctl[Ring][Node].corrupt_offset = 9;
      link_ctl[Ring][Node].corrupt_cmd++;
    end
    begin
      env.issue(t, 1'b1);
      env.wait_done(t);
    end
  join
  check_quiet_after_reset(release_at, Quarantine);

  // Sync op first, then the write with the number after the record
  check_sync_then_write(HostApb, Ring, Node, since, fresh_data,
                        "first write after the core reset", record, new_seq);
  if (record[7:0] != {1'b1, 7'(old_seq)}) begin
    tb_error($sformatf("sync op returned record done %0d seq %0d, the write before the reset was seq %0d",
                       record[7], record[6:0], old_seq));
  end

  // The corrupted first attempt was retried and applied exactly once
  attempts = write_attempts(HostApb, Ring, Node, fresh_data, retries);
  tb_note($sformatf("write before the reset seq %0d, write after seq %0d, %0d attempts, %0d corrupted",
                    old_seq, new_seq, attempts, link_corrupted[Ring][Node] - corrupted));
  if (link_corrupted[Ring][Node] != corrupted + 1 || retries == 0) begin
    tb_error("the first attempt of the write was not corrupted and retried, the case was not reached");
  end
  if (applied_count(Ring, Node, fresh_data) != 1) begin
    tb_error($sformatf("write after the core reset applied %0d times",
                       applied_count(Ring, Node, fresh_data)));
  end
  env.read_wait(Ring, Node, addr, back);
  if (back.done && back.cpl_data != fresh_data) begin
    tb_error($sformatf("register reads %08h after the write of %08h", back.cpl_data,
                       fresh_data));
  end
  random_traffic(4'b0001, 40, CodeOk);
  env.drain();
endtask

// -----------------------------------------------------------------------------
// DR-10: a ring that is down against traffic on the other rings
// -----------------------------------------------------------------------------

// Ring 2 carries garbage past DOWN_TIME while host 0 writes to it and keeps
// the other rings busy. Ring 2's requests end RING_DOWN, or TIMEOUT when they
// held a tag, and the other rings neither stall nor refuse a push.
task automatic test_ring_down_isolation();
  localparam int Down     = 2;
  localparam int DownTime = 3000;
  localparam int Span     = DownTime + 4000;
  // Spacing of the pushes. Host 0 tickets wrap at 256, and ring 2's writes
  // wait DOWN_TIME for their completion.
  localparam int Spacing  = 24;
  // Ring 2's writes held at once, so that the completion FIFO keeps entries
  // for the other rings
  localparam int LateMax  = 40;
  mpsn_txn         early [$];
  mpsn_txn         late  [$];
  mpsn_txn         other [$];
  int              late_refused;
  int              late_waiting;
  int              other_done_in_garbage;
  int              iteration;
  longint unsigned garbage_at;
  longint unsigned left_sync_at;
  longint unsigned down_at;
  logic [31:0]     status;
  logic [31:0]     value;
  bit              got;
  init_controller();
  env.model.clean  = 1'b0;
  env.budget_check = 1'b1;
  env.csr_write(RegDownTime, 32'(DownTime));
  env.csr_write(RegAttempt, 32'd1500);
  env.csr_write(RegIrqStatus, 32'h7FF);
  env.csr_write(RegIrqMask, 32'h1 << Down);
  wait_cycles(4);
  if (irq !== 1'b0) begin
    tb_error("irq_o high before the ring went down");
  end

  // Pairs of ring 2 synchronized, then writes that hold their tags on slow
  // instruments when the garbage starts
  for (int n = 0; n < ring_nodes[Down]; n++) begin
    env.read(Down, n, 16'(InstScratch));
  end
  env.drain();
  slow_instruments(4'b1 << Down, 300);
  for (int n = 0; n < ring_nodes[Down]; n++) begin
    mpsn_txn t;
    t = env.make(OpWrite, Down, n, 16'(InstScratch) + 16'h50, unique_data());
    t.allowed = CodeOk | (1 << CplTimeout) | (1 << CplNotSent);
    env.issue(t, 1'b1);
    early.push_back(t);
  end
  foreach (early[i]) begin
    bit found;
    wait_host_request(HostApb, Down, early[i].node, int'(PktWrite), early[i].push_at, 20000, found);
  end

  // Garbage into the first node of ring 2, longer than the test needs
  link_ctl[Down][0].garbage_len = 4 * Span;
  link_ctl[Down][0].garbage_cmd++;
  garbage_at = cycle;
  left_sync_at = 0;
  while (left_sync_at == 0 && cycle - garbage_at < 4000) begin
    env.csr_read(RegRingStat + 4 * Down, status);
    if (status[1:0] != DelinSync || status[5]) begin
      left_sync_at = cycle;
    end
  end
  if (left_sync_at == 0) begin
    tb_error($sformatf("ring %0d still in SYNC 4000 cycles into the garbage, status %08h", Down,
                       status));
  end

  // Ring 2's host-0 queue filled until a push is refused, within the
  // completion entries the other rings need
  late_refused = 0;
  late_waiting = 0;
  down_at      = 0;
  iteration    = 0;
  while (late_refused == 0 && late.size() < LateMax) begin
    mpsn_txn t;
    bit      ok;
    t = env.make(OpWrite, Down, $urandom_range(0, ring_nodes[Down] - 1),
                 16'(InstScratch) + 16'h51, unique_data());
    t.allowed = 1 << CplRingDown;
    env.try_window(t, ok);
    if (ok) begin
      late.push_back(t);
    end else begin
      late_refused++;
    end
  end
  tb_note($sformatf("ring %0d queue took %0d writes, %s", Down, late.size(),
                    late_refused != 0 ? "then refused a push" : "not full"));

  // Traffic on every ring until well past DOWN_TIME
  while (cycle - garbage_at < Span) begin
    mpsn_txn t;
    bit      ok;
    int      r;
    int      n;
    iteration++;
    if (iteration % 4 == 0) begin
      int open;
      open = 0;
      foreach (late[i]) begin
        open += !late[i].done;
      end
      if (open < LateMax) begin
        t = env.make(OpWrite, Down, $urandom_range(0, ring_nodes[Down] - 1),
                     16'(InstScratch) + 16'h51, unique_data());
        t.allowed = 1 << CplRingDown;
        env.try_window(t, ok);
        if (ok) begin
          late.push_back(t);
        end else begin
          late_refused++;
        end
      end
    end else begin
      do begin
        r = $urandom_range(0, NumRings - 1);
      end while (r == Down);
      n = $urandom_range(0, ring_nodes[r] - 1);
      if (iteration % 2 == 0) begin
        t = env.make(OpWrite, r, n, pick_plain_reg(n), unique_data());
        env.try_window(t, ok);
      end else begin
        t = env.make(OpRead, r, n, pick_read_reg(n));
        env.try_push(t, ok);
      end
      if (ok) begin
        other.push_back(t);
      end else begin
        tb_error($sformatf("push to ring %0d ended with pslverr while ring %0d was out of SYNC",
                           r, Down));
      end
    end
    do begin
      env.pop_completion(got);
    end while (env.pending.size() > 16);
    wait_cycles(Spacing);
    if (down_at == 0 && iteration % 8 == 0) begin
      env.csr_read(RegRingStat + 4 * Down, status);
      if (status[4]) begin
        down_at = cycle;
        foreach (late[i]) begin
          late_waiting += !late[i].done;
        end
      end
    end
  end

  // Other rings kept completing while ring 2 was out of SYNC
  other_done_in_garbage = 0;
  foreach (other[i]) begin
    if (other[i].done && other[i].cpl_at < garbage_at + Span) begin
      other_done_in_garbage++;
    end
    if (other[i].push_at < garbage_at + Span - 3000 && !other[i].done) begin
      tb_error($sformatf("%s pushed at %0d not complete by %0d, ring %0d out of SYNC",
                         other[i].describe(), other[i].push_at, garbage_at + Span, Down));
    end
  end
  foreach (early[i]) begin
    tb_note($sformatf("write to node %0d.%0d sent before the garbage ended %s", Down,
                      early[i].node, code_name(early[i].code)));
  end
  tb_note($sformatf("ring %0d left SYNC %0d cycles and went down %0d cycles into the garbage; %0d other-ring requests completed meanwhile, %0d ring-%0d writes accepted (%0d waiting at the down), %0d refused",
                    Down, left_sync_at - garbage_at, down_at - garbage_at, other_done_in_garbage,
                    late.size(), Down, late_waiting, late_refused));
  if (down_at == 0) begin
    tb_error($sformatf("RING_STATUS[%0d] never reported the ring down", Down));
  end else if (down_at < garbage_at + DownTime) begin
    tb_error($sformatf("ring %0d reported down %0d cycles into the garbage, DOWN_TIME %0d", Down,
                       down_at - garbage_at, DownTime));
  end
  if (late_waiting == 0 || late.size() == late_waiting) begin
    tb_error("no ring-2 write waited for the down, or none came after it, the case was not reached");
  end

  // Ring 2's requests ended, the status and interrupt show the ring down
  env.drain(60000);
  foreach (late[i]) begin
    if (applied_count(Down, late[i].node, late[i].data) != 0) begin
      tb_error($sformatf("%s ended %s and was applied", late[i].describe(),
                         code_name(late[i].code)));
    end
  end
  for (int r = 0; r < NumRings; r++) begin
    env.csr_read(RegRingStat + 4 * r, value);
    if (r == Down && !value[4]) begin
      tb_error($sformatf("RING_STATUS[%0d] %08h does not report the ring down", r, value));
    end
    if (r != Down && (value[4] || value[1:0] != DelinSync)) begin
      tb_error($sformatf("RING_STATUS[%0d] %08h while ring %0d was down", r, value, Down));
    end
  end
  env.csr_expect(RegIrqStatus, 32'h1 << Down, 32'hF);
  if (irq !== 1'b1) begin
    tb_error("irq_o low with the ring-down cause set and enabled");
  end

  // Garbage ended and the ring resynchronized by firmware
  link_ctl[Down][0].garbage_len = 1;
  link_ctl[Down][0].garbage_cmd++;
  slow_instruments(4'b1 << Down, -1);
  wait_cycles(200);
  env.csr_write(RegRingCtrl, 32'h1 << Down);
  wait_rings_sync(40000, 4'b1 << Down);
  env.csr_write(RegIrqStatus, 32'h1 << Down);
  env.budget_check = 1'b0;
  random_traffic(4'hF, 120, CodeOk);
  env.drain();
endtask

// -----------------------------------------------------------------------------
// A phase that ends TIMEOUT leaves its pair unsynchronized
// -----------------------------------------------------------------------------

// Every request into one node is corrupted until the write's phase times out.
// The link is then healed, and the next write to the node follows a sync op
// and is applied exactly once.
task automatic test_sync_after_timeout();
  localparam int Ring = 3;
  localparam int Node = 1;
  logic [15:0]     addr;
  logic [31:0]     done_data;
  logic [31:0]     lost_data;
  logic [31:0]     next_data;
  logic [8:0]      record;
  int              first_seq;
  int              new_seq;
  int              retries;
  int              attempts;
  int unsigned     corrupted;
  int unsigned     issued;
  bit              dropping;
  longint unsigned since;
  mpsn_txn         t;
  mpsn_txn         back;
  init_controller();
  env.model.clean = 1'b0;
  env.csr_write(RegAttempt, 32'd1500);
  addr = 16'(InstScratch) + 16'h24;

  // Pair synchronized by a write that is done at the node
  done_data = unique_data();
  env.write(Ring, Node, addr, done_data);
  env.drain();
  first_seq = -1;
  for (int i = 0; i < tx_req[Ring][Node].size(); i++) begin
    if (tx_req[Ring][Node][i].hdr.host == HostApb && tx_req[Ring][Node][i].hdr.op == PktWrite
        && tx_req[Ring][Node][i].plain[63:32] == done_data) begin
      first_seq = int'(tx_req[Ring][Node][i].hdr.seq);
    end
  end

  // Every attempt of the next write corrupted until its phase ends
  corrupted = link_corrupted[Ring][Node];
  issued    = 0;
  dropping  = 1'b1;
  link_ctl[Ring][Node].corrupt_kind   = int'(KindRequest);
  link_ctl[Ring][Node].corrupt_node   = Node;
  link_ctl[Ring][Node].corrupt_offset = 9;
  lost_data = unique_data();
  t         = env.make(OpWrite, Ring, Node, addr, lost_data);
  t.allowed = 1 << CplTimeout;
  fork
    begin
      env.issue(t, 1'b1);
      env.wait_done(t, 100000);
      dropping = 1'b0;
    end
    while (dropping) begin
      if (link_corrupted[Ring][Node] == corrupted + issued) begin
        issued++;
        link_ctl[Ring][Node].corrupt_cmd++;
      end
      @(posedge clk);
    end
  join

  // Healed: the command still armed names a node that does not exist
  link_ctl[Ring][Node].corrupt_node = MaxNodes - 1;
  attempts = write_attempts(HostApb, Ring, Node, lost_data, retries);
  tb_note($sformatf("write ended %s after %0d attempts, %0d corrupted", code_name(t.code),
                    attempts, link_corrupted[Ring][Node] - corrupted));
  if (attempts < 2 || link_corrupted[Ring][Node] - corrupted != attempts) begin
    tb_error("not every attempt of the write was corrupted, the case was not reached");
  end
  if (applied_count(Ring, Node, lost_data) != 0) begin
    tb_error("a write whose every attempt was corrupted was applied");
  end

  // Next write: sync op first, then applied exactly once
  wait_cycles(100);
  next_data = unique_data();
  since = cycle;
  env.write(Ring, Node, addr, next_data);
  env.drain();
  check_sync_then_write(HostApb, Ring, Node, since, next_data, "write after a TIMEOUT", record,
                        new_seq);
  if (record[7:0] != {1'b1, 7'(first_seq)}) begin
    tb_error($sformatf("sync op returned record done %0d seq %0d, the last write done was seq %0d",
                       record[7], record[6:0], first_seq));
  end
  if (applied_count(Ring, Node, next_data) != 1) begin
    tb_error($sformatf("write after the TIMEOUT applied %0d times",
                       applied_count(Ring, Node, next_data)));
  end
  env.read_wait(Ring, Node, addr, back);
  if (back.done && back.cpl_data != next_data) begin
    tb_error($sformatf("register reads %08h after the write of %08h", back.cpl_data, next_data));
  end
  env.csr_write(RegAttempt, 32'h1000);
  random_traffic(4'b1000, 40, CodeOk);
  env.drain();
endtask

`include "mpsn_tests_integrity.svh"
`include "mpsn_tests_faultlog.svh"
`include "mpsn_tests_release.svh"
`include "mpsn_tests_gaps.svh"
`include "mpsn_tests_hosts.svh"
`include "mpsn_tests_outages.svh"

// =============================================================================
// Test selection
// =============================================================================

task automatic run_test(string name);
  case (name)
    "directed":      test_directed();
    "random":        test_random();
    "throughput":    test_throughput();
    "throughput_single": test_throughput_single();
    "errors":        test_errors();
    "delin":         test_delin();
    "reset_core":    test_reset_core();
    "reset_node":    test_reset_node();
    "reset_inst":    test_reset_inst();
    "late_response": test_late_response();
    "crc_corrupt":   test_crc_corrupt();
    "rmw_race":      test_rmw_race();
    "bcast_silent":  test_bcast_silent();
    "stall":         test_stall();
    "tap_ops":       test_tap_ops();
    "tap_rmw":       test_tap_rmw();
    "tap_reset":     test_tap_reset();
    "seq_sweep":     test_seq_sweep();
    "poll_timeout":  test_poll_timeout();
    "m1_core_reset": test_m1_core_reset();
    "m2_bcast_reset": test_m2_bcast_reset();
    "m6_refusal":    test_m6_refusal();
    "bcast_sync":    test_bcast_sync();
    "reserve_vs_admitted":     test_reserve_vs_admitted();
    "ctrl_reset_stale_record": test_ctrl_reset_stale_record();
    "ring_down_isolation":     test_ring_down_isolation();
    "sync_after_timeout":      test_sync_after_timeout();
    default: begin
      bit found_integrity;
      bit found_faultlog;
      bit found_release;
      bit found_gaps;
      bit found_hosts;
      bit found_outages;
      run_test_integrity(name, found_integrity);
      run_test_faultlog(name, found_faultlog);
      run_test_release(name, found_release);
      run_test_gaps(name, found_gaps);
      run_test_hosts(name, found_hosts);
      run_test_outages(name, found_outages);
      if (!found_integrity && !found_faultlog && !found_release && !found_gaps && !found_hosts
          && !found_outages) begin
        tb_error($sformatf("unknown test %s", name));
      end
    end
  endcase
endtask
