// =============================================================================
// mpsn_cover_lsafe_regs.sv : Cover points of the laser safety registers
// =============================================================================

module mpsn_cover_lsafe_regs
  import mpsn_lsafe_pkg::*;
#(
    parameter int unsigned NumLasers = 16
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic     [ApbAddrW-1:0] paddr,
    input logic                    psel,
    input logic                    penable,
    input logic                    pwrite,
    input word_t                   pwdata,
    input logic     [         3:0] pstrb,
    input logic     [        15:0] prdata,
    input logic                    pready,
    input logic                    pslverr,
    input state_e                  state       [NumLasers],
    input causes_t                 causes      [NumLasers],
    input logic     [NumLasers-1:0] held,
    input logic     [NumLasers-1:0] trip_live,
    input globals_t                global_latched,
    input globals_t                global_live,
    input logic     [NumLasers-1:0] limits_ok,
    input logic     [NumLasers-1:0] parity_bad
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // ===========================================================================
  // Key lock and first cycle
  // ===========================================================================

  logic access;
  logic done;
  logic up_q;
  logic lock_q;

  assign access = psel && penable;
  assign done   = access && pready;

  // The lock as the register map defines it, from the completed writes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      up_q   <= 1'b0;
      lock_q <= 1'b0;
    end else begin
      up_q <= 1'b1;
      if (done && pwrite && !pslverr && paddr == AddrLock) begin
        lock_q <= (pwdata == KeyValue);
      end
    end
  end

  // ===========================================================================
  // Address decode
  // ===========================================================================

  logic     aligned;
  logic     in_window;
  int       laser;
  logic     laser_ok;
  win_reg_e register;
  logic     global_mapped;
  logic     read_only;
  logic     protected_write;
  logic     limit_write;
  logic     command;
  cmd_e     code;
  logic     code_known;
  logic     global_command;
  logic     counter;
  logic     full;

  assign aligned   = (paddr[1:0] == 2'b00);
  assign in_window = (paddr >= WindowBase);
  assign laser     = int'(paddr[10:5]);
  assign laser_ok  = in_window && (laser < int'(NumLasers));
  assign register  = win_reg_e'(paddr[4:2]);
  assign code      = cmd_e'(pwdata[2:0]);
  assign full      = (pstrb == 4'hF);

  always_comb begin
    global_mapped = !in_window && (paddr <= AddrRefLimit || paddr inside {AddrGlobalFault,
        AddrGlobalCmd, AddrEvents, AddrIrqEnable, AddrIrqPending} ||
        (paddr >= AddrFaultEventsLo && paddr <= AddrDropCount));
    read_only = (!in_window && paddr inside {AddrId, AddrParams, AddrGlobalFault,
        AddrIrqPending, AddrFirstFault, AddrFirstSample, AddrFirstTime, AddrTimestamp}) ||
        (in_window && register inside {WinStatus, WinSamples});
    limit_write = in_window && register inside {WinPowerTrip, WinPowerWarn, WinPowerLow,
        WinCurrentMax, WinConfig};
    command = in_window && register == WinCommand;
    code_known = code inside {CmdEnable, CmdDisable, CmdClear, CmdTest, CmdInject};
    global_command = !in_window && paddr == AddrGlobalCmd;
    protected_write = limit_write || (command && code inside {CmdEnable, CmdClear, CmdTest,
        CmdInject}) || global_command || (!in_window && paddr >= AddrTripCount &&
        paddr <= AddrRefLimit);
    counter = !in_window && paddr >= AddrFaultCount && paddr <= AddrDropCount;
  end

  // ===========================================================================
  // Refusals and answers
  // ===========================================================================

  logic error;
  logic write_error;
  logic unlocked_laser;
  logic enable_fault;
  logic enable_global;
  logic enable_held;
  logic enable_limits;
  logic clear_trip;
  logic clear_parity;
  logic clear_group;
  logic running;

  assign error          = done && pslverr;
  assign write_error    = error && pwrite && aligned;
  assign unlocked_laser = write_error && full && lock_q && laser_ok;

  always_comb begin
    enable_fault  = 1'b0;
    enable_global = 1'b0;
    enable_held   = 1'b0;
    enable_limits = 1'b0;
    clear_trip    = 1'b0;
    clear_parity  = 1'b0;
    clear_group   = 1'b0;
    running       = 1'b0;
    for (int n = 0; n < NumLasers; n++) begin
      if (unlocked_laser && laser == n && command && code == CmdEnable) begin
        enable_fault  = state[n] == StateFault;
        enable_global = global_latched != '0;
        enable_held   = held[n];
        enable_limits = !limits_ok[n];
      end
      if (unlocked_laser && laser == n && command && code == CmdClear) begin
        clear_trip   = trip_live[n];
        clear_parity = parity_bad[n];
        clear_group  = causes[n].group && held[n];
      end
      if (unlocked_laser && laser == n && limit_write) begin
        running = state[n] inside {StateStarting, StateOn};
      end
    end
  end

  // ENABLE refused
  c_lsafe_err_enable_fault :
  cover property (enable_fault);
  c_lsafe_err_enable_global :
  cover property (enable_global);
  c_lsafe_err_enable_held :
  cover property (enable_held);
  c_lsafe_err_enable_limits :
  cover property (enable_limits);

  // CLEAR and CLEAR_GLOBAL refused
  c_lsafe_err_clear_trip :
  cover property (clear_trip);
  c_lsafe_err_clear_parity :
  cover property (clear_parity);
  c_lsafe_err_clear_group :
  cover property (clear_group);
  c_lsafe_err_clear_global_live :
  cover property (write_error && full && lock_q && global_command && pwdata[0] &&
                  global_live != '0);

  // Register map refusals
  c_lsafe_err_locked :
  cover property (write_error && full && !lock_q && protected_write &&
                  (!in_window || laser_ok) && !(command && !code_known));
  c_lsafe_err_running :
  cover property (running);
  c_lsafe_err_command_code :
  cover property (write_error && full && laser_ok && command && !code_known);
  c_lsafe_err_unmapped :
  cover property (error && (!aligned || (!in_window && !global_mapped)));
  c_lsafe_err_read_only :
  cover property (write_error && full && read_only && (!in_window || laser_ok));
  c_lsafe_err_strobe :
  cover property (write_error && !full && !read_only && (global_mapped || laser_ok));
  c_lsafe_err_laser :
  cover property (error && aligned && in_window && !laser_ok);

  // A counter read at saturation, and an access phase in the first cycle
  // after reset, which waits one cycle
  c_lsafe_counter_saturated :
  cover property (done && !pwrite && !pslverr && counter && prdata == 16'hFFFF);
  c_lsafe_access_after_reset :
  cover property (access && !up_q);

endmodule

bind mpsn_lsafe_regs mpsn_cover_lsafe_regs #(
    .NumLasers(NumLasers)
) u_cover_lsafe_regs (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .paddr         (paddr_i),
    .psel          (psel_i),
    .penable       (penable_i),
    .pwrite        (pwrite_i),
    .pwdata        (pwdata_i),
    .pstrb         (pstrb_i),
    .prdata        (prdata_o[15:0]),
    .pready        (pready_o),
    .pslverr       (pslverr_o),
    .state         (state_i),
    .causes        (causes_i),
    .held          (held_i),
    .trip_live     (trip_live_i),
    .global_latched(global_i),
    .global_live   (global_live_i),
    .limits_ok     (limits_ok_i),
    .parity_bad    (parity_bad_i)
);
