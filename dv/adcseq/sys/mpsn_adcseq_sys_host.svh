// =============================================================================
// mpsn_adcseq_sys_host.svh : APB master and the three blocks' registers
// =============================================================================

// =============================================================================
// Register addresses
// =============================================================================

localparam logic [AddrW-1:0] SeqId         = 13'h000;
localparam logic [AddrW-1:0] SeqCtrl       = 13'h010;
localparam logic [AddrW-1:0] SeqStatus     = 13'h014;
localparam logic [AddrW-1:0] SeqScanCtrl   = 13'h020;
localparam logic [AddrW-1:0] SeqScanLength = 13'h024;
localparam logic [AddrW-1:0] SeqScanPeriod = 13'h028;
localparam logic [AddrW-1:0] SeqSettle     = 13'h030;
localparam logic [AddrW-1:0] SeqEvents     = 13'h040;
localparam logic [AddrW-1:0] SeqTimeouts   = 13'h060;
localparam logic [AddrW-1:0] SeqSpurious   = 13'h064;
localparam logic [AddrW-1:0] SeqOverruns   = 13'h068;
localparam logic [AddrW-1:0] SeqParity     = 13'h06C;
localparam logic [AddrW-1:0] SeqLockErrors = 13'h070;
localparam logic [AddrW-1:0] SeqScanErrors = 13'h074;
localparam logic [AddrW-1:0] SeqConvMax    = 13'h084;
localparam logic [AddrW-1:0] SeqScanList   = 13'h200;
localparam logic [AddrW-1:0] SeqRoute      = 13'h400;

localparam logic [AddrW-1:0] LockId          = 13'h000;
localparam logic [AddrW-1:0] LockCtrl        = 13'h008;
localparam logic [AddrW-1:0] LockSlotCycles  = 13'h00C;
localparam logic [AddrW-1:0] LockStatus      = 13'h014;
localparam logic [AddrW-1:0] LockLockedLo    = 13'h030;
localparam logic [AddrW-1:0] LockRspDropped  = 13'h040;
localparam logic [AddrW-1:0] LockRspFlagged  = 13'h044;
localparam logic [AddrW-1:0] LockAdcTimeouts = 13'h048;
localparam logic [AddrW-1:0] LockMotion0     = 13'h118;
localparam int               LockWinCfg      = 'h00;
localparam int               LockWinSweep    = 'h0C;
localparam int               LockWinCommand  = 'h14;
localparam int               LockWinState    = 'h18;

localparam logic [AddrW-1:0] SafeId          = 13'h000;
localparam logic [AddrW-1:0] SafeLock        = 13'h008;
localparam logic [AddrW-1:0] SafeTimeout     = 13'h014;
localparam logic [AddrW-1:0] SafeFirstFault  = 13'h060;
localparam logic [AddrW-1:0] SafeFaultCount  = 13'h070;
localparam logic [AddrW-1:0] SafeErrorCount  = 13'h078;
localparam int               SafeWinTrip     = 'h00;
localparam int               SafeWinWarn     = 'h04;
localparam int               SafeWinLow      = 'h08;
localparam int               SafeWinCurrent  = 'h0C;
localparam int               SafeWinStatus   = 'h14;
localparam int               SafeWinCommand  = 'h1C;

localparam int FailLimitReset = 4;

function automatic logic [AddrW-1:0] lock_window(int c, int offset);
  return AddrW'('h400 + 'h40 * c + offset);
endfunction

function automatic logic [AddrW-1:0] safe_window(int k, int offset);
  return AddrW'('h800 + 'h20 * k + offset);
endfunction

// Route entry: ENABLE, CONV, MUX, AVG
function automatic logic [DataW-1:0] route_word(int conv, int mux, int avg = 0);
  return DataW'(1) | (DataW'(conv) << 4) | (DataW'(mux) << 8) | (DataW'(avg) << 16);
endfunction

// =============================================================================
// APB master
// =============================================================================

// The next values are driven at the falling edge, clear of the blocks' edges
logic [2:0]       apb_sel_next     = '0;
logic             apb_enable_next  = 1'b0;
logic             apb_write_next   = 1'b0;
logic [AddrW-1:0] apb_addr_next    = '0;
logic [DataW-1:0] apb_wdata_next   = '0;
logic [3:0]       apb_strb_next    = '0;

initial begin
  psel    = '0;
  penable = 1'b0;
  pwrite  = 1'b0;
  paddr   = '0;
  pwdata  = '0;
  pstrb   = '0;
  pprot   = '0;
end

