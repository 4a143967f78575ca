// =============================================================================
// mpsn_wlock_tests_loop.svh : Closed-loop targets and review cases
// =============================================================================

// =============================================================================
// Shared steps
// =============================================================================

localparam real LockTarget     = 32.0;
localparam real StepTarget     = 40.0;

function automatic real fwhm_part(real divisor);
  return ring_fwhm / divisor;
endfunction

task automatic measure_start();
  measure_clear();
  meas_on = 1'b1;
endtask

function automatic void measure_totals(int first, int last, output real mean_abs,
                                       output real mean_signed, output real worst,
                                       output int unsigned count);
  real sum_abs;
  real sum;
  sum_abs = 0.0;
  sum     = 0.0;
  worst   = 0.0;
  count   = 0;
  for (int c = first; c <= last; c++) begin
    sum_abs += meas_abs[c];
    sum     += meas_sum[c];
    count   += meas_count[c];
    if (meas_worst[c] > worst) begin
      worst = meas_worst[c];
    end
  end
  mean_abs    = (count > 0) ? sum_abs / real'(count) : 0.0;
  mean_signed = (count > 0) ? sum / real'(count) : 0.0;
endfunction

function automatic string yes_no(bit value);
  return value ? "yes" : "no";
endfunction

function automatic void clear_drops();
  for (int c = 0; c < NumChannels; c++) begin
    lock_drops[c] = 0;
  end
endfunction

