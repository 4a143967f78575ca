// =============================================================================
// mpsn_lsafe_tests_clocks.svh : Resets, stopped clocks and clock faults
// =============================================================================

// =============================================================================
// Clock and reset steps
// =============================================================================

localparam real RefFast = 8.888;
localparam real RefSlow = 40.0;

// Stops clk_i after its next falling edge, so that it stays low
// The generator may have begun its next period, so the stop is taken at the
// falling edge after clk_run drops
task automatic stop_clk();
  clk_run = 1'b0;
  @(negedge clk_i);
endtask

task automatic start_clk();
  clk_run = 1'b1;
  @(posedge clk_i);
endtask

task automatic stop_ref();
  ref_run = 1'b0;
  @(negedge ref_clk_i);
endtask

task automatic start_ref();
  ref_run = 1'b1;
endtask

// Asserts rst_ni at 40 % of the next cycle and releases it at 40 % of the
// cycle low_cycles later, which is cycle r. The block leaves reset in r + 3.
task automatic reset_block(int low_cycles, output longint release_cycle);
  @(posedge clk_i);
  #(0.4 * clk_period);
  rst_ni = 1'b0;
  repeat (low_cycles) @(posedge clk_i);
  #(0.4 * clk_period);
  rst_ni        = 1'b1;
  release_cycle = cycle;
  first_cycle   = cycle + 3;
  @(posedge clk_i);
endtask

// Every laser_en_o low and fault_o high, sampled now
function automatic bit all_off_and_fault();
  return laser_en_o === '0 && fault_o === 1'b1;
endfunction

