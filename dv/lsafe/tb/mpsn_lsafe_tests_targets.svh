// =============================================================================
// mpsn_lsafe_tests_targets.svh : Tests that measure the block's targets
// =============================================================================

// =============================================================================
// Over-limit sample to laser_en_o low
// =============================================================================

// First cycle, up to limit cycles after from, in which laser_en_o[k] is low
task automatic first_low(int k, longint from, int limit, output longint low_cycle);
  low_cycle = -1;
  while (cycle < from + limit) begin
    @(posedge clk_i);
    if (low_cycle < 0 && cycle >= from && laser_en_o[k] === 1'b0) low_cycle = cycle;
  end
endtask

task automatic test_target_sample();
  longint port;
  longint low_cycle;
  int     worst;
  int     count;
  @(posedge clk_i);
  setup_block(0);
  worst = 0;
  count = 0;
  for (int round = 0; round < 4 * NumLasers && round < 64; round++) begin
    int k;
    bit kind;
    k    = round % NumLasers;
    kind = round % 3 == 2;
    bring_on(k);
    @(posedge clk_i);
    port = cycle + 2 + round % 3;
    plan_sample(port, k, kind, kind ? current_code(85.0 + round % 10) : power_code(8.5 + 0.1 * (round % 10)));
    first_low(k, port, 10, low_cycle);
    expect_true(low_cycle >= 0, $sformatf("laser %0d still on after its over-limit sample", k));
    if (low_cycle - port > worst) worst = int'(low_cycle - port);
    count++;
    clear_now(k);
  end
  note($sformatf("over-limit sample to laser_en_o low: %0d cycles after the port cycle at worst, %0d samples, target 4",
                 worst, count));
  expect_true(worst <= 4, $sformatf("sample to laser_en_o low took %0d cycles, target 4", worst));
endtask

// =============================================================================
// Spread by scope
// =============================================================================

task automatic test_target_spread();
  longint e;
  longint fall;
  int     worst_latch;
  int     worst_trip;
  @(posedge clk_i);
  setup_block(0);
  worst_latch = 0;
  worst_trip  = 0;
  if (NumLasers < 2) begin
    expect_true(1'b1, "needs two lasers");
    return;
  end
  for (int round = 0; round < 6; round++) begin
    int source;
    source = (round * 5) % NumLasers;
    write_ok(win(source, WinConfig), (round % 2 == 0) ? 32'h02 : 32'h01);
    for (int k = 0; k < NumLasers; k++) if (k != source) enable_now(k);
    wait_cycles(2 * TickCycles + 2);

    // From the source's cause latching at e, by a TEST accepted there
    @(posedge clk_i);
    e = cycle + 3;
    fork
      command(source, CmdTest, 1'b0, "TEST of the source", 0, e - 1);
    join_none
    spread_watch(source, e + 1, 0, worst_latch);
    wait fork;
    clear_now(source);
    wait_cycles(2);
    for (int k = 0; k < NumLasers; k++) if (k != source) clear_now(k);
    for (int k = 0; k < NumLasers; k++) if (k != source) enable_now(k);
    wait_cycles(2 * TickCycles + 2);

    // From the trip line falling in cycle fall
    @(posedge clk_i);
    fall = cycle + 3;
    trip_pulse(source, cycle + 2, 0.3, 0.5);
    spread_watch(source, fall, 1, worst_trip);
    wait_cycles(8);
    clear_now(source);
    wait_cycles(2);
    for (int k = 0; k < NumLasers; k++) if (k != source) clear_now(k);
    write_ok(win(source, WinConfig), 32'h00);
  end
  note($sformatf("spread by scope: held lasers low %0d edge after the source's cause latched (target 1), %0d cycles after the trip line fell (target within 5)",
                 worst_latch, worst_trip));
  expect_true(worst_latch <= 1, "spread later than one edge of the source's cause");
  expect_true(worst_trip <= 5, "spread later than five cycles of a trip line falling");
endtask

// Count from cycle from to the first cycle with every held laser low, that
// cycle counted as number first
task automatic spread_watch(int source, longint from, int first, inout int worst);
  longint all_low;
  all_low = -1;
  while (cycle < from + 12) begin
    logic [NumLasers-1:0] others;
    @(posedge clk_i);
    others         = laser_en_o;
    others[source] = 1'b0;
    if (all_low < 0 && cycle >= from && others === '0) all_low = cycle;
  end
  expect_true(all_low >= 0, "held lasers still on");
  if (all_low >= 0 && all_low - from + first > worst) worst = int'(all_low - from + first);
endtask

// =============================================================================
// Sample timeout
// =============================================================================

task automatic test_target_timeout();
  int     k;
  int     period;
  longint last;
  longint low_cycle;
  int     shortest;
  int     longest;
  @(posedge clk_i);
  setup_block(0);
  k        = laser(2);
  period   = 100;
  shortest = 1 << 30;
  longest  = 0;
  write_ok(AddrSampleTimeout, period);
  for (int round = 0; round < 24; round++) begin
    // Samples every 30 to 59 cycles keep the laser ON, then stop
    bring_on(k);
    for (int i = 0; i < 3 + round % 4; i++) begin
      drive_sample(k, KindPower, power_code(5.0));
      wait_cycles(25 + (round * 9 + i * 13) % 30);
    end
    @(posedge clk_i);
    last = cycle + 2;
    plan_sample(last, k, KindPower, power_code(5.0));
    first_low(k, last, 2 * period + 20, low_cycle);
    expect_true(low_cycle >= 0, "no NO_SAMPLE within twice the period");
    if (low_cycle >= 0) begin
      int latency;
      latency = int'(low_cycle - 1 - last);
      if (latency < shortest) shortest = latency;
      if (latency > longest) longest = latency;
    end
    expect_causes(k, cause_bit(4), "NO_SAMPLE");
    clear_now(k);
  end
  note($sformatf("sample timeout after the last good POWER sample: %0d to %0d cycles, SAMPLE_TIMEOUT %0d, target %0d to %0d",
                 shortest, longest, period, period, 2 * period + 4));
  expect_true(shortest >= period && longest <= 2 * period + 4, "sample timeout outside its bounds");
endtask

// =============================================================================
// Stopped clocks
// =============================================================================

task automatic test_target_clk_stop();
  longint r;
  real    stop_time;
  real    done_time;
  real    worst;
  int     limits[2] = '{64, 24};
  worst = 0.0;
  @(posedge clk_i);
  foreach (limits[i]) begin
    for (int round = 0; round < 2; round++) begin
      ref_period = (round == 0) ? RefFast : RefSlow;
      setup_block(0);
      write_ok(AddrClkLimit, limits[i]);
      for (int k = 0; k < NumLasers; k++) enable_now(k);
      wait_cycles(2 * TickCycles + 50 + 13 * round);
      u_sb.suspend("clk_i stopped");
      stop_clk();
      stop_time = $realtime;
      done_time = -1.0;
      while ($realtime - stop_time < (limits[i] + 12) * ref_period) begin
        #(0.1 * ref_period);
        if (done_time < 0.0 && all_off_and_fault()) done_time = $realtime;
      end
      expect_true(done_time > 0.0, "lasers on or fault_o low with clk_i stopped");
      if (done_time > 0.0) begin
        real cycles;
        cycles = (done_time - stop_time) / ref_period;
        note($sformatf("clk_i stopped, CLK_LIMIT %0d, reference period %.1f ns: lasers off and fault_o high after %.2f reference cycles",
                       limits[i], ref_period, cycles));
        expect_true(cycles <= real'(limits[i] + 4), "stopped clk_i not caught within CLK_LIMIT + 4");
      end
      start_clk();
      reset_block(3, r);
      wait_cycles(4);
    end
  end
  ref_period = RefFast;
endtask

task automatic test_target_ref_stop();
  longint r;
  longint last_ref;
  longint done_cycle;
  int     limits[2] = '{128, 40};
  @(posedge clk_i);
  foreach (limits[i]) begin
    for (int round = 0; round < 2; round++) begin
      ref_period = (round == 0) ? RefFast : RefSlow;
      setup_block(0);
      write_ok(AddrRefLimit, limits[i]);
      for (int k = 0; k < NumLasers; k++) enable_now(k);
      wait_cycles(2 * TickCycles + 50 + 7 * round);
      // The last toggle of the reference domain falls in clk_i cycle last_ref
      u_sb.suspend("ref_clk_i stopped");
      @(posedge ref_clk_i);
      ref_run    = 1'b0;
      last_ref   = cycle;
      done_cycle = -1;
      while (cycle < last_ref + limits[i] + 30) begin
        @(posedge clk_i);
        if (done_cycle < 0 && laser_en_o === '0) done_cycle = cycle;
      end
      expect_true(done_cycle >= 0, "lasers on with ref_clk_i stopped");
      note($sformatf("ref_clk_i stopped, REF_LIMIT %0d, reference period %.1f ns: every laser off after %0d core cycles",
                     limits[i], ref_period, done_cycle - last_ref));
      expect_true(done_cycle - last_ref <= limits[i] + 8, "stopped ref_clk_i not caught within REF_LIMIT + 8");
      expect_true(fault_o === 1'b1, "fault_o low with REF_CLOCK latched");
      start_ref();
      reset_block(3, r);
      wait_cycles(4);
    end
  end
  ref_period = RefFast;
endtask

// =============================================================================
// Start-up at every ratio
// =============================================================================

task automatic test_target_startup();
  longint r;
  real    periods[6] = '{40.0, 26.667, 17.778, 13.333, 11.111, 8.888};
  int     resets;
  resets = 0;
  @(posedge clk_i);
  foreach (periods[i]) begin
    for (int round = 0; round < 3; round++) begin
      ref_period = periods[i];
      wait_cycles(20 + 11 * round);
      #(0.37 * round * clk_period);
      reset_block(2 + round, r);
      wait_cycles(128 + 64 * 5 + 200);
      read_expect(AddrGlobalFault, 32'h0, '1, $sformatf("GLOBAL_FAULT after a reset at %.3f ns", ref_period));
      expect_true(fault_o === 1'b0, "fault_o high after reset");
      resets++;
    end
  end
  note($sformatf("start-up: no global fault after %0d resets, reference periods 8.9 to 40 ns", resets));
  ref_period = RefFast;
endtask

// =============================================================================
// Parity scan
// =============================================================================

task automatic test_target_parity();
  longint e;
  longint low_cycle;
  int     worst;
  @(posedge clk_i);
  setup_block(0);
  worst = 0;
  for (int round = 0; round < 12; round++) begin
    int k;
    k = (round * 7 + round / 3) % NumLasers;
    bring_on(k);
    wait_cycles(round % 5);
    @(posedge clk_i);
    e = cycle + 2;
    command(k, CmdInject, 1'b0, "INJECT", round % 4, e - 1);
    first_low(k, e, NumLasers + 10, low_cycle);
    expect_true(low_cycle >= 0, "no CONFIG fault after INJECT");
    if (low_cycle >= 0 && low_cycle - 1 - e > worst) worst = int'(low_cycle - 1 - e);
    command(k, CmdInject, 1'b0, "INJECT back", round % 4);
    wait_cycles(NumLasers + 5);
    clear_now(k);
  end
  note($sformatf("parity: flipped limit to CONFIG fault within %0d cycles, %0d lasers, target %0d",
                 worst, NumLasers, NumLasers + 4));
  expect_true(worst <= NumLasers + 4, "parity fault later than NumLasers + 4 cycles");
endtask

// =============================================================================
// Sample throughput
// =============================================================================

task automatic test_target_throughput(int count);
  longint           start;
  longint           sent;
  @(posedge clk_i);
  setup_block(0);
  write_ok(AddrTripCount, 3);
  write_ok(AddrLowCount, 3);
  for (int k = 0; k < NumLasers; k++) enable_now(k);
  wait_cycles(2 * TickCycles + 8);
  write_ok(AddrErrorCount, 0);
  write_ok(AddrDropCount, 0);
  seq_errors = 0;
  seq_drops  = 0;

  // One sample a cycle, in turn, at random and in bursts of one laser
  start             = cycle;
  sent              = seq_sent;
  seq_gap_percent   = 0;
  seq_error_percent = 3;
  seq_range_percent = 3;
  for (int part = 0; part < 3; part++) begin
    seq_mode = (part == 0) ? SeqRoundRobin : (part == 1) ? SeqRandom : SeqBurst;
    for (int i = 0; i < count / 3; i += 50) begin
      wait_cycles(50);
      if (i % 500 == 0) begin
        plan_sample(cycle + 2, $urandom_range(NumLasers - 1), KindPower, power_code(9.5));
      end
    end
  end
  seq_mode = SeqStop;
  wait_cycles(6);
  sent = seq_sent - sent;
  note($sformatf("sample throughput: %0d samples in %0d cycles, each checked to the cycle by the scoreboard",
                 sent, cycle - start));
  expect_true(sent >= cycle - start - 16, "the sequencer left cycles without a sample");
  read_expect(AddrErrorCount, seq_errors > 16'hFFFF ? 16'hFFFF : seq_errors, '1, "ERROR_COUNT against the samples sent");
  read_expect(AddrDropCount, seq_drops > 16'hFFFF ? 16'hFFFF : seq_drops, '1, "DROP_COUNT against the samples sent");
  read_all_registers();
endtask

// =============================================================================
// APB without wait states
// =============================================================================

task automatic test_target_apb(int count);
  logic [DataW-1:0] data;
  bit               error;
  @(posedge clk_i);
  setup_block(0);
  apb_worst_waits = 0;
  for (int i = 0; i < count; i++) begin
    int k;
    k = $urandom_range(NumLasers - 1);
    case ($urandom_range(4))
      0: apb_access(1'b0, GlobalAddrs[$urandom_range(25)], '0, 4'h0, data, error);
      1: apb_access(1'b0, win(k, win_reg_e'($urandom_range(7))), '0, 4'h0, data, error);
      2: apb_access(1'b1, win(k, WinCommand), cmd_word(cmd_e'($urandom_range(4, 1))), 4'hF, data, error);
      3: apb_access(1'b1, ApbAddrW'($urandom), $urandom, 4'($urandom), data, error);
      default: apb_access(1'b0, ApbAddrW'($urandom), '0, 4'h0, data, error);
    endcase
  end
  note($sformatf("APB: %0d accesses back to back, at most %0d wait states, target none",
                 count, apb_worst_waits));
  expect_true(apb_worst_waits == 0, "an access took wait states");
endtask

// =============================================================================
// Sub-period trip pulses
// =============================================================================

task automatic test_target_pulse();
  real              widths[6] = '{0.6, 0.4, 0.2, 0.1, 0.05, 0.02};
  real              shortest;
  logic [DataW-1:0] status;
  int               k;
  @(posedge clk_i);
  setup_block(0);
  shortest = 1.0;
  foreach (widths[i]) begin
    k = i % NumLasers;
    bring_on(k);
    @(posedge clk_i);
    trip_pulse(k, cycle + 1, 0.2 + 0.1 * (i % 3), widths[i]);
    wait_cycles(8);
    read_status(k, status);
    expect_true(status[1:0] == StateFault && status[19] == 1'b1,
                $sformatf("trip pulse of %.2f periods did not latch TRIP", widths[i]));
    if (status[19] && widths[i] < shortest) shortest = widths[i];
    clear_now(k);

    // The interlock catcher likewise
    bring_on(k);
    @(posedge clk_i);
    interlock_pulse(cycle + 1, 0.3, widths[i]);
    wait_cycles(8);
    read_expect(AddrGlobalFault, 32'h1, 32'h1, $sformatf("interlock pulse of %.2f periods", widths[i]));
    clear_global_now(1'b0);
    clear_now(k);
  end
  note($sformatf("sub-period trip pulse: %.2f of a clk_i period (%.0f ps) latched its cause",
                 shortest, shortest * clk_period * 1000.0));
  expect_true(shortest < 1.0, "no sub-period pulse latched");
endtask

// =============================================================================
// Settle time with the default tick
// =============================================================================

task automatic test_target_settle();
  longint e;
  longint on_cycle;
  int     settles[3] = '{10, 2, 0};
  int     shortest;
  int     longest;
  logic [DataW-1:0] status;
  @(posedge clk_i);
  setup_block(10);
  foreach (settles[i]) begin
    write_ok(AddrSettle, settles[i]);
    for (int round = 0; round < 3; round++) begin
      int k;
      k = (i * 3 + round) % NumLasers;
      wait_cycles(round * 173 % TickCycles);
      @(posedge clk_i);
      e = cycle + 2;
      command(k, CmdEnable, 1'b0, "ENABLE", 0, e - 1);
      on_cycle = -1;
      while (cycle < e + (settles[i] + 2) * TickCycles) begin
        longint setup;
        setup = cycle + 1;
        read_status(k, status);
        if (status[1:0] == StateOn) begin
          on_cycle = setup;
          break;
        end
      end
      expect_true(on_cycle >= 0, "laser never reached ON");
      if (on_cycle >= 0) begin
        int lasted;
        lasted = int'(on_cycle - e);
        note($sformatf("STARTING with SETTLE %0d and a tick of %0d cycles ended within %0d cycles of ENABLE",
                       settles[i], TickCycles, lasted));
        expect_true(lasted >= settles[i] * TickCycles && lasted <= (settles[i] + 1) * TickCycles + 2,
                    "STARTING outside SETTLE ticks and one tick more");
      end
      command(k, CmdDisable, 1'b0, "DISABLE");
    end
  end
endtask
