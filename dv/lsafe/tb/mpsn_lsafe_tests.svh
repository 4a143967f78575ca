// =============================================================================
// mpsn_lsafe_tests.svh : Directed tests of registers, states and causes
// =============================================================================

// =============================================================================
// Shared steps
// =============================================================================

localparam logic [ApbAddrW-1:0] GlobalAddrs[26] = '{
  AddrId, AddrParams, AddrLock, AddrTripCount, AddrLowCount, AddrSampleTimeout, AddrSettle,
  AddrClkLimit, AddrRefLimit, AddrGlobalFault, AddrGlobalCmd, AddrEvents, AddrIrqEnable,
  AddrIrqPending, AddrFaultEventsLo, AddrFaultEventsHi, AddrWarnEventsLo, AddrWarnEventsHi,
  AddrFirstFault, AddrFirstSample, AddrFirstTime, AddrTimestamp, AddrFaultCount, AddrWarnCount,
  AddrErrorCount, AddrDropCount
};

// Laser numbers held in variables, so that tests written for several lasers
// also run at one laser, where they use laser 0 throughout
function automatic int laser(int index);
  return index % NumLasers;
endfunction

function automatic causes_t cause_bit(int bit_index);
  return causes_t'(1 << bit_index);
endfunction

task automatic read_all_registers();
  logic [DataW-1:0] data;
  foreach (GlobalAddrs[i]) reg_read(GlobalAddrs[i], data);
  for (int k = 0; k < NumLasers; k++) begin
    for (int r = 0; r < 8; r++) reg_read(win(k, win_reg_e'(r)), data);
  end
endtask

// Enables laser k and returns the access cycle of the ENABLE
task automatic enable_now(int k);
  command(k, CmdEnable, 1'b0, "ENABLE");
endtask

task automatic clear_now(int k);
  command(k, CmdClear, 1'b0, "CLEAR");
endtask

// A trip pulse on laser k that starts in the next cycle and lasts under a period
task automatic trip_short(int k);
  @(posedge clk_i);
  trip_pulse(k, cycle + 1, 0.3, 0.4);
  wait_cycles(8);
endtask

task automatic interlock_short();
  @(posedge clk_i);
  interlock_pulse(cycle + 1, 0.3, 0.4);
  wait_cycles(8);
endtask

task automatic clear_global_now(bit refused);
  write_expect(AddrGlobalCmd, 32'h1, refused, "CLEAR_GLOBAL");
endtask

// =============================================================================
// Registers and APB responses
// =============================================================================

task automatic test_regs();
  logic [DataW-1:0] data;
  logic [DataW-1:0] first;
  @(posedge clk_i);

  // Reset values
  read_expect(AddrId, 32'h4C53_0103, '1, "ID");
  read_expect(AddrParams, DataW'(NumLasers) | (DataW'(AdcW) << 8), '1, "PARAMS");
  read_expect(AddrLock, 0, '1, "LOCK");
  read_expect(AddrTripCount, 1, '1, "TRIP_COUNT");
  read_expect(AddrLowCount, 4, '1, "LOW_COUNT");
  read_expect(AddrSampleTimeout, 450000, '1, "SAMPLE_TIMEOUT");
  read_expect(AddrSettle, 10, '1, "SETTLE");
  read_expect(AddrClkLimit, 64, '1, "CLK_LIMIT");
  read_expect(AddrRefLimit, 128, '1, "REF_LIMIT");
  read_expect(AddrGlobalFault, 0, '1, "GLOBAL_FAULT");
  read_expect(AddrFirstFault, 0, '1, "FIRST_FAULT");
  for (int k = 0; k < NumLasers; k++) begin
    read_expect(win(k, WinPowerTrip), AdcMax, '1, "POWER_TRIP");
    read_expect(win(k, WinStatus), 0, '1, "STATUS");
  end
  read_all_registers();

  // Timestamp runs
  reg_read(AddrTimestamp, first);
  reg_read(AddrTimestamp, data);
  expect_true(data - first == 2, $sformatf("TIMESTAMP read %0d then %0d, two cycles apart", first,
                                           data));

  // Writable registers, with bits beyond each field
  unlock();
  write_ok(AddrTripCount, 32'hFFFF_FF05);
  write_ok(AddrLowCount, 32'h0000_0107);
  write_ok(AddrSampleTimeout, 32'hFF12_3456);
  write_ok(AddrSettle, 32'h0003_0009);
  write_ok(AddrClkLimit, 32'h0001_0123);
  write_ok(AddrRefLimit, 32'hF000_0345);
  write_ok(AddrIrqEnable, 32'hFFFF_FFC5);
  read_expect(AddrTripCount, 5, '1, "TRIP_COUNT");
  read_expect(AddrLowCount, 7, '1, "LOW_COUNT");
  read_expect(AddrSampleTimeout, 32'h12_3456, '1, "SAMPLE_TIMEOUT");
  read_expect(AddrSettle, 9, '1, "SETTLE");
  read_expect(AddrClkLimit, 32'h123, '1, "CLK_LIMIT");
  read_expect(AddrRefLimit, 32'h345, '1, "REF_LIMIT");
  read_expect(AddrIrqEnable, 5, '1, "IRQ_ENABLE");
  for (int k = 0; k < NumLasers; k++) begin
    write_ok(win(k, WinPowerTrip), 32'hFFFF_0000 | (k * 97 + 11));
    write_ok(win(k, WinPowerWarn), k * 13 + 5);
    write_ok(win(k, WinPowerLow), 32'h7FFF_FFFF);
    write_ok(win(k, WinCurrentMax), k);
    write_ok(win(k, WinConfig), 32'hFFFF_FFF0 | (k % 3));
    read_expect(win(k, WinPowerLow), AdcMax, '1, "POWER_LOW above AdcW");
    read_expect(win(k, WinConfig), DataW'(k % 3) | 32'hF0, '1, "CONFIG");
  end
  read_all_registers();
  write_ok(AddrLock, 32'h1234_5678);
  read_expect(AddrLock, 0, '1, "LOCK after another value");
  write_ok(AddrLock, KeyValue);
  read_expect(AddrLock, 1, '1, "LOCK after the key");
endtask

task automatic test_apb_errors();
  logic [DataW-1:0]    data;
  bit                  error;
  logic [ApbAddrW-1:0] unmapped[$];
  @(posedge clk_i);
  unlock();

  // Unmapped and unaligned addresses, read and written
  unmapped = '{12'h024, 12'h028, 12'h02C, 12'h038, 12'h03C, 12'h04C, 12'h080, 12'h084, 12'h100,
               12'h400, 12'h7FC, 12'h001, 12'h002, 12'h003, 12'h00D, 12'h802, 12'h815, 12'h81F};
  for (int i = 0; i < 20; i++) begin
    unmapped.push_back(ApbAddrW'($urandom_range(12'h7FC, 12'h080)) & ~12'h3);
  end
  foreach (unmapped[i]) begin
    apb_access(1'b0, unmapped[i], '0, 4'h0, data, error);
    expect_true(error && data == 0, $sformatf("read of %03h: error %b data %08h", unmapped[i],
                                              error, data));
    write_expect(unmapped[i], 32'hFFFF_FFFF, 1'b1, "unmapped write");
  end

  // Lasers at and above NumLasers
  for (int k = NumLasers; k < 64; k += (k < NumLasers + 2) ? 1 : 7) begin
    for (int r = 0; r < 8; r++) begin
      apb_access(1'b0, win(k, win_reg_e'(r)), '0, 4'h0, data, error);
      expect_true(error && data == 0, $sformatf("read of laser %0d register %0d: error %b", k, r,
                                                error));
      write_expect(win(k, win_reg_e'(r)), 32'h1, 1'b1, "write past the last laser");
    end
  end

  // Read-only registers
  foreach (GlobalAddrs[i]) begin
    if (GlobalAddrs[i] inside {AddrId, AddrParams, AddrGlobalFault, AddrIrqPending, AddrFirstFault,
                               AddrFirstSample, AddrFirstTime, AddrTimestamp}) begin
      write_expect(GlobalAddrs[i], 32'h0, 1'b1, "read-only write");
    end
  end
  for (int k = 0; k < NumLasers; k++) begin
    write_expect(win(k, WinStatus), 32'h3, 1'b1, "STATUS write");
    write_expect(win(k, WinSamples), 32'h3, 1'b1, "SAMPLES write");
  end

  // Write-only registers read zero
  read_expect(AddrGlobalCmd, 0, '1, "GLOBAL_COMMAND read");
  read_expect(win(0, WinCommand), 0, '1, "COMMAND read");

  // Strobes other than 0xF
  for (int s = 0; s < 15; s++) begin
    apb_access(1'b1, AddrSettle, 32'h55, 4'(s), data, error);
    expect_true(error, $sformatf("write with strobes %h accepted", s));
    apb_access(1'b1, AddrLock, 32'h0, 4'(s), data, error);
    expect_true(error, $sformatf("LOCK write with strobes %h accepted", s));
  end
  read_expect(AddrSettle, 10, '1, "SETTLE after refused writes");
  read_expect(AddrLock, 1, '1, "LOCK after refused writes");

  // Command codes outside the table
  foreach (laser_list[i]) begin
    command(laser(i), cmd_e'(0), 1'b1, "command code 0");
    command(laser(i), cmd_e'(6), 1'b1, "command code 6");
    command(laser(i), cmd_e'(7), 1'b1, "command code 7");
  end

  // CONFIG with scope 3
  write_expect(win(0, WinConfig), 32'h3, 1'b1, "CONFIG with SCOPE 3");
  read_expect(win(0, WinConfig), 0, '1, "CONFIG after refused write");

  // Back-to-back accesses with no idle cycle
  for (int i = 0; i < 40; i++) begin
    apb_access(1'b0, GlobalAddrs[$urandom_range(25)], '0, 4'h0, data, error);
  end
  expect_true(apb_worst_waits == 0, $sformatf("%0d wait states seen", apb_worst_waits));
endtask

int laser_list[3] = '{0, 1, 2};

task automatic test_lock();
  logic [DataW-1:0] data;
  @(posedge clk_i);

  // Lock closed after reset: protected writes refused, the others accepted
  write_expect(AddrTripCount, 3, 1'b1, "TRIP_COUNT locked");
  write_expect(AddrLowCount, 3, 1'b1, "LOW_COUNT locked");
  write_expect(AddrSampleTimeout, 3, 1'b1, "SAMPLE_TIMEOUT locked");
  write_expect(AddrSettle, 3, 1'b1, "SETTLE locked");
  write_expect(AddrClkLimit, 300, 1'b1, "CLK_LIMIT locked");
  write_expect(AddrRefLimit, 300, 1'b1, "REF_LIMIT locked");
  write_expect(AddrGlobalCmd, 1, 1'b1, "GLOBAL_COMMAND locked");
  write_expect(AddrGlobalCmd, 0, 1'b1, "GLOBAL_COMMAND locked, bit 0 low");
  for (int r = 0; r < 5; r++) begin
    write_expect(win(0, win_reg_e'(r)), 1, 1'b1, "laser register locked");
  end
  command(0, CmdEnable, 1'b1, "ENABLE locked");
  command(0, CmdClear, 1'b1, "CLEAR locked");
  command(0, CmdTest, 1'b1, "TEST locked");
  command(0, CmdInject, 1'b1, "INJECT locked");
  command(0, CmdDisable, 1'b0, "DISABLE locked");
  write_expect(AddrEvents, 32'hF, 1'b0, "EVENTS locked");
  write_expect(AddrFaultEventsLo, '1, 1'b0, "FAULT_EVENTS_LO locked");
  write_expect(AddrFaultEventsHi, '1, 1'b0, "FAULT_EVENTS_HI locked");
  write_expect(AddrWarnEventsLo, '1, 1'b0, "WARN_EVENTS_LO locked");
  write_expect(AddrWarnEventsHi, '1, 1'b0, "WARN_EVENTS_HI locked");
  write_expect(AddrIrqEnable, 32'h3F, 1'b0, "IRQ_ENABLE locked");
  write_expect(AddrFaultCount, 0, 1'b0, "FAULT_COUNT locked");
  write_expect(AddrWarnCount, 0, 1'b0, "WARN_COUNT locked");
  write_expect(AddrErrorCount, 0, 1'b0, "ERROR_COUNT locked");
  write_expect(AddrDropCount, 0, 1'b0, "DROP_COUNT locked");
  read_expect(AddrTripCount, 1, '1, "TRIP_COUNT unchanged");
  read_expect(win(0, WinPowerTrip), AdcMax, '1, "POWER_TRIP unchanged");

  // Open, write, close with a wrong key, and the writes refused again
  unlock();
  read_expect(AddrLock, 1, '1, "LOCK open");
  write_expect(AddrTripCount, 3, 1'b0, "TRIP_COUNT open");
  set_normal_limits(0);
  write_expect(AddrLock, KeyValue ^ 32'h1, 1'b0, "LOCK with a wrong key");
  read_expect(AddrLock, 0, '1, "LOCK closed");
  write_expect(AddrTripCount, 4, 1'b1, "TRIP_COUNT closed again");
  command(0, CmdEnable, 1'b1, "ENABLE closed again");
  unlock();
  command(0, CmdEnable, 1'b0, "ENABLE open");
  relock();
  command(0, CmdDisable, 1'b0, "DISABLE with the lock closed");
  expect_state(0, StateOff, "DISABLE with the lock closed");
  write_expect(AddrIrqEnable, 0, 1'b0, "IRQ_ENABLE closed");
endtask

// =============================================================================
// States and commands
// =============================================================================

task automatic test_states();
  int k;
  k = laser(1);
  @(posedge clk_i);
  setup_block(2);

  // OFF, STARTING, ON, OFF
  expect_state(k, StateOff, "after reset");
  enable_now(k);
  expect_state(k, StateStarting, "after ENABLE");
  command(k, CmdEnable, 1'b0, "ENABLE in STARTING");
  wait_state(k, StateOn, 4 * TickCycles, "settle");
  command(k, CmdEnable, 1'b0, "ENABLE in ON");
  command(k, CmdClear, 1'b0, "CLEAR in ON");
  expect_state(k, StateOn, "ENABLE and CLEAR in ON");
  expect_true(laser_en_o[k] === 1'b1, "laser_en_o low while ON");
  command(k, CmdDisable, 1'b0, "DISABLE in ON");
  expect_state(k, StateOff, "DISABLE in ON");
  expect_true(laser_en_o[k] === 1'b0, "laser_en_o high while OFF");

  // STARTING to OFF, and commands with no effect in OFF
  enable_now(k);
  command(k, CmdDisable, 1'b0, "DISABLE in STARTING");
  expect_state(k, StateOff, "DISABLE in STARTING");
  command(k, CmdDisable, 1'b0, "DISABLE in OFF");
  command(k, CmdClear, 1'b0, "CLEAR in OFF");
  expect_state(k, StateOff, "DISABLE and CLEAR in OFF");

  // ON to FAULT by TEST, FAULT to OFF by CLEAR
  bring_on(k);
  command(k, CmdTest, 1'b0, "TEST in ON");
  expect_state(k, StateFault, "TEST in ON");
  expect_causes(k, cause_bit(6), "TEST in ON");
  command(k, CmdDisable, 1'b0, "DISABLE in FAULT");
  command(k, CmdEnable, 1'b1, "ENABLE in FAULT");
  expect_state(k, StateFault, "DISABLE and ENABLE in FAULT");
  clear_now(k);
  expect_state(k, StateOff, "CLEAR in FAULT");
  expect_causes(k, '0, "CLEAR in FAULT");

  // TEST in OFF and in STARTING
  command(k, CmdTest, 1'b0, "TEST in OFF");
  expect_state(k, StateFault, "TEST in OFF");
  clear_now(k);
  write_ok(AddrSettle, 20);
  enable_now(k);
  command(k, CmdTest, 1'b0, "TEST in STARTING");
  expect_state(k, StateFault, "TEST in STARTING");
  clear_now(k);

  // Settle of zero ticks, and every laser through its states
  write_ok(AddrSettle, 0);
  for (int j = 0; j < NumLasers; j++) begin
    enable_now(j);
  end
  wait_cycles(2 * TickCycles + 4);
  for (int j = 0; j < NumLasers; j++) begin
    expect_state(j, StateOn, "settle of zero");
  end
  for (int j = 0; j < NumLasers; j += 2) command(j, CmdDisable, 1'b0, "DISABLE");
  read_all_registers();
endtask

task automatic test_refusals();
  int a;
  int b;
  int c;
  a = laser(0);
  b = laser(1);
  c = laser(2);
  @(posedge clk_i);
  unlock();
  write_ok(AddrSettle, 1);

  // Limits not consistent: the reset values, then each rule broken alone
  command(a, CmdEnable, 1'b1, "ENABLE with the reset limits");
  set_limits(a, 1000, 900, 900, 2000);
  wait_cycles(2);
  command(a, CmdEnable, 1'b1, "ENABLE with POWER_LOW equal to POWER_WARN");
  set_limits(a, 1000, 1001, 100, 2000);
  wait_cycles(2);
  command(a, CmdEnable, 1'b1, "ENABLE with POWER_WARN above POWER_TRIP");
  set_limits(a, 1000, 1000, 999, 2000);
  wait_cycles(2);
  command(a, CmdEnable, 1'b0, "ENABLE with POWER_WARN equal to POWER_TRIP");
  command(a, CmdDisable, 1'b0, "DISABLE");
  for (int k = 0; k < NumLasers; k++) set_normal_limits(k);

  // Limits and CONFIG refused while STARTING or ON
  enable_now(a);
  write_expect(win(a, WinPowerTrip), 100, 1'b1, "POWER_TRIP in STARTING");
  write_expect(win(a, WinConfig), 1, 1'b1, "CONFIG in STARTING");
  wait_state(a, StateOn, 4 * TickCycles, "settle");
  for (int r = 0; r < 5; r++) begin
    write_expect(win(a, win_reg_e'(r)), 100, 1'b1, "limit or CONFIG in ON");
  end
  command(a, CmdDisable, 1'b0, "DISABLE");

  // ENABLE refused in FAULT, and CLEAR refused while the trip is live
  trip_hold(a, 1'b1);
  wait_cycles(6);
  command(a, CmdEnable, 1'b1, "ENABLE in FAULT");
  command(a, CmdClear, 1'b1, "CLEAR with the trip live");
  write_expect(win(a, WinPowerTrip), 3000, 1'b0, "POWER_TRIP in FAULT");
  trip_hold(a, 1'b0);
  wait_cycles(8);
  clear_now(a);

  // ENABLE refused while a global fault is latched
  interlock_short();
  command(b, CmdEnable, 1'b1, "ENABLE with INTERLOCK latched");
  clear_global_now(1'b0);
  wait_cycles(2);
  command(b, CmdEnable, 1'b0, "ENABLE after CLEAR_GLOBAL");
  command(b, CmdDisable, 1'b0, "DISABLE");

  // CLEAR refused while the limits fail parity
  command(c, CmdInject, 1'b0, "INJECT", 2);
  wait_cycles(NumLasers + 6);
  expect_state(c, StateFault, "INJECT");
  command(c, CmdClear, 1'b1, "CLEAR with parity failing");
  command(c, CmdInject, 1'b0, "INJECT back", 2);
  wait_cycles(NumLasers + 6);
  clear_now(c);

  // ENABLE and CLEAR refused while held, where a group exists
  if (NumLasers >= 3) begin
    write_ok(win(a, WinConfig), 32'h31);
    write_ok(win(b, WinConfig), 32'h30);
    write_ok(win(c, WinConfig), 32'h30);
    enable_now(b);
    command(a, CmdTest, 1'b0, "TEST of the group source");
    wait_cycles(2);
    expect_causes(b, cause_bit(7), "GROUP spread");
    command(c, CmdEnable, 1'b1, "ENABLE of a held laser");
    command(b, CmdClear, 1'b1, "CLEAR of a GROUP fault while held");
    clear_now(a);
    wait_cycles(2);
    clear_now(b);
    command(c, CmdEnable, 1'b0, "ENABLE after the hold ends");
  end
  read_all_registers();
endtask

// =============================================================================
// Causes
// =============================================================================

task automatic test_causes();
  int k;
  @(posedge clk_i);
  setup_block(1);
  write_ok(AddrLowCount, 2);

  // OVER_POWER, running and OFF
  k = laser(0);
  bring_on(k);
  drive_sample(k, KindPower, power_code(9.0));
  wait_cycles(2);
  expect_causes(k, cause_bit(0), "OVER_POWER");
  clear_now(k);
  drive_sample(k, KindPower, power_code(9.5));
  wait_cycles(2);
  expect_state(k, StateFault, "OVER_POWER in OFF");
  clear_now(k);

  // OVER_CURRENT
  k = laser(1);
  bring_on(k);
  drive_sample(k, KindCurrent, current_code(90.0));
  wait_cycles(2);
  expect_causes(k, cause_bit(1), "OVER_CURRENT");
  clear_now(k);

  // UNDER_POWER after LOW_COUNT samples, ignored in STARTING
  k = laser(2);
  write_ok(AddrSettle, 3);
  enable_now(k);
  drive_sample(k, KindPower, power_code(1.0));
  drive_sample(k, KindPower, power_code(1.0));
  drive_sample(k, KindPower, power_code(1.0));
  expect_state(k, StateStarting, "low samples in STARTING");
  wait_state(k, StateOn, 6 * TickCycles, "settle");
  drive_sample(k, KindPower, power_code(1.0));
  expect_state(k, StateOn, "one low sample");
  drive_sample(k, KindPower, power_code(1.0));
  wait_cycles(2);
  expect_causes(k, cause_bit(2), "UNDER_POWER");
  clear_now(k);
  write_ok(AddrSettle, 1);

  // TRIP, a pulse shorter than a period
  k = laser(3);
  bring_on(k);
  trip_short(k);
  expect_causes(k, cause_bit(3), "TRIP");
  clear_now(k);

  // NO_SAMPLE with a short timeout period
  k = laser(4);
  write_ok(AddrSampleTimeout, 40);
  bring_on(k);
  wait_cycles(100);
  expect_causes(k, cause_bit(4), "NO_SAMPLE");
  write_ok(AddrSampleTimeout, 100000);
  clear_now(k);

  // CONFIG from a flipped parity bit
  k = laser(5);
  bring_on(k);
  command(k, CmdInject, 1'b0, "INJECT", 3);
  wait_cycles(NumLasers + 6);
  expect_causes(k, cause_bit(5), "CONFIG");
  write_ok(win(k, WinCurrentMax), current_code(80.0));
  wait_cycles(2);
  clear_now(k);

  // TEST
  k = laser(6);
  bring_on(k);
  command(k, CmdTest, 1'b0, "TEST");
  expect_causes(k, cause_bit(6), "TEST");
  clear_now(k);

  // GROUP
  if (NumLasers >= 9) begin
    write_ok(win(7, WinConfig), 32'h51);
    write_ok(win(8, WinConfig), 32'h50);
    bring_on(8);
    command(7, CmdTest, 1'b0, "TEST of the source");
    wait_cycles(2);
    expect_causes(8, cause_bit(7), "GROUP");
    clear_now(7);
    wait_cycles(2);
    clear_now(8);
  end

  // GLOBAL
  k = laser(9);
  bring_on(k);
  interlock_short();
  expect_causes(k, cause_bit(8), "GLOBAL");
  read_expect(AddrGlobalFault, 1, '1, "INTERLOCK latched");
  clear_global_now(1'b0);
  clear_now(k);
  read_all_registers();
endtask

// Causes of several lasers that latch at one edge, and of one laser
task automatic test_all_causes();
  longint e;
  @(posedge clk_i);
  setup_block(0);
  if (NumLasers < 8) begin
    expect_true(1'b1, "needs eight lasers");
    return;
  end

  // Lasers 1 to 6 ON, laser 7 is the GROUP source of laser 5
  write_ok(win(7, WinConfig), 32'h21);
  write_ok(win(5, WinConfig), 32'h20);
  for (int k = 1; k <= 6; k++) enable_now(k);
  wait_cycles(2 * TickCycles + 2);
  plan_sample(cycle + 2, 6, KindPower, power_now(6));

  // The edge e closes the access cycle of a TEST of laser 3. At e the
  // interlock rises, laser 1 takes an over-power sample, laser 2 a trip and
  // laser 5 the hold of laser 7, whose trip latched an edge earlier
  @(posedge clk_i);
  e = cycle + 12;
  plan_sample(e - 3, 1, KindPower, power_code(9.9));
  trip_pulse(2, e - 3, 0.5, 0.3);
  trip_pulse(7, e - 4, 0.5, 0.3);
  interlock_pulse(e - 3, 0.5, 0.3);
  command(3, CmdTest, 1'b0, "TEST at the edge", 0, e - 1);
  wait_cycles(6);
  expect_causes(1, cause_bit(0) | cause_bit(8), "OVER_POWER with GLOBAL");
  expect_causes(2, cause_bit(3) | cause_bit(8), "TRIP with GLOBAL");
  expect_causes(3, cause_bit(6) | cause_bit(8), "TEST with GLOBAL");
  expect_causes(5, cause_bit(7) | cause_bit(8), "GROUP with GLOBAL");
  read_expect(AddrFirstFault, 32'h8000_3007, '1, "FIRST_FAULT of the trip a cycle earlier");
  read_all_registers();
  all_causes_with_timeout();
endtask

// The same edge once more, which also ends a sample timeout period and
// latches CONFIG on the laser whose scan visit falls there. The period is
// placed by lowering SAMPLE_TIMEOUT to zero, which ends a period at every
// edge, and raising it at the edge w.
task automatic all_causes_with_timeout();
  longint w;
  longint e;
  int     config_laser;
  clear_global_now(1'b0);
  clear_now(7);
  wait_cycles(2);
  for (int k = 0; k < 7; k++) clear_now(k);
  write_ok(AddrEvents, 32'hF);
  write_ok(AddrSampleTimeout, 0);
  write_ok(AddrSampleTimeout, 120);
  w = cycle;
  for (int k = 1; k <= 6; k++) enable_now(k);

  // Armed at w + 120, NO_SAMPLE at w + 240 for lasers with no POWER sample
  e            = w + 240;
  config_laser = int'((e - 2 - first_cycle) % NumLasers);
  wait_cycles(int'(e - 20 - cycle));
  @(posedge clk_i);
  plan_sample(e - 3, 1, KindPower, power_code(9.9));
  trip_pulse(2, e - 3, 0.5, 0.3);
  trip_pulse(7, e - 4, 0.5, 0.3);
  interlock_pulse(e - 3, 0.5, 0.3);
  command(config_laser, CmdInject, 1'b0, "INJECT", 1, e - 8);
  command(3, CmdTest, 1'b0, "TEST at the edge", 0, e - 1);
  wait_cycles(6);
  expect_causes(4, cause_bit(4) | cause_bit(8), "NO_SAMPLE with GLOBAL");
  read_status(config_laser, data_scratch);
  expect_true(data_scratch[21] === 1'b1, $sformatf("laser %0d without CONFIG", config_laser));
  write_ok(AddrSampleTimeout, 100000);
  read_all_registers();
endtask

// =============================================================================
// Meetings on one laser
// =============================================================================

task automatic test_meet();
  int     k;
  longint e;
  @(posedge clk_i);
  setup_block(1);
  k = laser(2);

  // Over-power sample whose edge 4 closes the access cycle of a DISABLE,
  // an ENABLE, a TEST and a CLEAR, one at a time
  for (int code = 1; code <= 4; code++) begin
    for (int offset = -2; offset <= 2; offset++) begin
      if (code != 1) bring_on(k);
      @(posedge clk_i);
      e = cycle + 8;
      plan_sample(e - 3 + offset, k, KindPower, power_code(9.5));
      if (code == 4) begin
        command(k, CmdTest, 1'b0, "TEST", 0, e - 3);
        command(k, CmdClear, 1'b0, "CLEAR", 0, e - 1);
      end else begin
        // ENABLE is refused where the sample came first, as the scoreboard expects
        reg_write(win(k, WinCommand), cmd_word(code == 1 ? CmdEnable : code == 2 ? CmdDisable :
                                               CmdTest), scratch_error, e - 1);
      end
      wait_cycles(6);

      // A CLEAR after the sample's edge 4 clears its cause as well
      expect_state(k, (code == 4 && offset < 0) ? StateOff : StateFault, "sample and command");
      clear_now(k);
    end
  end

  // An under-power run completing at edge 4 around a DISABLE: a laser that
  // leaves ON at that edge by the command does not latch UNDER_POWER
  write_ok(AddrLowCount, 1);
  for (int offset = -2; offset <= 2; offset++) begin
    bring_on(k);
    @(posedge clk_i);
    e = cycle + 8;
    plan_sample(e - 3 + offset, k, KindPower, power_code(1.0));
    command(k, CmdDisable, 1'b0, "DISABLE", 0, e - 1);
    wait_cycles(6);
    expect_state(k, (offset < 0) ? StateFault : StateOff, "under-power sample and DISABLE");
    clear_now(k);
  end
  write_ok(AddrLowCount, 4);

  // A limit write in every cycle around a sample of the laser
  for (int offset = -3; offset <= 3; offset++) begin
    @(posedge clk_i);
    e = cycle + 8;
    plan_sample(e, k, KindPower, power_code(6.0));
    write_expect(win(k, WinPowerTrip), power_code(5.0), 1'b0, "POWER_TRIP", e + offset - 1);
    wait_cycles(6);
    read_status(k, data_scratch);
    clear_now(k);
    write_ok(win(k, WinPowerTrip), power_code(8.0));
  end

  // Two samples of one laser in consecutive cycles, with counts of two
  write_ok(AddrTripCount, 2);
  bring_on(k);
  @(posedge clk_i);
  plan_sample(cycle + 2, k, KindPower, power_code(9.0));
  plan_sample(cycle + 3, k, KindPower, power_code(9.0));
  wait_cycles(8);
  expect_causes(k, cause_bit(0), "two samples in a row");
  clear_now(k);
  bring_on(k);
  @(posedge clk_i);
  plan_sample(cycle + 2, k, KindPower, power_code(9.0));
  plan_sample(cycle + 3, k, KindCurrent, current_code(90.0));
  plan_sample(cycle + 4, k, KindPower, power_code(9.0));
  plan_sample(cycle + 5, laser(k + 1), KindPower, power_code(9.0));
  plan_sample(cycle + 6, k, KindPower, power_code(5.0));
  plan_sample(cycle + 7, k, KindPower, power_code(9.0));
  wait_cycles(12);
  expect_causes(k, cause_bit(0), "runs across other kinds and lasers");
  clear_now(k);
  write_ok(AddrTripCount, 1);
  read_all_registers();
endtask

// =============================================================================
// Scope, spread and holds
// =============================================================================

task automatic test_scope();
  @(posedge clk_i);
  setup_block(0);
  if (NumLasers < 8) begin
    expect_true(1'b1, "needs eight lasers");
    return;
  end

  // Groups: lasers 0 to 3 in group 1, 4 to 5 in group 2, 6 to 7 SELF
  for (int k = 0; k < 4; k++) write_ok(win(k, WinConfig), 32'h10);
  write_ok(win(0, WinConfig), 32'h11);
  write_ok(win(4, WinConfig), 32'h21);
  write_ok(win(5, WinConfig), 32'h20);
  for (int k = 0; k < 8; k++) enable_now(k);
  wait_cycles(2 * TickCycles + 2);

  // SELF fault of a GROUP member holds nobody
  command(2, CmdTest, 1'b0, "TEST of a member");
  wait_cycles(3);
  for (int k = 0; k < 8; k++) if (k != 2) expect_state(k, StateOn, "member fault");
  clear_now(2);
  enable_now(2);

  // GROUP source: its group falls one edge later, the others run
  command(0, CmdTest, 1'b0, "TEST of the source");
  wait_cycles(3);
  for (int k = 1; k < 4; k++) expect_causes(k, cause_bit(7), "GROUP member");
  for (int k = 4; k < 8; k++) expect_state(k, StateOn, "other group");
  command(1, CmdEnable, 1'b1, "ENABLE of a held laser");
  command(1, CmdClear, 1'b1, "CLEAR of a held GROUP fault");
  command(1, CmdTest, 1'b0, "TEST of a GROUP fault");
  command(0, CmdTest, 1'b0, "TEST of the source again");
  clear_now(0);
  wait_cycles(2);
  for (int k = 1; k < 4; k++) clear_now(k);
  for (int k = 0; k < 4; k++) enable_now(k);

  // Group number change while in FAULT
  command(4, CmdTest, 1'b0, "TEST of group 2 source");
  wait_cycles(3);
  write_ok(win(4, WinConfig), 32'h11);
  wait_cycles(3);
  for (int k = 0; k < 4; k++) expect_state(k, StateFault, "source moved to group 1");
  write_ok(win(4, WinConfig), 32'h00);
  wait_cycles(3);
  for (int k = 0; k < 4; k++) clear_now(k);
  clear_now(4);
  clear_now(5);

  // ALL source: every running laser falls
  for (int k = 0; k < 6; k++) enable_now(k);
  wait_cycles(2 * TickCycles + 2);
  command(6, CmdDisable, 1'b0, "DISABLE");
  command(7, CmdDisable, 1'b0, "DISABLE");
  write_ok(win(6, WinConfig), 32'h02);
  command(6, CmdTest, 1'b0, "TEST of the ALL source");
  wait_cycles(3);
  for (int k = 0; k < 6; k++) expect_causes(k, cause_bit(7), "ALL");
  expect_state(7, StateOff, "OFF laser stays OFF while held");
  command(7, CmdEnable, 1'b1, "ENABLE while the array is held");
  clear_now(6);
  wait_cycles(2);
  for (int k = 0; k < 6; k++) clear_now(k);
  command(7, CmdEnable, 1'b0, "ENABLE after the hold");
  read_all_registers();
endtask

// =============================================================================
// Global faults
// =============================================================================

task automatic test_global();
  int k;
  @(posedge clk_i);
  setup_block(0);
  k = laser(1);

  // INTERLOCK with the interlock held open, refused, then accepted
  bring_on(k);
  interlock_hold(1'b1);
  wait_cycles(6);
  expect_true(laser_en_o[k] === 1'b0, "laser_en_o high with the interlock open");
  read_expect(AddrGlobalFault, 32'h101, '1, "INTERLOCK latched and live");
  clear_global_now(1'b1);
  command(k, CmdClear, 1'b0, "CLEAR of GLOBAL before CLEAR_GLOBAL");
  command(k, CmdEnable, 1'b1, "ENABLE before CLEAR_GLOBAL");
  interlock_hold(1'b0);
  wait_cycles(8);
  read_expect(AddrGlobalFault, 32'h1, '1, "INTERLOCK latched, not live");
  write_expect(AddrGlobalCmd, 32'h0, 1'b0, "GLOBAL_COMMAND bit 0 low");
  read_expect(AddrGlobalFault, 32'h1, '1, "INTERLOCK after bit 0 low");
  clear_global_now(1'b0);
  read_expect(AddrGlobalFault, 32'h0, '1, "INTERLOCK cleared");
  command(k, CmdEnable, 1'b0, "ENABLE after CLEAR_GLOBAL");

  // Interlock bounce, and a pulse while INTERLOCK is latched
  wait_cycles(2 * TickCycles);
  @(posedge clk_i);
  interlock_bounce(cycle + 1, 4);
  wait_cycles(8);
  interlock_short();
  interlock_short();
  clear_global_now(1'b0);
  clear_now(k);

  // A global fault with every laser OFF, and with lasers in FAULT
  interlock_short();
  read_expect(AddrGlobalFault, 32'h1, '1, "INTERLOCK with all OFF");
  clear_global_now(1'b0);
  command(k, CmdTest, 1'b0, "TEST");
  interlock_short();
  expect_causes(k, cause_bit(6) | cause_bit(8), "GLOBAL added in FAULT");
  clear_global_now(1'b0);
  clear_now(k);
  read_all_registers();
endtask

// =============================================================================
// TEST, INJECT and the parity scan
// =============================================================================

task automatic test_test_inject();
  @(posedge clk_i);
  setup_block(0);

  // Every limit of a few lasers, in OFF and running
  for (int i = 0; i < 3; i++) begin
    int k;
    k = laser(i * 5 + 1);
    for (int limit = 0; limit < 4; limit++) begin
      if (limit % 2 == 1) bring_on(k);
      command(k, CmdInject, 1'b0, "INJECT", limit);
      wait_cycles(NumLasers + 5);
      expect_causes(k, cause_bit(5), "CONFIG after INJECT");
      read_expect(win(k, WinStatus), 32'h40, 32'h40, "parity failing");
      command(k, CmdClear, 1'b1, "CLEAR with parity failing");
      if (limit < 2) begin
        command(k, CmdInject, 1'b0, "INJECT back", limit);
      end else begin
        write_ok(win(k, win_reg_e'(limit)), (limit == 2) ? power_code(2.0) : current_code(80.0));
      end
      wait_cycles(NumLasers + 5);
      clear_now(k);
    end
  end

  // Two limits flipped, one restored by a write
  command(laser(3), CmdInject, 1'b0, "INJECT", 0);
  command(laser(3), CmdInject, 1'b0, "INJECT", 3);
  write_ok(win(laser(3), WinPowerTrip), power_code(8.0));
  wait_cycles(NumLasers + 5);
  command(laser(3), CmdClear, 1'b1, "CLEAR with one limit still failing");
  write_ok(win(laser(3), WinCurrentMax), current_code(80.0));
  wait_cycles(3);
  clear_now(laser(3));

  // TEST in every state, and repeated
  command(laser(4), CmdTest, 1'b0, "TEST in OFF");
  command(laser(4), CmdTest, 1'b0, "TEST in FAULT");
  clear_now(laser(4));
  read_all_registers();
endtask

// =============================================================================
// Limits, samples and counters
// =============================================================================

task automatic test_limits();
  int k;
  @(posedge clk_i);
  setup_block(0);
  k = laser(3);

  // Samples at and around every limit
  set_limits(k, 2000, 1500, 500, 3000);
  write_ok(AddrLowCount, 1);
  bring_on(k);
  foreach (limit_probe[i]) begin
    drive_sample(k, KindPower, limit_probe[i]);
    drive_sample(k, KindCurrent, limit_probe[i] + 1000);
    wait_cycles(2);
    reg_read(win(k, WinSamples), data_scratch);
    read_status(k, data_scratch);
    if (data_scratch[1:0] == StateFault) begin
      clear_now(k);
      bring_on(k);
    end
  end

  // Limits at zero and at full scale
  command(k, CmdDisable, 1'b0, "DISABLE");
  set_limits(k, AdcMax, AdcMax, 0, AdcMax);
  bring_on(k);
  drive_sample(k, KindPower, AdcMax);
  drive_sample(k, KindPower, 0);
  drive_sample(k, KindCurrent, AdcMax);
  expect_state(k, StateOn, "samples at full scale");
  read_all_registers();
endtask

int               limit_probe[10] = '{0, 499, 500, 501, 1499, 1500, 1501, 1999, 2000, 2001};
logic [DataW-1:0] data_scratch;

task automatic test_samples();
  @(posedge clk_i);
  setup_block(0);
  for (int k = 0; k < NumLasers; k += 2) enable_now(k);
  wait_cycles(2 * TickCycles);

  // Error flags, out-of-range lasers and gaps from the sequencer
  comp_enable       = 1'b1;
  seq_mode          = SeqRandom;
  seq_gap_percent   = 30;
  seq_error_percent = 10;
  seq_range_percent = 10;
  wait_cycles(3000);
  seq_mode = SeqBurst;
  wait_cycles(3000);
  seq_mode = SeqRoundRobin;
  seq_gap_percent = 0;
  wait_cycles(3000);
  seq_mode = SeqStop;
  wait_cycles(8);

  // An error-flagged over-limit sample goes no further
  drive_sample(laser(0), KindPower, AdcMax, 1'b1);
  expect_state(laser(0), StateOn, "error-flagged sample");
  if (NumLasers < 64) drive_sample(63, KindPower, AdcMax);
  read_all_registers();
  expect_true(seq_sent > 0, "no samples sent");
endtask

task automatic test_counters();
  logic [DataW-1:0] data;
  @(posedge clk_i);
  setup_block(0);

  // 65,536 error-flagged samples, one a cycle: ERROR_COUNT holds at 0xFFFF
  seq_mode          = SeqRandom;
  seq_error_percent = 100;
  wait_cycles(65536 + 16);
  seq_mode = SeqStop;
  wait_cycles(8);
  read_expect(AddrErrorCount, 32'hFFFF, '1, "ERROR_COUNT saturated");
  write_ok(AddrErrorCount, 32'h1234);
  read_expect(AddrErrorCount, 0, '1, "ERROR_COUNT cleared");

  // The same for out-of-range lasers and DROP_COUNT
  if (NumLasers < 64) begin
    seq_mode          = SeqRandom;
    seq_error_percent = 0;
    seq_range_percent = 100;
    wait_cycles(65536 + 16);
    seq_mode = SeqStop;
    wait_cycles(8);
    read_expect(AddrDropCount, 32'hFFFF, '1, "DROP_COUNT saturated");
  end else begin
    expect_true(1'b1, "no laser numbers out of range at 64 lasers");
  end

  // 65,536 warnings, one a cycle, from a laser running above POWER_WARN
  bring_on(laser(1));
  @(posedge clk_i);
  for (longint c = cycle + 2; c < cycle + 2 + 65536 + 8; c++) begin
    plan_sample(c, laser(1), KindPower, power_code(7.5));
  end
  wait_cycles(65536 + 20);
  read_expect(AddrWarnCount, 32'hFFFF, '1, "WARN_COUNT saturated");
  command(laser(1), CmdDisable, 1'b0, "DISABLE");

  // 65,536 entries into FAULT: each CLEAR of a faulted laser is accepted at
  // edge 4 of an over-power sample, so the laser stays in FAULT and enters
  // it again
  command(laser(2), CmdTest, 1'b0, "TEST");
  @(posedge clk_i);
  begin
    longint start;
    start = cycle + 6;
    for (int i = 0; i < 65536 + 4; i++) begin
      plan_sample(start + 2 * i - 3, laser(2), KindPower, power_code(9.5));
    end
    for (int i = 0; i < 65536 + 4; i++) begin
      reg_write(win(laser(2), WinCommand), cmd_word(CmdClear), scratch_error, start + 2 * i - 1);
    end
  end
  wait_cycles(8);
  read_expect(AddrFaultCount, 32'hFFFF, '1, "FAULT_COUNT saturated");
  expect_state(laser(2), StateFault, "CLEAR at edge 4 of each sample");

  // A clearing write meets an increment
  for (int offset = -2; offset <= 2; offset++) begin
    @(posedge clk_i);
    plan_sample(cycle + 6 + offset, laser(0), KindPower, 1, 1'b1);
    reg_write(AddrErrorCount, 0, scratch_error, cycle + 6);
    wait_cycles(4);
    reg_read(AddrErrorCount, data);
  end
  read_all_registers();
endtask

bit scratch_error;

// Samples both out of range and error-flagged, back to back with samples that
// are only one of the two. Every laser number at or above NumLasers is used,
// the multiples of NumLasers among them, at full scale, while laser 0 is ON.
task automatic test_drop_error();
  int     both;
  int     dropped;
  int     flagged;
  int     outside;
  longint start;
  @(posedge clk_i);
  setup_block(0);
  bring_on(laser(0));
  write_ok(AddrErrorCount, 0);
  write_ok(AddrDropCount, 0);

  both    = 0;
  dropped = 0;
  flagged = 0;
  outside = NumLasers;
  @(posedge clk_i);
  start = cycle + 2;
  for (int i = 0; i < 2 * (64 - NumLasers); i++) begin
    case (i % 4)
      0, 1: begin
        plan_sample(start + i, outside, i[2] ^ i[0], AdcMax, 1'b1);
        outside = (outside == 63) ? NumLasers : outside + 1;
        both++;
      end
      2: begin
        plan_sample(start + i, outside, i[2], AdcMax);
        outside = (outside == 63) ? NumLasers : outside + 1;
        dropped++;
      end
      default: begin
        plan_sample(start + i, laser(0), i[2], AdcMax, 1'b1);
        flagged++;
      end
    endcase
  end
  while (cycle < start + 2 * (64 - NumLasers) + 4) @(posedge clk_i);
  expect_state(laser(0), StateOn, "out-of-range and error-flagged samples");

  // Counts of the model, then the block's against them
  expect_true(!u_sb.suspended, "scoreboard running");
  expect_true(u_sb.register_value(AddrDropCount) == both + dropped,
              $sformatf("model DROP_COUNT %0d, %0d samples out of range of which %0d error-flagged",
                        u_sb.register_value(AddrDropCount), both + dropped, both));
  expect_true(u_sb.register_value(AddrErrorCount) == flagged,
              $sformatf("model ERROR_COUNT %0d, %0d error-flagged samples in range",
                        u_sb.register_value(AddrErrorCount), flagged));
  read_expect(AddrDropCount, u_sb.register_value(AddrDropCount), '1, "DROP_COUNT");
  read_expect(AddrErrorCount, u_sb.register_value(AddrErrorCount), '1, "ERROR_COUNT");
  read_all_registers();
endtask

// =============================================================================
// Events, interrupt and the first-fault record
// =============================================================================

task automatic test_events();
  int k;
  @(posedge clk_i);
  setup_block(0);
  k = laser(4);
  write_ok(AddrIrqEnable, 32'h3F);

  // WARN event, count and interrupt
  bring_on(k);
  drive_sample(k, KindPower, power_code(7.5));
  wait_cycles(3);
  expect_true(irq_o === 1'b1, "irq_o low with a WARN event enabled");
  read_expect(AddrWarnCount, 1, '1, "WARN_COUNT");
  read_expect(AddrIrqPending, 32'h20, '1, "IRQ_PENDING warn");
  write_ok(AddrWarnEventsLo, 32'hFFFF_FFFF);
  write_ok(AddrWarnEventsHi, 32'hFFFF_FFFF);
  wait_cycles(2);
  expect_true(irq_o === 1'b0, "irq_o high after the WARN event cleared");

  // FAULT event with the interrupt disabled, then enabled
  write_ok(AddrIrqEnable, 32'h0);
  command(k, CmdTest, 1'b0, "TEST");
  wait_cycles(3);
  expect_true(irq_o === 1'b0, "irq_o high with the FAULT event disabled");
  write_ok(AddrIrqEnable, 32'h10);
  wait_cycles(2);
  expect_true(irq_o === 1'b1, "irq_o low with the FAULT event enabled");

  // Clearing writes in the cycles around a new FAULT event and WARN event
  for (int offset = -2; offset <= 2; offset++) begin
    longint e;
    clear_now(k);
    bring_on(k);
    @(posedge clk_i);
    e = cycle + 8;
    plan_sample(e - 4, k, KindPower, power_code(9.5));
    reg_write(AddrFaultEventsLo, 32'hFFFF_FFFF, scratch_error, e - 1 + offset);
    wait_cycles(3);
    read_all_registers();
    clear_now(k);
    bring_on(k);
    @(posedge clk_i);
    e = cycle + 8;
    plan_sample(e - 4, k, KindPower, power_code(7.5));
    reg_write(AddrWarnEventsLo, 32'hFFFF_FFFF, scratch_error, e - 1 + offset);
    reg_write(AddrWarnCount, 32'h0, scratch_error);
    wait_cycles(3);
    read_all_registers();
  end
  write_ok(AddrEvents, 32'h8);

  // A global rise ranks before a laser cause of the same edge
  write_ok(AddrEvents, 32'h8);
  clear_now(k);
  @(posedge clk_i);
  interlock_pulse(cycle + 5, 0.5, 0.3);
  command(k, CmdTest, 1'b0, "TEST", 0, cycle + 7);
  wait_cycles(6);
  read_expect(AddrFirstFault, 32'h8000_9100, '1, "FIRST_FAULT of the interlock");
  clear_global_now(1'b0);
  write_ok(AddrEvents, 32'hF);
  clear_now(k);

  // Global events
  write_ok(AddrIrqEnable, 32'h0F);
  interlock_short();
  read_expect(AddrEvents, 32'h9, '1, "INTERLOCK and FIRST events");
  write_ok(AddrEvents, 32'h1);
  clear_global_now(1'b0);
  read_expect(AddrEvents, 32'h8, '1, "INTERLOCK event cleared");
  write_ok(AddrEvents, 32'h8);
  read_expect(AddrEvents, 32'h0, '1, "FIRST event cleared");
  wait_cycles(2);
  expect_true(irq_o === 1'b0, "irq_o high with nothing pending");
  read_all_registers();
endtask

task automatic test_first();
  longint e;
  @(posedge clk_i);
  setup_block(0);
  if (NumLasers < 6) begin
    expect_true(1'b1, "needs six lasers");
    return;
  end
  for (int k = 0; k < 6; k++) enable_now(k);
  wait_cycles(2 * TickCycles + 2);

  // One edge: a trip of laser 4, a sample of laser 2 and a TEST of laser 3.
  // Laser 2 ranks first, with its sample.
  @(posedge clk_i);
  e = cycle + 10;
  trip_pulse(4, e - 3, 0.5, 0.3);
  plan_sample(e - 3, 2, KindPower, power_code(9.7));
  command(3, CmdTest, 1'b0, "TEST", 0, e - 1);
  wait_cycles(4);
  read_expect(AddrFirstFault, 32'h8001_0002, '1, "FIRST_FAULT of laser 2");
  read_expect(AddrFirstSample, power_code(9.7), '1, "FIRST_SAMPLE");
  read_expect(AddrEvents, 32'h8, '1, "FIRST event");

  // A later fault leaves the record, until FIRST is cleared
  command(5, CmdTest, 1'b0, "TEST");
  wait_cycles(3);
  read_expect(AddrFirstFault, 32'h8001_0002, '1, "record kept");
  write_ok(AddrEvents, 32'h8);
  command(0, CmdTest, 1'b0, "TEST");
  wait_cycles(3);
  read_expect(AddrFirstFault, 32'h8000_6000, '1, "record of TEST of laser 0");

  // A fault captured in the cycle of the clearing write
  for (int offset = -2; offset <= 2; offset++) begin
    clear_now(1);
    @(posedge clk_i);
    e = cycle + 8;
    plan_sample(e - 3 + offset, 1, KindCurrent, current_code(95.0));
    write_ok(AddrEvents, 32'h8);
    reg_write(AddrEvents, 32'h8, scratch_error, e);
    wait_cycles(4);
    read_all_registers();
  end
endtask

// =============================================================================
// Sample timeout
// =============================================================================

task automatic test_timeout();
  int k;
  @(posedge clk_i);
  setup_block(0);
  k = laser(1);

  // Samples keep the laser ON, silence faults it
  write_ok(AddrSampleTimeout, 50);
  bring_on(k);
  for (int i = 0; i < 12; i++) begin
    drive_sample(k, KindPower, power_code(5.0));
    wait_cycles(30);
  end
  expect_state(k, StateOn, "samples within the period");
  for (int i = 0; i < 8; i++) begin
    drive_sample(k, KindCurrent, current_code(50.0));
    wait_cycles(20);
  end
  expect_causes(k, cause_bit(4), "CURRENT samples only");
  clear_now(k);

  // Error-flagged POWER samples do not count
  bring_on(k);
  for (int i = 0; i < 8; i++) begin
    drive_sample(k, KindPower, power_code(5.0), 1'b1);
    wait_cycles(20);
  end
  expect_state(k, StateFault, "error-flagged samples only");
  clear_now(k);

  // Lowered period, and a period of zero
  write_ok(AddrSampleTimeout, 5000);
  bring_on(k);
  wait_cycles(200);
  write_ok(AddrSampleTimeout, 20);
  wait_cycles(60);
  expect_state(k, StateFault, "lowered period");
  clear_now(k);
  write_ok(AddrSampleTimeout, 0);
  enable_now(k);
  wait_cycles(10);
  expect_state(k, StateFault, "period of zero");
  write_ok(AddrSampleTimeout, 100000);
  clear_now(k);
  read_all_registers();
endtask

// =============================================================================
// Sample timeout period to the cycle
// =============================================================================

// laser_en_o of laser k high in the cycle that the edge closes and low in
// the next one, seen at falling edges away from the edge itself
task automatic watch_fall(int k, longint edge_cycle, string what);
  @(negedge clk_i);
  while (cycle < edge_cycle) begin
    if (laser_en_o[k] !== 1'b1) begin
      fail($sformatf("%s: laser_en_o[%0d] low in cycle %0d, before the period end closing cycle %0d",
                     what, k, cycle, edge_cycle));
      return;
    end
    @(negedge clk_i);
  end
  expect_true(laser_en_o[k] === 1'b1, $sformatf("%s: laser_en_o[%0d] low in cycle %0d", what, k,
                                                 cycle));
  @(negedge clk_i);
  expect_true(laser_en_o[k] === 1'b0, $sformatf("%s: laser_en_o[%0d] high in cycle %0d, after the period end",
                                                 what, k, cycle));
endtask

// ENABLE with its setup phase in cycle enable_setup and no samples after it.
// The laser is armed at the first period end from the ENABLE on and latches
// NO_SAMPLE at the next. STATUS is read with its setup phase in the cycle
// that the latching edge closes (state running) or in the one after it
// (FAULT with NO_SAMPLE).
task automatic silent_periods(int k, longint enable_setup, longint period_ends[$], bit read_after,
                              string what);
  longint           fall;
  logic [DataW-1:0] status;
  bit               error;
  fall = -1;
  command(k, CmdEnable, 1'b0, what, 0, enable_setup);
  foreach (period_ends[i]) begin
    if (period_ends[i] >= enable_setup + 2) begin
      fall = period_ends[i + 1];
      break;
    end
  end
  note($sformatf("%s: ENABLE at edge %0d, NO_SAMPLE expected at the edge closing cycle %0d", what,
                 enable_setup + 1, fall));
  fork
    watch_fall(k, fall, what);
    apb_access(1'b0, win(k, WinStatus), '0, 4'h0, status, error, read_after ? fall + 1 : fall);
  join
  if (read_after) begin
    expect_true(status[1:0] == StateFault && status[24:16] == cause_bit(4),
                $sformatf("%s: STATUS %08h read after the period end, expected FAULT with NO_SAMPLE",
                          what, status));
  end else begin
    expect_true(status[0] == 1'b1 && status[24:16] == '0,
                $sformatf("%s: STATUS %08h read at the period end, expected STARTING or ON", what,
                          status));
  end
  wait_cycles(4);
  expect_causes(k, cause_bit(4), what);
  clear_now(k);
endtask

task automatic test_timeout_period();
  int               k;
  int               period;
  int               lowered;
  longint           r;
  longint           f;
  longint           lowered_write;
  longint           ends[$];
  @(posedge clk_i);
  k       = laser(3);
  period  = 64;
  lowered = 40;

  // From a reset at a known cycle the counter runs with the reset period
  // until SAMPLE_TIMEOUT is written, well inside the first period
  reset_block(3, r);
  f = first_cycle;
  unlock();
  write_ok(AddrSettle, 0);
  set_normal_limits(k);
  write_expect(AddrSampleTimeout, period, 1'b0, "SAMPLE_TIMEOUT", f + 40);
  for (int j = 1; j <= 40; j++) ends.push_back(f + j * period - 1);

  // Enabled after two, five and nine silent periods
  silent_periods(k, ends[1] + 10, ends, 1'b0, "NO_SAMPLE at period end 4");
  silent_periods(k, ends[4] + 33, ends, 1'b1, "NO_SAMPLE at period end 7");
  silent_periods(k, ends[8] + 50, ends, 1'b0, "NO_SAMPLE at period end 11");

  // A lowered SAMPLE_TIMEOUT ends the running period at the first edge
  // where the count has reached it, here 50 cycles into the period
  lowered_write = ends[13] + 50 - 2;
  write_expect(AddrSampleTimeout, lowered, 1'b0, "lowered SAMPLE_TIMEOUT", lowered_write);
  ends.delete();
  for (int j = 0; j <= 40; j++) ends.push_back(lowered_write + 2 + j * lowered);
  silent_periods(k, ends[0] + 5, ends, 1'b1, "NO_SAMPLE at period end 2 after the lowered one");
  silent_periods(k, ends[4] + 20, ends, 1'b0, "NO_SAMPLE at period end 6 after the lowered one");
  silent_periods(k, ends[9] + 38, ends, 1'b1, "NO_SAMPLE at period end 11 after the lowered one");
  read_all_registers();
endtask