// Polls GLOBAL_FAULT after a CLEAR_GLOBAL accepted at edge accepted. A read
// returns its setup cycle, so the fall is bounded by the first setup cycle
// that reads CLOCK low.
task automatic clock_fall_watch(longint accepted);
  logic [DataW-1:0] data;
  longint           setup;
  forever begin
    setup = cycle + 1;
    reg_read(AddrGlobalFault, data);
    if (data[1] == 1'b0 || cycle - accepted > 200) break;
  end
  note($sformatf("CLOCK read low in cycle %0d after CLEAR_GLOBAL, bound 4 clk_i and 4 ref_clk_i cycles (%0d)",
                 setup - accepted, 4 + int'($ceil(4.0 * ref_period / clk_period))));
  expect_true(data[1] == 1'b0 && setup - accepted <= 4 + int'($ceil(4.0 * ref_period / clk_period)) + 1,
              "CLOCK did not fall within 4 ref_clk_i and 4 clk_i cycles of CLEAR_GLOBAL");
endtask

// EVENTS CLOCK after a CLOCK fault, with IRQ_PENDING and irq_o following
// IRQ_ENABLE bit 1, then cleared by its W1C write
task automatic clock_event_check(string what);
  read_expect(AddrEvents, 32'h2, 32'h2, {what, ": EVENTS CLOCK"});
  read_expect(AddrIrqPending, 32'h0, 32'h3F, {what, ": IRQ_PENDING with IRQ_ENABLE zero"});
  wait_cycles(2);
  expect_true(irq_o === 1'b0, {what, ": irq_o high with IRQ_ENABLE zero"});
  write_ok(AddrIrqEnable, 32'h2);
  read_expect(AddrIrqPending, 32'h2, 32'h3F, {what, ": IRQ_PENDING CLOCK"});
  wait_cycles(2);
  expect_true(irq_o === 1'b1, {what, ": irq_o low with the CLOCK event enabled"});
  write_ok(AddrEvents, 32'h2);
  read_expect(AddrEvents, 32'h0, 32'h2, {what, ": EVENTS CLOCK after its clearing write"});
  read_expect(AddrIrqPending, 32'h0, 32'h3F, {what, ": IRQ_PENDING after the clearing write"});
  wait_cycles(2);
  expect_true(irq_o === 1'b0, {what, ": irq_o high after the CLOCK event cleared"});
  write_ok(AddrIrqEnable, 32'h0);
endtask

// =============================================================================
// Reset in mid-traffic
// =============================================================================

bit traffic_on;

bit traffic_done = 1'b1;

task automatic apb_traffic();
  logic [DataW-1:0] data;
  bit               error;
  traffic_done = 1'b0;
  while (traffic_on) begin
    int k;
    k = $urandom_range(NumLasers - 1);
    case ($urandom_range(5))
      0: apb_access(1'b0, GlobalAddrs[$urandom_range(25)], '0, 4'h0, data, error);
      1: apb_access(1'b0, win(k, win_reg_e'($urandom_range(7))), '0, 4'h0, data, error);
      2: apb_access(1'b1, win(k, WinCommand), cmd_word(CmdEnable), 4'hF, data, error);
      3: apb_access(1'b1, win(k, WinCommand), cmd_word(CmdClear), 4'hF, data, error);
      4: apb_access(1'b1, AddrLock, KeyValue, 4'hF, data, error);
      default: apb_access(1'b1, win(k, WinPowerWarn), power_code(7.0), 4'hF, data, error);
    endcase
  end
  traffic_done = 1'b1;
endtask

task automatic test_reset_mid();
  longint           r;
  logic [DataW-1:0] data;
  bit               error;
  @(posedge clk_i);

  for (int round = 0; round < 6; round++) begin
    setup_block(0);
    for (int k = 0; k < NumLasers; k++) enable_now(k);
    comp_enable     = 1'b1;
    seq_mode        = SeqRandom;
    seq_gap_percent = 20;

    // Traffic on both ports, then a reset while it runs. In even rounds an
    // APB access is in flight through the reset.
    traffic_on = 1'b1;
    fork
      apb_traffic();
    join_none
    wait_cycles(100 + 37 * round);
    if (round % 2 == 1) begin
      traffic_on = 1'b0;
      wait (traffic_done);
    end
    @(posedge clk_i);
    #(0.4 * clk_period);
    rst_ni = 1'b0;
    @(posedge clk_i);
    expect_true(laser_en_o === '0 && pready_o === 1'b0, "laser_en_o or pready_o high in reset");
    traffic_on = 1'b0;
    repeat (4 + round % 3) @(posedge clk_i);
    #(0.4 * clk_period);
    rst_ni      = 1'b1;
    r           = cycle;
    first_cycle = r + 3;
    @(posedge clk_i);
    wait (traffic_done);
    @(posedge clk_i);

    // First access in the first cycle out of reset, or with its setup
    // phase in the last cycle of reset
    if (round % 2 == 0) begin
      read_expect(AddrId, 32'h4C53_0103, '1, "ID after the access through reset");
    end else if (round % 4 == 1) begin
      apb_access(1'b0, AddrId, '0, 4'h0, data, error, r + 3);
      expect_true(data == 32'h4C53_0103 && !error, "ID read in the first cycle after reset");
    end else begin
      apb_access(1'b0, AddrTripCount, '0, 4'h0, data, error, r + 2);
      expect_true(data == 1 && !error, "TRIP_COUNT read with its setup phase in reset");
    end
    expect_true(laser_en_o === '0, "laser_en_o high after reset");
    seq_mode = SeqStop;
    read_expect(AddrErrorCount, 0, '1, "ERROR_COUNT after reset");
    wait_cycles(4);
  end

  // A trip line and the interlock low as reset ends latch their causes
  trip_hold(laser(1), 1'b1);
  interlock_hold(1'b1);
  reset_block(4, r);
  wait_cycles(8);
  trip_hold(laser(1), 1'b0);
  interlock_hold(1'b0);
  wait_cycles(8);
  expect_causes(laser(1), cause_bit(3), "trip low through reset");
  read_expect(AddrGlobalFault, 32'h1, '1, "interlock open through reset");
  read_all_registers();
endtask


// =============================================================================
// Reset of each domain alone
// =============================================================================

task automatic test_reset_domains();
  longint           r;
  longint           start;
  longint           seen;
  logic [DataW-1:0] data;
  real              stop_time;
  real              high_time;
  @(posedge clk_i);

  // Reference domain held in reset by a stopped ref_clk_i: the core domain
  // runs and latches REF_CLOCK after REF_LIMIT cycles
  u_sb.suspend("ref_clk_i, then clk_i, stopped through a reset", 1'b1);
  stop_ref();
  reset_block(3, r);
  seen = -1;
  while (cycle < r + 3 + 128 + 40) begin
    reg_read(AddrGlobalFault, data);
    if (data[2] && seen < 0) seen = cycle;
  end
  note($sformatf("REF_CLOCK latched %0d cycles after the core domain left reset, REF_LIMIT 128",
                 seen - (r + 3)));
  expect_true(seen >= r + 3 + 128 - 2 && seen <= r + 3 + 128 + 8,
              "REF_CLOCK not latched REF_LIMIT cycles after the core domain left reset");
  expect_true(data[10] === 1'b1, "REF_CLOCK not live with ref_clk_i stopped");
  expect_true(fault_o === 1'b1, "fault_o low with REF_CLOCK latched");
  unlock();
  write_expect(AddrGlobalCmd, 1, 1'b1, "CLEAR_GLOBAL with REF_CLOCK live");
  start_ref();
  wait_cycles(60);
  read_expect(AddrGlobalFault, 32'h4, '1, "REF_CLOCK latched, not live");
  write_expect(AddrGlobalCmd, 1, 1'b0, "CLEAR_GLOBAL after ref_clk_i runs");
  read_expect(AddrGlobalFault, 32'h0, '1, "REF_CLOCK cleared");

  // Core domain held in reset by a stopped clk_i: the reference domain runs
  // and its CLOCK latch raises fault_o through the gate
  stop_clk();
  stop_time = $realtime;
  #(0.3 * clk_period);
  rst_ni = 1'b0;
  #(5 * ref_period);
  rst_ni = 1'b1;
  high_time = -1.0;
  while ($realtime - stop_time < 100 * ref_period) begin
    #(0.25 * ref_period);
    if (fault_o === 1'b1 && high_time < 0.0) high_time = $realtime;
    expect_true(laser_en_o === '0, "laser_en_o high with clk_i stopped in reset");
  end
  note($sformatf("fault_o rose %.1f reference cycles after clk_i stopped, CLK_LIMIT 64 and 3 reset edges",
                 (high_time - stop_time) / ref_period));
  expect_true(high_time > 0.0 && high_time - stop_time <= (64 + 4 + 5 + 3) * ref_period,
              "fault_o not high with clk_i stopped in reset");
  start_clk();
  wait_cycles(8);
  read_expect(AddrGlobalFault, 32'h2, 32'h2, "CLOCK latched after clk_i restarts");
  clock_event_check("clk_i stopped through a reset");
  wait_cycles(200);
  unlock();
  write_expect(AddrGlobalCmd, 1, 1'b0, "CLEAR_GLOBAL after clk_i runs");
  clock_fall_watch(cycle);

  // Both clocks running: the scoreboard takes over again
  u_sb.release_at_reset();
  reset_block(3, r);
  wait_cycles(4);
  setup_block(0);
  bring_on(laser(0));
  read_all_registers();
endtask

// =============================================================================
// CLOCK and REF_CLOCK with CLEAR_GLOBAL
// =============================================================================

task automatic test_clock_faults();
  longint           r;
  longint           start;
  logic [DataW-1:0] data;
  logic [DataW-1:0] gf_before;
  logic [DataW-1:0] gf_after;
  bit               error;
  @(posedge clk_i);
  setup_block(0);

  // clk_i slowed to a third: the watches stay quiet and the scoreboard runs
  clk_period = 3.0 * 2.222;
  for (int k = 0; k < NumLasers; k++) enable_now(k);
  wait_cycles(2 * TickCycles + 2);
  trip_short(laser(1));
  drive_sample(laser(2), KindPower, power_code(9.0));
  read_expect(AddrGlobalFault, 32'h0, '1, "GLOBAL_FAULT with clk_i slowed");
  clk_period = 2.222;
  wait_cycles(4);
  clear_now(laser(1));
  clear_now(laser(2));
  enable_now(laser(1));
  enable_now(laser(2));
  wait_cycles(2 * TickCycles + 2);

  // REF_CLOCK: ref_clk_i stops, every laser off, CLEAR_GLOBAL refused while live
  u_sb.suspend("ref_clk_i stopped");
  stop_ref();
  wait_cycles(128 + 12);
  expect_true(all_off_and_fault(), "lasers on or fault_o low with ref_clk_i stopped");
  read_expect(AddrGlobalFault, 32'h404, 32'h404, "REF_CLOCK latched and live");
  write_expect(AddrGlobalCmd, 1, 1'b1, "CLEAR_GLOBAL with REF_CLOCK live");
  for (int k = 0; k < NumLasers; k++) expect_causes(k, cause_bit(8), "GLOBAL from REF_CLOCK");
  command(0, CmdClear, 1'b0, "CLEAR of GLOBAL with REF_CLOCK latched");
  command(0, CmdEnable, 1'b1, "ENABLE with REF_CLOCK latched");
  start_ref();
  wait_cycles(40);
  write_expect(AddrGlobalCmd, 1, 1'b0, "CLEAR_GLOBAL after ref_clk_i runs");
  command(0, CmdEnable, 1'b0, "ENABLE after CLEAR_GLOBAL");

  // CLOCK: clk_i stops, the latch turns every laser off and raises fault_o
  write_ok(AddrEvents, 32'hF);
  read_expect(AddrEvents, 32'h0, 32'h7, "EVENTS cleared before clk_i stops");
  wait_cycles(2 * TickCycles + 2);
  stop_clk();
  #((64 + 8) * ref_period);
  expect_true(all_off_and_fault(), "lasers on or fault_o low with clk_i stopped");
  start_clk();
  reg_read(AddrGlobalFault, gf_before);
  apb_access(1'b1, AddrGlobalCmd, 1, 4'hF, data, error);
  reg_read(AddrGlobalFault, gf_after);
  if (gf_before[9] && gf_after[9]) expect_true(error, "CLEAR_GLOBAL accepted with CLOCK live");
  if (!gf_before[9] && !gf_after[9]) expect_true(!error, "CLEAR_GLOBAL refused with CLOCK not live");
  wait_cycles(200);
  read_expect(AddrGlobalFault, 32'h0, 32'h700, "CLOCK not live after clk_i runs");
  clock_event_check("clk_i stopped");
  reg_read(AddrGlobalFault, data);
  if (data[1]) begin
    write_expect(AddrGlobalCmd, 1, 1'b0, "CLEAR_GLOBAL after clk_i runs");
    command(1 % NumLasers, CmdClear, 1'b0, "CLEAR of GLOBAL");
    command(1 % NumLasers, CmdEnable, 1'b1, "ENABLE before CLOCK falls");
    clock_fall_watch(cycle - 4);
  end
  command(1 % NumLasers, CmdClear, 1'b0, "CLEAR of GLOBAL");
  command(1 % NumLasers, CmdEnable, 1'b0, "ENABLE after CLOCK falls");

  // clk_i slowed twentyfold: a toggle level lasts longer than CLK_LIMIT
  // reference cycles, so the CLOCK latch turns every laser off
  wait_cycles(2 * TickCycles + 2);
  clk_period = 20.0 * 2.222;
  #((64 + 16) * ref_period);
  expect_true(laser_en_o === '0 && fault_o === 1'b1,
              "lasers on or fault_o low with clk_i slowed twentyfold");
  clk_period = 2.222;

  // Watch limits of zero act as one, below what the running clocks need
  wait_cycles(200);
  write_expect(AddrGlobalCmd, 1, 1'b0, "CLEAR_GLOBAL after clk_i runs at full speed");
  clock_fall_watch(cycle);
  read_expect(AddrGlobalFault, 32'h0, 32'h707, "GLOBAL_FAULT before the watch limits of zero");
  write_ok(AddrRefLimit, 0);
  wait_cycles(20);
  read_expect(AddrGlobalFault, 32'h4, 32'h4, "REF_CLOCK with REF_LIMIT zero");
  write_ok(AddrRefLimit, 128);
  write_ok(AddrClkLimit, 0);
  #(40 * ref_period);
  read_expect(AddrGlobalFault, 32'h2, 32'h2, "CLOCK with CLK_LIMIT zero");

  // Both clocks running again: reset, and the scoreboard takes over
  reset_block(3, r);
  wait_cycles(4);
  setup_block(0);
  bring_on(laser(2));
  read_all_registers();
endtask
