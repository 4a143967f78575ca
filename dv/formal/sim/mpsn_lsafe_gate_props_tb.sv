// =============================================================================
// mpsn_lsafe_gate_props_tb.sv : Output gate properties as concurrent SVA
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_lsafe_gate_props_tb;

  import mpsn_lsafe_pkg::*;

  localparam int unsigned NumLasers  = 4;
  localparam int unsigned AdcW       = 10;
  localparam int unsigned TickCycles = 4;
  localparam int unsigned Accesses   = 10000;
  localparam realtime     ClkHalf    = 1.111ns;
  localparam realtime     RefHalf    = 5.0ns;
  localparam realtime     ProbeHalf  = 0.187ns;

  logic                 clk;
  logic                 ref_clk;
  logic                 probe_clk;
  logic                 rst_n;
  logic [ApbAddrW-1:0]  paddr;
  logic                 psel;
  logic                 penable;
  logic                 pwrite;
  word_t                pwdata;
  logic [3:0]           pstrb;
  word_t                prdata;
  logic                 pready;
  logic                 pslverr;
  logic [NumLasers-1:0] trip_n;
  logic                 interlock_ok;
  logic [NumLasers-1:0] laser_en;
  logic                 fault;
  logic                 irq;
  logic [3:0]           gate_in;
  logic                 gate_ok;
  logic                 armed;

  initial begin
    clk = 1'b0;
    forever #(ClkHalf) clk = !clk;
  end

  initial begin
    ref_clk = 1'b0;
    #0.4ns;
    forever #(RefHalf) ref_clk = !ref_clk;
  end

  initial begin
    probe_clk = 1'b0;
    forever #(ProbeHalf) probe_clk = !probe_clk;
  end

  mpsn_lsafe #(
      .NumLasers (NumLasers),
      .AdcW      (AdcW),
      .TickCycles(TickCycles)
  ) u_dut (
      .clk_i         (clk),
      .ref_clk_i     (ref_clk),
      .rst_ni        (rst_n),
      .paddr_i       (paddr),
      .psel_i        (psel),
      .penable_i     (penable),
      .pwrite_i      (pwrite),
      .pwdata_i      (pwdata),
      .pstrb_i       (pstrb),
      .pprot_i       (3'b000),
      .prdata_o      (prdata),
      .pready_o      (pready),
      .pslverr_o     (pslverr),
      .sample_valid_i(1'b0),
      .sample_laser_i('0),
      .sample_kind_i (1'b0),
      .sample_data_i ('0),
      .sample_error_i(1'b0),
      .trip_ni       (trip_n),
      .interlock_ok_i(interlock_ok),
      .laser_en_o    (laser_en),
      .fault_o       (fault),
      .irq_o         (irq)
  );

  mpsn_safe_gate #(
      .Inputs(4)
  ) u_gate (
      .ok_i(gate_in),
      .ok_o(gate_ok)
  );

  // ===========================================================================
  // Properties
  // ===========================================================================

  // The probe clock samples the ports far more often than clk_i, off its
  // grid, because the gate acts between clock edges.
  for (genvar n = 0; n < NumLasers; n++) begin : g_laser
    `MPSN_ASSERT(p_trip_off, !trip_n[n] |-> !laser_en[n], probe_clk, 1'b1)
  end

  `MPSN_ASSERT(p_interlock_off, !interlock_ok |-> laser_en == '0, probe_clk, 1'b1)
  `MPSN_ASSERT(p_reset_off, !rst_n |-> laser_en == '0, probe_clk, armed)
  `MPSN_ASSERT(p_gate_and, gate_ok == &gate_in, probe_clk, armed)

  // The simulation starts in reset with no falling edge of rst_n, so the
  // reset check waits for the first clk_i edges.
  initial begin
    armed   = 1'b0;
    gate_in = '1;
    repeat (2) @(posedge clk);
    armed = 1'b1;
  end

  always @(posedge probe_clk) begin
    gate_in <= 4'($urandom_range(15) | (($urandom_range(1) != 0) ? 4'hF : 4'h0));
  end

  // A cut is a trip or interlock fall that finds its laser enabled at the
  // last clk_i edge. A short cut is a trip pulse shorter than a clk_i period.
  logic [NumLasers-1:0] enabled_q;
  int unsigned          cuts;
  int unsigned          short_cuts;
  int unsigned          interlock_cuts;
  int unsigned          reset_cuts;
  int unsigned          gate_lows;

  always @(posedge clk) begin
    enabled_q <= laser_en;
  end

  always @(posedge probe_clk) begin
    if (armed && !gate_ok) begin
      gate_lows++;
    end
  end

  // ===========================================================================
  // Trip and interlock pulses
  // ===========================================================================

  logic done;

  initial begin
    trip_n         = '1;
    interlock_ok   = 1'b1;
    cuts           = 0;
    short_cuts     = 0;
    interlock_cuts = 0;
    reset_cuts     = 0;
    gate_lows      = 0;
    wait (rst_n);
    #500ns;
    while (!done) begin
      int unsigned laser;
      realtime     width;
      #($urandom_range(400, 20) * 1ns + $urandom_range(999) * 1ps);
      laser = $urandom_range(NumLasers - 1);
      width = ($urandom_range(1) != 0) ? $urandom_range(1900, 200) * 1ps :
          $urandom_range(60, 3) * 1ns;
      if ($urandom_range(19) == 0) begin
        interlock_cuts += 32'(enabled_q != '0);
        interlock_ok = 1'b0;
        #(width);
        interlock_ok = 1'b1;
      end else begin
        if (enabled_q[laser]) begin
          cuts++;
          short_cuts += 32'(width < 2 * ClkHalf);
        end
        trip_n[laser] = 1'b0;
        #(width);
        trip_n[laser] = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Register accesses
  // ===========================================================================

  task automatic apb_write(input logic [ApbAddrW-1:0] addr, input word_t data);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    paddr   = addr;
    pwrite  = 1'b1;
    pwdata  = data;
    pstrb   = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    #0.1ns;
    while (!pready) begin
      @(negedge clk);
      #0.1ns;
    end
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  function automatic logic [ApbAddrW-1:0] window(int unsigned laser, win_reg_e register);
    return WindowBase + ApbAddrW'(laser * WindowStride) + ApbAddrW'(4 * register);
  endfunction

  initial begin
    done    = 1'b0;
    rst_n   = 1'b0;
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    pstrb   = '0;
    #30ns;
    rst_n = 1'b1;
    #50ns;

    apb_write(AddrLock, KeyValue);
    apb_write(AddrSampleTimeout, 32'hFF_FFFF);
    apb_write(AddrSettle, 32'd3);
    for (int n = 0; n < NumLasers; n++) begin
      apb_write(window(n, WinPowerTrip), 32'h380);
      apb_write(window(n, WinPowerWarn), 32'h300);
      apb_write(window(n, WinPowerLow), 32'h010);
    end

    for (int access = 0; access < Accesses; access++) begin
      int unsigned laser;
      int unsigned pick;
      laser = $urandom_range(NumLasers - 1);
      pick  = $urandom_range(99);
      if (pick < 45) begin
        apb_write(window(laser, WinCommand), 32'(CmdEnable));
      end else if (pick < 80) begin
        apb_write(window(laser, WinCommand), 32'(CmdClear));
      end else if (pick < 85) begin
        apb_write(window(laser, WinCommand), 32'(CmdDisable));
      end else if (pick < 87) begin
        apb_write(window(laser, WinCommand), 32'(CmdTest));
      end else if (pick < 95) begin
        apb_write(AddrGlobalCmd, 32'd1);
      end else if (pick < 99) begin
        repeat ($urandom_range(60, 1)) @(negedge clk);
      end else begin
        reset_cuts += 32'(enabled_q != '0);
        rst_n = 1'b0;
        #($urandom_range(20, 2) * 1ns);
        rst_n = 1'b1;
        #50ns;
        apb_write(AddrLock, KeyValue);
        apb_write(AddrSampleTimeout, 32'hFF_FFFF);
        apb_write(AddrSettle, 32'd3);
        for (int n = 0; n < NumLasers; n++) begin
          apb_write(window(n, WinPowerTrip), 32'h380);
          apb_write(window(n, WinPowerWarn), 32'h300);
          apb_write(window(n, WinPowerLow), 32'h010);
        end
      end
    end
    done = 1'b1;

    $display("gate props: %0d trip cuts of an enabled laser, %0d of them shorter than a clock period, %0d interlock cuts, %0d reset cuts, %0d low gate outputs",
             cuts, short_cuts, interlock_cuts, reset_cuts, gate_lows);
    if (cuts > 0 && short_cuts > 0 && interlock_cuts > 0 && reset_cuts > 0 && gate_lows > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("too few cuts of an enabled laser to exercise the properties");
      $display("TEST FAILED");
    end
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (1000000) @(posedge clk);
    $display("watchdog expired");
    $display("TEST FAILED");
    $finish;
  end

endmodule
