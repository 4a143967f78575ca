// =============================================================================
// mpsn_wlock_tests.svh : Directed tests of modes, commands and errors
// =============================================================================

// =============================================================================
// Shared steps
// =============================================================================

// Channel numbers held in variables, so that the tests written for five
// channels also elaborate at smaller sizes, where they stop at once
int channel [5] = '{0, 1, 2, 3, 4};

function automatic void plan_only(int first, int last, real start, real spacing);
  for (int c = 0; c < NumChannels; c++) begin
    plan[c] = (c >= first && c <= last) ? start + spacing * real'(c - first) : 0.0;
  end
  place_rings();
endfunction

// Ring of one channel moved so that it resonates at point, neighbours as planned
function automatic void place_one(int c, real point);
  plan[c]      = point;
  ring_base[c] = point + ring_crosstalk * ((c > 0 ? plan[c-1] : 0.0) +
                                           (c < NumChannels - 1 ? plan[c+1] : 0.0));
endfunction

function automatic int abs_int(int value);
  return (value < 0) ? -value : value;
endfunction

function automatic real abs_real(real value);
  return (value < 0.0) ? -value : value;
endfunction

// Counters of the ADC side against the ADC model
task automatic check_adc_counters(string what);
  expect_counter(AddrRspDropped, exp_dropped, {what, ", RSP_DROPPED"});
  expect_counter(AddrRspFlagged, exp_flagged, {what, ", RSP_FLAGGED"});
  expect_counter(AddrAdcTimeouts, exp_timeouts, {what, ", ADC_TIMEOUTS"});
  expect_counter(AddrDiscarded, exp_discarded, {what, ", DISCARDED"});
endtask

task automatic check_misses(int c, string what);
  int total;
  int run;
  read_misses(c, total, run);
  if (total != int'(exp_missing[c] > 16'hFFFF ? 16'hFFFF : exp_missing[c])) begin
    fail($sformatf("%s: channel %0d counts %0d missing samples, expected %0d", what, c, total,
                   exp_missing[c]));
  end
endtask

task automatic expect_events(int c, logic [3:0] want, string what);
  logic [3:0] events;
  read_events(c, events);
  if (events !== want) begin
    fail($sformatf("%s: channel %0d events %04b, expected %04b", what, c, events, want));
  end
endtask

task automatic expect_counts(int c, int losses, int reacqs, string what);
  int seen_losses;
  int seen_reacqs;
  read_counts(c, seen_losses, seen_reacqs);
  if (seen_losses != losses || seen_reacqs != reacqs) begin
    fail($sformatf("%s: channel %0d counts %0d lock losses and %0d re-acquisitions, expected %0d and %0d",
                   what, c, seen_losses, seen_reacqs, losses, reacqs));
  end
endtask

task automatic read_bias(int c, output int bias);
  logic [DataW-1:0] data;
  read_reg(window_addr(c, WinBias), data);
  bias = int'(data[15:0]);
endtask

// Codes logged for channel c, from a clean log
function automatic void log_start(int c);
  code_log[c].delete();
  code_time[c].delete();
  code_log_on[c] = 1'b1;
endfunction

typedef struct {
  bit complete;
  bit at_resonance;
  int steps;
  int stop_code;
  int peak_code;
  int peak_power;
} sweep_replay_t;

// The sweep of channel c replayed from the samples the block took, each step
// B + K good samples, with the end rules of the sweep section
function automatic sweep_replay_t sweep_replay(int c, int profile, int start, int stop);
  sweep_replay_t result;
  int            blank;
  int            k_log2;
  int            kept;
  int            step;
  int            min_peak;
  int            code;
  int            held;
  int            power;
  int            sum;
  int            next;

  blank    = int'(mirror_profile[profile][RegDither][19:16]);
  k_log2   = int'(mirror_profile[profile][RegDither][22:20]);
  kept     = 1 << k_log2;
  step     = int'(mirror_profile[profile][RegSweep][15:0]);
  min_peak = int'(mirror_profile[profile][RegSweep][31:16]);
  result   = '{complete: 1'b0, at_resonance: 1'b0, steps: 0, stop_code: -1, peak_code: start,
               peak_power: 0};
  code     = start;
  for (int i = 0; (i + 1) * (blank + kept) <= sample_log[c].size(); i++) begin
    sum = 0;
    for (int j = blank; j < blank + kept; j++) begin
      sum += sample_log[c][i * (blank + kept) + j];
    end
    power = (sum >> k_log2) & 'hFFFF;
    held  = result.peak_power;
    if (power > held) begin
      result.peak_power = power;
      result.peak_code  = code;
    end
    result.steps = i + 1;
    if (held >= min_peak && power < (held >> 1)) begin
      result.complete     = 1'b1;
      result.at_resonance = 1'b1;
      result.stop_code    = code;
      return result;
    end
    next = code + step;
    if (next > stop || next > 'hFFFF) begin
      result.complete  = 1'b1;
      result.stop_code = code;
      return result;
    end
    code = next;
  end
  return result;
endfunction

task automatic wait_state(int c, int mode, int asker, longint limit, string what);
  state_view_t view;
  longint      start;
  start = cycle;
  forever begin
    read_state(c, view);
    if (view.mode == mode && (asker < 0 || view.asker == asker)) begin
      break;
    end
    if (cycle - start > limit) begin
      fail($sformatf("%s: channel %0d in %s (asker %0d) after %0d cycles, waiting for %s",
                     what, c, mode_name(view.mode), view.asker, limit, mode_name(mode)));
      break;
    end
    poll_gap();
  end
endtask

// =============================================================================
// regs: reset values, writable fields and refused accesses
// =============================================================================

localparam logic [ApbAddrW-1:0] GlobalRegs [20] = '{
  AddrId, AddrParams, AddrCtrl, AddrSlotCycles, AddrAdcTimeout, AddrStatus, AddrIrqEventMask,
  AddrIrqPendingLo, AddrIrqPendingHi, AddrIrqEnableLo, AddrIrqEnableHi, AddrLockedLo,
  AddrLockedHi, AddrRspDropped, AddrRspFlagged, AddrAdcTimeouts, AddrSkipDac, AddrSkipBusy,
  AddrSkipPort, AddrDiscarded
};