always @(negedge clk_i) begin
  psel    = apb_sel_next;
  penable = apb_enable_next;
  pwrite  = apb_write_next;
  paddr   = apb_addr_next;
  pwdata  = apb_wdata_next;
  pstrb   = apb_strb_next;
end

function automatic bit block_ready(block_e block);
  case (block)
    BlockSeq:  return seq_pready === 1'b1;
    BlockLock: return lock_pready === 1'b1;
    default:   return safe_pready === 1'b1;
  endcase
endfunction

// One access, called at a clock edge
task automatic apb_access(block_e block, bit write, logic [AddrW-1:0] addr,
                          logic [DataW-1:0] wdata, output logic [DataW-1:0] rdata,
                          output bit error);
  int waits;

  // Setup phase
  apb_sel_next    = 3'(1 << int'(block));
  apb_enable_next = 1'b0;
  apb_write_next  = write;
  apb_addr_next   = addr;
  apb_wdata_next  = write ? wdata : DataW'($urandom);
  apb_strb_next   = write ? 4'hF : 4'h0;
  @(posedge clk_i);

  // Access phase
  apb_enable_next = 1'b1;
  waits           = 0;
  forever begin
    @(posedge clk_i);
    if (block_ready(block)) break;
    waits++;
    if (waits > 64) fail($sformatf("APB access to block %0d at %03h never completed", block, addr));
  end
  case (block)
    BlockSeq: begin
      rdata = seq_prdata;
      error = seq_pslverr === 1'b1;
    end
    BlockLock: begin
      rdata = lock_prdata;
      error = lock_pslverr === 1'b1;
    end
    default: begin
      rdata = safe_prdata;
      error = safe_pslverr === 1'b1;
    end
  endcase
  apb_sel_next    = '0;
  apb_enable_next = 1'b0;
  apb_write_next  = 1'b0;
endtask