task automatic check_all_locked(int first, int last, string what);
  for (int c = first; c <= last; c++) begin
    if (locked_o[c] !== 1'b1) begin
      fail($sformatf("%s: channel %0d not LOCKED", what, c));
    end
  end
endtask

// =============================================================================
// acquire: every channel from ENABLE to LOCKED
// =============================================================================

// Sweeps of half_width codes around each resonance, or the reset sweep range
// for a half_width of zero. Placing 1 moves every channel to its sweep start
// at FastStep before the ENABLE, placing 2 at MOVE_STEP, all channels at
// once. Placing 0 leaves each to move there while it holds the token.
task automatic test_acquire(int half_width, int placing);
  longint      last_poll  [NumChannels];
  longint      locking_at [NumChannels];
  longint      swept_at   [NumChannels];
  bit          locking    [NumChannels];
  bit          all_locked;
  real         updates;
  real         worst;
  real         worst_locking;
  int          worst_chan;
  int          locked_count;
  longint      start;
  longint      limit;
  state_view_t view;

  plan_spread();
  start_run();
  if (placing == 1) begin
    acquire(0, NumChannels - 1, half_width, 1'b0);
  end else begin
    for (int c = 0; c < NumChannels && half_width > 0; c++) begin
      set_channel(c, 0, clamp_code(plan[c] - half_width), clamp_code(plan[c] + half_width), 0,
                  clamp_code(plan[c] - half_width));
    end
    if (placing == 2) begin
      for (int c = 0; c < NumChannels; c++) begin
        send_command(c, CmdManual);
      end
      for (int c = 0; c < NumChannels; c++) begin
        wait_mode(c, ModeManual, 66000 / 8 * frame_cycles(), "placing move");
      end
    end
    for (int c = 0; c < NumChannels; c++) begin
      send_command(c, CmdEnable);
    end
  end
  start = cycle;
  if (half_width == 0) begin
    limit = NumChannels * (2048 * 6 + 65536 / 8 + 4) * frame_cycles() + 40 * update_cycles();
  end else begin
    limit = NumChannels * (longint'(2 * half_width / 32 + 1) * 6 + half_width / 4 +
                           ((placing == 0) ? 65536 / 8 : 0) + 4) * frame_cycles() +
            40 * update_cycles();
  end
  for (int c = 0; c < NumChannels; c++) begin
    last_poll[c] = cycle;
    swept_at[c]  = -1;
    locking[c]   = 1'b0;
  end

  // The sweep ends after the last read that finds it, and LOCKING is entered
  // after the last read before it, so both intervals are taken long
  forever begin
    all_locked = 1'b1;
    for (int c = 0; c < NumChannels; c++) begin
      if (locked_o[c] === 1'b1 && locking[c]) begin
        continue;
      end
      all_locked = 1'b0;
      if (locking[c]) begin
        continue;
      end
      read_state(c, view);
      if (view.mode == ModeSweep) begin
        swept_at[c] = cycle;
      end
      if (view.mode == ModeLocking || view.mode == ModeLocked) begin
        locking[c]    = 1'b1;
        locking_at[c] = last_poll[c];
        if (swept_at[c] < 0) begin
          swept_at[c] = last_poll[c];
        end
      end else begin
        last_poll[c] = cycle;
      end
      poll_gap();
    end
    if (all_locked || cycle - start > limit) begin
      break;
    end
    @(posedge clk_i);
  end

  worst         = 0.0;
  worst_locking = 0.0;
  worst_chan    = -1;
  locked_count  = 0;
  for (int c = 0; c < NumChannels; c++) begin
    if (locked_o[c] !== 1'b1 || !locking[c]) begin
      read_state(c, view);
      fail($sformatf("channel %0d in %s after %0d cycles", c, mode_name(view.mode),
                     cycle - start));
      continue;
    end
    locked_count++;
    updates = real'(locked_rise_cycle[c] - swept_at[c]) / real'(update_cycles());
    if (updates > worst) begin
      worst      = updates;
      worst_chan = c;
    end
    updates = real'(locked_rise_cycle[c] - locking_at[c]) / real'(update_cycles());
    if (updates > worst_locking) begin
      worst_locking = updates;
    end
  end
  summary($sformatf("acquisition: %0d of %0d channels LOCKED, worst %.1f updates from the end of the sweep to LOCKED (channel %0d), target %.0f; worst %.1f updates from LOCKING entry; sweep ranges of %0d codes, %.1f ms in all",
                    locked_count, NumChannels, worst, worst_chan, LockTarget, worst_locking,
                    (half_width == 0) ? 65536 : 2 * half_width, real'(cycle - start) * 2.222e-6));
  if (worst > LockTarget) begin
    fail($sformatf("a channel took %.1f updates to lock after its sweep", worst));
  end
endtask

// =============================================================================
// accuracy: detuning of every LOCKED channel
// =============================================================================

task automatic test_accuracy(int updates);
  real         mean_abs;
  real         mean_signed;
  real         worst;
  int unsigned count;

  plan_spread();
  start_run();
  acquire(0, NumChannels - 1);
  wait_cycles(4 * update_cycles());
  clear_drops();
  measure_start();
  wait_cycles(updates * update_cycles());
  meas_on = 1'b0;
  measure_totals(0, NumChannels - 1, mean_abs, mean_signed, worst, count);
  summary($sformatf("accuracy: mean detuning %.2f codes (signed %.2f), target %.0f; worst update %.1f codes, target %.0f; %0d channels over %0d updates, %0d dither periods",
                    mean_abs, mean_signed, fwhm_part(32.0), worst, fwhm_part(8.0), NumChannels,
                    updates, count));
  if (count == 0) begin
    fail("no detuning measured");
  end
  if (mean_abs > fwhm_part(32.0) || worst > fwhm_part(8.0)) begin
    fail($sformatf("detuning mean %.2f worst %.1f codes", mean_abs, worst));
  end
  if (drops_of(0, NumChannels - 1) != 0) begin
    fail("a channel lost its lock while measured");
  end
endtask

// =============================================================================
// tracking: a resonance drift of FWHM/64 per update
// =============================================================================

task automatic test_tracking(int updates);
  real         mean_abs;
  real         mean_signed;
  real         worst;
  real         sine_worst;
  int unsigned count;
  int unsigned unlocks;
  int unsigned sine_unlocks;

  plan_spread();
  start_run();
  acquire(0, NumChannels - 1);
  wait_cycles(3 * update_cycles());
  clear_drops();
  measure_start();
  drift_ramp(fwhm_part(64.0) / real'(update_cycles()));
  wait_cycles(updates * update_cycles());
  drift_ramp(0.0);
  meas_on = 1'b0;
  measure_totals(0, NumChannels - 1, mean_abs, mean_signed, worst, count);
  unlocks = drops_of(0, NumChannels - 1);
  summary($sformatf("tracking: ramp of %.0f codes per update for %0d updates, %0d unlocks (target 0), worst detuning %.1f codes, mean %.2f",
                    fwhm_part(64.0), updates, unlocks, worst, mean_abs));
  if (unlocks != 0) begin
    fail($sformatf("%0d unlocks under a drift of FWHM/64 per update", unlocks));
  end
  check_all_locked(0, NumChannels - 1, "tracking");

  // A sine of the same largest slope
  clear_drops();
  measure_start();
  drift_sine_period = 20.0 * real'(update_cycles());
  drift_sine_amp    = fwhm_part(64.0) * 20.0 / (2.0 * Pi);
  drift_sine_start  = cycle;
  wait_cycles(40 * update_cycles());
  drift_level    = drift_at(cycle);
  drift_sine_amp = 0.0;
  meas_on = 1'b0;
  measure_totals(0, NumChannels - 1, mean_abs, mean_signed, sine_worst, count);
  sine_unlocks = drops_of(0, NumChannels - 1);
  note($sformatf("sine drift of the same slope: %0d unlocks, worst detuning %.1f codes",
                 sine_unlocks, sine_worst));
  if (sine_unlocks != 0) begin
    fail($sformatf("%0d unlocks under a sine drift of FWHM/64 per update", sine_unlocks));
  end
endtask

// =============================================================================
// step: a resonance step of FWHM/4 with the neighbours LOCKED
// =============================================================================

task automatic test_step();
  int     c;
  longint step_at;
  longint last_bad;
  longint back_at;
  int unsigned seen;
  real    updates;
  bit     settled;
  bit     neighbours;

  c = NumChannels / 2;
  plan_only(c - 1, c + 1, 20000.0, 12000.0);
  start_run();
  acquire(c - 1, c + 1);
  wait_cycles(3 * update_cycles());
  clear_drops();

  step_at        = cycle;
  last_bad       = cycle;
  back_at        = -1;
  seen           = bias_count[c];
  ring_offset[c] = ring_offset[c] + fwhm_part(4.0);

  // The return is the first dither period from which the bias stays close
  while (cycle - step_at < 50 * update_cycles()) begin
    @(posedge clk_i);
    if (bias_count[c] != seen) begin
      seen = bias_count[c];
      if (abs_real(bias_detune[c]) > fwhm_part(32.0)) begin
        last_bad = bias_seen_cycle[c];
        back_at  = -1;
      end else if (back_at < 0) begin
        back_at = bias_seen_cycle[c];
      end
    end
  end
  settled    = back_at >= 0 && cycle - last_bad > 5 * update_cycles();
  updates    = settled ? real'(back_at - step_at) / real'(update_cycles()) : 50.0;
  neighbours = lock_drops[c - 1] == 0 && lock_drops[c + 1] == 0 && locked_o[c - 1] && locked_o[c + 1];
  summary($sformatf("step: FWHM/4 step back within FWHM/32 in %.1f updates (target %.0f), neighbours stayed LOCKED: %s, channel itself unlocked %0d times",
                    updates, StepTarget, yes_no(neighbours), lock_drops[c]));
  if (!settled || updates > StepTarget) begin
    fail($sformatf("the step did not return within FWHM/32 in %.0f updates", StepTarget));
  end
  if (!neighbours) begin
    fail("a neighbour lost its lock during the step");
  end
endtask

// =============================================================================
// hold: no bias change while held, lock regained without a sweep
// =============================================================================

task automatic test_hold_target();
  int          losses  [NumChannels];
  int          reacqs  [NumChannels];
  int          bias    [NumChannels];
  int unsigned writes  [NumChannels];
  int unsigned changes;
  int          moved;
  longint      start;
  real         worst;
  bit          no_sweep;
  logic [3:0]  events;
  int          bias_now;

  plan_spread();
  start_run();
  acquire(0, NumChannels - 1);
  wait_cycles(3 * update_cycles());
  for (int c = 0; c < NumChannels; c++) begin
    read_counts(c, losses[c], reacqs[c]);
    clear_events(c);
  end

  drive_hold(1'b1);
  wait_frames(1);
  wait_cycles(40);
  for (int c = 0; c < NumChannels; c++) begin
    writes[c] = dac_writes[c];
    read_bias(c, bias[c]);
  end

  // The resonances move by less than FWHM/8 and one laser drops out
  for (int c = 0; c < NumChannels; c++) begin
    ring_offset[c] = ring_offset[c] + 48.0;
  end
  laser_on[NumChannels / 2] = 1'b0;
  wait_cycles(3 * update_cycles());
  laser_on[NumChannels / 2] = 1'b1;
  wait_cycles(5 * update_cycles());

  changes = 0;
  for (int c = 0; c < NumChannels; c++) begin
    changes += dac_writes[c] - writes[c];
    read_bias(c, bias_now);
    if (bias_now != bias[c]) begin
      changes++;
    end
  end

  drive_hold(1'b0);
  start = cycle;
  for (int c = 0; c < NumChannels; c++) begin
    wait_locked(c, 40 * update_cycles(), "lock after the hold");
  end
  worst    = 0.0;
  no_sweep = 1'b1;
  for (int c = 0; c < NumChannels; c++) begin
    int now_losses;
    int now_reacqs;
    if (real'(locked_rise_cycle[c] - start) / real'(update_cycles()) > worst) begin
      worst = real'(locked_rise_cycle[c] - start) / real'(update_cycles());
    end
    read_counts(c, now_losses, now_reacqs);
    read_events(c, events);
    if (now_reacqs != reacqs[c] || events[EvReacquire]) begin
      no_sweep = 1'b0;
    end
  end
  moved = 48;
  summary($sformatf("hold: %0d code or bias changes while held (target 0); lock regained without a sweep after a %0d-code move: %s, in %.1f updates",
                    changes, moved, yes_no(no_sweep), worst));
  if (changes != 0) begin
    fail("a code or a bias changed while held");
  end
  if (!no_sweep) begin
    fail("a channel re-acquired after the hold");
  end
endtask

// =============================================================================
// range: lock near both ends and the middle of the heater range (WL-01)
// =============================================================================

task automatic test_range();
  real         points [4];
  string       text;
  real         mean_abs;
  real         mean_signed;
  real         worst;
  int unsigned count;
  logic [DataW-1:0] data;
  int          integ;
  int          losses;
  int          reacqs;
  bit          pass;

  if (NumChannels < 4) begin
    fail("the range test needs four channels");
    return;
  end
  points = '{128.0, 32768.0, 40000.0, 65407.0};
  for (int c = 0; c < NumChannels; c++) begin
    plan[c] = (c < 4) ? points[c] : 0.0;
  end
  place_rings();
  start_run();
  acquire(0, 3);
  wait_cycles(4 * update_cycles());
  clear_drops();
  measure_start();
  wait_cycles(12 * update_cycles());
  meas_on = 1'b0;

  text = "range:";
  pass = 1'b1;
  for (int c = 0; c < 4; c++) begin
    measure_totals(c, c, mean_abs, mean_signed, worst, count);
    text = {text, $sformatf(" at %.0f mean %.2f worst %.1f;", points[c], mean_abs, worst)};
    if (count == 0 || mean_abs > fwhm_part(32.0) || worst > fwhm_part(8.0) || lock_drops[c] != 0) begin
      pass = 1'b0;
      fail($sformatf("channel at %.0f: %0d periods, mean %.2f worst %.1f, %0d unlocks",
                     points[c], count, mean_abs, worst, lock_drops[c]));
    end

    // The integrator holds the bias in Q18.16 without wrap
    read_reg(window_addr(c, WinIntegHi), data);
    integ = int'(data);
    if (abs_int(integ - bias_seen[c]) > 64) begin
      pass = 1'b0;
      fail($sformatf("integrator %0d codes at bias %0d", integ, bias_seen[c]));
    end
    read_counts(c, losses, reacqs);
    if (reacqs != 0 || losses != 0) begin
      pass = 1'b0;
      fail($sformatf("channel at %.0f: %0d losses and %0d re-acquisitions", points[c], losses,
                     reacqs));
    end
  end
  summary($sformatf("%s targets mean %.0f and worst %.0f: %s", text, fwhm_part(32.0),
                    fwhm_part(8.0), pass ? "met" : "missed"));
endtask

// =============================================================================
// through_port: a ring read at its through port, POLARITY 1
// =============================================================================

// The through port dips at resonance, so the sweep finds its largest power at
// an edge of the sweep range and the servo pulls the bias into the dip
task automatic test_through_port();
  int          c;
  real         mean_abs;
  real         mean_signed;
  real         worst;
  int unsigned count;

  c = NumChannels / 2;
  plan_only(c - 1, c + 1, 20000.0, 12000.0);
  ring_through[c] = 1'b1;
  ring_depth      = 0.8;
  start_run();
  acquire(c - 1, c + 1);
  wait_cycles(4 * update_cycles());
  clear_drops();
  measure_start();
  wait_cycles(10 * update_cycles());
  meas_on = 1'b0;
  measure_totals(c, c, mean_abs, mean_signed, worst, count);
  note($sformatf("through port: mean detuning %.2f codes, worst %.1f over %0d periods", mean_abs,
                 worst, count));
  if (count == 0 || worst > fwhm_part(8.0) || lock_drops[c] != 0) begin
    fail($sformatf("through port: %0d periods, worst detuning %.1f, %0d unlocks", count, worst,
                   lock_drops[c]));
  end
endtask

// =============================================================================
// neighbours: a channel parked and swept again between LOCKED ones (WL-05)
// =============================================================================

task automatic test_neighbours(bit full);
  int          c;
  int          park;
  real         mean_abs;
  real         mean_signed;
  real         worst;
  int unsigned count;
  bit          stayed;

  if (full) begin
    plan_spread();
    c = 0;
    for (int k = 1; k < NumChannels - 1; k++) begin
      if (abs_real(plan[k] - 20000.0) < abs_real(plan[c] - 20000.0)) begin
        c = k;
      end
    end
    start_run();
    acquire(0, NumChannels - 1);
    park = 0;
  end else begin
    c = NumChannels / 2;
    plan_only(c - 1, c + 1, 24000.0, 8000.0);
    start_run();
    acquire(c - 1, c + 1);
    park = $rtoi(plan[c]) - 4000;
  end
  wait_cycles(3 * update_cycles());
  clear_drops();
  measure_start();

  write_reg(window_addr(c, WinPark), {16'h0, 16'(park)});
  send_command(c, CmdDisable);
  wait_mode(c, ModeOff, 66000 / 8 * frame_cycles(), "park move");
  if (full) begin
    write_reg(window_addr(c, WinSweep), 32'hFFFF_0000);
  end
  send_command(c, CmdEnable);
  wait_locked(c, (full ? 30000 : 2000) * frame_cycles() + 40 * update_cycles(),
              "lock after the new sweep");
  wait_cycles(3 * update_cycles());
  meas_on = 1'b0;
  measure_totals(c - 1, c - 1, mean_abs, mean_signed, worst, count);
  begin
    real worst_next;
    measure_totals(c + 1, c + 1, mean_abs, mean_signed, worst_next, count);
    if (worst_next > worst) begin
      worst = worst_next;
    end
  end
  stayed = lock_drops[c - 1] == 0 && lock_drops[c + 1] == 0 && locked_o[c - 1] && locked_o[c + 1];
  summary($sformatf("neighbours: channel %0d parked at %0d from %.0f and swept %s, channels %0d and %0d stayed LOCKED: %s (target both), worst neighbour detuning %.1f codes",
                    c, park, plan[c], full ? "over the whole range" : "around its resonance",
                    c - 1, c + 1, yes_no(stayed), worst));
  if (!stayed) begin
    fail("a neighbour lost its lock");
  end
endtask

// =============================================================================
// throughput: every slot served with all channels active
// =============================================================================

task automatic test_throughput(int frames);
  int unsigned requests [NumChannels];
  int unsigned served;
  int unsigned skip_busy;
  int unsigned skip_dac;
  int unsigned skip_port;
  bit          one_each;

  plan_spread();
  start_run(MinSlotCycles);
  acquire(0, NumChannels - 1);
  adc_latency_min = 12;
  adc_latency_max = 12;
  wait_cycles(2 * update_cycles());
  write_reg(AddrSkipBusy, 32'h0);
  write_reg(AddrSkipDac, 32'h0);
  write_reg(AddrSkipPort, 32'h0);
  for (int c = 0; c < NumChannels; c++) begin
    requests[c] = adc_requests[c];
  end
  wait_cycles(frames * frame_cycles());
  served   = 0;
  one_each = 1'b1;
  for (int c = 0; c < NumChannels; c++) begin
    served += adc_requests[c] - requests[c];
    if (adc_requests[c] - requests[c] != frames) begin
      one_each = 1'b0;
      fail($sformatf("channel %0d made %0d requests in %0d frames", c,
                     adc_requests[c] - requests[c], frames));
    end
  end
  read_counter(AddrSkipBusy, skip_busy);
  read_counter(AddrSkipDac, skip_dac);
  read_counter(AddrSkipPort, skip_port);
  summary($sformatf("throughput: SLOT_CYCLES %0d, %0d channels active, %0d of %0d slots served, %.2f requests a slot, SKIP_BUSY %0d SKIP_DAC %0d SKIP_PORT %0d (target every slot served)",
                    mirror_slot_cycles, NumChannels, served, frames * NumChannels,
                    real'(served) / real'(frames * NumChannels), skip_busy, skip_dac, skip_port));
  if (skip_busy != 0 || skip_dac != 0 || skip_port != 0) begin
    fail("slots skipped with every channel active and no backpressure");
  end
  check_all_locked(0, NumChannels - 1, "throughput");
endtask

// =============================================================================
// apb_waits: wait states under full sample load
// =============================================================================

task automatic test_apb_waits(int accesses);
  logic [DataW-1:0] data;

  plan_spread();
  start_run();
  acquire(0, NumChannels - 1);
  adc_latency_min = 12;
  adc_latency_max = 12;
  wait_cycles(update_cycles());
  apb_global_worst = 0;
  apb_window_worst = 0;
  apb_window_count = 0;
  apb_window_bound = 1'b1;
  for (int i = 0; i < accesses; i++) begin
    int pick;
    int c;
    pick = $urandom_range(0, 99);
    c    = $urandom_range(0, NumChannels - 1);
    if (pick < 75) begin
      read_reg(window_addr(c, win_reg_e'($urandom_range(0, 15))), data);
    end else if (pick < 85) begin
      write_reg(window_addr(c, WinSetpoint), mirror_config[c][1]);
    end else begin
      read_reg(GlobalRegs[$urandom_range(0, 19)], data);
    end
  end
  apb_window_bound = 1'b0;
  summary($sformatf("apb: global registers %0d wait states (target 0), channel window worst %0d wait states over %0d accesses under full sample load (target %0d)",
                    apb_global_worst, apb_window_worst, apb_window_count, WindowWait));
  check_all_locked(0, NumChannels - 1, "APB load");
endtask

// =============================================================================
// wl02: an answer at the timeout limit before the next slot
// =============================================================================

function automatic void phase_step(inout int count, inout int period, inout bit minus,
                                   input int blank, input int kept, input int periods);
  if (count == blank + kept - 1) begin
    count = 0;
    if (!minus) begin
      minus = 1'b1;
    end else begin
      minus  = 1'b0;
      period = (period == periods - 1) ? 0 : period + 1;
    end
  end else begin
    count++;
  end
endfunction

task automatic read_phase(int c, output int count, output int period, output bit minus);
  logic [DataW-1:0] data;
  state_view_t      view;
  read_reg(window_addr(c, WinPhase), data);
  count  = int'(data[5:0]);
  period = int'(data[13:8]);
  read_state(c, view);
  minus = view.minus;
endtask

task automatic test_wl02();
  int          c;
  int          latencies [3];
  logic [DataW-1:0] data;

  if (NumChannels != 32) begin
    fail("the WL-02 case is for 32 channels");
    return;
  end
  c = 7;
  start_run(MinSlotCycles, 508);
  plan_only(c - 1, c + 1, 30000.0, 2000.0);
  acquire(c - 1, c + 1);
  wait_cycles(2 * update_cycles());
  latencies = '{506, 507, 508};
  foreach (latencies[i]) begin
    int          count;
    int          period;
    bit          minus;
    int          want_count;
    int          want_period;
    bit          want_minus;
    int unsigned busy;
    int unsigned busy_after;
    int unsigned timeouts;
    int unsigned dropped;
    int          misses;
    int          run;
    int          misses_after;
    longint      earlier;
    longint      xfer;
    longint      next;
    int          limit;

    limit = timeout_in_use();
    if (limit != 508) begin
      fail($sformatf("ADC_TIMEOUT in use %0d, written 508", limit));
    end
    earlier             = adc_xfer_cycle[c];
    adc_force_fate[c]  = AdcDelay;
    adc_force_delay[c] = latencies[i];
    adc_force_count[c] = 1;
    while (adc_xfer_cycle[c] == earlier) begin
      @(posedge clk_i);
    end
    xfer = adc_xfer_cycle[c];
    next = next_slot(c, xfer);

    // The answer to the following request is held back, so that the reads
    // below see the late sample alone
    adc_force_fate[c]  = AdcDelay;
    adc_force_delay[c] = 200;
    adc_force_count[c] = 1;
    read_phase(c, count, period, minus);
    read_counter(AddrSkipBusy, busy);
    read_counter(AddrAdcTimeouts, timeouts);
    read_counter(AddrRspDropped, dropped);
    read_misses(c, misses, run);
    while (cycle < xfer + latencies[i] + 40) begin
      @(posedge clk_i);
    end
    want_count  = count;
    want_period = period;
    want_minus  = minus;
    if (latencies[i] < limit) begin
      phase_step(want_count, want_period, want_minus,
                 int'(mirror_profile[0][RegDither][19:16]),
                 1 << mirror_profile[0][RegDither][22:20],
                 1 << mirror_profile[0][RegDither][26:24]);
    end
    read_phase(c, count, period, minus);
    read_reg(window_addr(c, WinErrPower), data);
    note($sformatf("answer after %0d cycles: phase %0d period %0d minus %0b, error %0d power %0d",
                   latencies[i], count, period, minus, $signed(data[15:0]), data[31:16]));
    if (count != want_count || period != want_period || minus != want_minus) begin
      fail($sformatf("answer after %0d cycles left phase %0d period %0d minus %0b, expected %0d %0d %0b",
                     latencies[i], count, period, minus, want_count, want_period, want_minus));
    end
    // The channel is still busy at its next slot start and is served later
    // in that slot, with no slot skipped and no sample lost
    read_counter(AddrSkipBusy, busy_after);
    if (busy_after != busy) begin
      fail($sformatf("answer after %0d cycles: SKIP_BUSY rose by %0d, expected none",
                     latencies[i], busy_after - busy));
    end
    if (adc_xfer_cycle[c] <= next || adc_xfer_cycle[c] > next + mirror_slot_cycles) begin
      fail($sformatf("answer after %0d cycles: next request transferred in cycle %0d, its slot runs from %0d to %0d",
                     latencies[i], adc_xfer_cycle[c], next, next + mirror_slot_cycles - 1));
    end
    read_misses(c, misses_after, run);
    expect_counter(AddrAdcTimeouts, timeouts + (latencies[i] >= limit ? 1 : 0), "WL-02 timeouts");
    expect_counter(AddrRspDropped, dropped + (latencies[i] >= limit ? 1 : 0), "WL-02 drops");
    if (misses_after != misses + (latencies[i] >= limit ? 1 : 0)) begin
      fail($sformatf("answer after %0d cycles: %0d missing samples, expected %0d", latencies[i],
                     misses_after, misses + (latencies[i] >= limit ? 1 : 0)));
    end
    wait_frames(3);
  end
  if (locked_o[c] !== 1'b1) begin
    fail("channel 7 left LOCKED");
  end
endtask

// =============================================================================
// wl03: a DAC stall longer than MISS_LIMIT frames with every channel LOCKED
// =============================================================================

task automatic test_wl03();
  int unsigned      skips;
  logic [DataW-1:0] data;
  int               frames;

  plan_spread();
  start_run();
  acquire(0, NumChannels - 1);
  wait_cycles(2 * update_cycles());
  clear_drops();
  frames = int'(mirror_profile[0][RegLimits][15:8]) + 12;
  dac_stall_round(frames * frame_cycles(), 0, NumChannels - 1,
                  $sformatf("stall of %0d frames", frames));
  read_counter(AddrSkipDac, skips);
  read_reg(AddrStatus, data);
  expect_counter(AddrAdcTimeouts, 0, "WL-03");
  note($sformatf("stall of %0d frames: SKIP_DAC %0d, STATUS %08h", frames, skips, data));
  if (skips == 0 || !data[0]) begin
    fail("the stall skipped no slot");
  end
  wait_cycles(2 * update_cycles());
  if (drops_of(0, NumChannels - 1) != 0) begin
    fail("a channel lost its lock over the stall");
  end
  check_all_locked(0, NumChannels - 1, "WL-03");
endtask

// =============================================================================
// wl04: hold_i rising while the DAC is stalled
// =============================================================================

task automatic test_wl04();
  int unsigned writes [NumChannels];
  int          bias;
  state_view_t view;

  plan_spread();
  start_run();
  acquire(0, NumChannels - 1);
  wait_cycles(update_cycles());
  dac_stall = 1'b1;
  wait_frames(6);
  drive_hold(1'b1);
  wait_frames(4);
  dac_stall = 1'b0;
  wait_frames(3);
  for (int c = 0; c < NumChannels; c++) begin
    read_state(c, view);
    read_bias(c, bias);
    if (view.mode != ModeHold) begin
      fail($sformatf("channel %0d in %s under hold_i", c, mode_name(view.mode)));
    end
    if (dac_code[c] != bias) begin
      fail($sformatf("channel %0d ends the stall with code %0d on the DAC, bias %0d", c,
                     dac_code[c], bias));
    end
    writes[c] = dac_writes[c];
  end
  wait_frames(6);
  for (int c = 0; c < NumChannels; c++) begin
    if (dac_writes[c] != writes[c]) begin
      fail($sformatf("channel %0d wrote codes while held", c));
    end
  end
  drive_hold(1'b0);
  for (int c = 0; c < NumChannels; c++) begin
    wait_locked(c, 40 * update_cycles(), "lock after the hold");
  end
endtask
