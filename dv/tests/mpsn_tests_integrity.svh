// =============================================================================
// mpsn_tests_integrity.svh : top-level tests of check integrity and completion latency
// =============================================================================

// =============================================================================
// Shared steps
// =============================================================================

bit pair_traffic_done = 1'b0;

// Paired errors need a whole packet in each link's delay line, so every link
// of every ring is lengthened from reset
task automatic setup_pair_links(string name);
  if (name == "paired_errors" || name.substr(0, 9) == "integrity_") begin
    for (int r = 0; r < NumRings; r++) begin
      for (int l = 0; l <= ring_nodes_of(r); l++) begin
        link_ctl[r][l].base_delay = PktLen + 4;
      end
    end
  end
endtask

function automatic int ring_nodes_of(int r);
  return (r == 0) ? Nodes0 : (r == 1) ? Nodes1 : (r == 2) ? Nodes2 : Nodes3;
endfunction

function automatic int pair_offset_class(int offset);
  return (offset <= 4) ? 0 : (offset <= 13) ? 1 : 2;
endfunction

function automatic int pair_random_offset(int offset_class);
  case (offset_class)
    0:       return $urandom_range(0, 4);
    1:       return $urandom_range(6, 13);
    default: return $urandom_range(14, 15);
  endcase
endfunction

task automatic pair_arm(int r, pair_req_t req);
  pair_req[r]   = req;
  pair_state[r] = PairArmed;
endtask

// Instrument accesses of a node in a window of cycles
function automatic int inst_accesses(int r, int n, longint unsigned from, longint unsigned upto,
                                     output string first);
  int count;
  count = 0;
  first = "none";
  for (int i = 0; i < inst_log[r][n].size(); i++) begin
    if (inst_log[r][n][i].at >= from && inst_log[r][n][i].at <= upto) begin
      if (count == 0) begin
        first = $sformatf("%s %04h data %08h", inst_log[r][n][i].write ? "write" : "read",
                          inst_log[r][n][i].addr, inst_log[r][n][i].data);
      end
      count++;
    end
  end
  return count;
endfunction

// Transmissions of the phase that carried the first error, retries included
function automatic int pair_phase_sends(int r, output int retries);
  hdr_t hdr;
  int   sends;
  hdr     = hdr_t'(pair_first_in[r][127:88]);
  sends   = 0;
  retries = 0;
  for (int i = 0; i < tx_req[r][hdr.node].size(); i++) begin
    mon_pkt_t req;
    req = tx_req[r][hdr.node][i];
    if (req.hdr.host == hdr.host && req.hdr.tag == hdr.tag && req.hdr.seq == hdr.seq
        && req.hdr.op == hdr.op && req.hdr.addr == hdr.addr
        && req.at + 200 >= pair_first_at[r]) begin
      sends++;
      if (req.at > pair_first_at[r]) begin
        retries++;
      end
    end
  end
  return sends;
endfunction

// Common checks of a directed case: both errors placed, the phase sent
// again, COUNT[r][5] moved and the completion OK
task automatic integrity_common(string what, int r, mpsn_txn t, int min_retx,
                                int unsigned counts [8]);
  int sends;
  int retries;
  $display("NOTE    %s: stimulus %s, %s", what, t.describe(), pair_text(r));
  pair_report(r);
  if (pair_state[r] != PairDone) begin
    tb_error($sformatf("%s: the pair was not placed (state %0d)", what, pair_state[r]));
  end
  sends = pair_phase_sends(r, retries);
  $display("NOTE    %s: expected code OK after at least %0d retransmissions, seen code %s, %0d sends of the phase (%0d after the errors), COUNT[%0d][5] %0d",
           what, min_retx, code_name(t.code), sends, retries, r, counts[5]);
  if (!t.done) begin
    tb_error($sformatf("%s: no completion", what));
  end else if (t.code != CplOk) begin
    tb_error($sformatf("%s: completed %s, expected OK", what, code_name(t.code)));
  end
  if (retries < 1) begin
    tb_error($sformatf("%s: the phase with the errors was never sent again", what));
  end
  if (counts[5] < min_retx) begin
    tb_error($sformatf("%s: COUNT[%0d][5] counted %0d retransmissions, expected at least %0d",
                       what, r, counts[5], min_retx));
  end
