// =============================================================================
// mpsn_adcseq_model_pkg.sv : Converter sequencer reference model
// =============================================================================

package mpsn_adcseq_model_pkg;

  import mpsn_adcseq_pkg::*;

  // ===========================================================================
  // Port values of one cycle
  // ===========================================================================

  typedef struct {
    bit                  in_reset;
    bit                  psel;
    bit                  penable;
    bit                  pwrite;
    logic [ApbAddrW-1:0] paddr;
    word_t               pwdata;
    logic [3:0]          pstrb;
    word_t               prdata;
    bit                  pready;
    bit                  pslverr;
    bit                  req_valid;
    bit                  req_ready;
    int                  req_chan;
    int                  req_tag;
    bit                  rsp_valid;
    int                  rsp_tag;
    int                  rsp_data;
    bit                  rsp_error;
    bit                  safe_valid;
    int                  safe_laser;
    bit                  safe_kind;
    int                  safe_data;
    bit                  safe_error;
    int                  sel  [MaxConv];
    bit                  start[MaxConv];
    bit                  abort[MaxConv];
    bit                  eoc  [MaxConv];
    int                  data [MaxConv];
    bit                  irq;
  } ports_t;

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int NumSources = 192;
  localparam int LateCycles = 8;
  localparam longint Forever = 64'h3FFF_FFFF_FFFF_FFFF;
  localparam int NumCounters = 7;
  localparam int AloneBound = 10;

  typedef enum int {
    CntTimeouts,
    CntSpurious,
    CntOverruns,
    CntParity,
    CntLockErrors,
    CntScanErrors,
    CntClamps
  } counter_e;

  // Register classes of an address
  typedef enum int {
    AddrUnmapped,
    AddrRegister,
    AddrConvMin,
    AddrConvMax,
    AddrScanList,
    AddrRoute,
    AddrCal
  } addr_kind_e;

  // Outcome of a condition that the model knows only within a few cycles
  typedef enum int {
    Low,
    High,
    Either
  } tri_e;

  localparam int SideB = 0;
  localparam int SideA = 1;
  localparam int SideBoth = 2;

  typedef class job_c;
  typedef class pass_c;

  // ===========================================================================
  // Event and counter causes
  // ===========================================================================

  // A cause takes effect at one edge in lo ... hi. A maybe cause may not
  // happen at all, and a dead one did not.
  class cause_c;
    longint lo;
    longint hi;
    bit     maybe;
    bit     dead;

    function new(longint lo, longint hi, bit maybe);
      this.lo    = lo;
      this.hi    = hi;
      this.maybe = maybe;
    endfunction
  endclass

  // Causes and clears of one event bit or counter. Reads are checked some
  // cycles late, so the last few clears are kept, each with the causes that
  // surely counted after it and have been folded away.
  class tracker_c;
    longint era_edge[$];
    int     era_base[$];
    cause_c open[$];

    function new();
      era_edge.push_back(-1);
      era_base.push_back(0);
    endfunction

    function void add(cause_c cause);
      open.push_back(cause);
    endfunction

    // An increment at the clearing edge itself survives the clear
    function void clear(longint at_edge);
      era_edge.push_back(at_edge);
      era_base.push_back(0);
      if (era_edge.size() > 8) begin
        void'(era_edge.pop_front());
        void'(era_base.pop_front());
      end
    endfunction

    // A settled cause that lies within one era counts in that era's base
    function void settle(longint now);
      cause_c kept[$];
      foreach (open[i]) begin
        int era;
        if (open[i].dead) continue;
        if (open[i].hi >= now - 32 || open[i].maybe) begin
          if (!(open[i].maybe && open[i].hi < era_edge[0])) kept.push_back(open[i]);
          continue;
        end
        era = 0;
        foreach (era_edge[e]) if (era_edge[e] <= open[i].lo) era = e;
        if (era == era_edge.size() - 1 || era_edge[era+1] > open[i].hi) begin
          if (open[i].lo >= era_edge[era]) era_base[era]++;
          else if (open[i].hi >= era_edge[0]) kept.push_back(open[i]);
        end else if (open[i].hi >= era_edge[0]) begin
          kept.push_back(open[i]);
        end
      end
      open = kept;
    endfunction

    // A read in cycle r sees the increments of edges up to r - 1 since the
    // last clear before them
    function void range(longint r, output int lo, output int hi);
      int     era;
      longint from;
      era = 0;
      foreach (era_edge[e]) if (era_edge[e] <= r - 1) era = e;
      from = era_edge[era];
      lo   = era_base[era];
      hi   = era_base[era];
      foreach (open[i]) begin
        if (open[i].dead || open[i].hi < from || open[i].lo > r - 1) continue;
        hi++;
        if (!open[i].maybe && open[i].lo >= from && open[i].hi <= r - 1) lo++;
      end
      if (lo > 'hFFFF) lo = 'hFFFF;
      if (hi > 'hFFFF) hi = 'hFFFF;
    endfunction
  endclass

  // ===========================================================================
  // Jobs, tag races and passes
  // ===========================================================================

  // A request decided in the cycle in which its converter may take the
  // channel's queued job. Side A: the taken job keeps the old tag and the new
  // request is queued. Side B: the old tag ends with an error response and
  // the taken job carries the new tag. Each member job exists on side A, on
  // side B or on both.
  class group_c;
    int     chan;
    int     old_tag;
    int     new_tag;
    longint new_transfer;
    job_c   members[$];
    longint decided;
    longint error_deadline;
    bit     resolved;
  endclass

  class job_c;
    int     id;
    bit     lock;
    int     chan;
    int     tag;
    group_c grp;
    int     side = SideBoth;
    bit     optional;
    int     laser;
    int     kind;
    int     src = -1;
    int     conv = -1;
    int     mux;
    int     avg;
    longint transfer = -1;
    longint made;
    int     q_ahead;
    pass_c  pass;
    int     entry = -1;
    cause_c parity;
    longint expire = 64'h7FFF_FFFF_FFFF_FFFF;
    longint first_start = -1;
    bit     ended;
    longint end_cycle;
    bit     error;
    bit     errq;
    bit     converted;
    bit     timed_out;
    bit     crowded;
    int     samples[$];
    int     seq_at_transfer;
    bit     clean;
  endclass

  class pass_c;
    int     number;
    longint start_lo;
    longint start_hi;
    longint period;
    int     open;
    int     entries;
    int     shadowed;
    bit     doubt;
    longint shadow_expiry = 64'h7FFF_FFFF_FFFF_FFFF;
    longint end_lo;
    longint end_hi;
    bit     concluded;
    bit     stopped;
    cause_c overrun;
    int     per_conv[MaxConv];
    int     seq_at_start[MaxConv];
  endclass

  class conv_c;
    job_c   lockq[$];
    job_c   stream[$];
    job_c   cur;
    job_c   results[$];
    int     sel;
    longint sel_at;
    bit     converting;
    longint conv_start;
    int     conv_wmin;
    int     conv_wmax;
    longint last_conv_end;
    longint job_end_at;
    longint free_at;
    bit     use_armed;
    bit     sel_changed_for_job;
    bit     quiet;
    longint quiet_from;
    int     quiet_wmax;
    longint quiet_until;
    int     fail_count;
    bit     failed;
    longint failed_changed_at;
    longint restart_at;
    int     lock_count;
    int     disturb_seq;
    int     max_conv_time;
    longint last_output;
  endclass

  // ===========================================================================
  // Model
  // ===========================================================================

  class adcseq_model;

    int          num_conv;
    int          mux_w;
    int          num_channels;
    int          num_lasers;
    int          adc_w;
    int          lock_depth;

    string       failure;
    longint      now;
    int          next_id;
    bit          trace;

    // Registers
    bit          ctrl_run;
    bit          scan_run;
    bit          flip_route;
    bit          flip_cal;
    int          scan_length;
    int          scan_period;
    int          settle;
    int          fail_limit;
    int          lock_share;
    logic [31:0] irq_enable;
    int          conv_min    [MaxConv];
    int          conv_max    [MaxConv];
    int          scan_laser  [ScanDepth];
    bit          scan_kind   [ScanDepth];
    bit          route_en    [NumSources];
    int          route_conv  [NumSources];
    int          route_mux   [NumSources];
    int          route_avg   [NumSources];
    bit          route_bad   [NumSources];
    int          cal_offset  [CalDepth];
    int          cal_gain    [CalDepth];
    bit          cal_bad     [CalDepth];
    longint      table_write;

    // Reset and initialization
    bit          in_reset;
    longint      first_cycle;
    bit          init_learned_low;

    tracker_c    events      [NumEvents];
    tracker_c    counters    [NumCounters];

    conv_c       convs       [MaxConv];
    job_c        lock_errq[$];
    job_c        scan_errq[$];
    job_c        held;
    group_c      groups[$];
    pass_c       passes[$];
    int          pass_count;
    bit          scan_was_running;
    longint      scan_stopped_at;
    longint      last_scan_error_out;
    longint      last_lock_error_out;
    longint      last_transfer;
    longint      last_output;

    int          apb_waits;
    longint      apb_setup;
    bit          apb_setup_in_reset;

    // Reads of events and counters, checked once every cause of their cycle is known
    longint      late_cycle[$];
    int          late_addr[$];
    word_t       late_value[$];
    logic [31:0] late_enable[$];

    // irq_o and IRQ_ENABLE of recent cycles, indexed by cycle modulo 16
    bit          irq_seen[16];
    logic [31:0] enable_seen[16];

    // Counts and worst cases for the tests
    longint      lock_responses;
    longint      lock_error_responses;
    longint      safety_samples;
    longint      safety_error_samples;
    longint      spurious_seen;
    longint      passes_started;
    longint      worst_lock_latency;
    longint      worst_result_latency;
    longint      worst_alone_latency;
    longint      alone_results;
    longint      crowded_results;
    longint      worst_start_delay;
    int          worst_cal_waits;
    longint      reads_compared;
    longint      writes_compared;
    longint      refusals_compared;
    longint      races;
    longint      lock_bounds_checked;
    longint      scan_bounds_checked;
    longint      start_bounds_checked;
    longint      total_conversions[MaxConv];
    longint      total_timeouts[MaxConv];

    function new(int num_conv, int mux_w, int num_channels, int num_lasers, int adc_w,
                 int lock_depth);
      this.num_conv     = num_conv;
      this.mux_w        = mux_w;
      this.num_channels = num_channels;
      this.num_lasers   = num_lasers;
      this.adc_w        = adc_w;
      this.lock_depth   = lock_depth;
      in_reset          = 1'b1;
      reset_all();
    endfunction

    // =========================================================================
    // Helpers
    // =========================================================================

    function void error(string text);
      if (failure == "") failure = $sformatf("[%0d] %s", now, text);
    endfunction

    function int adc_max();
      return (1 << adc_w) - 1;
    endfunction

    function int wmin(int k);
      return (conv_min[k] < MinConvTime) ? MinConvTime : conv_min[k];
    endfunction

    function int wmax(int k);
      return (conv_max[k] < wmin(k)) ? wmin(k) : conv_max[k];
    endfunction

    function bit present(int src);
      if (src < 64) return src < num_channels;
      if (src < 128) return src - 64 < num_lasers;
      if (src < 192) return src - 128 < num_lasers;
      return 1'b0;
    endfunction

    function bit usable(int src);
      return !route_bad[src] && route_en[src] && route_conv[src] < num_conv;
    endfunction

    function bit running();
      return ctrl_run && scan_run;
    endfunction

    function int period();
      return (scan_period == 0) ? 1 : scan_period;
    endfunction

    function int limit_count();
      return (fail_limit == 0) ? 1 : fail_limit;
    endfunction

    function logic [31:0] conv_mask();
      return 32'((64'd1 << num_conv) - 1);
    endfunction

    function logic [31:0] event_mask();
      return conv_mask() | (conv_mask() << EvFailed) | (32'h1F << EvSpurious);
    endfunction

    function string who(job_c job);
      if (job.lock) return $sformatf("lock request chan %0d tag %02h", job.chan, job.tag);
      return $sformatf("scan entry %0d (laser %0d %s)", job.entry, job.laser,
                       job.kind ? "CURRENT" : "POWER");
    endfunction

    function void add_cause(int event_bit, int counter, longint lo, longint hi, bit maybe = 0,
                            output cause_c cause);
      cause = new(lo, hi, maybe);
      if (event_bit >= 0) events[event_bit].add(cause);
      if (counter >= 0) counters[counter].add(cause);
    endfunction

    function void cause(int event_bit, int counter, longint lo, longint hi);
      cause_c unused;
      if (trace) $display("MODEL   [%0d] cause: event %0d counter %0d, edges %0d to %0d", now, event_bit,
                          counter, lo, hi);
      add_cause(event_bit, counter, lo, hi, 1'b0, unused);
    endfunction

    // Calibrated sample of a mean, bit for bit
    function int calibrate(int mean, int offset, int gain, output bit clamped);
      longint difference;
      longint product;
      longint rounded;
      difference = longint'(mean) - longint'(offset);
      product    = difference * longint'(gain);
      rounded    = (product + 8192) >>> 14;
      clamped    = rounded < 0 || rounded > adc_max();
      if (rounded < 0) return 0;
      if (rounded > adc_max()) return adc_max();
      return int'(rounded);
    endfunction

    function int mean_of(job_c job);
      int sum;
      sum = 0;
      foreach (job.samples[i]) sum += job.samples[i];
      return (sum + ((1 << job.avg) >> 1)) >> job.avg;
    endfunction

    // Job time J of converter k from the conversion times seen there
    function longint job_time(int k);
      int avg_max;
      int conversion;
      avg_max = 0;
      for (int s = 0; s < NumSources; s++) begin
        if (present(s) && usable(s) && route_conv[s] == k && route_avg[s] > avg_max) begin
          avg_max = route_avg[s];
        end
      end
      conversion = (convs[k].max_conv_time > wmin(k)) ? convs[k].max_conv_time : wmin(k);
      return longint'(settle) + longint'(1 << avg_max) * longint'(conversion + 2);
    endfunction

    // =========================================================================
    // Reset
    // =========================================================================

    function void reset_all();
      ctrl_run        = 1'b0;
      scan_run        = 1'b0;
      flip_route      = 1'b0;
      flip_cal        = 1'b0;
      scan_length     = 0;
      scan_period     = int'(ScanPeriodInit);
      settle          = int'(SettleInit);
      fail_limit      = int'(FailLimitInit);
      lock_share      = int'(LockShareInit);
      irq_enable      = '0;
      for (int k = 0; k < MaxConv; k++) begin
        conv_min[k] = int'(ConvMinInit);
        conv_max[k] = int'(ConvMaxInit);
      end
      for (int i = 0; i < ScanDepth; i++) begin
        scan_laser[i] = 0;
        scan_kind[i]  = 1'b0;
      end
      for (int s = 0; s < NumSources; s++) begin
        route_en[s]   = 1'b0;
        route_conv[s] = 0;
        route_mux[s]  = 0;
        route_avg[s]  = 0;
        route_bad[s]  = 1'b0;
      end
      for (int s = 0; s < CalDepth; s++) begin
        cal_offset[s] = 0;
        cal_gain[s]   = int'(GainOne);
        cal_bad[s]    = 1'b0;
      end
      table_write = -1000;
      for (int b = 0; b < NumEvents; b++) events[b] = new();
      for (int n = 0; n < NumCounters; n++) counters[n] = new();
      for (int k = 0; k < MaxConv; k++) convs[k] = new();
      lock_errq.delete();
      scan_errq.delete();
      held = null;
      groups.delete();
      passes.delete();
      scan_was_running    = 1'b0;
      scan_stopped_at     = -1000;
      last_scan_error_out = -1000;
      last_lock_error_out = -1000;
      last_transfer       = -1000;
      last_output         = -1000;
      apb_waits           = 0;
      init_learned_low    = 1'b0;
      late_cycle.delete();
      late_addr.delete();
      late_value.delete();
      late_enable.delete();
    endfunction

    // First cycle out of reset: every converter is quiet from here
    function void leave_reset(longint c);
      first_cycle = c;
      for (int k = 0; k < MaxConv; k++) begin
        conv_c cv;
        cv                   = convs[k];
        cv.sel               = 0;
        cv.sel_at            = -1000000;
        cv.quiet             = 1'b1;
        cv.quiet_from        = c;
        cv.quiet_wmax        = wmax(k);
        cv.quiet_until       = c + wmax(k);
        cv.job_end_at        = c;
        cv.free_at           = c;
        cv.failed_changed_at = -1000;
        cv.restart_at        = -1000000;
        cv.last_output       = -1000;
        cv.lock_count        = 0;
      end
    endfunction

    // =========================================================================
    // One cycle
    // =========================================================================

    function void step(longint c, const ref ports_t p);
      now = c;
      if (p.in_reset) begin
        if (p.psel && !p.penable) begin
          apb_setup          = c;
          apb_setup_in_reset = 1'b1;
        end
        if (!in_reset) begin
          late_reads(c, 1'b1);
          reset_all();
        end
        in_reset = 1'b1;
        check_reset_outputs(p);
        return;
      end
      if (in_reset) begin
        in_reset = 1'b0;
        leave_reset(c);
      end

      scan_cycle(c);
      for (int k = 0; k < num_conv; k++) converter_cycle(k, c, p);
      intake_cycle(c, p);
      output_cycle(c, p);
      crowd_cycle(c);
      irq_cycle(c, p);
      apb_cycle(c, p);
      late_reads(c, 1'b0);
      timer_cycle(c);
    endfunction

    function void check_reset_outputs(const ref ports_t p);
      if (p.req_ready || p.pready || p.rsp_valid || p.safe_valid || p.irq) begin
        error($sformatf("an output is high in reset (ready %b pready %b rsp %b safe %b irq %b)",
                        p.req_ready, p.pready, p.rsp_valid, p.safe_valid, p.irq));
      end
      for (int k = 0; k < num_conv; k++) begin
        if (p.start[k] || p.abort[k] || p.sel[k] != 0) begin
          error($sformatf("converter %0d: start %b abort %b select %0d in reset", k, p.start[k],
                          p.abort[k], p.sel[k]));
        end
      end
    endfunction

    // =========================================================================
    // Converter ports
    // =========================================================================

    function void disturb(int k);
      convs[k].disturb_seq++;
    endfunction

    function bit quiet_at(int k, longint c);
      conv_c cv;
      cv = convs[k];
      return cv.quiet && c < cv.quiet_from + wmax(k);
    endfunction

    function void start_quiet(int k, longint from);
      conv_c cv;
      cv            = convs[k];
      cv.quiet      = 1'b1;
      cv.quiet_from = from;
      cv.quiet_wmax = wmax(k);
      if (from + wmax(k) > cv.quiet_until) cv.quiet_until = from + wmax(k);
      disturb(k);
    endfunction

    function void count_failure(int k, longint c);
      conv_c cv;
      cv = convs[k];
      cv.fail_count++;
      if (cv.fail_count >= limit_count() && !cv.failed) begin
        cv.failed            = 1'b1;
        cv.failed_changed_at = c;
        cv.lock_count        = -1;
        cv.use_armed         = 1'b0;
        cause(EvFailed + k, -1, c - 1, c + 3);
        if (trace) $display("MODEL   [%0d] converter %0d FAILED", c, k);
      end
    endfunction

    function void end_job(int k, longint c, bit failed_conversion);
      conv_c cv;
      job_c  job;
      cv            = convs[k];
      job           = cv.cur;
      cv.cur        = null;
      job.ended     = 1'b1;
      job.end_cycle = c;
      job.error     = failed_conversion;
      job.converted = 1'b1;
      cv.results.push_back(job);
      cv.job_end_at = c;
      cv.free_at    = c;
      cv.use_armed  = 1'b0;
      if (!failed_conversion && !cv.failed) begin
        foreach (cv.lockq[i]) begin
          if (!cv.lockq[i].optional && cv.lockq[i].made <= c - 2) cv.use_armed = 1'b1;
        end
      end
      cv.sel_changed_for_job = 1'b0;

      // The pipeline reads the calibration entry of a good conversion only
      if (!failed_conversion) begin
        bit clamped;
        if (cal_bad[job.src]) begin
          cause(EvParity, CntParity, c, c + num_conv + 14);
        end else begin
          void'(calibrate(mean_of(job), cal_offset[job.src], cal_gain[job.src], clamped));
          if (clamped) cause(-1, CntClamps, c, c + num_conv + 14);
        end
      end
      if (trace) begin
        $display("MODEL   [%0d] converter %0d ends %s%s", c, k, who(job),
                 failed_conversion ? " with an error" : "");
      end
    endfunction

    function void conversion_failed(int k, longint c, bit timeout);
      conv_c cv;
      cv            = convs[k];
      cv.converting = 1'b0;
      if (timeout) begin
        // The error result waits from the last cycle of the window, because
        // it can go ahead of a result that ended in that cycle
        cv.cur.timed_out = 1'b1;
        crowd_ended(c - 1);
        total_timeouts[k]++;
        cause(EvTimeout + k, CntTimeouts, c - 1, c + 3);
      end else begin
        spurious_seen++;
        cause(EvSpurious, CntSpurious, c, c + 3);
      end
      end_job(k, c, 1'b1);
      start_quiet(k, c + 1);
      count_failure(k, c);
    endfunction

    // The select or the first start shows which job the controller picked
    function void pick_observed(int k, longint c, int mux);
      conv_c cv;
      job_c  lock_job;
      job_c  safe_job;
      int    lock_at;
      int    safe_at;
      cv      = convs[k];
      lock_at = -1;
      safe_at = -1;
      foreach (cv.lockq[i]) begin
        if (cv.lockq[i].mux == mux) begin
          lock_at = i;
          break;
        end
      end
      foreach (cv.stream[i]) begin
        if (cv.stream[i].mux == mux && stream_pickable(cv.stream[i], c)) begin
          safe_at = i;
          break;
        end
        if (!cv.stream[i].optional) break;
      end
      if (lock_at >= 0 && safe_at >= 0) begin
        error($sformatf("model: a lock and a scan source share input %0d of converter %0d; give each source its own input",
                        mux, k));
        return;
      end
      if (lock_at < 0 && safe_at < 0) begin
        error($sformatf("converter %0d picked input %0d with no job of that input waiting", k, mux));
        return;
      end
      if (lock_at >= 0) pick_lock(k, c, lock_at);
      else pick_safety(k, c, safe_at);
    endfunction

    function bit stream_pickable(job_c job, longint c);
      return job.pass.start_lo <= c;
    endfunction

    function void pick_lock(int k, longint c, int at);
      conv_c cv;
      job_c  job;
      job_c  ahead[$];
      cv  = convs[k];
      job = cv.lockq[at];
      for (int i = 0; i < at; i++) begin
        if (!cv.lockq[i].optional) begin
          error($sformatf("converter %0d picked %s ahead of %s, out of queue order", k, who(job),
                          who(cv.lockq[i])));
          return;
        end
        ahead.push_back(cv.lockq[i]);
      end

      // Queued jobs of open races that were passed over never existed
      foreach (ahead[i]) resolve_against(ahead[i]);
      if (job.optional) resolve_for(job);
      void'(remove_job(cv.lockq, job));
      cv.cur     = job;
      if (cv.lock_count >= 0) cv.lock_count++;
      if (trace) $display("MODEL   [%0d] converter %0d picks %s", c, k, who(job));
    endfunction

    function void pick_safety(int k, longint c, int at);
      conv_c cv;
      job_c  job;
      bit    was_optional;
      cv           = convs[k];
      job          = cv.stream[at];
      was_optional = job.optional;
      for (int i = 0; i < at; i++) drop_entry(cv.stream.pop_front());
      void'(cv.stream.pop_front());
      if (job.optional) begin
        if (!held_maybe(job)) shadow_done(job, c);
        shadow_entry(cv, job);
        job.optional = 1'b0;
      end else begin
        entry_dispatched(job, c - 6, c - 1);
      end
      choice_check_safety(k, c, job);
      if (!was_optional) scan_bound_check(k, c, job);
      cv.cur        = job;
      cv.lock_count = 0;
      if (trace) $display("MODEL   [%0d] converter %0d picks %s", c, k, who(job));
    endfunction

    // A stopped pass's entry that was in its slot may be the same source as
    // the first entry of the next pass, so either may be the one converted.
    // The doubt moves on while picks of that source follow one another.
    function void shadow_entry(conv_c cv, job_c taken);
      foreach (cv.stream[i]) begin
        if (!cv.stream[i].optional) begin
          if (cv.stream[i].src == taken.src && cv.stream[i].pass.start_lo <= now) shadow(cv.stream[i]);
          break;
        end
      end
    endfunction

    function void shadow_error(job_c taken);
      foreach (scan_errq[i]) begin
        if (!scan_errq[i].optional) begin
          if (scan_errq[i].laser == taken.laser && scan_errq[i].kind == taken.kind &&
              scan_errq[i].pass.start_lo <= now) begin
            shadow(scan_errq[i]);
            if (scan_errq[i].parity != null) scan_errq[i].parity.maybe = 1'b1;
          end
          break;
        end
      end
    endfunction

    // An entry of a live pass that may already have been taken as the entry
    // of a stopped pass: its pass cannot end before it is taken or passed over
    function void shadow(job_c job);
      job.optional = 1'b1;
      if (job.pass != null) job.pass.doubt = 1'b1;
      if (job.pass != null && !job.pass.stopped && !job.pass.concluded) begin
        job.pass.open--;
        job.pass.shadowed++;
      end
    endfunction

    function void drop_shadowed(pass_c pass);
      job_c kept[$];
      foreach (scan_errq[i]) begin
        if (scan_errq[i].optional && scan_errq[i].pass == pass) begin
          if (scan_errq[i].parity != null) scan_errq[i].parity.dead = 1'b1;
          pass.shadowed--;
        end else begin
          kept.push_back(scan_errq[i]);
        end
      end
      scan_errq = kept;
      for (int k = 0; k < num_conv; k++) begin
        kept.delete();
        foreach (convs[k].stream[i]) begin
          if (convs[k].stream[i].optional && convs[k].stream[i].pass == pass) pass.shadowed--;
          else kept.push_back(convs[k].stream[i]);
        end
        convs[k].stream = kept;
      end
      pass.shadowed = 0;
    endfunction

    // A FAILED converter and the error queue take the entries of short
    // passes faster than their results reach the ports, so enough passes are
    // made ahead to cover what may be in flight when the scan stops
    function bit short_ahead();
      pass_c last;
      int    errors;
      if (passes.size() == 0) return 1'b0;
      last = passes[passes.size()-1];
      for (int k = 0; k < num_conv; k++) begin
        if (convs[k].failed && last.per_conv[k] > 0 && convs[k].stream.size() < num_conv + 16) return 1'b1;
      end
      errors = 0;
      foreach (last.per_conv[k]) errors += last.per_conv[k];
      return errors < scan_length && scan_errq.size() < ErrDepth + 8;
    endfunction

    function bit stopped_leftovers();
      foreach (scan_errq[i]) if (held_maybe(scan_errq[i])) return 1'b1;
      for (int k = 0; k < num_conv; k++) begin
        foreach (convs[k].stream[i]) if (held_maybe(convs[k].stream[i])) return 1'b1;
      end
      return 1'b0;
    endfunction

    function void shadow_done(job_c job, longint c);
      pass_c pass;
      pass = job.pass;
      if (pass == null || pass.stopped || pass.concluded || pass.shadowed == 0) return;
      pass.shadowed--;
      if (c > pass.end_hi) pass.end_hi = c;
    endfunction

    function void drop_entry(job_c job);
      if (!job.optional) begin
        error($sformatf("%s was skipped by its converter, out of list order", who(job)));
      end
      if (job.parity != null) job.parity.dead = 1'b1;
      shadow_done(job, now);
    endfunction

    // Job Choice: a waiting safety job goes first unless lock jobs wait and
    // fewer than LOCK_SHARE of them were picked since the last safety job.
    // The slot is not seen at the ports, so only a safety job picked while a
    // lock job surely waited and the share was not used up is caught here.
    function void choice_check_safety(int k, longint c, job_c job);
      conv_c cv;
      cv = convs[k];
      if (lock_share == 0 || cv.lock_count < 0 || cv.lock_count >= lock_share) return;
      foreach (cv.lockq[i]) begin
        if (!cv.lockq[i].optional && cv.lockq[i].made <= cv.free_at - 2) begin
          error($sformatf("converter %0d picked %s while %s waited and only %0d of LOCK_SHARE %0d lock jobs had gone",
                          k, who(job), who(cv.lockq[i]), cv.lock_count, lock_share));
          return;
        end
      end
    endfunction

    function void entry_dispatched(job_c job, longint lo, longint hi);
      pass_c pass;
      pass = job.pass;
      if (pass == null || pass.concluded) return;

      // The pass before has ended, so its entries that may have been taken
      // for a stopped pass's were, unless their pick shows up within the lag
      // of the ports
      foreach (passes[n]) begin
        if (passes[n] == pass) break;
        if (passes[n].shadowed > 0 && passes[n].shadow_expiry > hi + settle + 8) begin
          passes[n].shadow_expiry = hi + settle + 8;
        end
      end
      pass.open--;
      if (trace) $display("MODEL   [%0d] %s of pass %0d dispatched, %0d left", now, who(job), pass.number,
                          pass.open);
      if (lo > pass.end_lo) pass.end_lo = lo;
      if (hi > pass.end_hi) pass.end_hi = hi;
    endfunction

    // Scan bound: a pass whose busiest converter has m entries dispatches them
    // within (m (LOCK_SHARE + 1) + 1) J of its start. Checked on passes of a
    // known start at converters without faults during the pass.
    function void scan_bound_check(int k, longint c, job_c job);
      pass_c  pass;
      longint bound;
      int     m;
      pass = job.pass;
      if (pass == null || pass.stopped || pass.doubt || pass.start_hi - pass.start_lo > 8) return;
      if (convs[k].disturb_seq != pass.seq_at_start[k]) return;
      if (convs[k].quiet_until > pass.start_lo - job_time(k)) return;
      m = 0;
      for (int j = 0; j < num_conv; j++) if (pass.per_conv[j] > m) m = pass.per_conv[j];
      bound = longint'(m * (lock_share + 1) + 1) * job_time(k);
      scan_bounds_checked++;
      if (c - pass.start_hi > bound) begin
        error($sformatf("converter %0d started %s of pass %0d %0d cycles after the pass start, bound %0d",
                        k, who(job), pass.number, c - pass.start_hi, bound));
      end
    endfunction

    function void converter_cycle(int k, longint c, const ref ports_t p);
      conv_c cv;
      cv = convs[k];
      if (cv.quiet) begin
        // CONV_MAX can change while a quiet period runs, once the block is
        // idle, and the period then ends by the value in the register
        cv.quiet_wmax = wmax(k);
        if (c >= cv.quiet_from + cv.quiet_wmax) begin
          cv.quiet   = 1'b0;
          cv.free_at = cv.quiet_from + cv.quiet_wmax;
        end
      end

      // Select
      if (p.sel[k] != cv.sel) begin
        if (cv.converting || cv.cur != null) begin
          error($sformatf("converter %0d: select changed from %0d to %0d during a job", k, cv.sel,
                          p.sel[k]));
          return;
        end
        cv.sel    = p.sel[k];
        cv.sel_at = c;
        if (!cv.failed) begin
          pick_observed(k, c, cv.sel);
          if (cv.cur != null) cv.sel_changed_for_job = 1'b1;
        end
      end

      // Start
      if (p.start[k]) begin
        if (cv.converting) begin
          error($sformatf("converter %0d: start during a conversion started in cycle %0d", k,
                          cv.conv_start));
          return;
        end
        if (cv.failed) begin
          error($sformatf("converter %0d: start while FAILED", k));
          return;
        end
        if (quiet_at(k, c)) begin
          error($sformatf("converter %0d: start in a quiet period that ends in cycle %0d", k,
                          cv.quiet_from + cv.quiet_wmax));
          return;
        end
        if (c - cv.sel_at < settle) begin
          error($sformatf("converter %0d: start %0d cycles after the select changed, SETTLE %0d", k,
                          c - cv.sel_at, settle));
          return;
        end
        if (cv.cur == null) begin
          pick_observed(k, c, cv.sel);
          if (cv.cur == null) return;
        end
        if (cv.cur.first_start < 0) begin
          longint delay;
          cv.cur.first_start = c;
          delay = c - cv.job_end_at;
          if (cv.use_armed) begin
            longint bound;
            bound = 3 + (cv.sel_changed_for_job ? settle : 0);
            start_bounds_checked++;
            if (delay > bound) begin
              error($sformatf("converter %0d: a job waited and the next started %0d cycles after the previous end, bound %0d",
                              k, delay, bound));
            end
            if (delay - (cv.sel_changed_for_job ? settle : 0) > worst_start_delay) begin
              worst_start_delay = delay - (cv.sel_changed_for_job ? settle : 0);
            end
          end
          cv.use_armed = 1'b0;
        end else if (c - cv.last_conv_end > 2) begin
          error($sformatf("converter %0d: averaging conversion started %0d cycles after the previous end",
                          k, c - cv.last_conv_end));
        end
        cv.converting = 1'b1;
        cv.conv_start = c;
        cv.conv_wmin  = wmin(k);
        cv.conv_wmax  = wmax(k);
      end else if (cv.use_armed && !cv.quiet &&
                   c > cv.job_end_at + 3 + (cv.sel_changed_for_job ? settle : 0) &&
                   !(cv.cur == null && c <= cv.job_end_at + 3 + settle)) begin
        error($sformatf("converter %0d: a lock job waits and no start came within the bound after the end in cycle %0d",
                        k, cv.job_end_at));
        cv.use_armed = 1'b0;
      end

      // Abort
      if (p.abort[k]) begin
        if (!cv.converting || c != cv.conv_start + cv.conv_wmax + 1) begin
          error($sformatf("converter %0d: abort in cycle %0d, conversion %s", k, c,
                          cv.converting ? $sformatf("started in %0d, w_max %0d", cv.conv_start,
                                                    cv.conv_wmax) : "not in progress"));
          return;
        end
        conversion_failed(k, c, 1'b1);
      end else if (cv.converting && c == cv.conv_start + cv.conv_wmax + 1) begin
        error($sformatf("converter %0d: no abort in cycle s + w_max + 1 (s %0d, w_max %0d)", k,
                        cv.conv_start, cv.conv_wmax));
        return;
      end

      // End of conversion
      if (p.eoc[k]) begin
        if (cv.converting) begin
          int d;
          d = int'(c - cv.conv_start);
          if (d == 0) begin
            error($sformatf("model: converter %0d ended in the cycle of its start, which the specification does not decide",
                            k));
          end else if (d < cv.conv_wmin) begin
            conversion_failed(k, c, 1'b0);
          end else begin
            cv.converting    = 1'b0;
            cv.fail_count    = 0;
            cv.last_conv_end = c;
            total_conversions[k]++;
            if (d > cv.max_conv_time) cv.max_conv_time = d;
            cv.cur.samples.push_back(p.data[k] & adc_max());
            if (cv.cur.samples.size() == (1 << cv.cur.avg)) end_job(k, c, 1'b0);
          end
        end else begin
          spurious_seen++;
          cause(EvSpurious, CntSpurious, c, c + 3);
          if (quiet_at(k, c) && c >= cv.quiet_from) begin
            start_quiet(k, c + 1);
            count_failure(k, c);
          end
        end
      end
    endfunction

    // =========================================================================
    // Lock intake
    // =========================================================================

    function int find_job(const ref job_c list[$], job_c job);
      foreach (list[i]) if (list[i] == job) return i;
      return -1;
    endfunction

    function bit remove_job(ref job_c list[$], job_c job);
      int at;
      at = find_job(list, job);
      if (at < 0) return 1'b0;
      list.delete(at);
      return 1'b1;
    endfunction

    function int real_count(const ref job_c list[$]);
      int count;
      count = 0;
      foreach (list[i]) if (!list[i].optional) count++;
      return count;
    endfunction

    function job_c new_job();
      job_c job;
      job    = new();
      job.id = next_id++;
      return job;
    endfunction

    // Refusal reason of a request decided now, or "" for a job
    function string refusal(int chan, output bit parity);
      parity = 1'b0;
      if (!ctrl_run) return "RUN 0";
      if (chan >= num_channels) return "channel not present";
      if (route_bad[chan]) begin
        parity = 1'b1;
        return "route parity";
      end
      if (!route_en[chan]) return "route disabled";
      if (route_conv[chan] >= num_conv) return "converter not present";
      return "";
    endfunction

    function job_c queued_of(int chan);
      conv_c cv;
      cv = convs[route_conv[chan]];
      foreach (cv.lockq[i]) if (cv.lockq[i].chan == chan) return cv.lockq[i];
      return null;
    endfunction

    // The controller may take the job in cycle d. A FAILED converter ends its
    // jobs faster than their error results reach the port, so any of them
    // may be the one it takes.
    function bit pick_possible(int k, job_c job, longint d);
      conv_c cv;
      cv = convs[k];
      if (cv.failed || d <= cv.restart_at + num_conv + 14) return 1'b1;
      foreach (cv.lockq[i]) begin
        if (cv.lockq[i] == job) break;
        if (!cv.lockq[i].optional) return 1'b0;
      end
      if (cv.cur != null || cv.converting) return 1'b0;
      if (cv.quiet && d < cv.quiet_from + cv.quiet_wmax - 2) return 1'b0;
      return 1'b1;
    endfunction

    function bit may_block(job_c request);
      bit    parity;
      string reason;
      job_c  queued;
      reason = refusal(request.chan, parity);
      if (reason != "") return lock_errq.size() >= ErrDepth;
      queued = queued_of(request.chan);
      if (queued != null && lock_errq.size() >= ErrDepth) return 1'b1;
      return convs[route_conv[request.chan]].lockq.size() >= lock_depth;
    endfunction

    function void push_lock_error(job_c job, longint d);
      job.errq  = 1'b1;
      job.error = 1'b1;
      job.made  = d;
      lock_errq.push_back(job);
    endfunction

    function void decide(job_c request, longint d);
      bit    parity;
      string reason;
      conv_c cv;
      job_c  queued;
      reason = refusal(request.chan, parity);
      if (parity) cause(EvParity, CntParity, d, d + 3);
      if (reason != "") begin
        push_lock_error(request, d);
        if (trace) $display("MODEL   [%0d] refuses %s: %s", d, who(request), reason);
        return;
      end
      request.conv = route_conv[request.chan];
      request.src  = request.chan;
      request.mux  = route_mux[request.chan];
      request.avg  = route_avg[request.chan];
      request.made = d;
      cv           = convs[request.conv];
      queued       = queued_of(request.chan);
      if (queued != null && queued.grp != null) begin
        replace_in_race(request, queued.grp, d);
        return;
      end
      if (queued == null) begin
        append_lock(request);
        return;
      end
      if (pick_possible(request.conv, queued, d)) begin
        group_c grp;
        job_c   error_job;
        races++;
        grp                = new();
        grp.chan           = request.chan;
        grp.old_tag        = queued.tag;
        grp.new_tag        = request.tag;
        grp.new_transfer   = request.transfer;
        grp.decided        = d;
        grp.error_deadline = d + error_bound();
        error_job          = new_job();
        error_job.lock     = 1'b1;
        error_job.chan     = request.chan;
        error_job.tag      = queued.tag;
        error_job.transfer = queued.transfer;
        push_lock_error(error_job, d);
        join_group(grp, queued, SideBoth);
        join_group(grp, request, SideA);
        join_group(grp, error_job, SideB);
        append_lock(request);
        groups.push_back(grp);
        if (trace) $display("MODEL   [%0d] tag race on chan %0d, tags %02h and %02h", d, grp.chan,
                            grp.old_tag, grp.new_tag);
        return;
      end

      // Replacement: the queued job takes the new tag and the old one ends
      begin
        job_c error_job;
        error_job          = new_job();
        error_job.lock     = 1'b1;
        error_job.chan     = request.chan;
        error_job.tag      = queued.tag;
        error_job.transfer = queued.transfer;
        push_lock_error(error_job, d);
        queued.tag             = request.tag;
        queued.transfer        = request.transfer;
        queued.seq_at_transfer = cv.disturb_seq;
        queued.clean           = !cv.quiet && !cv.failed;
        queued.q_ahead         = find_job(cv.lockq, queued);
        if (trace) $display("MODEL   [%0d] chan %0d tag %02h replaces %02h", d, request.chan,
                            request.tag, error_job.tag);
      end
    endfunction

    // A new request of a channel whose race is open. Once the old tag has
    // ended, each side still has one queued job of the channel with the new
    // tag, and while the converter cannot take either, both are replaced
    // alike. Any other state of the race is beyond the model.
    function void replace_in_race(job_c request, group_c grp, longint d);
      job_c both[$];
      job_c error_job;
      foreach (grp.members[i]) begin
        job_c job;
        job = grp.members[i];
        if (job.side != SideBoth && find_job(convs[request.conv].lockq, job) >= 0) begin
          both.push_back(job);
        end
      end
      if (both.size() != 2 || pick_possible(request.conv, both[0], d) ||
          pick_possible(request.conv, both[1], d)) begin
        error($sformatf("model: chan %0d asked again while its previous tag race is open; lengthen the client timeout",
                        request.chan));
        return;
      end
      error_job          = new_job();
      error_job.lock     = 1'b1;
      error_job.chan     = request.chan;
      error_job.tag      = grp.new_tag;
      error_job.transfer = grp.new_transfer;
      push_lock_error(error_job, d);
      grp.new_tag      = request.tag;
      grp.new_transfer = request.transfer;
      foreach (both[i]) begin
        both[i].tag      = request.tag;
        both[i].transfer = request.transfer;
      end
      if (trace) $display("MODEL   [%0d] chan %0d tag %02h replaces %02h in its open race", d,
                          request.chan, request.tag, error_job.tag);
    endfunction

    function void append_lock(job_c job);
      conv_c cv;
      cv                  = convs[job.conv];
      job.q_ahead         = real_count(cv.lockq);
      job.seq_at_transfer = cv.disturb_seq;
      job.clean           = !cv.quiet && !cv.failed;
      cv.lockq.push_back(job);
      if (trace) $display("MODEL   [%0d] queues %s at converter %0d", now, who(job), job.conv);
    endfunction

    function void intake_cycle(longint c, const ref ports_t p);
      if (held != null) begin
        if (p.req_ready) begin
          decide(held, c);
          held = null;
        end else if (!may_block(held)) begin
          error($sformatf("lock_req_ready_o low while %s can move on", who(held)));
        end
      end else if (!p.req_ready) begin
        error("lock_req_ready_o low with no request held");
      end
      if (p.req_valid && p.req_ready) begin
        job_c job;
        job          = new_job();
        job.lock     = 1'b1;
        job.chan     = p.req_chan;
        job.tag      = p.req_tag;
        job.transfer  = c;
        held          = job;
        last_transfer = c;
      end
    endfunction

    // =========================================================================
    // Tag races
    // =========================================================================

    function void join_group(group_c grp, job_c job, int side);
      job.grp      = grp;
      job.side     = side;
      job.optional = side != SideBoth;
      grp.members.push_back(job);
    endfunction

    // Every list a lock job can sit in
    function void remove_anywhere(job_c job);
      void'(remove_job(lock_errq, job));
      if (job.conv >= 0) begin
        void'(remove_job(convs[job.conv].lockq, job));
        void'(remove_job(convs[job.conv].results, job));
        if (convs[job.conv].cur == job) begin
          error($sformatf("model: %s of a tag race was dropped while converting", who(job)));
        end
      end
    endfunction

    function void resolve(group_c grp, bit side_a);
      if (grp == null || grp.resolved) return;
      grp.resolved = 1'b1;
      foreach (grp.members[i]) begin
        job_c job;
        job = grp.members[i];
        if (job.side == SideBoth) begin
          job.tag = side_a ? grp.old_tag : grp.new_tag;
          if (!side_a) job.transfer = grp.new_transfer;
        end else if (job.side != (side_a ? SideA : SideB)) begin
          remove_anywhere(job);
        end
        job.optional = 1'b0;
        job.grp      = null;
        job.side     = SideBoth;
      end
      void'(remove_group(grp));
      if (trace) begin
        $display("MODEL   [%0d] tag race on chan %0d resolved: %s", now, grp.chan,
                 side_a ? "old tag converted, new tag queued" : "old tag replaced");
      end
    endfunction

    function void resolve_for(job_c job);
      if (job.grp != null && job.side != SideBoth) resolve(job.grp, job.side == SideA);
    endfunction

    function void resolve_against(job_c job);
      if (job.grp != null && job.side != SideBoth) resolve(job.grp, job.side == SideB);
    endfunction

    // The old tag ended with an error that either side explains: the error
    // queue's entry on side B, or the taken job's own error on side A. What
    // is left is the new tag, on the taken job (side B) or on the queued
    // request (side A).
    function void consume_either(group_c grp, job_c error_job, job_c taken);
      remove_anywhere(error_job);
      foreach (grp.members[i]) begin
        if (grp.members[i] == error_job) begin
          grp.members.delete(i);
          break;
        end
      end
      error_job.grp    = null;
      taken.side       = SideB;
      taken.optional   = 1'b1;
      taken.tag        = grp.new_tag;
      taken.transfer   = grp.new_transfer;
      if (trace) $display("MODEL   [%0d] tag race on chan %0d: old tag %02h ended, either side", now,
                          grp.chan, grp.old_tag);
    endfunction

    function bit remove_group(group_c grp);
      foreach (groups[i]) begin
        if (groups[i] == grp) begin
          groups.delete(i);
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    function longint error_bound();
      return longint'((num_conv + 2) * (ErrDepth + 2) + 24);
    endfunction

    // =========================================================================
    // Results
    // =========================================================================

    // The job may carry this tag now, and the side of its race if it does
    function bit tag_fits(job_c job, int tag, output int side);
      side = -1;
      if (job.grp == null) return job.tag == tag;
      if (job.side == SideBoth) begin
        if (tag == job.grp.old_tag) side = SideA;
        else if (tag == job.grp.new_tag) side = SideB;
        return side >= 0;
      end
      side = job.side;
      return job.tag == tag;
    endfunction

    function bit result_error(job_c job);
      if (job.error) return 1'b1;
      if (job.converted && cal_bad[job.src]) return 1'b1;
      return 1'b0;
    endfunction

    function bit failed_path(int k, longint o);
      conv_c cv;
      cv = convs[k];
      if (cv.results.size() != 0) return 1'b0;
      return cv.failed || o <= cv.restart_at + num_conv + 14;
    endfunction

    function void output_cycle(longint c, const ref ports_t p);
      if (p.rsp_valid && p.safe_valid) error("lock response and safety sample in one cycle");
      if (p.rsp_valid) lock_output(c, p);
      if (p.safe_valid) safe_output(c, p);
    endfunction

    // Where a lock response may come from: the intake's error queue, a
    // converter's result register or a FAILED converter's queue. Entries of
    // open tag races may be passed over, which resolves their race.
    function void lock_output(longint c, const ref ports_t p);
      job_c found[$];
      int   path[$];
      int   conv[$];
      int   sides[$];
      int   pick;
      int   side;
      if (p.rsp_error && p.rsp_data != 0) begin
        error($sformatf("lock response tag %02h has the error flag and data %0h", p.rsp_tag,
                        p.rsp_data));
      end

      if (p.rsp_error) begin
        foreach (lock_errq[i]) begin
          if (tag_fits(lock_errq[i], p.rsp_tag, side)) begin
            found.push_back(lock_errq[i]);
            path.push_back(0);
            conv.push_back(-1);
            sides.push_back(side);
            break;
          end
          if (!lock_errq[i].optional) break;
        end
      end
      for (int k = 0; k < num_conv; k++) begin
        conv_c cv;
        cv = convs[k];
        foreach (cv.results[i]) begin
          if (cv.results[i].lock && tag_fits(cv.results[i], p.rsp_tag, side) &&
              result_error(cv.results[i]) == p.rsp_error) begin
            found.push_back(cv.results[i]);
            path.push_back(1);
            conv.push_back(k);
            sides.push_back(side);
            break;
          end
          if (!cv.results[i].optional) break;
        end
        if (p.rsp_error && failed_path(k, c)) begin
          foreach (cv.lockq[i]) begin
            if (tag_fits(cv.lockq[i], p.rsp_tag, side)) begin
              found.push_back(cv.lockq[i]);
              path.push_back(2);
              conv.push_back(k);
              sides.push_back(side);
              break;
            end
            if (!cv.lockq[i].optional) break;
          end
        end
      end

      if (found.size() == 0) begin
        error($sformatf("lock response tag %02h error %b data %0h matches no request owed a response (%s)",
                        p.rsp_tag, p.rsp_error, p.rsp_data, owed_tags()));
        return;
      end

      // A job outside any race first, then a race that both sides explain
      pick = 0;
      foreach (found[i]) begin
        if (found[i].grp == null) begin
          pick = i;
          break;
        end
      end
      if (found[pick].grp != null) begin
        foreach (found[i]) begin
          foreach (found[j]) begin
            if (found[i].grp == found[j].grp && found[i].side == SideB &&
                found[j].side == SideBoth && sides[j] == SideA) begin
              lock_consumed(c, p, found[i], 0, -1, 1'b0);
              consume_either(found[i].grp, found[i], found[j]);
              return;
            end
          end
        end
      end
      if (sides[pick] >= 0) resolve(found[pick].grp, sides[pick] == SideA);
      lock_consumed(c, p, found[pick], path[pick], conv[pick]);
    endfunction

    // Entries of open races passed over on the path the response took never
    // existed. When either of two paths explains the response, none is known
    // to be passed over.
    function void lock_consumed(longint c, ports_t p, job_c found, int path, int k,
                                bit passing = 1'b1);
      job_c list[$];
      case (path)
        0: list = lock_errq;
        1: list = convs[k].results;
        default: list = convs[k].lockq;
      endcase
      foreach (list[i]) begin
        if (list[i] == found || !passing) break;
        resolve_against(list[i]);
      end
      remove_anywhere(found);
      case (path)
        0: last_lock_error_out = c;
        1: result_checks(k, c, found);
        default: convs[k].last_output = c;
      endcase

      if (found.converted && !result_error(found)) begin
        bit clamped;
        int want;
        want = calibrate(mean_of(found), cal_offset[found.src], cal_gain[found.src], clamped);
        if (p.rsp_data != want) begin
          error($sformatf("lock response tag %02h data %0h, expected %0h (mean %0d of %p, offset %0d, gain %04h)",
                          p.rsp_tag, p.rsp_data, want, mean_of(found), found.samples,
                          cal_offset[found.src], cal_gain[found.src]));
        end
      end
      if (p.rsp_error) cause(EvLockError, CntLockErrors, c - 4, c + 3);
      lock_latency_check(c, found);
      lock_responses++;
      if (p.rsp_error) lock_error_responses++;
      last_output = c;
      if (trace) $display("MODEL   [%0d] %s answered, error %b", c, who(found), p.rsp_error);
    endfunction

    function string owed_entries();
      string text;
      text = "next:";
      for (int i = 0; i < scan_errq.size() && i < 4; i++) begin
        text = {text, $sformatf(" L%0d%s/p%0d%s(error queue)", scan_errq[i].laser,
                                scan_errq[i].kind ? "C" : "P", scan_errq[i].pass.number,
                                scan_errq[i].optional ? "?" : "")};
      end
      for (int k = 0; k < num_conv; k++) begin
        foreach (convs[k].results[i]) begin
          if (!convs[k].results[i].lock) begin
            text = {text, $sformatf(" L%0d%s(result %0d)", convs[k].results[i].laser,
                                    convs[k].results[i].kind ? "C" : "P", k)};
          end
        end
        for (int i = 0; i < convs[k].stream.size() && i < 3; i++) begin
          text = {text, $sformatf(" L%0d%s/p%0d%s(slot %0d%s)", convs[k].stream[i].laser,
                                  convs[k].stream[i].kind ? "C" : "P", convs[k].stream[i].pass.number,
                                  convs[k].stream[i].optional ? "?" : "", k,
                                  convs[k].failed ? " FAILED" : "")};
        end
      end
      return text;
    endfunction

    function string owed_tags();
      string text;
      text = "owed:";
      foreach (lock_errq[i]) text = {text, $sformatf(" %02h(errq)", lock_errq[i].tag)};
      for (int k = 0; k < num_conv; k++) begin
        foreach (convs[k].results[i]) begin
          text = {text, $sformatf(" %s(result %0d)", convs[k].results[i].lock ?
                                  $sformatf("%02h", convs[k].results[i].tag) :
                                  $sformatf("L%0d", convs[k].results[i].laser), k)};
        end
        foreach (convs[k].lockq[i]) text = {text, $sformatf(" %02h(queue %0d)", convs[k].lockq[i].tag, k)};
        if (convs[k].cur != null) text = {text, $sformatf(" %s(converting %0d)", who(convs[k].cur), k)};
      end
      return text;
    endfunction

    // Result pipeline bounds of a job that ended at its converter. A result
    // of an end of conversion with no other result waiting must leave within
    // AloneBound cycles, and timer_cycle holds every result to NumConv + 11.
    function void result_checks(int k, longint c, job_c job);
      longint latency;
      latency = c - job.end_cycle;
      if (latency < 1) error($sformatf("%s left in cycle %0d, before its end", who(job), c));
      if (latency > worst_result_latency) worst_result_latency = latency;
      if (job.timed_out || job.crowded) begin
        crowded_results++;
      end else begin
        alone_results++;
        if (latency > worst_alone_latency) worst_alone_latency = latency;
        if (latency > AloneBound) begin
          error($sformatf("%s ended at converter %0d in cycle %0d with no other result waiting and left %0d cycles later, bound %0d",
                          who(job), k, job.end_cycle, latency, AloneBound));
        end
      end
      convs[k].last_output = c;
    endfunction

    // Results that may wait for the pipeline at the end of cycle c. Scan
    // error entries count from their pass start and a FAILED converter's jobs
    // as its error results, because the ports do not show when they enter
    // the pipeline.
    function int results_waiting(longint c);
      int count;
      count = lock_errq.size();
      foreach (scan_errq[i]) if (scan_errq[i].pass.start_lo <= c) count++;
      for (int k = 0; k < num_conv; k++) begin
        conv_c cv;
        cv    = convs[k];
        count += cv.results.size();
        if (cv.failed || c <= cv.restart_at + num_conv + 14) begin
          count += cv.lockq.size();
          foreach (cv.stream[i]) if (stream_pickable(cv.stream[i], c)) count++;
        end
      end
      return count;
    endfunction

    // A result is crowded when another result waits in the cycle of its end
    function void crowd_cycle(longint c);
      if (results_waiting(c) >= 2) crowd_ended(c);
    endfunction

    // Results that ended in cycle c
    function void crowd_ended(longint c);
      for (int k = 0; k < num_conv; k++) begin
        foreach (convs[k].results[i]) if (convs[k].results[i].end_cycle == c) convs[k].results[i].crowded = 1'b1;
      end
    endfunction

    // Lock latency bound with LOCK_SHARE at least 1, on converters without
    // faults or quiet periods between transfer and response
    function void lock_latency_check(longint c, job_c job);
      longint latency;
      longint bound;
      int     q;
      if (job.transfer < 0) return;
      latency = c - job.transfer;
      if (latency > worst_lock_latency) worst_lock_latency = latency;
      if (job.errq || !job.converted || !job.clean || lock_share < 1) return;
      if (convs[job.conv].disturb_seq != job.seq_at_transfer) return;
      q     = job.q_ahead;
      bound = longint'(q + 2 + (q + 1 + lock_share - 1) / lock_share) * job_time(job.conv) +
              num_conv + 14;
      lock_bounds_checked++;
      if (latency > bound) begin
        error($sformatf("%s answered %0d cycles after its transfer, bound %0d (q %0d, J %0d)",
                        who(job), latency, bound, q, job_time(job.conv)));
      end
    endfunction

    function void safe_output(longint c, const ref ports_t p);
      job_c found;
      int   found_path;
      int   found_conv;
      if (p.safe_error && p.safe_data != 0) begin
        error($sformatf("safety sample laser %0d has the error flag and data %0h", p.safe_laser,
                        p.safe_data));
      end
      found      = null;
      found_path = -1;
      found_conv = -1;

      if (p.safe_error) begin
        foreach (scan_errq[i]) begin
          if (scan_errq[i].laser == p.safe_laser && scan_errq[i].kind == p.safe_kind) begin
            found      = scan_errq[i];
            found_path = 0;
            break;
          end
          if (!scan_errq[i].optional) break;
        end
      end
      for (int k = 0; k < num_conv && found == null; k++) begin
        conv_c cv;
        cv = convs[k];
        if (cv.results.size() != 0) begin
          job_c head;
          head = cv.results[0];
          if (!head.lock && head.laser == p.safe_laser && head.kind == p.safe_kind &&
              result_error(head) == p.safe_error) begin
            found      = head;
            found_path = 1;
            found_conv = k;
          end
        end else if (failed_path(k, c) && p.safe_error) begin
          foreach (cv.stream[i]) begin
            if (cv.stream[i].laser == p.safe_laser && cv.stream[i].kind == p.safe_kind &&
                stream_pickable(cv.stream[i], c)) begin
              found      = cv.stream[i];
              found_path = 2;
              found_conv = k;
              break;
            end
            if (!cv.stream[i].optional) break;
          end
        end
      end

      if (found == null) begin
        error($sformatf("safety sample laser %0d %s error %b data %0h matches no dispatched entry (%s)",
                        p.safe_laser, p.safe_kind ? "CURRENT" : "POWER", p.safe_error,
                        p.safe_data, owed_entries()));
        return;
      end

      case (found_path)
        0: begin
          while (scan_errq[0] != found) drop_entry(scan_errq.pop_front());
          void'(scan_errq.pop_front());
          if (found.optional) begin
            if (!held_maybe(found)) shadow_done(found, c);
            shadow_error(found);
            found.optional = 1'b0;
          end else begin
            entry_dispatched(found, found.pass.start_lo, c - 1);
          end
          if (found.parity != null) begin
            if (found.parity.lo > c) found.parity.lo = c - 1;
            found.parity.hi = c + 3;
          end
          last_scan_error_out = c;
        end
        1: begin
          void'(convs[found_conv].results.pop_front());
          result_checks(found_conv, c, found);
        end
        default: begin
          conv_c cv;
          cv = convs[found_conv];
          while (cv.stream[0] != found) drop_entry(cv.stream.pop_front());
          void'(cv.stream.pop_front());
          if (found.optional) begin
            if (!held_maybe(found)) shadow_done(found, c);
            shadow_entry(cv, found);
            found.optional = 1'b0;
          end else begin
            entry_dispatched(found, c - num_conv - 14, c - 1);
          end
          cv.last_output = c;
        end
      endcase

      if (found.converted && !result_error(found)) begin
        bit clamped;
        int want;
        want = calibrate(mean_of(found), cal_offset[found.src], cal_gain[found.src], clamped);
        if (p.safe_data != want) begin
          error($sformatf("safety sample laser %0d %s data %0h, expected %0h (mean %0d of %p, offset %0d, gain %04h)",
                          p.safe_laser, p.safe_kind ? "CURRENT" : "POWER", p.safe_data, want,
                          mean_of(found), found.samples, cal_offset[found.src], cal_gain[found.src]));
        end
      end
      if (p.safe_error) cause(EvScanError, CntScanErrors, c - 4, c + 3);
      safety_samples++;
      if (p.safe_error) safety_error_samples++;
      last_output = c;
      if (trace) $display("MODEL   [%0d] %s sampled, error %b", c, who(found), p.safe_error);
    endfunction

    // =========================================================================
    // Scan
    // =========================================================================

    // A pass made ahead has a start no earlier than start_lo, and no upper
    // bound until the pass before it ends
    function void new_pass(longint start_lo, longint start_hi, bit ahead = 1'b0);
      pass_c pass;
      pass          = new();
      pass.number   = ++pass_count;
      pass.start_lo = start_lo;
      pass.start_hi = start_hi;
      pass.period   = period();
      pass.end_lo   = start_lo;
      pass.end_hi   = start_hi;
      for (int k = 0; k < MaxConv; k++) begin
        pass.per_conv[k]     = 0;
        pass.seq_at_start[k] = convs[k].disturb_seq;
      end
      pass.doubt   = stopped_leftovers() || (passes.size() != 0 && passes[passes.size()-1].doubt);
      pass.overrun = new(start_lo + pass.period - 2,
                         ahead ? Forever : start_hi + pass.period + 3, 1'b1);
      events[EvOverrun].add(pass.overrun);
      counters[CntOverruns].add(pass.overrun);
      for (int i = 0; i < scan_length; i++) begin
        job_c job;
        int   src;
        job       = new_job();
        job.lock  = 1'b0;
        job.laser = scan_laser[i];
        job.kind  = scan_kind[i];
        job.entry = i;
        job.pass  = pass;
        job.made  = start_lo;
        pass.entries++;
        src       = (scan_kind[i] ? 128 : 64) + scan_laser[i];
        job.src   = src;
        pass.open++;
        if (scan_laser[i] >= num_lasers || !usable(src)) begin
          job.errq  = 1'b1;
          job.error = 1'b1;
          if (scan_laser[i] < num_lasers && route_bad[src]) begin
            job.parity = new(start_lo, Forever, 1'b0);
            events[EvParity].add(job.parity);
            counters[CntParity].add(job.parity);
          end
          scan_errq.push_back(job);
        end else begin
          job.conv = route_conv[src];
          job.mux  = route_mux[src];
          job.avg  = route_avg[src];
          pass.per_conv[job.conv]++;
          convs[job.conv].stream.push_back(job);
        end
      end
      passes.push_back(pass);
      if (trace) $display("MODEL   [%0d] pass %0d from cycle %0d to %0d, %0d entries", now, pass.number,
                          start_lo, start_hi, scan_length);
    endfunction

    // The pass in progress stops at once. A converter's next entry may sit in
    // its slot, or two of them where the controller may have taken one that
    // the ports do not show yet. Error entries may sit in the error queue or
    // the pipeline.
    function void stop_scan(longint c);
      foreach (passes[n]) begin
        pass_c pass;
        pass         = passes[n];
        pass.stopped = 1'b1;
        if (pass.start_lo <= c) passes_started++;
        if (pass.start_lo > c) begin
          pass.overrun.dead = 1'b1;
        end else if (c < pass.start_lo + pass.period - 2) begin
          pass.overrun.dead = 1'b1;
        end
      end
      for (int k = 0; k < num_conv; k++) begin
        conv_c cv;
        job_c  kept[$];
        int    allowed;
        cv      = convs[k];
        allowed = (cv.cur == null && !cv.converting) ? 2 : 1;

        // A FAILED converter empties its slot every cycle, so its entries may
        // have been dispatched as fast as the pipeline can take their results
        if (cv.failed || c <= cv.restart_at + num_conv + 14) allowed = num_conv + 16;
        foreach (cv.stream[i]) begin
          job_c job;
          job = cv.stream[i];
          if (job.optional || (job.pass.start_lo <= c && allowed > 0)) begin
            if (!job.optional) allowed--;
            job.optional = 1'b1;
            if (cv.failed) job.expire = c + num_conv + 24;
            kept.push_back(job);
          end
        end
        cv.stream = kept;
      end
      begin
        job_c kept[$];
        int   allowed;
        allowed = ErrDepth + 8;
        foreach (scan_errq[i]) begin
          job_c job;
          job = scan_errq[i];
          if (job.optional || (job.pass.start_lo <= c && allowed > 0)) begin
            if (!job.optional) allowed--;
            job.optional = 1'b1;
            job.expire   = c + error_bound() + 8;
            if (job.parity != null) job.parity.maybe = 1'b1;
            kept.push_back(job);
          end else if (job.parity != null) begin
            job.parity.dead = 1'b1;
          end
        end
        scan_errq = kept;
      end
      passes.delete();
      scan_stopped_at = c;
    endfunction

    function void conclude_pass(pass_c pass);
      longint deadline_lo;
      longint deadline_hi;
      bit     late;
      bit     on_time;
      pass.concluded = 1'b1;
      passes_started++;
      deadline_lo    = pass.start_lo + pass.period;
      deadline_hi    = pass.start_hi + pass.period;
      on_time        = pass.end_hi < deadline_lo - 2;
      late           = pass.end_lo > deadline_hi + 2;
      if (pass.doubt) pass.overrun.hi = Forever;
      else if (on_time) pass.overrun.dead = 1'b1;
      else if (late) pass.overrun.maybe = 1'b0;
      if (trace) begin
        $display("MODEL   [%0d] pass %0d ends between %0d and %0d, %s", now, pass.number,
                 pass.end_lo, pass.end_hi, on_time ? "on time" : late ? "late" : "on time or late");
      end
    endfunction

    function void scan_cycle(longint c);
      bit run;
      run = running();
      if (run && !scan_was_running) begin
        longint base;
        base = (table_write + 130 > c) ? table_write + 130 : c;
        new_pass(base - 1, base + 3);
      end else if (!run && scan_was_running) begin
        stop_scan(c);
      end
      scan_was_running = run;
      if (!run) return;

      if (passes.size() != 0 && passes[0].shadowed > 0 && c >= passes[0].shadow_expiry) begin
        drop_shadowed(passes[0]);
      end

      // Passes in order: the first concludes when every mandatory entry has
      // been dispatched, and passes are made ahead of the one in progress
      while (passes.size() != 0 && !passes[0].concluded && passes[0].open <= 0 &&
             passes[0].shadowed == 0 && (passes[0].entries != 0 || c >= passes[0].start_lo)) begin
        pass_c done;
        pass_c next;
        done = passes[0];
        conclude_pass(done);
        void'(passes.pop_front());
        if (passes.size() != 0) begin
          next = passes[0];
          if (done.doubt) begin
            // The end of a pass in doubt is not known, so neither is the next start
            next.doubt = 1'b1;
            next.start_lo      = done.start_lo + done.period;
            next.start_hi      = Forever;
          end else if (done.overrun.dead) begin
            next.start_lo = done.start_lo + done.period;
            next.start_hi = done.start_hi + done.period;
          end else if (!done.overrun.maybe) begin
            next.start_lo = done.end_lo + 1;
            next.start_hi = done.end_hi + 3;
          end else begin
            next.start_lo = done.start_lo + done.period;
            next.start_hi = (done.end_hi + 3 > done.start_hi + done.period) ? done.end_hi + 3 :
                            done.start_hi + done.period;
          end
          next.overrun.lo = next.start_lo + next.period - 2;
          next.overrun.hi = next.doubt ? Forever : next.start_hi + next.period + 3;
          next.end_lo     = next.start_lo;
          next.end_hi     = next.start_hi;
          for (int k = 0; k < MaxConv; k++) next.seq_at_start[k] = convs[k].disturb_seq;
        end
      end
      while (passes.size() < 3 || (passes.size() < 64 && short_ahead())) begin
        pass_c last;
        if (passes.size() == 0) new_pass(c, c + 3);
        else begin
          last = passes[passes.size()-1];
          new_pass(last.start_lo + last.period, last.start_hi + last.period, 1'b1);
        end
      end
    endfunction

    // =========================================================================
    // Status
    // =========================================================================

    // A job surely held in the cycles around r, so IDLE must read 0
    function bit sure_busy(longint r, output string why);
      why = "";
      if (groups.size() != 0) begin
        why = "a tag race is open";
        return 1'b1;
      end
      if (held != null && held.transfer <= r - 3) begin
        why = who(held);
        return 1'b1;
      end
      foreach (lock_errq[i]) begin
        if (!lock_errq[i].optional && lock_errq[i].made <= r - 3) begin
          why = who(lock_errq[i]);
          return 1'b1;
        end
      end
      for (int k = 0; k < num_conv; k++) begin
        conv_c cv;
        cv = convs[k];
        foreach (cv.lockq[i]) begin
          if (!cv.lockq[i].optional && cv.lockq[i].made <= r - 3) begin
            why = who(cv.lockq[i]);
            return 1'b1;
          end
        end
        if (cv.cur != null && cv.cur.first_start >= 0 && cv.cur.first_start <= r - 3) begin
          why = who(cv.cur);
          return 1'b1;
        end
        foreach (cv.results[i]) begin
          if (cv.results[i].end_cycle <= r - 3) begin
            why = who(cv.results[i]);
            return 1'b1;
          end
        end
      end
      return 1'b0;
    endfunction

    function bit anything_owed();
      if (held != null || groups.size() != 0 || lock_errq.size() != 0 || scan_errq.size() != 0) return 1'b1;
      for (int k = 0; k < num_conv; k++) begin
        if (convs[k].lockq.size() != 0 || convs[k].stream.size() != 0 ||
            convs[k].cur != null || convs[k].results.size() != 0) return 1'b1;
      end
      return 1'b0;
    endfunction

    function bit sure_idle(longint r);
      if (running() || scan_was_running || scan_stopped_at > r - 4) return 1'b0;
      if (anything_owed()) return 1'b0;
      return last_output <= r - 4 && last_transfer <= r - 4;
    endfunction

    function tri_e idle_state(longint r);
      string why;
      if (sure_busy(r, why)) return Low;
      if (sure_idle(r)) return High;
      return Either;
    endfunction

    function bit held_maybe(job_c job);
      return job.optional && (job.pass == null || job.pass.stopped);
    endfunction

    // STATUS.IDLE read or implied as 1: no entry of a stopped pass was held
    // after all. Entries of live passes may still be dispatched later.
    function void learn_idle(longint r);
      string why;
      if (sure_busy(r, why)) begin
        error($sformatf("STATUS.IDLE was 1 while %s was held", why));
        return;
      end
      begin
        job_c kept[$];
        foreach (scan_errq[i]) begin
          if (!held_maybe(scan_errq[i])) begin
            kept.push_back(scan_errq[i]);
          end else if (scan_errq[i].parity != null) begin
            scan_errq[i].parity.dead = 1'b1;
          end
        end
        scan_errq = kept;
      end
      for (int k = 0; k < num_conv; k++) begin
        job_c kept[$];
        foreach (convs[k].stream[i]) begin
          if (!held_maybe(convs[k].stream[i])) kept.push_back(convs[k].stream[i]);
        end
        convs[k].stream = kept;
      end
    endfunction

    function tri_e init_state(longint r);
      if (init_learned_low) return Low;
      if (r <= first_cycle + 250) return High;
      if (r >= first_cycle + 262) return Low;
      return Either;
    endfunction

    function tri_e scan_active_state(longint r);
      if (!running() && scan_stopped_at <= r - 3) return Low;
      return Either;
    endfunction

    function bit check_status(longint r, word_t value, output string why);
      tri_e state;
      why = "";
      if (value[31:24] != 0 || value[7:3] != 0) why = "unused bits set";
      state = idle_state(r);
      if (state != Either && value[0] != (state == High)) begin
        string busy;
        void'(sure_busy(r, busy));
        why = $sformatf("IDLE %b, expected %b%s", value[0], state == High,
                        busy != "" ? {" (", busy, " held)"} : "");
      end
      if (value[0] && state == Either) learn_idle(r);
      state = init_state(r);
      if (state != Either && value[1] != (state == High)) why = $sformatf("INIT %b, expected %b", value[1], state == High);
      if (!value[1] && state == Either) init_learned_low = 1'b1;
      state = scan_active_state(r);
      if (state != Either && value[2] != (state == High)) why = $sformatf("SCAN_ACTIVE %b, expected %b", value[2], state == High);
      for (int k = 0; k < 8; k++) begin
        conv_c cv;
        if (k >= num_conv) begin
          if (value[8+k] || value[16+k]) why = $sformatf("converter %0d bits set, not present", k);
          continue;
        end
        cv = convs[k];
        if (cv.cur != null && cv.cur.first_start >= 0 && cv.cur.first_start <= r - 2 && !value[8+k]) begin
          why = $sformatf("BUSY of converter %0d is 0 during a conversion", k);
        end
        if (idle_state(r) == High && value[8+k]) why = $sformatf("BUSY of converter %0d is 1 while idle", k);
        if (r - cv.failed_changed_at >= 4 && value[16+k] != cv.failed) begin
          why = $sformatf("FAILED of converter %0d is %b, expected %b", k, value[16+k], cv.failed);
        end
      end
      return why == "";
    endfunction

    function bit check_range(string name, int value, int lo, int hi, output string why);
      why = "";
      if (value < lo || value > hi) begin
        why = (lo == hi) ? $sformatf("%s reads %0d, expected %0d", name, value, lo) :
              $sformatf("%s reads %0d, expected %0d to %0d", name, value, lo, hi);
      end
      return why == "";
    endfunction

    function void event_range(int bit_index, longint r, output bit lo, output bit hi);
      int count_lo;
      int count_hi;
      events[bit_index].range(r, count_lo, count_hi);
      lo = count_lo > 0;
      hi = count_hi > 0;
    endfunction

    function bit check_events(longint r, word_t value, logic [31:0] mask, output string why);
      why = "";
      for (int b = 0; b < 32; b++) begin
        bit lo;
        bit hi;
        if (b >= NumEvents || !event_mask()[b] || !mask[b]) begin
          if (value[b]) why = $sformatf("bit %0d set, not an event in use", b);
          continue;
        end
        event_range(b, r, lo, hi);
        if (value[b] && !hi) why = $sformatf("event bit %0d set with no cause", b);
        if (!value[b] && lo) why = $sformatf("event bit %0d clear after its cause", b);
      end
      return why == "";
    endfunction

    // irq_o is checked LateCycles late, because some causes become known
    // only when their result reaches its port
    function void irq_cycle(longint c, const ref ports_t p);
      longint x;
      bit     sure;
      bit     maybe;
      logic [31:0] now_enable;
      logic [31:0] before_enable;
      irq_seen[c % 16]    = p.irq;
      enable_seen[c % 16] = irq_enable;
      x = c - LateCycles;
      if (x < first_cycle + 2) return;
      now_enable    = enable_seen[x % 16];
      before_enable = enable_seen[(x - 1) % 16];
      sure  = 1'b0;
      maybe = 1'b0;
      for (int b = 0; b < NumEvents; b++) begin
        bit lo;
        bit hi;
        if (!event_mask()[b]) continue;
        // The flop may hold IRQ_PENDING of this cycle or of the one before
        if (now_enable[b] && before_enable[b]) begin
          bit lo_now;
          event_range(b, x, lo_now, hi);
          event_range(b, x - 1, lo, hi);
          if (lo && lo_now) sure = 1'b1;
        end
        if (now_enable[b] || before_enable[b] || enable_seen[(x - 2) % 16][b]) begin
          event_range(b, x + 1, lo, hi);
          if (hi) maybe = 1'b1;
          event_range(b, x - 1, lo, hi);
          if (hi) maybe = 1'b1;
        end
      end
      if (irq_seen[x % 16] && !maybe) error($sformatf("irq_o high in cycle %0d with no enabled event pending", x));
      if (!irq_seen[x % 16] && sure) error($sformatf("irq_o low in cycle %0d with an enabled event pending", x));
    endfunction

    // =========================================================================
    // APB
    // =========================================================================

    function addr_kind_e decode(logic [ApbAddrW-1:0] addr, output int index);
      index = 0;
      if (addr[1:0] != 0) return AddrUnmapped;
      if (addr >= RegScanBase && addr < RegScanBase + 4 * ScanDepth) begin
        index = int'((addr - RegScanBase) >> 2);
        return AddrScanList;
      end
      if (addr >= RegRouteBase && addr < RegRouteBase + 4 * NumSources) begin
        index = int'((addr - RegRouteBase) >> 2);
        return present(index) ? AddrRoute : AddrUnmapped;
      end
      if (addr >= RegCalBase && addr < RegCalBase + 4 * CalDepth) begin
        index = int'((addr - RegCalBase) >> 2);
        return AddrCal;
      end
      if (addr >= RegConvBase && addr < RegConvBase + 8 * MaxConv) begin
        index = int'((addr - RegConvBase) >> 3);
        if (index >= num_conv) return AddrUnmapped;
        return addr[2] ? AddrConvMax : AddrConvMin;
      end
      case (addr)
        RegId, RegBuild, RegBuildDepth, RegCtrl, RegStatus, RegCommand, RegParityFlip, RegScanCtrl,
        RegScanLength, RegScanPeriod, RegSettle, RegFailLimit, RegLockShare, RegEvents,
        RegIrqEnable, RegIrqPending, RegTimeouts, RegSpurious, RegOverruns, RegParityErrs,
        RegLockErrors, RegScanErrors, RegClamps:
        return AddrRegister;
        default: return AddrUnmapped;
      endcase
    endfunction

    function int counter_of(logic [ApbAddrW-1:0] addr);
      case (addr)
        RegTimeouts:   return CntTimeouts;
        RegSpurious:   return CntSpurious;
        RegOverruns:   return CntOverruns;
        RegParityErrs: return CntParity;
        RegLockErrors: return CntLockErrors;
        RegScanErrors: return CntScanErrors;
        RegClamps:     return CntClamps;
        default:       return -1;
      endcase
    endfunction

    function word_t build_word();
      return word_t'(num_conv) | (word_t'(mux_w) << 4) | (word_t'(num_channels) << 8) |
             (word_t'(num_lasers) << 16) | (word_t'(adc_w) << 24);
    endfunction

    function word_t route_word(int s);
      return word_t'(route_en[s]) | (word_t'(route_conv[s]) << 4) | (word_t'(route_mux[s]) << 8) |
             (word_t'(route_avg[s]) << 16) | (word_t'(route_bad[s]) << 31);
    endfunction

    // Read value of a register whose value the model holds exactly
    function word_t exact_read(logic [ApbAddrW-1:0] addr, addr_kind_e kind, int index);
      case (kind)
        AddrScanList: return word_t'(scan_laser[index]) | (word_t'(scan_kind[index]) << 8);
        AddrRoute:    return route_word(index);
        AddrCal:      return word_t'(cal_offset[index] & 'hFFFF) | (word_t'(cal_gain[index]) << 16);
        AddrConvMin:  return word_t'(conv_min[index]);
        AddrConvMax:  return word_t'(conv_max[index]);
        default: ;
      endcase
      case (addr)
        RegId:         return IdValue;
        RegBuild:      return build_word();
        RegBuildDepth: return word_t'(lock_depth);
        RegCtrl:       return word_t'(ctrl_run);
        RegCommand:    return '0;
        RegParityFlip: return word_t'(flip_route) | (word_t'(flip_cal) << 1);
        RegScanCtrl:   return word_t'(scan_run);
        RegScanLength: return word_t'(scan_length);
        RegScanPeriod: return word_t'(scan_period);
        RegSettle:     return word_t'(settle);
        RegFailLimit:  return word_t'(fail_limit);
        RegLockShare:  return word_t'(lock_share);
        RegIrqEnable:  return irq_enable;
        default:       return '0;
      endcase
    endfunction

    function bit read_only(logic [ApbAddrW-1:0] addr, addr_kind_e kind);
      if (kind != AddrRegister) return 1'b0;
      return addr == RegId || addr == RegBuild || addr == RegBuildDepth || addr == RegStatus ||
             addr == RegIrqPending;
    endfunction

    function bit config_target(logic [ApbAddrW-1:0] addr, addr_kind_e kind);
      if (kind == AddrConvMin || kind == AddrConvMax || kind == AddrScanList || kind == AddrRoute ||
          kind == AddrCal) return 1'b1;
      return kind == AddrRegister && (addr == RegSettle || addr == RegFailLimit || addr == RegLockShare);
    endfunction

    function void apb_cycle(longint c, const ref ports_t p);
      if (p.psel && !p.penable) begin
        apb_setup          = c;
        apb_setup_in_reset = 1'b0;
      end
      if (!(p.psel && p.penable)) begin
        apb_waits = 0;
        return;
      end
      if (!p.pready) begin
        apb_waits++;
        return;
      end
      complete_access(c, p, apb_waits);
      apb_waits = 0;
    endfunction

    // Read data and the state that refusals depend on are those of the setup
    // cycle. An access set up in reset may take one wait state more.
    function void complete_access(longint c, const ref ports_t p, input int waits);
      addr_kind_e kind;
      int         index;
      tri_e       refused;
      tri_e       idle;
      tri_e       init;
      string      what;
      bit         needs_idle;
      bit         needs_init;
      kind       = decode(p.paddr, index);
      refused    = Low;
      needs_idle = 1'b0;
      needs_init = 1'b0;
      what       = $sformatf("%s %03h", p.pwrite ? "write" : "read", p.paddr);

      // Wait states
      if (apb_setup_in_reset && waits > 0) waits--;
      if (kind == AddrCal && !p.pwrite) begin
        if (waits > num_conv + 2) error($sformatf("%s took %0d wait states, bound %0d", what, waits, num_conv + 2));
        if (waits > worst_cal_waits) worst_cal_waits = waits;
      end else if (waits != 0) begin
        error($sformatf("%s took %0d wait states, expected none", what, waits));
      end

      // Refusals
      idle = idle_state(apb_setup);
      init = init_state(apb_setup);
      if (kind == AddrUnmapped) refused = High;
      if (kind == AddrCal && init != Low) begin
        refused    = (init == High) ? High : (refused == High ? High : Either);
        needs_init = 1'b1;
      end
      if (p.pwrite && refused != High) begin
        if (read_only(p.paddr, kind) || p.pstrb != 4'hF) refused = High;
        else if (config_target(p.paddr, kind) && (ctrl_run || idle == Low)) refused = High;
        else if (kind == AddrRegister && (p.paddr == RegScanLength || p.paddr == RegScanPeriod) &&
                 scan_run && (ctrl_run || idle == Low)) refused = High;
        else if (kind == AddrRegister && p.paddr == RegScanLength && p.pwdata[7:0] > 128) refused = High;
        else if (kind == AddrRegister && p.paddr == RegCtrl && p.pwdata[0] && init == High) refused = High;
        else begin
          if (config_target(p.paddr, kind) && idle == Either) needs_idle = 1'b1;
          if (kind == AddrRegister && (p.paddr == RegScanLength || p.paddr == RegScanPeriod) &&
              scan_run && idle == Either) needs_idle = 1'b1;
          if (kind == AddrRegister && p.paddr == RegCtrl && p.pwdata[0] && init == Either) needs_init = 1'b1;
          if (needs_idle || needs_init) refused = Either;
        end
      end

      if (refused != Either && p.pslverr != (refused == High)) begin
        error($sformatf("%s (data %08h, strobes %h) ended with pslverr %b, expected %b", what,
                        p.pwdata, p.pstrb, p.pslverr, refused == High));
        return;
      end
      if (refused == Either && !p.pslverr) begin
        if (needs_idle) learn_idle(apb_setup);
        if (needs_init) init_learned_low = 1'b1;
      end
      if (p.pslverr) begin
        refusals_compared++;
        if (!p.pwrite && p.prdata != 0) error($sformatf("refused %s returned %08h, expected zero", what, p.prdata));
        return;
      end

      if (p.pwrite) begin
        writes_compared++;
        apply_write(c, p.paddr, kind, index, p.pwdata);
      end else begin
        reads_compared++;
        check_read(apb_setup, p.paddr, kind, index, p.prdata);
      end
    endfunction

    function void check_read(longint c, logic [ApbAddrW-1:0] addr, addr_kind_e kind, int index,
                             word_t value);
      string why;
      int    counter;
      why     = "";
      counter = counter_of(addr);
      if (kind == AddrRegister && addr == RegStatus) begin
        void'(check_status(c, value, why));
      end else if (kind == AddrRegister && (addr == RegEvents || addr == RegIrqPending || counter >= 0)) begin
        late_cycle.push_back(c);
        late_addr.push_back(int'(addr));
        late_value.push_back(value);
        late_enable.push_back(irq_enable);
      end else begin
        word_t want;
        want = exact_read(addr, kind, index);
        if (value != want) why = $sformatf("expected %08h", want);
      end
      if (why != "") error($sformatf("read %03h returned %08h: %s", addr, value, why));
    endfunction

    function void late_reads(longint c, bit all);
      while (late_cycle.size() != 0 && (all || late_cycle[0] <= c - LateCycles)) begin
        longint r;
        logic [ApbAddrW-1:0] addr;
        word_t value;
        string why;
        int    counter;
        r       = late_cycle.pop_front();
        addr    = ApbAddrW'(late_addr.pop_front());
        value   = late_value.pop_front();
        counter = counter_of(addr);
        why     = "";
        if (addr == RegEvents) begin
          void'(check_events(r, value, '1, why));
          void'(late_enable.pop_front());
        end else if (addr == RegIrqPending) begin
          void'(check_events(r, value, late_enable.pop_front(), why));
        end else begin
          int lo;
          int hi;
          void'(late_enable.pop_front());
          counters[counter].range(r, lo, hi);
          if (value[31:16] != 0) why = "unused bits set";
          else void'(check_range("counter", int'(value), lo, hi, why));
        end
        if (why != "") error($sformatf("read %03h in cycle %0d returned %08h: %s", addr, r, value, why));
      end
    endfunction

    // A write takes effect at the edge that ends its access phase
    function void apply_write(longint c, logic [ApbAddrW-1:0] addr, addr_kind_e kind, int index,
                              word_t data);
      case (kind)
        AddrScanList: begin
          scan_laser[index] = int'(data[5:0]);
          scan_kind[index]  = data[8];
          table_write       = c;
          return;
        end
        AddrRoute: begin
          route_en[index]   = data[0];
          route_conv[index] = int'(data[6:4]);
          route_mux[index]  = int'(data[13:8]) & ((1 << mux_w) - 1);
          route_avg[index]  = int'(data[17:16]);
          route_bad[index]  = flip_route;
          table_write       = c;
          return;
        end
        AddrCal: begin
          cal_offset[index] = int'($signed(data[15:0]));
          cal_gain[index]   = int'(data[31:16]);
          cal_bad[index]    = flip_cal;
          return;
        end
        AddrConvMin: begin
          conv_min[index] = int'(data[15:0]);
          return;
        end
        AddrConvMax: begin
          conv_max[index] = int'(data[15:0]);
          return;
        end
        default: ;
      endcase
      case (addr)
        RegCtrl:       ctrl_run = data[0];
        RegCommand: begin
          for (int k = 0; k < num_conv; k++) if (data[k]) restart(k, c);
        end
        RegParityFlip: begin
          flip_route = data[0];
          flip_cal   = data[1];
        end
        RegScanCtrl:   scan_run = data[0];
        RegScanLength: scan_length = int'(data[7:0]);
        RegScanPeriod: scan_period = int'(data[23:0]);
        RegSettle:     settle = int'(data[15:0]);
        RegFailLimit:  fail_limit = int'(data[7:0]);
        RegLockShare:  lock_share = int'(data[7:0]);
        RegEvents: begin
          for (int b = 0; b < NumEvents; b++) if (data[b] && event_mask()[b]) events[b].clear(c);
        end
        RegIrqEnable:  irq_enable = data & event_mask();
        default: begin
          int counter;
          counter = counter_of(addr);
          if (counter >= 0) counters[counter].clear(c);
        end
      endcase
    endfunction

    // CONV_RESTART of a FAILED converter acts at the edge that ends the write
    // and returns it through a quiet period counted from the next cycle. It
    // sees the state before that edge, so it misses a converter that fails
    // in the same cycle.
    function void restart(int k, longint c);
      conv_c cv;
      cv = convs[k];
      if (!cv.failed || cv.failed_changed_at == c) return;
      cv.failed            = 1'b0;
      cv.fail_count        = 0;
      cv.failed_changed_at = c;
      cv.restart_at        = c;
      cv.lock_count        = -1;
      start_quiet(k, c + 1);
      if (trace) $display("MODEL   [%0d] converter %0d restarts, quiet until %0d", c, k, c + cv.quiet_wmax);
    endfunction

    // =========================================================================
    // Deadlines
    // =========================================================================

    function void timer_cycle(longint c);
      if (c % 16 == 0) begin
        for (int b = 0; b < NumEvents; b++) events[b].settle(c);
        for (int n = 0; n < NumCounters; n++) counters[n].settle(c);
      end

      // Result pipeline: every end of conversion on its port within NumConv + 11
      for (int k = 0; k < num_conv; k++) begin
        conv_c cv;
        cv = convs[k];
        // A result of one side of an open race that did not come never existed
        while (cv.results.size() != 0 && cv.results[0].optional &&
               c > cv.results[0].end_cycle + num_conv + 11) begin
          resolve_against(cv.results[0]);
        end
        if (cv.results.size() != 0 && c > cv.results[0].end_cycle + num_conv + 11) begin
          error($sformatf("%s ended at converter %0d in cycle %0d and was not on its port within NumConv + 11 cycles",
                          who(cv.results[0]), k, cv.results[0].end_cycle));
        end
        // Jobs at a FAILED converter end one a cycle while its result register is free
        if (cv.failed && c > cv.failed_changed_at + num_conv + 16 && c > cv.last_output + num_conv + 16) begin
          foreach (cv.lockq[i]) begin
            if (!cv.lockq[i].optional && c > cv.lockq[i].made + num_conv + 16) begin
              error($sformatf("%s waits at FAILED converter %0d and has not ended", who(cv.lockq[i]), k));
              break;
            end
          end
        end
      end

      // Error queues drain, one result a cycle over NumConv + 2 sources
      foreach (lock_errq[i]) begin
        if (!lock_errq[i].optional) begin
          longint from;
          from = (lock_errq[i].made > last_lock_error_out) ? lock_errq[i].made : last_lock_error_out;
          if (c > from + error_bound()) begin
            error($sformatf("%s was refused in cycle %0d and has no error response",
                            who(lock_errq[i]), lock_errq[i].made));
          end
          break;
        end
      end

      // Entries of a stopped pass that a FAILED converter or the error queue
      // would have ended by now were never dispatched
      if (c % 4 == 0) begin
        job_c kept[$];
        foreach (scan_errq[i]) begin
          if (held_maybe(scan_errq[i]) && c > scan_errq[i].expire) begin
            if (scan_errq[i].parity != null) scan_errq[i].parity.dead = 1'b1;
          end else begin
            kept.push_back(scan_errq[i]);
          end
        end
        scan_errq = kept;
        for (int k = 0; k < num_conv; k++) begin
          kept.delete();
          foreach (convs[k].stream[i]) begin
            if (!(held_maybe(convs[k].stream[i]) && c > convs[k].stream[i].expire)) begin
              kept.push_back(convs[k].stream[i]);
            end
          end
          convs[k].stream = kept;
        end
      end

      // Error entries of the pass in progress go out in list order
      foreach (scan_errq[i]) begin
        if (!scan_errq[i].optional) begin
          longint from;
          if (passes.size() == 0 || scan_errq[i].pass != passes[0] || passes[0].doubt) break;
          from = scan_errq[i].pass.start_hi + 140;
          if (last_scan_error_out > from) from = last_scan_error_out;
          if (c > from + error_bound()) begin
            error($sformatf("%s of pass %0d has no error sample", who(scan_errq[i]),
                            scan_errq[i].pass.number));
          end
          break;
        end
      end

      // A race whose error response did not come is side A
      begin
        group_c late[$];
        foreach (groups[i]) begin
          foreach (groups[i].members[j]) begin
            job_c   job;
            longint from;
            job  = groups[i].members[j];
            from = (groups[i].decided > last_lock_error_out) ? groups[i].decided : last_lock_error_out;
            if (job.side == SideB && find_job(lock_errq, job) >= 0 && c > from + error_bound()) begin
              late.push_back(groups[i]);
              break;
            end
          end
        end
        foreach (late[i]) resolve(late[i], 1'b1);
      end
    endfunction

    // =========================================================================
    // Queries
    // =========================================================================

    function int lock_open();
      int count;
      count = (held != null) ? 1 : 0;
      count += real_count(lock_errq);
      count += groups.size();
      for (int k = 0; k < num_conv; k++) begin
        count += real_count(convs[k].lockq);
        if (convs[k].cur != null && convs[k].cur.lock) count++;
        foreach (convs[k].results[i]) if (convs[k].results[i].lock && !convs[k].results[i].optional) count++;
      end
      return count;
    endfunction

    function int safety_open();
      int count;
      count = real_count(scan_errq);
      for (int k = 0; k < num_conv; k++) begin
        count += real_count(convs[k].stream);
        if (convs[k].cur != null && !convs[k].cur.lock) count++;
        foreach (convs[k].results[i]) if (!convs[k].results[i].lock) count++;
      end
      return count;
    endfunction

  endclass

endpackage
