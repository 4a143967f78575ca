// =============================================================================
// mpsn_wlock_tests_gaps.svh : Code table, event race and polling cases
// =============================================================================

// =============================================================================
// Shared steps
// =============================================================================

// Cycle in which the last flagged response of each channel was sampled
longint flag_seen_cycle [NumChannels];

always @(posedge clk_i) begin
  if (!sampled_in_reset() && adc_rsp_valid_i === 1'b1 && adc_rsp_error_i === 1'b1 &&
      int'(adc_rsp_tag_i[TagW-1:CountTagW]) < NumChannels) begin
    flag_seen_cycle[int'(adc_rsp_tag_i[TagW-1:CountTagW])] = cycle;
  end
end

task automatic wait_request(int c, longint limit, string what, output longint xfer);
  int unsigned count;
  longint      start;
  count = adc_requests[c];
  start  = cycle;
  while (adc_requests[c] == count) begin
    if (cycle - start > limit) begin
      fail($sformatf("%s: no ADC request of channel %0d in %0d cycles", what, c, limit));
      break;
    end
    @(posedge clk_i);
  end
  xfer = adc_xfer_cycle[c];
endtask

// =============================================================================
// cover_gaps: pending code replaced, code behind the offer, W1C race, empty
// window in LOCKED
// =============================================================================

localparam int RaceChannel = 4;
localparam int RaceProfile = 1;
localparam int RaceDelay   = 6;
localparam int RaceTries   = 40;

// A flagged response sampled in cycle t enters the engine in t+2 when nothing
// else queues, and its FAULT event is set by the write-back in t+10
localparam int RaceWriteBack = 10;

task automatic event_race();
  logic [DataW-1:0] data;
  bit               error;
  longint           xfer;
  longint           clear_at;
  int               offsets [7] = '{0, 1, -1, 2, -2, 3, -3};
  int               kept;
  int               cleared;
  int               tries;

  // Every response of the channel flagged, first miss is a FAULT
  copy_profile(RaceProfile, 0);
  set_profile_reg(RaceProfile, RegLimits, 32'h0000_0003);
  set_channel(RaceChannel, RaceProfile, 0, 'hFFFF);
  adc_force_fate[RaceChannel]  = AdcFlagged;
  adc_force_delay[RaceChannel] = RaceDelay;
  adc_force_count[RaceChannel] = -1;
  send_command(RaceChannel, CmdEnable);

  // Clearing writes placed around the predicted write-back. A write in that
  // cycle must keep the bit and one in the cycle after must clear it, which
  // also proves the prediction exact.
  kept    = 0;
  cleared = 0;
  tries   = 0;
  while ((kept == 0 || cleared == 0) && tries < RaceTries) begin
    longint write_back;
    if (tries > 0) begin
      send_command(RaceChannel, CmdRestart);
    end
    clear_events(RaceChannel);
    expect_events(RaceChannel, 4'b0000, "event race set-up");
    wait_request(RaceChannel, 8 * frame_cycles(), "event race", xfer);
    clear_at = xfer + RaceDelay + RaceWriteBack + offsets[tries % 7];
    @(posedge clk_i);
    apb_transfer(1'b1, event_addr(RaceChannel), 32'hF, 4'hF, data, error, clear_at);
    read_reg(event_addr(RaceChannel), data);
    write_back = flag_seen_cycle[RaceChannel] + RaceWriteBack;
    if (flag_seen_cycle[RaceChannel] != xfer + RaceDelay) begin
      fail($sformatf("event race: flagged response in cycle %0d, expected %0d",
                     flag_seen_cycle[RaceChannel], xfer + RaceDelay));
    end else if (clear_at == write_back) begin
      if (!data[3]) begin
        fail($sformatf("event race: FAULT bit cleared by the write in its own set cycle %0d",
                       clear_at));
      end else begin
        kept++;
        note($sformatf("event race: clearing write and FAULT set in cycle %0d, bit kept",
                       clear_at));
      end
    end else if (clear_at == write_back + 1) begin
      if (data[3]) begin
        fail($sformatf("event race: FAULT bit set in cycle %0d survived the write in %0d",
                       write_back, clear_at));
      end else begin
        cleared++;
      end
    end
    wait_mode(RaceChannel, ModeFault, 4 * frame_cycles(), "event race");
    tries++;
  end
  if (kept == 0 || cleared == 0) begin
    fail($sformatf("event race: set cycle not met (%0d kept, %0d cleared) in %0d tries", kept,
                   cleared, tries));
  end

  // Channel left in FAULT
  adc_force_count[RaceChannel] = 0;
  summary($sformatf("cover_gaps: event race met %0d time(s) in %0d tries", kept, tries));
endtask

// Newer codes written under a DAC stall, one behind the offered code and
// three replacing each other in the table
task automatic code_table_stall(int first, int last);
  logic [DataW-1:0] data;
  int               offered_chan;
  int               offered_code;
  int               waiting_chan;
  int               amplitude;
  int               offered_bias;
  int               waiting_bias;
  state_view_t      view;

  dac_stall = 1'b1;
  do begin
    @(posedge clk_i);
  end while (dac_valid_o !== 1'b1);
  wait_cycles(4);
  offered_chan = int'(dac_chan_o);
  offered_code = int'(dac_code_o);
  if (offered_chan < first || offered_chan > last) begin
    fail($sformatf("code table: channel %0d offered, only %0d to %0d run", offered_chan, first,
                   last));
    dac_stall = 1'b0;
    return;
  end
  waiting_chan = (offered_chan == last) ? first : offered_chan + 1;
  amplitude    = dither_amplitude(waiting_chan);

  // Newer code of the offered channel
  send_command(offered_chan, CmdHold);
  read_bias(offered_chan, offered_bias);
  if (offered_bias == offered_code) begin
    fail("code table: HOLD code equals the offered code, no newer code was written");
  end

  // Pending code replaced twice
  send_command(waiting_chan, CmdHold);
  read_bias(waiting_chan, waiting_bias);
  send_command(waiting_chan, CmdRelease);
  send_command(waiting_chan, CmdHold);
  read_state(waiting_chan, view);
  if (view.mode != ModeHold) begin
    fail($sformatf("code table: channel %0d in %s after HOLD", waiting_chan, mode_name(view.mode)));
  end
  if (dac_valid_o !== 1'b1 || int'(dac_chan_o) != offered_chan ||
      int'(dac_code_o) != offered_code) begin
    fail("code table: the offer changed during the stall");
  end
  read_reg(AddrStatus, data);
  if (!data[9]) begin
    fail("code table: STATUS.DAC_WAITING low during the stall");
  end

  // Stall ends
  log_start(offered_chan);
  log_start(waiting_chan);
  dac_stall = 1'b0;
  wait_frames(3);
  code_log_on[offered_chan] = 1'b0;
  code_log_on[waiting_chan] = 1'b0;

  if (code_log[offered_chan].size() != 2 || code_log[offered_chan][0] != offered_code ||
      code_log[offered_chan][1] != offered_bias) begin
    fail($sformatf("code table: channel %0d wrote %p after the stall, expected '{%0d, %0d}",
                   offered_chan, code_log[offered_chan], offered_code, offered_bias));
  end
  if (code_log[waiting_chan].size() != 1 || code_log[waiting_chan][0] != waiting_bias) begin
    fail($sformatf("code table: channel %0d wrote %p after the stall, expected only %0d (not %0d)",
                   waiting_chan, code_log[waiting_chan], waiting_bias, waiting_bias + amplitude));
  end
  summary($sformatf("cover_gaps: channel %0d code behind its offer, channel %0d pending code replaced",
                    offered_chan, waiting_chan));

  send_command(offered_chan, CmdRelease);
  send_command(waiting_chan, CmdRelease);
endtask

task automatic empty_window(int c);
  int          bias;
  int          bias_after;
  int          amplitude;
  longint      start;
  state_view_t view;

  clear_events(c);
  read_bias(c, bias);
  amplitude = dither_amplitude(c);

  // MIN + A above MAX - A by 12 codes
  start = cycle;
  write_reg(window_addr(c, WinWindow), {16'(bias + 2 * amplitude - 12), 16'(bias)});
  read_state(c, view);
  if (!(view.mode inside {ModeLocked, ModeLocking})) begin
    fail($sformatf("empty window: channel %0d in %s before its update end", c,
                   mode_name(view.mode)));
  end

  wait_mode(c, ModeFault, 44 * frame_cycles(), "empty window");
  expect_fault(c, FaultRail, CauseNone, "empty window");
  expect_events(c, 4'b1010, "empty window");
  read_bias(c, bias_after);
  if (bias_after != bias) begin
    fail($sformatf("empty window: bias %0d stored at the faulting update end, was %0d",
                   bias_after, bias));
  end
  wait_cycles(8);
  if (dac_code[c] != bias) begin
    fail($sformatf("empty window: channel %0d DAC code %0d in FAULT, expected bias %0d", c,
                   dac_code[c], bias));
  end
  summary($sformatf("cover_gaps: channel %0d FAULT RAIL %0d cycles after the window write", c,
                    cycle - start));
endtask

task automatic test_cover_gaps();
  if (NumChannels < 5) begin
    fail("the cover_gaps test needs five channels");
    return;
  end
  plan_only(1, 3, 14000.0, 12000.0);
  start_run();

  event_race();

  acquire(1, 3);
  wait_frames(10);
  code_table_stall(1, 3);
  for (int c = 1; c <= 3; c++) begin
    wait_locked(c, 8 * update_cycles(), "relock after the stall");
  end

  empty_window(3);
endtask

// =============================================================================
// poll_starve: a LOCKED channel keeps its slots under back-to-back polls
// =============================================================================

localparam int PollChannel = 2;
localparam int PollFrames  = 60;

task automatic test_poll_starve();
  logic [DataW-1:0] data;
  int unsigned      requests;
  int unsigned      skips;
  int unsigned      served;
  int unsigned      reads;
  longint           start;
  longint           frames;

  if (NumChannels < 5) begin
    fail("the poll_starve test needs five channels");
    return;
  end
  plan_only(PollChannel, PollChannel, 30000.0, 0.0);
  start_run(16);
  acquire(PollChannel, PollChannel);
  wait_frames(4);
  write_reg(AddrSkipBusy, 32'h0);

  // STATE read back to back
  requests = adc_requests[PollChannel];
  start    = cycle;
  reads    = 0;
  while (cycle - start < PollFrames * frame_cycles()) begin
    read_reg(window_addr(PollChannel, WinStatus), data);
    reads++;
    if (int'(data[3:0]) != ModeLocked) begin
      fail($sformatf("poll: channel %0d in %s during the polls", PollChannel,
                     mode_name(int'(data[3:0]))));
      break;
    end
  end
  frames = (cycle - start) / frame_cycles();
  served = adc_requests[PollChannel] - requests;

  read_counter(AddrSkipBusy, skips);
  if (served + 1 < frames) begin
    fail($sformatf("poll: channel %0d sampled %0d times in %0d polled frames", PollChannel,
                   served, frames));
  end
  if (skips > 1) begin
    fail($sformatf("poll: SKIP_BUSY %0d after %0d polled frames", skips, frames));
  end
  if (locked_o[PollChannel] !== 1'b1) begin
    fail($sformatf("poll: channel %0d lost its lock", PollChannel));
  end
  summary($sformatf("poll_starve: %0d reads over %0d frames, %0d requests, SKIP_BUSY %0d", reads,
                    frames, served, skips));
endtask

// =============================================================================
// window_next_update: a larger A empties the window of a LOCKED channel at its
// next update start
// =============================================================================

localparam int NextChannel   = 2;
localparam int NextProfile   = 1;
localparam int NextHalfWidth = 160;
localparam int NextAmplitude = 200;

// Good samples left in the update of a channel on profile NextProfile
task automatic samples_left(int c, output int left);
  int count;
  int period;
  bit minus;
  int blank;
  int kept;
  int periods;
  blank   = int'(mirror_profile[NextProfile][RegDither][19:16]);
  kept    = 1 << int'(mirror_profile[NextProfile][RegDither][22:20]);
  periods = 1 << int'(mirror_profile[NextProfile][RegDither][26:24]);
  read_phase(c, count, period, minus);
  left = 2 * periods * (blank + kept) - (2 * period + int'(minus)) * (blank + kept) - count;
endtask

task automatic test_window_next_update();
  int               c;
  int               bias;
  int               bias_after;
  int               low;
  int               high;
  int               left;
  int               losses;
  int               reacqs;
  longint           written;
  longint           fell;
  longint           rises;
  logic [DataW-1:0] dither;
  logic [DataW-1:0] data;
  state_view_t      view;

  if (NumChannels < 5) begin
    fail("the window_next_update test needs five channels");
    return;
  end
  c = NextChannel;
  plan_only(c, c, 20000.0, 0.0);
  start_run();
  copy_profile(NextProfile, 0);
  chan_profile[c] = NextProfile;
  dither          = mirror_profile[NextProfile][RegDither];
  acquire(c, c);
  wait_frames(10);

  // Window of 2 x NextHalfWidth codes around the bias, kept for an update
  read_bias(c, bias);
  low  = bias - NextHalfWidth;
  high = bias + NextHalfWidth;
  write_reg(window_addr(c, WinWindow), {16'(high), 16'(low)});
  wait_cycles(2 * update_cycles());
  if (locked_o[c] !== 1'b1) begin
    fail("window next update: the narrowed window ended the lock");
  end
  write_reg(AddrIrqEnableLo, DataW'(1) << c);
  clear_events(c);
  read_counts(c, losses, reacqs);

  // Larger A written at a random point, at least four samples before the
  // update end
  wait_cycles($urandom_range(0, update_cycles()));
  forever begin
    samples_left(c, left);
    if (left >= 4) begin
      break;
    end
    wait_frames(left + 1);
  end
  written = cycle;
  set_profile_reg(NextProfile, RegDither, {dither[31:16], 16'(NextAmplitude)});
  read_state(c, view);
  if (view.mode != ModeLocked || locked_o[c] !== 1'b1) begin
    fail($sformatf("window next update: channel %0d in %s right after the DITHER write", c,
                   mode_name(view.mode)));
  end

  // FAULT RAIL at the first update end, after the servo ran on the old A
  wait_locked_low(c, longint'(left + 2) * frame_cycles(), "window next update");
  fell = cycle;
  if (fell < written + longint'(left - 2) * frame_cycles()) begin
    fail($sformatf("window next update: lock ended %0d cycles after the write, %0d samples were left",
                   fell - written, left));
  end
  wait_cycles(4);
  if (irq_o !== 1'b1) begin
    fail("window next update: irq_o low after the FAULT event");
  end
  expect_fault(c, FaultRail, CauseNone, "window next update");
  expect_events(c, 4'b1010, "window next update");
  expect_counts(c, losses + 1, reacqs, "window next update");
  losses++;
  read_bias(c, bias_after);
  if (bias_after < low + int'(dither[15:0]) || bias_after > high - int'(dither[15:0])) begin
    fail($sformatf("window next update: bias %0d outside [%0d, %0d] of the old A", bias_after,
                   low + int'(dither[15:0]), high - int'(dither[15:0])));
  end
  read_reg(window_addr(c, WinIntegHi), data);
  read_reg(window_addr(c, WinErrPower), data);
  wait_cycles(16);
  if (dac_code[c] != bias_after) begin
    fail($sformatf("window next update: DAC code %0d in FAULT, expected bias %0d", dac_code[c],
                   bias_after));
  end
  summary($sformatf("window_next_update: FAULT RAIL %0d cycles after the A write, %0d samples left",
                    fell - written, left));

  // RESTART with the large A: the sweep succeeds, arrival faults again
  clear_events(c);
  rises = locked_rise_cycle[c];
  send_command(c, CmdRestart);
  read_state(c, view);
  if (view.mode == ModeFault || view.reason != FaultNone || view.cause != CauseNone ||
      view.reacq_run != 0) begin
    fail($sformatf("window next update: RESTART left %s reason %0d cause %0d run %0d",
                   mode_name(view.mode), view.reason, view.cause, view.reacq_run));
  end
  wait_mode(c, ModeFault, 200 * frame_cycles(), "window empty at arrival");
  expect_fault(c, FaultRail, CauseNone, "window empty at arrival");
  expect_events(c, 4'b1000, "window empty at arrival");
  expect_counts(c, losses, reacqs, "window empty at arrival");
  if (locked_rise_cycle[c] != rises) begin
    fail("window next update: LOCKED with the window empty");
  end

  // Profile restored: FAULT stays until RESTART, then the channel locks
  set_profile_reg(NextProfile, RegDither, dither);
  wait_frames(6);
  expect_fault(c, FaultRail, CauseNone, "profile restored");
  clear_events(c);
  write_reg(AddrIrqEnableLo, 32'h0);
  send_command(c, CmdRestart);
  wait_locked(c, 200 * frame_cycles() + 8 * update_cycles(), "lock after the profile is restored");
  expect_events(c, 4'b0001, "lock after the profile is restored");
  expect_counts(c, losses, reacqs, "lock after the profile is restored");
  read_bias(c, bias_after);
  if (bias_after < low + int'(dither[15:0]) || bias_after > high - int'(dither[15:0])) begin
    fail($sformatf("window next update: relocked bias %0d outside [%0d, %0d]", bias_after,
                   low + int'(dither[15:0]), high - int'(dither[15:0])));
  end
  wait_cycles(update_cycles());
  if (locked_o[c] !== 1'b1) begin
    fail("window next update: lock lost after the relock");
  end
endtask

// =============================================================================
// dac_round_robin: pending codes leave the table in channel order from the
// channel after the one last taken
// =============================================================================

// DAC transfers in port order
bit     order_log_on;
int     order_chan  [$];
int     order_code  [$];
longint order_cycle [$];

always @(posedge clk_i) begin
  if (order_log_on && !sampled_in_reset() && dac_valid_o === 1'b1 && dac_ready_i === 1'b1) begin
    order_chan.push_back(int'(dac_chan_o));
    order_code.push_back(int'(dac_code_o));
    order_cycle.push_back(cycle);
  end
end

// Port order of a round with the table searched from the channel after
// start_after. The codes on the port and in the second register go first
// whatever the rule.
function automatic void order_of(int port, int second, logic [63:0] pending, int start_after,
                                 output int chans [$]);
  logic [63:0] left;
  chans.delete();
  chans.push_back(port);
  chans.push_back(second);
  left = pending;
  for (int i = 1; i <= NumChannels; i++) begin
    int q;
    q = (start_after + i) % NumChannels;
    if (left[q]) begin
      chans.push_back(q);
      left[q] = 1'b0;
    end
  end
endfunction

function automatic string chan_list(int chans [$]);
  string text;
  text = "";
  foreach (chans[i]) begin
    text = {text, (i == 0) ? "" : " ", $sformatf("%0d", chans[i])};
  end
  return text;
endfunction

task automatic wait_dac_idle(string what);
  int quiet;
  quiet = 0;
  for (int i = 0; i < 4000 && quiet < 32; i++) begin
    @(posedge clk_i);
    quiet = (dac_valid_o === 1'b1) ? 0 : quiet + 1;
  end
  if (quiet < 32) begin
    fail($sformatf("%s: the DAC port never went idle", what));
  end
endtask

// One stall with the code of channel port offered, that of channel second in
// the second register and those of others pending. A newer code of the port
// or second channel is written last. Every channel starts in HOLD.
task automatic order_round(int port, int second, logic [63:0] others, bit newer_port,
                           bit newer_second, inout int beat_port, inout int beat_zero,
                           inout int beat_at);
  int          bias [NumChannels];
  int          offered;
  int          want [$];
  int          after_port [$];
  int          at_zero [$];
  int          at_taken [$];
  logic [63:0] pending;
  logic [DataW-1:0] data;
  string       what;

  what = $sformatf("round robin, port %0d, second %0d", port, second);
  for (int q = 0; q < NumChannels; q++) begin
    read_bias(q, bias[q]);
  end

  dac_stall = 1'b1;
  wait_cycles(4);

  // Port channel leaves HOLD, its plus-phase code goes to the idle port
  send_command(port, CmdRelease);
  for (int i = 0; i < 64 && dac_valid_o !== 1'b1; i++) begin
    @(posedge clk_i);
  end
  if (dac_valid_o !== 1'b1 || int'(dac_chan_o) != port) begin
    fail($sformatf("%s: port shows valid %b channel %0d after the RELEASE", what, dac_valid_o,
                   dac_chan_o));
    dac_stall = 1'b0;
    return;
  end
  offered = int'(dac_code_o);

  // The first code written while the port waits fills the second register.
  // The others follow in the reverse of their port order.
  send_command(second, CmdRelease);
  for (int i = NumChannels - 1; i >= 1; i--) begin
    int q;
    q = (second + i) % NumChannels;
    if (others[q]) begin
      send_command(q, CmdRelease);
    end
  end
  if (newer_second) begin
    send_command(second, CmdHold);
  end
  if (newer_port) begin
    send_command(port, CmdHold);
  end
  if (dac_valid_o !== 1'b1 || int'(dac_chan_o) != port || int'(dac_code_o) != offered) begin
    fail($sformatf("%s: the offer changed during the stall", what));
  end
  read_reg(AddrStatus, data);
  if (!data[9]) begin
    fail($sformatf("%s: STATUS.DAC_WAITING low during the stall", what));
  end

  // Stall ends, every waiting code leaves in one burst
  order_chan.delete();
  order_code.delete();
  order_cycle.delete();
  order_log_on = 1'b1;
  dac_stall    = 1'b0;
  wait_cycles(48);
  order_log_on = 1'b0;

  pending         = others;
  pending[port]   = newer_port;
  pending[second] = newer_second;
  order_of(port, second, pending, second, want);
  order_of(port, second, pending, port, after_port);
  order_of(port, second, pending, NumChannels - 1, at_zero);
  order_of(port, second, pending, (second + NumChannels - 1) % NumChannels, at_taken);
  if (order_chan != want) begin
    fail($sformatf("%s: DAC order %s, expected %s", what, chan_list(order_chan), chan_list(want)));
  end else begin
    foreach (want[i]) begin
      int q;
      int code;
      q    = want[i];
      code = (i >= 2 && (q == port || q == second)) ? bias[q] : bias[q] + dither_amplitude(q);
      if (order_code[i] != code) begin
        fail($sformatf("%s: channel %0d code %0d in place %0d, expected %0d", what, q,
                       order_code[i], i, code));
      end
      if (i > 0 && order_cycle[i] != order_cycle[i-1] + 1) begin
        fail($sformatf("%s: transfer %0d in cycle %0d, %0d cycles after the one before", what, i,
                       order_cycle[i], order_cycle[i] - order_cycle[i-1]));
      end
    end
  end
  if (after_port != want) begin
    beat_port++;
  end
  if (at_zero != want) begin
    beat_zero++;
  end
  if (at_taken != want) begin
    beat_at++;
  end
  summary($sformatf("dac_round_robin: port %0d, second %0d%s%s, order %s", port, second,
                    newer_port ? ", newer port code" : "", newer_second ? ", newer second code" : "",
                    chan_list(order_chan)));

  // Every channel held again, the port idle
  for (int q = 0; q < NumChannels; q++) begin
    if (others[q] || (q == port && !newer_port) || (q == second && !newer_second)) begin
      send_command(q, CmdHold);
    end
  end
  wait_dac_idle(what);
endtask

task automatic test_dac_round_robin();
  int beat_port;
  int beat_zero;
  int beat_at;

  if (NumChannels != 5) begin
    fail("the dac_round_robin test needs five channels");
    return;
  end
  plan_spread();
  start_run();
  acquire(0, NumChannels - 1);
  wait_frames(10);
  for (int c = 0; c < NumChannels; c++) begin
    send_command(c, CmdHold);
  end
  wait_dac_idle("round robin set-up");
  for (int c = 0; c < NumChannels; c++) begin
    expect_held(c, ModeLocking, -1, "round robin set-up");
  end

  beat_port = 0;
  beat_zero = 0;
  beat_at   = 0;
  order_round(2, 4, 64'b01010, 1'b1, 1'b1, beat_port, beat_zero, beat_at);
  order_round(4, 1, 64'b01001, 1'b0, 1'b1, beat_port, beat_zero, beat_at);
  order_round(0, 3, 64'b10010, 1'b1, 1'b0, beat_port, beat_zero, beat_at);
  order_round(1, 2, 64'b00001, 1'b0, 1'b0, beat_port, beat_zero, beat_at);
  order_round(3, 0, 64'b10100, 1'b1, 1'b1, beat_port, beat_zero, beat_at);

  // Rounds whose order a search after the port channel, from channel 0 or
  // from the taken channel itself would change
  if (beat_port == 0 || beat_zero == 0 || beat_at == 0) begin
    fail($sformatf("round robin: the rounds tell the rule apart from a search after the port channel %0d time(s), from channel 0 %0d time(s), at the taken channel %0d time(s)",
                   beat_port, beat_zero, beat_at));
  end
  summary($sformatf("dac_round_robin: 5 rounds, %0d tell a search after the port channel apart, %0d a search from channel 0, %0d a search at the taken channel",
                    beat_port, beat_zero, beat_at));

  // Loops resume
  for (int c = 0; c < NumChannels; c++) begin
    send_command(c, CmdRelease);
  end
  for (int c = 0; c < NumChannels; c++) begin
    wait_locked(c, 12 * update_cycles(), "relock after the rounds");
  end
endtask
