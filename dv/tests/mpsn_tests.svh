// =============================================================================
// mpsn_tests.svh : top-level test programs of the testbench
// =============================================================================

// =============================================================================
// Shared steps
// =============================================================================

int unsigned data_counter = 0;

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
  env.csr_expect(RegId, 32'h4D50_0100);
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
      env.pop_completion(got);
    end
    if ($urandom_range(0, 3) == 0) begin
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
  env.csr_expect(RegId, 32'h4D50_0100);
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
  env.csr_expect(RegCplLevel, 32'h0, 32'h7F7F);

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

task automatic test_throughput();
  longint unsigned start_at;
  longint unsigned window;
  int unsigned     start_ok [NumRings];
  bit              got;
  real             rate;
  int              ring;
  if (!$value$plusargs("WINDOW=%d", window)) begin
    window = 20000;
  end
  init_controller();
  env.final_check = 1'b1;
  ring = 0;

  // Writes round robin over the rings, completions popped in between
  for (int phase = 0; phase < 2; phase++) begin
    longint unsigned stop_at;
    if (phase == 1) begin
      start_at = cycle;
      for (int r = 0; r < NumRings; r++) begin
        start_ok[r] = env.ok_writes[r];
      end
    end
    stop_at = cycle + ((phase == 0) ? 4000 : window);
    while (cycle < stop_at) begin
      mpsn_txn t;
      bit      ok;
      t = env.make(OpWrite, ring, $urandom_range(0, ring_nodes[ring] - 1),
                   16'(InstScratch) + 16'($urandom_range(0, 255)), unique_data());
      env.try_window(t, ok);
      ring = (ring + 1) % NumRings;
      env.pop_completion(got);
    end
  end
  for (int r = 0; r < NumRings; r++) begin
    rate = real'(env.ok_writes[r] - start_ok[r]) / (real'(cycle - start_at) * 2.2222e-3);
    $display("THROUGHPUT ring %0d: %0.2f M/s", r, rate);
    if (rate < 20.0) begin
      tb_error($sformatf("ring %0d acknowledged %0.2f M writes/s, target 20 M/s", r, rate));
    end
  end
  $display("NOTE    APB transfers %0d, refused requests %0d, max wait states %0d",
           env.apb.transfers, env.refused, env.apb.max_wait);
  env.drain();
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
        wait_cycles(2000);
        clear_probe_marks();
        burst = $urandom_range(150, 400);
        for (int l = 0; l <= Nodes2; l++) begin
          link_ctl[2][l].garbage_len = burst + $urandom_range(0, 15);
          link_ctl[2][l].garbage_cmd++;
        end
        controller_recovery(burst + 2000, sync_at, left_sync);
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
  if (value != 32'h4D50_0100) begin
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

  inst_clk_stop[3][2] = 1'b1;
  t = env.make(OpBroadcast, 3, 5, 16'(InstScratch) + 16'h61, unique_data());
  t.ack_expected = ring_nodes[3];
  t.allowed      = 1 << CplPartial;
  env.issue(t);
  env.wait_done(t);
  if (t.done && t.cpl_data != 32'(ring_nodes[3] - 1)) begin
    tb_error($sformatf("broadcast with a silent member counted %0d acknowledgements",
                       t.cpl_data));
  end
  env.csr_expect(RegBcastMap + 24, 32'((64'h1 << ring_nodes[3]) - 1) & ~32'h4);
  inst_clk_stop[3][2] = 1'b0;
  wait_cycles(4000);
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

  // Stopped instrument clock: no write is applied that the completion denies
  inst_clk_stop[0][2] = 1'b1;
  t = env.make(OpWrite, 0, 2, 16'(InstScratch) + 16'h5, unique_data());
  t.allowed = (1 << CplTimeout) | (1 << CplBridgeTmo) | (1 << CplBusy);
  env.issue(t);
  env.wait_done(t);
  for (int i = 0; i < 4; i++) begin
    env.write(0, 2, 16'(InstScratch) + 16'h6, unique_data(),
              (1 << CplTimeout) | (1 << CplBridgeTmo) | (1 << CplBusy));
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
// Test selection
// =============================================================================

task automatic run_test(string name);
  case (name)
    "directed":      test_directed();
    "random":        test_random();
    "throughput":    test_throughput();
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
    default:         tb_error($sformatf("unknown test %s", name));
  endcase
endtask
