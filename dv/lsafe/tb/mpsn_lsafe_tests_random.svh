// =============================================================================
// mpsn_lsafe_tests_random.svh : Random samples, commands, limits and inputs
// =============================================================================

int enable_falls;
int fault_rises;

always @(posedge clk_i) begin
  for (int k = 0; k < NumLasers; k++) begin
    if (laser_en_o[k] === 1'b0 && last_enable[k] === 1'b1) enable_falls++;
  end
  if (fault_o === 1'b1 && last_fault === 1'b0) fault_rises++;
  last_enable <= laser_en_o;
  last_fault  <= fault_o;
end

logic [NumLasers-1:0] last_enable;
logic                 last_fault;

// Now and then a period short enough for a stopped sequencer to miss
function automatic int random_timeout();
  return ($urandom_range(2) == 0) ? 40 + $urandom_range(100) : 300 + $urandom_range(2000);
endfunction

// Mostly SELF, so that a source of scope ALL does not hold the array for long
function automatic logic [DataW-1:0] random_config();
  int scope;
  scope = $urandom_range(9);
  return DataW'((scope < 7) ? ScopeSelf : (scope < 9) ? ScopeGroup : ScopeAll) |
         DataW'($urandom_range(3) << 4);
endfunction

// A laser in the state as the model holds it, or any laser if none is. The
// model only steers the stimulus here.
function automatic int pick_laser(state_e state);
  int found[$];
  for (int k = 0; k < NumLasers; k++) begin
    if (u_sb.laser_state(k) == state) found.push_back(k);
  end
  if (found.size() == 0) return $urandom_range(NumLasers - 1);
  return found[$urandom_range(found.size() - 1)];
endfunction

// Clears every fault now and then, so that lasers run again
task automatic random_recover();
  bit error;
  reg_write(AddrGlobalCmd, 1, error);
  for (int k = 0; k < NumLasers; k++) begin
    if (u_sb.laser_state(k) == StateFault) begin
      if (u_sb.laser_flipped(k)) random_limits(k);
      reg_write(win(k, WinCommand), cmd_word(CmdClear), error);
    end
  end
endtask

// A limit set near the operating point, now and then one that is not
// consistent or that a drifting laser will cross
task automatic random_limits(int k);
  int trip;
  int warn;
  int low;
  trip = power_code(6.5 + 0.5 * $urandom_range(6));
  warn = trip - $urandom_range(power_code(1.0));
  low  = power_code(1.0 + 0.5 * $urandom_range(6));
  if ($urandom_range(9) == 0) low = warn + $urandom_range(3);
  reg_write(win(k, WinPowerTrip), trip, scratch_error);
  reg_write(win(k, WinPowerWarn), warn, scratch_error);
  reg_write(win(k, WinPowerLow), low, scratch_error);
  reg_write(win(k, WinCurrentMax), current_code(60.0 + 5.0 * $urandom_range(8)), scratch_error);
endtask

// A width that ends the pulse before 85 % of its cycle
function automatic real pulse_width(real start);
  return 0.02 + (0.83 - start) * real'($urandom_range(100)) / 100.0;
endfunction

task automatic random_laser_mode(int k);
  case ($urandom_range(5))
    0: laser_set(k, 5.0, 50.0);
    1: laser_set(k, 5.0, 50.0, LaserDrift, 0.0005 * ($urandom_range(4) - 2));
    2: laser_set(k, 5.0, 50.0, LaserRunaway);
    3: laser_set(k, 5.0, 50.0, LaserDead);
    4: laser_step(k, 0.5 * ($urandom_range(8) - 4));
    default: laser_set(k, 3.0 + 0.5 * $urandom_range(6), 40.0 + $urandom_range(20));
  endcase
endtask

