// =============================================================================
// mpsn_wlock_engine_tests.svh : Directed and random tests of the engine
// =============================================================================

// ===========================================================================
// Helpers
// ===========================================================================

function automatic int n_update_ends();
  int total;
  total = 0;
  foreach (ctx[c]) total += ctx[c].update_ends;
  return total;
endfunction

function automatic int n_sweep_ends();
  int total;
  total = 0;
  foreach (ctx[c]) total += ctx[c].sweep_ends;
  return total;
endfunction

bit extreme_operands;
int gain_limits [4] = '{-32768, -1, 0, 32767};

function automatic profile_t random_profile();
  profile_t p;
  p               = ProfileDefault;
  p.kp            = 16'($urandom_range(0, 4096));
  p.kp_shift      = 5'($urandom_range(0, 3));
  p.ki            = 16'($urandom_range(0, 20000));
  p.ki_shift      = 5'($urandom_range(0, 3));
  p.amp           = 16'($urandom_range(8, 64));
  p.blank         = 4'($urandom_range(0, 3));
  p.k_log2        = 3'($urandom_range(0, 3));
  p.n_log2        = 3'($urandom_range(0, 3));
  p.err_shift     = 4'($urandom_range(0, 6));
  p.lock_thresh   = 16'($urandom_range(20, 200));
  p.lock_count    = 8'($urandom_range(0, 6));
  p.unlock_thresh = 16'($urandom_range(100, 600));
  p.unlock_count  = 8'($urandom_range(0, 5));
  p.loss_shift    = 4'($urandom_range(2, 5));
  p.loss_count    = 8'($urandom_range(0, 6));
  p.rail_count    = 8'($urandom_range(0, 10));
  p.slew          = 16'($urandom_range(16, 256));
  p.move_step     = 16'($urandom_range(256, 2048));
  p.sweep_step    = 16'($urandom_range(16, 64));
  p.min_peak      = 16'($urandom_range(200, 1500));
  p.reacq_limit   = 8'($urandom_range(0, 5));
  p.miss_limit    = 8'($urandom_range(0, 10));

  // Gains, shifts and slew at their limits now and then
  if (extreme_operands) begin
    if ($urandom_range(0, 2) == 0) p.kp = 16'(gain_limits[$urandom_range(0, 3)]);
    if ($urandom_range(0, 2) == 0) p.ki = 16'(gain_limits[$urandom_range(0, 3)]);
    if ($urandom_range(0, 2) == 0) p.kp_shift = $urandom_range(0, 1) ? 5'd31 : 5'd0;
    if ($urandom_range(0, 2) == 0) p.ki_shift = $urandom_range(0, 1) ? 5'd31 : 5'd0;
    if ($urandom_range(0, 3) == 0) p.err_shift = 4'd15;
    if ($urandom_range(0, 2) == 0) p.slew = $urandom_range(0, 1) ? 16'd1 : 16'hFFFF;
  end
  return p;
endfunction

// Sets the channel's resonance and sweep around it and enables it
task automatic start_channel(int unsigned chan, int res, int unsigned profile);
  setup_channel(chan, res, profile);
  command(chan, CmdEnable);
  serve[chan] = 1'b1;
endtask

task automatic wait_all_locked(int limit, output int missing);
  for (int i = 0; i < limit; i += 64) begin
    missing = 0;
    foreach (ctx[c]) if (ctx[c].st.mode != ModeLocked) missing++;
    if (missing == 0) return;
    cycles(64);
  end
endtask

task automatic stop_serving(int unsigned chan);
  serve[chan] = 1'b0;
  settle(chan);
endtask

// Takes the channel to OFF through a move to its park code
task automatic to_off(int unsigned chan);
  bit reached;
  stop_serving(chan);
  if (ctx[chan].st.hold_cmd) command(chan, CmdRelease);
  if (ctx[chan].st.mode == ModeOff) return;
  if (!(ctx[chan].st.mode == ModeMove && ctx[chan].st.asker == ModeOff)) command(chan, CmdDisable);
  serve[chan] = 1'b1;
  wait_target(chan, TgtOff, 60000, reached);
  stop_serving(chan);
  if (!reached) fail($sformatf("channel %0d did not reach OFF", chan));
