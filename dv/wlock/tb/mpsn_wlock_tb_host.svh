// =============================================================================
// mpsn_wlock_tb_host.svh : APB driver and channel steps
// =============================================================================

// =============================================================================
// APB driver
// =============================================================================

bit          apb_busy;
int          apb_wait_limit = 4000;
bit          apb_window_bound;
int unsigned apb_global_worst;
int unsigned apb_window_worst;
int unsigned apb_window_count;
int unsigned apb_refusals;

// One access. With start_at, the access phase starts in that cycle, and the
// call must come at a clock edge. The access itself runs in apb_agent, so a
// simulator that inlines every task at every call copies only this wrapper.
bit                  apb_request;
bit                  apb_answer;
bit                  apb_req_write;
logic [ApbAddrW-1:0] apb_req_addr;
logic [DataW-1:0]    apb_req_wdata;
logic [3:0]          apb_req_strb;
longint              apb_req_start;
logic [DataW-1:0]    apb_ans_rdata;
bit                  apb_ans_error;

task automatic apb_transfer(input bit write, input logic [ApbAddrW-1:0] addr,
                            input logic [DataW-1:0] wdata, input logic [3:0] strb,
                            output logic [DataW-1:0] rdata, output bit error,
                            input longint start_at = -1);
  while (apb_busy) begin
    @(posedge clk_i);
  end
  apb_busy      = 1'b1;
  apb_req_write = write;
  apb_req_addr  = addr;
  apb_req_wdata = wdata;
  apb_req_strb  = strb;
  apb_req_start = start_at;
  apb_answer    = 1'b0;
  apb_request   = 1'b1;
  wait (apb_answer);
  rdata    = apb_ans_rdata;
  error    = apb_ans_error;
  apb_busy = 1'b0;
endtask

