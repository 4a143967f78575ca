// =============================================================================
// mpsn_wlock_tests_random.svh : Random traffic and reset under traffic
// =============================================================================

// =============================================================================
// Random values
// =============================================================================

function automatic int near_plan(int c, int spread);
  return clamp_code(plan[c] + real'($urandom_range(0, 2 * spread)) - real'(spread));
endfunction

function automatic logic [DataW-1:0] random_config(int c, int r);
  int pick;
  int low;
  int high;
  pick = $urandom_range(0, 99);
  case (r)
    0: return DataW'({2'($urandom), 3'b000, 1'(pick < 5)});
    1: return (pick < 70) ? 32'h0 : DataW'(16'($urandom_range(0, 80) - 40));
    2: begin
      if (pick < 60) begin
        return 32'hFFFF_0000;
      end
      if (pick < 90) begin
        low  = near_plan(c, 200) - $urandom_range(300, 3000);
        high = near_plan(c, 200) + $urandom_range(300, 3000);
        return {16'(clamp_code(real'(high))), 16'(clamp_code(real'(low)))};
      end
      return DataW'($urandom);
    end
    3: begin
      if (pick < 85) begin
        low = $urandom_range(64, 384);
        return {16'(clamp_code(plan[c] + real'(low))), 16'(clamp_code(plan[c] - real'(low)))};
      end
      low = $urandom;
      return {16'(low) + 16'($urandom_range(0, 2000)), 16'(low)};
    end
    default: return {16'(near_plan(c, 1500)), 16'(near_plan(c, 3000))};
  endcase
endfunction

function automatic logic [DataW-1:0] random_profile(int r);
  logic [DataW-1:0] value;
  int               pick;
  pick = $urandom_range(0, 99);
  if (pick < 6) begin
    value = DataW'($urandom);
    if (r == RegMotion) begin
      value[31:16] = 16'h0;
    end else if (r == RegSweep) begin
      value[15:0] = 16'h0;
    end else begin
      value[22:20] = 3'd6;
      value[26:24] = 3'($urandom_range(6, 7));
    end
    return value;
  end
  if (pick < 16) begin
    return valid_profile_value(r);
  end
  case (r)
    RegGainP:  return DataW'({5'($urandom_range(0, 1)), 16'($urandom_range(1024, 4096))});
    RegGainI:  return DataW'({5'($urandom_range(0, 1)), 16'($urandom_range(4096, 24576))});
    RegDither: return DataW'({4'($urandom_range(3, 6)), 1'b0, 3'($urandom_range(1, 3)), 1'b0,
                              3'($urandom_range(1, 3)), 4'($urandom_range(0, 3)),
                              16'($urandom_range(16, 64))});
    RegLock:   return DataW'({8'($urandom_range(1, 6)), 16'($urandom_range(20, 100))});
    RegUnlock: return DataW'({8'($urandom_range(1, 5)), 16'($urandom_range(150, 500))});
    RegLoss:   return DataW'({8'($urandom_range(4, 10)), 8'($urandom_range(2, 6)), 4'h0,
                              4'($urandom_range(2, 4))});
    RegMotion: return {16'($urandom_range(4, 64)), 16'($urandom_range(32, 128))};
    RegSweep:  return {16'($urandom_range(200, 1500)), 16'($urandom_range(16, 64))};
    default:   return DataW'({8'($urandom_range(3, 10)), 8'($urandom_range(1, 4))});
  endcase
endfunction

function automatic cmd_e random_command();
  int pick;
  pick = $urandom_range(0, 99);
  if (pick < 30) begin
    return CmdEnable;
  end
  if (pick < 45) begin
    return CmdDisable;
  end
  if (pick < 57) begin
    return CmdHold;
  end
  if (pick < 72) begin
    return CmdRelease;
  end
  if (pick < 82) begin
    return CmdManual;
  end
  return CmdRestart;
endfunction

// =============================================================================
// random: configuration, commands, hold_i and converter faults
// =============================================================================

task automatic random_environment();
  int pick;
  int c;
  pick = $urandom_range(0, 99);
  c    = $urandom_range(0, NumChannels - 1);
  if (pick < 25) begin
    adc_flagged_pml = $urandom_range(0, 3) == 0 ? $urandom_range(0, 40) : 0;
    adc_lost_pml    = $urandom_range(0, 3) == 0 ? $urandom_range(0, 40) : 0;
    adc_late_pml    = $urandom_range(0, 3) == 0 ? $urandom_range(0, 40) : 0;
    adc_twice_pml   = $urandom_range(0, 3) == 0 ? $urandom_range(0, 40) : 0;
    adc_stray_pml   = $urandom_range(0, 3) == 0 ? $urandom_range(0, 10) : 0;
  end else if (pick < 40) begin
    adc_latency_min = $urandom_range(1, 8);
    adc_latency_max = adc_latency_min + $urandom_range(0, 2 * int'(mirror_slot_cycles));
    adc_ready_pct   = $urandom_range(0, 2) == 0 ? $urandom_range(30, 100) : 100;
  end else if (pick < 55) begin
    dac_ready_pct = $urandom_range(0, 2) == 0 ? $urandom_range(20, 100) : 100;
  end else if (pick < 65) begin
    dac_stall_until = cycle + $urandom_range(1, $urandom_range(0, 4) == 0 ? 20 * frame_cycles()
                                                                         : frame_cycles());
  end else if (pick < 72) begin
    adc_ready_low_until = cycle + $urandom_range(1, 2 * frame_cycles());
  end else if (pick < 82) begin
    laser_on[c] = !laser_on[c];
  end else if (pick < 88) begin
    ring_offset[c] = ring_offset[c] + real'($urandom_range(0, 512)) - 256.0;
  end else if (pick < 92) begin
    drift_level = drift_level + real'($urandom_range(0, 256)) - 128.0;
  end else begin
    drift_ramp((real'($urandom_range(0, 200)) - 100.0) / 100.0 * fwhm_part(64.0) /
               real'(update_cycles()));
  end
endtask

task automatic random_restart_run();
  write_reg(AddrCtrl, 32'h0);
  wait_cycles(frame_cycles() + timeout_in_use() + 16);
  if ($urandom_range(0, 1) == 0) begin
    write_reg(AddrSlotCycles, DataW'($urandom_range(0, 3) == 0 ? $urandom_range(0, 24)
                                                               : MinSlotCycles));
  end
  if ($urandom_range(0, 1) == 0) begin
    write_reg(AddrAdcTimeout, DataW'($urandom_range(0, 2) == 0 ? $urandom_range(0, 60)
                                                               : 'hFFFF));
  end
  if ($urandom_range(0, 3) == 0) begin
    try_access(1'b1, AddrSlotCycles, 32'd20);
  end
  write_reg(AddrCtrl, 32'h1);
endtask

task automatic random_access();
  logic [ApbAddrW-1:0] addr;
  logic [DataW-1:0]    data;
  logic [3:0]          strb;
  bit                  write;
  addr  = ApbAddrW'($urandom);
  if ($urandom_range(0, 9) != 0) begin
    addr[1:0] = 2'b00;
  end
  if (addr == AddrCtrl) begin
    addr = AddrId;
  end
  write = $urandom_range(0, 2) == 0;
  strb  = ($urandom_range(0, 9) == 0) ? 4'($urandom) : 4'hF;
  data  = DataW'($urandom);
  try_access(write, addr, write ? data : '0, write ? strb : 4'h0);
endtask

// Every channel back to work: FAULT restarted, OFF and MANUAL enabled, HOLD
// released, hold_i low and the frame running
task automatic random_revive();
  state_view_t view;
  if (hold_i) begin
    drive_hold(1'b0);
  end
  if (!mirror_run) begin
    write_reg(AddrCtrl, 32'h1);
  end
  for (int c = 0; c < NumChannels; c++) begin
    read_state(c, view);
    case (view.mode)
      ModeFault:           send_command(c, CmdRestart);
      ModeOff, ModeManual: send_command(c, CmdEnable);
      ModeHold:            send_command(c, CmdRelease);
      default:             ;
    endcase
  end
endtask

task automatic test_random(int operations);
  logic [DataW-1:0] data;
  int               gap;

  // The sweeps are serialized, so large builds start the traffic while their
  // channels are still acquiring
  plan_spread();
  start_run();
  acquire(0, NumChannels - 1, 128, NumChannels <= 8);
  adc_latency_min = 2;
  adc_latency_max = 20;
  for (int i = 0; i < operations; i++) begin
    int pick;
    int c;
    int r;
    pick = $urandom_range(0, 99);
    c    = $urandom_range(0, NumChannels - 1);
    if (pick < 24) begin
      read_reg(window_addr(c, win_reg_e'($urandom_range(0, 15))), data);
    end else if (pick < 36) begin
      r = $urandom_range(0, 4);
      write_reg(window_addr(c, win_reg_e'(r)), random_config(c, r));
    end else if (pick < 48) begin
      if ($urandom_range(0, 29) == 0) begin
        try_access(1'b1, window_addr(c, WinCommand), $urandom_range(0, 1) ? 32'h0 : 32'h7);
      end else begin
        send_command(c, random_command());
      end
    end else if (pick < 55) begin
      r = $urandom_range(0, RegLimits);
      try_access(1'b1, profile_addr($urandom_range(0, NumProfiles - 1), r), random_profile(r));
    end else if (pick < 63) begin
      case ($urandom_range(0, 5))
        0: write_reg(event_addr(c), DataW'($urandom));
        1: write_reg(GlobalRegs[$urandom_range(13, 19)], DataW'($urandom));
        2: write_reg(AddrStatus, DataW'($urandom));
        3: write_reg($urandom_range(0, 1) ? AddrIrqEnableLo : AddrIrqEnableHi, DataW'($urandom));
        4: write_reg(AddrIrqEventMask, DataW'($urandom));
        default: read_reg(GlobalRegs[$urandom_range(0, 19)], data);
      endcase
    end else if (pick < 68) begin
      random_access();
    end else if (pick < 70) begin
      random_restart_run();
    end else if (pick < 74) begin
      drive_hold(1'b1);
    end else if (pick < 86) begin
      random_environment();
    end

    // Holds stay short, and the loops get time to run between operations
    if (hold_i && $urandom_range(0, 2) == 0) begin
      drive_hold(1'b0);
    end
    gap = $urandom_range(0, 99);
    if (gap < 70) begin
      wait_cycles($urandom_range(0, frame_cycles() / 2));
    end else if (gap < 95) begin
      wait_cycles($urandom_range(1, 3) * frame_cycles());
    end else begin
      wait_cycles($urandom_range(1, 2) * update_cycles());
    end
    if (i % 100 == 99) begin
      random_revive();
    end
  end

  // Quiet end, every channel read once
  adc_flagged_pml = 0;
  adc_lost_pml    = 0;
  adc_late_pml    = 0;
  adc_twice_pml   = 0;
  adc_stray_pml   = 0;
  adc_ready_pct   = 100;
  dac_ready_pct   = 100;
  drift_ramp(0.0);
  if (hold_i) begin
    drive_hold(1'b0);
  end
  wait_frames(4);
  for (int c = 0; c < NumChannels; c++) begin
    for (int r = int'(WinStatus); r < 16; r++) begin
      read_reg(window_addr(c, win_reg_e'(r)), data);
    end
  end
endtask

// =============================================================================
// reset_mid: a reset of the block under traffic, then an access at once
// =============================================================================

task automatic reset_in_traffic(int length);
  logic [TagW-1:0] stale [NumChannels];
  for (int c = 0; c < NumChannels; c++) begin
    stale[c] = out_tag[c];
  end
  @(posedge clk_i);
  #($urandom_range(100, 2000) * 1ps);
  rst_ni = 1'b0;
  models_reset();
  host_reset();

  // Answers while in reset are ignored, and answers to the requests before
  // it are dropped while RUN is clear
  for (int i = 0; i < 3; i++) begin
    adc_answer(TagW'($urandom), AdcW'($urandom), 1'b0, cycle + 1 + i);
  end
  for (int i = 0; i < 4; i++) begin
    adc_answer(stale[$urandom_range(0, NumChannels - 1)], AdcW'($urandom), 1'b0,
               cycle + length + 4 + 3 * i);
  end
  repeat (length) @(posedge clk_i);
  #0.4;
  rst_ni          = 1'b1;
  reset_end_cycle = cycle + 1;
  @(posedge clk_i);
endtask

task automatic test_reset_mid(int rounds);
  logic [DataW-1:0] rdata;
  bit               error;
  int unsigned      dac_before;
  state_view_t      view;

  plan_spread();
  for (int round = 0; round < rounds; round++) begin
    start_run();
    acquire(0, NumChannels - 1, 128, 1'b0);
    adc_latency_min = 2;
    adc_latency_max = 40;
    adc_flagged_pml = 10;
    adc_lost_pml    = 10;
    adc_late_pml    = 10;
    adc_twice_pml   = 10;
    adc_stray_pml   = 5;
    dac_ready_pct   = 70;
    wait_cycles($urandom_range(20, 120) * frame_cycles());
    reset_in_traffic($urandom_range(2, 8));

    // A global register in the first cycle after reset, then a window
    apb_transfer(1'b0, AddrId, '0, 4'h0, rdata, error, reset_end_cycle + 1);
    apb_window_bound = 1'b1;
    read_reg(window_addr(NumChannels - 1, WinCfg), rdata);
    apb_window_bound = 1'b0;
    adc_flagged_pml = 0;
    adc_lost_pml    = 0;
    adc_late_pml    = 0;
    adc_twice_pml   = 0;
    adc_stray_pml   = 0;
    dac_ready_pct   = 100;
    dac_before      = dac_total;
    wait_cycles(timeout_in_use() + 80);
    for (int c = 0; c < NumChannels; c++) begin
      read_state(c, view);
      if (view.mode != ModeOff || view.reacq_run != 0 || view.token) begin
        fail($sformatf("channel %0d in %s after reset", c, mode_name(view.mode)));
      end
    end
    check_adc_counters("after the reset");
    foreach (GlobalRegs[i]) begin
      if (i >= 16) begin
        expect_counter(GlobalRegs[i], 0, "after the reset");
      end
    end
    if (dac_total != dac_before || locked_o !== '0) begin
      fail("DAC writes or locked_o after a reset with RUN clear");
    end
    note($sformatf("reset round %0d: %0d answers ignored in reset, %0d dropped after it", round,
                   exp_ignored, exp_dropped));
  end

  // Everything locks again, the DAC still holding its old codes
  start_run();
  acquire(0, NumChannels - 1);
endtask

// =============================================================================
// count_timing: counters and STATUS read and cleared next to their counts
// =============================================================================

localparam int TimingAccesses = 12000;
localparam int TimingBurst    = 30;
localparam int TimingTargets  = 8;

// Targets in address order from RSP_DROPPED, then STATUS
localparam int TimingFlagged   = 1;
localparam int TimingTimeouts  = 2;
localparam int TimingSkipDac   = 3;
localparam int TimingSkipBusy  = 4;
localparam int TimingSkipPort  = 5;
localparam int TimingDiscarded = 6;
localparam int TimingStatus    = 7;

// The seven counters, then STATUS
function automatic logic [ApbAddrW-1:0] timing_addr(int target);
  return (target == TimingStatus) ? ApbAddrW'(AddrStatus) :
                                    ApbAddrW'(AddrRspDropped + 4 * target);
endfunction

task automatic test_count_timing();
  longint           reads  [TimingTargets];
  longint           clears [TimingTargets];
  int               target;
  int               pick;
  int               clearing;
  int               chan;
  int               commands;
  logic [DataW-1:0] data;
  logic [DataW-1:0] limits;
  string            text;

  if (NumChannels < 5) begin
    fail("the count_timing test needs five channels");
    return;
  end
  plan_only(0, NumChannels - 1, 8000.0, 12000.0);
  start_run();
  limits = mirror_profile[0][RegLimits];
  set_profile_reg(0, RegLimits, {limits[31:16], 8'hFF, limits[7:0]});
  acquire(0, NumChannels - 1);
  foreach (reads[t]) begin
    reads[t]  = 0;
    clears[t] = 0;
  end

  // Converter faults, stray answers and backpressure on both ports. MISS_LIMIT
  // 255 keeps the channels sampling through runs of lost answers.
  adc_flagged_pml = 20;
  adc_lost_pml    = 10;
  adc_late_pml    = 10;
  adc_twice_pml   = 20;
  adc_stray_pml   = 60;
  adc_ready_pct   = 70;
  dac_ready_pct   = 50;

  // Bursts of accesses back to back to one target: reads, clearing writes,
  // commands that discard a request of their channel, and now and then
  // hold_i until the end of the burst. Each burst starts the traffic that
  // counts for its target. RSP_FLAGGED and ADC_TIMEOUTS give that fate to the
  // next request of every channel. The skip counters and STATUS stall a port
  // for one to two frames, where a request held on the request port makes
  // its own channel busy. DISCARDED stalls the request port for up to a frame
  // and sends its commands to a channel with a request out. In bursts on
  // STATUS hold_i also toggles around the access phase of a read.
  for (int i = 0; i < TimingAccesses; i++) begin
    if (i % TimingBurst == 0) begin
      if (hold_i) begin
        drive_hold(1'b0);
      end
      target = $urandom_range(0, TimingTargets - 1);
      if (target inside {TimingFlagged, TimingTimeouts}) begin
        for (int c = 0; c < NumChannels; c++) begin
          adc_force_fate[c]  = (target == TimingFlagged) ? AdcFlagged : AdcLost;
          adc_force_count[c] = 1;
        end
      end else if (target inside {TimingSkipDac, TimingStatus}) begin
        dac_stall_until = cycle + $urandom_range(frame_cycles(), 2 * frame_cycles());
      end else if (target inside {TimingSkipBusy, TimingSkipPort}) begin
        adc_ready_low_until = cycle + $urandom_range(frame_cycles(), 2 * frame_cycles());
      end else if (target == TimingDiscarded) begin
        adc_ready_low_until = cycle + $urandom_range(mirror_slot_cycles, frame_cycles());
      end
    end
    clearing = (target == TimingStatus) ? 60 : 12;
    commands = clearing + ((target == TimingDiscarded) ? 48 : 12);
    pick     = $urandom_range(0, 199);
    if (pick < clearing) begin
      write_reg(timing_addr(target), (target == TimingStatus) ? 32'h7 : DataW'($urandom));
      clears[target]++;
    end else if (pick < commands) begin
      chan = $urandom_range(0, NumChannels - 1);
      if (target == TimingDiscarded) begin
        for (int c = 0; c < NumChannels; c++) begin
          if (out_busy[c]) begin
            chan = c;
          end
        end
      end
      send_command(chan, CmdRelease);
    end else if (pick < commands + 1) begin
      drive_hold(1'b1);
    end else if (target == TimingStatus && pick < commands + 9) begin
      fork
        begin
          wait_cycles($urandom_range(0, 3));
          drive_hold(!hold_i);
        end
        read_reg(AddrStatus, data);
      join
      reads[target]++;
    end else begin
      read_reg(timing_addr(target), data);
      reads[target]++;
    end
  end

  // Quiet, then every target once more
  adc_flagged_pml = 0;
  adc_lost_pml    = 0;
  adc_late_pml    = 0;
  adc_twice_pml   = 0;
  adc_stray_pml   = 0;
  adc_ready_pct   = 100;
  dac_ready_pct   = 100;
  drive_hold(1'b0);
  wait_frames(4);
  for (int t = 0; t < TimingTargets; t++) begin
    read_reg(timing_addr(t), data);
  end

  // The scoreboard compares every read exactly, which tells the cycle of a
  // count only for reads in the first cycle that shows it or the cycle before
  text = "";
  for (int t = 0; t < TimingTargets; t++) begin
    text = {text, $sformatf(" %0d/%0d", u_sb.model.n_edge_reads[t], reads[t])};
    if (u_sb.model.n_edge_reads[t] == 0) begin
      fail($sformatf("count timing: no read of %04h in or just before the first cycle of a count",
                     timing_addr(t)));
    end
  end
  if (u_sb.model.n_edge_clears.sum() == 0) begin
    fail("count timing: no clearing write within a cycle of the one that takes a count");
  end
  summary($sformatf("count_timing: reads next to a count of each counter and STATUS%s, clearing writes next to a count %0d of %0d",
                    text, u_sb.model.n_edge_clears.sum(), clears.sum()));
endtask