endtask

// Serves the channel until it reaches the target, then stops serving it
task automatic serve_until(int unsigned chan, target_e target, int limit, output bit reached);
  serve[chan] = 1'b1;
  wait_target(chan, target, limit, reached);
  stop_serving(chan);
endtask

task automatic reach(int unsigned chan, target_e target, output bit reached);
  int bias;
  int res;
  reached = 1'b1;
  res     = resonance[chan];
  to_off(chan);
  setup_channel(chan, res, 0);
  bias = ctx[chan].st.bias;
  case (target)
    TgtOff: ;
    TgtQueued: command(chan, CmdEnable);
    TgtMoveSweep: begin
      configure(chan, WinSweep, window_word(clip(bias + 3000), clip(bias + 3200)));
      command(chan, CmdEnable);
      serve_until(chan, TgtMoveSweep, 60000, reached);
    end
    TgtSweep, TgtMoveLocking, TgtLocking, TgtLocked: begin
      command(chan, CmdEnable);
      serve_until(chan, target, 60000, reached);
    end
    TgtHold: begin
      command(chan, CmdEnable);
      serve_until(chan, TgtLocking, 60000, reached);
      command(chan, CmdHold);
    end
    TgtManual: begin
      configure(chan, WinPark, window_word(clip(res - 150), clip(bias + 100)));
      command(chan, CmdManual);
      serve_until(chan, TgtManual, 60000, reached);
    end
    TgtMoveManual: begin
      configure(chan, WinPark, window_word(clip(res - 150), clip(bias + 1000)));
      command(chan, CmdManual);
    end
    TgtMoveOff: begin
      command(chan, CmdEnable);
      configure(chan, WinPark, window_word(clip(bias + 1000), clip(res + 40)));
      command(chan, CmdDisable);
    end
    TgtFault: begin
      command(chan, CmdEnable);
      serve_until(chan, TgtSweep, 60000, reached);
      for (int i = 0; i <= prof_drive[0].miss_limit; i++) begin
        inject(make_event(OpMissing, chan, carried[chan], 1'b0, '0));
      end
      settle(chan);
    end
    default: ;
  endcase
  settle(chan);
  if (target_of(ctx[chan].st) != target) reached = 1'b0;
endtask

// ===========================================================================
// Scenarios of one channel
// ===========================================================================

// Sweeps and locks the channel again with profile 0
task automatic relock(int unsigned chan);
  bit reached;
  to_off(chan);
  setup_channel(chan, resonance[chan], 0);
  command(chan, CmdEnable);
  serve_until(chan, TgtLocked, 200000, reached);
  serve[chan] = 1'b1;
  if (!reached) fail($sformatf("channel %0d did not lock again", chan));
endtask

task automatic expect_fault(int unsigned chan, fault_e reason, int limit);
  bit reached;
  wait_target(chan, TgtFault, limit, reached);
  settle(chan);
  if (!reached || ctx[chan].st.fault != reason) begin
    fail($sformatf("channel %0d did not fault with reason %0d (mode %s reason %0d)", chan, reason,
                   mode_name(ctx[chan].st.mode), ctx[chan].st.fault));
  end
endtask

