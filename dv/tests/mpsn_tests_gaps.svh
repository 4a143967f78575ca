// =============================================================================
// mpsn_tests_gaps.svh : delineation settings, node counters, sequencer interrupt
// =============================================================================

// =============================================================================
// Shared steps
// =============================================================================

localparam int GapDelay = PktLen + 4;

// Probes and single byte errors need a whole packet in each link's delay
// line. The step in delay at the start acts like a slip, and the receivers
// relock before init_controller sees the rings in SYNC.
task automatic gap_lengthen_links(int r);
  for (int l = 0; l <= ring_nodes[r]; l++) begin
    link_ctl[r][l].base_delay = GapDelay;
  end
endtask

task automatic gap_probes(int r, bit on);
  for (int l = 0; l < ring_nodes[r]; l++) begin
    link_ctl[r][l].probe = on;
  end
  if (on) begin
    env.model.probes_used = 1'b1;
  end
endtask

task automatic gap_clear_probe(int r, int n);
  probe_first_conv[r][n]  = 0;
  probe_last_unconv[r][n] = 0;
endtask

// First clean byte at the input of member n (ring_nodes[r] is the controller
// receiver) after garbage on link 0, which every node forwards
function automatic longint unsigned gap_clean_from(int r, int n);
  longint unsigned at;
  at = link_fault_end[r][0];
  for (int l = 1; l <= n; l++) begin
    at += 2 + longint'(link_ctl[r][l].base_delay);
  end
  return at;
endfunction

task automatic gap_node_reg(int r, int n, logic [15:0] addr, output logic [31:0] value);
  mpsn_txn t;
  env.read_wait(r, n, addr, t);
  value = t.cpl_data;
  if (!t.done || t.code != CplOk) begin
    tb_error($sformatf("node %0d.%0d register %04h: read ended %s", r, n, addr,
                       t.done ? code_name(t.code) : "never"));
  end
endtask

task automatic gap_count_read(int r, int k, output int unsigned value);
  logic [31:0] raw;
  env.csr_read(RegCount + 32 * r + 4 * k, raw);
  value = raw[15:0];
endtask

// =============================================================================
// gap_delin: ALPHA and DELTA other than the defaults, controller and nodes
// =============================================================================

localparam int GapRing = 1;

// Bound of "Delineation" on the return to SYNC after a burst ends
function automatic int gap_sync_bound(int delta);
  return ((delta <= 1) ? delta + 2 : delta + 1) * PktLen;
endfunction