task automatic write_ok(block_e block, logic [AddrW-1:0] addr, logic [DataW-1:0] data,
                        string what);
  logic [DataW-1:0] rdata;
  bit               error;
  apb_access(block, 1'b1, addr, data, rdata, error);
  expect_true(!error, $sformatf("%s: write of %08h to %03h of block %0d refused", what, data,
                                addr, block));
endtask

task automatic read_reg(block_e block, logic [AddrW-1:0] addr, output logic [DataW-1:0] data);
  bit error;
  apb_access(block, 1'b0, addr, '0, data, error);
  expect_true(!error, $sformatf("read of %03h of block %0d refused", addr, block));
endtask

task automatic expect_reg(block_e block, logic [AddrW-1:0] addr, logic [DataW-1:0] want,
                          logic [DataW-1:0] mask, string what);
  logic [DataW-1:0] data;
  read_reg(block, addr, data);
  expect_true((data & mask) == (want & mask),
              $sformatf("%s: %03h of block %0d read %08h, expected %08h under mask %08h", what,
                        addr, block, data, want, mask));
endtask

// Polls a register until its masked value is want
task automatic wait_reg(block_e block, logic [AddrW-1:0] addr, logic [DataW-1:0] mask,
                        logic [DataW-1:0] want, longint limit, string what);
  logic [DataW-1:0] data;
  longint           start;
  start = cycle;
  forever begin
    read_reg(block, addr, data);
    if ((data & mask) == want) break;
    if (cycle - start > limit) begin
      fail($sformatf("%s: %03h of block %0d reads %08h after %0d cycles, waiting for %08h under %08h",
                     what, addr, block, data, limit, want, mask));
    end
    repeat (32) @(posedge clk_i);
  end
  checks++;
endtask

task automatic wait_locked(logic [NumChannels-1:0] channels, longint limit, string what);
  longint start;
  start = cycle;
  while ((locked_o & channels) !== channels) begin
    if (cycle - start > limit) begin
      fail($sformatf("%s: locked_o %b after %0d cycles", what, locked_o, limit));
    end
    @(posedge clk_i);
  end
  checks++;
endtask

// =============================================================================
// Set-up of the three blocks
// =============================================================================

task automatic check_ids();
  expect_reg(BlockSeq, SeqId, 32'h4153_0103, '1, "sequencer ID");
  expect_reg(BlockLock, LockId, 32'h574C_0103, '1, "lock controller ID");
  expect_reg(BlockSafe, SafeId, 32'h4C53_0103, '1, "safety monitor ID");
endtask

// Routes by converter, a scan of every laser's POWER and CURRENT
task automatic setup_sequencer();
  logic [DataW-1:0] data;
  wait_reg(BlockSeq, SeqStatus, 32'h3, 32'h1, 400, "calibration table initialized");
  for (int k = 0; k < NumConv; k++) begin
    write_ok(BlockSeq, SeqConvMax + AddrW'(8 * k), DataW'(ConvMax), "CONV_MAX");
  end
  for (int c = 0; c < NumChannels; c++) begin
    write_ok(BlockSeq, SeqRoute + AddrW'(4 * c), route_word(chan_conv(c), MuxRingBase + c),
             "lock route");
  end
  for (int k = 0; k < NumLasers; k++) begin
    write_ok(BlockSeq, SeqRoute + AddrW'(4 * (64 + k)), route_word(laser_conv(k), MuxPowerBase + k),
             "POWER route");
    write_ok(BlockSeq, SeqRoute + AddrW'(4 * (128 + k)),
             route_word(laser_conv(k), MuxCurrentBase + k), "CURRENT route");
  end
  for (int c = 0; c < NumChannels; c++) begin
    expect_reg(BlockSeq, SeqRoute + AddrW'(4 * c), route_word(chan_conv(c), MuxRingBase + c),
               32'h8003_3F71, "lock route read back with good parity");
  end
  for (int i = 0; i < 2 * NumLasers; i++) begin
    write_ok(BlockSeq, SeqScanList + AddrW'(4 * i), DataW'(i / 2) | (DataW'(i % 2) << 8),
             "scan entry");
  end
  write_ok(BlockSeq, SeqScanLength, DataW'(2 * NumLasers), "SCAN_LENGTH");
  write_ok(BlockSeq, SeqScanPeriod, DataW'(ScanPeriod), "SCAN_PERIOD");
  write_ok(BlockSeq, SeqSettle, DataW'(seq_settle), "SETTLE");
  write_ok(BlockSeq, SeqCtrl, 32'h1, "CTRL.RUN");
  write_ok(BlockSeq, SeqScanCtrl, 32'h1, "SCAN_CTRL.RUN");
  read_reg(BlockSeq, SeqStatus, data);
  expect_true(data[1] == 1'b0 && data[23:16] == 8'h00,
              $sformatf("sequencer STATUS %08h after start", data));
endtask

// Limits around the lasers' operating point, then every laser ON
task automatic setup_safety();
  write_ok(BlockSafe, SafeLock, 32'h5AFE_4C53, "key");
  write_ok(BlockSafe, SafeTimeout, DataW'(SampleTimeout), "SAMPLE_TIMEOUT");
  for (int k = 0; k < NumLasers; k++) begin
    write_ok(BlockSafe, safe_window(k, SafeWinTrip), DataW'(power_code(8.0)), "POWER_TRIP");
    write_ok(BlockSafe, safe_window(k, SafeWinWarn), DataW'(power_code(7.0)), "POWER_WARN");
    write_ok(BlockSafe, safe_window(k, SafeWinLow), DataW'(power_code(2.0)), "POWER_LOW");
    write_ok(BlockSafe, safe_window(k, SafeWinCurrent), DataW'(current_code(80.0)),
             "CURRENT_MAX");
  end
  for (int k = 0; k < NumLasers; k++) begin
    write_ok(BlockSafe, safe_window(k, SafeWinCommand), 32'h1, "ENABLE");
  end
  for (int k = 0; k < NumLasers; k++) begin
    wait_reg(BlockSafe, safe_window(k, SafeWinStatus), 32'h01FF_0003, 32'h0000_0003,
             20 * TickCycles + 4 * ScanPeriod, $sformatf("laser %0d ON", k));
  end
endtask

// Fast moves to the sweep start, a sweep around each resonance
task automatic setup_lock();
  wait_reg(BlockLock, LockStatus, 32'h400, 32'h400, 400, "contexts initialized");
  write_ok(BlockLock, LockSlotCycles, DataW'(SlotCycles), "SLOT_CYCLES");
  write_ok(BlockLock, LockMotion0, 32'h1000_0040, "profile 0 MOTION");
  for (int c = 0; c < NumChannels; c++) begin
    int low;
    int high;
    low  = int'(ring_point[c]) - SweepHalf;
    high = int'(ring_point[c]) + SweepHalf;
    write_ok(BlockLock, lock_window(c, LockWinCfg), 32'h0, "CFG");
    write_ok(BlockLock, lock_window(c, LockWinSweep), {16'(high), 16'(low)}, "SWEEP");
  end
  write_ok(BlockLock, LockCtrl, 32'h1, "controller RUN");
  for (int c = 0; c < NumChannels; c++) begin
    write_ok(BlockLock, lock_window(c, LockWinCommand), 32'h1, "ENABLE");
  end
endtask

// =============================================================================
// State of the three blocks
// =============================================================================

task automatic check_no_faults(string when);
  expect_reg(BlockSeq, SeqStatus, 32'h0, 32'h00FF_0000, {when, ": no converter FAILED"});
  expect_reg(BlockSeq, SeqEvents, 32'h0, 32'h001F_FFFF, {when, ": no sequencer event"});
  expect_reg(BlockSeq, SeqTimeouts, 32'h0, 32'hFFFF, {when, ": TIMEOUTS"});
  expect_reg(BlockSeq, SeqSpurious, 32'h0, 32'hFFFF, {when, ": SPURIOUS_ENDS"});
  expect_reg(BlockSeq, SeqOverruns, 32'h0, 32'hFFFF, {when, ": OVERRUNS"});
  expect_reg(BlockSeq, SeqParity, 32'h0, 32'hFFFF, {when, ": PARITY_ERRORS"});
  expect_reg(BlockSeq, SeqLockErrors, 32'h0, 32'hFFFF, {when, ": LOCK_ERRORS"});
  expect_reg(BlockSeq, SeqScanErrors, 32'h0, 32'hFFFF, {when, ": SCAN_ERRORS"});
  expect_reg(BlockLock, LockAdcTimeouts, 32'h0, '1, {when, ": ADC_TIMEOUTS"});
  expect_reg(BlockLock, LockRspFlagged, 32'h0, '1, {when, ": RSP_FLAGGED"});
  expect_reg(BlockLock, LockRspDropped, 32'h0, '1, {when, ": RSP_DROPPED"});
  expect_reg(BlockSafe, SafeErrorCount, 32'h0, 32'hFFFF, {when, ": safety ERROR_COUNT"});
  expect_true(fault_o === 1'b0, {when, ": fault_o high"});
endtask

task automatic check_healthy_start();
  check_no_faults("channels locked");
  expect_reg(BlockLock, LockLockedLo, DataW'({NumChannels{1'b1}}), '1, "LOCKED_LO");
  for (int c = 0; c < NumChannels; c++) begin
    expect_reg(BlockLock, lock_window(c, LockWinState), 32'h5, 32'hF,
               $sformatf("channel %0d LOCKED", c));
  end
  for (int k = 0; k < NumLasers; k++) begin
    expect_reg(BlockSafe, safe_window(k, SafeWinStatus), 32'h3, 32'h01FF_0003,
               $sformatf("laser %0d ON with no cause", k));
  end
  expect_true(laser_en_o === '1, $sformatf("laser_en_o %b with every laser ON", laser_en_o));
  expect_true(lock_errors == 0 && safe_errors == 0,
              $sformatf("%0d lock and %0d safety error results with every converter running",
                        lock_errors, safe_errors));
endtask

task automatic check_healthy_end();
  logic [DataW-1:0] data;
  read_reg(BlockSeq, SeqStatus, data);
  expect_true(data[23:16] == 8'(1 << StopConv),
              $sformatf("STATUS.FAILED %02h at the end, only converter %0d stopped", data[23:16],
                        StopConv));
  read_reg(BlockSeq, SeqEvents, data);
  expect_true((data[7:0] & ~8'(1 << StopConv)) == 0 && (data[15:8] & ~8'(1 << StopConv)) == 0,
              $sformatf("EVENTS %06h names a converter that did not stop", data));
  expect_reg(BlockSeq, SeqSpurious, 32'h0, 32'hFFFF, "SPURIOUS_ENDS with no end of conversion");
  expect_reg(BlockSeq, SeqParity, 32'h0, 32'hFFFF, "PARITY_ERRORS");
  read_reg(BlockSeq, SeqLockErrors, data);
  expect_true(data[15:0] != 0, "LOCK_ERRORS zero though channel 3's requests failed");
  read_reg(BlockSeq, SeqScanErrors, data);
  expect_true(data[15:0] != 0, "SCAN_ERRORS zero though lasers 4 and 5 were scanned");
  for (int c = 0; c < NumChannels; c++) begin
    if (chan_conv(c) != StopConv) begin
      expect_reg(BlockLock, lock_window(c, LockWinState), 32'h5, 32'hF,
                 $sformatf("channel %0d still LOCKED", c));
    end
  end
  for (int k = 0; k < NumLasers; k++) begin
    if (laser_conv(k) != StopConv) begin
      expect_reg(BlockSafe, safe_window(k, SafeWinStatus), 32'h3, 32'h01FF_0003,
                 $sformatf("laser %0d still ON with no cause", k));
    end
  end
endtask