// Every mirrored register read once, so a refused write shows no effect
task automatic check_all_registers();
  logic [DataW-1:0] data;
  foreach (GlobalRegs[i]) begin
    read_reg(GlobalRegs[i], data);
  end
  for (int p = 0; p < NumProfiles; p++) begin
    for (int r = 0; r <= RegLimits; r++) begin
      read_reg(profile_addr(p, r), data);
    end
  end
  for (int c = 0; c < NumChannels; c++) begin
    for (int r = 0; r <= int'(WinCommand); r++) begin
      read_reg(window_addr(c, win_reg_e'(r)), data);
    end
  end
endtask

function automatic logic [DataW-1:0] valid_profile_value(int r);
  logic [DataW-1:0] value;
  value = DataW'($urandom);
  if (r == RegDither) begin
    value[22:20] = 3'($urandom_range(0, MaxKLog2));
    value[26:24] = 3'($urandom_range(0, MaxNLog2));
  end
  if (r == RegMotion && value[31:16] == 0) begin
    value[16] = 1'b1;
  end
  if (r == RegSweep && value[15:0] == 0) begin
    value[0] = 1'b1;
  end
  return value;
endfunction

task automatic try_access(bit write, logic [ApbAddrW-1:0] addr, logic [DataW-1:0] data,
                          logic [3:0] strb = 4'hF);
  logic [DataW-1:0] rdata;
  bit               error;
  apb_transfer(write, addr, data, strb, rdata, error);
endtask

task automatic test_regs();
  logic [DataW-1:0]    data;
  logic [ApbAddrW-1:0] holes [$];
  logic [ApbAddrW-1:0] read_only [$];
  logic [ApbAddrW-1:0] writable [$];
  int                  sent;

  // Reset values
  wait_init();
  foreach (GlobalRegs[i]) begin
    read_reg(GlobalRegs[i], data);
    if (i >= 13 && data != 0) begin
      fail($sformatf("counter %03h reads %08h after reset", GlobalRegs[i], data));
    end
  end
  expect_reg(AddrStatus, 32'h0, 32'h0000_0207, "STATUS after reset");
  expect_reg(AddrIrqPendingLo, 32'h0, '1, "IRQ_PENDING_LO after reset");
  expect_reg(AddrIrqPendingHi, 32'h0, '1, "IRQ_PENDING_HI after reset");
  expect_reg(AddrLockedLo, 32'h0, '1, "LOCKED_LO after reset");
  expect_reg(AddrLockedHi, 32'h0, '1, "LOCKED_HI after reset");
  for (int p = 0; p < NumProfiles; p++) begin
    for (int r = 0; r <= RegLimits; r++) begin
      read_reg(profile_addr(p, r), data);
    end
  end
  for (int c = 0; c < NumChannels; c++) begin
    expect_reg(event_addr(c), 32'h0, '1, "events after reset");
    for (int r = 0; r < 16; r++) begin
      read_reg(window_addr(c, win_reg_e'(r)), data);
      if (r > int'(WinCommand) && data != 0) begin
        fail($sformatf("channel %0d register %0d reads %08h in the reset context", c, r, data));
      end
    end
  end
  if (irq_o !== 1'b0 || locked_o !== '0) begin
    fail("irq_o or locked_o high after reset");
  end

  // Writable fields, read back through the mirror
  write_reg(AddrSlotCycles, 32'd5);
  write_reg(AddrAdcTimeout, 32'd0);
  read_reg(AddrSlotCycles, data);
  read_reg(AddrAdcTimeout, data);
  write_reg(AddrSlotCycles, 32'hABCD_0014);
  write_reg(AddrAdcTimeout, 32'hFFFF_FFFF);
  read_reg(AddrAdcTimeout, data);
  write_reg(AddrAdcTimeout, 32'd100);
  read_reg(AddrAdcTimeout, data);
  write_reg(AddrSlotCycles, 32'd16);
  read_reg(AddrAdcTimeout, data);
  write_reg(AddrIrqEventMask, 32'hFFFF_FFF5);
  write_reg(AddrIrqEnableLo, 32'hFFFF_FFFF);
  write_reg(AddrIrqEnableHi, 32'hFFFF_FFFF);
  write_reg(AddrStatus, 32'hFFFF_FFFF);
  for (int p = 0; p < NumProfiles; p++) begin
    for (int r = 0; r <= RegLimits; r++) begin
      set_profile_reg(p, r, valid_profile_value(r));
    end
  end
  set_profile_reg(0, RegDither, {4'h3, 1'b1, 3'd5, 1'b1, 3'd5, 4'h2, 16'd40});
  for (int c = 0; c < NumChannels; c++) begin
    for (int r = 0; r < int'(WinCommand); r++) begin
      write_reg(window_addr(c, win_reg_e'(r)), DataW'($urandom));
    end
    write_reg(event_addr(c), 32'hFFFF_FFFF);
  end
  check_all_registers();

  // Commands with unused bits set, and COMMAND reads zero
  write_reg(window_addr(0, WinPark), 32'h0);
  write_reg(window_addr(0, WinCommand), 32'hFFFF_FFF9);
  expect_mode(0, ModeQueued, "ENABLE with unused bits set");
  write_reg(window_addr(0, WinCommand), 32'h0000_000A);
  read_reg(window_addr(0, WinCommand), data);

  // Unmapped and misaligned addresses
  holes = '{13'h01C, 13'h038, 13'h03C, 13'h05C, 13'h060, 13'h0FC, 13'h124, 13'h13C, 13'h164,
            13'h1E4, 13'h1FC, 13'h300, 13'h3FC, 13'h1400, 13'h1A20, 13'h1FFC, 13'h001, 13'h00A,
            13'h103, 13'h201, 13'h402, 13'h43F};
  if (NumChannels < MaxChannels) begin
    holes.push_back(event_addr(NumChannels));
    holes.push_back(event_addr(MaxChannels - 1));
    holes.push_back(window_addr(NumChannels, WinCfg));
    holes.push_back(window_addr(NumChannels, WinCommand));
    holes.push_back(window_addr(NumChannels, WinStatus));
    holes.push_back(window_addr(MaxChannels - 1, WinRuns));
  end
  foreach (holes[i]) begin
    try_access(1'b0, holes[i], '0);
    try_access(1'b1, holes[i], DataW'($urandom));
    try_access(1'b1, holes[i], 32'h0000_0001);
  end

  // Read-only registers
  read_only = '{AddrId, AddrParams, AddrIrqPendingLo, AddrIrqPendingHi, AddrLockedLo,
                AddrLockedHi};
  for (int r = int'(WinStatus); r < 16; r++) begin
    read_only.push_back(window_addr(0, win_reg_e'(r)));
    read_only.push_back(window_addr(NumChannels - 1, win_reg_e'(r)));
  end
  foreach (read_only[i]) begin
    try_access(1'b1, read_only[i], DataW'($urandom));
  end
  for (int r = int'(WinStatus); r < 16; r++) begin
    if (r == int'(WinStatus)) begin
      continue;
    end
    expect_reg(window_addr(NumChannels - 1, win_reg_e'(r)), 32'h0, '1, "refused RO write");
  end

  // Strobes other than all four
  writable = '{AddrCtrl, AddrSlotCycles, AddrIrqEventMask, AddrIrqEnableLo, AddrRspDropped,
               profile_addr(1, RegGainP), profile_addr(2, RegLimits), event_addr(0),
               window_addr(0, WinSetpoint), window_addr(NumChannels - 1, WinCommand)};
  foreach (writable[i]) begin
    try_access(1'b1, writable[i], 32'h0000_0001, 4'h0);
    try_access(1'b1, writable[i], 32'h0000_0001, 4'h1);
    try_access(1'b1, writable[i], 32'h0000_0001, 4'h7);
    try_access(1'b1, writable[i], 32'h0000_0001, 4'hE);
  end

  // Timing registers while the frame runs
  write_reg(AddrCtrl, 32'h1);
  try_access(1'b1, AddrSlotCycles, 32'd40);
  try_access(1'b1, AddrAdcTimeout, 32'd40);
  write_reg(AddrCtrl, 32'h0);
  write_reg(AddrSlotCycles, 32'd17);

  // Profile values the block refuses
  try_access(1'b1, profile_addr(1, RegDither), 32'h4261_0020);
  try_access(1'b1, profile_addr(1, RegDither), 32'h4271_0020);
  try_access(1'b1, profile_addr(2, RegDither), 32'h4621_0020);
  try_access(1'b1, profile_addr(2, RegDither), 32'h4721_0020);
  try_access(1'b1, profile_addr(3, RegMotion), 32'h0000_0040);
  try_access(1'b1, profile_addr(3, RegSweep), 32'h01F4_0000);

  // Command codes outside the table
  try_access(1'b1, window_addr(1 % NumChannels, WinCommand), 32'h0);
  try_access(1'b1, window_addr(1 % NumChannels, WinCommand), 32'h7);
  try_access(1'b1, window_addr(1 % NumChannels, WinCommand), 32'hFFFF_FFF8);
  expect_mode(1 % NumChannels, ModeOff, "refused command");
  check_all_registers();

  // Counters clear on any write
  sent = 0;
  for (int i = 0; i < 200 && sent < 3; i++) begin
    int earlier;
    earlier = adc_strays_sent;
    adc_stray_now(1);
    sent += adc_strays_sent - earlier;
    wait_cycles(3);
  end
  wait_cycles(8);
  expect_counter(AddrRspDropped, exp_dropped, "stray answers");
  if (exp_dropped == 0) begin
    fail("no stray answer reached the block");
  end
  write_reg(AddrRspDropped, 32'h1234_5678);
  exp_dropped = 0;
  expect_counter(AddrRspDropped, 0, "RSP_DROPPED cleared");
  check_all_registers();
endtask

// =============================================================================
// enable_lock: ENABLE through the sweep to LOCKED, events and interrupt
// =============================================================================

function automatic int enable_stage(state_view_t view);
  case (view.mode)
    ModeQueued:  return 0;
    ModeMove:    return (view.asker == ModeSweep) ? 1 : (view.asker == ModeLocking) ? 3 : -1;
    ModeSweep:   return 2;
    ModeLocking: return 4;
    ModeLocked:  return 5;
    default:     return -1;
  endcase
endfunction

task automatic test_enable_lock();
  int               c;
  int               stage;
  int               last_stage;
  bit               seen [6];
  state_view_t      view;
  longint           start;
  logic [DataW-1:0] data;
  int               ramp_start;
  int               ramp_stop;
  int               at;
  real              point;
  sweep_replay_t    replay;

  c = (NumChannels > 2) ? 2 : 0;
  plan_only(c, c, 30000.0, 0.0);
  start_run();
  copy_profile(1, 0);
  set_profile_reg(1, RegMotion, {16'd256, 16'd64});
  ramp_start = 29488;
  ramp_stop  = 30512;
  set_channel(c, 1, ramp_start, ramp_stop);
  write_reg(AddrIrqEnableLo, 32'h1 << c);
  log_start(c);
  sample_log[c].delete();
  sample_log_on[c] = 1'b1;
  send_command(c, CmdEnable);

  // Modes in order
  last_stage = 0;
  start      = cycle;
  foreach (seen[i]) begin
    seen[i] = 1'b0;
  end
  forever begin
    read_state(c, view);
    stage = enable_stage(view);
    if (stage < last_stage) begin
      fail($sformatf("channel %0d in %s (asker %0d) after stage %0d of the acquisition", c,
                     mode_name(view.mode), view.asker, last_stage));
      break;
    end
    seen[stage] = 1'b1;
    last_stage  = stage;
    if (stage == 5) begin
      break;
    end
    if (cycle - start > 1200 * frame_cycles()) begin
      fail($sformatf("channel %0d not LOCKED after %0d cycles", c, cycle - start));
      break;
    end
    poll_gap();
  end
  if (!seen[2] || !seen[4]) begin
    fail("SWEEP or LOCKING never seen on the way to LOCKED");
  end
  if (locked_o[c] !== 1'b1) begin
    fail("locked_o low in LOCKED");
  end

  // The sweep ramp on the DAC, up to the step that its samples end it at
  sample_log_on[c] = 1'b0;
  replay           = sweep_replay(c, 1, ramp_start, ramp_stop);
  if (!replay.complete || !replay.at_resonance) begin
    fail($sformatf("the samples end the sweep at %0d, not at the resonance", replay.stop_code));
  end
  at = -1;
  foreach (code_log[c][i]) begin
    if (code_log[c][i] == ramp_start) begin
      at = i;
      break;
    end
  end
  if (at < 0) begin
    fail("the sweep start code never reached the DAC");
  end else begin
    for (int k = 1; k <= (replay.stop_code - ramp_start) / 32; k++) begin
      if (at + k >= code_log[c].size() || code_log[c][at + k] != ramp_start + 32 * k) begin
        fail($sformatf("sweep step %0d not code %0d on the DAC", k, ramp_start + 32 * k));
        break;
      end
    end
    for (int i = 0; i < code_log[c].size(); i++) begin
      if (code_log[c][i] > replay.stop_code && code_log[c][i] <= ramp_stop) begin
        fail($sformatf("code %0d on the DAC past the sweep stop at %0d", code_log[c][i],
                       replay.stop_code));
        break;
      end
    end
  end

  // Peak against the ring
  read_reg(window_addr(c, WinPeak), data);
  point = lock_point(c, cycle);
  if (abs_real(real'(data[31:16]) - point) > 32.0) begin
    fail($sformatf("peak code %0d, resonance at %.1f", data[31:16], point));
  end
  if (real'(data[15:0]) < 0.95 * ring_peak) begin
    fail($sformatf("peak power %0d, ring peak %.0f", data[15:0], ring_peak));
  end

  // Events, interrupt and counts
  wait_cycles(4);
  expect_events(c, 4'b0001, "after the first lock");
  if (irq_o !== 1'b1) begin
    fail("irq_o low with the LOCKED event pending and enabled");
  end
  expect_reg(AddrIrqPendingLo, 32'h1 << c, '1, "IRQ_PENDING_LO after the lock");
  expect_counts(c, 0, 0, "after the first lock");
  read_state(c, view);
  if (view.token || view.cause != 0 || view.reacq_run != 0 || view.reason != 0) begin
    fail($sformatf("LOCKED state holds token %0b cause %0d run %0d reason %0d", view.token,
                   view.cause, view.reacq_run, view.reason));
  end
  write_reg(AddrIrqEventMask, 32'h2);
  wait_cycles(4);
  if (irq_o !== 1'b0) begin
    fail("irq_o high with the LOCKED event masked");
  end
  write_reg(AddrIrqEventMask, 32'hF);
  wait_cycles(4);
  if (irq_o !== 1'b1) begin
    fail("irq_o low after the mask was restored");
  end
  clear_events(c);
  wait_cycles(4);
  if (irq_o !== 1'b0) begin
    fail("irq_o high after the events were cleared");
  end
  expect_reg(AddrIrqPendingLo, 32'h0, '1, "IRQ_PENDING_LO after the clear");

  // Dither on the DAC
  wait_frames(12);
  if (bias_count[c] == 0) begin
    fail("no dither period seen on the DAC");
  end else if (abs_real(bias_detune[c]) > ring_fwhm / 8.0) begin
    fail($sformatf("bias %0d detuned by %.1f codes", bias_seen[c], bias_detune[c]));
  end
  code_log_on[c] = 1'b0;
endtask

// =============================================================================
// unlock_relock: the unlock rule and a lock regained without re-acquisition
// =============================================================================

task automatic test_unlock_relock();
  int c;
  int losses;
  int reacqs;

  c = NumChannels / 2;
  plan_only(c - 1, c + 1, 20000.0, 12000.0);
  start_run();
  acquire(c - 1, c + 1);
  wait_frames(80);
  clear_events(c);
  read_counts(c, losses, reacqs);
  lock_drops[c - 1] = 0;
  lock_drops[c + 1] = 0;

  // A step of the resonance that keeps the power but outruns the servo
  ring_offset[c] = 280.0;
  wait_locked_low(c, 12 * update_cycles(), "unlock rule");
  expect_mode(c, ModeLocking, "after the unlock");
  expect_events(c, 4'b0010, "after the unlock");
  expect_counts(c, losses + 1, reacqs, "after the unlock");
  wait_locked(c, 32 * update_cycles(), "lock after the unlock");
  expect_events(c, 4'b0011, "after the second lock");
  expect_counts(c, losses + 1, reacqs, "after the second lock");
  if (drops_of(c - 1, c - 1) + drops_of(c + 1, c + 1) != 0) begin
    fail("a neighbour lost its lock");
  end
endtask

task automatic wait_locked_low(int c, longint limit, string what);
  longint start;
  start = cycle;
  while (locked_o[c] !== 1'b0) begin
    if (cycle - start > limit) begin
      fail($sformatf("%s: channel %0d still LOCKED after %0d cycles", what, c, limit));
      break;
    end
    @(posedge clk_i);
  end
endtask

// =============================================================================
// loss_reacq: laser off re-acquires with cause loss, laser on locks again
// =============================================================================

task automatic test_loss_reacq();
  int          c;
  int          losses;
  int          reacqs;
  state_view_t view;
  longint      start;

  c = NumChannels / 2;
  plan_only(c - 1, c + 1, 20000.0, 12000.0);
  start_run();
  acquire(c - 1, c + 1);
  wait_frames(40);
  clear_events(c);
  read_counts(c, losses, reacqs);
  lock_drops[c - 1] = 0;
  lock_drops[c + 1] = 0;

  laser_on[c] = 1'b0;
  start = cycle;
  forever begin
    read_state(c, view);
    if (view.mode != ModeLocked) begin
      break;
    end
    if (cycle - start > 8 * update_cycles()) begin
      fail("no re-acquisition with the laser off");
      break;
    end
    poll_gap();
  end
  if (view.cause != CauseLoss || view.reacq_run != 1) begin
    fail($sformatf("re-acquisition with cause %0d and run %0d, expected loss and 1", view.cause,
                   view.reacq_run));
  end
  expect_events(c, 4'b0110, "after the loss");
  expect_counts(c, losses + 1, reacqs + 1, "after the loss");

  laser_on[c] = 1'b1;
  wait_locked(c, 12 * update_cycles() + 300 * frame_cycles(), "lock with the laser back");
  read_state(c, view);
  if (view.cause != 0 || view.reacq_run != 0 || view.reason != 0) begin
    fail($sformatf("LOCKED with cause %0d run %0d reason %0d", view.cause, view.reacq_run,
                   view.reason));
  end
  if (drops_of(c - 1, c - 1) + drops_of(c + 1, c + 1) != 0) begin
    fail("a neighbour lost its lock");
  end
endtask

// =============================================================================
// faults: REACQ_LIMIT with every reason, the empty window, RESTART
// =============================================================================

task automatic expect_fault(int c, int reason, int cause, string what);
  state_view_t view;
  read_state(c, view);
  if (view.mode != ModeFault || view.reason != reason || view.cause != cause) begin
    fail($sformatf("%s: channel %0d in %s with reason %0d cause %0d, expected FAULT %0d cause %0d",
                   what, c, mode_name(view.mode), view.reason, view.cause, reason, cause));
  end
  if (view.token) begin
    fail($sformatf("%s: channel %0d holds the token in FAULT", what, c));
  end
  if (locked_o[c] !== 1'b0) begin
    fail($sformatf("%s: locked_o high in FAULT", what));
  end
endtask

task automatic test_faults();
  int          limit;
  int          window_top;
  state_view_t view;

  if (NumChannels < 5) begin
    fail("the fault test needs five channels");
    return;
  end
  plan_only(1, 4, 14000.0, 12000.0);
  plan[channel[0]] = 300.0;
  place_rings();
  start_run();


  // Channel 0 never sees its laser: NO_PEAK after REACQ_LIMIT + 1 failed sweeps
  laser_on[channel[0]] = 1'b0;
  acquire(0, 4, 128, 1'b0);
  for (int c = 1; c <= 4; c++) begin
    wait_locked(c, 200 * update_cycles(), "acquisition");
  end
  for (int c = 1; c <= 4; c++) begin
    clear_events(c);
  end

  // RESTART and ENABLE change nothing outside FAULT and OFF
  send_command(4, CmdRestart);
  send_command(4, CmdEnable);
  expect_mode(4, ModeLocked, "RESTART in LOCKED");
  expect_counts(4, 0, 0, "RESTART in LOCKED");

  // SIGNAL, RAIL, ADC and the empty window
  laser_on[channel[1]] = 1'b0;
  window_top = $rtoi(lock_point(2, cycle)) - 40 + 32;
  write_reg(window_addr(2, WinWindow), {16'(window_top), 16'h0000});
  adc_force_fate[channel[3]]  = AdcLost;
  adc_force_delay[channel[3]] = 0;
  adc_force_count[channel[3]] = -1;
  write_reg(window_addr(4, WinWindow), {16'd1050, 16'd1000});

  limit = 60 * update_cycles();
  wait_mode(0, ModeFault, limit, "NO_PEAK");
  wait_mode(3, ModeFault, limit, "ADC");
  wait_mode(4, ModeFault, limit, "empty window");
  wait_mode(1, ModeFault, limit, "SIGNAL");
  wait_mode(2, ModeFault, limit, "RAIL");
  expect_fault(0, FaultNoPeak, CauseNone, "NO_PEAK");
  expect_fault(1, FaultSignal, CauseLoss, "SIGNAL");
  expect_fault(2, FaultRail, CauseRail, "RAIL");
  expect_fault(3, FaultAdc, CauseNone, "ADC");
  expect_fault(4, FaultRail, CauseNone, "empty window");
  expect_events(0, 4'b1100, "NO_PEAK");
  expect_events(1, 4'b1110, "SIGNAL");
  expect_events(2, 4'b1110, "RAIL");
  expect_events(3, 4'b1010, "ADC");
  expect_events(4, 4'b1010, "empty window");
  expect_counts(0, 0, 4, "NO_PEAK");
  expect_counts(1, 1, 4, "SIGNAL");
  expect_counts(2, 1, 4, "RAIL");
  expect_counts(3, 1, 0, "ADC");
  expect_counts(4, 1, 0, "empty window");
  check_misses(3, "ADC");
  for (int c = 0; c <= 4; c++) begin
    read_state(c, view);
    if (c <= 2 && view.reacq_run != 4) begin
      fail($sformatf("channel %0d re-acquisition run %0d in FAULT, expected 4", c, view.reacq_run));
    end
  end

  // ENABLE is no way out of FAULT
  send_command(0, CmdEnable);
  expect_mode(0, ModeFault, "ENABLE in FAULT");

  // Causes removed, then RESTART
  laser_on[channel[0]] = 1'b1;
  laser_on[channel[1]] = 1'b1;
  write_reg(window_addr(2, WinWindow), 32'hFFFF_0000);
  adc_force_count[channel[3]] = 0;
  write_reg(window_addr(4, WinWindow), 32'hFFFF_0000);
  wait_frames(2);
  for (int c = 0; c <= 4; c++) begin
    send_command(c, CmdRestart);
    read_state(c, view);
    if (view.mode == ModeFault || view.reason != 0 || view.cause != 0 || view.reacq_run != 0) begin
      fail($sformatf("RESTART left channel %0d in %s, reason %0d cause %0d run %0d", c,
                     mode_name(view.mode), view.reason, view.cause, view.reacq_run));
    end
  end
  for (int c = 0; c <= 4; c++) begin
    wait_locked(c, 200 * update_cycles(), "lock after RESTART");
  end
endtask

// =============================================================================
// disable_park: DISABLE in every mode, through the park code
// =============================================================================

// The codes of a move logged from its start, which step by MOVE_STEP and end
// at the destination
task automatic check_move_codes(int c, int destination, string what);
  int size;
  int step_size;
  int last;
  size      = code_log[c].size();
  step_size = int'(mirror_profile[chan_profile[c]][RegMotion][31:16]);
  last      = (size == 0) ? dac_code[c] : code_log[c][size - 1];
  if (last != destination) begin
    fail($sformatf("%s: last DAC code of channel %0d is %0d, destination %0d", what, c, last,
                   destination));
    return;
  end
  for (int i = 1; i < size; i++) begin
    int step;
    step = code_log[c][i] - code_log[c][i - 1];
    if (abs_int(step) > step_size || (i < size - 1 && abs_int(step) != step_size) ||
        (step > 0) != (destination > code_log[c][0])) begin
      fail($sformatf("%s: move code %0d after %0d on the way to %0d", what, code_log[c][i],
                     code_log[c][i - 1], destination));
      break;
    end
  end
endtask

task automatic disable_to_park(int c, int park, string what);
  state_view_t view;
  write_reg(window_addr(c, WinPark), {mirror_config[c][4][31:16], 16'(park)});
  log_start(c);
  send_command(c, CmdDisable);
  read_state(c, view);
  if (!(view.mode == ModeOff || (view.mode == ModeMove && view.asker == ModeOff)) ||
      view.token || view.hold_command) begin
    fail($sformatf("%s: DISABLE left channel %0d in %s asker %0d token %0b HOLD %0b", what, c,
                   mode_name(view.mode), view.asker, view.token, view.hold_command));
  end
  wait_mode(c, ModeOff, 70000 / 8 * frame_cycles(), what);
  wait_cycles(8);
  check_move_codes(c, park, what);
endtask

task automatic test_disable_park();
  int          writes;
  state_view_t view;

  if (NumChannels < 5) begin
    fail("the DISABLE test needs five channels");
    return;
  end
  plan_only(1, 3, 20000.0, 12000.0);
  start_run();
  acquire(1, 3);
  lock_drops[channel[1]] = 0;
  lock_drops[channel[3]] = 0;

  // From LOCKED
  disable_to_park(2, 31000, "DISABLE in LOCKED");
  if (locked_o[channel[2]] !== 1'b0) begin
    fail("locked_o high in OFF");
  end
  writes = dac_writes[channel[2]];
  wait_frames(10);
  if (dac_writes[channel[2]] != writes) begin
    fail("DAC codes written for a channel in OFF");
  end

  // From OFF nothing happens
  send_command(2, CmdDisable);
  expect_mode(2, ModeOff, "DISABLE in OFF");
  wait_frames(3);
  if (dac_writes[channel[2]] != writes) begin
    fail("DISABLE in OFF wrote a code");
  end

  // From SWEEP, which hands the token on
  write_reg(window_addr(2, WinSweep), {16'd35000, 16'd31000});
  send_command(2, CmdEnable);
  wait_state(2, ModeSweep, -1, 20 * frame_cycles(), "sweep of channel 2");
  set_channel(0, 0, 0, 256);
  send_command(0, CmdEnable);
  expect_mode(0, ModeQueued, "second channel waiting for the token");
  disable_to_park(2, 30000, "DISABLE in SWEEP");
  wait_frames(3);
  read_state(0, view);
  if (!(view.mode inside {ModeSweep, ModeMove, ModeLocking, ModeLocked})) begin
    fail($sformatf("channel 0 in %s after the token was released", mode_name(view.mode)));
  end
  disable_to_park(0, 0, "DISABLE on the way to lock");

  // From FAULT, an empty window at the update start
  place_one(4, 600.0);
  set_channel(4, 0, 500, 700, 0, 0, 1000, 1050);
  send_command(4, CmdEnable);
  wait_mode(4, ModeFault, 200 * frame_cycles(), "empty window at the update start");
  expect_fault(4, FaultRail, CauseNone, "empty window at the update start");
  disable_to_park(4, 200, "DISABLE in FAULT");

  // From MANUAL
  write_reg(window_addr(4, WinPark), {16'd1000, 16'd200});
  send_command(4, CmdManual);
  wait_mode(4, ModeManual, 200 * frame_cycles(), "MANUAL");
  disable_to_park(4, 0, "DISABLE in MANUAL");

  // From HOLD, which clears the HOLD command
  send_command(1, CmdHold);
  expect_mode(1, ModeHold, "HOLD command");
  disable_to_park(1, 19000, "DISABLE in HOLD");
  read_state(1, view);
  if (view.hold_command) begin
    fail("HOLD command still set after DISABLE");
  end
  if (drops_of(3, 3) != 0) begin
    fail("channel 3 lost its lock");
  end
endtask

// =============================================================================
// manual: MANUAL moves, ENABLE from MANUAL, commands without effect
// =============================================================================

task automatic read_runs(int c, output logic [DataW-1:0] data);
  read_reg(window_addr(c, WinRuns), data);
endtask

task automatic test_manual();
  logic [DataW-1:0] data;
  state_view_t      view;
  logic [3:0]       events;
  int               bias;
  int               losses;
  int               reacqs;

  if (NumChannels < 5) begin
    fail("the MANUAL test needs five channels");
    return;
  end
  plan_only(1, 3, 20000.0, 12000.0);
  start_run();
  acquire(1, 3);
  for (int c = 1; c <= 3; c++) begin
    clear_events(c);
  end

  // From OFF, a target changed on the way is kept for the next MANUAL
  write_reg(window_addr(4, WinPark), {16'd3000, 16'd0});
  log_start(4);
  send_command(4, CmdManual);
  wait_frames(20);
  write_reg(window_addr(4, WinPark), {16'd5000, 16'd0});
  read_runs(4, data);
  if (data[31:16] != 16'd3000) begin
    fail($sformatf("move destination %0d after the target changed, expected 3000", data[31:16]));
  end
  wait_mode(4, ModeManual, 500 * frame_cycles(), "MANUAL from OFF");
  wait_cycles(8);
  if (dac_code[channel[4]] != 3000) begin
    fail($sformatf("DAC code %0d in MANUAL, target 3000", dac_code[channel[4]]));
  end
  check_move_codes(4, 3000, "MANUAL from OFF");
  send_command(4, CmdManual);
  wait_mode(4, ModeManual, 500 * frame_cycles(), "second MANUAL");
  wait_cycles(8);
  if (dac_code[channel[4]] != 5000) begin
    fail($sformatf("DAC code %0d after the second MANUAL, target 5000", dac_code[channel[4]]));
  end

  // ENABLE from a move to MANUAL queues the channel
  laser_on[channel[0]] = 1'b0;
  set_channel(0, 0, 0, 128, 0, 2000);
  send_command(0, CmdManual);
  wait_frames(3);
  send_command(0, CmdEnable);
  read_state(0, view);
  if (!(view.mode == ModeQueued || (view.mode == ModeMove && view.asker == ModeSweep) ||
        view.mode == ModeSweep)) begin
    fail($sformatf("ENABLE on a move to MANUAL left %s", mode_name(view.mode)));
  end
  send_command(0, CmdDisable);
  wait_mode(0, ModeOff, 600 * frame_cycles(), "DISABLE after ENABLE");
  laser_on[channel[0]] = 1'b1;

  // ENABLE in LOCKED does nothing
  read_counts(1, losses, reacqs);
  send_command(1, CmdEnable);
  expect_mode(1, ModeLocked, "ENABLE in LOCKED");
  expect_counts(1, losses, reacqs, "ENABLE in LOCKED");

  // MANUAL from LOCKED leaves the lock without an UNLOCKED event
  read_bias(2, bias);
  write_reg(window_addr(2, WinPark), {16'(bias + 100), 16'd0});
  send_command(2, CmdManual);
  wait_mode(2, ModeManual, 100 * frame_cycles(), "MANUAL from LOCKED");
  wait_cycles(8);
  if (dac_code[channel[2]] != bias + 100 || locked_o[channel[2]] !== 1'b0) begin
    fail($sformatf("MANUAL from LOCKED: DAC code %0d, target %0d, locked_o %0b", dac_code[channel[2]],
                   bias + 100, locked_o[channel[2]]));
  end
  expect_events(2, 4'b0000, "MANUAL from LOCKED");
  send_command(2, CmdEnable);
  wait_locked(2, 40 * update_cycles(), "lock after ENABLE from MANUAL");

  // In HOLD only DISABLE, HOLD and RELEASE act
  send_command(3, CmdHold);
  expect_mode(3, ModeHold, "HOLD command");
  send_command(3, CmdManual);
  send_command(3, CmdEnable);
  send_command(3, CmdRestart);
  expect_mode(3, ModeHold, "commands in HOLD");
  send_command(3, CmdRelease);
  read_state(3, view);
  if (view.mode != ModeLocking && view.mode != ModeLocked) begin
    fail($sformatf("RELEASE left channel 3 in %s", mode_name(view.mode)));
  end
  wait_locked(3, 40 * update_cycles(), "lock after RELEASE");
  read_events(3, events);
  if (events[EvReacquire]) begin
    fail("a HOLD and RELEASE re-acquired");
  end
endtask

// =============================================================================
// hold: hold_i and the HOLD command in every mode
// =============================================================================

// Apply and remove a hold on the channels given, by the pin or by commands
task automatic hold_apply(bit by_pin, bit value, int first, int last);
  if (by_pin) begin
    drive_hold(value);
    wait_frames(1);
    wait_cycles(40);
  end else begin
    for (int c = first; c <= last; c++) begin
      send_command(c, value ? CmdHold : CmdRelease);
    end
    wait_cycles(8);
  end
endtask

task automatic expect_held(int c, int resume, int asker, string what);
  state_view_t view;
  int          bias;
  read_state(c, view);
  if (view.mode != ModeHold || view.resume != resume || view.token ||
      (asker >= 0 && view.asker != asker)) begin
    fail($sformatf("%s: channel %0d in %s resume %s asker %0d token %0b, expected HOLD resume %s",
                   what, c, mode_name(view.mode), mode_name(view.resume), view.asker, view.token,
                   mode_name(resume)));
  end
  read_bias(c, bias);
  if (dac_code[c] != bias) begin
    fail($sformatf("%s: channel %0d DAC code %0d in HOLD, bias %0d", what, c, dac_code[c], bias));
  end
endtask

task automatic hold_scenario_moves(bit by_pin);
  int          writes [NumChannels];
  state_view_t view;
  bit          seen_start;
  logic [DataW-1:0] data;

  // 0 sweeps, 1 waits for the token, 2 moves to MANUAL, 3 moves to OFF, 4 is OFF
  plan_only(0, 1, 10000.0, 12000.0);
  copy_profile(FastProfile, 0);
  set_profile_reg(FastProfile, RegMotion, {16'(FastStep), 16'd64});
  set_channel(0, FastProfile, 5000, 15000, 0, 5000);
  set_channel(1, 0, 21872, 22128);
  set_channel(3, FastProfile, 0, 256, 0, 20000);
  send_command(0, CmdManual);
  send_command(3, CmdManual);
  wait_mode(0, ModeManual, 20 * frame_cycles(), "placing channel 0");
  wait_mode(3, ModeManual, 20 * frame_cycles(), "placing channel 3");
  write_reg(window_addr(0, WinCfg), 32'h0);
  write_reg(window_addr(3, WinCfg), 32'h0);
  send_command(0, CmdEnable);
  wait_state(0, ModeSweep, -1, 10 * frame_cycles(), "sweep of channel 0");
  send_command(1, CmdEnable);
  set_channel(2, 0, 0, 256, 0, 20000);
  send_command(2, CmdManual);
  send_command(3, CmdDisable);
  wait_frames(4);
  expect_mode(1, ModeQueued, "channel 1 waiting");
  wait_state(2, ModeMove, ModeManual, 0, "move to MANUAL");
  wait_state(3, ModeMove, ModeOff, 0, "move to OFF");

  hold_apply(by_pin, 1'b1, 0, 4);
  expect_held(0, ModeQueued, -1, "SWEEP held");
  expect_held(1, ModeQueued, -1, "QUEUED held");
  expect_held(2, ModeMove, ModeManual, "move to MANUAL held");
  wait_state(3, ModeMove, ModeOff, 0, "move to OFF is not holdable");
  expect_mode(4, ModeOff, "OFF under hold");
  for (int c = 0; c <= 4; c++) begin
    read_state(c, view);
    if (by_pin ? !view.hold_taken : !view.hold_command) begin
      fail($sformatf("channel %0d has not taken the hold", c));
    end
    writes[c] = dac_writes[c];
  end
  wait_frames(6);
  for (int c = 0; c <= 2; c++) begin
    if (dac_writes[c] != writes[c]) begin
      fail($sformatf("channel %0d wrote DAC codes while held", c));
    end
  end
  if (dac_writes[channel[3]] == writes[channel[3]]) begin
    fail("the move to OFF stopped under the hold");
  end

  // Release: the sweep restarts from its start, the MANUAL move goes on
  log_start(0);
  hold_apply(by_pin, 1'b0, 0, 4);
  read_runs(2, data);
  if (data[31:16] != 16'd20000) begin
    fail($sformatf("move destination %0d after the hold, expected 20000", data[31:16]));
  end
  wait_frames(3);
  if (dac_writes[channel[2]] == writes[channel[2]]) begin
    fail("the move to MANUAL did not resume");
  end
  read_state(1, view);
  if (view.mode == ModeHold) begin
    fail("channel 1 still in HOLD after the release");
  end
  seen_start = 1'b0;
  for (int i = 0; i < 2000 && !seen_start; i++) begin
    wait_frames(4);
    foreach (code_log[channel[0]][k]) begin
      if (code_log[channel[0]][k] == 5000) begin
        seen_start = 1'b1;
      end
    end
  end
  if (!seen_start) begin
    fail("the held sweep did not restart from its start");
  end
  code_log_on[channel[0]] = 1'b0;

  // Every channel parked fast at 0 for the next scenario
  for (int c = 0; c <= 4; c++) begin
    write_reg(window_addr(c, WinCfg), DataW'(FastProfile << 4));
    send_command(c, CmdDisable);
  end
  for (int c = 0; c <= 4; c++) begin
    wait_mode(c, ModeOff, 40 * frame_cycles(), "parking");
    write_reg(window_addr(c, WinCfg), 32'h0);
  end
endtask

task automatic hold_scenario_lock(bit by_pin);
  int          losses [NumChannels];
  int          reacqs [NumChannels];
  state_view_t view;
  logic [3:0]  events;
  longint      start;

  // 0 LOCKED, 1 LOCKING, 2 MANUAL, 3 moving to its sweep, 4 in FAULT
  plan_only(0, 2, 20000.0, 12000.0);
  plan[channel[4]] = 400.0;
  place_rings();
  set_channel(4, 0, 300, 500, 0, 0, 1000, 1050);
  send_command(4, CmdEnable);
  wait_mode(4, ModeFault, 200 * frame_cycles(), "FAULT of channel 4");
  copy_profile(FastProfile, 0);
  set_profile_reg(FastProfile, RegMotion, {16'(FastStep), 16'd64});
  set_channel(2, FastProfile, 0, 256, 0, 44000);
  send_command(2, CmdManual);
  set_channel(1, FastProfile, 31872, 32128, 0, 31872);
  send_command(1, CmdManual);
  wait_mode(2, ModeManual, 20 * frame_cycles(), "MANUAL of channel 2");
  wait_mode(1, ModeManual, 20 * frame_cycles(), "placing channel 1");
  write_reg(window_addr(1, WinCfg), 32'h0);
  acquire(0, 0);
  set_channel(3, 0, 60000, 60256);
  send_command(1, CmdEnable);
  wait_state(1, ModeSweep, -1, 20 * frame_cycles(), "sweep of channel 1");
  send_command(3, CmdEnable);
  start = cycle;
  forever begin
    read_state(1, view);
    if (view.mode == ModeLocking) begin
      break;
    end
    if (cycle - start > 200 * frame_cycles()) begin
      fail($sformatf("channel 1 in %s, never LOCKING", mode_name(view.mode)));
      break;
    end
    poll_gap();
  end
  wait_state(3, ModeMove, ModeSweep, 4 * frame_cycles(), "channel 3 moving to its sweep");
  for (int c = 0; c <= 1; c++) begin
    read_counts(c, losses[c], reacqs[c]);
    clear_events(c);
  end

  hold_apply(by_pin, 1'b1, 0, 4);
  expect_held(0, ModeLocking, -1, "LOCKED held");
  expect_held(1, ModeLocking, -1, "LOCKING held");
  expect_held(3, ModeQueued, -1, "move to the sweep held");
  expect_mode(2, ModeManual, "MANUAL under hold");
  expect_mode(4, ModeFault, "FAULT under hold");
  if (locked_o[channel[0]] !== 1'b0) begin
    fail("locked_o high in HOLD");
  end

  // The laser off under a hold costs no lock
  laser_on[channel[0]] = 1'b0;
  wait_frames(100);
  laser_on[channel[0]] = 1'b1;
  wait_frames(10);
  hold_apply(by_pin, 1'b0, 0, 4);
  for (int c = 0; c <= 1; c++) begin
    wait_locked(c, 40 * update_cycles(), "lock after the hold");
    expect_counts(c, losses[c], reacqs[c], "lock after the hold");
    read_events(c, events);
    if (events[EvReacquire] || events[EvFault]) begin
      fail($sformatf("channel %0d events %04b after the hold", c, events));
    end
  end
  read_state(3, view);
  if (view.mode == ModeHold) begin
    fail("channel 3 still in HOLD after the release");
  end
endtask

task automatic test_hold(bit by_pin);
  state_view_t view;
  if (NumChannels < 5) begin
    fail("the hold test needs five channels");
    return;
  end
  start_run();
  hold_scenario_moves(by_pin);
  hold_scenario_lock(by_pin);

  // Both holds on one channel: it stays held until both are gone
  if (by_pin) begin
    send_command(0, CmdHold);
    drive_hold(1'b1);
    wait_frames(2);
    send_command(0, CmdRelease);
    wait_frames(2);
    expect_mode(0, ModeHold, "RELEASE with hold_i high");
    drive_hold(1'b0);
    wait_frames(2);
    read_state(0, view);
    if (view.mode == ModeHold) begin
      fail("channel 0 in HOLD with neither hold");
    end
  end else begin
    drive_hold(1'b1);
    wait_frames(2);
    send_command(0, CmdHold);
    drive_hold(1'b0);
    wait_frames(2);
    expect_mode(0, ModeHold, "hold_i low with the HOLD command set");
    send_command(0, CmdRelease);
    read_state(0, view);
    if (view.mode == ModeHold) begin
      fail("channel 0 in HOLD with neither hold");
    end
  end
  wait_locked(0, 40 * update_cycles(), "lock after both holds");
endtask

// =============================================================================
// adc_errors: unmatched, late, duplicate, flagged and lost answers
// =============================================================================

task automatic force_next(int c, adc_fate_e fate, int delay = 0);
  longint earlier;
  earlier             = adc_xfer_cycle[c];
  adc_force_fate[c]  = fate;
  adc_force_delay[c] = delay;
  adc_force_count[c] = 1;
  while (adc_xfer_cycle[c] == earlier) begin
    @(posedge clk_i);
  end
  wait_cycles(timeout_in_use() + 60);
endtask

task automatic test_adc_errors();
  int          c;
  logic [DataW-1:0] data;
  int unsigned skips;

  c = NumChannels / 2;
  plan_only(c - 1, c + 1, 20000.0, 12000.0);
  start_run();
  acquire(c - 1, c + 1);
  check_adc_counters("after acquisition");
  lock_drops[c] = 0;

  // Unmatched answers
  note("Unmatched answers");
  for (int i = 0; i < 8; i++) begin
    adc_stray_now(1);
    wait_cycles($urandom_range(1, 30));
  end
  wait_cycles(8);
  check_adc_counters("stray answers");

  // Late, duplicate, flagged and lost answers, one at a time
  note("Late, duplicate, flagged and lost answers, one at a time");
  force_next(c, AdcLate);
  check_adc_counters("late answer");
  check_misses(c, "late answer");
  force_next(c, AdcTwice);
  check_adc_counters("duplicate answer");
  force_next(c, AdcFlagged);
  check_adc_counters("flagged answer");
  check_misses(c, "flagged answer");
  force_next(c, AdcLost);
  check_adc_counters("lost answer");
  check_misses(c, "lost answer");

  // A run of missing samples below MISS_LIMIT, then a good one clears it
  note("A run of missing samples below MISS_LIMIT, then a good one clears it");
  adc_force_fate[c]  = AdcLost;
  adc_force_count[c] = 5;
  wait_frames(14);
  begin
    int total;
    int run;
    read_misses(c, total, run);
    if (run != 0 || total != int'(exp_missing[c])) begin
      fail($sformatf("missing run %0d total %0d after a good sample, expected 0 and %0d", run,
                     total, exp_missing[c]));
    end
  end
  expect_mode(c, ModeLocked, "after missing samples below the limit");

  // Answers out of order over a wide latency range
  note("Answers out of order over a wide latency range");
  adc_latency_min = 1;
  adc_latency_max = timeout_in_use() - 2;
  adc_stray_pml   = 20;
  wait_frames(60);
  adc_stray_pml   = 0;
  adc_latency_min = 6;
  adc_latency_max = 6;
  wait_frames(2);
  check_adc_counters("answers out of order");

  // Request port backpressure skips slots
  note("Request port backpressure skips slots");
  write_reg(AddrStatus, 32'h7);
  read_counter(AddrSkipPort, skips);
  adc_ready_pct = 20;
  wait_frames(30);
  adc_ready_pct = 100;

  // A request that waits through whole slots makes the skips certain
  adc_ready_low_until = cycle + 3 * frame_cycles();
  wait_frames(5);
  read_counter(AddrSkipPort, skips);
  if (skips == 0) begin
    fail("no SKIP_PORT count under request backpressure");
  end
  read_reg(AddrStatus, data);
  if (!data[2]) begin
    fail("STATUS.PORT_SKIPPED low after skipped slots");
  end
  write_reg(AddrStatus, 32'h4);
  read_reg(AddrStatus, data);
  if (data[2]) begin
    fail("STATUS.PORT_SKIPPED not cleared by a write of one");
  end

  // Every fault at random, then the totals
  note("Every fault at random, then the totals");
  adc_flagged_pml = 15;
  adc_lost_pml    = 15;
  adc_late_pml    = 15;
  adc_twice_pml   = 15;
  adc_stray_pml   = 5;
  adc_latency_max = 30;
  wait_frames(200);
  adc_flagged_pml = 0;
  adc_lost_pml    = 0;
  adc_late_pml    = 0;
  adc_twice_pml   = 0;
  adc_stray_pml   = 0;
  adc_latency_max = 6;
  wait_frames(4);
  check_adc_counters("random faults");
  for (int k = c - 1; k <= c + 1; k++) begin
    check_misses(k, "random faults");
  end

  // A counter clear
  note("A counter clear");
  write_reg(AddrRspDropped, 32'h0);
  write_reg(AddrAdcTimeouts, 32'hFFFF_FFFF);
  exp_dropped  = 0;
  exp_timeouts = 0;
  check_adc_counters("after the clear");
  if (locked_o[c] !== 1'b1) begin
    fail("the channel left LOCKED with misses below the limit");
  end
endtask

// =============================================================================
// dac_stall: stalls of any length pause the loops without a fault
// =============================================================================

task automatic dac_stall_round(longint length, int first, int last, string what);
  int unsigned writes [NumChannels];
  int unsigned misses [NumChannels];
  logic [DataW-1:0] data;
  longint      stop;
  for (int c = first; c <= last; c++) begin
    misses[c] = exp_missing[c];
  end
  stop            = cycle + length;
  dac_stall_until = stop;
  if (length > 8 * frame_cycles()) begin
    wait_frames(7);
    read_reg(AddrStatus, data);
    if (!data[9]) begin
      fail($sformatf("%s: STATUS.DAC_WAITING low during the stall", what));
    end
  end
  while (cycle < stop) begin
    @(posedge clk_i);
  end
  for (int c = first; c <= last; c++) begin
    writes[c] = dac_writes[c];
  end
  wait_frames(12);
  for (int c = first; c <= last; c++) begin
    state_view_t view;
    read_state(c, view);
    if (!(view.mode inside {ModeLocked, ModeLocking})) begin
      fail($sformatf("%s: channel %0d in %s after the stall", what, c, mode_name(view.mode)));
    end
    if (exp_missing[c] != misses[c]) begin
      fail($sformatf("%s: channel %0d missed samples while the DAC stalled", what, c));
    end
    check_misses(c, what);
    if (dac_writes[c] == writes[c]) begin
      fail($sformatf("%s: channel %0d wrote no code after the stall", what, c));
    end
  end
endtask

task automatic test_dac_stall();
  logic [DataW-1:0] data;
  int unsigned      skips;
  longint           lengths [7];

  plan_spread();
  start_run();
  acquire(0, NumChannels - 1);
  wait_frames(20);
  for (int c = 0; c < NumChannels; c++) begin
    lock_drops[c] = 0;
  end
  lengths = '{1, 7, 40, frame_cycles(), 3 * frame_cycles(), 11 * frame_cycles(),
              60 * frame_cycles()};
  foreach (lengths[i]) begin
    dac_stall_round(lengths[i], 0, NumChannels - 1,
                    $sformatf("stall of %0d cycles", lengths[i]));
  end
  read_counter(AddrSkipDac, skips);
  if (skips == 0) begin
    fail("no SKIP_DAC count after the stalls");
  end
  read_reg(AddrStatus, data);
  if (!data[0]) begin
    fail("STATUS.DAC_SKIPPED low after the stalls");
  end
  write_reg(AddrStatus, 32'h1);
  wait_frames(10);
  read_reg(AddrStatus, data);
  if (data[0]) begin
    fail("STATUS.DAC_SKIPPED set again with a ready DAC");
  end

  // Random backpressure
  dac_ready_pct = 25;
  wait_frames(200);
  dac_ready_pct = 100;
  wait_frames(10);
  expect_counter(AddrAdcTimeouts, 0, "DAC backpressure");
  if (drops_of(0, NumChannels - 1) != 0) begin
    fail("a channel lost its lock under DAC stalls");
  end
  for (int c = 0; c < NumChannels; c++) begin
    if (locked_o[c] !== 1'b1) begin
      fail($sformatf("channel %0d not LOCKED after the stalls", c));
    end
  end
endtask

// =============================================================================
// mid_update: profile and configuration writes while the loops run
// =============================================================================

// Plus-to-minus drops of a code log, each 2A of its update
function automatic void dither_drops(int c, output int drops [$]);
  drops.delete();
  for (int i = 1; i < code_log[c].size(); i++) begin
    if (code_log[c][i] < code_log[c][i - 1]) begin
      drops.push_back(code_log[c][i - 1] - code_log[c][i]);
    end
  end
endfunction

task automatic check_amplitude_switch(int c, int old_amp, int new_amp, int periods, string what);
  int drops [$];
  int old_count;
  bit switched;
  dither_drops(c, drops);
  old_count = 0;
  switched  = 1'b0;
  foreach (drops[i]) begin
    if (!switched && drops[i] == 2 * old_amp) begin
      old_count++;
    end else if (drops[i] == 2 * new_amp) begin
      switched = 1'b1;
    end else begin
      fail($sformatf("%s: channel %0d dither drop %0d, expected %0d or %0d", what, c, drops[i],
                     2 * old_amp, 2 * new_amp));
      return;
    end
  end
  if (old_amp != new_amp && (!switched || old_count > periods)) begin
    fail($sformatf("%s: channel %0d kept amplitude %0d for %0d periods after the write", what, c,
                   old_amp, old_count));
  end
endtask

task automatic test_mid_update();
  logic [DataW-1:0] data;

  if (NumChannels < 5) begin
    fail("the mid-update test needs five channels");
    return;
  end
  plan_only(1, 3, 20000.0, 12000.0);
  start_run();
  copy_profile(1, 0);
  chan_profile[channel[3]] = 1;
  acquire(1, 3);
  wait_frames(20);

  // Dither amplitude of profile 0, in the middle of an update
  wait_cycles($urandom_range(0, update_cycles()));
  for (int c = 1; c <= 3; c++) begin
    log_start(c);
  end
  set_profile_reg(0, RegDither, 32'h4221_0030);
  wait_cycles(3 * update_cycles());
  check_amplitude_switch(1, 32, 48, 4, "amplitude write");
  check_amplitude_switch(2, 32, 48, 4, "amplitude write");
  check_amplitude_switch(3, 32, 32, 4, "other profile");
  for (int c = 1; c <= 3; c++) begin
    code_log_on[c] = 1'b0;
  end

  // Blanking, K and N, gains, setpoint and window, each mid-update
  wait_cycles($urandom_range(0, update_cycles()));
  set_profile_reg(0, RegDither, 32'h4112_0030);
  wait_cycles($urandom_range(0, update_cycles()));
  set_profile_reg(0, RegGainI, 32'h0000_6000);
  set_profile_reg(0, RegGainP, 32'h0001_0800);
  wait_cycles($urandom_range(0, update_cycles()));
  write_reg(window_addr(2, WinSetpoint), 32'h0000_0014);
  wait_cycles($urandom_range(0, update_cycles()));
  write_reg(window_addr(2, WinWindow), {16'(clamp_code(plan[channel[2]] + 2000.0)), 16'(clamp_code(plan[channel[2]] - 2000.0))});
  wait_cycles($urandom_range(0, update_cycles()));
  write_reg(window_addr(2, WinSetpoint), 32'h0000_0000);
  copy_profile(0, 1);
  for (int c = 1; c <= 3; c++) begin
    wait_locked(c, 40 * update_cycles(), "lock after the profile writes");
  end

  // MOVE_STEP and the manual target during a move
  set_channel(4, 0, 0, 256, 0, 4000);
  log_start(4);
  send_command(4, CmdManual);
  wait_frames(30);
  set_profile_reg(0, RegMotion, {16'd16, 16'd64});
  write_reg(window_addr(4, WinPark), {16'd9000, 16'd0});
  wait_mode(4, ModeManual, 600 * frame_cycles(), "move with a new MOVE_STEP");
  wait_cycles(8);
  if (dac_code[channel[4]] != 4000) begin
    fail($sformatf("move ended at %0d, destination 4000", dac_code[channel[4]]));
  end
  begin
    int  step;
    bit  wider;
    wider = 1'b0;
    for (int i = 1; i < code_log[channel[4]].size() - 1; i++) begin
      step = code_log[channel[4]][i] - code_log[channel[4]][i - 1];
      if (step == 16) begin
        wider = 1'b1;
      end else if (step != 8 || wider) begin
        fail($sformatf("move step %0d after the MOVE_STEP write", step));
        break;
      end
    end
    if (!wider) begin
      fail("the new MOVE_STEP never applied");
    end
  end
  code_log_on[channel[4]] = 1'b0;
  set_profile_reg(0, RegMotion, {16'd8, 16'd64});

  // Sweep range written during the sweep
  write_reg(window_addr(2, WinPark), {16'h0, 16'(clamp_code(plan[channel[2]] - 500.0))});
  send_command(2, CmdDisable);
  wait_mode(2, ModeOff, 400 * frame_cycles(), "DISABLE");
  write_reg(window_addr(2, WinSweep), {16'(clamp_code(plan[channel[2]] + 1024.0)), 16'(clamp_code(plan[channel[2]] - 1024.0))});
  send_command(2, CmdEnable);
  wait_state(2, ModeSweep, -1, 400 * frame_cycles(), "sweep");
  wait_frames(20);
  write_reg(window_addr(2, WinSweep), {16'(clamp_code(plan[channel[2]] + 256.0)), 16'(clamp_code(plan[channel[2]] - 256.0))});
  wait_locked(2, 60 * update_cycles(), "lock after the sweep write");
  for (int c = 1; c <= 3; c++) begin
    read_reg(window_addr(c, WinErrPower), data);
  end
endtask

// =============================================================================
// meet: window operations and commands meeting sample events
// =============================================================================

// First slot start of channel c after cycle from
function automatic longint next_slot(int c, longint from);
  longint frame;
  longint offset;
  longint start;
  frame  = frame_cycles();
  offset = (from - slot_zero_cycle) / frame;
  start  = slot_zero_cycle + offset * frame + c * mirror_slot_cycles;
  while (start <= from) begin
    start += frame;
  end
  return start;
endfunction

task automatic test_meet();
  int               c;
  int unsigned      discarded;
  int unsigned      commands;
  logic [DataW-1:0] rdata;
  bit               error;
  longint           slot;
  longint           access;
  int               latency;

  c = NumChannels / 2;
  plan_only(c - 1, c + 1, 20000.0, 12000.0);
  start_run();
  acquire(c - 1, c + 1);
  latency  = 6;
  commands = 0;

  // Each kind of window operation at every offset around the event
  for (int kind = 0; kind < 4; kind++) begin
    for (int offset = -12; offset <= 12; offset++) begin
      slot   = next_slot(c, cycle + 12);
      access = slot + 2 + latency + offset;
      case (kind)
        0: apb_transfer(1'b0, window_addr(c, WinStatus), '0, 4'h0, rdata, error, access);
        1: apb_transfer(1'b1, window_addr(c, WinSetpoint), 32'h0, 4'hF, rdata, error, access);
        2: begin
          apb_transfer(1'b1, window_addr(c, WinCommand), DataW'(CmdHold), 4'hF, rdata, error,
                       access);
          commands++;
          wait_frames(2);
          send_command(c, CmdRelease);
          commands++;
        end
        default: apb_transfer(1'b0, window_addr(c, WinPhase), '0, 4'h0, rdata, error, access);
      endcase
      wait_cycles($urandom_range(0, 40));
    end
  end
  wait_locked(c, 40 * update_cycles(), "lock after the meetings");
  read_counter(AddrDiscarded, discarded);
  if (discarded > commands) begin
    fail($sformatf("DISCARDED %0d after %0d commands", discarded, commands));
  end
  exp_discarded = discarded;

  // A command while an answer is held back discards the request, whatever its end
  for (int kind = 0; kind < 3; kind++) begin
    adc_fate_e fate;
    longint    earlier;
    fate = (kind == 0) ? AdcDelay : (kind == 1) ? AdcFlagged : AdcLost;
    earlier             = adc_xfer_cycle[c];
    adc_force_fate[c]  = fate;
    adc_force_delay[c] = timeout_in_use() - 12;
    adc_force_count[c] = 1;
    while (adc_xfer_cycle[c] == earlier) begin
      @(posedge clk_i);
    end
    send_command(c, CmdHold);
    if (!out_busy[c]) begin
      fail("the held-back request ended before the command");
    end
    out_discarded[c] = 1'b1;
    wait_cycles(timeout_in_use() + 20);
    check_adc_counters($sformatf("command on an outstanding request, fate %0d", kind));
    check_misses(c, "command on an outstanding request");
    send_command(c, CmdRelease);
    wait_locked(c, 40 * update_cycles(), "lock after the discard");
  end
endtask
