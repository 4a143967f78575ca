// =============================================================================
// mpsn_lsafe_tb_host.svh : APB master and register steps
// =============================================================================

// =============================================================================
// APB master
// =============================================================================

int apb_worst_waits;
int apb_accesses;
bit apb_trace = $test$plusargs("apb_trace");

// The master sets the values of the next cycle, and they are driven at the
// falling edge. Two nonblocking writes of one port in one time step, from
// the end of one access and the start of the next, were seen to land out of
// order in Verilator.
logic                apb_sel_next;
logic                apb_enable_next;
logic                apb_write_next;
logic [ApbAddrW-1:0] apb_addr_next;
logic [DataW-1:0]    apb_wdata_next;
logic [3:0]          apb_strb_next;
logic [2:0]          apb_prot_next;

initial begin
  apb_sel_next    = 1'b0;
  apb_enable_next = 1'b0;
  apb_write_next  = 1'b0;
  apb_addr_next   = '0;
  apb_wdata_next  = '0;
  apb_strb_next   = '0;
  apb_prot_next   = '0;
end

always @(negedge clk_i) begin
  psel_i    = apb_sel_next;
  penable_i = apb_enable_next;
  pwrite_i  = apb_write_next;
  paddr_i   = apb_addr_next;
  pwdata_i  = apb_wdata_next;
  pstrb_i   = apb_strb_next;
  pprot_i   = apb_prot_next;
end

