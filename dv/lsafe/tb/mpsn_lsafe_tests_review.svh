// =============================================================================
// mpsn_lsafe_tests_review.svh : Tests of the design review findings
// =============================================================================

// =============================================================================
// LS-01: commands at every offset from an interlock pulse and a sample
// =============================================================================

task automatic test_ls01();
  int               k;
  longint           e;
  logic [DataW-1:0] status;
  logic [DataW-1:0] global_fault;
  bit               error;
  @(posedge clk_i);
  setup_block(0);
  k = laser(3);

  for (int offset = -4; offset <= 4; offset++) begin
    // ENABLE accepted at e, INTERLOCK rising at e + offset
    @(posedge clk_i);
    e = cycle + 10;
    interlock_pulse(e + offset - 3, 0.5, 0.3);
    reg_write(win(k, WinCommand), cmd_word(CmdEnable), error, e - 1);
    wait_cycles(8);
    read_status(k, status);
    reg_read(AddrGlobalFault, global_fault);
    expect_true(global_fault[0] === 1'b1, "INTERLOCK not latched");
    expect_true(!(status[1:0] inside {StateStarting, StateOn}),
                $sformatf("ENABLE at offset %0d: laser running with INTERLOCK latched", offset));
    if (offset == 0) begin
      expect_true(status[1:0] == StateFault && status[24:16] == cause_bit(8),
                  "ENABLE at the edge of the rise: laser not in FAULT with GLOBAL");
    end
    clear_global_now(1'b0);
    clear_now(k);

    // CLEAR accepted at e, INTERLOCK rising at e + offset
    command(k, CmdTest, 1'b0, "TEST");
    @(posedge clk_i);
    e = cycle + 10;
    interlock_pulse(e + offset - 3, 0.5, 0.3);
    reg_write(win(k, WinCommand), cmd_word(CmdClear), error, e - 1);
    wait_cycles(8);
    read_status(k, status);
    if (offset == 0) begin
      expect_true(status[1:0] == StateFault && status[24:16] == cause_bit(8),
                  "CLEAR at the edge of the rise: laser not in FAULT with GLOBAL only");
    end else begin
      expect_true(status[1:0] == StateOff,
                  $sformatf("CLEAR at offset %0d: laser in state %0d", offset, status[1:0]));
    end
    clear_global_now(1'b0);
    clear_now(k);

    // ENABLE accepted at e, over-power sample completing at e + offset
    @(posedge clk_i);
    e = cycle + 10;
    plan_sample(e + offset - 3, k, KindPower, power_code(9.5));
    reg_write(win(k, WinCommand), cmd_word(CmdEnable), error, e - 1);
    wait_cycles(8);
    read_status(k, status);
    expect_true(status[1:0] == StateFault && status[16] == 1'b1,
                $sformatf("ENABLE and sample at offset %0d: laser not in FAULT with OVER_POWER",
                          offset));
    clear_now(k);

    // CLEAR accepted at e, over-power sample completing at e + offset
    command(k, CmdTest, 1'b0, "TEST");
    @(posedge clk_i);
    e = cycle + 10;
    plan_sample(e + offset - 3, k, KindPower, power_code(9.5));
    reg_write(win(k, WinCommand), cmd_word(CmdClear), error, e - 1);
    wait_cycles(8);
    read_status(k, status);
    if (offset < 0) begin
      expect_true(status[1:0] == StateOff,
                  $sformatf("CLEAR after the sample at offset %0d: laser in state %0d", offset,
                            status[1:0]));
    end else begin
      expect_true(status[1:0] == StateFault && status[16] == 1'b1,
                  $sformatf("CLEAR and sample at offset %0d: laser not in FAULT with OVER_POWER",
                            offset));
    end
    if (offset == 0) begin
      expect_true(status[24:16] == cause_bit(0), "CLEAR at edge 4: older causes not cleared");
    end
    clear_now(k);
  end
  read_all_registers();
endtask

// =============================================================================
// LS-02: holds of GROUP and ALL sources, and the spread from a trip
// =============================================================================

task automatic test_ls02();
  longint fall;
  longint low_seen;
  @(posedge clk_i);
  setup_block(0);
  if (NumLasers < 6) begin
    expect_true(1'b1, "needs six lasers");
    return;
  end

  // Lasers 0 to 3 in group 4, laser 0 of scope GROUP. Laser 1 runs, 2 and 3
  // are OFF when laser 0 trips.
  write_ok(win(0, WinConfig), 32'h41);
  for (int k = 1; k < 4; k++) write_ok(win(k, WinConfig), 32'h40);
  bring_on(1);
  bring_on(4);
  @(posedge clk_i);
  fall = cycle + 3;
  trip_pulse(0, cycle + 2, 0.4, 0.3);
  low_seen = -1;
  while (cycle < fall + 10) begin
    @(posedge clk_i);
    if (low_seen < 0 && laser_en_o[1] === 1'b0) low_seen = cycle;
  end
  note($sformatf("laser 1 low in cycle %0d of the trip, target within five", low_seen - fall + 1));
  expect_true(low_seen >= 0 && low_seen - fall + 1 <= 5, "spread later than five cycles of the trip");
  expect_true(laser_en_o[4] === 1'b1, "laser of another group stopped");

  // Held while laser 0 stays in FAULT
  for (int round = 0; round < 3; round++) begin
    command(2, CmdEnable, 1'b1, "ENABLE of a held member");
    command(3, CmdEnable, 1'b1, "ENABLE of a held member");
    command(1, CmdClear, 1'b1, "CLEAR of a held GROUP fault");
    wait_cycles(50);
  end
  expect_causes(1, cause_bit(7), "GROUP fault of laser 1");
  command(1, CmdTest, 1'b0, "TEST of a GROUP fault does not spread");
  wait_cycles(3);
  expect_state(4, StateOn, "no second spread");
  clear_now(0);
  wait_cycles(2);
  clear_now(1);
  command(1, CmdEnable, 1'b0, "ENABLE after the hold ends");
  command(2, CmdEnable, 1'b0, "ENABLE after the hold ends");
  command(3, CmdEnable, 1'b0, "ENABLE after the hold ends");

  // The same with a source of scope ALL
  command(5, CmdDisable, 1'b0, "DISABLE");
  write_ok(win(5, WinConfig), 32'h02);
  wait_cycles(2 * TickCycles + 2);
  command(5, CmdTest, 1'b0, "TEST of the ALL source");
  wait_cycles(3);
  for (int k = 1; k < 5; k++) expect_causes(k, cause_bit(7), "GROUP from the ALL source");
  command(0, CmdEnable, 1'b1, "ENABLE while the array is held");
  command(2, CmdClear, 1'b1, "CLEAR while the array is held");
  clear_now(5);
  wait_cycles(2);
  for (int k = 1; k < 5; k++) clear_now(k);
  command(0, CmdEnable, 1'b0, "ENABLE after the array hold");
  read_all_registers();
endtask

// =============================================================================
// LS-03: registers that stay writable with the key lock closed
// =============================================================================

task automatic test_ls03();
  int k;
  @(posedge clk_i);
  setup_block(0);
  k = laser(1);
  write_ok(AddrIrqEnable, 32'h3F);
  bring_on(k);
  drive_sample(k, KindPower, power_code(7.5));
  interlock_short();
  relock();

  // The lock register itself
  write_expect(AddrLock, 32'h0, 1'b0, "LOCK closed");
  read_expect(AddrLock, 0, '1, "LOCK reads closed");
  write_expect(AddrTripCount, 2, 1'b1, "TRIP_COUNT with the lock closed");

  // Events and interrupt acknowledged with the lock closed
  expect_true(irq_o === 1'b1, "irq_o low with events pending");
  write_expect(AddrEvents, 32'hF, 1'b0, "EVENTS");
  write_expect(AddrFaultEventsLo, 32'hFFFF_FFFF, 1'b0, "FAULT_EVENTS_LO");
  write_expect(AddrFaultEventsHi, 32'hFFFF_FFFF, 1'b0, "FAULT_EVENTS_HI");
  write_expect(AddrWarnEventsLo, 32'hFFFF_FFFF, 1'b0, "WARN_EVENTS_LO");
  write_expect(AddrWarnEventsHi, 32'hFFFF_FFFF, 1'b0, "WARN_EVENTS_HI");
  write_expect(AddrWarnCount, 0, 1'b0, "WARN_COUNT");
  write_expect(AddrFaultCount, 0, 1'b0, "FAULT_COUNT");
  write_expect(AddrIrqEnable, 32'h3F, 1'b0, "IRQ_ENABLE");
  wait_cycles(2);
  expect_true(irq_o === 1'b0, "irq_o high after the events were cleared");

  // DISABLE with the lock closed, and the protected commands refused
  write_expect(AddrLock, KeyValue, 1'b0, "LOCK opened");
  clear_global_now(1'b0);
  clear_now(k);
  enable_now(k);
  relock();
  command(k, CmdDisable, 1'b0, "DISABLE with the lock closed");
  expect_state(k, StateOff, "DISABLE with the lock closed");
  command(k, CmdEnable, 1'b1, "ENABLE with the lock closed");
  command(k, CmdTest, 1'b1, "TEST with the lock closed");
  command(k, CmdInject, 1'b1, "INJECT with the lock closed");
  command(k, CmdClear, 1'b1, "CLEAR with the lock closed");
  write_expect(AddrGlobalCmd, 1, 1'b1, "CLEAR_GLOBAL with the lock closed");
  read_all_registers();
endtask

// =============================================================================
// LS-04: resets at both ends of the reference clock range
// =============================================================================

task automatic test_ls04();
  longint r;
  @(posedge clk_i);
  for (int round = 0; round < 8; round++) begin
    ref_period = (round % 2 == 0) ? RefSlow : RefFast;
    wait_cycles(50 + 7 * round);
    reset_block(3 + round % 4, r);

    // No global fault, checked well past both watch limits
    wait_cycles(128 + 2 * 64 * 18 / 4 + 100);
    read_expect(AddrGlobalFault, 32'h0, '1, $sformatf("GLOBAL_FAULT after reset at %.1f ns", ref_period));
    expect_true(fault_o === 1'b0, "fault_o high after reset");
    read_expect(AddrEvents, 32'h0, '1, "EVENTS after reset");
  end
  setup_block(0);
  bring_on(laser(0));
  read_all_registers();
endtask

// =============================================================================
// LS-05: fault_o raised while clk_i is stopped
// =============================================================================

task automatic test_ls05();
  longint r;
  real    stop_time;
  real    fault_time;
  real    off_time;
  @(posedge clk_i);
  setup_block(0);
  for (int k = 0; k < NumLasers; k++) enable_now(k);
  wait_cycles(2 * TickCycles + 2);
  expect_true(fault_o === 1'b0 && laser_en_o === '1, "lasers not running before the stop");

  for (int round = 0; round < 2; round++) begin
    ref_period = (round == 0) ? RefFast : RefSlow;
    wait_cycles(100);
    u_sb.suspend("clk_i stopped");
    stop_clk();
    stop_time  = $realtime;
    fault_time = -1.0;
    off_time   = -1.0;
    while ($realtime - stop_time < (64 + 10) * ref_period) begin
      #(0.1 * ref_period);
      if (fault_o === 1'b1 && fault_time < 0.0) fault_time = $realtime;
      if (laser_en_o === '0 && off_time < 0.0) off_time = $realtime;
    end
    note($sformatf("clk_i stopped at %.1f ns reference period: fault_o high after %.2f, lasers off after %.2f reference cycles",
                   ref_period, (fault_time - stop_time) / ref_period,
                   (off_time - stop_time) / ref_period));
    expect_true(fault_time > 0.0 && fault_time - stop_time <= (64 + 4) * ref_period,
                "fault_o not high within CLK_LIMIT + 4 reference cycles of the stop");
    expect_true(off_time > 0.0 && off_time - stop_time <= (64 + 4) * ref_period,
                "lasers not off within CLK_LIMIT + 4 reference cycles of the stop");
    expect_true(fault_o === 1'b1 && clk_i === 1'b0, "fault_o low while clk_i is still stopped");
    start_clk();
    reset_block(3, r);
    wait_cycles(4);
    setup_block(0);
    for (int k = 0; k < NumLasers; k++) enable_now(k);
    wait_cycles(2 * TickCycles + 2);
  end
  ref_period = RefFast;
  read_all_registers();
endtask