endtask

// =============================================================================
// paired_errors: cancelling byte errors around random targets, random traffic
// =============================================================================

int unsigned pair_by_class [NumRings][3];
int unsigned pair_unfired  [NumRings];

task automatic pair_loop(int r);
  pair_req_t       req;
  longint unsigned start;
  int              n;
  while (!pair_traffic_done) begin
    n   = $urandom_range(0, ring_nodes[r] - 1);
    req = pair_any(n, $urandom_range(0, n), $urandom_range(n + 1, ring_nodes[r]),
                   pair_random_offset($urandom_range(0, 2)), 8'($urandom_range(1, 255)));
    req.avoid = 1'b1;
    pair_arm(r, req);
    start = cycle;
    forever begin
      @(posedge clk);
      if (pair_state[r] == PairArmed && (cycle - start > 3000 || pair_traffic_done)) begin
        pair_state[r] = PairIdle;
        pair_unfired[r]++;
        break;
      end
      if (pair_state[r] == PairDone || pair_state[r] == PairMissed) begin
        break;
      end
    end
    if (pair_state[r] == PairDone) begin
      pair_by_class[r][pair_offset_class(req.offset)]++;
      if (pair_placed[r] <= 2 || verbose) begin
        pair_report(r);
      end
    end
    wait_cycles($urandom_range(0, 200));
  end
endtask

task automatic test_paired_errors();
  int          count;
  int unsigned counts [8];
  if (!$value$plusargs("COUNT=%d", count)) begin
    count = 1500;
  end
  init_controller();
  env.model.clean  = 1'b0;
  env.budget_check = 1'b1;
  env.apb.idle_pct = 10;
  pair_traffic_done = 1'b0;
  fork
    begin
      random_traffic(4'hF, count, CodeOk);
      pair_traffic_done = 1'b1;
    end
    pair_loop(0);
    pair_loop(1);
    pair_loop(2);
    pair_loop(3);
  join
  env.drain();

  // Pairs placed, by offset class
  for (int r = 0; r < NumRings; r++) begin
    read_counters(r, counts);
    $display("NOTE    ring %0d: pairs placed %0d (header %0d payload %0d CRC %0d), not fired %0d, missed %0d, unmarked %0d, good packets passed over %0d, counters crc %0d retx %0d unserved %0d",
             r, pair_placed[r], pair_by_class[r][0], pair_by_class[r][1], pair_by_class[r][2],
             pair_unfired[r], pair_missed[r], pair_unmarked[r], pair_skipped[r], counts[1],
             counts[5], counts[4]);
    for (int k = 0; k < 3; k++) begin
      if (pair_by_class[r][k] == 0) begin
        tb_error($sformatf("ring %0d: no pair placed in offset class %0d", r, k));
      end
    end
  end
  wait_rings_sync(40000);
  random_traffic(4'hF, 200, CodeOk);
  env.drain();
endtask

// =============================================================================
// Directed cases, each with one cancelling pair on the ring 1 node 2 links
// =============================================================================

localparam int IntRing = 1;
localparam int IntNode = 2;

// write: header byte 3 XOR 10 on the first attempt
task automatic test_integrity_write();
  mpsn_txn     t;
  pair_req_t   req;
  logic [15:0] addr;
  logic [31:0] data;
  int unsigned counts [8];
  int          applied;
  init_controller();
  env.model.clean = 1'b0;
  addr = 16'(InstScratch) + 16'h3;
  data = unique_data();
  env.read_wait(IntRing, IntNode, addr, t);
  read_counters(IntRing, counts);

  req       = pair_any(IntNode, IntNode, IntNode + 1, 3, 8'h10);
  req.op    = int'(PktWrite);
  req.retry = 0;
  pair_arm(IntRing, req);
  t = env.make(OpWrite, IntRing, IntNode, addr, data);
  env.issue(t, 1'b1);
  env.wait_done(t);
  read_counters(IntRing, counts);
  integrity_common("write", IntRing, t, 1, counts);

  applied = applied_count(IntRing, IntNode, data);
  $display("NOTE    write: expected the instrument to write %08h once, seen %0d writes", data,
           applied);
  if (applied != 1) begin
    tb_error($sformatf("write: %08h applied %0d times, expected once", data, applied));
  end
  env.read_wait(IntRing, IntNode, addr, t);
  if (t.cpl_data != data) begin
    tb_error($sformatf("write: read back %08h, expected %08h", t.cpl_data, data));
  end
  env.drain();
endtask

// rmw: payload byte 13, the new value's low byte, on the compare-and-write
task automatic test_integrity_rmw();
  mpsn_txn     t;
  pair_req_t   req;
  logic [15:0] addr;
  logic [31:0] old;
  logic [31:0] data;
  logic [31:0] mask;
  logic [31:0] want;
  logic [7:0]  flip;
  int unsigned counts [8];
  int          applied;
  int          wrong;
  init_controller();
  env.model.clean = 1'b0;
  addr = 16'(InstScratch) + 16'h5;
  env.write(IntRing, IntNode, addr, unique_data());
  env.read_wait(IntRing, IntNode, addr, t);
  old  = t.cpl_data;
  data = unique_data();
  mask = 32'h00FF_00FF;
  want = (old & ~mask) | (data & mask);
  flip = 8'($urandom_range(1, 255));
  read_counters(IntRing, counts);

  req       = pair_any(IntNode, IntNode, IntNode + 1, 13, flip);
  req.op    = int'(PktCas);
  req.retry = 0;
  pair_arm(IntRing, req);
  t = env.make(OpRmw, IntRing, IntNode, addr, data, mask);
  t.allowed = CodeOk;
  env.issue(t);
  env.wait_done(t);
  read_counters(IntRing, counts);
  integrity_common("rmw", IntRing, t, 1, counts);

  applied = applied_count(IntRing, IntNode, want, t.push_at);
  wrong   = applied_count(IntRing, IntNode, want ^ {24'h0, flip}, t.push_at);
  $display("NOTE    rmw: old %08h data %08h mask %08h, expected %08h written once and returned, seen %0d writes of it, %0d of %08h, returned %08h",
           old, data, mask, want, applied, wrong, want ^ {24'h0, flip}, t.cpl_data);
  if (applied != 1 || wrong != 0) begin
    tb_error($sformatf("rmw: %08h written %0d times and %08h %0d times, expected once and never",
                       want, applied, want ^ {24'h0, flip}, wrong));
  end
  if (t.cpl_data != want) begin
    tb_error($sformatf("rmw: returned %08h, expected %08h", t.cpl_data, want));
  end
  env.read_wait(IntRing, IntNode, addr, t);
  if (t.cpl_data != want) begin
    tb_error($sformatf("rmw: read back %08h, expected %08h", t.cpl_data, want));
  end
  env.drain();
endtask

// read: header byte 4, the address low byte, on the first attempt
task automatic test_integrity_read();
  mpsn_txn     t;
  pair_req_t   req;
  logic [15:0] addr;
  logic [31:0] data;
  int unsigned counts [8];
  int          accesses;
  string       first;
  init_controller();
  env.model.clean = 1'b0;
  addr = 16'(InstScratch) + 16'h7;
  data = unique_data();
  env.write(IntRing, IntNode, addr, data);
  env.drain();
  read_counters(IntRing, counts);

  req       = pair_any(IntNode, IntNode, IntNode + 1, 4, 8'($urandom_range(1, 255)));
  req.op    = int'(PktRead);
  req.retry = 0;
  pair_arm(IntRing, req);
  t = env.make(OpRead, IntRing, IntNode, addr);
  env.issue(t);
  env.wait_done(t);
  read_counters(IntRing, counts);
  integrity_common("read", IntRing, t, 1, counts);

  accesses = inst_accesses(IntRing, IntNode, t.push_at, t.cpl_at, first);
  $display("NOTE    read: expected data %08h from one instrument read of %04h, seen data %08h, %0d accesses, first %s",
           data, addr, t.cpl_data, accesses, first);
  if (t.cpl_data != data) begin
    tb_error($sformatf("read: data %08h, expected %08h", t.cpl_data, data));
  end
  if (accesses != 1) begin
    tb_error($sformatf("read: %0d instrument accesses, expected one read of %04h", accesses,
                       addr));
  end
endtask

// node-local write: payload byte 9, the data's low byte, on INSERT_LIMIT
task automatic test_integrity_local();
  mpsn_txn     t;
  pair_req_t   req;
  logic [31:0] data;
  logic [7:0]  flip;
  int unsigned counts [8];
  init_controller();
  env.model.clean = 1'b0;
  env.read_wait(IntRing, IntNode, 16'h8004, t);
  data = 32'h0000_0600 | 32'($urandom_range(0, 255));
  flip = 8'($urandom_range(1, 255));
  read_counters(IntRing, counts);

  req       = pair_any(IntNode, IntNode, IntNode + 1, 9, flip);
  req.op    = int'(PktWrite);
  req.addr  = 16'h8004;
  req.retry = 0;
  pair_arm(IntRing, req);
  t = env.make(OpWrite, IntRing, IntNode, 16'h8004, data);
  env.issue(t, 1'b1);
  env.wait_done(t);
  read_counters(IntRing, counts);
  integrity_common("local write", IntRing, t, 1, counts);

  env.read_wait(IntRing, IntNode, 16'h8004, t);
  $display("NOTE    local write: expected INSERT_LIMIT %08h, seen %08h", data, t.cpl_data);
  if (t.cpl_data != data) begin
    tb_error($sformatf("local write: INSERT_LIMIT reads %08h, expected %08h", t.cpl_data, data));
  end
  env.write(IntRing, IntNode, 16'h8004, 32'h0000_0400);
  env.drain();
endtask

// Retry answered from the record: the FINAL of the first attempt is lost,
// and the retry carries payload byte 9 XOR e
task automatic test_integrity_replay();
  mpsn_txn         t;
  pair_req_t       req;
  logic [15:0]     addr;
  logic [31:0]     data;
  int unsigned     counts [8];
  int              applied;
  int              replays;
  longint unsigned start;
  hdr_t            hdr;
  init_controller();
  env.model.clean = 1'b0;
  addr = 16'(InstScratch) + 16'h9;
  data = unique_data();
  env.read_wait(IntRing, IntNode, addr, t);
  read_counters(IntRing, counts);

  // Lose the FINAL with one error in its check bytes
  req            = pair_any(IntNode, IntNode + 1, IntNode + 2, 14, 8'($urandom_range(1, 255)));
  req.kind       = int'(KindResponse);
  req.op         = int'(PktWrite);
  req.final_flag = 1;
  req.follow     = 1'b0;
  pair_arm(IntRing, req);
  t = env.make(OpWrite, IntRing, IntNode, addr, data);
  env.issue(t, 1'b1);
  start = cycle;
  while (pair_state[IntRing] != PairDone && cycle - start < 20000) begin
    @(posedge clk);
  end
  $display("NOTE    replay: FINAL lost on link %0d: %s", IntNode + 1,
           pair_bytes(pair_first_out[IntRing]));
  if (pair_state[IntRing] != PairDone) begin
    tb_error("replay: the FINAL of the first attempt was never seen");
  end

  req       = pair_any(IntNode, IntNode, IntNode + 1, 9, 8'($urandom_range(1, 255)));
  req.op    = int'(PktWrite);
  req.retry = 1;
  pair_arm(IntRing, req);
  env.wait_done(t);
  read_counters(IntRing, counts);
  integrity_common("replay", IntRing, t, 2, counts);

  hdr     = hdr_t'(pair_first_in[IntRing][127:88]);
  replays = 0;
  for (int i = 0; i < rx_fin[IntRing][IntNode].size(); i++) begin
    mon_pkt_t rsp;
    rsp = rx_fin[IntRing][IntNode][i];
    if (rsp.at > pair_first_at[IntRing] && rsp.hdr.tag == hdr.tag && rsp.hdr.seq == hdr.seq
        && rsp.hdr.host == hdr.host && rsp.plain[57]) begin
      replays++;
    end
  end
  applied = applied_count(IntRing, IntNode, data);
  $display("NOTE    replay: expected %08h written once and a FINAL from the record after the pair, seen %0d writes and %0d replayed FINALs",
           data, applied, replays);
  if (applied != 1) begin
    tb_error($sformatf("replay: %08h applied %0d times, expected once", data, applied));
  end
  if (replays == 0) begin
    tb_error("replay: no FINAL with the replay flag reached the controller after the pair");
  end
  env.drain();
endtask

// =============================================================================
// latency_codes: completion latency of codes other than OK
// =============================================================================

// Every completion is checked against its budget by the scoreboard. Each
// step below provokes one family of codes on its own ring.
task automatic test_latency_codes();
  mpsn_txn     t;
  int unsigned not_ok;
  init_controller();
  env.model.clean  = 1'b0;
  env.budget_check = 1'b1;
  env.csr_write(RegAttempt, 32'd1500);
  not_ok = (1 << CplTimeout) | (1 << CplBridgeTmo) | (1 << CplBusy) | (1 << CplInstReset)
         | (1 << CplNodeFailed) | (1 << CplNoRecord);

  // Answers in place: BAD_REG
  env.write(1, 1, 16'h8000, 32'h1234_5678, 1 << CplBadReg);
  env.read(1, 1, 16'h80FF, 1 << CplBadReg);

  // Instrument domain in reset: INST_RESET
  inst_rst_hold[1][3] = 1'b1;
  wait_cycles(200);
  t = env.make(OpWrite, 1, 3, 16'(InstScratch) + 16'h1, unique_data());
  t.allowed = 1 << CplInstReset;
  env.issue(t);
  env.wait_done(t);
  inst_rst_hold[1][3] = 1'b0;
  wait_cycles(400);

  // Bridge timeout of one cycle, so the abort can win over the access
  env.write(3, 0, 16'h8003, 32'h0000_0001);
  for (int i = 0; i < 4; i++) begin
    env.write(3, 0, 16'(InstScratch) + 16'(i), unique_data(),
              CodeOk | (1 << CplBridgeTmo) | (1 << CplBusy));
  end
  env.drain();
  env.write(3, 0, 16'h8003, 32'h0000_0400);

  // Instrument that answers long after the retry budget: TIMEOUT
  env.write(3, 2, 16'h8003, 32'h0000_FFFF);
  inst_ack_delay[3][2] = 4000;
  t = env.make(OpWrite, 3, 2, 16'(InstScratch) + 16'h2, unique_data());
  t.allowed = not_ok;
  env.issue(t);
  env.wait_done(t);
  inst_ack_delay[3][2] = -1;

  // A write held on a stopped instrument clock, then FAIL_LIMIT timeouts in
  // a row
  inst_ack_delay[0][2] = HeldAckDelay;
  env.write(0, 2, 16'(InstScratch), unique_data(), not_ok);
  stop_when_raised(0, 2);
  for (int i = 1; i < 5; i++) begin
    env.write(0, 2, 16'(InstScratch) + 16'(i), unique_data(), not_ok);
  end
  env.drain();
  inst_clk_stop[0][2] = 1'b0;
  wait_cycles(2000);
  inst_ack_delay[0][2] = -1;

  // Compare-and-write against a register the instrument updates: CONFLICT
  hw_count_run = 1'b1;
  env.csr_write(RegRmwLimit, 32'd1);
  for (int i = 0; i < 40; i++) begin
    t = env.make(OpRmw, 2, i % ring_nodes[2], 16'(InstHwCount), unique_data(), 32'hFFFF_0000);
    t.allowed = CodeOk | (1 << CplConflict);
    env.issue(t);
  end
  env.drain();
  hw_count_run = 1'b0;
  env.csr_write(RegRmwLimit, 32'd4);

  // Leave the rings clean for the end-of-test checks
  wait_cycles(3000);
  env.csr_write(RegFailed, 32'hFFFF_FFFF);
  env.csr_write(RegFailed + 4, 32'hFFFF_FFFF);
  env.write(3, 2, 16'h8003, 32'h0000_0400, CodeOk | not_ok);
  env.drain();
  env.budget_check = 1'b0;
endtask

// =============================================================================
// Test selection
// =============================================================================

task automatic run_test_integrity(string name, output bit found);
  found = 1'b1;
  case (name)
    "paired_errors":     test_paired_errors();
    "integrity_write":   test_integrity_write();
    "integrity_rmw":     test_integrity_rmw();
    "integrity_read":    test_integrity_read();
    "integrity_local":   test_integrity_local();
    "integrity_replay":  test_integrity_replay();
    "latency_codes":     test_latency_codes();
    default: found = 1'b0;
  endcase
endtask
