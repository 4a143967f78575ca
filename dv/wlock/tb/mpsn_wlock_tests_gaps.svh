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
  expect_events(c, 4'b1000, "empty window");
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