task automatic gap_set_delin(int r, int alpha, int delta);
  logic [31:0] value;
  logic [31:0] back;
  value = {20'h0, 4'(delta), 4'h0, 4'(alpha)};
  for (int n = 0; n < ring_nodes[r]; n++) begin
    env.write(r, n, 16'h8002, value);
  end
  env.drain();
  for (int n = 0; n < ring_nodes[r]; n++) begin
    gap_node_reg(r, n, 16'h8002, back);
    if (back !== value) begin
      tb_error($sformatf("node %0d.%0d DELIN reads %08h, written %08h", r, n, back, value));
    end
  end
  env.csr_write(RegDelin, value);
  env.csr_expect(RegDelin, value);
  tb_note($sformatf("DELIN %08h on the controller and the nodes of ring %0d", value, r));
endtask

// Polls RING_STATUS[r]. sync_at is the first read in SYNC after the last
// read outside it.
task automatic gap_poll_ring(int r, int span, output bit left_sync,
                             output longint unsigned sync_at);
  logic [31:0]     status;
  longint unsigned start;
  start     = cycle;
  left_sync = 1'b0;
  sync_at   = 0;
  while (cycle - start < span) begin
    env.csr_read(RegRingStat + 4 * r, status);
    if (status[1:0] != DelinSync) begin
      left_sync = 1'b1;
      sync_at   = 0;
    end else if (sync_at == 0) begin
      sync_at = cycle;
    end
  end
endtask

// Garbage of len bytes on link 0. With leave set the burst holds more than
// ALPHA headers at the locked phase, otherwise fewer than ALPHA.
task automatic gap_delin_burst(int r, int alpha, int delta, int len, bit leave);
  string           what;
  logic [31:0]     value;
  int unsigned     baseline [MaxNodes];
  int unsigned     bad;
  int unsigned     lost;
  int              bad_lo;
  int              bad_hi;
  int              bound;
  int              counted;
  bit              left_sync;
  longint unsigned start;
  longint unsigned sync_at;
  longint unsigned clean_at;
  longint          early;

  what  = $sformatf("ALPHA %0d DELTA %0d, %0d bytes of garbage", alpha, delta, len);
  bound = gap_sync_bound(delta);
  if (leave) begin
    bad_lo = alpha - 1;
    bad_hi = alpha;
  end else begin
    bad_lo = (len + 5) / PktLen - 1;
    bad_hi = (len + 5 + PktLen - 1) / PktLen;
  end

  // Baselines, and the ring counters cleared by the read
  for (int n = 0; n < ring_nodes[r]; n++) begin
    gap_node_reg(r, n, 16'h8005, value);
    baseline[n] = value[15:0];
  end
  gap_count_read(r, 0, bad);
  gap_count_read(r, 7, lost);
  wait_cycles(4 * PktLen);

  // Probe marks of a node are cleared once any probe that passed it before
  // the garbage arrived has been seen downstream
  for (int n = 0; n < ring_nodes[r]; n++) begin
    gap_clear_probe(r, n);
  end
  start = cycle;
  link_ctl[r][0].garbage_len = len;
  link_ctl[r][0].garbage_cmd++;
  if (leave) begin
    fork
      begin
        for (int n = 0; n < ring_nodes[r]; n++) begin
          while (cycle < start + longint'(n * (2 + GapDelay) + 2 * PktLen + 8)) begin
            @(posedge clk);
          end
          gap_clear_probe(r, n);
        end
      end
    join_none
  end
  gap_poll_ring(r, len + 2500, left_sync, sync_at);
  gap_count_read(r, 0, bad);
  gap_count_read(r, 7, lost);

  // Controller receiver
  clean_at = gap_clean_from(r, ring_nodes[r]);
  early    = longint'(clean_at) + PktLen * (delta - 2) + 5;
  tb_note($sformatf("%s: receiver left SYNC %0d, in SYNC %0d bytes after the garbage (bound %0d, not before %0d), COUNT[%0d][0] %0d (expected %0d to %0d), COUNT[%0d][7] %0d",
                    what, left_sync, longint'(sync_at) - longint'(clean_at), bound,
                    early - longint'(clean_at), r, bad, bad_lo, bad_hi, r, lost));
  if (leave) begin
    if (!left_sync || lost != 1) begin
      tb_error($sformatf("%s: receiver left SYNC %0d with COUNT[%0d][7] %0d, expected one loss of SYNC",
                         what, left_sync, r, lost));
    end
    if (sync_at == 0) begin
      tb_error($sformatf("%s: receiver never back in SYNC", what));
    end else if (sync_at > clean_at + bound + 8) begin
      tb_error($sformatf("%s: receiver back in SYNC %0d bytes after the garbage, bound %0d",
                         what, sync_at - clean_at, bound));
    end else if (longint'(sync_at) < early) begin
      tb_error($sformatf("%s: receiver back in SYNC %0d bytes after the garbage, before DELTA good headers",
                         what, longint'(sync_at) - longint'(clean_at)));
    end
  end else if (left_sync || lost != 0) begin
    tb_error($sformatf("%s: receiver left SYNC %0d with COUNT[%0d][7] %0d, fewer than ALPHA bad headers",
                       what, left_sync, r, lost));
  end
  if (int'(bad) < bad_lo || int'(bad) > bad_hi) begin
    tb_error($sformatf("%s: COUNT[%0d][0] counted %0d bad headers in SYNC, expected %0d to %0d",
                       what, r, bad, bad_lo, bad_hi));
  end

  // Nodes
  for (int n = 0; n < ring_nodes[r]; n++) begin
    clean_at = gap_clean_from(r, n);
    gap_node_reg(r, n, 16'h8005, value);
    counted = int'(value[15:0]) - int'(baseline[n]);
    tb_note($sformatf("%s: node %0d.%0d HEC_ERRORS +%0d (expected %0d to %0d), first probe converted %0d bytes after the garbage, last refused %0d",
                      what, r, n, counted, bad_lo, bad_hi,
                      longint'(probe_first_conv[r][n]) - longint'(clean_at),
                      (probe_last_unconv[r][n] == 0) ? -1
                      : longint'(probe_last_unconv[r][n]) - longint'(clean_at)));
    if (counted < bad_lo || counted > bad_hi) begin
      tb_error($sformatf("%s: node %0d.%0d counted %0d bad headers at the locked phase, expected %0d to %0d",
                         what, r, n, counted, bad_lo, bad_hi));
    end
    if (probe_first_conv[r][n] == 0) begin
      tb_error($sformatf("%s: node %0d.%0d converted no probe after the garbage", what, r, n));
      continue;
    end
    if (leave) begin
      if (probe_last_unconv[r][n] >= clean_at + bound) begin
        tb_error($sformatf("%s: node %0d.%0d refused a probe %0d bytes after the garbage, bound %0d",
                           what, r, n, probe_last_unconv[r][n] - clean_at, bound));
      end
      if (longint'(probe_first_conv[r][n]) < longint'(clean_at) + PktLen * (delta - 1)) begin
        tb_error($sformatf("%s: node %0d.%0d converted a probe %0d bytes after the garbage, before DELTA good headers",
                           what, r, n, longint'(probe_first_conv[r][n]) - longint'(clean_at)));
      end
    end else if (probe_last_unconv[r][n] != 0) begin
      tb_error($sformatf("%s: node %0d.%0d refused a probe %0d bytes after the garbage, fewer than ALPHA bad headers",
                         what, r, n, longint'(probe_last_unconv[r][n]) - longint'(clean_at)));
    end
  end
  wait_rings_sync(40000, 4'(1 << r));
endtask

task automatic test_gap_delin();
  gap_lengthen_links(GapRing);
  init_controller();
  check_node_status(4'hF);
  env.model.clean = 1'b0;

  // ALPHA 3, DELTA 2
  gap_set_delin(GapRing, 3, 2);
  gap_probes(GapRing, 1'b1);
  gap_delin_burst(GapRing, 3, 2, 16, 1'b0);
  gap_delin_burst(GapRing, 3, 2, 80, 1'b1);
  gap_delin_burst(GapRing, 3, 2, 300, 1'b1);
  gap_probes(GapRing, 1'b0);
  random_traffic(4'hF, 200, CodeOk);
  env.drain();

  // ALPHA 12, DELTA 9
  gap_set_delin(GapRing, 12, 9);
  gap_probes(GapRing, 1'b1);
  gap_delin_burst(GapRing, 12, 9, 160, 1'b0);
  gap_delin_burst(GapRing, 12, 9, 240, 1'b1);
  gap_delin_burst(GapRing, 12, 9, 400, 1'b1);
  gap_probes(GapRing, 1'b0);
  random_traffic(4'hF, 200, CodeOk);
  env.drain();
  check_node_status(4'hF);
  env.drain();
endtask

// =============================================================================
// gap_node_counters: HEC_ERRORS, CRC_ERRORS and INSERT_DROPS of the nodes
// =============================================================================

localparam int CountRing = 2;
localparam int CountNode = 1;
localparam int DropNode  = 2;

localparam logic [15:0] RegHecErrors   = 16'h8005;
localparam logic [15:0] RegCrcErrors   = 16'h8006;
localparam logic [15:0] RegInsertDrops = 16'h8007;

task automatic gap_read_counts(int r, output int unsigned counts [MaxNodes][3]);
  logic [31:0] value;
  for (int n = 0; n < ring_nodes[r]; n++) begin
    for (int k = 0; k < 3; k++) begin
      gap_node_reg(r, n, RegHecErrors + 16'(k), value);
      counts[n][k] = value[15:0];
      if (value[31:16] != 16'h0) begin
        tb_error($sformatf("node %0d.%0d register %04h reads %08h, bits 31 to 16 not zero", r, n,
                           RegHecErrors + 16'(k), value));
      end
    end
  end
endtask

function automatic string gap_count_name(int k);
  return (k == 0) ? "HEC_ERRORS" : (k == 1) ? "CRC_ERRORS" : "INSERT_DROPS";
endfunction

function automatic void gap_check_counts(string what, int r, int unsigned baseline [MaxNodes][3],
                                         int unsigned after [MaxNodes][3], int want [MaxNodes][3]);
  for (int n = 0; n < ring_nodes[r]; n++) begin
    for (int k = 0; k < 3; k++) begin
      int seen;
      seen = int'(after[n][k]) - int'(baseline[n][k]);
      if (want[n][k] >= 0 && seen != want[n][k]) begin
        tb_error($sformatf("%s: node %0d.%0d %s +%0d, expected +%0d", what, r, n,
                           gap_count_name(k), seen, want[n][k]));
      end
    end
    tb_note($sformatf("%s: node %0d.%0d HEC_ERRORS +%0d CRC_ERRORS +%0d INSERT_DROPS +%0d", what,
                      r, n, int'(after[n][0]) - int'(baseline[n][0]),
                      int'(after[n][1]) - int'(baseline[n][1]),
                      int'(after[n][2]) - int'(baseline[n][2])));
  end
endfunction

// One header byte error on an idle packet entering node link
task automatic gap_hec_idle(int r, int link);
  pair_req_t       req;
  longint unsigned start;
  req        = pair_any(0, link, link + 1, $urandom_range(0, 5), 8'($urandom_range(1, 255)));
  req.kind   = int'(KindIdle);
  req.follow = 1'b0;
  pair_arm(r, req);
  start = cycle;
  while (pair_state[r] != PairDone && cycle - start < 4000) begin
    @(posedge clk);
  end
  if (pair_state[r] != PairDone) begin
    tb_error($sformatf("no idle packet took the error %s", pair_text(r)));
  end
  pair_state[r] = PairIdle;
  wait_cycles(4 * PktLen);
endtask

// One byte error on the first attempt of a window write to node, placed on
// the link that feeds node link
task automatic gap_corrupt_write(int r, int link, int node, int offset, string what);
  mpsn_txn     t;
  pair_req_t   req;
  logic [15:0] addr;
  logic [31:0] data;
  int          applied;
  addr       = 16'(InstScratch) + 16'h20 + 16'(node);
  data       = unique_data();
  req        = pair_any(node, link, link + 1, offset, 8'($urandom_range(1, 255)));
  req.op     = int'(PktWrite);
  req.retry  = 0;
  req.addr   = int'(addr);
  req.follow = 1'b0;
  pair_arm(r, req);
  t = env.make(OpWrite, r, node, addr, data);
  env.issue(t, 1'b1);
  env.wait_done(t);
  if (pair_state[r] != PairDone) begin
    tb_error($sformatf("%s: the write never took the error %s", what, pair_text(r)));
  end
  pair_state[r] = PairIdle;
  applied = applied_count(r, node, data);
  if (!t.done || t.code != CplOk || applied != 1) begin
    tb_error($sformatf("%s: write ended %s and was applied %0d times, expected OK once", what,
                       t.done ? code_name(t.code) : "never", applied));
  end
endtask

// Write whose FINAL cannot be inserted: garbage on the link into the node
// starts when the instrument access is raised and outlasts INSERT_LIMIT. The
// node has ALPHA 15 and keeps SYNC through the burst.
task automatic gap_drop_write(int r, int node, int len, output int replays, output int inserted);
  mpsn_txn         t;
  logic [15:0]     addr;
  logic [31:0]     data;
  longint unsigned start;
  int              applied;
  addr = 16'(InstScratch) + 16'h30;
  data = unique_data();
  inst_ack_delay[r][node] = 10;
  t = env.make(OpWrite, r, node, addr, data);
  env.issue(t, 1'b1);
  start = cycle;
  while (g_ring[CountRing].g_node[DropNode].inst_req !== 1'b1 && cycle - start < 4000) begin
    @(posedge clk);
  end
  if (g_ring[CountRing].g_node[DropNode].inst_req !== 1'b1) begin
    tb_error("insertion drop: the instrument access was never raised");
  end
  link_ctl[r][node].garbage_len = len;
  link_ctl[r][node].garbage_cmd++;
  env.wait_done(t);
  inst_ack_delay[r][node] = -1;

  applied = applied_count(r, node, data);
  if (!t.done || t.code != CplOk || applied != 1) begin
    tb_error($sformatf("insertion drop: write ended %s and was applied %0d times, expected OK once",
                       t.done ? code_name(t.code) : "never", applied));
  end

  // FINALs of the write at the controller, inserted or replayed
  replays  = 0;
  inserted = 0;
  for (int i = 0; i < rx_fin[r][node].size(); i++) begin
    mon_pkt_t rsp;
    rsp = rx_fin[r][node][i];
    if (rsp.at >= start && rsp.hdr.host == HostApb && rsp.hdr.op == PktWrite
        && rsp.hdr.addr == addr) begin
      if (rsp.plain[57]) begin
        replays++;
      end else begin
        inserted++;
      end
    end
  end
  wait_rings_sync(40000, 4'(1 << r));
endtask

task automatic test_gap_node_counters();
  localparam int HecIdle  = 5;
  localparam int HecReq   = 2;
  localparam int CrcOwn   = 4;
  localparam int CrcNext  = 2;
  localparam int Drops    = 3;
  localparam int DropLen  = 200;
  int unsigned baseline [MaxNodes][3];
  int unsigned after  [MaxNodes][3];
  int unsigned again  [MaxNodes][3];
  int          want   [MaxNodes][3];
  int unsigned bad;
  int          replays;
  int          inserted;
  int          hec_lo;
  int          hec_hi;
  int          seen;
  gap_lengthen_links(CountRing);
  init_controller();
  env.model.clean = 1'b0;

  // Pairs of host 0 synchronized, then baselines
  for (int n = 0; n < ring_nodes[CountRing]; n++) begin
    env.write(CountRing, n, 16'(InstScratch) + 16'h20 + 16'(n), unique_data());
  end
  env.drain();
  gap_read_counts(CountRing, baseline);
  gap_count_read(CountRing, 0, bad);

  // Header errors on idles and on requests, CRC-16 errors on requests
  for (int i = 0; i < HecIdle; i++) begin
    gap_hec_idle(CountRing, CountNode);
  end
  for (int i = 0; i < HecReq; i++) begin
    gap_corrupt_write(CountRing, CountNode, CountNode, $urandom_range(1, 5),
                      "header error in a request");
  end
  for (int i = 0; i < CrcOwn; i++) begin
    gap_corrupt_write(CountRing, CountNode, CountNode, $urandom_range(6, 15),
                      "CRC-16 error in a request to the node");
  end
  for (int i = 0; i < CrcNext; i++) begin
    gap_corrupt_write(CountRing, CountNode, CountNode + 1, $urandom_range(6, 15),
                      "CRC-16 error in a request to the next node");
  end
  gap_count_read(CountRing, 0, bad);
  gap_read_counts(CountRing, after);

  // Every node from the error on sees each bad header, and only the target
  // of a request counts its CRC-16 error
  for (int n = 0; n < ring_nodes[CountRing]; n++) begin
    want[n][0] = (n >= CountNode) ? HecIdle + HecReq : 0;
    want[n][1] = (n == CountNode) ? CrcOwn : (n == CountNode + 1) ? CrcNext : 0;
    want[n][2] = 0;
  end
  gap_check_counts("header and CRC-16 errors", CountRing, baseline, after, want);
  tb_note($sformatf("header and CRC-16 errors: COUNT[%0d][0] %0d, expected %0d", CountRing, bad,
                    HecIdle + HecReq));
  if (bad != HecIdle + HecReq) begin
    tb_error($sformatf("COUNT[%0d][0] counted %0d bad headers in SYNC, expected %0d", CountRing,
                       bad, HecIdle + HecReq));
  end

  // Read again: not cleared by a read, and writes ignored with BAD_REG
  gap_read_counts(CountRing, again);
  for (int n = 0; n < ring_nodes[CountRing]; n++) begin
    for (int k = 0; k < 3; k++) begin
      want[n][k] = 0;
    end
  end
  gap_check_counts("second read", CountRing, after, again, want);
  for (int k = 0; k < 3; k++) begin
    env.write(CountRing, CountNode, RegHecErrors + 16'(k), 32'h0, 1 << CplBadReg);
  end
  env.drain();
  gap_read_counts(CountRing, again);
  gap_check_counts("after writes to the counters", CountRing, after, again, want);

  // Insertion drops
  env.write(CountRing, DropNode, 16'h8002, 32'h0000_060F);
  env.write(CountRing, DropNode, 16'h8004, 32'h0000_0010);
  env.drain();
  gap_read_counts(CountRing, baseline);
  for (int i = 0; i < Drops; i++) begin
    gap_drop_write(CountRing, DropNode, DropLen, replays, inserted);
    tb_note($sformatf("insertion drop %0d: %0d replayed and %0d inserted FINALs of the write", i,
                      replays, inserted));
    if (replays == 0 || inserted != 0) begin
      tb_error($sformatf("insertion drop %0d: %0d replayed and %0d inserted FINALs, expected the retry answered from the record and no inserted FINAL",
                         i, replays, inserted));
    end
  end
  gap_read_counts(CountRing, after);
  for (int n = 0; n < ring_nodes[CountRing]; n++) begin
    want[n][0] = -1;
    want[n][1] = 0;
    want[n][2] = (n == DropNode) ? Drops : 0;
  end
  for (int n = 0; n < DropNode; n++) begin
    want[n][0] = 0;
  end
  gap_check_counts("insertion drops", CountRing, baseline, after, want);

  // The node keeps SYNC, so it counts every bad header of each burst
  hec_lo = Drops * ((DropLen + 5) / PktLen - 1);
  hec_hi = Drops * ((DropLen + 5 + PktLen - 1) / PktLen);
  seen   = int'(after[DropNode][0]) - int'(baseline[DropNode][0]);
  if (seen < hec_lo || seen > hec_hi) begin
    tb_error($sformatf("insertion drops: node %0d.%0d HEC_ERRORS +%0d over %0d bursts, expected %0d to %0d",
                       CountRing, DropNode, seen, Drops, hec_lo, hec_hi));
  end

  env.write(CountRing, DropNode, 16'h8002, 32'h0000_0607);
  env.write(CountRing, DropNode, 16'h8004, 32'h0000_0400);
  env.drain();
  random_traffic(4'hF, 200, CodeOk);
  env.drain();
endtask

// =============================================================================
// gap_seq_irq: sequencer done cause, mask, irq_o and clearing
// =============================================================================

localparam int          SeqRing    = 0;
localparam int          SeqNode    = 1;
localparam logic [31:0] SeqDoneIrq = 32'h400;

typedef struct {
  longint unsigned at;
  logic [11:0]     addr;
  bit              write;
  logic [31:0]     data;
} gap_apb_t;

bit              gap_watching = 1'b0;
longint unsigned gap_irq_at    [$];
bit              gap_irq_level [$];
gap_apb_t        gap_apb_log   [$];

// Sampled at the falling edge. A transfer seen with pready completes at the
// next rising edge, and cycle names the rising edge just passed.
task automatic gap_watch();
  bit last;
  last = irq;
  while (gap_watching) begin
    @(negedge clk);
    if (irq !== last) begin
      gap_irq_at.push_back(cycle);
      gap_irq_level.push_back(irq);
      last = irq;
    end
    if (apb_if.psel && apb_if.penable && apb_if.pready) begin
      gap_apb_t access;
      access.at    = cycle + 1;
      access.addr  = apb_if.paddr[11:0];
      access.write = apb_if.pwrite;
      access.data  = apb_if.pwrite ? apb_if.pwdata : apb_if.prdata;
      gap_apb_log.push_back(access);
    end
  end
endtask

function automatic longint unsigned gap_last_write(int offset);
  for (int i = gap_apb_log.size() - 1; i >= 0; i--) begin
    if (gap_apb_log[i].write && gap_apb_log[i].addr == 12'(offset)) begin
      return gap_apb_log[i].at;
    end
  end
  return 0;
endfunction

// Edge of the first change of irq_o at or after an edge, 0 for none
function automatic longint unsigned gap_irq_change(longint unsigned from, output bit level);
  level = 1'b0;
  for (int i = 0; i < gap_irq_at.size(); i++) begin
    if (gap_irq_at[i] >= from) begin
      level = gap_irq_level[i];
      return gap_irq_at[i];
    end
  end
  return 0;
endfunction

// A register write that changes the enabled cause moves irq_o one cycle
// after the write completes
task automatic gap_write_irq(string what, int offset, logic [31:0] data, bit want);
  longint unsigned written;
  longint unsigned changed;
  bit              level;
  env.csr_write(offset, data);
  wait_cycles(6);
  written = gap_last_write(offset);
  changed = gap_irq_change(written, level);
  tb_note($sformatf("%s: write of %08h to %03h completed at %0d, irq_o to %0d at %0d", what, data,
                    offset, written, level, changed));
  if (changed == 0 || level != want) begin
    tb_error($sformatf("%s: irq_o did not go to %0d after the write", what, want));
  end else if (changed != written + 1) begin
    tb_error($sformatf("%s: irq_o changed %0d cycles after the write completed, expected 1", what,
                       longint'(changed) - longint'(written)));
  end
  if (irq !== want) begin
    tb_error($sformatf("%s: irq_o %b, expected %0d", what, irq, want));
  end
endtask

task automatic gap_expect_irq(string what, bit want, bit cause);
  logic [31:0] status;
  env.csr_read(RegIrqStatus, status);
  if (status[10] !== cause || irq !== want) begin
    tb_error($sformatf("%s: IRQ_STATUS %08h and irq_o %b, expected cause %0d and irq_o %0d", what,
                       status, irq, cause, want));
  end
endtask

function automatic int gap_irq_changes_since(longint unsigned from);
  int count;
  count = 0;
  foreach (gap_irq_at[i]) begin
    if (gap_irq_at[i] >= from) begin
      count++;
    end
  end
  return count;
endfunction

// Alternating writes and reads of one node, slow enough to watch the list run
function automatic void gap_seq_list(int count, ref seq_entry_t list [$]);
  list.delete();
  for (int i = 0; i < count; i++) begin
    logic [15:0] addr;
    addr = 16'(InstScratch) + 16'h90 + 16'(i / 2);
    if (i % 2 == 0) begin
      list.push_back(seq_entry(OpWrite, SeqRing, SeqNode, addr, unique_data()));
    end else begin
      list.push_back(seq_entry(OpRead, SeqRing, SeqNode, addr));
    end
  end
endfunction

task automatic gap_seq_start(seq_entry_t list [$]);
  seq_load(0, list);
  env.csr_write(RegSeqRange, {7'h0, 9'(list.size() - 1), 7'h0, 9'h0});
  env.csr_write(RegSeqCtrl, 32'h1);
endtask

// Pops the completion queue until the list is done and the queue is empty
task automatic gap_seq_collect(string what, seq_entry_t list [$], output int count);
  longint unsigned start;
  logic [31:0]     status;
  logic [31:0]     level;
  count = 0;
  start = cycle;
  forever begin
    bit          got;
    int          index;
    int          code;
    int          ring;
    bit          has_data;
    logic [31:0] data;
    env.seq_pop(got, index, code, ring, has_data, data);
    if (got) begin
      mpsn_txn    t;
      seq_entry_t e;
      string      msg;
      count++;
      if (index >= list.size()) begin
        tb_error($sformatf("%s: completion of entry %0d, outside the list", what, index));
        continue;
      end
      e          = list[index];
      t          = env.make(e.op, e.ring, e.node, e.addr, e.data, e.mask);
      t.host     = HostSeqId;
      t.ticket   = index;
      t.done     = 1'b1;
      t.code     = code;
      t.has_data = has_data;
      t.cpl_data = data;
      t.cpl_at   = cycle;
      msg = env.model.check(t);
      if (msg != "" || ring != e.ring) begin
        tb_error($sformatf("%s: entry %0d %s code %s ring %0d: %s", what, index, t.describe(),
                           code_name(code), ring, msg));
      end
      continue;
    end
    env.csr_read(RegSeqStatus, status);
    env.csr_read(RegSeqCqLevel, level);
    if (status[3] && level[9:0] == 0 && level[24:16] == 0) begin
      break;
    end
    if (cycle - start > 100000) begin
      tb_error($sformatf("%s: list not done, SEQ_STATUS %08h", what, status));
      break;
    end
  end
endtask

// Waits for the list to run, checks the cause stays as given meanwhile
task automatic gap_seq_running(string what, bit cause);
  logic [31:0]     status;
  longint unsigned start;
  start = cycle;
  do begin
    env.csr_read(RegSeqStatus, status);
  end while (!status[0] && !status[3] && cycle - start < 2000);
  if (!status[0]) begin
    tb_error($sformatf("%s: list not seen running, SEQ_STATUS %08h", what, status));
  end
  gap_expect_irq({what, ", list running"}, cause, cause);
endtask

task automatic gap_seq_begin();
  init_controller();
  gap_watching = 1'b1;
  fork
    gap_watch();
  join_none
  env.csr_write(RegIrqMask, 32'h0);
  env.csr_write(RegIrqStatus, 32'h7FF);
  gap_expect_irq("start", 1'b0, 1'b0);
  inst_ack_delay[SeqRing][SeqNode] = 60;
endtask

task automatic gap_seq_end();
  inst_ack_delay[SeqRing][SeqNode] = -1;
  gap_watching = 1'b0;
  env.csr_write(RegIrqMask, 32'h0);
  random_traffic(4'hF, 100, CodeOk);
  env.drain();
endtask

task automatic test_gap_seq_irq();
  seq_entry_t      list [$];
  logic [31:0]     status;
  longint unsigned start;
  longint unsigned rise;
  longint unsigned last_clear;
  longint unsigned first_set;
  bit              level;
  int              count;
  gap_seq_begin();

  // Masked: the cause is set when the list ends and irq_o stays low
  gap_seq_list(6, list);
  start = cycle;
  gap_seq_start(list);
  gap_seq_running("masked", 1'b0);
  gap_seq_collect("masked", list, count);
  if (count != list.size()) begin
    tb_error($sformatf("masked: %0d of %0d entries completed", count, list.size()));
  end
  env.csr_expect(RegSeqStatus, 32'h8, 32'h1F);
  gap_expect_irq("masked list done", 1'b0, 1'b1);
  if (gap_irq_changes_since(start) != 0) begin
    tb_error($sformatf("masked: irq_o changed %0d times with the cause masked",
                       gap_irq_changes_since(start)));
  end

  // Enabling, clearing by writing one, and writes that leave the cause
  gap_write_irq("mask set with the cause set", RegIrqMask, SeqDoneIrq, 1'b1);
  env.csr_write(RegIrqStatus, 32'h0);
  gap_expect_irq("zero written to IRQ_STATUS", 1'b1, 1'b1);
  env.csr_write(RegIrqStatus, 32'h3FF);
  gap_expect_irq("other causes cleared", 1'b1, 1'b1);
  gap_write_irq("mask cleared", RegIrqMask, 32'h0, 1'b0);
  gap_write_irq("mask set again", RegIrqMask, SeqDoneIrq, 1'b1);
  gap_write_irq("cause cleared", RegIrqStatus, SeqDoneIrq, 1'b0);
  gap_expect_irq("cause cleared", 1'b0, 1'b0);

  // Enabled: irq_o rises with the cause as the list ends, seen between the
  // last read of IRQ_STATUS without the cause and the first with it
  gap_seq_list(6, list);
  start = cycle;
  gap_seq_start(list);
  gap_seq_running("enabled", 1'b0);
  do begin
    env.csr_read(RegIrqStatus, status);
  end while (!status[10] && cycle - start < 100000);
  last_clear = 0;
  first_set  = 0;
  foreach (gap_apb_log[i]) begin
    if (!gap_apb_log[i].write && gap_apb_log[i].addr == 12'(RegIrqStatus)
        && gap_apb_log[i].at >= start) begin
      if (!gap_apb_log[i].data[10]) begin
        last_clear = gap_apb_log[i].at;
      end else if (first_set == 0) begin
        first_set = gap_apb_log[i].at;
      end
    end
  end
  rise = gap_irq_change(start, level);
  tb_note($sformatf("enabled: IRQ_STATUS[10] last read clear at %0d, first read set at %0d, irq_o rose at %0d",
                    last_clear, first_set, rise));
  if (rise == 0 || !level || first_set == 0) begin
    tb_error("enabled: irq_o did not rise with the sequencer done cause");
  end else if (rise + 1 < last_clear || rise > first_set + 1) begin
    tb_error($sformatf("enabled: irq_o rose at %0d, outside the reads that bound the cause (%0d to %0d)",
                       rise, last_clear, first_set));
  end
  gap_seq_collect("enabled", list, count);
  if (count != list.size()) begin
    tb_error($sformatf("enabled: %0d of %0d entries completed", count, list.size()));
  end
  env.csr_expect(RegSeqStatus, 32'h8, 32'h1F);
  gap_expect_irq("enabled list done", 1'b1, 1'b1);
  gap_write_irq("cause cleared after the list", RegIrqStatus, SeqDoneIrq, 1'b0);
  gap_seq_end();
endtask

// =============================================================================
// gap_seq_abort: start leaves the done cause, an abort ends the list with it
// =============================================================================

task automatic test_gap_seq_abort();
  seq_entry_t      list [$];
  logic [31:0]     status;
  longint unsigned start;
  longint unsigned rise;
  bit              level;
  int              count;
  gap_seq_begin();

  // A first list leaves the cause set and enabled
  gap_seq_list(2, list);
  gap_seq_start(list);
  gap_seq_collect("first list", list, count);
  gap_write_irq("mask set with the cause set", RegIrqMask, SeqDoneIrq, 1'b1);

  gap_seq_list(12, list);
  gap_seq_start(list);
  gap_seq_running("abort", 1'b1);
  gap_write_irq("cause cleared while running", RegIrqStatus, SeqDoneIrq, 1'b0);
  wait_cycles(600);
  env.csr_read(RegSeqStatus, status);
  if (!status[0]) begin
    tb_error($sformatf("abort: list no longer running before the abort, SEQ_STATUS %08h", status));
  end
  start = cycle;
  env.csr_write(RegSeqCtrl, 32'h4);
  gap_seq_collect("abort", list, count);
  env.csr_expect(RegSeqStatus, 32'h18, 32'h1F);
  gap_expect_irq("aborted list done", 1'b1, 1'b1);
  rise = gap_irq_change(start, level);
  if (rise == 0 || !level) begin
    tb_error("abort: irq_o did not rise when the aborted list ended");
  end
  tb_note($sformatf("abort: %0d of %0d entries completed", count, list.size()));
  gap_write_irq("cause cleared after the abort", RegIrqStatus, SeqDoneIrq, 1'b0);
  gap_seq_end();
endtask

// =============================================================================
// Test selection
// =============================================================================

task automatic run_test_gaps(string name, output bit found);
  found = 1'b1;
  case (name)
    "gap_delin":         test_gap_delin();
    "gap_node_counters": test_gap_node_counters();
    "gap_seq_irq":       test_gap_seq_irq();
    "gap_seq_abort":     test_gap_seq_abort();
    default: found = 1'b0;
  endcase
endtask
