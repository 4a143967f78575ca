// =============================================================================
// mpsn_wlock_tests_lock.svh : Sweep stop, loss of lock and DAC port cases
// =============================================================================

// =============================================================================
// Sweep rounds
// =============================================================================

// One sweep of channel c from start to stop on the given profile, placed at
// the sweep start by a fast MANUAL move first, until the channel is LOCKED.
// The sweep's end and peak are checked against the replay of its samples,
// and ended is the cycle of the first code of the move back to the peak.
task automatic sweep_round(int c, int profile, int start, int stop, string what,
                           output sweep_replay_t replay, output longint ended);
  logic [DataW-1:0] data;
  int               step;
  int               move_step;
  int               blank;
  int               kept;
  int               top;
  int               top_at;
  int               back;
  longint           limit;

  step      = int'(mirror_profile[profile][RegSweep][15:0]);
  move_step = int'(mirror_profile[profile][RegMotion][31:16]);
  blank     = int'(mirror_profile[profile][RegDither][19:16]);
  kept      = 1 << int'(mirror_profile[profile][RegDither][22:20]);
  ended     = -1;

  // Placing move
  copy_profile(FastProfile, 0);
  set_profile_reg(FastProfile, RegMotion, {16'(FastStep), mirror_profile[0][RegMotion][15:0]});
  set_channel(c, FastProfile, start, stop, 0, start);
  send_command(c, CmdManual);
  wait_mode(c, ModeManual, 40 * frame_cycles(), {what, ", placing move"});
  chan_profile[c] = profile;
  write_reg(window_addr(c, WinCfg), DataW'({profile[1:0], 3'b000, ring_through[c]}));

  // Sweep, move back and lock, every sample and code logged
  sample_log[c].delete();
  sample_log_on[c] = 1'b1;
  log_start(c);
  send_command(c, CmdEnable);
  limit = longint'((stop - start) / step + 2) * (blank + kept) * frame_cycles() +
          40 * update_cycles() + longint'((stop - start) / move_step + 1) * frame_cycles();
  wait_locked(c, limit, what);
  wait_cycles(2);
  sample_log_on[c] = 1'b0;
  code_log_on[c]   = 1'b0;

  replay = sweep_replay(c, profile, start, stop);
  if (!replay.complete) begin
    fail($sformatf("%s: %0d samples logged, short of the whole sweep", what,
                   sample_log[c].size()));
    return;
  end

  // Peak held by the block
  read_reg(window_addr(c, WinPeak), data);
  if (int'(data[15:0]) != replay.peak_power || int'(data[31:16]) != replay.peak_code) begin
    fail($sformatf("%s: PEAK power %0d code %0d, the samples give power %0d code %0d", what,
                   data[15:0], data[31:16], replay.peak_power, replay.peak_code));
  end

  // Codes on the DAC: every step from start + SWEEP_STEP up to the stop code,
  // then the move back from the stop code toward the peak code
  top    = -1;
  top_at = -1;
  for (int i = 0; i < code_log[c].size(); i++) begin
    if (code_log[c][i] > top) begin
      top    = code_log[c][i];
      top_at = i;
    end
  end
  if (top != replay.stop_code) begin
    fail($sformatf("%s: the sweep reached code %0d, its samples end it at %0d after %0d steps",
                   what, top, replay.stop_code, replay.steps));
    return;
  end
  if (top_at != replay.steps - 2) begin
    fail($sformatf("%s: %0d codes up to the stop code, expected %0d", what, top_at + 1,
                   replay.steps - 1));
  end
  for (int i = 0; i <= top_at; i++) begin
    if (code_log[c][i] != start + (i + 1) * step) begin
      fail($sformatf("%s: sweep code %0d is %0d, expected %0d", what, i, code_log[c][i],
                     start + (i + 1) * step));
      break;
    end
  end
  back = (replay.stop_code - move_step > replay.peak_code) ? replay.stop_code - move_step :
                                                             replay.peak_code;
  if (top_at + 1 >= code_log[c].size() || code_log[c][top_at + 1] != back) begin
    fail($sformatf("%s: after the stop code %0d the next code is not %0d", what,
                   replay.stop_code, back));
  end else begin
    ended = code_time[c][top_at + 1];
  end
endtask