task automatic test_random(int count);
  logic [DataW-1:0] data;
  bit               error;
  real              start;
  @(posedge clk_i);
  setup_block($urandom_range(3), random_timeout());
  write_ok(AddrIrqEnable, $urandom_range(63));
  for (int k = 0; k < NumLasers; k++) begin
    write_ok(win(k, WinConfig), random_config());
    comp_bounce[k] = ($urandom_range(3) == 0) ? $urandom_range(4, 1) : 0;
  end
  comp_enable     = 1'b1;
  seq_mode        = SeqRandom;
  seq_gap_percent = 10;

  for (int op = 0; op < count; op++) begin
    int k;
    k = $urandom_range(NumLasers - 1);

    // The sequencer changes its pattern now and then
    if (op % 200 == 0) begin
      seq_mode          = seq_mode_e'($urandom_range(3));
      seq_gap_percent   = $urandom_range(3) * 20;
      seq_error_percent = $urandom_range(2) * 5;
      seq_range_percent = $urandom_range(2) * 5;
    end

    case ($urandom_range(99)) inside
      [0:24]:  reg_write(win(pick_laser(StateOff), WinCommand), cmd_word(CmdEnable), error);
      [25:31]: reg_write(win(k, WinCommand), cmd_word(CmdDisable), error);
      [32:44]: reg_write(win(pick_laser(StateFault), WinCommand), cmd_word(CmdClear), error);
      [45:46]: reg_write(win(k, WinCommand), cmd_word(CmdTest), error);
      47:    reg_write(win(k, WinCommand), cmd_word(CmdInject, $urandom_range(3)), error);
      [48:55]: random_limits(k);
      [56:58]: reg_write(win(k, WinConfig), ($urandom_range(19) == 0) ? 32'h3 : random_config(), error);
      [59:72]: begin
        if ($urandom_range(1)) apb_access(1'b0, GlobalAddrs[$urandom_range(25)], '0, 4'h0, data, error);
        else apb_access(1'b0, win(k, win_reg_e'($urandom_range(7))), '0, 4'h0, data, error);
      end
      [73:76]: begin
        @(posedge clk_i);
        start = 0.2 + 0.05 * $urandom_range(6);
        trip_pulse(k, cycle + $urandom_range(4, 1), start, pulse_width(start));
      end
      77:    begin
        @(posedge clk_i);
        start = 0.2 + 0.05 * $urandom_range(6);
        interlock_pulse(cycle + $urandom_range(4, 1), start, pulse_width(start));
      end
      [78:80]: reg_write(AddrGlobalCmd, 1, error);
      [81:83]: random_laser_mode(k);
      [84:85]: reg_write(GlobalAddrs[$urandom_range(14, 11)], $urandom, error);
      86:    reg_write(GlobalAddrs[$urandom_range(25, 22)], 0, error);
      87:    reg_write(AddrLock, ($urandom_range(3) == 0) ? 32'h0 : KeyValue, error);
      88:    begin
        if ($urandom_range(1)) reg_write(AddrTripCount, $urandom_range(3), error);
        else reg_write(AddrLowCount, $urandom_range(4), error);
      end
      89:    reg_write(AddrSettle, $urandom_range(3), error);
      90:    reg_write(AddrSampleTimeout, random_timeout(), error);
      91:    plan_sample(cycle + 2, k, $urandom_range(1), $urandom_range(AdcMax));
      92:    apb_access(1'b1, ApbAddrW'($urandom), $urandom, 4'($urandom), data, error);
      default: wait_cycles($urandom_range(20));
    endcase
    if (op % 50 == 0) begin
      // Back to an open lock, so that the protected steps keep happening
      reg_write(AddrLock, KeyValue, error);
    end
    if (op % 2000 == 1999) begin
      random_recover();
    end
  end
  seq_mode = SeqStop;
  wait_cycles(20);
  read_all_registers();
  reg_read(AddrFaultCount, data);
  note($sformatf("random: %0d operations, %0d samples, %0d laser_en_o falls, %0d fault_o rises",
                 count, seq_sent, enable_falls, fault_rises));
  expect_true(u_sb.compared_reads > count / 20 && u_sb.compared_writes > count / 4,
              "the scoreboard compared too few accesses");
endtask
