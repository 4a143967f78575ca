// =============================================================================
// mpsn_lsafe_check_tb.sv : Checker and limit store against a cycle model
// =============================================================================

`timescale 1ns / 1ps

module mpsn_lsafe_check_tb #(
    parameter int unsigned NumLasers = 16,
    parameter int unsigned AdcW      = 12
);

  import mpsn_lsafe_pkg::*;

  localparam int RandomCycles = 12000;
  localparam int WatchdogCycles = 60000;
  localparam int AdcMax = (1 << AdcW) - 1;
  localparam int Quiet = 4;

  typedef logic [AdcW-1:0] value_t;

  // ===========================================================================
  // Clock, reset and devices
  // ===========================================================================

  logic                   clk;
  logic                   rst_n;
  logic                   sample_valid;
  laser_t                 sample_laser;
  kind_e                  sample_kind;
  value_t                 sample_data;
  logic                   sample_error;
  laser_t                 check_laser;
  value_t                 check_limits        [NumLimits];
  run_t                   trip_count;
  run_t                   low_count;
  logic   [NumLasers-1:0] on;
  logic                   result_valid;
  laser_t                 result_laser;
  kind_e                  result_kind;
  value_t                 result_sample;
  logic                   result_over_power;
  logic                   result_over_current;
  logic                   result_under_power;
  logic                   result_warn;
  value_t                 last_power          [NumLasers];
  value_t                 last_current        [NumLasers];
  logic                   error_sample;
  logic                   drop_sample;
  logic                   write;
  laser_t                 write_laser;
  limit_e                 write_sel;
  value_t                 write_value;
  logic                   inject;
  laser_t                 inject_laser;
  limit_e                 inject_sel;
  laser_t                 host_laser;
  value_t                 host_limits         [NumLimits];
  logic   [NumLasers-1:0] limits_ok;
  logic   [NumLasers-1:0] parity_bad;

  initial clk = 1'b0;
  always #1.111 clk = ~clk;

  mpsn_lsafe_limits #(
      .NumLasers(NumLasers),
      .AdcW     (AdcW)
  ) u_limits (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .write_i       (write),
      .write_laser_i (write_laser),
      .write_sel_i   (write_sel),
      .write_value_i (write_value),
      .inject_i      (inject),
      .inject_laser_i(inject_laser),
      .inject_sel_i  (inject_sel),
      .check_laser_i (check_laser),
      .check_limits_o(check_limits),
      .host_laser_i  (host_laser),
      .host_limits_o (host_limits),
      .limits_ok_o   (limits_ok),
      .parity_bad_o  (parity_bad)
  );

  mpsn_lsafe_check #(
      .NumLasers(NumLasers),
      .AdcW     (AdcW)
  ) u_check (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .sample_valid_i       (sample_valid),
      .sample_laser_i       (sample_laser),
      .sample_kind_i        (sample_kind),
      .sample_data_i        (sample_data),
      .sample_error_i       (sample_error),
      .check_laser_o        (check_laser),
      .check_limits_i       (check_limits),
      .trip_count_i         (trip_count),
      .low_count_i          (low_count),
      .on_i                 (on),
      .result_valid_o       (result_valid),
      .result_laser_o       (result_laser),
      .result_kind_o        (result_kind),
      .result_sample_o      (result_sample),
      .result_over_power_o  (result_over_power),
      .result_over_current_o(result_over_current),
      .result_under_power_o (result_under_power),
      .result_warn_o        (result_warn),
      .last_power_o         (last_power),
      .last_current_o       (last_current),
      .error_sample_o       (error_sample),
      .drop_sample_o        (drop_sample)
  );

  int errors;
  int cycle;
  int results;
  int over_seen;
  int current_seen;
  int under_seen;
  int warn_seen;
  int saturated_seen;
  int back_to_back;
  int parity_seen;

  task automatic fail(string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
  endtask

  // ===========================================================================
  // Model of the specification's sample pipeline and limit checks
  // ===========================================================================

  typedef struct {
    bit    valid;
    int    laser;
    kind_e kind;
    int    data;
    int    limit[NumLimits];
  } stage_t;

  // Stored limits and flipped parity bits, as in the current cycle
  int     m_limit        [NumLasers] [NumLimits];
  bit     m_flipped      [NumLasers] [NumLimits];
  bit     m_rewrite      [NumLasers];
  int     m_scan;
  int     m_scanned;
  bit     m_scanned_ok;
  bit     m_scanned_bad;
  int     m_over         [NumLasers];
  int     m_current      [NumLasers];
  int     m_under        [NumLasers];
  stage_t m_captured;
  stage_t m_fetched;

  // Outputs expected in the cycle after the last edge
  bit     e_valid;
  int     e_laser;
  kind_e  e_kind;
  int     e_sample;
  bit     e_over_power;
  bit     e_over_current;
  bit     e_under_power;
  bit     e_warn;
  bit     e_error;
  bit     e_drop;
  int     e_last_power   [NumLasers];
  int     e_last_current [NumLasers];
  bit     e_ok           [NumLasers];
  bit     e_bad          [NumLasers];

  function automatic bit consistent_of(int n);
    return m_limit[n][LimitLow] < m_limit[n][LimitWarn]
        && m_limit[n][LimitWarn] <= m_limit[n][LimitTrip];
  endfunction

  function automatic bit failing_of(int n);
    bit failing;
    failing = 0;
    for (int k = 0; k < NumLimits; k++) failing |= m_flipped[n][k];
    return failing;
  endfunction

  function automatic int need(run_t count);
    return (count == 0) ? 1 : int'(count);
  endfunction

  function automatic int extended(int run);
    return (run >= 255) ? 255 : run + 1;
  endfunction

  task automatic model_reset();
    for (int n = 0; n < NumLasers; n++) begin
      for (int k = 0; k < NumLimits; k++) begin
        m_limit[n][k]   = AdcMax;
        m_flipped[n][k] = 0;
      end
      m_rewrite[n]      = 0;
      m_over[n]         = 0;
      m_current[n]      = 0;
      m_under[n]        = 0;
      e_last_power[n]   = 0;
      e_last_current[n] = 0;
      e_ok[n]           = 0;
      e_bad[n]          = 0;
    end
    m_scan           = 0;
    m_scanned        = -1;
    m_captured.valid = 0;
    m_fetched.valid  = 0;
    e_valid          = 0;
    e_over_power     = 0;
    e_over_current   = 0;
    e_under_power    = 0;
    e_warn           = 0;
    e_error          = 0;
    e_drop           = 0;
  endtask

  // One clock edge. Inputs are driven at the falling edge, so the values read
  // here are those of the cycle that this edge ends.
  task automatic model_edge();
    stage_t s;
    bit     hit;

    // Edge 3 of the fetched sample
    s              = m_fetched;
    e_valid        = s.valid;
    e_over_power   = 0;
    e_over_current = 0;
    e_under_power  = 0;
    e_warn         = 0;
    if (s.valid) begin
      e_laser  = s.laser;
      e_kind   = s.kind;
      e_sample = s.data;
      if (s.kind == KindPower) begin
        hit = s.data > s.limit[LimitTrip];
        m_over[s.laser] = hit ? extended(m_over[s.laser]) : 0;
        e_over_power = hit && m_over[s.laser] >= need(trip_count);
        e_warn = s.data > s.limit[LimitWarn];
        if (on[s.laser]) begin
          hit = s.data < s.limit[LimitLow];
          m_under[s.laser] = hit ? extended(m_under[s.laser]) : 0;
          e_under_power = hit && m_under[s.laser] >= need(low_count);
        end
        e_last_power[s.laser] = s.data;
      end else begin
        hit = s.data > s.limit[LimitCurrent];
        m_current[s.laser] = hit ? extended(m_current[s.laser]) : 0;
        e_over_current = hit && m_current[s.laser] >= need(trip_count);
        e_last_current[s.laser] = s.data;
      end
      if (m_over[s.laser] == 255 || m_current[s.laser] == 255) saturated_seen++;
    end
    for (int n = 0; n < NumLasers; n++) begin
      if (!on[n]) m_under[n] = 0;
    end

    // Edge 2: limits as stored in this cycle
    if (m_captured.valid && m_fetched.valid && m_captured.laser == m_fetched.laser) begin
      back_to_back++;
    end
    m_fetched = m_captured;
    for (int k = 0; k < NumLimits; k++) begin
      m_fetched.limit[k] = m_captured.valid ? m_limit[m_captured.laser][k] : 0;
    end

    // Edge 1: capture and counting
    e_error          = 0;
    e_drop           = 0;
    m_captured.valid = 0;
    if (sample_valid) begin
      if (int'(sample_laser) >= NumLasers) begin
        e_drop = 1;
      end else if (sample_error) begin
        e_error = 1;
      end else begin
        m_captured.valid = 1;
        m_captured.laser = int'(sample_laser);
        m_captured.kind  = sample_kind;
        m_captured.data  = int'(sample_data);
      end
    end

    // Flags of the laser whose limits the scan read in the cycle before,
    // then of a laser written at the last edge, from its limits as they stand.
    // The scan reads laser 0 in the first cycle after reset.
    if (m_scanned >= 0) begin
      e_ok[m_scanned]  = m_scanned_ok;
      e_bad[m_scanned] = m_scanned_bad;
    end
    for (int n = 0; n < NumLasers; n++) begin
      if (m_rewrite[n]) begin
        e_ok[n]  = consistent_of(n);
        e_bad[n] = failing_of(n);
      end
      m_rewrite[n] = 0;
    end
    m_scanned     = m_scan;
    m_scanned_ok  = consistent_of(m_scan);
    m_scanned_bad = failing_of(m_scan);
    m_scan        = (m_scan + 1) % NumLasers;

    // Writes and INJECT of this cycle take effect at this edge
    if (write) begin
      m_limit[write_laser][write_sel]   = int'(write_value);
      m_flipped[write_laser][write_sel] = 0;
      m_rewrite[write_laser]            = 1;
    end
    if (inject) begin
      m_flipped[inject_laser][inject_sel] = !m_flipped[inject_laser][inject_sel];
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      model_edge();
      cycle++;
    end
  end

  // ===========================================================================
  // Comparison at each falling edge
  // ===========================================================================

  task automatic compare();
    if (result_valid !== e_valid) begin
      fail($sformatf("result valid %b, expected %b", result_valid, e_valid));
    end else if (e_valid) begin
      if (result_laser !== laser_t'(e_laser) || result_kind !== e_kind
          || result_sample !== value_t'(e_sample)) begin
        fail($sformatf(
             "result laser %0d kind %0d sample %0d, expected %0d %0d %0d",
             result_laser,
             result_kind,
             result_sample,
             e_laser,
             e_kind,
             e_sample
             ));
      end
      if ({result_over_power, result_over_current, result_under_power, result_warn}
          !== {e_over_power, e_over_current, e_under_power, e_warn}) begin
        fail($sformatf(
             "laser %0d flags %b%b%b%b, expected %b%b%b%b",
             e_laser,
             result_over_power,
             result_over_current,
             result_under_power,
             result_warn,
             e_over_power,
             e_over_current,
             e_under_power,
             e_warn
             ));
      end
      results++;
      over_seen += int'(e_over_power);
      current_seen += int'(e_over_current);
      under_seen += int'(e_under_power);
      warn_seen += int'(e_warn);
    end else if ({result_over_power, result_over_current, result_under_power, result_warn} != 0) begin
      fail("result flags without a result");
    end
    if (error_sample !== e_error || drop_sample !== e_drop) begin
      fail($sformatf("error %b drop %b, expected %b %b", error_sample, drop_sample, e_error, e_drop
           ));
    end
    for (int n = 0; n < NumLasers; n++) begin
      if (last_power[n] !== value_t'(e_last_power[n])
          || last_current[n] !== value_t'(e_last_current[n])) begin
        fail($sformatf(
             "laser %0d last samples %0d %0d, expected %0d %0d",
             n,
             last_power[n],
             last_current[n],
             e_last_power[n],
             e_last_current[n]
             ));
      end
      if (limits_ok[n] !== e_ok[n] || parity_bad[n] !== e_bad[n]) begin
        fail($sformatf(
             "laser %0d consistent %b parity failing %b, expected %b %b",
             n,
             limits_ok[n],
             parity_bad[n],
             e_ok[n],
             e_bad[n]
             ));
      end
      parity_seen += int'(e_bad[n]);
    end
    for (int k = 0; k < NumLimits; k++) begin
      if (int'(host_laser) < NumLasers) begin
        if (host_limits[k] !== value_t'(m_limit[host_laser][k])) begin
          fail($sformatf(
               "host read of laser %0d limit %0d is %0d, expected %0d",
               host_laser,
               k,
               host_limits[k],
               m_limit[host_laser][k]
               ));
        end
      end else if (host_limits[k] !== '0) begin
        fail($sformatf("host read of absent laser %0d is not zero", host_laser));
      end
    end
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  // Cycles since a laser was last written or last left OFF. A laser is turned
  // on only with consistent limits and written only while off, as the laser
  // control and the register block guarantee.
  int quiet_write[NumLasers];
  int quiet_off  [NumLasers];

  function automatic int near(int value);
    int v;
    v = value + $urandom_range(0, 4) - 2;
    return (v < 0) ? 0 : (v > AdcMax) ? AdcMax : v;
  endfunction

  function automatic int pick_data(int n, kind_e kind);
    int choice;
    choice = $urandom_range(0, 5);
    case (choice)
      0: return $urandom_range(0, AdcMax);
      1: return near(m_limit[n][LimitTrip]);
      2: return near(m_limit[n][LimitWarn]);
      3: return near(m_limit[n][LimitLow]);
      4: return near(m_limit[n][LimitCurrent]);
      default: return near(m_limit[n][(kind==KindPower)?LimitLow : LimitCurrent]);
    endcase
  endfunction

  task automatic drive_idle();
    sample_valid = 0;
    sample_laser = '0;
    sample_kind  = KindPower;
    sample_data  = '0;
    sample_error = 0;
    write        = 0;
    write_laser  = '0;
    write_sel    = LimitTrip;
    write_value  = '0;
    inject       = 0;
    inject_laser = '0;
    inject_sel   = LimitTrip;
  endtask

  task automatic drive_sample(int n, kind_e kind, int data, bit error);
    sample_valid = 1;
    sample_laser = laser_t'(n);
    sample_kind  = kind;
    sample_data  = value_t'(data);
    sample_error = error;
  endtask

  task automatic drive_write(int n, limit_e sel, int value);
    write       = 1;
    write_laser = laser_t'(n);
    write_sel   = sel;
    write_value = value_t'(value);
  endtask

  // Limits kept in order (POWER_LOW < POWER_WARN <= POWER_TRIP) most of the time
  task automatic pick_write(int n);
    limit_e sel;
    bit     wild;
    sel  = limit_e'($urandom_range(0, NumLimits - 1));
    wild = $urandom_range(0, 7) == 0;
    if (wild) begin
      drive_write(n, sel, $urandom_range(0, AdcMax));
    end else begin
      case (sel)
        LimitLow: drive_write(n, sel, $urandom_range(0, m_limit[n][LimitWarn]));
        LimitWarn: drive_write(n, sel, $urandom_range(m_limit[n][LimitLow], m_limit[n][LimitTrip]));
        LimitTrip: drive_write(n, sel, $urandom_range(m_limit[n][LimitWarn], AdcMax));
        default: drive_write(n, sel, $urandom_range(AdcMax / 4, AdcMax));
      endcase
    end
  endtask

  task automatic step_on_states();
    bit may_start;
    for (int n = 0; n < NumLasers; n++) begin
      quiet_write[n]++;
      if (!on[n]) quiet_off[n]++;
      may_start = consistent_of(n) && quiet_write[n] > Quiet;
      if (on[n] && $urandom_range(0, 199) == 0) begin
        on[n]        = 0;
        quiet_off[n] = 0;
      end else if (!on[n] && may_start && $urandom_range(0, 49) == 0) begin
        on[n] = 1;
      end
    end
  endtask

  task automatic random_cycle(int error_percent, int drop_percent, int repeat_percent);
    int    n;
    kind_e kind;
    bit    error;
    drive_idle();
    if ($urandom_range(0, 99) < 85) begin
      if ($urandom_range(0, 99) < repeat_percent && m_captured.valid) begin
        n = m_captured.laser;
      end else begin
        n = $urandom_range(0, NumLasers - 1);
      end
      if (NumLasers < MaxLasers && $urandom_range(0, 99) < drop_percent) begin
        drive_sample($urandom_range(NumLasers, MaxLasers - 1), kind_e'($urandom_range(0, 1)),
                     $urandom_range(0, AdcMax), $urandom_range(0, 1));
      end else begin
        kind  = kind_e'($urandom_range(0, 1));
        error = $urandom_range(0, 99) < error_percent;
        drive_sample(n, kind, pick_data(n, kind), error);
      end
    end
    n = $urandom_range(0, NumLasers - 1);
    if ($urandom_range(0, 9) == 0 && !on[n] && quiet_off[n] > Quiet) begin
      pick_write(n);
      quiet_write[n] = 0;
    end else if ($urandom_range(0, 149) == 0) begin
      inject       = 1;
      inject_laser = laser_t'($urandom_range(0, NumLasers - 1));
      inject_sel   = limit_e'($urandom_range(0, NumLimits - 1));
    end
    host_laser = laser_t'($urandom_range(0, 63));
    if ($urandom_range(0, 499) == 0) trip_count = run_t'($urandom_range(0, 6));
    if ($urandom_range(0, 499) == 0) low_count = run_t'($urandom_range(0, 6));
    step_on_states();
  endtask

  task automatic tick();
    @(posedge clk);
    @(negedge clk);
    compare();
    if (cycle > WatchdogCycles) begin
      $display("TEST FAILED");
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  endtask

  // A long run of one laser above POWER_TRIP and CURRENT_MAX, with samples of
  // other lasers and errors between, so the runs reach and hold at 255
  task automatic hammer(int n, run_t count);
    int choice;
    drive_idle();
    on[n] = 0;
    repeat (Quiet + 1) tick();
    drive_write(n, LimitTrip, AdcMax / 2);
    tick();
    drive_write(n, LimitCurrent, AdcMax / 2);
    tick();
    quiet_write[n] = 0;
    drive_idle();
    trip_count = count;
    for (int i = 0; i < 1600; i++) begin
      drive_idle();
      choice = $urandom_range(0, 5);
      case (choice)
        0: drive_sample((n + 1) % NumLasers, KindPower, AdcMax, 0);
        1: drive_sample(n, KindPower, AdcMax / 2, 1);
        2, 3: drive_sample(n, KindPower, $urandom_range(AdcMax / 2 + 1, AdcMax), 0);
        default: drive_sample(n, KindCurrent, $urandom_range(AdcMax / 2 + 1, AdcMax), 0);
      endcase
      host_laser = laser_t'(n);
      tick();
    end
    drive_sample(n, KindPower, AdcMax / 2, 0);
    tick();
    drive_idle();
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    int n;
    errors = 0;
    cycle = 0;
    results = 0;
    rst_n = 0;
    on = '0;
    trip_count = TripCountReset;
    low_count = LowCountReset;
    host_laser = '0;
    drive_idle();
    model_reset();
    for (int i = 0; i < NumLasers; i++) begin
      quiet_write[i] = Quiet + 1;
      quiet_off[i]   = Quiet + 1;
    end

    // Samples during reset are ignored
    repeat (3) @(negedge clk);
    drive_sample(0, KindPower, AdcMax, 0);
    @(negedge clk);
    drive_idle();
    rst_n = 1;
    compare();

    // Reset limits read as all ones, consistent flags low
    repeat (NumLasers + 2) tick();

    // Every laser gets ordered limits
    for (int i = 0; i < NumLasers; i++) begin
      drive_write(i, LimitLow, AdcMax / 8 + i);
      tick();
      drive_write(i, LimitWarn, AdcMax / 2 + i);
      tick();
      drive_write(i, LimitTrip, 3 * AdcMax / 4 + i);
      tick();
      drive_write(i, LimitCurrent, AdcMax / 2);
      tick();
    end
    drive_idle();
    tick();

    for (int i = 0; i < RandomCycles; i++) begin
      random_cycle(5, 3, 30);
      tick();
    end

    // Back-to-back samples of one laser with counts of two and three
    trip_count = 8'd2;
    low_count  = 8'd3;
    for (int i = 0; i < 2000; i++) begin
      random_cycle(0, 0, 90);
      tick();
    end

    n = $urandom_range(0, NumLasers - 1);
    hammer(n, 8'd255);
    hammer((n + 3) % NumLasers, 8'd0);
    trip_count = TripCountReset;

    for (int i = 0; i < RandomCycles; i++) begin
      random_cycle(10, 10, 50);
      tick();
    end

    // Reset in mid-stream clears the pipeline and the runs
    random_cycle(0, 0, 0);
    @(posedge clk);
    #0.3 rst_n = 0;
    model_reset();
    on = '0;
    drive_sample(0, KindCurrent, AdcMax, 1);
    @(negedge clk);
    drive_idle();
    @(negedge clk);
    rst_n = 1;
    compare();
    for (int i = 0; i < 2000; i++) begin
      random_cycle(5, 5, 30);
      tick();
    end

    $display("NOTE    %0d results: %0d over-power, %0d over-current, %0d under-power, %0d warn",
             results, over_seen, current_seen, under_seen, warn_seen);
    $display(
        "NOTE    %0d back-to-back pairs, %0d saturated results, %0d laser-cycles failing parity",
        back_to_back, saturated_seen, parity_seen);
    if (over_seen == 0 || current_seen == 0 || under_seen == 0 || warn_seen == 0
        || saturated_seen == 0 || back_to_back == 0 || parity_seen == 0) begin
      fail("a result kind was never produced");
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
