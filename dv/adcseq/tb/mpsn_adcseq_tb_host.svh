// =============================================================================
// mpsn_adcseq_tb_host.svh : APB master and register steps
// =============================================================================

// =============================================================================
// APB master
// =============================================================================

int  apb_accesses;
int  apb_worst_waits;
bit  apb_trace = $test$plusargs("apb_trace");

// One access, driven at falling edges. The setup phase is the cycle after the
// call's next falling edge, and the task returns half a cycle after the
// access phase with the bus idle again.
task automatic apb_access(input bit write, input logic [ApbAddrW-1:0] addr,
                          input logic [DataW-1:0] wdata, input logic [3:0] strb,
                          output logic [DataW-1:0] rdata, output bit error, output int waits);
  @(negedge clk_i);
  psel_i    = 1'b1;
  penable_i = 1'b0;
  pwrite_i  = write;
  paddr_i   = addr;
  pwdata_i  = write ? wdata : DataW'($urandom);
  pstrb_i   = write ? strb : 4'h0;
  pprot_i   = 3'($urandom);
  @(negedge clk_i);
  penable_i = 1'b1;
  waits     = 0;
  forever begin
    @(posedge clk_i);
    if (pready_o === 1'b1) break;
    waits++;
    if (waits > 64) begin
      fail($sformatf("APB %s of %03h has had no pready_o for 64 cycles", write ? "write" : "read", addr));
      break;
    end
  end
  rdata = prdata_o;
  error = pslverr_o === 1'b1;
  @(negedge clk_i);
  psel_i    = 1'b0;
  penable_i = 1'b0;
  pwrite_i  = 1'($urandom);
  paddr_i   = ApbAddrW'($urandom);
  pwdata_i  = DataW'($urandom);
  apb_accesses++;
  if (waits > apb_worst_waits) apb_worst_waits = waits;
  if (apb_trace) begin
    $display("TRACE   [%0d] APB %s %03h %08h error %b waits %0d", cycle, write ? "write" : "read ",
             addr, write ? wdata : rdata, error, waits);
  end
endtask

task automatic reg_write(logic [ApbAddrW-1:0] addr, logic [DataW-1:0] data, output bit error);
  logic [DataW-1:0] rdata;
  int               waits;
  apb_access(1'b1, addr, data, 4'hF, rdata, error, waits);
endtask

task automatic reg_read(logic [ApbAddrW-1:0] addr, output logic [DataW-1:0] data);
  bit error;
  int waits;
  apb_access(1'b0, addr, '0, 4'h0, data, error, waits);
endtask

task automatic write_expect(logic [ApbAddrW-1:0] addr, logic [DataW-1:0] data, bit refused,
                            string what);
  bit error;
  reg_write(addr, data, error);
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

function automatic logic [ApbAddrW-1:0] route_addr(int src);
  return RegRouteBase + ApbAddrW'(4 * src);
endfunction

function automatic logic [ApbAddrW-1:0] cal_addr(int src);
  return RegCalBase + ApbAddrW'(4 * src);
endfunction

function automatic logic [ApbAddrW-1:0] scan_addr(int index);
  return RegScanBase + ApbAddrW'(4 * index);
endfunction

function automatic logic [ApbAddrW-1:0] conv_min_addr(int k);
  return RegConvBase + ApbAddrW'(8 * k);
endfunction

function automatic logic [ApbAddrW-1:0] conv_max_addr(int k);
  return RegConvBase + ApbAddrW'(8 * k + 4);
endfunction

function automatic logic [DataW-1:0] route_word(bit enable, int conv, int mux, int avg);
  return DataW'(enable) | (DataW'(conv) << 4) | (DataW'(mux) << 8) | (DataW'(avg) << 16);
endfunction

task automatic wait_status(int field_bit, bit value, int limit, string what);
  logic [DataW-1:0] status;
  longint           start;
  start = cycle;
  forever begin
    reg_read(RegStatus, status);
    if (status[field_bit] == value) break;
    if (cycle - start > limit) begin
      fail($sformatf("%s: STATUS %08h after %0d cycles", what, status, limit));
      break;
    end
    wait_cycles(8);
  end
  checks++;
endtask

task automatic wait_init();
  wait_status(1, 1'b0, 400, "INIT still high");
endtask

task automatic wait_idle(int limit);
  wait_status(0, 1'b1, limit, "IDLE still low");
endtask

// The multiplexer input of a route is wired to the source's analog node
task automatic set_route(int src, bit enable, int conv, int mux, int avg);
  write_ok(route_addr(src), route_word(enable, conv, mux, avg));
  route_conv_tb[src] = conv;
  route_mux_tb[src]  = mux & (NumInputs - 1);
  route_avg_tb[src]  = avg;
  route_en_tb[src]   = enable;
  if (enable && conv < NumConv) mux_wire[conv][mux & (NumInputs - 1)] = src;
endtask

task automatic set_cal(int src, int offset, int gain);
  write_ok(cal_addr(src), DataW'(offset & 'hFFFF) | (DataW'(gain & 'hFFFF) << 16));
endtask

task automatic set_scan(int index, int laser, bit kind);
  write_ok(scan_addr(index), DataW'(laser) | (DataW'(kind) << 8));
endtask

task automatic set_window(int k, int conv_min, int conv_max);
  write_ok(conv_min_addr(k), conv_min);
  write_ok(conv_max_addr(k), conv_max);
  window_min_tb[k] = (conv_min < 20) ? 20 : conv_min;
  window_max_tb[k] = (conv_max < window_min_tb[k]) ? window_min_tb[k] : conv_max;
endtask

task automatic set_run(bit run);
  write_ok(RegCtrl, DataW'(run));
endtask

task automatic set_scan_run(bit run);
  write_ok(RegScanCtrl, DataW'(run));
endtask

task automatic restart(int k);
  write_ok(RegCommand, DataW'(1) << k);
endtask

// The lock client is held, so that the block can go idle, until the test
// clears lock_hold again
task automatic stop_and_drain(int limit);
  lock_hold = 1'b1;
  set_run(1'b0);
  set_scan_run(1'b0);
  while (lock_port_chan.size() != 0) wait_cycles(1);
  wait_idle(limit);
endtask

// Cycles that draining may take: the longest quiet period and a full queue
function automatic int drain_limit();
  int longest;
  longest = 4000;
  for (int k = 0; k < NumConv; k++) if (window_max_tb[k] > longest) longest = window_max_tb[k];
  return 20 * longest + 200_000;
endfunction

// Every present source on a converter input of its own, converters taken in
// turn, identity calibration, every laser POWER then CURRENT in the scan list
task automatic setup_standard(int avg_max = 0, int settle = 16);
  int next_input[NumConv];
  int turn;
  for (int k = 0; k < NumConv; k++) next_input[k] = 0;
  turn = $urandom_range(NumConv - 1);
  for (int src = 0; src < 192; src++) begin
    int k;
    if (!source_present(src)) continue;
    k    = turn;
    turn = (turn + 1) % NumConv;
    if (next_input[k] < NumInputs) begin
      set_route(src, 1'b1, k, next_input[k], $urandom_range(avg_max));
      next_input[k]++;
    end
  end
  for (int k = 0; k < NumConv; k++) set_window(k, 24, 200);
  write_ok(RegSettle, settle);
  for (int laser = 0; laser < NumLasers; laser++) begin
    set_scan(laser, laser, 1'b0);
    set_scan(NumLasers + laser, laser, 1'b1);
  end
  write_ok(RegScanLength, 2 * NumLasers);
  set_run(1'b1);
endtask