// One access. With setup_cycle, the setup phase is that cycle. Every call
// comes at a clock edge, after an @(posedge clk_i).
task automatic apb_access(input bit write, input logic [ApbAddrW-1:0] addr,
                          input logic [DataW-1:0] wdata, input logic [3:0] strb,
                          output logic [DataW-1:0] rdata, output bit error,
                          input longint setup_cycle = -1);
  int waits;
  if (setup_cycle >= 0) begin
    if (cycle > setup_cycle - 1) begin
      fail($sformatf("APB access asked to start in cycle %0d, already past", setup_cycle));
    end
    while (cycle < setup_cycle - 1) @(posedge clk_i);
  end

  // Setup phase
  apb_sel_next    = 1'b1;
  apb_enable_next = 1'b0;
  apb_write_next  = write;
  apb_addr_next   = addr;
  apb_wdata_next  = write ? wdata : DataW'($urandom);
  apb_strb_next   = write ? strb : 4'h0;
  apb_prot_next   = 3'($urandom);
  @(posedge clk_i);

  // Access phase
  apb_enable_next = 1'b1;
  waits = 0;
  forever begin
    @(posedge clk_i);
    if (pready_o === 1'b1) break;
    waits++;
    if (waits > 64) begin
      fail($sformatf("APB access to %03h never completed", addr));
      break;
    end
  end
  rdata           = prdata_o;
  error           = pslverr_o === 1'b1;
  apb_sel_next    = 1'b0;
  apb_enable_next = 1'b0;
  apb_write_next  = 1'b0;
  apb_wdata_next  = DataW'($urandom);
  apb_accesses++;
  if (waits > apb_worst_waits) apb_worst_waits = waits;
  if (apb_trace) begin
    $display("TRACE   [%0d] APB %s %03h %08h error %b waits %0d", cycle, write ? "write" : "read ",
             addr, write ? wdata : rdata, error, waits);
  end
endtask

// Port activity at every edge of a window of cycles, for debugging
longint trace_from = -1;
longint trace_to   = -1;

initial begin
  void'($value$plusargs("TRACE_FROM=%d", trace_from));
  void'($value$plusargs("TRACE_TO=%d", trace_to));
end

always @(posedge clk_i) begin
  if (cycle >= trace_from && cycle <= trace_to) begin
    $display("TRACE   [%0d] %t apb %b%b%b %03h ready %b error %b sample %b/%0d en %h fault %b irq %b",
             cycle, $realtime, psel_i, penable_i, pwrite_i, paddr_i, pready_o, pslverr_o,
             sample_valid_i, sample_laser_i, laser_en_o, fault_o, irq_o);
  end
end

task automatic reg_write(logic [ApbAddrW-1:0] addr, logic [DataW-1:0] data, output bit error,
                         input longint setup_cycle = -1);
  logic [DataW-1:0] rdata;
  apb_access(1'b1, addr, data, 4'hF, rdata, error, setup_cycle);
endtask

task automatic reg_read(logic [ApbAddrW-1:0] addr, output logic [DataW-1:0] data,
                        input longint setup_cycle = -1);
  bit error;
  apb_access(1'b0, addr, '0, 4'h0, data, error, setup_cycle);
endtask

// A write whose outcome the test knows from the specification
task automatic write_expect(logic [ApbAddrW-1:0] addr, logic [DataW-1:0] data, bit refused,
                            string what, input longint setup_cycle = -1);
  bit error;
  reg_write(addr, data, error, setup_cycle);
  expect_true(error == refused, $sformatf("%s: write of %08h to %03h %s", what, data, addr,
                                          error ? "refused" : "accepted"));
endtask

task automatic write_ok(logic [ApbAddrW-1:0] addr, logic [DataW-1:0] data);
  write_expect(addr, data, 1'b0, "write");
endtask

task automatic read_expect(logic [ApbAddrW-1:0] addr, logic [DataW-1:0] want,
                           logic [DataW-1:0] mask, string what);
  logic [DataW-1:0] data;
  reg_read(addr, data);
  expect_true((data & mask) === (want & mask),
              $sformatf("%s: %03h read %08h, expected %08h under mask %08h", what, addr, data,
                        want, mask));
endtask

// =============================================================================
// Register steps
// =============================================================================

function automatic logic [ApbAddrW-1:0] win(int k, win_reg_e r);
  return WindowBase + ApbAddrW'(k * WindowStride) + ApbAddrW'(int'(r) * 4);
endfunction

function automatic logic [DataW-1:0] cmd_word(cmd_e code, int limit = 0);
  return DataW'(code) | (DataW'(limit) << 4);
endfunction

task automatic unlock();
  write_ok(AddrLock, KeyValue);
endtask

task automatic relock();
  write_ok(AddrLock, 32'h0);
endtask

task automatic set_limits(int k, int trip, int warn, int low, int current);
  write_ok(win(k, WinPowerTrip), trip);
  write_ok(win(k, WinPowerWarn), warn);
  write_ok(win(k, WinPowerLow), low);
  write_ok(win(k, WinCurrentMax), current);
endtask

// Limits around the model's operating point (5 mW, 50 mA)
task automatic set_normal_limits(int k);
  set_limits(k, power_code(8.0), power_code(7.0), power_code(2.0), current_code(80.0));
endtask

task automatic command(int k, cmd_e code, bit refused, string what, int limit = 0,
                       longint setup_cycle = -1);
  write_expect(win(k, WinCommand), cmd_word(code, limit), refused, what, setup_cycle);
endtask

task automatic read_status(int k, output logic [DataW-1:0] status);
  reg_read(win(k, WinStatus), status);
endtask

task automatic expect_state(int k, state_e state, string what);
  logic [DataW-1:0] status;
  read_status(k, status);
  expect_true(status[1:0] == state, $sformatf("%s: laser %0d in state %0d, expected %0d", what,
                                              k, status[1:0], state));
endtask

task automatic expect_causes(int k, causes_t causes, string what);
  logic [DataW-1:0] status;
  read_status(k, status);
  expect_true(status[24:16] == causes, $sformatf("%s: laser %0d causes %09b, expected %09b",
                                                 what, k, status[24:16], causes));
endtask

// Polls STATUS until the laser reaches the state
task automatic wait_state(int k, state_e state, int limit, string what);
  logic [DataW-1:0] status;
  longint           start;
  start = cycle;
  forever begin
    read_status(k, status);
    if (status[1:0] == state) break;
    if (cycle - start > limit) begin
      fail($sformatf("%s: laser %0d still in state %0d after %0d cycles", what, k, status[1:0],
                     limit));
      break;
    end
  end
  checks++;
endtask

// Unlocked, short timers, and limits that a laser at its operating point meets
task automatic setup_block(int settle = 1, int timeout = 100000);
  unlock();
  write_ok(AddrSettle, settle);
  write_ok(AddrSampleTimeout, timeout);
  for (int k = 0; k < NumLasers; k++) set_normal_limits(k);
endtask

// Enables a laser and waits for ON
task automatic bring_on(int k);
  command(k, CmdEnable, 1'b0, "ENABLE");
  wait_state(k, StateOn, (256 + 2) * TickCycles, "settle");
endtask

task automatic wait_cycles(int count);
  repeat (count) @(posedge clk_i);
endtask

task automatic wait_out_of_reset();
  while (rst_ni !== 1'b1) @(posedge clk_i);
  repeat (4) @(posedge clk_i);
endtask

// A sample of the model's present reading
function automatic int power_now(int k);
  return power_code(laser_power[k]);
endfunction