// Missing samples up to the limit, a good one, then one past the limit
task automatic scenario_misses(int unsigned chan);
  if (ctx[chan].st.mode != ModeLocked) relock(chan);
  stop_serving(chan);
  for (int i = 0; i < prof_drive[0].miss_limit; i++) begin
    inject(make_event(OpMissing, chan, carried[chan], 1'b0, '0));
  end
  inject(make_event(OpSample, chan, carried[chan], 1'b0, ring_sample(chan)));
  for (int i = 0; i <= prof_drive[0].miss_limit; i++) begin
    inject(make_event(OpMissing, chan, carried[chan], 1'b0, '0));
  end
  expect_fault(chan, FaultAdc, 100);
  command(chan, CmdRestart);
  serve[chan] = 1'b1;
endtask

// Window emptied under an update
task automatic scenario_empty_window(int unsigned chan);
  if (ctx[chan].st.mode != ModeLocked) relock(chan);
  configure(chan, WinWindow, {ctx[chan].st.bias, ctx[chan].st.bias});
  expect_fault(chan, FaultRail, 100000);
  relock(chan);
endtask

// Sweep without a peak and no re-acquisition left
task automatic scenario_no_peak(int unsigned chan);
  to_off(chan);
  setup_channel(chan, resonance[chan], 3);
  command(chan, CmdEnable);
  serve[chan] = 1'b1;
  expect_fault(chan, FaultNoPeak, 200000);
  relock(chan);
endtask

// Loss of signal on a locked channel with no re-acquisition left
task automatic scenario_signal_loss(int unsigned chan);
  if (ctx[chan].st.mode != ModeLocked) relock(chan);
  configure(chan, WinCfg, 32'h0000_0020);
  resonance[chan] += 3000;
  expect_fault(chan, FaultSignal, 200000);
  resonance[chan] -= 3000;
  relock(chan);
endtask

// Window moved off the resonance, with a proportional gain that drives the
// target past its edge, until a re-acquisition
task automatic scenario_rail(int unsigned chan);
  int reacq;
  if (ctx[chan].st.mode != ModeLocked) relock(chan);
  reacq = event_hit[EvReacquire];
  configure(chan, WinCfg, 32'h0000_0010);
  configure(chan, WinWindow, {16'(clip(ctx[chan].st.bias + 400)), 16'(clip(ctx[chan].st.bias + 100))});
  for (int i = 0; i < 400 && event_hit[EvReacquire] == reacq; i++) cycles(500);
  if (event_hit[EvReacquire] == reacq) fail($sformatf("channel %0d never re-acquired on the rail", chan));
  relock(chan);
endtask

// A grant to a channel that is not QUEUED is released at once
task automatic scenario_grant_unused(int unsigned chan);
  if (ctx[chan].st.mode != ModeLocked) relock(chan);
  stop_serving(chan);
  while (token_held) @(posedge clk);
  token_held   = 1'b1;
  token_holder = chan;
  inject(make_event(OpTick, chan, carried[chan], 1'b1, '0));
  settle(chan);
  serve[chan] = 1'b1;
endtask

// DISABLE with the park code at the bias arrives in OFF at once
task automatic scenario_disable_at_park(int unsigned chan);
  if (ctx[chan].st.mode != ModeLocked) relock(chan);
  stop_serving(chan);
  configure(chan, WinPark, window_word(ctx[chan].st.bias, ctx[chan].st.bias));
  command(chan, CmdDisable);
  if (ctx[chan].st.mode != ModeOff) fail($sformatf("DISABLE at the park code left channel %0d on", chan));
  relock(chan);
endtask

// ===========================================================================
// Directed test
// ===========================================================================

task automatic test_command_matrix();
  for (int lane = 0; lane < NumChannels && lane < NumTargets * NumCommands; lane++) begin
    fork
      automatic int unsigned chan = lane;
      begin
        bit reached;
        for (int combo = chan; combo < NumTargets * NumCommands; combo += NumChannels) begin
          target_e target;
          cmd_e    cmd;
          target = target_e'(combo / NumCommands);
          cmd    = cmd_e'(combo % NumCommands + 1);
          reach(chan, target, reached);
          if (!reached) begin
            fail($sformatf("channel %0d did not reach target %0d for command %0d", chan, target, cmd));
          end else begin
            command(chan, cmd);
            settle(chan);
          end
        end
        to_off(chan);
      end
    join_none
  end
  wait fork;
endtask

task automatic test_directed();
  int missing;
  int res;

  // A window operation offered before the contexts are written waits
  read_window(0, WinStatus);
  if (cycle < release_cycle + NumChannels) fail("window read finished before initialization");

  // Every channel sweeps and locks, one sweep at a time, with long moves
  // from code 0 to the sweep start
  prof_drive[0].move_step = 2048;
  cycles(2);
  for (int c = 0; c < NumChannels; c++) begin
    res = 3000 + (c * 7919) % 59000;
    start_channel(c, res, 0);
  end
  wait_all_locked(400000, missing);
  if (missing != 0) fail($sformatf("%0d channels never locked", missing));
  $display("INFO    all channels locked at cycle %0d", cycle);
  prof_drive[0].move_step = 64;

  // Back-to-back samples of all channels and a slow drift of every ring.
  // Some events are offered before their channel leaves the engine.
  eager_permille = 200;
  for (int step = 0; step < 60; step++) begin
    foreach (resonance[c]) resonance[c] += (c % 2) ? 1 : -1;
    cycles(50);
  end
  eager_permille = 0;

  // Configuration and profile writes in mid-update
  configure(2 % NumChannels, WinSetpoint, 32'h0000_0014);
  prof_drive[1]           = ProfileDefault;
  prof_drive[1].move_step = 64;
  prof_drive[1].amp       = 48;
  prof_drive[1].blank     = 2;
  prof_drive[1].k_log2    = 3;
  prof_drive[1].n_log2    = 1;
  configure(3 % NumChannels, WinCfg, 32'h0000_0010);
  cycles(200);
  prof_drive[1].amp       = 24;
  prof_drive[1].kp        = 3000;
  prof_drive[1].err_shift = 3;
  cycles(300);
  prof_drive[0].kp = 2600;
  cycles(300);
  prof_drive[0].kp = ProfileDefault.kp;
  configure(4 % NumChannels, WinCfg, 32'h0000_0001);
  cycles(3000);
  configure(4 % NumChannels, WinCfg, 32'h0000_0000);
  configure(2 % NumChannels, WinSetpoint, 32'h0000_0000);

  // Fault and re-acquisition scenarios, one channel at a time while the
  // others keep running
  prof_drive[3]             = ProfileDefault;
  prof_drive[3].move_step   = 64;
  prof_drive[3].min_peak    = 16'hFFFF;
  prof_drive[3].reacq_limit = 0;
  prof_drive[2]             = ProfileDefault;
  prof_drive[2].move_step   = 64;
  prof_drive[2].reacq_limit = 0;
  scenario_misses(5 % NumChannels);
  scenario_empty_window(6 % NumChannels);
  scenario_no_peak(7 % NumChannels);
  scenario_signal_loss(8 % NumChannels);
  scenario_rail(9 % NumChannels);
  scenario_grant_unused(10 % NumChannels);
  scenario_disable_at_park(11 % NumChannels);

  // hold_i reaches every channel at its next tick
  foreach (hold_line[c]) hold_line[c] = 1'b1;
  cycles(1500);
  command(0, CmdHold);
  command(0, CmdEnable);
  foreach (hold_line[c]) hold_line[c] = 1'b0;
  cycles(1500);
  command(0, CmdRelease);
  cycles(1500);

  // Every command in every mode
  foreach (serve[c]) serve[c] = 1'b0;
  foreach (ctx[c]) settle(c);
  for (int c = 0; c < NumChannels; c++) resonance[c] = 3000 + (c * 7919) % 59000;
  test_command_matrix();

  // Every window register of every channel
  for (int c = 0; c < NumChannels; c++) begin
    for (int r = 0; r < 16; r++) read_window(c, win_reg_e'(r));
  end

  // Reset with operations in flight, then an event offered during
  // initialization waits for it
  foreach (serve[c]) serve[c] = 1'b1;
  for (int c = 0; c < NumChannels; c++) command(c, CmdEnable);
  cycles(500);
  @(negedge clk);
  rst_n = 1'b0;
  cycles(2);
  @(negedge clk);
  rst_n = 1'b1;
  foreach (serve[c]) serve[c] = 1'b0;
  evq.push_back(make_event(OpTick, 0, 1'b1, 1'b0, '0));
  cycles(NumChannels + 20);
  read_window(0, WinStatus);
  read_window(0, WinCfg);

  // Coverage of the plan
  for (int t = 0; t < NumTargets; t++) begin
    for (int k = 0; k < NumCommands; k++) begin
      if (!cmd_hit[t][k]) fail($sformatf("command %0d never applied in target %0d", k + 1, t));
    end
  end
  if (fault_hit[FaultAdc] == 0) fail("no ADC fault");
  if (fault_hit[FaultRail] == 0) fail("no RAIL fault");
  if (fault_hit[FaultNoPeak] == 0) fail("no NO_PEAK fault");
  if (fault_hit[FaultSignal] == 0) fail("no SIGNAL fault");
  for (int i = 0; i < NumEvents; i++) if (event_hit[i] == 0) fail($sformatf("event %0d never set", i));
  if (n_grant_released == 0) fail("no grant released at once");
  if (n_hold_enter == 0 || n_hold_leave == 0) fail("hold never entered and left");
  if (n_head_waits == 0) fail("the event head never waited");
  if (NumChannels >= 16 && n_back_to_back < 1000) fail("too few back-to-back admissions");
endtask

// ===========================================================================
// Random test
// ===========================================================================

task automatic random_host_op();
  int unsigned chan;
  int unsigned pick;
  int          bias;
  chan = $urandom_range(0, NumChannels - 1);
  pick = $urandom_range(0, 99);
  bias = ctx[chan].st.bias;
  if (pick < 40) begin
    read_window(chan, win_reg_e'($urandom_range(0, 15)));
  end else if (pick < 70) begin
    case ($urandom_range(0, 5))
      0: configure(chan, WinCfg, word_t'($urandom_range(0, 3) << 4) |
                                 word_t'($urandom_range(0, 9) == 0));
      1: configure(chan, WinSetpoint, word_t'(16'($urandom_range(0, 100) - 50)));
      2: begin
        if ($urandom_range(0, 3) == 0)
          configure(chan, WinWindow, window_word(clip(bias - $urandom_range(0, 300)),
                                                 clip(bias + $urandom_range(0, 300))));
        else configure(chan, WinWindow, window_word(0, 65535));
      end
      3: configure(chan, WinSweep, window_word(clip(resonance[chan] - $urandom_range(64, 400)),
                                               clip(resonance[chan] + $urandom_range(64, 400))));
      4: configure(chan, WinPark, window_word(clip(bias + $urandom_range(0, 400) - 200),
                                              clip(bias + $urandom_range(0, 400) - 200)));
      default: configure(chan, WinCfg, 32'h0);
    endcase
  end else begin
    case (ctx[chan].st.mode)
      ModeOff, ModeManual: command(chan, ($urandom_range(0, 3) != 0) ? CmdEnable :
                                   cmd_e'($urandom_range(1, 6)));
      ModeFault:           command(chan, ($urandom_range(0, 3) != 0) ? CmdRestart :
                                   cmd_e'($urandom_range(1, 6)));
      ModeHold:            command(chan, ($urandom_range(0, 1) != 0) ? CmdRelease :
                                   cmd_e'($urandom_range(1, 6)));
      default:             command(chan, cmd_e'($urandom_range(1, 6)));
    endcase
  end
endtask

task automatic test_random();
  int unsigned total;
  int unsigned reset_at;
  bit          done;
  if (!$value$plusargs("cycles=%d", total)) total = 60000;
  extreme_operands = $test$plusargs("extreme");
  reset_at = total / 3 + $urandom_range(0, total / 3);

  prof_drive[0].move_step = 1024;
  for (int p = 1; p < NumProfiles; p++) prof_drive[p] = random_profile();
  miss_permille  = 20;
  eager_permille = 40;
  ev_permille    = 800;
  cycles(2);
  for (int c = 0; c < NumChannels; c++) begin
    start_channel(c, 3000 + $urandom_range(0, 59000), ($urandom_range(0, 3) == 0) ?
                  $urandom_range(1, 3) : 0);
  end

  done = 1'b0;
  fork
    // Host operations
    while (!done) begin
      cycles($urandom_range(0, 40));
      random_host_op();
    end
    // Profile changes in mid-update
    while (!done) begin
      int unsigned p;
      cycles($urandom_range(200, 2000));
      p = $urandom_range(0, NumProfiles - 1);
      if (p == 0) prof_drive[0].kp = 16'($urandom_range(1500, 2600));
      else prof_drive[p] = random_profile();
    end
    // hold_i over groups of channels
    while (!done) begin
      int unsigned first;
      cycles($urandom_range(1000, 4000));
      first = $urandom_range(0, NumChannels - 1);
      for (int c = first; c < NumChannels && c < first + 8; c++) hold_line[c] = 1'b1;
      cycles($urandom_range(100, 1500));
      foreach (hold_line[c]) hold_line[c] = 1'b0;
    end
    // Resonances wander and jump
    while (!done) begin
      int unsigned chan;
      cycles($urandom_range(20, 200));
      chan = $urandom_range(0, NumChannels - 1);
      if ($urandom_range(0, 30) == 0) resonance[chan] = 3000 + $urandom_range(0, 59000);
      else resonance[chan] += $urandom_range(0, 8) - 4;
    end
    // Reset in mid-traffic
    begin
      cycles(reset_at);
      @(negedge clk);
      rst_n = 1'b0;
      cycles($urandom_range(1, 4));
      @(negedge clk);
      rst_n = 1'b1;
      for (int c = 0; c < NumChannels; c++) begin
        start_channel(c, resonance[c], ($urandom_range(0, 3) == 0) ? $urandom_range(1, 3) : 0);
      end
    end
    begin
      cycles(total);
      done = 1'b1;
    end
  join_any
  wait (done);
  disable fork;
  foreach (serve[c]) serve[c] = 1'b0;
  cycles(100);
  for (int c = 0; c < NumChannels; c++) begin
    for (int r = 0; r < 16; r++) read_window(c, win_reg_e'(r));
  end

  // The run must have closed the loop
  if (n_update_ends() == 0) fail("no update ended");
  if (n_sweep_ends() == 0) fail("no sweep ended");
  if (event_hit[EvLocked] == 0) fail("no channel locked");
  if (n_code_writes == 0 || n_reads == 0) fail("no code write or no window read");
  if (extreme_operands) corner_report(1'b0);
endtask

// ===========================================================================
// Servo operands at their limits
// ===========================================================================

typedef enum int {
  CornerKpMin,
  CornerKpMinusOne,
  CornerKpZero,
  CornerKpMax,
  CornerKiMin,
  CornerKiMinusOne,
  CornerKiZero,
  CornerKiMax,
  CornerKpShiftZero,
  CornerKpShiftMax,
  CornerKiShiftZero,
  CornerKiShiftMax,
  CornerErrShiftMax,
  CornerErrorHigh,
  CornerErrorLow,
  CornerIntegLow,
  CornerIntegHigh,
  CornerWindowZero,
  CornerWindowTop,
  CornerSlewOne,
  CornerSlewMax,
  NumCorners
} corner_e;

localparam int ServoChannel   = 0;
localparam int ServoProfile   = 1;
localparam int GainShiftMax   = 31;
localparam int ErrShiftMax    = 15;
localparam int SlewMax        = 65535;
localparam int GainCorners[4] = '{-32768, -1, 0, 32767};
localparam int SlewSet[3]     = '{1, SlewMax, 300};

// Plus and minus samples of a two-sample update: error saturated high and
// low, then small errors of both signs
localparam int ErrorPlus[4]   = '{65535, 0, 3010, 3000};
localparam int ErrorMinus[4]  = '{0, 65535, 3000, 3010};

int corner_hits [NumCorners];

function automatic void corner_hit(corner_e corner);
  corner_hits[corner]++;
endfunction

// Counts the corners that an update end reached, recomputed from the state
// before the update end, the last sample and the profile in use
function automatic void note_servo(model_op_t op, chan_state_t prior, chan_state_t later,
                                   chan_cfg_t cfg, profile_t prof);
  longint lo;
  longint hi;
  longint acc;
  longint raw;
  longint e;
  longint pi;
  longint integ;
  longint stored;
  longint distance;
  int     kp;
  int     ki;

  lo = longint'(cfg.win_min) + longint'(prior.amp);
  hi = longint'(cfg.win_max) - longint'(prior.amp);
  if (lo > hi || op.kind != OpSample) return;

  // The update ends on the last kept sample of a minus phase
  acc = sext(prior.acc_err, AccW) - longint'(op.sample);
  raw = acc >>> prior.err_shift;
  if (prior.err_shift == ErrShiftMax && raw != 0) corner_hit(CornerErrShiftMax);
  if (cfg.polarity) raw = -raw;
  raw = raw - sext(cfg.setpoint, 16);
  e   = sext(later.error, ErrorW);
  if (raw > 32767 && e == 32767) corner_hit(CornerErrorHigh);
  if (raw < -32768 && e == -32768) corner_hit(CornerErrorLow);

  kp = int'(sext(prof.kp, 16));
  ki = int'(sext(prof.ki, 16));
  if (e != 0) begin
    case (kp)
      -32768:  corner_hit(CornerKpMin);
      -1:      corner_hit(CornerKpMinusOne);
      0:       corner_hit(CornerKpZero);
      32767:   corner_hit(CornerKpMax);
      default: ;
    endcase
    case (ki)
      -32768:  corner_hit(CornerKiMin);
      -1:      corner_hit(CornerKiMinusOne);
      0:       corner_hit(CornerKiZero);
      32767:   corner_hit(CornerKiMax);
      default: ;
    endcase
    if (kp != 0 && prof.kp_shift == 0) corner_hit(CornerKpShiftZero);
    if (kp != 0 && prof.kp_shift == GainShiftMax) corner_hit(CornerKpShiftMax);
    if (ki != 0 && prof.ki_shift == 0) corner_hit(CornerKiShiftZero);
    if (ki != 0 && prof.ki_shift == GainShiftMax) corner_hit(CornerKiShiftMax);
  end

  // Integrator clamped to an edge of the bias window
  pi     = sext(longint'(ki) * e, 32) >>> prof.ki_shift;
  integ  = sext(prior.integ, IntegW) + pi;
  stored = sext(later.integ, IntegW);
  if (integ < (lo <<< IntegFracW) && stored == (lo <<< IntegFracW)) begin
    corner_hit(CornerIntegLow);
    if (lo == 0) corner_hit(CornerWindowZero);
  end
  if (integ > (hi <<< IntegFracW) && stored == (hi <<< IntegFracW)) begin
    corner_hit(CornerIntegHigh);
    if (hi == 65535) corner_hit(CornerWindowTop);
  end

  // Slew limits that bound the step
  distance = longint'(later.target) - longint'(prior.bias);
  if (distance < 0) distance = -distance;
  if (prof.slew == 1 && distance > 1) corner_hit(CornerSlewOne);
  if (prof.slew == SlewMax && distance > 32767) corner_hit(CornerSlewMax);
endfunction

task automatic set_gains(int kp, int kp_shift, int ki, int ki_shift, int slew);
  prof_drive[ServoProfile].kp       = 16'(kp);
  prof_drive[ServoProfile].kp_shift = 5'(kp_shift);
  prof_drive[ServoProfile].ki       = 16'(ki);
  prof_drive[ServoProfile].ki_shift = 5'(ki_shift);
  prof_drive[ServoProfile].slew     = 16'(slew);
  cycles(2);
endtask

// One update of two samples, then every servo result read back through the
// window
task automatic servo_update(int plus, int minus);
  int unsigned ends;
  if (!(ctx[ServoChannel].st.mode inside {ModeLocking, ModeLocked})) begin
    fail($sformatf("servo: channel %0d left the loop in %s", ServoChannel,
                   mode_name(ctx[ServoChannel].st.mode)));
    return;
  end
  ends = ctx[ServoChannel].update_ends;
  inject(make_event(OpSample, ServoChannel, carried[ServoChannel], 1'b0, sample_t'(plus)));
  inject(make_event(OpSample, ServoChannel, carried[ServoChannel], 1'b0, sample_t'(minus)));
  if (ctx[ServoChannel].update_ends != ends + 1) begin
    fail($sformatf("servo: %0d update ends after two samples", ctx[ServoChannel].update_ends - ends));
  end
  read_window(ServoChannel, WinBias);
  read_window(ServoChannel, WinIntegHi);
  read_window(ServoChannel, WinIntegLo);
  read_window(ServoChannel, WinErrPower);
  read_window(ServoChannel, WinRuns);
endtask

task automatic servo_updates(int count, int pattern);
  repeat (count) servo_update(ErrorPlus[pattern], ErrorMinus[pattern]);
endtask

// Corners reached, each required at least once when asked
function automatic void corner_report(bit required);
  string   text;
  corner_e corner;
  text = "";
  for (int i = 0; i < NumCorners; i++) begin
    corner = corner_e'(i);
    text   = {text, $sformatf(" %s %0d", corner.name(), corner_hits[i])};
    if (required && corner_hits[i] == 0) begin
      fail($sformatf("servo corner %s never reached", corner.name()));
    end
  end
  $display("INFO    servo corners:%s", text);
endfunction

task automatic test_servo();
  bit reached;
  int pattern;

  // Two-sample updates, no loss check, no rail limit within the test
  prof_drive[ServoProfile]            = ProfileDefault;
  prof_drive[ServoProfile].move_step  = 2048;
  prof_drive[ServoProfile].amp        = 0;
  prof_drive[ServoProfile].blank      = 0;
  prof_drive[ServoProfile].k_log2     = 0;
  prof_drive[ServoProfile].n_log2     = 0;
  prof_drive[ServoProfile].err_shift  = 0;
  prof_drive[ServoProfile].loss_shift = 15;
  prof_drive[ServoProfile].rail_count = 255;
  cycles(2);
  setup_channel(ServoChannel, 30000, ServoProfile);
  command(ServoChannel, CmdEnable);
  serve_until(ServoChannel, TgtLocking, 200000, reached);
  if (!reached) begin
    fail("servo: the channel never reached LOCKING");
    return;
  end
  while (ctx[ServoChannel].st.phase_samples != 0 || ctx[ServoChannel].st.minus ||
         ctx[ServoChannel].st.period != 0) begin
    inject(make_event(OpSample, ServoChannel, carried[ServoChannel], 1'b0, 3000));
  end

  // Every pair of gain corners with both shifts at 0 and at their maximum,
  // the full window [0, 65535] with A = 0
  for (int i = 0; i < 64; i++) begin
    set_gains(GainCorners[i / 16], (i % 2) ? GainShiftMax : 0, GainCorners[(i / 4) % 4],
              ((i / 2) % 2) ? GainShiftMax : 0, SlewSet[i % 3]);
    pattern = (i + i / 4) % 4;
    servo_update(ErrorPlus[pattern], ErrorMinus[pattern]);
  end

  // Integrator to code 0, then to 65,535 with a slew of 1, then the bias
  // jumps in one step with the largest slew
  set_gains(0, 0, 32767, 0, SlewMax);
  servo_updates(6, 1);
  set_gains(0, 0, 32767, 0, 1);
  servo_updates(6, 0);
  set_gains(32767, 0, 32767, 0, SlewMax);
  servo_updates(1, 2);
  set_gains(-32768, 0, -32768, 0, SlewMax);
  servo_updates(6, 0);

  // Interior window with A = 32, both edges
  configure(ServoChannel, WinWindow, window_word(10000, 20000));
  prof_drive[ServoProfile].amp = 32;
  set_gains(0, 0, 32767, 0, SlewMax);
  servo_updates(6, 0);
  servo_updates(6, 1);
  set_gains(32767, GainShiftMax, -32768, GainShiftMax, 1);
  servo_updates(2, 2);
  configure(ServoChannel, WinWindow, window_word(0, 65535));
  prof_drive[ServoProfile].amp = 0;

  // Largest error shift, latched at the next update start
  prof_drive[ServoProfile].err_shift = 4'(ErrShiftMax);
  set_gains(32767, 0, 32767, 0, 300);
  servo_updates(2, 0);
  servo_updates(1, 1);
  servo_updates(1, 0);
  prof_drive[ServoProfile].err_shift = 0;
  servo_updates(2, 3);

  // Through-port polarity and setpoints at both ends
  configure(ServoChannel, WinCfg, word_t'(ServoProfile << 4) | 32'h1);
  servo_updates(2, 0);
  configure(ServoChannel, WinCfg, word_t'(ServoProfile << 4));
  configure(ServoChannel, WinSetpoint, 32'h0000_8000);
  servo_update(0, 0);
  configure(ServoChannel, WinSetpoint, 32'h0000_7FFF);
  servo_update(0, 65535);
  configure(ServoChannel, WinSetpoint, 32'h0000_0000);
  servo_updates(2, 2);

  corner_report(1'b1);
  if (n_update_ends() < 100) fail($sformatf("servo: only %0d update ends", n_update_ends()));
endtask