// Bias of a LOCKED channel against its lock point, after settling
task automatic expect_lock_near(int c, real point, string what);
  int bias;
  wait_cycles(4 * update_cycles());
  if (locked_o[c] !== 1'b1) begin
    fail($sformatf("%s: channel %0d not LOCKED after settling", what, c));
  end
  read_bias(c, bias);
  if (abs_real(real'(bias) - point) > fwhm_part(8.0)) begin
    fail($sformatf("%s: channel %0d locked at bias %0d, resonance at %.1f", what, c, bias,
                   point));
  end
endtask

function automatic real sweep_updates(longint ended, int c);
  return real'(locked_rise_cycle[c] - ended) / real'(update_cycles());
endfunction

// =============================================================================
// sweep_first_peak: the stop at the first resonance
// =============================================================================

localparam int StrictPeak = 2000;

task automatic test_sweep_first_peak();
  sweep_replay_t replay;
  longint        ended;
  real           point;
  string         text;

  if (NumChannels < 5) begin
    fail("the sweep_first_peak test needs five channels");
    return;
  end
  for (int c = 0; c < NumChannels; c++) begin
    plan[c] = 0.0;
  end
  plan[1] = 20000.0;
  plan[3] = 22500.0;
  place_rings();

  // Channel 3 sees a resonance below MIN_PEAK first, which must not end it
  ring_second_offset[3] = -2500.0;
  ring_second_height[3] = 0.5;
  copy_profile(1, 0);
  set_profile_reg(1, RegSweep, {16'(StrictPeak), mirror_profile[0][RegSweep][15:0]});
  start_run();

  // One resonance, 6,000 codes of range after it
  sweep_round(1, 0, 18000, 26000, "first peak", replay, ended);
  point = lock_point(1, cycle);
  text  = $sformatf("sweep_first_peak: resonance at %.0f, sweep stopped at %0d after %0d steps, peak %0d at %0d",
                    point, replay.stop_code, replay.steps, replay.peak_power, replay.peak_code);
  if (!replay.at_resonance || real'(replay.stop_code) < point ||
      real'(replay.stop_code) > point + ring_fwhm) begin
    fail($sformatf("first peak: stop at %0d (half-peak rule %0b), resonance at %.0f",
                   replay.stop_code, replay.at_resonance, point));
  end
  if (abs_real(real'(replay.peak_code) - point) > real'(mirror_profile[0][RegSweep][15:0])) begin
    fail($sformatf("first peak: peak code %0d, resonance at %.0f", replay.peak_code, point));
  end
  if (ended >= 0) begin
    text = {text, $sformatf(", LOCKED %.1f updates after the sweep", sweep_updates(ended, 1))};
  end
  expect_lock_near(1, lock_point(1, cycle), "first peak");
  summary(text);

  // A resonance of 1,500 below MIN_PEAK 2,000, then a full one
  sweep_round(3, 1, 18000, 26000, "peak below MIN_PEAK", replay, ended);
  point = lock_point(3, cycle);
  if (!replay.at_resonance || real'(replay.stop_code) < point ||
      real'(replay.stop_code) > point + ring_fwhm) begin
    fail($sformatf("peak below MIN_PEAK: stop at %0d (half-peak rule %0b), resonance at %.0f",
                   replay.stop_code, replay.at_resonance, point));
  end
  expect_lock_near(3, point, "peak below MIN_PEAK");
  summary($sformatf("sweep_first_peak: resonance of %0d below MIN_PEAK %0d passed, stopped at %0d after the one at %.0f, peak %0d at %0d",
                    $rtoi(0.5 * ring_peak), StrictPeak, replay.stop_code, point,
                    replay.peak_power, replay.peak_code));
endtask

// =============================================================================
// sweep_falling_start: a sweep that starts past the resonance
// =============================================================================

task automatic test_sweep_falling_start();
  sweep_replay_t replay;
  longint        ended;
  real           point;
  int            start;

  if (NumChannels < 5) begin
    fail("the sweep_falling_start test needs five channels");
    return;
  end
  plan_only(2, 2, 20000.0, 0.0);
  start_run();
  point = lock_point(2, cycle);
  start = $rtoi(point) + 80;
  sweep_round(2, 0, start, start + 4000, "falling start", replay, ended);
  if (ended < 0) begin
    fail("falling start: no move back to the peak seen on the DAC");
  end
  if (!replay.at_resonance || replay.peak_code != start) begin
    fail($sformatf("falling start: stop at %0d (half-peak rule %0b), peak code %0d, sweep start %0d",
                   replay.stop_code, replay.at_resonance, replay.peak_code, start));
  end
  expect_lock_near(2, lock_point(2, cycle), "falling start");
  summary($sformatf("sweep_falling_start: start %0d codes past the resonance, stopped at %0d after %0d steps, peak %0d at the start, LOCKED %.1f updates after the sweep",
                    start - $rtoi(point), replay.stop_code, replay.steps, replay.peak_power,
                    (ended >= 0) ? sweep_updates(ended, 2) : -1.0));
endtask

// =============================================================================
// sweep_two_peaks: the first of two resonances in the range is taken
// =============================================================================

localparam real SecondOffset = 3000.0;

task automatic test_sweep_two_peaks();
  sweep_replay_t replay;
  longint        ended;
  real           point;
  int            bias;

  if (NumChannels < 5) begin
    fail("the sweep_two_peaks test needs five channels");
    return;
  end
  plan_only(2, 2, 20000.0, 0.0);
  ring_height[2]        = 0.6;
  ring_second_offset[2] = SecondOffset;
  ring_second_height[2] = 1.0;
  start_run();
  point = lock_point(2, cycle);
  sweep_round(2, 0, 19000, 25000, "two peaks", replay, ended);
  if (!replay.at_resonance || abs_real(real'(replay.peak_code) - point) > fwhm_part(8.0)) begin
    fail($sformatf("two peaks: stop at %0d (half-peak rule %0b), peak code %0d, first resonance at %.0f",
                   replay.stop_code, replay.at_resonance, replay.peak_code, point));
  end
  expect_lock_near(2, lock_point(2, cycle), "two peaks");
  read_bias(2, bias);
  summary($sformatf("sweep_two_peaks: resonances at %.0f (peak %0d) and %.0f (peak %0d), samples end the sweep at %0d with peak %0d at %0d, LOCKED at bias %0d",
                    point, $rtoi(0.6 * ring_peak), point + SecondOffset, $rtoi(ring_peak),
                    replay.stop_code, replay.peak_power, replay.peak_code, bias));
endtask

// =============================================================================
// false_lock_jump: a resonance jump past FWHM/2 ends the lock
// =============================================================================

localparam int  JumpChannel   = 2;
localparam int  JumpRange     = 1024;
localparam real SweepLimit    = 32.0;
localparam real UnlockLimit   = 10.0;
localparam real PullBackLimit = 16.0;

// A response that ends an update reaches locked_o within this many cycles of
// the sample's own request: the ADC latency, the event FIFO and the engine
localparam int JumpLatency = 64;

task automatic test_false_lock_jump();
  int          c;
  int          jumps [3] = '{330, -500, 677};
  int          loss_count;
  int          losses;
  int          reacqs;
  int          now_losses;
  int          now_reacqs;
  bit          need_reacq;
  longint      jumped;
  longint      fell;
  longint      reacquired;
  longint      swept;
  longint      bound;
  real         left_after;
  real         relocked_after;
  logic [3:0]  events;
  state_view_t view;
  string       text;

  if (NumChannels < 5) begin
    fail("the false_lock_jump test needs five channels");
    return;
  end
  c = JumpChannel;
  plan_only(c, c, 20000.0, 0.0);
  start_run();
  acquire(c, c, JumpRange);
  wait_cycles(3 * update_cycles());
  loss_count = int'(mirror_profile[0][RegLoss][15:8]);
  if (loss_count == 0) begin
    loss_count = 1;
  end
  text = "false_lock_jump:";

  foreach (jumps[i]) begin
    clear_events(c);
    read_counts(c, losses, reacqs);
    if (locked_o[c] !== 1'b1) begin
      fail($sformatf("jump of %0d: channel not LOCKED before the jump", jumps[i]));
    end

    // A jump past 7/8 FWHM must leave by a re-acquisition within
    // LOSS_COUNT + 1 updates, a shorter one may leave by the unlock rule
    // within UnlockLimit updates
    need_reacq = abs_real(real'(jumps[i])) > 7.0 * ring_fwhm / 8.0;
    bound      = longint'(need_reacq ? loss_count + 1 : UnlockLimit) * update_cycles() +
                 JumpLatency;
    jumped         = cycle;
    ring_offset[c] = ring_offset[c] + real'(jumps[i]);
    wait_locked_low(c, bound, $sformatf("jump of %0d", jumps[i]));
    fell       = cycle;
    left_after = real'(fell - jumped) / real'(update_cycles());

    // A re-acquisition, where one comes, starts within LOSS_COUNT + 1 updates
    reacquired = -1;
    while (cycle - jumped <= longint'(loss_count + 1) * update_cycles() + 2 * frame_cycles()) begin
      read_events(c, events);
      if (events[EvReacquire]) begin
        reacquired = cycle;
        break;
      end
    end
    if (!events[EvUnlocked]) begin
      fail($sformatf("jump of %0d: UNLOCKED not set", jumps[i]));
    end
    if (need_reacq && reacquired < 0) begin
      fail($sformatf("jump of %0d: no re-acquisition within %0d updates", jumps[i],
                     loss_count + 1));
    end

    // The sweep ends after the last read that finds it, so the time from
    // there to LOCKED is taken long
    swept = -1;
    if (reacquired >= 0) begin
      forever begin
        read_state(c, view);
        if (view.mode == ModeLocking || view.mode == ModeLocked) begin
          break;
        end
        if (view.mode == ModeSweep) begin
          swept = cycle;
        end
        if (cycle - reacquired > 2 * JumpRange / 32 * 6 * frame_cycles() + 8 * update_cycles()) begin
          fail($sformatf("jump of %0d: no sweep ended after the re-acquisition", jumps[i]));
          break;
        end
        poll_gap();
      end
    end
    wait_locked(c, 40 * update_cycles(), $sformatf("lock after the jump of %0d", jumps[i]));
    wait_cycles(2);
    if (reacquired >= 0) begin
      relocked_after = (swept >= 0) ? real'(locked_rise_cycle[c] - swept) / real'(update_cycles()) :
                                      SweepLimit + 1.0;
      if (relocked_after > SweepLimit) begin
        fail($sformatf("jump of %0d: LOCKED %.1f updates after the end of the new sweep",
                       jumps[i], relocked_after));
      end
    end else begin
      relocked_after = real'(locked_rise_cycle[c] - fell) / real'(update_cycles());
      if (relocked_after > PullBackLimit) begin
        fail($sformatf("jump of %0d: LOCKED again %.1f updates after leaving, without a sweep",
                       jumps[i], relocked_after));
      end
    end

    // One loss of lock and at most one re-acquisition
    read_counts(c, now_losses, now_reacqs);
    read_events(c, events);
    if (now_losses != losses + 1 || now_reacqs != reacqs + (reacquired >= 0 ? 1 : 0) ||
        events != {1'b0, reacquired >= 0, 2'b11}) begin
      fail($sformatf("jump of %0d: %0d lock losses, %0d re-acquisitions and events %04b after the relock, from %0d and %0d",
                     jumps[i], now_losses, now_reacqs, events, losses, reacqs));
    end
    expect_lock_near(c, lock_point(c, cycle), $sformatf("jump of %0d", jumps[i]));
    text = {text, $sformatf(" jump %0d left LOCKED after %.2f updates and %s, LOCKED %.1f updates %s;",
                            jumps[i], left_after,
                            (reacquired >= 0) ? "re-acquired" : "was pulled back without a sweep",
                            relocked_after,
                            (reacquired >= 0) ? "after the new sweep" : "after leaving")};
  end
  summary($sformatf("%s re-acquisition required past %.0f codes within %0d updates, unlock rule within %.0f",
                    text, 7.0 * ring_fwhm / 8.0, loss_count + 1, UnlockLimit));
endtask

// =============================================================================
// unlock_on_fault: every loss of lock sets UNLOCKED and counts, asked exits do not
// =============================================================================

localparam int FaultProfile = 1;

task automatic test_unlock_on_fault();
  int               losses    [NumChannels];
  int               reacqs    [NumChannels];
  int               bias;
  int               amplitude;
  int               failed;
  logic [DataW-1:0] dither;

  if (NumChannels < 5) begin
    fail("the unlock_on_fault test needs five channels");
    return;
  end
  for (int c = 0; c < NumChannels; c++) begin
    plan[c] = 0.0;
  end
  plan[1] = 14000.0;
  plan[3] = 38000.0;
  place_rings();
  failed = errors;
  start_run();
  copy_profile(FaultProfile, 0);
  chan_profile[3] = FaultProfile;
  dither          = mirror_profile[FaultProfile][RegDither];
  amplitude       = int'(dither[15:0]);
  acquire(1, 1);
  acquire(3, 3);
  wait_frames(40);

  // Missing samples past MISS_LIMIT: FAULT ADC
  clear_events(1);
  read_counts(1, losses[1], reacqs[1]);
  adc_force_fate[1]  = AdcLost;
  adc_force_delay[1] = 0;
  adc_force_count[1] = -1;
  wait_mode(1, ModeFault, 2 * (int'(mirror_profile[0][RegLimits][15:8]) + 4) * frame_cycles(),
            "missing samples");
  expect_fault(1, FaultAdc, CauseNone, "missing samples from LOCKED");
  expect_events(1, 4'b1010, "missing samples from LOCKED");
  expect_counts(1, losses[1] + 1, reacqs[1], "missing samples from LOCKED");
  adc_force_count[1] = 0;

  // Window emptied by a write: FAULT RAIL at the update end
  clear_events(3);
  read_counts(3, losses[3], reacqs[3]);
  read_bias(3, bias);
  write_reg(window_addr(3, WinWindow), {16'(bias + 2 * amplitude - 12), 16'(bias)});
  wait_mode(3, ModeFault, 44 * frame_cycles(), "window emptied");
  expect_fault(3, FaultRail, CauseNone, "window emptied from LOCKED");
  expect_events(3, 4'b1010, "window emptied from LOCKED");
  expect_counts(3, losses[3] + 1, reacqs[3], "window emptied from LOCKED");

  // Both back to LOCKED
  write_reg(window_addr(3, WinWindow), 32'hFFFF_0000);
  send_command(1, CmdRestart);
  send_command(3, CmdRestart);
  wait_locked(1, 200 * frame_cycles() + 8 * update_cycles(), "lock after RESTART");
  wait_locked(3, 200 * frame_cycles() + 8 * update_cycles(), "lock after RESTART");
  wait_cycles(2 * update_cycles());

  // Window of 320 codes that A = 200 empties: FAULT RAIL at the next update
  // start, after the servo of the update end ran on the old A
  read_bias(3, bias);
  write_reg(window_addr(3, WinWindow), {16'(bias + 160), 16'(bias - 160)});
  wait_cycles(2 * update_cycles());
  clear_events(3);
  read_counts(3, losses[3], reacqs[3]);
  set_profile_reg(FaultProfile, RegDither, {dither[31:16], 16'd200});
  wait_mode(3, ModeFault, 44 * frame_cycles(), "larger A");
  expect_fault(3, FaultRail, CauseNone, "window empty at the update start");
  expect_events(3, 4'b1010, "window empty at the update start");
  expect_counts(3, losses[3] + 1, reacqs[3], "window empty at the update start");
  set_profile_reg(FaultProfile, RegDither, dither);
  write_reg(window_addr(3, WinWindow), 32'hFFFF_0000);
  send_command(3, CmdRestart);
  wait_locked(3, 200 * frame_cycles() + 8 * update_cycles(), "lock after RESTART");
  wait_cycles(update_cycles());

  // Exits asked for by a command or by hold_i are not losses of lock
  for (int c = 1; c <= 3; c += 2) begin
    clear_events(c);
    read_counts(c, losses[c], reacqs[c]);
  end
  send_command(1, CmdHold);
  expect_mode(1, ModeHold, "HOLD from LOCKED");
  expect_events(1, 4'b0000, "HOLD from LOCKED");
  send_command(1, CmdRelease);
  wait_locked(1, 12 * update_cycles(), "lock after RELEASE");
  drive_hold(1'b1);
  wait_frames(2);
  expect_mode(1, ModeHold, "hold_i from LOCKED");
  expect_mode(3, ModeHold, "hold_i from LOCKED");
  expect_events(3, 4'b0000, "hold_i from LOCKED");
  drive_hold(1'b0);
  wait_locked(1, 12 * update_cycles(), "lock after hold_i");
  wait_locked(3, 12 * update_cycles(), "lock after hold_i");
  expect_events(1, 4'b0001, "HOLD and hold_i from LOCKED");
  expect_events(3, 4'b0001, "hold_i from LOCKED");
  clear_events(1);
  clear_events(3);
  read_bias(3, bias);
  write_reg(window_addr(3, WinPark), {16'h0, 16'(bias - 200)});
  send_command(1, CmdManual);
  send_command(3, CmdDisable);
  wait_mode(1, ModeManual, 40 * frame_cycles(), "MANUAL from LOCKED");
  wait_mode(3, ModeOff, 40 * frame_cycles(), "DISABLE from LOCKED");
  for (int c = 1; c <= 3; c += 2) begin
    expect_events(c, 4'b0000, "MANUAL and DISABLE from LOCKED");
    expect_counts(c, losses[c], reacqs[c], "commands and hold from LOCKED");
  end
  summary($sformatf("unlock_on_fault: FAULT ADC and FAULT RAIL at an update end and at an update start from LOCKED, then HOLD, hold_i, MANUAL and DISABLE from LOCKED, %0d failed checks",
                    errors - failed));
endtask

// =============================================================================
// lock_then_rail: LOCKED entered at an update end whose next update start
// finds the window empty, a loss of lock in that one operation
// =============================================================================

localparam int RailChannel    = 1;
localparam int RailSlotCycles = 100;
localparam int RailLockCount  = 3;
localparam int RailHalfWindow = 300;
localparam int RailAmplitude  = 400;

task automatic test_lock_then_rail();
  int               c;
  int               run;
  int               losses;
  int               reacqs;
  int               center;
  longint           start;
  longint           limit;
  longint           rises;
  logic [DataW-1:0] dither;
  logic [DataW-1:0] data;
  logic [3:0]       events;
  state_view_t      view;

  if (NumChannels < 3) begin
    fail("the lock_then_rail test needs three channels");
    return;
  end
  c      = RailChannel;
  center = 20000;
  plan_only(c, c, real'(center), 0.0);

  // Long slots leave time to poll between the updates of two samples
  start_run(RailSlotCycles);

  // Profile 0: A 32, B 0, K 1, N 1 and LOCK_COUNT 3
  dither = {mirror_profile[0][RegDither][31:28], 12'h000, 16'd32};
  set_profile_reg(0, RegDither, dither);
  set_profile_reg(0, RegLock, {8'h00, 8'(RailLockCount), mirror_profile[0][RegLock][15:0]});
  chan_profile[c] = 0;
  acquire(c, c, 128, 1'b0);
  write_reg(window_addr(c, WinWindow),
            {16'(center + RailHalfWindow), 16'(center - RailHalfWindow)});
  read_counts(c, losses, reacqs);
  rises = locked_rise_cycle[c];

  // Lock run one short of LOCK_COUNT in LOCKING
  limit = 60 * frame_cycles();
  start = cycle;
  forever begin
    read_reg(window_addr(c, WinPhase), data);
    run = int'(data[23:16]);
    read_state(c, view);
    if (view.mode == ModeLocking && run == RailLockCount - 1) begin
      break;
    end
    if (view.mode inside {ModeLocked, ModeFault} || locked_rise_cycle[c] != rises) begin
      fail($sformatf("lock then rail: channel %0d reached %s before a lock run of %0d was read, case not reached",
                     c, mode_name(view.mode), RailLockCount - 1));
      return;
    end
    if (cycle - start > limit) begin
      fail($sformatf("lock then rail: channel %0d in %s with lock run %0d after %0d cycles",
                     c, mode_name(view.mode), run, limit));
      return;
    end
  end

  // A 400 empties the 600-code window from the next update start
  clear_events(c);
  set_profile_reg(0, RegDither, {dither[31:16], 16'(RailAmplitude)});
  read_reg(window_addr(c, WinPhase), data);
  read_state(c, view);
  if (view.mode != ModeLocking || int'(data[23:16]) != RailLockCount - 1) begin
    fail($sformatf("lock then rail: channel %0d in %s with lock run %0d after the DITHER write, case not reached",
                   c, mode_name(view.mode), data[23:16]));
    return;
  end

  wait_mode(c, ModeFault, 8 * frame_cycles(), "lock then rail");
  if (locked_rise_cycle[c] != rises) begin
    fail("lock then rail: locked_o rose, so LOCKED lasted past its own operation, case not reached");
  end
  read_events(c, events);
  if (!events[0]) begin
    fail($sformatf("lock then rail: events %04b without LOCKED, the lock run did not reach LOCK_COUNT, case not reached",
                   events));
  end
  expect_fault(c, FaultRail, CauseNone, "lock then rail");
  expect_events(c, 4'b1011, "lock then rail");
  expect_counts(c, losses + 1, reacqs, "lock then rail");
  set_profile_reg(0, RegDither, dither);
  summary($sformatf("lock_then_rail: FAULT RAIL in the operation that entered LOCKED, events %04b",
                    events));
endtask

// =============================================================================
// dac_ready_latency: back-to-back transfers, none lost, doubled or reordered
// =============================================================================

// Cycles of the last pready_o and of the last rise of dac_valid_o
longint window_ready_cycle;
longint dac_rise_cycle;
bit     dac_valid_last;

always @(posedge clk_i) begin
  if (sampled_in_reset()) begin
    dac_valid_last = 1'b0;
  end else begin
    if (dac_valid_o === 1'b1 && !dac_valid_last) begin
      dac_rise_cycle = cycle;
    end
    dac_valid_last = dac_valid_o === 1'b1;
    if (psel_i && penable_i && pready_o === 1'b1) begin
      window_ready_cycle = cycle;
    end
  end
end

localparam int ReadyPercents [4] = '{10, 30, 60, 90};

// Port transfers against those of the model, and every code written to the
// table either transferred once, in order, or replaced while pending
function automatic void check_transfers(longint replaced, string what);
  longint last_serial [NumChannels];
  longint written;

  if (order_chan.size() != u_sb.model.transfers.size()) begin
    fail($sformatf("%s: %0d transfers on the port, %0d in the model", what, order_chan.size(),
                   u_sb.model.transfers.size()));
    return;
  end
  foreach (order_chan[i]) begin
    mpsn_wlock_model_pkg::dac_transfer_t model_transfer;
    model_transfer = u_sb.model.transfers[i];
    if (order_chan[i] != int'(model_transfer.chan) || order_code[i] != int'(model_transfer.code) ||
        order_cycle[i] != model_transfer.cycle) begin
      fail($sformatf("%s: transfer %0d is channel %0d code %0d in cycle %0d, the model has channel %0d code %0d in cycle %0d",
                     what, i, order_chan[i], order_code[i], order_cycle[i], model_transfer.chan,
                     model_transfer.code, model_transfer.cycle));
      return;
    end
  end

  // Serial numbers of each channel rise from transfer to transfer
  foreach (last_serial[c]) begin
    last_serial[c] = 0;
  end
  foreach (u_sb.model.transfers[i]) begin
    int unsigned c;
    c = u_sb.model.transfers[i].chan;
    if (u_sb.model.transfers[i].serial <= last_serial[c]) begin
      fail($sformatf("%s: channel %0d code %0d in cycle %0d doubled or out of order", what, c,
                     u_sb.model.transfers[i].code, u_sb.model.transfers[i].cycle));
    end
    last_serial[c] = u_sb.model.transfers[i].serial;
  end

  written = 0;
  for (int c = 0; c < NumChannels; c++) begin
    int size;
    size     = u_sb.model.history_serial[c].size();
    written += size;
    if (size > 0 && u_sb.model.history_serial[c][size - 1] != last_serial[c]) begin
      fail($sformatf("%s: the last code written for channel %0d never reached the DAC", what, c));
    end
  end
  if (written != longint'(order_chan.size()) + replaced) begin
    fail($sformatf("%s: %0d codes written, %0d transferred and %0d replaced while pending", what,
                   written, order_chan.size(), replaced));
  end
endfunction

function automatic void log_clear();
  order_chan.delete();
  order_code.delete();
  order_cycle.delete();
  u_sb.model.transfers.delete();
  for (int c = 0; c < NumChannels; c++) begin
    u_sb.model.history_serial[c].delete();
  end
endfunction

task automatic test_dac_ready_latency();
  int     failed;
  int     latency [NumChannels];
  int     bias [NumChannels];
  longint ready_cycle;
  int     gaps;
  int     beat_port;
  int     beat_zero;
  int     beat_at;
  bit     held [NumChannels];
  longint replaced;
  longint behind;
  longint moves;
  longint back_to_back;

  if (NumChannels != 5) begin
    fail("the dac_ready_latency test needs five channels");
    return;
  end
  failed = errors;
  plan_spread();
  start_run();
  acquire(0, NumChannels - 1);
  wait_frames(10);

  // From an idle port a code is offered two cycles after its write-back,
  // which is the cycle after pready_o of the command
  for (int c = 0; c < NumChannels; c++) begin
    send_command(c, CmdHold);
  end
  wait_dac_idle("latency set-up");
  for (int c = 0; c < NumChannels; c++) begin
    dac_rise_cycle = -1;
    send_command(c, CmdRelease);
    while (dac_rise_cycle < 0 && cycle - window_ready_cycle < 64) begin
      @(posedge clk_i);
    end
    latency[c] = int'(dac_rise_cycle - window_ready_cycle);
    if (dac_rise_cycle < 0 || latency[c] != 1) begin
      fail($sformatf("channel %0d: RELEASE answered in cycle %0d, DAC valid from cycle %0d, expected %0d",
                     c, window_ready_cycle, dac_rise_cycle, window_ready_cycle + 1));
    end
    send_command(c, CmdHold);
    wait_dac_idle("latency");
  end

  // Burst behind a stall: channel 0 on the port, channel 1 in the second
  // register, the others pending. With dac_ready_i high from the end of the
  // stall every code leaves in its own cycle, in channel order.
  for (int c = 0; c < NumChannels; c++) begin
    read_bias(c, bias[c]);
  end
  dac_stall = 1'b1;
  wait_cycles(4);
  for (int c = 0; c < NumChannels; c++) begin
    send_command(c, CmdRelease);
  end
  order_chan.delete();
  order_code.delete();
  order_cycle.delete();
  order_log_on = 1'b1;
  dac_stall    = 1'b0;
  ready_cycle  = -1;
  for (int i = 0; i < 8 && ready_cycle < 0; i++) begin
    @(posedge clk_i);
    if (dac_ready_i === 1'b1) begin
      ready_cycle = cycle;
    end
  end
  wait_cycles(24);
  order_log_on = 1'b0;
  gaps = 0;
  if (order_chan.size() != NumChannels) begin
    fail($sformatf("burst after the stall: %0d transfers, expected %0d", order_chan.size(),
                   NumChannels));
  end else begin
    for (int i = 0; i < NumChannels; i++) begin
      if (order_chan[i] != i || order_code[i] != bias[i] + dither_amplitude(i)) begin
        fail($sformatf("burst after the stall: transfer %0d is channel %0d code %0d, expected channel %0d code %0d",
                       i, order_chan[i], order_code[i], i, bias[i] + dither_amplitude(i)));
      end
      if (order_cycle[i] != ready_cycle + i) begin
        gaps++;
      end
    end
  end
  if (gaps != 0) begin
    string cycles;
    cycles = "";
    foreach (order_cycle[i]) begin
      cycles = {cycles, $sformatf(" %0d", order_cycle[i])};
    end
    fail($sformatf("burst after the stall: ready high from cycle %0d, transfers in cycles%s",
                   ready_cycle, cycles));
  end

  // Newer codes of the channels on the port and in the second register
  for (int c = 0; c < NumChannels; c++) begin
    send_command(c, CmdHold);
  end
  wait_dac_idle("register pair set-up");
  beat_port = 0;
  beat_zero = 0;
  beat_at   = 0;
  order_round(2, 4, 64'b01010, 1'b1, 1'b1, beat_port, beat_zero, beat_at);
  order_round(1, 3, 64'b10001, 1'b1, 1'b1, beat_port, beat_zero, beat_at);

  // Random ready and short stalls with the loops running, and commands that
  // write newer codes while older ones wait in the table or the registers
  log_clear();
  replaced     = u_sb.model.n_replaced;
  behind       = u_sb.model.n_behind;
  moves        = u_sb.model.n_second_moves;
  back_to_back = u_sb.model.n_back_to_back;
  u_sb.model.history_on = 1'b1;
  order_log_on          = 1'b1;
  for (int c = 0; c < NumChannels; c++) begin
    send_command(c, CmdRelease);
    held[c] = 1'b0;
  end
  for (int i = 0; i < 300; i++) begin
    int c;
    c = $urandom_range(0, NumChannels - 1);
    send_command(c, held[c] ? CmdRelease : CmdHold);
    held[c] = !held[c];
    if (i % 20 == 0) begin
      dac_ready_pct = ReadyPercents[$urandom_range(0, 3)];
    end
    if ($urandom_range(0, 3) == 0) begin
      dac_stall_until = cycle + $urandom_range(1, 200);
    end
    wait_cycles($urandom_range(0, 40));
  end
  dac_ready_pct   = 100;
  dac_stall_until = 0;
  for (int c = 0; c < NumChannels; c++) begin
    if (!held[c]) begin
      send_command(c, CmdHold);
    end
  end
  wait_dac_idle("random ready drain");
  u_sb.model.history_on = 1'b0;
  order_log_on          = 1'b0;
  replaced     = u_sb.model.n_replaced - replaced;
  behind       = u_sb.model.n_behind - behind;
  moves        = u_sb.model.n_second_moves - moves;
  back_to_back = u_sb.model.n_back_to_back - back_to_back;
  check_transfers(replaced, "random ready");
  if (order_chan.size() < 200 || replaced == 0 || behind == 0 || moves == 0 || back_to_back == 0) begin
    fail($sformatf("random ready: %0d transfers, %0d back to back, %0d from the second register, %0d codes written behind the registers, %0d replaced while pending, each case wanted",
                   order_chan.size(), back_to_back, moves, behind, replaced));
  end

  summary($sformatf("dac_ready_latency: code offered %0d to %0d cycles after pready_o of its command, burst of %0d codes with %0d transfers not back to back, %0d register pair rounds",
                    latency.min()[0], latency.max()[0], NumChannels, gaps, 2));
  summary($sformatf("dac_ready_latency: random ready, %0d transfers, %0d back to back, %0d from the second register, %0d codes written behind the registers, %0d replaced while pending, %0d failed checks",
                    order_chan.size(), back_to_back, moves, behind, replaced, errors - failed));
  for (int c = 0; c < NumChannels; c++) begin
    send_command(c, CmdRelease);
  end
endtask

// =============================================================================
// lock_lost_at_entry: an update end that enters LOCKED and whose update start
// finds the window empty
// =============================================================================

localparam int EntryChannel    = 2;
localparam int EntryHalfWidth  = 300;
localparam int EntryAmplitude  = 400;
localparam int EntryLockCount  = 3;

task automatic test_lock_lost_at_entry();
  int               c;
  int               losses;
  int               reacqs;
  int               lock_run;
  longint           start;
  longint           written;
  longint           rises;
  logic [DataW-1:0] dither;
  logic [DataW-1:0] data;

  if (NumChannels < 5) begin
    fail("the lock_lost_at_entry test needs five channels");
    return;
  end
  c = EntryChannel;
  plan_only(c, c, 24000.0, 0.0);
  start_run();

  // Two-sample updates, LOCKED at the third update end in LOCKING
  dither = {mirror_profile[0][RegDither][31:28], 12'h000, mirror_profile[0][RegDither][15:0]};
  set_profile_reg(0, RegDither, dither);
  set_profile_reg(0, RegLock, {8'h00, 8'(EntryLockCount), mirror_profile[0][RegLock][15:0]});
  acquire(c, c, 128, 1'b0);
  write_reg(window_addr(c, WinWindow),
            {16'(clamp_code(plan[c]) + EntryHalfWidth), 16'(clamp_code(plan[c]) - EntryHalfWidth)});
  clear_events(c);
  read_counts(c, losses, reacqs);
  rises = locked_rise_cycle[c];

  // A that empties the window, written while the lock run is one short
  start = cycle;
  forever begin
    read_reg(window_addr(c, WinPhase), data);
    lock_run = int'(data[23:16]);
    if (lock_run == EntryLockCount - 1) begin
      break;
    end
    if (locked_o[c] === 1'b1 || cycle - start > 400 * frame_cycles()) begin
      fail($sformatf("lock lost at entry: lock run %0d of channel %0d never stood at %0d in LOCKING",
                     lock_run, c, EntryLockCount - 1));
      return;
    end
    poll_gap();
  end
  written = cycle;
  set_profile_reg(0, RegDither, {dither[31:16], 16'(EntryAmplitude)});

  // LOCKED and FAULT RAIL in the operation of the next update end
  wait_mode(c, ModeFault, 8 * frame_cycles(), "lock lost at entry");
  if (locked_rise_cycle[c] != rises) begin
    fail($sformatf("lock lost at entry: locked_o rose in cycle %0d, so A was written after the update end",
                   locked_rise_cycle[c]));
  end
  expect_fault(c, FaultRail, CauseNone, "lock lost at entry");
  expect_events(c, 4'b1011, "lock lost at entry");
  expect_counts(c, losses + 1, reacqs, "lock lost at entry");
  summary($sformatf("lock_lost_at_entry: A %0d written %0d cycles before FAULT RAIL, lock run %0d of %0d",
                    EntryAmplitude, cycle - written, lock_run, EntryLockCount));
endtask
