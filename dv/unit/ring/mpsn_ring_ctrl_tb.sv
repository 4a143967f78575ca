// =============================================================================
// mpsn_ring_ctrl_tb.sv : ring controller unit test with a node model
// =============================================================================

`timescale 1ns / 1ps

module mpsn_ring_ctrl_tb #(
    parameter bit BcastEnable = 1'b1
);

  import mpsn_pkg::*;
  import mpsn_fault_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int AttemptTime = 1000;
  localparam int QuarantineTime = 1500;
  localparam int RetryLimit = 3;
  localparam int AnyCode = -1;
  // the node may still hold an abandoned poll read of the host
  localparam int OkOrBusy = -2;
  // a phase cut short may end before or after its first transmission
  localparam int NotSentOrTimeout = -3;
  localparam int TickDiv = 64;

  string                       test_name;
  int unsigned                 num_nodes;
  int unsigned                 quota;
  int unsigned                 watchdog;
  int unsigned                 absent_pct;
  int unsigned                 ready_pct;
  int unsigned                 fail_limit;
  bit                          allow_errors;

  // ===========================================================================
  // Device under test and ring
  // ===========================================================================

  logic                        clk = 1'b0;
  logic                        rst_n = 1'b0;
  logic                        ring_rst_n = 1'b0;
  ring_cfg_t                   cfg;
  logic                        tick = 1'b0;
  logic                        resync = 1'b0;
  logic         [NumNodes-1:0] failed_clear = '0;
  logic         [NumNodes-1:0] isr_clear = '0;
  logic         [NumHosts-1:0] host_reset = '0;
  logic         [NumHosts-1:0] req_valid = '0;
  host_req_t    [NumHosts-1:0] req = '0;
  logic         [NumHosts-1:0] req_ready;
  logic                        cpl_valid;
  host_cpl_t                   cpl;
  logic                        cpl_ready = 1'b0;
  ring_status_t                status;
  ring_events_t                events;
  ring_fault_t                 ring_fault;
  byte_t                       tx_data;
  byte_t                       rx_data;

  always #1.111 clk = ~clk;

  int unsigned tick_count = 0;

  always @(posedge clk) begin
    tick_count <= (tick_count == TickDiv - 1) ? 0 : tick_count + 1;
    tick <= tick_count == TickDiv - 1;
  end

  mpsn_ring_ctrl #(
      .BcastEnable(BcastEnable)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cfg_i         (cfg),
      .tick_i        (tick),
      .resync_i      (resync),
      .failed_clear_i(failed_clear | isr_clear),
      .host_reset_i  (host_reset),
      .req_valid_i   (req_valid),
      .req_i         (req),
      .req_ready_o   (req_ready),
      .cpl_valid_o   (cpl_valid),
      .cpl_o         (cpl),
      .cpl_ready_i   (cpl_ready),
      .status_o      (status),
      .events_o      (events),
      .fault_o       (ring_fault),
      .tx_data_o     (tx_data),
      .rx_data_i     (rx_data)
  );

  mpsn_ring_model u_ring (
      .clk_i    (clk),
      .rst_ni   (ring_rst_n),
      .tx_data_i(tx_data),
      .rx_data_o(rx_data)
  );

  // ===========================================================================
  // Fault records
  // ===========================================================================

  // The ring feeds slot 0 of an error log that is drained every cycle, so no
  // record may be lost. Each record expected follows from a completion code
  // or a status change.
  ring_fault_t [ NumRings-1:0] log_fault;
  word_t                       fault_head;
  logic        [OverflowW-1:0] fault_overflow;
  logic                        fault_written;
  logic                        fault_lost;
  bit                          check_faults = 1'b0;
  int                          faults_expected                 [int];
  int                          faults_seen                     [int];
  logic        [ NumNodes-1:0] failed_prev_q = '0;
  logic                        down_prev_q = 1'b0;
  int                          overflow_base = 0;
  int                          fault_meetings = 0;

  always_comb begin
    log_fault    = '0;
    log_fault[0] = ring_fault;
  end

  mpsn_error_log u_error_log (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .fault_i        (log_fault),
      .pop_i          (fault_head[31]),
      .head_o         (fault_head),
      .overflow_read_i(1'b0),
      .overflow_o     (fault_overflow),
      .written_o      (fault_written),
      .lost_o         (fault_lost)
  );

  function automatic int fault_key(int cause, int node);
    return cause * 256 + node;
  endfunction

  function automatic string fault_text(int key);
    fault_cause_e cause;
    cause = fault_cause_e'(key / 256);
    return $sformatf("%s node %0d", cause.name(), key % 256);
  endfunction

  function automatic void expect_fault(int cause, int node);
    if (check_faults) begin
      faults_expected[fault_key(cause, node)]++;
    end
  endfunction

  function automatic void expect_fault_of(host_req_t r, host_cpl_t c);
    if (!r.addr[15] && r.op inside {OpRead, OpWrite, OpRmw}) begin
      case (c.code)
        CplTimeout: expect_fault(FaultTimeout, int'(r.node));
        CplNotSent: expect_fault(FaultNotSent, int'(r.node));
        CplNoRecord: expect_fault(FaultNoRecord, int'(r.node));
        CplBridgeTmo, CplInstReset: expect_fault(FaultBridge, int'(r.node));
        default: ;
      endcase
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      for (int n = 0; n < NumNodes; n++) begin
        if (status.failed[n] && !failed_prev_q[n]) begin
          expect_fault(FaultNodeFailed, n);
        end
      end
      if (status.down && !down_prev_q) begin
        expect_fault(FaultRingDown, 0);
      end
      if (events.sync_lost) begin
        expect_fault(FaultSyncLost, 0);
      end
      if ($countones(ring_fault.valid) > 1) begin
        fault_meetings++;
      end
      if (fault_head[31] && check_faults) begin
        faults_seen[fault_key(int'(fault_head[3:0]), int'(fault_head[21:16]))]++;
      end
      failed_prev_q <= status.failed;
      down_prev_q   <= status.down;
    end else begin
      failed_prev_q <= '0;
      down_prev_q   <= 1'b0;
    end
  end

  // Compares and clears the records of one trial
  function automatic void check_fault_records(string trial);
    int keys[int];
    int lost_now;
    lost_now = int'(fault_overflow) - overflow_base;
    overflow_base = int'(fault_overflow);
    foreach (faults_expected[k]) keys[k] = 1;
    foreach (faults_seen[k]) keys[k] = 1;
    foreach (keys[k]) begin
      int wanted;
      int got;
      wanted = faults_expected.exists(k) ? faults_expected[k] : 0;
      got    = faults_seen.exists(k) ? faults_seen[k] : 0;
      if (wanted != got) begin
        fail($sformatf(
             "%s: %0d records %s expected, %0d seen, %0d lost",
             trial,
             wanted,
             fault_text(k),
             got,
             lost_now
             ));
      end
    end
    if (lost_now != 0) begin
      fail($sformatf("%s: %0d records lost with the log drained every cycle", trial, lost_now));
    end
    faults_expected.delete();
    faults_seen.delete();
  endfunction

  // ===========================================================================
  // Expected register values
  // ===========================================================================

  // Each key holds every value the register may hold, so an outcome left open
  // by TIMEOUT widens the set until a read settles it.
  int unsigned retransmits = 0;
  int unsigned stales = 0;
  int unsigned duplicates = 0;
  int unsigned phase_timeouts = 0;
  int unsigned cycles = 0;
  int unsigned deadline_cycles    [ $];
  int unsigned latency_max = 0;
  int unsigned latency_count = 0;
  bit          presented_q = 1'b0;

  word_t       possible           [int] [$];
  int          shared_keys        [int];
  int          errors = 0;
  int          code_count         [16];

  function automatic int key_of(node_t node, reg_addr_t addr);
    return int'(node) * 65536 + int'(addr);
  endfunction

  function automatic bit holds(word_t values[$], word_t value);
    foreach (values[i]) begin
      if (values[i] == value) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void fail(string text);
    errors++;
    $error("%s", text);
  endfunction

  function automatic void touch(node_t node, reg_addr_t addr);
    int key;
    key = key_of(node, addr);
    if (!possible.exists(key)) begin
      possible[key] = {u_ring.reg_init(int'(node), addr)};
    end
  endfunction

  function automatic void widen(int key, word_t value);
    if (!holds(possible[key], value)) begin
      possible[key].push_back(value);
    end
  endfunction

  function automatic void check_unicast(host_req_t r, host_cpl_t c);
    int    key;
    word_t merges[$];
    word_t values[$];
    bit    open;
    key = key_of(r.node, r.addr);
    touch(r.node, r.addr);
    open = c.code inside {CplTimeout, CplNoRecord};
    if (shared_keys.exists(key)) begin
      return;
    end
    case (r.op)
      OpRead: begin
        if (c.code == CplOk) begin
          if (!c.has_data || !holds(possible[key], c.data)) begin
            fail($sformatf(
                 "read node %0d addr %h returned %h, expected one of %p",
                 r.node,
                 r.addr,
                 c.data,
                 possible[key]
                 ));
          end
          possible[key] = {c.data};
        end
      end
      OpWrite: begin
        if (c.has_data) begin
          fail("write completion carries data");
        end
        if (c.code == CplOk) begin
          possible[key] = {r.data};
        end else if (open) begin
          widen(key, r.data);
        end
      end
      default: begin
        values = possible[key];
        foreach (values[i]) begin
          merges.push_back((values[i] & ~r.mask) | (r.data & r.mask));
        end
        if (c.code == CplOk) begin
          if (!c.has_data || !holds(merges, c.data)) begin
            fail($sformatf(
                 "rmw node %0d addr %h wrote %h, expected one of %p", r.node, r.addr, c.data, merges
                 ));
          end
          possible[key] = {c.data};
        end else if (open) begin
          foreach (merges[i]) begin
            widen(key, merges[i]);
          end
        end
      end
    endcase
  endfunction

  // ===========================================================================
  // Hosts
  // ===========================================================================

  host_req_t   queued          [NumHosts]                  [$];
  host_req_t   outstanding     [NumHosts]                  [int];
  int          expected        [NumHosts]                  [int];
  int          expected_data   [NumHosts]                  [int];
  ticket_t     next_ticket     [NumHosts] = '{default: '0};
  int unsigned accepted = 0;
  int unsigned lost = 0;
  int unsigned accept_cycle    [NumHosts]                  [int];
  int unsigned done_cycle      [NumHosts]                  [int];
  word_t       done_data       [NumHosts]                  [int];
  bit          done_has_data   [NumHosts]                  [int];
  int unsigned completed = 0;
  int unsigned write_count = 0;

  function automatic void submit(host_req_t r, int code = AnyCode, int data = -1);
    int h;
    h = int'(r.host);
    r.ticket = next_ticket[h];
    r.ring = '0;
    next_ticket[h] = next_ticket[h] + 1'b1;
    expected[h][int'(r.ticket)] = code;
    expected_data[h][int'(r.ticket)] = data;
    queued[h].push_back(r);
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      for (int h = 0; h < NumHosts; h++) begin
        if (req_valid[h] && req_ready[h]) begin
          outstanding[h][int'(req[h].ticket)]  = req[h];
          accept_cycle[h][int'(req[h].ticket)] = cycles;
          accepted++;
          req_valid[h] <= 1'b0;
        end
        if (!req_valid[h] || req_ready[h]) begin
          if (queued[h].size() > 0 && $urandom_range(99) < 60) begin
            req[h] <= queued[h].pop_front();
            req_valid[h] <= 1'b1;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Completions
  // ===========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      if (cpl_valid && cpl_ready) begin
        int        h;
        int        t;
        host_req_t r;
        h = int'(cpl.host);
        t = int'(cpl.ticket);
        completed++;
        code_count[cpl.code]++;
        if (h >= NumHosts || !outstanding[h].exists(t)) begin
          fail($sformatf("completion for host %0d ticket %0d that is not outstanding", h, t));
        end else begin
          r = outstanding[h][t];
          outstanding[h].delete(t);
          done_cycle[h][t] = cycles;
          done_data[h][t] = cpl.data;
          done_has_data[h][t] = cpl.has_data;
          if (expected[h][t] == OkOrBusy) begin
            if (!(cpl.code inside {CplOk, CplBusy})) begin
              fail($sformatf(
                   "host %0d ticket %0d ended %s, expected OK or BUSY", h, t, cpl.code.name()));
            end
          end else if (expected[h][t] == NotSentOrTimeout) begin
            if (!(cpl.code inside {CplNotSent, CplTimeout})) begin
              fail($sformatf(
                   "host %0d ticket %0d ended %s, expected NOT_SENT or TIMEOUT",
                   h,
                   t,
                   cpl.code.name()
                   ));
            end
          end else if (expected[h][t] != AnyCode) begin
            if (int'(cpl.code) != expected[h][t]) begin
              fail($sformatf(
                   "host %0d ticket %0d op %s ended %s, expected %s",
                   h,
                   t,
                   r.op.name(),
                   cpl.code.name(),
                   cpl_code_e'(expected[h][t])
                   ));
            end
            if (expected_data[h][t] >= 0 && cpl.data != word_t'(expected_data[h][t])) begin
              fail($sformatf(
                   "host %0d ticket %0d data %h, expected %h", h, t, cpl.data, expected_data[h][t]
                   ));
            end
          end else begin
            check_code(r, cpl);
          end
          if (r.op inside {OpRead, OpWrite, OpRmw} && !r.addr[15]) begin
            check_unicast(r, cpl);
          end
          expect_fault_of(r, cpl);
          expected[h].delete(t);
          expected_data[h].delete(t);
        end
      end
      cpl_ready <= $urandom_range(99) < ready_pct;
    end
  end

  function automatic void check_code(host_req_t r, host_cpl_t c);
    bit absent;
    absent = int'(r.node) >= int'(num_nodes);
    if (absent) begin
      if (!(c.code inside {CplTimeout, CplNodeFailed})) begin
        fail($sformatf("request to absent node %0d ended %s", r.node, c.code.name()));
      end
    end else if (allow_errors) begin
      if (!(c.code inside {CplOk, CplTimeout, CplBusy})) begin
        fail($sformatf("request to node %0d ended %s", r.node, c.code.name()));
      end
    end else if (c.code != CplOk && !(r.op == OpRmw && c.code == CplConflict && shared_keys.exists(
            key_of(r.node, r.addr)
        ))) begin
      fail($sformatf("request %s to node %0d ended %s", r.op.name(), r.node, c.code.name()));
    end
  endfunction

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  function automatic host_req_t random_req(int h);
    host_req_t r;
    int        pick;
    r = '0;
    r.host = host_t'(h);
    pick = $urandom_range(99);
    r.op = (pick < 35) ? OpRead : (pick < 75) ? OpWrite : OpRmw;
    r.node = node_t'($urandom_range(num_nodes - 1));
    if ($urandom_range(99) < absent_pct) begin
      r.node = node_t'(num_nodes + $urandom_range(2));
    end
    r.addr = reg_addr_t'(16 * h + $urandom_range(7));
    if (r.op == OpWrite) begin
      write_count++;
      r.data = {2'(h), 30'(write_count)};
    end else begin
      r.data = $urandom();
      r.mask = $urandom();
    end
    return r;
  endfunction

  // Tickets are eight bits wide, so the hosts keep well under 256 requests open
  task automatic run_random();
    for (int i = 0; i < int'(quota); i++) begin
      while (queued[0].size() + outstanding[0].size() > 64 ||
             queued[1].size() + outstanding[1].size() > 64 ||
             queued[2].size() + outstanding[2].size() > 64) begin
        @(posedge clk);
      end
      for (int h = 0; h < NumHosts; h++) begin
        submit(random_req(h));
      end
    end
  endtask

  function automatic bit busy_hosts();
    return completed + lost < accepted || queued[0].size() + queued[1].size() +
        queued[2].size() > 0 || req_valid != '0;
  endfunction

  task automatic wait_idle();
    while (busy_hosts()) begin
      @(posedge clk);
    end
  endtask

  // A request still open after the limit counts as hung, and the test stops
  task automatic wait_idle_within(int unsigned limit, string what);
    int unsigned start;
    start = cycles;
    while (busy_hosts()) begin
      if (cycles - start > limit) begin
        fail($sformatf("%s: requests still open %0d cycles later", what, limit));
        $display("TEST FAILED");
        $fatal(1, "%0d errors", errors);
      end
      @(posedge clk);
    end
  endtask

  task automatic directed(host_t host, host_op_e op, node_t node, reg_addr_t addr, word_t data,
                          cpl_code_e code, int expect_data = -1, int expect_code = -100);
    host_req_t r;
    r = '0;
    r.host = host;
    r.op = op;
    r.node = node;
    r.addr = addr;
    r.data = data;
    r.mask = '1;
    submit(r, (expect_code == -100) ? int'(code) : expect_code, expect_data);
    repeat (2) @(posedge clk);
    wait_idle();
  endtask

  // Two hosts merge disjoint halves of one register
  task automatic run_shared_rmw();
    host_req_t r;
    word_t     init;
    word_t     final_value;
    word_t     last_low;
    word_t     last_high;
    int        key;
    key = key_of(0, 16'h0070);
    shared_keys[key] = 1;
    init = u_ring.reg_init(0, 16'h0070);
    last_low = init;
    last_high = init;
    for (int i = 0; i < int'(quota); i++) begin
      for (int h = 0; h < 2; h++) begin
        r = '0;
        r.host = host_t'(h);
        r.op = OpRmw;
        r.node = '0;
        r.addr = 16'h0070;
        r.data = {16'(i + 1), 16'(i + 1)};
        r.mask = (h == 0) ? 32'h0000_FFFF : 32'hFFFF_0000;
        submit(r);
      end
    end
    wait_idle();
    final_value = u_ring.reg_read(0, 16'h0070);
    if (final_value != {16'(quota), 16'(quota)}) begin
      fail($sformatf(
           "shared register holds %h, expected both last merges %h",
           final_value,
           {
             16'(quota), 16'(quota)
           }
           ));
    end
  endtask

  task automatic run_ops();
    directed(0, OpReserve, 0, 0, 0, CplOk);
    directed(1, OpWrite, 0, 16'h0011, 32'h1111_0001, CplReserved);
    directed(1, OpReserve, 0, 0, 0, CplReserved);
    directed(0, OpWrite, 0, 16'h0001, 32'h0000_0001, CplOk);
    directed(0, OpRead, 0, 16'h0001, 0, CplOk, 32'h0000_0001);
    directed(0, OpRelease, 0, 0, 0, CplOk);
    directed(1, OpWrite, 0, 16'h0011, 32'h1111_0002, CplOk);
    directed(1, OpRead, 0, 16'h0011, 0, CplOk, 32'h1111_0002);
    directed(2, OpInvalid, 0, 16'h0021, 0, CplUnsupported);
    if (!BcastEnable) begin
      directed(2, OpBroadcast, 2, 16'h0021, 0, CplUnsupported);
    end
    directed(0, OpRead, node_t'(num_nodes - 1), 16'h8000, 0, CplOk, int'({
             16'h0000, 8'h01, 2'b00, 6'(num_nodes - 1)}));
    directed(0, OpWrite, 0, 16'h8000, 32'h1, CplBadReg);
    directed(2, OpRmw, 0, 16'h0022, 32'h0000_00FF, CplOk, int'((u_ring.reg_init(0, 16'h0022
             ) & ~32'hFFFF_FFFF) | 32'h0000_00FF));
    directed(2, OpRead, 0, 16'h0022, 0, CplOk, 32'h0000_00FF);
  endtask

  // Timed polls, one matched by a write of another host
  task automatic poll_req(host_t host, node_t node, reg_addr_t addr, word_t data, word_t mask,
                          int interval, int timeout, cpl_code_e code, output ticket_t ticket);
    host_req_t r;
    r = '0;
    r.host = host;
    r.op = OpPoll;
    r.node = node;
    r.addr = addr;
    r.data = data;
    r.mask = mask;
    r.poll_interval = TickW'(interval);
    r.poll_timeout = TickW'(timeout);
    ticket = next_ticket[host];
    submit(r, int'(code));
  endtask

  task automatic run_poll();
    ticket_t   ticket;
    ticket_t   matched;
    int        span;
    word_t     init;
    reg_addr_t shared;

    // The first read waits for the quarantine after reset, which would cut
    // the short polls below
    repeat (QuarantineTime + 32) @(posedge clk);

    // never matches, ends at its timeout
    for (int timeout = 0; timeout < 6; timeout += 5) begin
      poll_req(2, 0, 16'h0021, 32'hDEAD_BEEF, 32'hFFFF_FFFF, 1, timeout, CplPollTimeout, ticket);
      wait_idle();
      span = int'(done_cycle[2][int'(ticket)]) - int'(accept_cycle[2][int'(ticket)]);
      if (span < timeout * TickDiv || span > (timeout + 1) * TickDiv + 24) begin
        fail($sformatf("poll timeout %0d ticks ended after %0d cycles", timeout, span));
      end
      // a poll that ends before its first read returns no data
      init = u_ring.reg_read(0, 16'h0021);
      if ((timeout > 0 || done_has_data[2][int'(ticket)]) && done_data[2][int'(ticket)] != init)
      begin
        fail($sformatf("poll returned %h, last value read is %h", done_data[2][int'(ticket)], init
             ));
      end
    end

    // matches at once
    init = u_ring.reg_read(0, 16'h0022);
    poll_req(2, 0, 16'h0022, init & 32'h00FF_0000, 32'h00FF_0000, 1, 100, CplOk, ticket);
    wait_idle();
    if (done_data[2][int'(ticket)] != init) begin
      fail("poll that matched at once returned another value");
    end

    // host 1 writes the awaited value while host 0 polls
    shared = 16'h0030;
    shared_keys[key_of(node_t'(num_nodes-1), shared)] = 1;
    poll_req(0, node_t'(num_nodes - 1), shared, 32'h0000_5A5A, 32'h0000_FFFF, 2, 400, CplOk,
             matched);
    repeat (20 * TickDiv) @(posedge clk);
    directed(1, OpWrite, node_t'(num_nodes - 1), shared, 32'h1234_5A5A, CplOk);
    wait_idle();
    if (done_data[0][int'(matched)] != 32'h1234_5A5A) begin
      fail($sformatf("poll returned %h instead of the written value", done_data[0][int'(matched)]));
    end
    span = int'(done_cycle[0][int'(matched)]) - int'(accept_cycle[0][int'(matched)]);
    if (span > 400 * TickDiv) begin
      fail("matched poll ran into its timeout");
    end

    // a later write of the same host to the node completes after the poll
    poll_req(2, 0, 16'h0024, 32'hDEAD_BEEF, '1, 0, 4, CplPollTimeout, ticket);
    matched = next_ticket[2];
    submit_write(2, 0, 16'h0024, 32'h0BAD_F00D, OkOrBusy);
    wait_idle();
    if (done_cycle[2][int'(matched)] < done_cycle[2][int'(ticket)]) begin
      fail("write completed ahead of the earlier poll of the same host and node");
    end

    // four contexts busy, a fifth poll waits for one of them
    for (int i = 0; i < 5; i++) begin
      poll_req(host_t'(i % 3), node_t'(i % num_nodes), 16'h0023, 32'hDEAD_BEEF, '1, 0, 3,
               CplPollTimeout, ticket);
    end
    wait_idle();
  endtask

  // Broadcast writes to groups set up through GROUP_MASK
  task automatic bcast_req(host_t host, node_t group, reg_addr_t addr, word_t data, int wanted,
                           int code, int acks, output ticket_t ticket);
    host_req_t r;
    r = '0;
    r.host = host;
    r.op = OpBroadcast;
    r.node = group;
    r.addr = addr;
    r.data = data;
    r.ack_expected = CountW'(wanted);
    ticket = next_ticket[host];
    submit(r, code, acks);
  endtask

  function automatic logic [NumNodes-1:0] members_of(int group);
    logic [NumNodes-1:0] map;
    map = '0;
    for (int n = 0; n < int'(num_nodes); n++) begin
      map[n] = u_ring.group_mask[n][group];
    end
    return map;
  endfunction

  function automatic void expect_bcast(logic [NumNodes-1:0] members, reg_addr_t addr, word_t data);
    for (int n = 0; n < int'(num_nodes); n++) begin
      if (members[n] && u_ring.reg_read(n, addr) != data) begin
        fail($sformatf("broadcast missed node %0d: %h", n, u_ring.reg_read(n, addr)));
      end
    end
  endfunction

  task automatic run_bcast();
    ticket_t                ticket;
    logic    [NumNodes-1:0] all;
    logic    [NumNodes-1:0] even;
    int                     span;
    int                     count_even;

    // group 2 holds every node, group 1 the even ones
    count_even = 0;
    for (int n = 0; n < int'(num_nodes); n++) begin
      directed(0, OpWrite, node_t'(n), 16'h8001, (n % 2 == 0) ? 32'h6 : 32'h4, CplOk);
      count_even += (n % 2 == 0);
    end
    all  = members_of(2);
    even = members_of(1);

    bcast_req(0, 2, 16'h0040, 32'hB0B0_0001, num_nodes, CplOk, num_nodes, ticket);
    wait_idle();
    expect_bcast(all, 16'h0040, 32'hB0B0_0001);
    if (status.bcast_map != all) begin
      fail($sformatf("acknowledgement map %h, expected %h", status.bcast_map, all));
    end

    // first broadcast of host 1 syncs every node first
    bcast_req(1, 1, 16'h0041, 32'hB0B0_0002, count_even, CplOk, count_even, ticket);
    wait_idle();
    expect_bcast(even, 16'h0041, 32'hB0B0_0002);
    if (status.bcast_map != even) begin
      fail($sformatf("acknowledgement map %h, expected %h", status.bcast_map, even));
    end

    // fence: writes before and after the broadcast keep their order
    submit_write(0, 0, 16'h0042, 32'hC0C0_0001);
    bcast_req(0, 2, 16'h0042, 32'hB0B0_0003, num_nodes, CplOk, num_nodes, ticket);
    submit_write(0, 0, 16'h0042, 32'hC0C0_0002);
    wait_idle();
    expect_bcast(all & ~NumNodes'(1), 16'h0042, 32'hB0B0_0003);
    if (u_ring.reg_read(0, 16'h0042) != 32'hC0C0_0002) begin
      fail("write after the broadcast was overtaken");
    end

    // a reserved node refuses other hosts' broadcasts
    directed(1, OpReserve, 0, 0, 0, CplOk);
    bcast_req(0, 2, 16'h0043, 32'hB0B0_0004, num_nodes, CplReserved, -1, ticket);
    wait_idle();
    directed(1, OpRelease, 0, 0, 0, CplOk);

    // one node never answers: PARTIAL at the last deadline
    u_ring.mute_node = int'(num_nodes) - 1;
    bcast_req(2, 2, 16'h0044, 32'hB0B0_0005, num_nodes, CplPartial, num_nodes - 1, ticket);
    wait_idle();
    u_ring.mute_node = -1;
    expect_bcast(all, 16'h0044, 32'hB0B0_0005);
    if (status.bcast_map != (all & ~(NumNodes'(1) << (num_nodes - 1)))) begin
      fail($sformatf("acknowledgement map %h after a lost acknowledgement", status.bcast_map));
    end
    span = int'(done_cycle[2][int'(ticket)]) - int'(accept_cycle[2][int'(ticket)]);
    if (span < (RetryLimit + 1) * AttemptTime) begin
      fail($sformatf("PARTIAL after %0d cycles, before the last deadline", span));
    end

    // a broadcast ending PARTIAL is no timeout of any node for fail-fast
    u_ring.mute_node = int'(num_nodes) - 1;
    for (int i = 1; i < int'(fail_limit); i++) begin
      bcast_req(2, 2, 16'h0044, 32'hB0B0_0010 + i, num_nodes, CplPartial, num_nodes - 1, ticket);
      wait_idle();
    end
    u_ring.mute_node = -1;
    if (status.failed != '0) begin
      fail($sformatf("nodes %h marked failed by broadcasts that ended PARTIAL", status.failed));
    end

    // fewer acknowledgements wanted than members
    bcast_req(0, 2, 16'h0045, 32'hB0B0_0006, 1, CplOk, 1, ticket);
    wait_idle();
  endtask

  // A node within NODE_COUNT never answers: its sync op is sent again until
  // the node is marked failed, and the broadcast then goes ahead without it
  task automatic run_bcast_absent();
    ticket_t ticket;
    for (int n = 0; n < int'(num_nodes); n++) begin
      directed(0, OpWrite, node_t'(n), 16'h8001, 32'h4, CplOk);
    end
    bcast_req(1, 2, 16'h0046, 32'hB1B1_00FE, num_nodes, CplOk, num_nodes, ticket);
    wait_idle();
    if (!status.failed[num_nodes]) begin
      fail("the absent node is not marked failed");
    end
    bcast_req(1, 2, 16'h0046, 32'hB1B1_00FF, num_nodes, CplOk, num_nodes, ticket);
    wait_idle();
    expect_bcast(members_of(2), 16'h0046, 32'hB1B1_00FF);
  endtask

  // Three absent nodes time out with offsets swept over a range, so that the
  // failed mark of one node meets the deadline record of another tag
  task automatic run_fault_meet();
    host_req_t r;
    for (int offset = 0; offset < 40; offset++) begin
      @(posedge clk);
      failed_clear <= '1;
      @(posedge clk);
      failed_clear <= '0;
      repeat (4) @(posedge clk);
      for (int h = 0; h < NumHosts; h++) begin
        r = '0;
        r.op = OpWrite;
        r.mask = '1;
        r.host = host_t'(h);
        r.node = node_t'(num_nodes + h);
        r.addr = reg_addr_t'(16 * h);
        r.data = 32'(offset);
        submit(r, int'(CplTimeout));
        repeat (offset / NumHosts) @(posedge clk);
      end
      repeat (2) @(posedge clk);
      wait_idle();
      repeat (16) @(posedge clk);
      check_fault_records($sformatf("offset %0d", offset));
    end
    $display("  fault records: %0d cycles with records of several sources", fault_meetings);
    if (fault_meetings == 0) begin
      fail("no two fault records met in one cycle");
    end
  endtask

  function automatic void submit_write(host_t host, node_t node, reg_addr_t addr, word_t data,
                                       int code = int'(CplOk));
    host_req_t r;
    r = '0;
    r.host = host;
    r.op = OpWrite;
    r.node = node;
    r.addr = addr;
    r.data = data;
    submit(r, code);
  endfunction

  function automatic void submit_reserve(host_t host, node_t node, output ticket_t ticket);
    host_req_t r;
    r = '0;
    r.host = host;
    r.op = OpReserve;
    r.node = node;
    ticket = next_ticket[host];
    submit(r, int'(CplOk));
  endfunction

  // A phase that ends TIMEOUT or NOT_SENT leaves its pair to be synced again
  task automatic expect_sync(host_t host, node_t node, int unsigned previous, string text);
    if (u_ring.syncs[node][host] != previous + 1) begin
      fail($sformatf(
           "%s: %0d sync ops to node %0d, expected %0d",
           text,
           u_ring.syncs[node][host],
           node,
           previous + 1
           ));
    end
  endtask

  task automatic run_unsync();
    int unsigned previous;
    int unsigned pendings_before;

    // timeout on a node that leaves its requests unserved
    directed(0, OpWrite, 1, 16'h0050, 32'h5050_0001, CplOk);
    previous = u_ring.syncs[1][0];
    u_ring.deaf_node = 1;
    directed(0, OpWrite, 1, 16'h0050, 32'h5050_0002, CplTimeout);
    u_ring.deaf_node = -1;
    directed(0, OpWrite, 1, 16'h0050, 32'h5050_0003, CplOk);
    expect_sync(0, 1, previous, "after TIMEOUT");

    // a budget shorter than the wait for a transmission slot
    directed(0, OpWrite, 2, 16'h0051, 32'h5151_0001, CplOk);
    previous = u_ring.syncs[2][0];
    cfg.attempt_time = 2;
    cfg.retry_limit = 0;
    directed(0, OpWrite, 2, 16'h0051, 32'h5151_0002, CplOk, -1, NotSentOrTimeout);
    cfg.attempt_time = AttemptTime;
    cfg.retry_limit  = RetryLimit;
    repeat (QuarantineTime) @(posedge clk);
    directed(0, OpWrite, 2, 16'h0051, 32'h5151_0003, CplOk);
    expect_sync(0, 2, previous, "after a phase cut short");

    // an access that outlasts its phase, so the next sync op is answered
    // PENDING until the access completes
    directed(1, OpWrite, 3, 16'h0052, 32'h5252_0001, CplOk);
    previous = u_ring.syncs[3][1];
    pendings_before = u_ring.sync_pendings;
    u_ring.slow_node = 3;
    u_ring.slow_delay = (RetryLimit + 1) * AttemptTime + AttemptTime / 2;
    submit_write(1, 3, 16'h0052, 32'h5252_0002, int'(CplTimeout));
    submit_write(1, 3, 16'h0052, 32'h5252_0003, int'(CplOk));
    repeat (2) @(posedge clk);
    wait_idle();
    expect_sync(1, 3, previous, "after an access that outlasted its phase");
    if (u_ring.sync_pendings == pendings_before) begin
      fail("no sync op was answered PENDING while the queue entry was occupied");
    end
    if (u_ring.reg_read(3, 16'h0052) != 32'h5252_0003) begin
      fail($sformatf("node 3 holds %h after both writes", u_ring.reg_read(3, 16'h0052)));
    end
  endtask

  // Broadcast records in doubt: a NO_RECORD acknowledgement, and the wrap of
  // the broadcast number
  task automatic run_bcast_sync();
    ticket_t     ticket;
    int unsigned previous[64];
    int          span;
    for (int n = 0; n < int'(num_nodes); n++) begin
      directed(0, OpWrite, node_t'(n), 16'h8001, 32'h4, CplOk);
    end

    // 64 broadcasts after the last sync need none
    for (int n = 0; n < int'(num_nodes); n++) begin
      previous[n] = u_ring.syncs[n][0];
    end
    for (int i = 0; i < 64; i++) begin
      bcast_req(0, 2, 16'h0060, 32'hBC00_0000 + i, num_nodes, CplOk, num_nodes, ticket);
      wait_idle();
    end
    for (int n = 0; n < int'(num_nodes); n++) begin
      if (u_ring.syncs[n][0] != previous[n]) begin
        fail($sformatf("node %0d synced within 64 broadcasts", n));
      end
    end

    // the 65th syncs every node first
    bcast_req(0, 2, 16'h0060, 32'hBC00_0040, num_nodes, CplOk, num_nodes, ticket);
    wait_idle();
    for (int n = 0; n < int'(num_nodes); n++) begin
      expect_sync(0, node_t'(n), previous[n], "broadcast 65");
      previous[n] = u_ring.syncs[n][0];
    end
    expect_bcast(members_of(2), 16'h0060, 32'hBC00_0040);

    // A node reset loses its broadcast record and the first attempt is lost,
    // so its retry is acknowledged NO_RECORD and the broadcast ends at once.
    u_ring.reset_node(1);
    u_ring.spoil_bcast = 1'b1;
    bcast_req(0, 2, 16'h0061, 32'hBC01_0001, num_nodes, CplPartial, -1, ticket);
    wait_idle();
    span = int'(done_cycle[0][int'(ticket)]) - int'(accept_cycle[0][int'(ticket)]);
    if (span >= (RetryLimit + 1) * AttemptTime) begin
      fail($sformatf("PARTIAL after %0d cycles, not at the NO_RECORD acknowledgement", span));
    end
    if (status.bcast_map[1]) begin
      fail("the NO_RECORD acknowledgement was counted");
    end

    // every node synced again before the next broadcast, which reaches node 1
    bcast_req(0, 2, 16'h0061, 32'hBC01_0002, num_nodes, CplOk, num_nodes, ticket);
    wait_idle();
    for (int n = 0; n < int'(num_nodes); n++) begin
      expect_sync(0, node_t'(n), previous[n], "after PARTIAL");
    end
    expect_bcast(members_of(2), 16'h0061, 32'hBC01_0002);
  endtask

  // Controller reset in mid-traffic, the ring keeps its records
  task automatic core_reset();
    host_cpl_t lost_cpl;
    @(negedge clk);
    rst_n = 1'b0;
    lost_cpl = '0;
    lost_cpl.code = CplTimeout;
    for (int h = 0; h < NumHosts; h++) begin
      int        tickets  [$];
      host_req_t open_reqs[int];
      open_reqs = outstanding[h];
      foreach (open_reqs[t]) begin
        tickets.push_back(t);
      end
      foreach (tickets[i]) begin
        int t;
        t = tickets[i];
        if (outstanding[h][t].op inside {OpRead, OpWrite, OpRmw} &&
            !outstanding[h][t].addr[15]) begin
          check_unicast(outstanding[h][t], lost_cpl);
        end
        expected[h].delete(t);
        expected_data[h].delete(t);
        lost++;
      end
      outstanding[h].delete();
    end
    repeat (10) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic run_reset();
    fork
      run_random();
      for (int i = 0; i < 3; i++) begin
        repeat ($urandom_range(20_000, 5_000)) @(posedge clk);
        core_reset();
      end
    join
    wait_idle();
  endtask

  // Acknowledged writes of one host to random nodes, every completion taken
  task automatic run_throughput();
    host_req_t   r;
    int unsigned first;
    int unsigned start_count;
    real         rate;
    ready_pct = 100;
    for (int i = 0; i < 200; i++) begin
      for (int n = 0; n < int'(num_nodes); n++) begin
        if (i == 0) begin
          submit_write(0, node_t'(n), 16'h0001, 32'h5000_0000 + n);
        end
      end
    end
    wait_idle();
    first = cycles;
    start_count = completed;
    for (int i = 0; i < int'(quota); i++) begin
      while (queued[0].size() > 4) begin
        @(posedge clk);
      end
      r = '0;
      r.host = 0;
      r.op = OpWrite;
      r.node = node_t'($urandom_range(num_nodes - 1));
      r.addr = 16'h0002;
      write_count++;
      r.data = {2'd0, 30'(write_count)};
      submit(r);
    end
    wait_idle();
    rate = real'(completed - start_count) / (real'(cycles - first) * 2.222e-9) / 1.0e6;
    $display("throughput: %0d writes in %0d cycles, %0.1f M writes/s at 450 MHz",
             completed - start_count, cycles - first, rate);
    if (rate < 20.0) begin
      fail("below the target of 20 M acknowledged writes/s per ring");
    end
  endtask

  // ===========================================================================
  // Wire monitors
  // ===========================================================================

  // Packets are framed from the HEC on both ports. A phase of one host and
  // node lasts from its first transmission until a FINAL answer of the same
  // tag, sequence number, op and address arrives at the receive port, which
  // is no later than the tag stops waiting.
  typedef struct {
    bit                    locked;
    int unsigned           index;
    int unsigned           bad;
    logic [8*PktBytes-1:0] bytes;
  } framer_t;

  typedef struct {
    hdr_t        hdr;
    logic [63:0] plain;
    bit          good;
    int unsigned cycle;
  } wire_pkt_t;

  typedef struct {
    int          host;
    int          node;
    int          tag;
    seq_t        seq;
    pkt_op_e     op;
    reg_addr_t   addr;
    int          attempts;
    int unsigned first_tx;
    int unsigned last_tx;
    int          answer;
  } phase_t;

  bit          watch_wire = 1'b0;
  bit          pair_check = 1'b0;
  framer_t     tx_framer;
  framer_t     rx_framer;
  phase_t      phases          [$];
  int          open_phase      [NumHosts] [NumNodes];
  int          bcast_first_tx = -1;
  seq_t        bcast_first_seq;
  seq_t        bcast_last_seq;
  int unsigned bcast_tx_after  [$];
  int unsigned present_cycle   [NumHosts] [int];

  function automatic bit frame(ref framer_t f, input byte_t data,
                               output logic [8*PktBytes-1:0] bits);
    bit good;
    f.bytes = {f.bytes[8*PktBytes-9:0], data};
    good = hec_of(hdr_t'(f.bytes[8*HdrBytes+7:8])) == f.bytes[7:0];
    bits = f.bytes;
    if (!f.locked) begin
      if (good) begin
        f.locked = 1'b1;
        f.index  = HdrBytes;
        f.bad    = 0;
      end
      return 1'b0;
    end
    f.index = (f.index + 1) % PktBytes;
    if (f.index == HdrBytes) begin
      f.bad = good ? 0 : f.bad + 1;
      if (f.bad >= 3) begin
        f.locked = 1'b0;
      end
    end
    return f.locked && f.index == PktBytes - 1;
  endfunction

  function automatic wire_pkt_t decode(logic [8*PktBytes-1:0] bits);
    wire_pkt_t   p;
    logic [15:0] seed;
    logic [63:0] wire_payload;
    p.hdr = bits[8*PktBytes-1-:8*HdrBytes];
    seed = crc16_hdr(p.hdr);
    wire_payload = bits[8*(PktBytes-HdrBytes-1)-1-:64];
    p.plain = wire_payload ^ scramble_key(seed);
    p.good = hec_of(p.hdr) == bits[8*(PktBytes-HdrBytes)-1-:8] &&
        crc16_payload(seed, wire_payload) == bits[15:0];
    p.cycle = cycles;
    return p;
  endfunction

  function automatic bit same_phase(phase_t ph, hdr_t hdr);
    return ph.tag == int'(hdr.tag) && ph.seq == hdr.seq && ph.op == hdr.op &&
        ph.addr == hdr.addr;
  endfunction

  function automatic void on_tx(wire_pkt_t p);
    int     h;
    int     n;
    int     i;
    phase_t ph;
    h = int'(p.hdr.host);
    n = int'(p.hdr.node);
    if (p.hdr.kind == KindBroadcast && h == 0) begin
      bcast_last_seq = p.hdr.seq;
      if (bcast_first_tx < 0) begin
        bcast_first_tx  = int'(p.cycle);
        bcast_first_seq = p.hdr.seq;
      end else if (p.hdr.seq != bcast_first_seq) begin
        bcast_tx_after.push_back(p.cycle);
      end
    end
    if (p.hdr.kind != KindRequest || h >= NumHosts) begin
      return;
    end

    // attempt of the open phase
    i = open_phase[h][n];
    if (i >= 0 && same_phase(phases[i], p.hdr)) begin
      phases[i].attempts++;
      phases[i].last_tx = p.cycle;
      return;
    end

    // late attempt of a phase already answered
    for (int k = phases.size() - 1; k >= 0 && k >= phases.size() - 8; k--) begin
      if (phases[k].host == h && phases[k].node == n && same_phase(phases[k], p.hdr) &&
          phases[k].answer >= 0 && p.hdr.retry) begin
        phases[k].attempts++;
        phases[k].last_tx = p.cycle;
        return;
      end
    end

    if (i >= 0 && pair_check) begin
      fail($sformatf(
           "host %0d node %0d: seq %0d op %s left on tag %0d while tag %0d (seq %0d) waits since cycle %0d",
           h,
           n,
           p.hdr.seq,
           p.hdr.op.name(),
           p.hdr.tag,
           phases[i].tag,
           phases[i].seq,
           phases[i].first_tx
           ));
    end
    ph.host = h;
    ph.node = n;
    ph.tag = int'(p.hdr.tag);
    ph.seq = p.hdr.seq;
    ph.op = p.hdr.op;
    ph.addr = p.hdr.addr;
    ph.attempts = 1;
    ph.first_tx = p.cycle;
    ph.last_tx = p.cycle;
    ph.answer = -1;
    phases.push_back(ph);
    open_phase[h][n] = phases.size() - 1;
  endfunction

  function automatic void on_rx(wire_pkt_t p);
    rsp_payload_t rsp;
    int           h;
    int           n;
    int           i;
    rsp = p.plain;
    h = int'(p.hdr.host);
    n = int'(p.hdr.node);
    if (!p.good || p.hdr.kind != KindResponse || !rsp.status.final_rsp || h >= NumHosts) begin
      return;
    end
    i = open_phase[h][n];
    if (i >= 0 && same_phase(phases[i], p.hdr)) begin
      phases[i].answer = int'(p.cycle);
      open_phase[h][n] = -1;
    end
  endfunction

  always @(posedge clk) begin
    logic [8*PktBytes-1:0] bits;
    if (!rst_n || !watch_wire) begin
      tx_framer.locked = 1'b0;
      rx_framer.locked = 1'b0;
      tx_framer.bytes  = '0;
      rx_framer.bytes  = '0;
      for (int h = 0; h < NumHosts; h++) begin
        for (int n = 0; n < NumNodes; n++) begin
          open_phase[h][n] = -1;
        end
      end
    end else begin
      if (frame(tx_framer, tx_data, bits)) begin
        on_tx(decode(bits));
      end
      if (frame(rx_framer, rx_data, bits)) begin
        on_rx(decode(bits));
      end
    end
  end

  // first cycle in which each completion is presented
  always @(posedge clk) begin
    if (rst_n && cpl_valid && !presented_q && int'(cpl.host) < NumHosts) begin
      present_cycle[cpl.host][int'(cpl.ticket)] = cycles;
    end
  end

  function automatic int last_phase_of(int host, int node, pkt_op_e op);
    for (int k = phases.size() - 1; k >= 0; k--) begin
      if (phases[k].host == host && phases[k].node == node && phases[k].op == op) begin
        return k;
      end
    end
    return -1;
  endfunction

  task automatic wait_ring_up(int unsigned limit);
    int unsigned start;
    start = cycles;
    while (!(status.delin == DelinSync && !status.resync && !status.down)) begin
      if (cycles - start > limit) begin
        fail($sformatf("ring not back in SYNC %0d cycles after it was restored", limit));
        return;
      end
      @(posedge clk);
    end
  endtask

  // ===========================================================================
  // Review cases
  // ===========================================================================

  // A poll of the same host and node waits for the slow write before it
  task automatic run_poll_after_write();
    ticket_t   write_ticket;
    ticket_t   poll_ticket;
    reg_addr_t addr;
    word_t     data;
    int        k;
    addr = 16'h0080;
    data = 32'h0D01_5A5A;
    repeat (QuarantineTime + 32) @(posedge clk);
    pair_check = 1'b1;
    directed(0, OpWrite, 0, addr, 32'h0D01_0000, CplOk);

    u_ring.slow_node = 0;
    u_ring.slow_delay = 2 * AttemptTime + AttemptTime / 2;
    write_ticket = next_ticket[0];
    submit_write(0, 0, addr, data);
    poll_req(0, 0, addr, data, '1, 1, 200, CplOk, poll_ticket);
    expected_data[0][int'(poll_ticket)] = int'(data);
    repeat (2) @(posedge clk);
    wait_idle();

    k = last_phase_of(0, 0, PktWrite);
    if (k < 0 || phases[k].answer < 0) begin
      fail("the write was not seen answered on the ring");
    end else if (phases[k].answer - int'(phases[k].first_tx) < 2 * AttemptTime) begin
      fail($sformatf("the write waited only %0d cycles, the access was not slow",
                     phases[k].answer - int'(phases[k].first_tx)));
    end
    if (k >= 0) begin
      $display("poll after write: write answered %0d cycles after it left, %0d attempts",
               phases[k].answer - int'(phases[k].first_tx), phases[k].attempts);
    end
    if (done_cycle[0][int'(poll_ticket)] < done_cycle[0][int'(write_ticket)]) begin
      fail("the poll completed ahead of the earlier write");
    end
    if (!done_has_data[0][int'(poll_ticket)] || done_data[0][int'(poll_ticket)] != data) begin
      fail($sformatf("the poll returned %h, expected %h", done_data[0][int'(poll_ticket)], data));
    end
  endtask

  // Host 0 waits on a stalled node while hosts 1 and 2 keep their rate
  task automatic feed_other_hosts(int count, output real rate);
    host_req_t   r;
    int unsigned start;
    for (int i = 0; i < count; i++) begin
      for (int h = 1; h < NumHosts; h++) begin
        while (queued[h].size() + outstanding[h].size() + int'(req_valid[h]) >= 4) begin
          @(posedge clk);
        end
        if (i == 0 && h == 1) begin
          start = cycles;
        end
        r = '0;
        r.host = host_t'(h);
        r.op = OpWrite;
        r.node = node_t'(1 + $urandom_range(num_nodes - 2));
        r.addr = reg_addr_t'(16'h00A0 + h);
        write_count++;
        r.data = {2'(h), 30'(write_count)};
        submit(r);
      end
    end
    while (queued[1].size() + queued[2].size() + outstanding[1].size() + outstanding[2].size() > 0
           || req_valid[2:1] != '0) begin
      @(posedge clk);
    end
    rate = real'(2 * count) / real'(cycles - start);
  endtask

  task automatic run_window_busy();
    real         alone;
    real         beside;
    int unsigned host0_done;
    ticket_t     first;
    repeat (QuarantineTime + 32) @(posedge clk);
    pair_check = 1'b1;
    feed_other_hosts(60, alone);

    u_ring.busy_node  = 0;
    u_ring.busy_delay = AttemptTime + AttemptTime / 2;
    first = next_ticket[0];
    for (int i = 0; i < 20; i++) begin
      submit_write(0, 0, 16'h0090, 32'h0900_0000 + i);
    end
    repeat (200) @(posedge clk);
    feed_other_hosts(60, beside);
    host0_done = 0;
    for (int i = 0; i < 20; i++) begin
      host0_done += done_cycle[0].exists(int'(ticket_t'(first + i)));
    end
    wait_idle();
    u_ring.busy_node = -1;

    $display("window: hosts 1 and 2 %0.4f completions/cycle alone, %0.4f beside the stall",
             alone, beside);
    if (host0_done > 15) begin
      fail($sformatf("%0d of 20 stalled writes ended within the window, the stall was too short",
                     host0_done));
    end
    // three quarters of the rate leaves room for host 0's retransmissions
    if (beside < 0.75 * alone) begin
      fail("hosts 1 and 2 slowed down beside the stalled node");
    end
    for (int i = 1; i < 20; i++) begin
      if (done_cycle[0][int'(ticket_t'(first + i))] < done_cycle[0][int'(ticket_t'(first + i - 1))]) begin
        fail("writes of host 0 to node 0 completed out of order");
      end
    end
    if (u_ring.reg_read(0, 16'h0090) != 32'h0900_0013) begin
      fail($sformatf("node 0 holds %h after the 20 writes", u_ring.reg_read(0, 16'h0090)));
    end
  endtask

  // The corrupted write is retried before the broadcast behind it goes out
  task automatic run_bcast_corrupt();
    ticket_t   ticket;
    reg_addr_t addr;
    int        k;
    addr = 16'h00B0;
    for (int n = 0; n < int'(num_nodes); n++) begin
      directed(0, OpWrite, node_t'(n), 16'h8001, 32'h4, CplOk);
    end
    directed(0, OpWrite, 0, addr, 32'h0B0B_0000, CplOk);
    bcast_first_tx = -1;

    u_ring.spoil_node = 0;
    submit_write(0, 0, addr, 32'h0B0B_0001);
    bcast_req(0, 2, addr, 32'h0B0B_0002, num_nodes, CplOk, num_nodes, ticket);
    repeat (2) @(posedge clk);
    wait_idle();

    k = last_phase_of(0, 0, PktWrite);
    if (u_ring.spoil_node >= 0 || k < 0 || phases[k].attempts < 2) begin
      fail("the first attempt of the write was not corrupted and retried");
    end else if (bcast_first_tx < 0 || phases[k].answer < 0 || bcast_first_tx <= phases[k].answer)
    begin
      fail($sformatf("broadcast left at cycle %0d, the write was answered at cycle %0d",
                     bcast_first_tx, phases[k].answer));
    end
    if (k >= 0) begin
      $display("corrupted write: %0d attempts, answered at cycle %0d, broadcast left at cycle %0d",
               phases[k].attempts, phases[k].answer, bcast_first_tx);
    end
    expect_bcast(members_of(2), addr, 32'h0B0B_0002);
    possible[key_of(0, addr)] = {32'h0B0B_0002};
    directed(0, OpRead, 0, addr, 0, CplOk, 32'h0B0B_0002);
  endtask

  // A tag allocated just before the receiver leaves SYNC ends in its budget
  int alloc_seen = -1;
  int sync_left = -1;
  bit down_arm = 1'b0;

  always @(posedge clk) begin
    if (rst_n && down_arm) begin
      if (alloc_seen < 0 && u_dut.alloc_valid) begin
        alloc_seen = int'(cycles);
      end
      if (sync_left < 0 && status.delin != DelinSync) begin
        sync_left = int'(cycles);
      end
    end
  end

  task automatic run_ring_down();
    int      offsets[4] = '{0, 40, 90, 8};
    ticket_t ticket;
    int      limit;
    int      span;
    limit = (RetryLimit + 1) * AttemptTime;
    repeat (QuarantineTime + 32) @(posedge clk);
    for (int trial = 0; trial < 4; trial++) begin
      directed(0, OpWrite, 1, 16'h00C0, 32'h0C0C_0000 + trial, CplOk);
      repeat (QuarantineTime) @(posedge clk);
      alloc_seen = -1;
      sync_left = -1;
      down_arm = 1'b1;
      ticket = next_ticket[0];
      submit_write(0, 1, 16'h00C0, 32'h0C0C_0100 + trial, NotSentOrTimeout);
      while (!outstanding[0].exists(int'(ticket))) begin
        @(posedge clk);
      end
      repeat (offsets[trial]) @(posedge clk);
      u_ring.break_mode = 1 + trial % 2;

      while (outstanding[0].exists(int'(ticket)) &&
             (alloc_seen < 0 || int'(cycles) < alloc_seen + limit + 48 + 2000)) begin
        @(posedge clk);
      end
      down_arm = 1'b0;
      if (outstanding[0].exists(int'(ticket))) begin
        fail($sformatf("trial %0d: no completion %0d cycles after the last deadline", trial,
                       48 + 2000));
        return;
      end
      span = int'(present_cycle[0][int'(ticket)]) - alloc_seen;
      $display("ring down trial %0d: mode %0d, SYNC left %0d cycles after t0, ended after %0d",
               trial, u_ring.break_mode, sync_left - alloc_seen, span);
      if (alloc_seen < 0 || sync_left < 0 || sync_left <= alloc_seen) begin
        fail($sformatf("trial %0d: tag not allocated before the receiver left SYNC", trial));
      end
      if (span < limit || span > limit + 16 + 32) begin
        fail($sformatf("trial %0d: ended %0d cycles after t0, expected %0d to %0d", trial, span,
                       limit, limit + 48));
      end
      u_ring.break_mode = 0;
      wait_ring_up(20_000);
      repeat (200) @(posedge clk);
    end
  endtask

  // A reserve waits for another host's broadcast and its quarantine
  task automatic run_reserve_bcast();
    ticket_t     first;
    ticket_t     held;
    ticket_t     later;
    ticket_t     reserve;
    int unsigned reserve_accepted;
    reg_addr_t   addr;
    addr = 16'h00D0;
    directed(0, OpWrite, 1, 16'h8001, 32'h4, CplOk);
    u_ring.mute_node = 1;
    bcast_first_tx   = -1;
    bcast_tx_after.delete();

    bcast_req(0, 2, addr, 32'h0D0D_0001, 1, CplPartial, 0, first);
    while (bcast_first_tx < 0) begin
      @(posedge clk);
    end
    submit_reserve(1, 1, reserve);
    while (!outstanding[1].exists(int'(reserve))) begin
      @(posedge clk);
    end
    reserve_accepted = cycles;
    bcast_req(0, 2, addr, 32'h0D0D_0002, 1, CplReserved, -1, held);
    wait_idle();

    if (int'(present_cycle[1][int'(reserve)]) <
        int'(present_cycle[0][int'(first)]) + QuarantineTime - 32) begin
      fail($sformatf(
           "reserve presented at cycle %0d, broadcast ended at cycle %0d and its quarantine is %0d",
           present_cycle[1][int'(reserve)],
           present_cycle[0][int'(first)],
           QuarantineTime
           ));
    end
    $display("reserve presented %0d cycles after the broadcast ended PARTIAL",
             int'(present_cycle[1][int'(reserve)]) - int'(present_cycle[0][int'(first)]));
    foreach (bcast_tx_after[i]) begin
      if (bcast_tx_after[i] > reserve_accepted) begin
        fail($sformatf("a new broadcast of host 0 left at cycle %0d while the reserve waited",
                       bcast_tx_after[i]));
      end
    end

    bcast_req(0, 2, addr, 32'h0D0D_0003, 1, CplReserved, -1, later);
    bcast_req(0, 3, addr, 32'h0D0D_0004, 1, CplReserved, -1, later);
    wait_idle();
    directed(1, OpRelease, 1, 0, 0, CplOk);
    u_ring.mute_node = -1;
    bcast_req(0, 2, addr, 32'h0D0D_0005, 1, CplOk, 1, later);
    wait_idle();
    expect_bcast(members_of(2), addr, 32'h0D0D_0005);
  endtask

  // The first answer is accepted in the cycle a retransmission of its tag is
  // due at a slot start. The answer's slot is swept with the access time and
  // its byte phase with the line delay, which slips the receive stream by one
  // byte per step. A retransmission taken in that cycle counts as an attempt,
  // and one withdrawn leaves a single attempt, so both outcomes are allowed.
  int unsigned m8_hits = 0;
  int unsigned m8_taken = 0;
  bit          m8_watch = 1'b0;
  int          slot_ref = -1;
  int          last_take[NumTags];
  int          last_deadline[NumTags];

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_ref = -1;
      for (int t = 0; t < NumTags; t++) begin
        last_take[t] = -1;
        last_deadline[t] = -1;
      end
    end else begin
      if (m8_watch && u_dut.end_valid && slot_ref >= 0 && (int'(cycles) - slot_ref) % PktBytes == 0
          && last_deadline[u_dut.end_tag] > last_take[u_dut.end_tag] &&
          last_deadline[u_dut.end_tag] < int'(cycles)) begin
        m8_hits++;
        if (u_dut.u_engine.take_valid && u_dut.u_engine.take_tag == u_dut.end_tag) begin
          m8_taken++;
          if (!u_dut.end_quarantine) begin
            fail($sformatf("tag %0d ended as its retransmission was taken, without quarantine",
                           u_dut.end_tag));
          end
        end
      end
      if (u_dut.u_engine.take_valid) begin
        if (slot_ref < 0) begin
          slot_ref = int'(cycles);
        end
        last_take[u_dut.u_engine.take_tag] = int'(cycles);
      end
      if (u_dut.deadline_valid) begin
        last_deadline[u_dut.deadline_tag] = int'(cycles);
      end
    end
  end

  task automatic run_m8();
    host_req_t   r;
    ticket_t     write_ticket;
    reg_addr_t   addr;
    word_t       data;
    int          k;
    int          trials;
    int          doubles;
    int unsigned rejected_before;
    int unsigned replays_before;
    int unsigned quarantine_end;
    addr = 16'h00E0;
    trials = 0;
    doubles = 0;
    repeat (QuarantineTime + 32) @(posedge clk);
    directed(0, OpWrite, 0, addr, 32'h0E0E_0000, CplOk);
    m8_watch = 1'b1;

    for (int step = 0; step < 16; step++) begin
      if (step > 0) begin
        u_ring.line_delay = 24 + step;
        repeat (400) @(posedge clk);
        wait_ring_up(20_000);
        repeat (200) @(posedge clk);
      end
      for (int slot = 55; slot < 64; slot++) begin
        trials++;
        data = 32'h0E0E_0000 + trials;
        rejected_before = stales + duplicates;
        replays_before = u_ring.replays;
        u_ring.slow_node = 0;
        u_ring.slow_delay = 16 * slot - 8;
        write_ticket = next_ticket[0];
        submit_write(0, 0, addr, data);
        r = '0;
        r.host = 0;
        r.op = OpRead;
        r.node = 0;
        r.addr = addr;
        submit(r, int'(CplOk), int'(data));
        repeat (2) @(posedge clk);
        wait_idle();

        k = last_phase_of(0, 0, PktWrite);
        if (k < 0) begin
          fail("write not seen on the ring");
          continue;
        end
        quarantine_end = present_cycle[0][int'(write_ticket)] + QuarantineTime - 48;
        if (phases[k].attempts > 1) begin
          doubles++;
          for (int j = k + 1; j < phases.size(); j++) begin
            if (phases[j].tag == phases[k].tag && phases[j].first_tx < quarantine_end) begin
              fail($sformatf("tag %0d sent again at cycle %0d, before its quarantine ended",
                             phases[k].tag, phases[j].first_tx));
            end
          end
          while (cycles < quarantine_end) begin
            if (status.tags_in_use == 0) begin
              fail($sformatf("tag %0d of a write with %0d attempts was freed at cycle %0d",
                             phases[k].tag, phases[k].attempts, cycles));
              break;
            end
            @(posedge clk);
          end
        end
        repeat (QuarantineTime + 64) @(posedge clk);
        if (stales + duplicates - rejected_before < u_ring.replays - replays_before) begin
          fail($sformatf("%0d answers replayed by the node, %0d rejected",
                         u_ring.replays - replays_before, stales + duplicates - rejected_before));
        end
      end
    end
    m8_watch = 1'b0;
    $display("m8: %0d trials, %0d writes sent twice, %0d answers at a due retransmission, %0d taken",
             trials, doubles, m8_hits, m8_taken);
    if (m8_hits == 0) begin
      fail("no answer was accepted in the cycle a retransmission of its tag was due");
    end
  endtask

  // A broadcast that ends PARTIAL at its last deadline leaves every node of
  // the ring to be synced again, and one that ends NOT_SENT on a sync op ahead
  // of it leaves the other nodes synced
  task automatic run_bcast_short();
    ticket_t     ticket;
    int unsigned previous[NumNodes];
    int          span;
    int          k;
    for (int n = 0; n < int'(num_nodes); n++) begin
      directed(0, OpWrite, node_t'(n), 16'h8001, 32'h4, CplOk);
    end
    bcast_req(0, 2, 16'h00E0, 32'hE0E0_0001, num_nodes, CplOk, num_nodes, ticket);
    wait_idle();

    // PARTIAL at the last deadline, with no sync op needed
    for (int n = 0; n < int'(num_nodes); n++) begin
      previous[n] = u_ring.syncs[n][0];
    end
    u_ring.mute_node = int'(num_nodes) - 1;
    bcast_req(0, 2, 16'h00E0, 32'hE0E0_0002, num_nodes, CplPartial, num_nodes - 1, ticket);
    wait_idle();
    u_ring.mute_node = -1;
    span = int'(done_cycle[0][int'(ticket)]) - int'(accept_cycle[0][int'(ticket)]);
    if (span < (RetryLimit + 1) * AttemptTime) begin
      fail($sformatf("PARTIAL after %0d cycles, before the last deadline", span));
    end
    for (int n = 0; n < int'(num_nodes); n++) begin
      if (u_ring.syncs[n][0] != previous[n]) begin
        fail($sformatf("node %0d synced for a broadcast of a synced host", n));
      end
    end

    // every node synced again, ahead of the next broadcast on the wire
    bcast_first_tx = -1;
    bcast_req(0, 2, 16'h00E0, 32'hE0E0_0003, num_nodes, CplOk, num_nodes, ticket);
    wait_idle();
    for (int n = 0; n < int'(num_nodes); n++) begin
      expect_sync(0, node_t'(n), previous[n], "after PARTIAL at the last deadline");
      k = last_phase_of(0, n, PktSync);
      if (k < 0 || bcast_first_tx < 0 || int'(phases[k].first_tx) >= bcast_first_tx) begin
        fail($sformatf("no sync op to node %0d left ahead of the broadcast", n));
      end
    end
    expect_bcast(members_of(2), 16'h00E0, 32'hE0E0_0003);

    // NOT_SENT on the sync op to the last node, which host 1 syncs last, with
    // FAIL_LIMIT 0 so that the broadcast does not wait for a failed mark
    cfg.fail_limit = 0;
    u_ring.deaf_node = int'(num_nodes) - 1;
    bcast_req(1, 2, 16'h00E1, 32'hE1E1_0001, num_nodes, CplNotSent, -1, ticket);
    wait_idle();

    // The last attempt may still be on the ring when the phase ends, so the
    // node stays deaf until it has come back unserved.
    repeat (200) @(posedge clk);
    u_ring.deaf_node = -1;
    cfg.fail_limit = 4'(fail_limit);
    for (int n = 0; n < int'(num_nodes); n++) begin
      previous[n] = u_ring.syncs[n][1];
      if (previous[n] != ((n < int'(num_nodes) - 1) ? 1 : 0)) begin
        fail($sformatf("%0d sync ops to node %0d before the NOT_SENT", previous[n], n));
      end
    end

    bcast_req(1, 2, 16'h00E1, 32'hE1E1_0002, num_nodes, CplOk, num_nodes, ticket);
    wait_idle();
    expect_sync(1, node_t'(num_nodes - 1), previous[num_nodes-1], "after NOT_SENT on a sync op");
    for (int n = 0; n < int'(num_nodes) - 1; n++) begin
      if (u_ring.syncs[n][1] != previous[n]) begin
        fail($sformatf("node %0d synced again after a broadcast that ended NOT_SENT", n));
      end
    end
    expect_bcast(members_of(2), 16'h00E1, 32'hE1E1_0002);
  endtask

  // A node within NODE_COUNT never answers, and the host's first broadcast on
  // the ring waits for it. The sync op is sent again, one phase at a time,
  // until fail-fast marks the node failed, and the broadcast then goes out as
  // one request. With FAIL_LIMIT 0 no mark comes, and the broadcast ends
  // NOT_SENT after one unanswered sync phase, with nothing broadcast.
  function automatic int sync_phases_of(int host, int node, int from);
    int count;
    count = 0;
    for (int k = from; k < phases.size(); k++) begin
      if (phases[k].host == host && phases[k].node == node && phases[k].op == PktSync) begin
        count++;
      end
    end
    return count;
  endfunction

  // Short phases for the sync stage tests
  localparam int WaitAttempt = 500;
  localparam int WaitRetry = 1;
  localparam int WaitQuarantine = 600;
  localparam int PhaseTime = (WaitRetry + 1) * WaitAttempt + 16;

  // Members of group 0, set by host 1 so that every pair of host 0 is still
  // unsynchronized
  task automatic bcast_wait_setup();
    repeat (QuarantineTime + 32) @(posedge clk);
    for (int n = 0; n < int'(num_nodes); n++) begin
      directed(1, OpWrite, node_t'(n), 16'h8001, 32'h1, CplOk);
    end
    cfg.attempt_time = WaitAttempt;
    cfg.retry_limit = WaitRetry;
    cfg.quarantine_time = WaitQuarantine;
  endtask

  // A host-0 broadcast that ended NOT_SENT carries no data, left no packet on
  // the wire and reached no node
  function automatic void expect_nothing_sent(ticket_t ticket, reg_addr_t addr);
    if (done_has_data[0][int'(ticket)]) begin
      fail("NOT_SENT broadcast completion carries data");
    end
    if (bcast_first_tx >= 0) begin
      fail($sformatf("broadcast packet sent at cycle %0d, the broadcast ended NOT_SENT",
                     bcast_first_tx));
    end
    for (int n = 0; n < int'(num_nodes); n++) begin
      if (u_ring.reg_read(n, addr) != u_ring.reg_init(n, addr)) begin
        fail($sformatf("node %0d applied a broadcast that ended NOT_SENT", n));
      end
    end
  endfunction

  task automatic run_bcast_wait();
    ticket_t ticket;
    int      silent;
    int      first;
    int      span;
    int      bound;
    int      count;

    silent = int'(num_nodes);
    bcast_wait_setup();
    first = phases.size();
    bcast_first_tx = -1;
    if (fail_limit != 0) begin
      bcast_req(0, 0, 16'h00F0, 32'hF0F0_0001, num_nodes, CplOk, num_nodes, ticket);
    end else begin
      bcast_req(0, 0, 16'h00F0, 32'hF0F0_0001, num_nodes, CplNotSent, -1, ticket);
    end
    wait_idle();

    // A sync phase of each node, and up to FAIL_LIMIT + 1 of the silent one,
    // then the broadcast phase
    span  = int'(done_cycle[0][int'(ticket)]) - int'(accept_cycle[0][int'(ticket)]);
    bound = (int'(num_nodes + 1) * int'(fail_limit + 1) + 1) * PhaseTime + 32 + 64;
    count = sync_phases_of(0, silent, first);
    $display("bcast wait: FAIL_LIMIT %0d, ended %0d cycles after acceptance, %0d sync phases to node %0d",
             fail_limit, span, count, silent);
    if (span > bound) begin
      fail($sformatf("broadcast ended %0d cycles after acceptance, bound %0d", span, bound));
    end
    for (int n = 0; n < int'(num_nodes); n++) begin
      if (sync_phases_of(0, n, first) != 1) begin
        fail($sformatf("%0d sync phases to node %0d, which answers", sync_phases_of(0, n, first), n));
      end
    end

    if (fail_limit != 0) begin
      if (count != int'(fail_limit)) begin
        fail($sformatf("%0d sync phases to the silent node, FAIL_LIMIT is %0d", count, fail_limit));
      end
      if (span < int'(fail_limit) * (WaitRetry + 1) * WaitAttempt) begin
        fail($sformatf("broadcast ended %0d cycles after acceptance, before its sync phases", span));
      end
      if (!status.failed[silent]) begin
        fail("the silent node is not marked failed");
      end
      if (status.bcast_map != members_of(0)) begin
        fail($sformatf("acknowledgement map %h, expected %h", status.bcast_map, members_of(0)));
      end
      expect_bcast(members_of(0), 16'h00F0, 32'hF0F0_0001);
    end else begin
      if (count != 1) begin
        fail($sformatf("%0d sync phases to the silent node with FAIL_LIMIT 0", count));
      end
      if (status.failed != '0) begin
        fail($sformatf("nodes %h marked failed with FAIL_LIMIT 0", status.failed));
      end
      expect_nothing_sent(ticket, 16'h00F0);

      // Every later broadcast of the host ends the same way, after one sync
      // phase to the silent node and none to the members, which stay synced
      first = phases.size();
      bcast_req(0, 0, 16'h00F0, 32'hF0F0_0003, num_nodes, CplNotSent, -1, ticket);
      wait_idle();
      if (sync_phases_of(0, silent, first) != 1) begin
        fail($sformatf("%0d sync phases to the silent node in the second broadcast",
                       sync_phases_of(0, silent, first)));
      end
      for (int n = 0; n < int'(num_nodes); n++) begin
        if (sync_phases_of(0, n, first) != 0) begin
          fail($sformatf("node %0d synced again after a broadcast that ended NOT_SENT", n));
        end
      end
      if (bcast_first_tx >= 0) begin
        fail($sformatf("broadcast packet sent at cycle %0d with FAIL_LIMIT 0", bcast_first_tx));
      end

      // the wait ends for good once NODE_COUNT leaves the silent node out
      cfg.node_count = CountW'(num_nodes);
      bcast_req(0, 0, 16'h00F0, 32'hF0F0_0002, num_nodes, CplOk, num_nodes, ticket);
      wait_idle();
      expect_bcast(members_of(0), 16'h00F0, 32'hF0F0_0002);
      return;
    end

    // A node that answers its second sync op: host 2 waits out one phase on
    // node 1 and goes ahead with every member. FAIL_LIMIT 1 would mark node 1
    // failed after that phase.
    if (fail_limit < 2 || num_nodes < 2) begin
      return;
    end
    first = phases.size();
    u_ring.deaf_node = 1;
    bcast_req(2, 0, 16'h00F1, 32'hF1F1_0001, num_nodes, CplOk, num_nodes, ticket);
    while (!events.phase_timeout) begin
      @(posedge clk);
    end
    u_ring.deaf_node = -1;
    wait_idle();
    if (sync_phases_of(2, 1, first) != 2) begin
      fail($sformatf("%0d sync phases to node 1, which answered the second",
                     sync_phases_of(2, 1, first)));
    end
    if (status.failed[1]) begin
      fail("node 1 marked failed after one unanswered sync phase");
    end
    expect_bcast(members_of(0), 16'h00F1, 32'hF1F1_0001);
  endtask

  // ===========================================================================
  // Broadcast sync stage
  // ===========================================================================

  // Phases of broadcasts, counted at their tag allocation
  int unsigned bcast_allocs = 0;

  always @(posedge clk) begin
    if (rst_n && u_dut.alloc_valid && u_dut.u_engine.slot[u_dut.alloc_tag].op == OpBroadcast) begin
      bcast_allocs++;
    end
  end

  // Firmware that clears each new failed mark a set number of cycles after
  // it is raised, as an interrupt handler would. A negative delay stops it.
  int                  clear_delay = -1;
  int unsigned         clear_due        [NumNodes];
  bit                  clear_armed      [NumNodes];
  logic [NumNodes-1:0] isr_failed_q = '0;

  always @(posedge clk) begin
    isr_clear <= '0;
    if (rst_n && clear_delay >= 0) begin
      for (int n = 0; n < NumNodes; n++) begin
        if (status.failed[n] && !isr_failed_q[n]) begin
          clear_armed[n] = 1'b1;
          clear_due[n]   = cycles + clear_delay;
        end
        if (clear_armed[n] && cycles >= clear_due[n]) begin
          isr_clear[n]   <= 1'b1;
          clear_armed[n] = 1'b0;
        end
      end
    end
    isr_failed_q <= status.failed;
  end

  task automatic clear_every_mark();
    failed_clear <= '1;
    @(posedge clk);
    failed_clear <= '0;
    repeat (4) @(posedge clk);
  endtask

  // A reserve of host 1 is accepted at each phase of host 0's broadcast, on
  // the silent node and on a member. The broadcast goes on through its sync
  // stage and completes, host 0's next write follows it, and the reserve
  // completes once the broadcast's last tag has left quarantine. Only
  // requests still to be admitted and due poll reads are held back.
  task automatic run_bcast_reserve();
    ticket_t   bticket;
    ticket_t   rticket;
    ticket_t   wticket;
    word_t     data;
    int        silent;
    int        steps;
    int        node;
    int        first;
    int        span;
    int        gap;
    int        bound;

    silent = int'(num_nodes);
    steps  = int'(num_nodes) + int'(fail_limit) + 1;
    bound  = steps * PhaseTime + 32 + 64;
    bcast_wait_setup();
    for (int step = 1; step <= steps; step++) begin
      for (int target = 0; target < 2; target++) begin
        node = (target == 0) ? silent : 1;
        clear_every_mark();
        data  = 32'hF2F2_0000 + 32'(2 * step + target);
        first = int'(bcast_allocs);
        bcast_req(0, 0, 16'h00F2, data, num_nodes, CplOk, num_nodes, bticket);
        wticket = next_ticket[0];
        submit_write(0, 0, 16'h00F3, ~data);
        while (int'(bcast_allocs) < first + step) begin
          @(posedge clk);
        end
        submit_reserve(1, node_t'(node), rticket);
        wait_idle_within(2 * bound + WaitQuarantine, $sformatf(
                         "reserve of node %0d at phase %0d of the broadcast", node, step));

        span = int'(done_cycle[0][int'(bticket)]) - int'(accept_cycle[0][int'(bticket)]);
        gap  = int'(present_cycle[1][int'(rticket)]) - int'(present_cycle[0][int'(bticket)]);
        $display("reserve of node %0d at phase %0d: broadcast ended after %0d cycles, reserve %0d later",
                 node, step, span, gap);
        if (span > bound) begin
          fail($sformatf("phase %0d: broadcast ended %0d cycles after acceptance, bound %0d",
                         step, span, bound));
        end
        if (gap > WaitQuarantine + 16 + 200 ||
            (accept_cycle[1][int'(rticket)] < done_cycle[0][int'(bticket)] &&
             gap < WaitQuarantine - 48)) begin
          fail($sformatf("phase %0d: reserve of node %0d presented %0d cycles after the broadcast, quarantine %0d",
                         step, node, gap, WaitQuarantine));
        end
        if (done_cycle[0][int'(wticket)] <= done_cycle[0][int'(bticket)]) begin
          fail($sformatf("phase %0d: host 0's write completed ahead of its broadcast", step));
        end
        expect_bcast(members_of(0), 16'h00F2, data);
        directed(1, OpRelease, node_t'(node), 0, 0, CplOk);
      end
    end

    // A poll of host 2 holds no tag between its reads, so the reserve is
    // granted between two of them and the next read ends the poll RESERVED
    poll_req(2, 1, 16'h00F3, 32'hDEAD_BEEF, '1, 20, 200, CplReserved, wticket);
    repeat (4 * TickDiv) @(posedge clk);
    submit_reserve(1, 1, rticket);
    wait_idle_within(30 * TickDiv, "reserve between two poll reads");
    if (done_cycle[2][int'(wticket)] <= done_cycle[1][int'(rticket)] ||
        done_cycle[2][int'(wticket)] > done_cycle[1][int'(rticket)] + 21 * TickDiv) begin
      fail($sformatf("poll ended %0d cycles after the reserve, interval %0d",
                     int'(done_cycle[2][int'(wticket)]) - int'(done_cycle[1][int'(rticket)]),
                     20 * TickDiv));
    end
    directed(1, OpRelease, 1, 0, 0, CplOk);
  endtask

  // Two silent nodes, and firmware clears each failed mark soon after it is
  // raised. A broadcast never goes back to a node it has passed, so it syncs
  // every node once, waiting FAIL_LIMIT phases on each silent one, and is
  // sent. The clear restarts the node's count of timeouts, so the next
  // broadcast waits as long again.
  task automatic run_bcast_clear();
    int      delays[6] = '{0, 1, 3, 8, 300, 1500};
    ticket_t ticket;
    word_t   data;
    int      first;
    int      span;
    int      bound;
    int      count;

    bound = (int'(num_nodes + 2) * int'(fail_limit + 1) + 1) * PhaseTime + 32 + 64;
    bcast_wait_setup();
    for (int i = 0; i < 6; i++) begin
      clear_delay = -1;
      clear_every_mark();
      clear_delay = delays[i];
      for (int b = 0; b < 2; b++) begin
        while (status.failed != '0) begin
          @(posedge clk);
        end
        repeat (clear_delay + 4) @(posedge clk);
        data  = 32'hF4F4_0000 + 32'(2 * i + b);
        first = phases.size();
        bcast_req(0, 0, 16'h00F4, data, num_nodes, CplOk, num_nodes, ticket);
        wait_idle_within(3 * bound, $sformatf("clear after %0d cycles, broadcast %0d",
                                              delays[i], b));
        span = int'(done_cycle[0][int'(ticket)]) - int'(accept_cycle[0][int'(ticket)]);
        $display("clear after %0d cycles, broadcast %0d: ended after %0d cycles, bound %0d",
                 delays[i], b, span, bound);
        if (span > bound) begin
          fail($sformatf("clear after %0d cycles: broadcast ended %0d cycles after acceptance, bound %0d",
                         delays[i], span, bound));
        end
        for (int n = 0; n < int'(num_nodes) + 2; n++) begin
          count = sync_phases_of(0, n, first);
          if (n >= int'(num_nodes) && count != int'(fail_limit)) begin
            fail($sformatf("clear after %0d cycles: %0d sync phases to silent node %0d, FAIL_LIMIT %0d",
                           delays[i], count, n, fail_limit));
          end
          if (n < int'(num_nodes) && count != ((b == 0) ? 1 : 0)) begin
            fail($sformatf("clear after %0d cycles: %0d sync phases to node %0d in broadcast %0d",
                           delays[i], count, n, b));
          end
        end
        expect_bcast(members_of(0), 16'h00F4, data);
      end
    end
    clear_delay = -1;
  endtask

  // A node that answers other hosts holds host 0's queue entry with a write,
  // so it answers host 0's sync ops PENDING. Host 1's reads of the node keep
  // its count of timeouts from reaching FAIL_LIMIT, so it is never marked,
  // and host 0's broadcast ends NOT_SENT after FAIL_LIMIT + 1 sync phases to
  // it with nothing sent. Once the entry is free the next broadcast is sent.
  bit reading = 1'b0;

  task automatic run_bcast_pending();
    host_req_t r;
    ticket_t   ticket;
    word_t     data;
    int        held;
    int        first;
    int        span;
    int        bound;

    held  = 1;
    bound = (int'(num_nodes) + int'(fail_limit) + 1) * PhaseTime + 32 + 64;
    bcast_wait_setup();
    reading = 1'b1;
    fork
      while (reading) begin
        r = '0;
        r.host = 1;
        r.op = OpRead;
        r.node = node_t'(held);
        r.addr = 16'h8000;
        submit(r, int'(CplOk));
        repeat (300) @(posedge clk);
      end
    join_none

    u_ring.busy_node  = held;
    u_ring.busy_delay = 12_000;
    submit_write(0, node_t'(held), 16'h00F5, 32'hF5F5_0001, int'(CplTimeout));
    wait_idle();
    u_ring.busy_node = -1;

    first = phases.size();
    bcast_first_tx = -1;
    data = 32'hF6F6_0001;
    bcast_req(0, 0, 16'h00F6, data, num_nodes, CplNotSent, -1, ticket);
    while (outstanding[0].exists(int'(ticket)) || queued[0].size() > 0 || req_valid[0]) begin
      @(posedge clk);
    end
    reading = 1'b0;
    wait_idle();

    span = int'(done_cycle[0][int'(ticket)]) - int'(accept_cycle[0][int'(ticket)]);
    $display("bcast pending: ended after %0d cycles, %0d sync phases to node %0d, %0d answered PENDING",
             span, sync_phases_of(0, held, first), held, u_ring.sync_pendings);
    if (span > bound) begin
      fail($sformatf("broadcast ended %0d cycles after acceptance, bound %0d", span, bound));
    end
    if (sync_phases_of(0, held, first) != int'(fail_limit) + 1) begin
      fail($sformatf("%0d sync phases to node %0d, FAIL_LIMIT %0d", sync_phases_of(0, held, first),
                     held, fail_limit));
    end
    if (status.failed != '0) begin
      fail($sformatf("nodes %h marked failed though node %0d answers host 1", status.failed, held));
    end
    expect_nothing_sent(ticket, 16'h00F6);

    while (u_ring.entry[held][0].valid) begin
      @(posedge clk);
    end
    data = 32'hF6F6_0002;
    bcast_req(0, 0, 16'h00F6, data, num_nodes, CplOk, num_nodes, ticket);
    wait_idle();
    expect_bcast(members_of(0), 16'h00F6, data);
  endtask

  // NODE_COUNT is read as each next node to sync is chosen. Lowered while
  // the silent node waits, it ends the wait at the end of that phase. Raised
  // to take in a node that was away for 127 broadcasts, the node is synced
  // again first, because the host's pairs of all 64 nodes are unsynchronized
  // after every 64 broadcasts, so the broadcast whose number the node last
  // applied is neither matched nor acknowledged again.
  task automatic run_bcast_count();
    ticket_t ticket;
    word_t   data;
    seq_t    applied_seq;
    int      silent;
    int      last;
    int      first;
    int      start;
    int unsigned syncs_before;

    silent = int'(num_nodes);
    last   = int'(num_nodes) - 1;
    bcast_wait_setup();

    // lowered during the second sync phase to the silent node
    cfg.fail_limit = 4;
    first = phases.size();
    start = int'(bcast_allocs);
    data  = 32'hF7F7_0001;
    bcast_req(0, 0, 16'h00F7, data, num_nodes, CplOk, num_nodes, ticket);
    while (int'(bcast_allocs) < start + int'(num_nodes) + 2) begin
      @(posedge clk);
    end
    cfg.node_count = CountW'(num_nodes);
    wait_idle();
    if (sync_phases_of(0, silent, first) != 2) begin
      fail($sformatf("%0d sync phases to the silent node after NODE_COUNT left it out",
                     sync_phases_of(0, silent, first)));
    end
    if (status.failed != '0) begin
      fail($sformatf("nodes %h marked failed after two timeouts with FAIL_LIMIT 4",
                     status.failed));
    end
    expect_bcast(members_of(0), 16'h00F7, data);
    applied_seq = bcast_last_seq;
    cfg.fail_limit = 4'(fail_limit);

    // The last node applied that broadcast, and leaves the ring and the count
    u_ring.num_nodes = num_nodes - 1;
    cfg.node_count = CountW'(num_nodes - 1);
    for (int i = 0; i < 127; i++) begin
      bcast_req(0, 0, 16'h00F7, 32'hF7F8_0000 + 32'(i), num_nodes - 1, CplOk, num_nodes - 1,
                ticket);
      wait_idle();
    end

    // back on the ring and in the count, for the broadcast that takes its
    // last number again
    u_ring.num_nodes = num_nodes;
    cfg.node_count = CountW'(num_nodes);
    syncs_before = u_ring.syncs[last][0];
    data = 32'hF7F7_0002;
    bcast_req(0, 0, 16'h00F7, data, num_nodes, CplOk, num_nodes, ticket);
    wait_idle();
    if (bcast_last_seq != applied_seq) begin
      fail($sformatf("broadcast number %0d, the node last applied %0d", bcast_last_seq,
                     applied_seq));
    end
    expect_sync(0, node_t'(last), syncs_before, "node added to NODE_COUNT");
    expect_bcast(members_of(0), 16'h00F7, data);
    if (status.bcast_map != members_of(0)) begin
      fail($sformatf("acknowledgement map %h, expected %h", status.bcast_map, members_of(0)));
    end
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    if (!$value$plusargs("nodes=%d", num_nodes)) num_nodes = 4;
    if (!$value$plusargs("quota=%d", quota)) quota = 200;
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 2_000_000;
    if (!$value$plusargs("ready=%d", ready_pct)) ready_pct = 70;
    absent_pct = 0;
    fail_limit = 4;
    allow_errors = 1'b0;

    u_ring.num_nodes = num_nodes;
    case (test_name)
      "basic": begin
      end
      "errors": begin
        u_ring.fwd_error_ppm = 30_000;
        u_ring.ret_error_ppm = 30_000;
        allow_errors = 1'b1;
        fail_limit = 0;
      end
      "reset": begin
        allow_errors = 1'b1;
      end
      "late": begin
        u_ring.late_ppm   = 150_000;
        u_ring.late_delay = AttemptTime + AttemptTime / 2;
      end
      "unserved": begin
        absent_pct = 20;
      end
      "ops", "shared", "poll", "bcast", "unsync", "bcast_sync": begin
      end
      "bcast_absent": begin
        fail_limit = 2;
      end
      "bcast_wait", "bcast_reserve", "bcast_clear", "bcast_pending", "bcast_count": begin
        if (!$value$plusargs("fail_limit=%d", fail_limit)) fail_limit = 2;
        watch_wire = 1'b1;
      end
      "fault_meet": begin
        fail_limit = 1;
        ready_pct = 100;
        check_faults = 1'b1;
      end
      "poll_after_write", "window_busy", "bcast_corrupt", "ring_down", "reserve_bcast", "m8",
          "bcast_short": begin
        watch_wire = 1'b1;
      end
      "throughput": begin
        u_ring.line_delay = 16 + 2 * num_nodes;
      end
      default: begin
        $display("unknown test %s", test_name);
        $display("TEST FAILED");
        $finish;
      end
    endcase

    cfg = '0;
    cfg.attempt_time = AttemptTime;
    cfg.retry_limit = RetryLimit;
    cfg.quarantine_time = QuarantineTime;
    cfg.fail_limit = 4'(fail_limit);
    cfg.rmw_limit = 4;
    cfg.idle_min = 16;
    cfg.flush_len = 4;
    cfg.alpha = 7;
    cfg.delta = 6;
    cfg.down_time = 24'h10_0000;
    cfg.node_count = CountW'(num_nodes);
    if (test_name inside {"bcast_absent", "bcast_wait", "bcast_reserve", "bcast_count"}) begin
      cfg.node_count = CountW'(num_nodes + 1);
    end else if (test_name == "bcast_clear") begin
      cfg.node_count = CountW'(num_nodes + 2);
    end

    repeat (5) @(posedge clk);
    ring_rst_n = 1'b1;
    rst_n = 1'b1;

    case (test_name)
      "ops": run_ops();
      "shared": run_shared_rmw();
      "poll": run_poll();
      "bcast": run_bcast();
      "bcast_absent": run_bcast_absent();
      "fault_meet": run_fault_meet();
      "unsync": run_unsync();
      "bcast_sync": run_bcast_sync();
      "throughput": run_throughput();
      "reset": run_reset();
      "poll_after_write": run_poll_after_write();
      "window_busy": run_window_busy();
      "bcast_corrupt": run_bcast_corrupt();
      "ring_down": run_ring_down();
      "reserve_bcast": run_reserve_bcast();
      "m8": run_m8();
      "bcast_short": run_bcast_short();
      "bcast_wait": run_bcast_wait();
      "bcast_reserve": run_bcast_reserve();
      "bcast_clear": run_bcast_clear();
      "bcast_pending": run_bcast_pending();
      "bcast_count": run_bcast_count();
      default: begin
        run_random();
        wait_idle();
      end
    endcase

    // every tag back to free once quarantine has passed
    repeat (QuarantineTime + 100) @(posedge clk);
    if (status.tags_in_use != 0) begin
      fail($sformatf("%0d tags still in use after the drain", status.tags_in_use));
    end
    foreach (possible[key]) begin
      word_t actual;
      actual = u_ring.reg_read(key / 65536, reg_addr_t'(key % 65536));
      if (!shared_keys.exists(key) && !holds(possible[key], actual)) begin
        fail($sformatf(
             "node %0d addr %h holds %h, expected one of %p",
             key / 65536,
             key % 65536,
             actual,
             possible[key]
             ));
      end
    end
    if (u_ring.double_applied != 0) begin
      fail("a write was applied twice");
    end
    for (int h = 0; h < NumHosts; h++) begin
      if (outstanding[h].size() != 0) begin
        fail($sformatf("host %0d has %0d requests without completion", h, outstanding[h].size()));
      end
    end

    $display("test %s nodes %0d: %0d requests, %0d completions", test_name, num_nodes, accepted,
             completed);
    $display(
        "  codes OK %0d TIMEOUT %0d BUSY %0d NODE_FAILED %0d CONFLICT %0d other %0d",
        code_count[CplOk], code_count[CplTimeout], code_count[CplBusy], code_count[CplNodeFailed],
        code_count[CplConflict],
        completed - code_count[CplOk] - code_count[CplTimeout] - code_count[CplBusy] - code_count[CplNodeFailed] - code_count[CplConflict]);
    $display(
        "  ring: errors %0d+%0d, executed %0d, replays %0d, inserted %0d, unserved %0d, late %0d",
        u_ring.fwd_errors, u_ring.ret_errors, u_ring.executed, u_ring.replays, u_ring.inserted,
        u_ring.unserved, u_ring.late_accesses);
    $display("  controller: retransmits %0d, stale %0d, duplicate %0d, phase timeouts %0d",
             retransmits, stales, duplicates, phase_timeouts);
    if (latency_count > 0) begin
      $display("  completion latency from the last deadline: at most %0d cycles over %0d",
               latency_max, latency_count);
      if (ready_pct == 100 && latency_max > 8) begin
        fail("completion later than 8 cycles after the end of its phase");
      end
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
    $finish;
  end

  // ===========================================================================
  // Tag checks
  // ===========================================================================

  // No tag is allocated within the quarantine time after a controller reset,
  // and a phase that had two attempts on the ring ends in quarantine
  int unsigned reset_end_cycle = 0;
  int          attempts            [NumTags];

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_end_cycle <= cycles;
      for (int t = 0; t < NumTags; t++) begin
        attempts[t] = 0;
      end
    end else begin
      if (u_dut.alloc_valid) begin
        if (cycles - reset_end_cycle < QuarantineTime) begin
          fail($sformatf(
               "tag %0d allocated %0d cycles after a reset",
               u_dut.alloc_tag,
               cycles - reset_end_cycle
               ));
        end
        attempts[u_dut.alloc_tag] = 0;
      end
      if (u_dut.u_engine.take_valid) begin
        attempts[u_dut.u_engine.take_tag]++;
      end
      if (u_dut.evt_valid && u_dut.evt.kind == RxUnserved) begin
        attempts[u_dut.evt.hdr.tag]--;
      end
      if (u_dut.end_valid && attempts[u_dut.end_tag] > 1 && !u_dut.end_quarantine) begin
        fail($sformatf(
             "tag %0d ended after %0d attempts without quarantine",
             u_dut.end_tag,
             attempts[u_dut.end_tag]
             ));
      end
    end
  end

  // ===========================================================================
  // Counters and watchdog
  // ===========================================================================

  // Completion latency from the last deadline, for requests that end there.
  // The phase timeout event follows the deadline by one cycle.

  // A broadcast that sends its sync op again on a new phase ends no request
  // at that deadline. Its tag is then quarantined with the continuation.
  tag_t deadline_tag_q = '0;

  always @(posedge clk) begin
    deadline_tag_q <= u_dut.deadline_tag;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (events.phase_timeout && !(u_dut.u_engine.slot[deadline_tag_q].op == OpBroadcast &&
                                    u_dut.u_engine.slot[deadline_tag_q].cont)) begin
        deadline_cycles.push_back(cycles - 1);
      end
      if (cpl_valid && !presented_q && cpl.code inside {CplTimeout, CplNotSent} &&
          deadline_cycles.size() > 0) begin
        int unsigned latency;
        latency = cycles - deadline_cycles.pop_front();
        latency_count++;
        if (latency > latency_max) begin
          latency_max = latency;
        end
      end
      presented_q <= cpl_valid && !cpl_ready;
    end else begin
      deadline_cycles.delete();
      presented_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    cycles++;
    retransmits += events.retransmit;
    stales += events.stale;
    duplicates += events.duplicate;
    phase_timeouts += events.phase_timeout;
    if (cycles > watchdog) begin
      $display("watchdog: %0d cycles, %0d of %0d requests completed", cycles, completed, accepted);
      $display("TEST FAILED");
      $fatal(1, "watchdog");
    end
  end

endmodule
