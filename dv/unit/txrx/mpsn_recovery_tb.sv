// =============================================================================
// mpsn_recovery_tb.sv : recovery manager timers, fail-fast and resync
// =============================================================================

`timescale 1ns / 1ps

// Tag and node numbers are kept in int loop variables
/* verilator lint_off UNUSEDSIGNAL */

module mpsn_recovery_tb;

  import mpsn_pkg::*;

  localparam int WatchdogCycles = 120000;
  localparam longint ScanLate = 16;
  localparam int RunCycles = 60000;

  // ===========================================================================
  // Clock, reset and device
  // ===========================================================================

  logic                        clk;
  logic                        rst_n;
  logic         [   TimeW-1:0] attempt_time;
  logic         [         3:0] retry_limit;
  logic         [   TimeW-1:0] quarantine_time;
  logic         [         3:0] fail_limit;
  logic         [   TimeW-1:0] down_time;
  logic                        resync;
  logic         [NumNodes-1:0] failed_clear;
  delin_state_e                rx_state;
  logic                        flush;
  logic                        flush_busy;
  logic                        alloc_valid;
  tag_t                        alloc_tag;
  logic                        end_valid;
  tag_t                        end_tag;
  logic                        end_quarantine;
  logic                        deadline_valid;
  tag_t                        deadline_tag;
  logic                        deadline_last;
  logic                        release_valid;
  tag_t                        release_tag;
  logic                        result_valid;
  node_t                       result_node;
  logic                        result_timeout;
  logic         [NumNodes-1:0] failed;
  logic                        ring_up;
  logic                        ring_down;
  logic                        resyncing;

  initial clk = 1'b0;
  always #1.111 clk = ~clk;

  mpsn_recovery dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .attempt_time_i   (attempt_time),
      .retry_limit_i    (retry_limit),
      .quarantine_time_i(quarantine_time),
      .fail_limit_i     (fail_limit),
      .down_time_i      (down_time),
      .resync_i         (resync),
      .failed_clear_i   (failed_clear),
      .rx_state_i       (rx_state),
      .flush_o          (flush),
      .flush_busy_i     (flush_busy),
      .alloc_valid_i    (alloc_valid),
      .alloc_tag_i      (alloc_tag),
      .end_valid_i      (end_valid),
      .end_tag_i        (end_tag),
      .end_quarantine_i (end_quarantine),
      .deadline_valid_o (deadline_valid),
      .deadline_tag_o   (deadline_tag),
      .deadline_last_o  (deadline_last),
      .release_valid_o  (release_valid),
      .release_tag_o    (release_tag),
      .result_valid_i   (result_valid),
      .result_node_i    (result_node),
      .result_timeout_i (result_timeout),
      .failed_o         (failed),
      .ring_up_o        (ring_up),
      .ring_down_o      (ring_down),
      .resync_o         (resyncing)
  );

  int errors;
  bit trace;
  int cycle;

  function automatic void fail(string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
  endfunction

  // ===========================================================================
  // Tag model
  // ===========================================================================

  typedef enum int {
    ModelFree,
    ModelWaiting,
    ModelQuarantine
  } model_state_e;

  model_state_e m_state        [NumTags];
  longint       m_t0           [NumTags];
  longint       m_period       [NumTags];
  int           m_retries      [NumTags];
  int           m_next_k       [NumTags];
  longint       m_release_at   [NumTags];
  longint       m_end_plan     [NumTags];
  longint       m_prev_pulse   [NumTags];
  longint       m_end_at       [NumTags];
  int           deadlines_seen;
  int           last_seen;
  int           releases_seen;
  int           early_ends;
  int           reallocs;
  int           worst_late;

  function automatic longint due_at(int t);
    return m_t0[t] + longint'(m_next_k[t]) * m_period[t];
  endfunction

  // The scan visits a tag once in 16 cycles, two cycles after the phase
  // starts at the earliest, so with ATTEMPT_TIME below 16 a tag's deadlines
  // come one per visit
  function automatic longint latest_at(int t);
    longint d;
    d = due_at(t);
    if (m_prev_pulse[t] > d) d = m_prev_pulse[t];
    if (m_t0[t] + 2 > d) d = m_t0[t] + 2;
    return d + ScanLate;
  endfunction

  function automatic longint release_latest(int t);
    return ((m_release_at[t] > m_end_at[t] + 2) ? m_release_at[t] : m_end_at[t] + 2) + ScanLate;
  endfunction

  // Observed outputs in cycle c, against the times fixed at allocation
  function automatic void check_timers(longint now);
    if (trace && deadline_valid) begin
      $display("TRACE   [%0d] deadline tag %0d last %0b", now, deadline_tag, deadline_last);
    end
    if (deadline_valid) begin
      int t;
      t = int'(deadline_tag);
      deadlines_seen++;
      if (m_state[t] != ModelWaiting || m_next_k[t] > m_retries[t] + 1) begin
        fail($sformatf("deadline for tag %0d, which is not waiting", t));
      end else begin
        longint d;
        d = due_at(t);
        if (now <= d || now > latest_at(t)) begin
          fail($sformatf("tag %0d deadline %0d at %0d, due %0d", t, m_next_k[t], now, d));
        end
        if (now - d > longint'(worst_late)) worst_late = int'(now - d);
        if (deadline_last != (m_next_k[t] == m_retries[t] + 1)) begin
          fail($sformatf("tag %0d deadline %0d last flag %0b", t, m_next_k[t], deadline_last));
        end
        last_seen += deadline_last;
        m_next_k[t]++;
        m_prev_pulse[t] = now;
      end
    end
    if (release_valid) begin
      int t;
      t = int'(release_tag);
      releases_seen++;
      if (m_state[t] != ModelQuarantine) begin
        fail($sformatf("release of tag %0d, which is not quarantined", t));
      end else begin
        if (now <= m_release_at[t] || now > release_latest(t)) begin
          fail($sformatf("tag %0d released at %0d, due %0d", t, now, m_release_at[t]));
        end
        m_state[t] = ModelFree;
      end
    end
    if (deadline_valid && release_valid) fail("deadline and release in one cycle");

    // Nothing missed
    foreach (m_state[t]) begin
      if (m_state[t] == ModelWaiting && m_next_k[t] <= m_retries[t] + 1 && now > latest_at(t)) begin
        fail($sformatf("tag %0d deadline %0d missed, due %0d", t, m_next_k[t], due_at(t)));
        m_next_k[t]++;
      end
      if (m_state[t] == ModelQuarantine && now > release_latest(t)) begin
        fail($sformatf("tag %0d release missed, due %0d", t, m_release_at[t]));
        m_state[t] = ModelFree;
      end
    end
  endfunction

  // Engine stand-in: drives at most one allocation and one end per cycle
  function automatic void drive_engine(longint now);
    int ended;
    alloc_valid = 1'b0;
    end_valid = 1'b0;
    end_quarantine = 1'b0;
    ended = -1;

    // The last deadline ends the phase in the same cycle, as the engine does
    if (deadline_valid && deadline_last) begin
      ended = int'(deadline_tag);
    end else begin
      foreach (m_state[t]) begin
        if (ended < 0 && m_state[t] == ModelWaiting && now >= m_end_plan[t]) begin
          ended = t;
          early_ends++;
        end
      end
    end
    if (ended >= 0) begin
      if (trace) $display("TRACE   [%0d] end tag %0d", now, ended);
      end_valid = 1'b1;
      end_tag = tag_t'(ended);
      end_quarantine = ($urandom_range(0, 2) != 0);
      if (end_quarantine) begin
        m_state[ended] = ModelQuarantine;
        m_release_at[ended] = now + longint'(quarantine_time);
        m_end_at[ended] = now;
      end else begin
        m_state[ended] = ModelFree;
      end
    end

    if ($urandom_range(0, 5) == 0) begin
      int pick;
      pick = -1;
      // A new phase may start on the tag that ends in this cycle
      if (ended >= 0 && !end_quarantine && $urandom_range(0, 1) == 0) begin
        pick = ended;
        reallocs++;
      end else begin
        foreach (m_state[t]) if (pick < 0 && m_state[t] == ModelFree && t != ended) pick = t;
      end
      if (pick >= 0) begin
        if (trace) $display("TRACE   [%0d] alloc tag %0d", now, pick);
        alloc_valid = 1'b1;
        alloc_tag = tag_t'(pick);
        m_state[pick] = ModelWaiting;
        m_t0[pick] = now;
        m_period[pick] = longint'(attempt_time);
        m_retries[pick] = int'(retry_limit);
        m_next_k[pick] = 1;
        m_prev_pulse[pick] = now;
        // Some phases end early on an answer, some run to the last deadline
        if ($urandom_range(0, 2) == 0) begin
          m_end_plan[pick] = now +
              longint'($urandom_range(1, (int'(retry_limit) + 1) * int'(attempt_time) + 4));
        end else begin
          m_end_plan[pick] = 64'h7fff_ffff_ffff;
        end
      end
    end
  endfunction

  // ===========================================================================
  // Fail-fast model
  // ===========================================================================

  int                m_strikes  [NumNodes];
  bit [NumNodes-1:0] m_failed;
  int                marks_seen;

  function automatic void drive_results();
    result_valid = ($urandom_range(0, 3) == 0);
    result_node = node_t'($urandom_range(0, 7));
    result_timeout = ($urandom_range(0, 3) != 0);
    failed_clear = '0;
    if ($urandom_range(0, 40) == 0) failed_clear[$urandom_range(0, 7)] = 1'b1;
  endfunction

  // Applied at the edge that takes the inputs, a clear winning over a result
  function automatic void model_results();
    for (int n = 0; n < NumNodes; n++) begin
      if (failed_clear[n]) begin
        m_strikes[n] = 0;
        m_failed[n]  = 0;
      end else if (result_valid && int'(result_node) == n) begin
        if (result_timeout) begin
          m_strikes[n] = (m_strikes[n] == 15) ? 15 : m_strikes[n] + 1;
          if (fail_limit != 0 && m_strikes[n] >= int'(fail_limit)) begin
            if (!m_failed[n]) marks_seen++;
            m_failed[n] = 1;
          end
        end else begin
          m_strikes[n] = 0;
        end
      end
    end
  endfunction

  // ===========================================================================
  // Resynchronization model
  // ===========================================================================

  int     flush_left;
  longint flush_at;
  longint sync_since;
  longint unsync_since;
  bit     resync_request;
  bit     bump_attempt;
  int     flushes_seen;
  int     downs_seen;
  bit     down_seen_this;

  function automatic void check_resync(longint now);
    if (ring_up && ring_down) fail("ring up and down together");
    if (flush) begin
      flushes_seen++;
      flush_at = now;
      down_seen_this = 0;
      if (ring_up) fail("ring up while a flush starts");
    end
    if (ring_down && !down_seen_this) begin
      down_seen_this = 1;
      downs_seen++;
      if (now < flush_at + longint'(down_time) || now > flush_at + longint'(down_time) + 2) begin
        fail($sformatf("ring down at %0d, flush at %0d, DOWN_TIME %0d", now, flush_at, down_time));
      end
      if (sync_since <= flush_at + longint'(down_time) && rx_state == DelinSync) begin
        fail("ring down although the receiver was in SYNC in time");
      end
    end
    if (ring_up && rx_state != DelinSync && unsync_since >= 0 && now > unsync_since + 1) begin
      fail("ring up while the receiver is out of SYNC");
    end
    if (resyncing != !ring_up) fail("resync status differs from ring_up");
  endfunction

  // ===========================================================================
  // Cycle loop
  // ===========================================================================

  longint c;
  bit     rx_sync_want;

  task automatic step();
    @(negedge clk);
    cycle++;
    c++;
    if (cycle > WatchdogCycles) begin
      $display("ERROR   watchdog expired");
      $display("TEST FAILED");
      $fatal(1, "watchdog");
    end

    // Outputs of cycle c
    check_timers(c);
    check_resync(c);
    if (failed !== m_failed) fail($sformatf("failed %016h, model %016h", failed, m_failed));

    // Transmitter stand-in: busy from the cycle after the pulse
    if (flush) flush_left = $urandom_range(16, 80);
    else if (flush_left > 0) flush_left--;
    flush_busy = (flush_left > 0);

    // Inputs of cycle c
    if (bump_attempt) attempt_time = attempt_time + 24'd5;
    bump_attempt = 0;
    drive_engine(c);
    drive_results();
    model_results();
    resync = resync_request;
    resync_request = 0;
    rx_state = rx_sync_want ? DelinSync : DelinPresync;
    if (rx_state == DelinSync && sync_since < 0) sync_since = c;
    if (rx_state != DelinSync) sync_since = -1;
    if (rx_state != DelinSync && unsync_since < 0) unsync_since = c;
    if (rx_state == DelinSync) unsync_since = -1;
  endtask

  task automatic ring_check_up(int limit, string what);
    int n;
    n = 0;
    while (!ring_up && n < limit) begin
      step();
      n++;
    end
    if (!ring_up) fail($sformatf("%s: ring not up after %0d cycles", what, n));
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    trace = $test$plusargs("trace");
    c = -1;
    deadlines_seen = 0;
    last_seen = 0;
    releases_seen = 0;
    early_ends = 0;
    reallocs = 0;
    worst_late = 0;
    marks_seen = 0;
    flushes_seen = 0;
    downs_seen = 0;
    down_seen_this = 0;
    flush_left = 0;
    flush_at = 0;
    sync_since = -1;
    unsync_since = -1;
    resync_request = 0;
    bump_attempt = 0;
    foreach (m_state[t]) m_state[t] = ModelFree;
    foreach (m_strikes[n]) m_strikes[n] = 0;
    m_failed = '0;
    attempt_time = 24'd40;
    retry_limit = 4'd3;
    quarantine_time = 24'd90;
    fail_limit = 4'd3;
    down_time = 24'd300;
    resync = 1'b0;
    failed_clear = '0;
    rx_state = DelinHunt;
    rx_sync_want = 0;
    flush_busy = 1'b0;
    alloc_valid = 1'b0;
    alloc_tag = '0;
    end_valid = 1'b0;
    end_tag = '0;
    end_quarantine = 1'b0;
    result_valid = 1'b0;
    result_node = '0;
    result_timeout = 1'b0;
    rst_n = 1'b0;

    repeat (4) @(negedge clk);
    if (ring_up || flush || deadline_valid || release_valid || ring_down) begin
      fail("outputs active in reset");
    end

    // Released just after an edge, so the first cycle runs with inputs set
    @(posedge clk);
    #0.2;
    rst_n = 1'b1;
    c = -1;

    // A flush starts the ring after reset, and ring_up waits for SYNC
    step();
    step();
    if (flushes_seen != 1) fail("no flush in the first two cycles after reset");
    repeat (120) step();
    if (ring_up) fail("ring up before SYNC");
    rx_sync_want = 1;
    ring_check_up(90, "after reset");

    // Timers under changing settings, with resyncs in between
    for (int round = 0; round < 6; round++) begin
      // Settings change after an edge, so the model and the device agree
      @(posedge clk);
      #0.1;
      case (round)
        0: begin
          attempt_time = 24'd40;
          retry_limit = 4'd3;
          quarantine_time = 24'd90;
        end
        1: begin
          attempt_time = 24'd17;
          retry_limit = 4'd0;
          quarantine_time = 24'd0;
        end
        2: begin
          attempt_time = 24'd200;
          retry_limit = 4'd7;
          quarantine_time = 24'd500;
        end
        3: begin
          attempt_time = 24'd3;
          retry_limit = 4'd2;
          quarantine_time = 24'd5;
        end
        4: begin
          attempt_time = 24'd0;
          retry_limit = 4'd1;
          quarantine_time = 24'd1;
          fail_limit = 4'd0;
        end
        default: begin
          attempt_time = 24'd64;
          retry_limit = 4'd15;
          quarantine_time = 24'd33;
          fail_limit = 4'd1;
        end
      endcase
      for (int i = 0; i < RunCycles / 6; i++) begin
        step();
        // Settings change under running phases, which keep their own
        if (i == RunCycles / 12) bump_attempt = 1;
      end

      // Receiver loses SYNC while up
      rx_sync_want = 0;
      step();
      step();
      if (ring_up) fail("ring still up after the receiver left SYNC");
      repeat ($urandom_range(10, 60)) step();
      rx_sync_want = 1;
      ring_check_up(100, "after SYNC loss");

      // Firmware resync request
      resync_request = 1;
      step();
      step();
      step();
      if (ring_up) fail("ring still up after a resync request");
      ring_check_up(100, "after resync request");
    end

    // Ring down and back
    rx_sync_want = 0;
    repeat (3) step();
    repeat (int'(down_time) + 20) step();
    if (!ring_down) fail("ring not down after DOWN_TIME without SYNC");
    rx_sync_want = 1;
    ring_check_up(10, "after ring down");
    step();
    if (ring_down) fail("ring_down still set after SYNC returned");

    // Reset in mid-traffic, with an allocation in the first cycle after it
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    if (ring_up || flush || deadline_valid || release_valid || ring_down || failed != '0) begin
      fail("outputs active in a reset under traffic");
    end
    foreach (m_state[t]) m_state[t] = ModelFree;
    foreach (m_strikes[n]) m_strikes[n] = 0;
    m_failed = '0;
    flush_left = 0;
    flushes_seen = 0;
    @(posedge clk);
    #0.1;
    attempt_time = 24'd40;
    retry_limit = 4'd2;
    quarantine_time = 24'd30;
    fail_limit = 4'd2;
    rst_n = 1'b1;
    step();
    if (!alloc_valid) begin
      alloc_valid = 1'b1;
      alloc_tag = 4'd9;
      m_state[9] = ModelWaiting;
      m_t0[9] = c;
      m_period[9] = longint'(attempt_time);
      m_retries[9] = int'(retry_limit);
      m_next_k[9] = 1;
      m_prev_pulse[9] = c;
      m_end_plan[9] = 64'h7fff_ffff_ffff;
    end
    step();
    if (flushes_seen != 1) fail("no flush in the first two cycles after a reset under traffic");
    ring_check_up(200, "after a reset under traffic");
    repeat (2000) step();

    // A flush longer than DOWN_TIME with the receiver in SYNC is not a ring down
    @(posedge clk);
    #0.1;
    down_time = 24'd10;
    repeat (4) begin
      resync_request = 1;
      step();
      step();
      if (ring_up) fail("ring still up after a resync request");
      ring_check_up(100, "after a long flush");
      if (ring_down) fail("ring down while the receiver stayed in SYNC");
    end

    // Drain and count
    @(posedge clk);
    #0.1;
    attempt_time = 24'd10;
    quarantine_time = 24'd10;
    repeat (4000) step();

    $display("NOTE    deadlines %0d, last %0d, releases %0d, early ends %0d, same-cycle reuse %0d",
             deadlines_seen, last_seen, releases_seen, early_ends, reallocs);
    $display("NOTE    nodes marked %0d, flushes %0d, ring down %0d, latest deadline %0d cycles",
             marks_seen, flushes_seen, downs_seen, worst_late);
    if (deadlines_seen == 0 || last_seen == 0 || releases_seen == 0 || early_ends == 0 ||
        reallocs == 0 || marks_seen == 0 || downs_seen == 0) begin
      fail("a case was not exercised");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $error("%0d errors", errors);
    end
    $finish;
  end

endmodule

/* verilator lint_on UNUSEDSIGNAL */