task automatic apb_run(input bit write, input logic [ApbAddrW-1:0] addr,
                       input logic [DataW-1:0] wdata, input logic [3:0] strb,
                       output logic [DataW-1:0] rdata, output bit error, input longint start_at);
  int               waits;
  bit               expect_error;
  longint           access_cycle;
  area_e            area;
  int               index;
  int               offset;
  logic [DataW-1:0] want;
  logic [DataW-1:0] mask;
  bit               first_window;
  if (start_at >= 0) begin
    if (cycle > start_at - 2) begin
      fail($sformatf("APB access asked to start in cycle %0d, already past", start_at));
    end
    while (cycle < start_at - 2) begin
      @(posedge clk_i);
    end
  end else begin
    @(posedge clk_i);
  end

  // Setup phase
  psel_i    <= 1'b1;
  penable_i <= 1'b0;
  pwrite_i  <= write;
  paddr_i   <= addr;
  pwdata_i  <= write ? wdata : DataW'($urandom);
  pstrb_i   <= write ? strb : 4'h0;
  pprot_i   <= 3'($urandom);
  @(posedge clk_i);

  // Access phase
  penable_i    <= 1'b1;
  access_cycle = cycle + 1;
  expect_error = refused(write, addr, wdata, strb);
  area         = area_of(addr, index, offset);
  first_window = window_after_reset;
  waits        = 0;
  forever begin
    @(posedge clk_i);
    if (pready_o === 1'b1) begin
      break;
    end
    waits++;
    if (waits >= apb_wait_limit) begin
      fail($sformatf("APB access to %04h never completed", addr));
      break;
    end
  end
  rdata = prdata_o;
  error = pslverr_o;
  psel_i    <= 1'b0;
  penable_i <= 1'b0;
  pwrite_i  <= 1'b0;
  pwdata_i  <= DataW'($urandom);

  // Outcome
  if (error !== expect_error) begin
    fail($sformatf("APB %s of %04h (data %08h, strobes %h) ended with pslverr %0b, expected %0b",
                   write ? "write" : "read", addr, wdata, strb, error, expect_error));
  end
  if (error) begin
    apb_refusals++;
    if (!write && rdata !== '0) begin
      fail($sformatf("refused read of %04h returned %08h, not zero", addr, rdata));
    end
  end else if (write) begin
    mirror_write(addr, wdata, access_cycle);
  end else if (mirror_value(addr, want, mask)) begin
    if ((rdata & mask) !== (want & mask)) begin
      fail($sformatf("read of %04h returned %08h, expected %08h under mask %08h", addr, rdata,
                     want, mask));
    end
  end

  // Wait states
  if (expect_error && waits != 0) begin
    fail($sformatf("refused access to %04h took %0d wait states", addr, waits));
  end
  if (area inside {AreaGlobal, AreaProfile, AreaEvent}) begin
    if (waits > apb_global_worst) begin
      apb_global_worst = waits;
    end
    if (waits != 0) begin
      fail($sformatf("access to %04h took %0d wait states, the register answers at once", addr,
                     waits));
    end
  end else if (area == AreaWindow) begin
    apb_window_count++;
    if (!first_window && waits > apb_window_worst) begin
      apb_window_worst = waits;
    end
    if (apb_window_bound && waits > WindowWait + (first_window ? NumChannels : 0)) begin
      fail($sformatf("window access to %04h took %0d wait states, bound %0d", addr, waits,
                     WindowWait + (first_window ? NumChannels : 0)));
    end
    window_after_reset = 1'b0;
  end
endtask

initial begin : apb_agent
  forever begin
    wait (apb_request);
    apb_request = 1'b0;
    apb_run(apb_req_write, apb_req_addr, apb_req_wdata, apb_req_strb, apb_ans_rdata,
            apb_ans_error, apb_req_start);
    apb_answer = 1'b1;
  end
end

task automatic write_reg(logic [ApbAddrW-1:0] addr, logic [DataW-1:0] data);
  logic [DataW-1:0] rdata;
  bit               error;
  apb_transfer(1'b1, addr, data, 4'hF, rdata, error);
endtask

task automatic read_reg(logic [ApbAddrW-1:0] addr, output logic [DataW-1:0] data);
  bit error;
  apb_transfer(1'b0, addr, '0, 4'h0, data, error);
endtask

task automatic expect_reg(logic [ApbAddrW-1:0] addr, logic [DataW-1:0] want,
                          logic [DataW-1:0] mask, string what);
  logic [DataW-1:0] data;
  read_reg(addr, data);
  if ((data & mask) !== (want & mask)) begin
    fail($sformatf("%s: %04h read %08h, expected %08h under mask %08h", what, addr, data, want,
                   mask));
  end
endtask

// =============================================================================
// Channel steps
// =============================================================================

typedef struct {
  int mode;
  int resume;
  int asker;
  int reason;
  bit token;
  bit hold_command;
  bit hold_taken;
  int cause;
  bit minus;
  int reacq_run;
} state_view_t;

function automatic string mode_name(int mode);
  case (mode)
    0:       return "OFF";
    1:       return "QUEUED";
    2:       return "MOVE";
    3:       return "SWEEP";
    4:       return "LOCKING";
    5:       return "LOCKED";
    6:       return "HOLD";
    7:       return "MANUAL";
    8:       return "FAULT";
    default: return $sformatf("mode %0d", mode);
  endcase
endfunction

task automatic read_state(int c, output state_view_t view);
  logic [DataW-1:0] data;
  read_reg(window_addr(c, WinStatus), data);
  view.mode         = int'(data[3:0]);
  view.resume       = int'(data[7:4]);
  view.asker        = int'(data[11:8]);
  view.reason       = int'(data[14:12]);
  view.token        = data[15];
  view.hold_command = data[16];
  view.hold_taken   = data[17];
  view.cause        = int'(data[19:18]);
  view.minus        = data[20];
  view.reacq_run    = int'(data[31:24]);
endtask

task automatic expect_mode(int c, int mode, string what);
  state_view_t view;
  read_state(c, view);
  if (view.mode != mode) begin
    fail($sformatf("%s: channel %0d in %s, expected %s", what, c, mode_name(view.mode),
                   mode_name(mode)));
  end
endtask

// Polls are spread at random, so that they meet the slots and events of a
// channel at every offset rather than at one.
task automatic poll_gap();
  repeat ($urandom_range(mirror_slot_cycles, 3 * mirror_slot_cycles)) @(posedge clk_i);
endtask

task automatic wait_mode(int c, int mode, longint limit, string what);
  state_view_t view;
  longint      start;
  start = cycle;
  forever begin
    read_state(c, view);
    if (view.mode == mode) begin
      break;
    end
    if (cycle - start > limit) begin
      fail($sformatf("%s: channel %0d still in %s after %0d cycles, waiting for %s", what, c,
                     mode_name(view.mode), limit, mode_name(mode)));
      break;
    end
    poll_gap();
  end
endtask

task automatic wait_locked(int c, longint limit, string what);
  longint start;
  start = cycle;
  while (locked_o[c] !== 1'b1) begin
    if (cycle - start > limit) begin
      fail($sformatf("%s: channel %0d not LOCKED after %0d cycles", what, c, limit));
      break;
    end
    @(posedge clk_i);
  end
endtask

task automatic send_command(int c, cmd_e command);
  write_reg(window_addr(c, WinCommand), DataW'(command));
endtask

task automatic wait_cycles(longint count);
  repeat (count) @(posedge clk_i);
endtask

function automatic longint frame_cycles();
  return longint'(NumChannels) * longint'(mirror_slot_cycles);
endfunction

// Cycles of one update of the reset profile, 2N(B+K) frames
function automatic longint update_cycles();
  return 40 * frame_cycles();
endfunction

task automatic wait_frames(real count);
  repeat ($rtoi(count * real'(frame_cycles()))) @(posedge clk_i);
endtask

task automatic wait_init();
  logic [DataW-1:0] data;
  longint           start;
  start = cycle;
  forever begin
    read_reg(AddrStatus, data);
    if (data[10]) begin
      break;
    end
    if (cycle - start > NumChannels + 64) begin
      fail("STATUS.INIT_DONE never rose after reset");
      break;
    end
  end
endtask

task automatic start_run(int slot_cycles = MinSlotCycles, int timeout = 'hFFFF);
  wait_init();
  write_reg(AddrSlotCycles, DataW'(slot_cycles));
  write_reg(AddrAdcTimeout, DataW'(timeout));
  write_reg(AddrCtrl, 32'h1);
  ring_tau = real'(frame_cycles()) / 4.0;
endtask

task automatic set_channel(int c, int profile, int sweep_start, int sweep_stop, int park = 0,
                           int manual = 0, int low = 0, int high = 'hFFFF, bit polarity = 1'b0,
                           int setpoint = 0);
  write_reg(window_addr(c, WinCfg), DataW'({profile[1:0], 3'b000, polarity}));
  write_reg(window_addr(c, WinSetpoint), DataW'(setpoint[15:0]));
  write_reg(window_addr(c, WinWindow), {high[15:0], low[15:0]});
  write_reg(window_addr(c, WinSweep), {sweep_stop[15:0], sweep_start[15:0]});
  write_reg(window_addr(c, WinPark), {manual[15:0], park[15:0]});
endtask

task automatic set_profile_reg(int p, int r, logic [DataW-1:0] data);
  write_reg(profile_addr(p, r), data);
endtask

task automatic copy_profile(int to, int from);
  for (int r = 0; r < 9; r++) begin
    set_profile_reg(to, r, mirror_profile[from][r]);
  end
endtask

function automatic int clamp_code(real value);
  if (value < 0.0) begin
    return 0;
  end
  if (value > 65535.0) begin
    return 65535;
  end
  return $rtoi(value + 0.5);
endfunction

// Profile 3 moves fast, for placing channels before anything locks
localparam int FastProfile = 3;
localparam int FastStep    = 4096;


// Channels first to last placed by a fast MANUAL move, then enabled on the
// profile given with a sweep of half_width codes around their planned code
task automatic acquire(int first, int last, int half_width = 128, bit wait_lock = 1'b1);
  longint limit;
  int     steps;
  copy_profile(FastProfile, 0);
  set_profile_reg(FastProfile, RegMotion, {16'(FastStep), mirror_profile[0][RegMotion][15:0]});
  for (int c = first; c <= last; c++) begin
    int start;
    start = clamp_code(plan[c] - half_width);
    set_channel(c, FastProfile, start, clamp_code(plan[c] + half_width), 0, start);
    send_command(c, CmdManual);
  end
  for (int c = first; c <= last; c++) begin
    wait_mode(c, ModeManual, 40 * frame_cycles(), "placing move");
    write_reg(window_addr(c, WinCfg), DataW'({chan_profile[c][1:0], 3'b000, ring_through[c]}));
  end
  for (int c = first; c <= last; c++) begin
    send_command(c, CmdEnable);
  end
  if (!wait_lock) begin
    return;
  end
  steps = 2 * half_width / int'(mirror_profile[0][RegSweep][15:0]) + 1;
  limit = (last - first + 1) * (steps * 6 + half_width / 8 + 4) * frame_cycles() + 40 * update_cycles();
  for (int c = first; c <= last; c++) begin
    wait_locked(c, limit, "acquisition");
  end
endtask

// Counter registers, by offset from RSP_DROPPED
task automatic read_counter(logic [ApbAddrW-1:0] addr, output int unsigned value);
  logic [DataW-1:0] data;
  read_reg(addr, data);
  value = data;
endtask

task automatic expect_counter(logic [ApbAddrW-1:0] addr, int unsigned want, string what);
  int unsigned value;
  read_counter(addr, value);
  if (value != want) begin
    fail($sformatf("%s: counter %03h reads %0d, expected %0d", what, addr, value, want));
  end
endtask

task automatic read_events(int c, output logic [3:0] events);
  logic [DataW-1:0] data;
  read_reg(event_addr(c), data);
  events = data[3:0];
endtask

task automatic clear_events(int c);
  write_reg(event_addr(c), 32'hF);
endtask

task automatic read_counts(int c, output int losses, output int reacqs);
  logic [DataW-1:0] data;
  read_reg(window_addr(c, WinCounts), data);
  losses = int'(data[15:0]);
  reacqs = int'(data[31:16]);
endtask

task automatic read_misses(int c, output int total, output int run);
  logic [DataW-1:0] data;
  read_reg(window_addr(c, WinMisses), data);
  total = int'(data[15:0]);
  run   = int'(data[23:16]);
endtask

// hold_i changes away from the clock edges, as an asynchronous input does
task automatic drive_hold(bit value);
  @(posedge clk_i);
  #($urandom_range(200, 1900) * 1ps);
  hold_i = value;
endtask
