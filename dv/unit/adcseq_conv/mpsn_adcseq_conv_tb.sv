// =============================================================================
// mpsn_adcseq_conv_tb.sv : Converter controller against a converter model
// =============================================================================

`timescale 1ns / 1ps

module mpsn_adcseq_conv_tb;

  import mpsn_adcseq_pkg::*;

  localparam int unsigned MuxW = 5;
  localparam int unsigned AdcW = 12;
  localparam int LockDepth = 6;
  localparam int SegmentCycles = 6000;
  localparam int DrainCycles = 4000;
  localparam int WatchdogCycles = 600000;
  localparam int EventLatency = 3;

  typedef logic [MuxW-1:0] sel_t;
  typedef logic [AdcW-1:0] data_t;

  // ===========================================================================
  // Clock, reset and device
  // ===========================================================================

  logic    clk;
  logic    rst_n;
  cycles_t settle;
  cycles_t conv_min;
  cycles_t conv_max;
  fail_t   fail_limit;
  share_t  lock_share;
  logic    restart;
  logic    safe_valid;
  job_t    safe_job;
  logic    safe_pop;
  logic    lock_valid;
  job_t    lock_job;
  logic    lock_pop;
  sel_t    sel;
  logic    start;
  logic    abort;
  logic    eoc;
  data_t   data;
  logic    res_valid;
  result_t res;
  logic    res_pop;
  logic    timeout;
  logic    spurious;
  logic    failed_enter;
  logic    failed;
  logic    busy;

  initial clk = 1'b0;
  always #1.111 clk = ~clk;

  mpsn_adcseq_conv #(
      .MuxW(MuxW),
      .AdcW(AdcW)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .settle_i      (settle),
      .conv_min_i    (conv_min),
      .conv_max_i    (conv_max),
      .fail_limit_i  (fail_limit),
      .lock_share_i  (lock_share),
      .restart_i     (restart),
      .safe_valid_i  (safe_valid),
      .safe_job_i    (safe_job),
      .safe_pop_o    (safe_pop),
      .lock_valid_i  (lock_valid),
      .lock_job_i    (lock_job),
      .lock_pop_o    (lock_pop),
      .sel_o         (sel),
      .start_o       (start),
      .abort_o       (abort),
      .eoc_i         (eoc),
      .data_i        (data),
      .res_valid_o   (res_valid),
      .res_o         (res),
      .res_pop_i     (res_pop),
      .timeout_o     (timeout),
      .spurious_o    (spurious),
      .failed_enter_o(failed_enter),
      .failed_o      (failed),
      .busy_o        (busy)
  );

  int cycle;

  task automatic fail(string msg);
    $display("ERROR: [cycle %0d] %s", cycle, msg);
    $fatal(1, "check failed");
  endtask

  // ===========================================================================
  // Scenario counts
  // ===========================================================================

  int takes_safe;
  int takes_lock;
  int safe_over_lock;
  int lock_over_safe;
  int settle_starts;
  int same_sel_starts;
  int avg_jobs        [4];
  int early_ends;
  int timeouts;
  int stray_idle;
  int stray_quiet;
  int failed_entries;
  int drains;
  int restarts;
  int restarts_idle;
  int waits;
  int results;
  int good_results;
  int resets;

  // ===========================================================================
  // Reference model of the controller rules
  // ===========================================================================

  typedef struct {
    result_t value;
    int      ready;
    int      free;
    bit      held;
  } expect_t;

  // Conversion in progress and abort
  bit      c_active;
  int      c_start;
  int      abort_due;

  // Quiet period, failure count and FAILED
  bit      q_quiet;
  int      q_count;
  int      f_count;
  bit      f_failed;
  int      share;

  // Job held, from its take until its result is in the register
  bit      h_valid;
  job_t    h_job;
  int      h_take;
  bit      h_changed;
  int      h_sel_cycle;
  bit      h_started;
  bit      h_ended;
  int      h_done;
  int      h_sum;
  int      h_last_end;

  // Converter use after the end of the previous job
  bit      use_pending;
  int      use_base;

  // Results and event causes
  expect_t expected      [$];
  int      cause_timeout [$];
  int      cause_spurious[$];
  int      cause_failed  [$];
  bit      prev_valid;
  bit      prev_pop;
  result_t prev_res;
  sel_t    prev_sel;
  int      offered_for;

  function automatic int count_of(avg_t avg);
    return 1 << avg;
  endfunction

  function automatic sel_t mux_of(job_t job);
    return sel_t'(job.mux);
  endfunction

  task automatic model_reset();
    c_active    = 0;
    abort_due   = -1;
    q_quiet     = 1;
    q_count     = 1;
    f_count     = 0;
    f_failed    = 0;
    share       = 0;
    h_valid     = 0;
    use_pending = 0;
    prev_valid  = 0;
    prev_pop    = 0;
    prev_sel    = '0;
    offered_for = 0;
    expected.delete();
    cause_timeout.delete();
    cause_spurious.delete();
    cause_failed.delete();
  endtask

  task automatic push_result(job_t job, bit error, int mean, bit held);
    expect_t entry;
    entry.value.who   = job.who;
    entry.value.src   = job.src;
    entry.value.error = error;
    entry.value.mean  = error ? '0 : sample_t'(mean);
    entry.ready       = cycle;
    entry.free        = -1;
    entry.held        = held;
    expected.push_back(entry);
    if (res_valid) begin
      waits++;
    end
  endtask

  task automatic match_pulse(logic pulse, ref int causes[$], input string name);
    if (pulse) begin
      if (causes.size() == 0) begin
        fail($sformatf("%s pulse without a cause", name));
      end
      void'(causes.pop_front());
    end
    if (causes.size() != 0 && cycle - causes[0] > EventLatency) begin
      fail($sformatf("%s of cycle %0d not pulsed in time", name, causes[0]));
    end
  endtask

  // Results: held until popped, in job-end order, each within two cycles of
  // its end or of the register becoming free
  task automatic check_results();
    bit fresh;
    if (prev_valid && !prev_pop && (!res_valid || res !== prev_res)) begin
      fail("result register changed before it was taken");
    end
    fresh = res_valid && (!prev_valid || prev_pop);
    if (fresh) begin
      if (expected.size() == 0) begin
        fail($sformatf("unexpected result who %h src %0d", res.who, res.src));
      end
      if (cycle <= expected[0].ready) begin
        fail("result in the cycle of its own end");
      end
      if (res !== expected[0].value) begin
        fail($sformatf(
             "result who %h src %0d error %b mean %0d, expected who %h src %0d error %b mean %0d",
             res.who,
             res.src,
             res.error,
             res.mean,
             expected[0].value.who,
             expected[0].value.src,
             expected[0].value.error,
             expected[0].value.mean
             ));
      end
      if (expected[0].held) begin
        h_valid = 0;
      end
      results++;
      good_results += int'(!res.error);
      void'(expected.pop_front());
    end
    if (expected.size() != 0) begin
      if (expected[0].free < 0 && !res_valid && cycle >= expected[0].ready) begin
        expected[0].free = cycle;
      end
      if (expected[0].free >= 0 && cycle > expected[0].free + 2) begin
        fail($sformatf("result of the job ended in cycle %0d missing", expected[0].ready));
      end
    end
    if (res_pop && !res_valid) begin
      fail("testbench popped an empty register");
    end
  endtask

  // Takes: job choice, no take while a job is held, quiet or in the abort
  // cycle's wake, and drains at FAILED
  task automatic check_takes();
    job_t job;
    bit   lock_expected;
    if (safe_pop && lock_pop) begin
      fail("both sources taken in one cycle");
    end
    if ((safe_pop && !safe_valid) || (lock_pop && !lock_valid)) begin
      fail("take of a source that offers nothing");
    end
    if (!safe_pop && !lock_pop) begin
      return;
    end
    if (f_failed || !(safe_valid && lock_valid)) begin
      lock_expected = !safe_valid;
    end else begin
      lock_expected = share < int'(lock_share);
    end
    if (lock_pop != lock_expected) begin
      fail($sformatf(
           "took %s with safety %b lock %b, %0d lock jobs since safety, LOCK_SHARE %0d, FAILED %b",
           lock_pop ? "lock" : "safety",
           safe_valid,
           lock_valid,
           share,
           lock_share,
           f_failed
           ));
    end
    if (safe_valid && lock_valid) begin
      safe_over_lock += int'(safe_pop);
      lock_over_safe += int'(lock_pop);
    end
    takes_safe += int'(safe_pop);
    takes_lock += int'(lock_pop);
    share = safe_pop ? 0 : ((share < 255) ? share + 1 : share);
    job   = safe_pop ? safe_job : lock_job;
    if (h_valid) begin
      fail("job taken while the previous one has not ended");
    end
    if (f_failed) begin
      if (res_valid) begin
        fail("job drained at FAILED into a full result register");
      end
      push_result(job, 1'b1, 0, 1'b0);
      drains++;
      return;
    end
    if (q_quiet) begin
      fail("job picked while quiet");
    end
    h_valid     = 1;
    h_job       = job;
    h_take      = cycle;
    h_changed   = mux_of(job) != sel;
    h_sel_cycle = -1;
    h_started   = 0;
    h_ended     = 0;
    h_done      = 0;
    h_sum       = 0;
  endtask

  // Select: moves only to a new job's input, before its first start
  task automatic check_select();
    if (sel == prev_sel) begin
      return;
    end
    if (!h_valid || h_started || !h_changed || h_sel_cycle >= 0 || sel != mux_of(h_job)) begin
      fail($sformatf("select moved from %0d to %0d outside a new job", prev_sel, sel));
    end
    h_sel_cycle = cycle;
  endtask

  task automatic check_start();
    int deadline;
    if (!start) begin
      return;
    end
    if (!h_valid || h_ended) begin
      fail("start without a job in progress");
    end
    if (c_active) begin
      fail($sformatf("start while the conversion of cycle %0d is in progress", c_start));
    end
    if (q_quiet) begin
      fail("start in a quiet period");
    end
    if (f_failed) begin
      fail("start at FAILED");
    end
    if (sel != mux_of(h_job)) begin
      fail($sformatf("start with select %0d, job input %0d", sel, mux_of(h_job)));
    end
    if (!h_started) begin
      if (h_changed) begin
        if (cycle != h_sel_cycle + int'(settle)) begin
          fail($sformatf(
               "first start %0d cycles after the select change, SETTLE %0d",
               cycle - h_sel_cycle,
               settle
               ));
        end
        settle_starts += int'(settle != 0);
        same_sel_starts += int'(settle == 0);
      end else begin
        if (cycle > h_take + 2) begin
          fail($sformatf("start %0d cycles after the take, select kept", cycle - h_take));
        end
        same_sel_starts++;
      end
      if (use_pending) begin
        deadline = use_base + 3 + (h_changed ? int'(settle) : 0);
        if (cycle > deadline) begin
          fail($sformatf("start %0d cycles after the previous job's end", cycle - use_base));
        end
      end
    end else if (cycle > h_last_end + 2) begin
      fail($sformatf("conversion started %0d cycles after the previous end", cycle - h_last_end));
    end
    use_pending = 0;
    h_started   = 1;
    c_active    = 1;
    c_start     = cycle;
  endtask

  // Starts that should have come by now
  task automatic check_progress();
    if (h_valid && !h_ended && !c_active) begin
      if (h_started && cycle > h_last_end + 2) begin
        fail("next conversion of the job missing");
      end
      if (!h_started && h_changed && h_sel_cycle < 0 && cycle > h_take + 2) begin
        fail("select not changed for the new job");
      end
      if (!h_started && h_changed && h_sel_cycle >= 0 && cycle > h_sel_cycle + int'(settle)) begin
        fail("first start missing after settling");
      end
      if (!h_started && !h_changed && cycle > h_take + 2) begin
        fail("first start missing with an unchanged select");
      end
    end
    if (use_pending && !h_valid && cycle > use_base + 3) begin
      fail("waiting job not taken after the previous job's end");
    end
    if ((safe_valid || lock_valid) && !safe_pop && !lock_pop && !h_valid && !q_quiet &&
        !(f_failed && res_valid)) begin
      offered_for++;
      if (offered_for > 3) begin
        fail("offered job not taken by a free controller");
      end
    end else begin
      offered_for = 0;
    end
  endtask

  // One cycle of the rules, from the values of the cycle this edge ends
  task automatic model_cycle();
    bit good;
    bit early;
    bit timed_out;
    bit stray;
    bit failure;
    bit restart_taken;
    int d;

    check_results();
    if (busy !== ((h_valid && cycle > h_take) || res_valid)) begin
      fail($sformatf("busy %b, expected %b", busy, (h_valid && cycle > h_take) || res_valid));
    end
    if (failed !== f_failed) begin
      fail($sformatf("FAILED status %b, expected %b", failed, f_failed));
    end
    check_select();
    check_takes();
    check_start();
    if (abort !== (cycle == abort_due)) begin
      fail($sformatf(
           "abort %b, expected %b (due in cycle %0d)", abort, cycle == abort_due, abort_due));
    end

    // End of conversion and timeout
    d         = cycle - c_start;
    good      = c_active && eoc && d >= int'(conv_min);
    early     = c_active && eoc && d < int'(conv_min);
    timed_out = c_active && !eoc && d >= int'(conv_max);
    stray     = eoc && !c_active;
    failure   = early || timed_out || (stray && q_quiet);
    if (good) begin
      c_active = 0;
      h_sum += int'(data);
      h_done++;
      h_last_end = cycle;
      if (h_done == count_of(h_job.avg)) begin
        push_result(h_job, 1'b0, (h_sum + count_of(h_job.avg) / 2) >> h_job.avg, 1'b1);
        h_ended = 1;
        avg_jobs[h_job.avg]++;
        use_pending = (safe_valid || lock_valid) && !res_valid;
        use_base = cycle;
      end
    end
    if (early || timed_out) begin
      c_active = 0;
      push_result(h_job, 1'b1, 0, 1'b1);
      h_ended = 1;
    end
    if (timed_out) begin
      abort_due = cycle + 1;
      cause_timeout.push_back(cycle);
      timeouts++;
    end
    if (early || stray) begin
      cause_spurious.push_back(cycle);
    end
    early_ends += int'(early);
    stray_quiet += int'(stray && q_quiet);
    stray_idle += int'(stray && !q_quiet);

    // Failure count, FAILED and restart
    restart_taken = restart && f_failed;
    restarts += int'(restart_taken);
    restarts_idle += int'(restart && !f_failed);
    if (restart_taken) begin
      f_count  = 0;
      f_failed = 0;
    end else if (good) begin
      f_count = 0;
    end else if (failure) begin
      f_count = (f_count < 255) ? f_count + 1 : f_count;
      if (!f_failed && f_count >= int'(fail_limit)) begin
        f_failed = 1;
        cause_failed.push_back(cycle);
        failed_entries++;
      end
    end

    // Quiet period, from the cycle after its cause
    if (early || (stray && q_quiet) || restart_taken || cycle == abort_due) begin
      q_quiet = 1;
      q_count = 1;
    end else if (q_quiet) begin
      if (q_count >= int'(conv_max)) begin
        q_quiet = 0;
      end else begin
        q_count++;
      end
    end

    match_pulse(timeout, cause_timeout, "TIMEOUT");
    match_pulse(spurious, cause_spurious, "SPURIOUS");
    match_pulse(failed_enter, cause_failed, "FAILED event");
    check_progress();

    prev_valid = res_valid;
    prev_pop   = res_pop;
    prev_res   = res;
    prev_sel   = sel;
  endtask

  // ===========================================================================
  // Converter model
  // ===========================================================================

  typedef enum int {
    ActGood,
    ActEarly,
    ActSilent,
    ActLate,
    ActIgnore
  } act_e;

  typedef struct {
    int    at;
    data_t value;
  } end_t;

  end_t ends              [$];
  int   weight            [5];
  int   stray_per_mille;
  int   pop_per_mille;
  int   safe_per_mille;
  int   lock_per_mille;
  int   restart_per_mille;
  bit   traffic;

  function automatic data_t sample_value();
    int pick;
    pick = $urandom_range(99);
    if (pick < 5) begin
      return '0;
    end else if (pick < 10) begin
      return '1;
    end
    return data_t'($urandom);
  endfunction

  function automatic act_e pick_act();
    int total;
    int pick;
    total = 0;
    for (int a = 0; a < 5; a++) begin
      total += weight[a];
    end
    pick = $urandom_range(total - 1);
    for (int a = 0; a < 5; a++) begin
      if (pick < weight[a]) begin
        return act_e'(a);
      end
      pick -= weight[a];
    end
    return ActGood;
  endfunction

  task automatic schedule_end(int at);
    end_t entry;
    entry.at    = at;
    entry.value = sample_value();
    ends.push_back(entry);
  endtask

  // Plans the end of a conversion started in this cycle
  task automatic converter_start();
    int low;
    int high;
    int pick;
    low  = int'(conv_min);
    high = int'(conv_max);
    case (pick_act())
      ActGood: begin
        pick = $urandom_range(9);
        if (pick < 2) begin
          schedule_end(cycle + low);
        end else if (pick < 4) begin
          schedule_end(cycle + high);
        end else if (pick < 7) begin
          schedule_end(cycle + $urandom_range(low + 3, low));
        end else begin
          schedule_end(cycle + $urandom_range(high, low));
        end
      end
      ActEarly:  schedule_end(cycle + $urandom_range(low - 1, 1));
      ActSilent: ;
      ActLate:   schedule_end(cycle + high + 1 + $urandom_range(high + 2, 0));
      default:   schedule_end(cycle + 2 * high + low + 2 + $urandom_range(5, 0));
    endcase
  endtask

  // Drives the end of conversion of the cycle that starts now
  task automatic drive_converter();
    eoc  = 1'b0;
    data = sample_value();
    for (int k = ends.size() - 1; k >= 0; k--) begin
      if (ends[k].at == cycle) begin
        eoc  = 1'b1;
        data = ends[k].value;
      end
      if (ends[k].at <= cycle) begin
        ends.delete(k);
      end
    end
    if (traffic && $urandom_range(999) < stray_per_mille) begin
      eoc = 1'b1;
    end
  endtask

  // ===========================================================================
  // Safety slot, lock queue and result pipeline
  // ===========================================================================

  job_t lock_queue[$];
  bit   slot_full;
  job_t slot_job;
  int   next_id;
  sel_t last_mux;

  function automatic job_t new_job(client_e client);
    job_t job;
    job.who.client = client;
    job.who.id     = tag_t'(next_id);
    job.src        = src_t'($urandom);
    if ($urandom_range(99) < 40) begin
      job.mux = mux_t'(last_mux);
    end else begin
      job.mux = mux_t'(sel_t'($urandom));
    end
    job.avg  = avg_t'($urandom_range(3));
    next_id  = next_id + 1;
    last_mux = sel_t'(job.mux);
    return job;
  endfunction

  task automatic drive_sources();
    if (traffic && !slot_full && $urandom_range(999) < safe_per_mille) begin
      slot_full = 1;
      slot_job  = new_job(ClientSafety);
    end
    if (traffic && lock_queue.size() < LockDepth && $urandom_range(999) < lock_per_mille) begin
      lock_queue.push_back(new_job(ClientLock));
    end

    // A repeated request takes over the queued job's tag
    if (lock_queue.size() != 0 && $urandom_range(999) < 20) begin
      lock_queue[0].who.id = tag_t'($urandom);
    end
    safe_valid = slot_full;
    safe_job   = slot_full ? slot_job : job_t'($urandom);
    lock_valid = lock_queue.size() != 0;
    lock_job   = lock_valid ? lock_queue[0] : job_t'($urandom);
    res_pop    = res_valid && ($urandom_range(999) < pop_per_mille);
    restart    = !restart && ($urandom_range(999) < (failed ? restart_per_mille : 2));
  endtask

  // ===========================================================================
  // Clocking
  // ===========================================================================

  int run_cycles;

  always @(posedge clk) begin
    run_cycles++;
    if (run_cycles > WatchdogCycles) begin
      $display("ERROR: watchdog, %0d cycles", run_cycles);
      $fatal(1, "watchdog");
    end
    if (!rst_n) begin
      model_reset();
      ends.delete();
      lock_queue.delete();
      slot_full = 0;
    end else begin
      model_cycle();
      if (start) begin
        converter_start();
      end
      if (safe_pop) begin
        slot_full = 0;
      end
      if (lock_pop) begin
        void'(lock_queue.pop_front());
      end
    end
    cycle++;
  end

  always @(negedge clk) begin
    drive_converter();
    drive_sources();
  end

  // ===========================================================================
  // Segments
  // ===========================================================================

  task automatic set_weights(int good, int early, int silent, int late, int ignore);
    weight[ActGood]   = good;
    weight[ActEarly]  = early;
    weight[ActSilent] = silent;
    weight[ActLate]   = late;
    weight[ActIgnore] = ignore;
  endtask

  // Stops new jobs and waits until every job has left and the converter
  // model has nothing more to end
  task automatic drain();
    int waited;
    traffic = 0;
    waited  = 0;
    while (busy || slot_full || lock_queue.size() != 0 || ends.size() != 0 || res_valid) begin
      @(posedge clk);
      waited++;
      if (waited > DrainCycles) begin
        fail("jobs left after the drain time");
      end
    end
    @(negedge clk);
  endtask

  task automatic configure(int segment);
    int low;
    low        = $urandom_range(30, MinConvTime);
    conv_min   = cycles_t'(low);
    conv_max   = cycles_t'($urandom_range(low + 25, low));
    settle     = cycles_t'($urandom_range(6));
    fail_limit = fail_t'($urandom_range(4, 1));
    lock_share = share_t'($urandom_range(3));
    set_weights(90, 3, 3, 3, 1);
    stray_per_mille   = 2;
    pop_per_mille     = 700;
    safe_per_mille    = 60;
    lock_per_mille    = 80;
    restart_per_mille = 20;
    case (segment)
      0: begin
        lock_share = share_t'(1);
        settle     = cycles_t'(3);
        set_weights(100, 0, 0, 0, 0);
        stray_per_mille = 0;
      end
      1, 2, 3: begin
        lock_share     = share_t'(segment - 1);
        safe_per_mille = 500;
        lock_per_mille = 500;
        set_weights(100, 0, 0, 0, 0);
        stray_per_mille = 0;
      end
      4: begin
        settle     = cycles_t'(0);
        lock_share = share_t'(3);
        set_weights(100, 0, 0, 0, 0);
      end
      5: begin
        pop_per_mille = 40;
        set_weights(80, 10, 10, 0, 0);
      end
      6: begin
        fail_limit = fail_t'(4);
        set_weights(40, 25, 25, 10, 0);
      end
      7: begin
        fail_limit = fail_t'(1);
        set_weights(70, 10, 10, 10, 0);
        restart_per_mille = 5;
      end
      8: begin
        set_weights(50, 0, 10, 30, 10);
        stray_per_mille = 10;
      end
      9: begin
        conv_max   = cycles_t'(low);
        fail_limit = fail_t'(255);
        set_weights(60, 10, 10, 10, 10);
        stray_per_mille = 5;
      end
      default: ;
    endcase
  endtask

  task automatic run_segment(int segment, bit mid_reset);
    configure(segment);
    if (failed) begin
      restart = 1'b1;
    end
    traffic = 1;
    for (int c = 0; c < SegmentCycles; c++) begin
      @(negedge clk);
      if (mid_reset && c == SegmentCycles / 2) begin
        rst_n = 1'b0;
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
        resets++;
      end
    end
    drain();
  endtask

  task automatic require(int count, string name);
    $display("  %s: %0d", name, count);
    if (count == 0) begin
      fail($sformatf("no %s seen", name));
    end
  endtask

  initial begin
    int segments;
    rst_n = 1'b0;
    traffic = 0;
    next_id = 0;
    last_mux = '0;
    slot_full = 0;
    restart = 1'b0;
    res_pop = 1'b0;
    eoc = 1'b0;
    data = '0;
    safe_valid = 1'b0;
    lock_valid = 1'b0;
    safe_job = '0;
    lock_job = '0;
    configure(0);
    model_reset();
    segments = 16;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int s = 0; s < segments; s++) begin
      run_segment(s, s == 10);
    end

    $display("converter controller, %0d cycles:", cycle);
    require(takes_safe, "safety jobs taken");
    require(takes_lock, "lock jobs taken");
    require(safe_over_lock, "safety taken over lock");
    require(lock_over_safe, "lock taken over safety");
    require(settle_starts, "first starts after settling");
    require(same_sel_starts, "first starts without settling");
    for (int a = 0; a < 4; a++) begin
      require(avg_jobs[a], $sformatf("good jobs of %0d conversions", 1 << a));
    end
    require(early_ends, "early ends");
    require(timeouts, "timeouts");
    require(stray_idle, "stray ends outside quiet");
    require(stray_quiet, "stray ends in quiet");
    require(failed_entries, "entries to FAILED");
    require(drains, "jobs drained at FAILED");
    require(restarts, "restarts of FAILED");
    require(restarts_idle, "restarts outside FAILED");
    require(waits, "job ends into a full register");
    require(good_results, "good results checked");
    require(results, "results checked");
    require(resets, "resets in traffic");
    $display("TEST PASSED");
    $finish;
  end

endmodule
