// =============================================================================
// mpsn_lsafe_gl_tb.sv : Safety monitor netlist test from unknown state
// =============================================================================

module mpsn_lsafe_gl_tb;

  timeunit 1ns;
  timeprecision 1ps;

  // The netlist has no parameters, so the testbench takes the synthesized
  // size and the reset tick of 450 cycles
  localparam int NumLasers   = 16;
  localparam int AdcW        = 12;
  localparam int TickCycles  = 450;
  localparam int ReportLimit = 10;
  localparam int Watchdog    = 20000;

  // ===========================================================================
  // Register map
  // ===========================================================================

  localparam logic [11:0] IdAddr          = 12'h000;
  localparam logic [11:0] LockAddr        = 12'h008;
  localparam logic [11:0] SettleAddr      = 12'h018;
  localparam logic [11:0] FaultEventsAddr = 12'h050;
  localparam logic [11:0] FirstFaultAddr  = 12'h060;
  localparam logic [11:0] FirstSampleAddr = 12'h064;
  localparam logic [11:0] FaultCountAddr  = 12'h070;

  localparam logic [11:0] PowerTripOffset  = 12'h00;
  localparam logic [11:0] PowerWarnOffset  = 12'h04;
  localparam logic [11:0] PowerLowOffset   = 12'h08;
  localparam logic [11:0] CurrentMaxOffset = 12'h0C;
  localparam logic [11:0] StatusOffset     = 12'h14;
  localparam logic [11:0] SamplesOffset    = 12'h18;
  localparam logic [11:0] CommandOffset    = 12'h1C;

  localparam logic [31:0] IdValue   = 32'h4C53_0103;
  localparam logic [31:0] LockKey   = 32'h5AFE_4C53;
  localparam logic [31:0] CmdEnable = 32'd1;

  // STATUS fields
  localparam logic [31:0] StateOff      = 32'd0;
  localparam logic [31:0] StateStarting = 32'd1;
  localparam logic [31:0] StateFault    = 32'd2;
  localparam logic [31:0] StateOn       = 32'd3;
  localparam logic [31:0] LimitsOk      = 32'h0000_0020;
  localparam logic [31:0] OverPower     = 32'h0001_0000;
  localparam logic [31:0] Trip          = 32'h0008_0000;

  // Limits of the enabled lasers, POWER_LOW < POWER_WARN <= POWER_TRIP
  localparam logic [31:0] PowerTrip  = 32'h800;
  localparam logic [31:0] PowerWarn  = 32'h700;
  localparam logic [31:0] PowerLow   = 32'h100;
  localparam logic [31:0] CurrentMax = 32'hC00;
  localparam logic [31:0] OverSample = 32'hFFF;
  localparam logic [31:0] Settle     = 32'd1;

  function automatic logic [11:0] laser_addr(int laser, logic [11:0] offset);
    return 12'h800 + 12'(laser * 32) + offset;
  endfunction

  // ===========================================================================
  // Block ports
  // ===========================================================================

  logic                 clk_i;
  logic                 ref_clk_i;
  logic                 rst_ni;
  logic [11:0]          paddr_i;
  logic                 psel_i;
  logic                 penable_i;
  logic                 pwrite_i;
  logic [31:0]          pwdata_i;
  logic [3:0]           pstrb_i;
  logic [2:0]           pprot_i;
  logic [31:0]          prdata_o;
  logic                 pready_o;
  logic                 pslverr_o;
  logic                 sample_valid_i;
  logic [5:0]           sample_laser_i;
  logic                 sample_kind_i;
  logic [AdcW-1:0]      sample_data_i;
  logic                 sample_error_i;
  logic [NumLasers-1:0] trip_ni;
  logic                 interlock_ok_i;
  logic [NumLasers-1:0] laser_en_o;
  logic                 fault_o;
  logic                 irq_o;

  mpsn_lsafe u_dut (
    .clk_i         (clk_i),
    .ref_clk_i     (ref_clk_i),
    .rst_ni        (rst_ni),
    .paddr_i       (paddr_i),
    .psel_i        (psel_i),
    .penable_i     (penable_i),
    .pwrite_i      (pwrite_i),
    .pwdata_i      (pwdata_i),
    .pstrb_i       (pstrb_i),
    .pprot_i       (pprot_i),
    .prdata_o      (prdata_o),
    .pready_o      (pready_o),
    .pslverr_o     (pslverr_o),
    .sample_valid_i(sample_valid_i),
    .sample_laser_i(sample_laser_i),
    .sample_kind_i (sample_kind_i),
    .sample_data_i (sample_data_i),
    .sample_error_i(sample_error_i),
    .trip_ni       (trip_ni),
    .interlock_ok_i(interlock_ok_i),
    .laser_en_o    (laser_en_o),
    .fault_o       (fault_o),
    .irq_o         (irq_o)
  );

  // ===========================================================================
  // Clocks
  // ===========================================================================

  // 450 MHz core clock and 112.5 MHz reference clock, out of phase
  longint edges = 0;

  initial begin
    clk_i = 1'b0;
    forever begin
      #1.111 clk_i = 1'b1;
      #1.111 clk_i = 1'b0;
    end
  end

  initial begin
    ref_clk_i = 1'b0;
    #0.9;
    forever begin
      #4.444 ref_clk_i = 1'b1;
      #4.444 ref_clk_i = 1'b0;
    end
  end

  always @(posedge clk_i) begin
    edges++;
    if (edges > Watchdog) begin
      $fatal(1, "watchdog: %0d clk_i edges", edges);
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  int errors = 0;
  int checks = 0;

  function automatic void expect_equal(logic [31:0] actual, logic [31:0] expected, string what);
    checks++;
    if (actual !== expected) begin
      errors++;
      $error("%0t: %s is %h, expected %h", $time, what, actual, expected);
    end
  endfunction

  // ===========================================================================
  // Start from unknown state
  // ===========================================================================

  // rst_ni falls at 0.5 ns. The outputs are sampled before that, once the
  // inputs of time zero have settled and before the first clock edge.
  initial begin
    #0.25;
    if (!$isunknown(irq_o) || !$isunknown(fault_o)) begin
      $error("irq_o %b fault_o %b known before reset, so the netlist did not start at X",
             irq_o, fault_o);
    end
    for (int laser = 0; laser < NumLasers; laser++) begin
      if (!$isunknown(laser_en_o[laser])) begin
        $error("laser_en_o[%0d] known before reset, so the netlist did not start at X",
               laser);
      end
    end
  end

  // ===========================================================================
  // Control outputs known from the end of reset
  // ===========================================================================

  // A laser's enable may be high only from its ENABLE until its shutdown is
  // checked, so every other laser_en_o bit must be low in every cycle
  bit                   reset_ended = 1'b0;
  logic [NumLasers-1:0] enable_allowed = '0;
  longint               checked = 0;
  longint               unknown = 0;
  longint               early_enable = 0;

  always @(negedge clk_i) begin
    if (reset_ended) begin
      checked++;
      if ($isunknown({pready_o, pslverr_o, irq_o, fault_o, laser_en_o})) begin
        unknown++;
        if (unknown <= ReportLimit) begin
          $error("%0t: control output unknown: pready %b pslverr %b irq %b fault %b laser_en %b",
                 $time, pready_o, pslverr_o, irq_o, fault_o, laser_en_o);
        end
      end else if ((laser_en_o & ~enable_allowed) != '0) begin
        early_enable++;
        if (early_enable <= ReportLimit) begin
          $error("%0t: laser_en_o %b high without an ENABLE (allowed %b)", $time,
                 laser_en_o, enable_allowed);
        end
      end
    end
  end

  // ===========================================================================
  // APB and sample port
  // ===========================================================================

  // Requests change at falling edges. Responses are read half a cycle into
  // the access phase, which has no wait states.
  task automatic apb_access(input logic write, input logic [11:0] addr,
                            input logic [31:0] wdata, output logic [31:0] rdata,
                            output logic error);
    @(negedge clk_i);
    psel_i    = 1'b1;
    penable_i = 1'b0;
    pwrite_i  = write;
    paddr_i   = addr;
    pwdata_i  = write ? wdata : '0;
    pstrb_i   = write ? 4'hF : 4'h0;
    @(negedge clk_i);
    penable_i = 1'b1;
    #0.5;
    checks++;
    if (pready_o !== 1'b1) begin
      errors++;
      $error("%0t: pready_o %b in the access phase of %h", $time, pready_o, addr);
    end
    rdata = prdata_o;
    error = pslverr_o;
    @(negedge clk_i);
    psel_i    = 1'b0;
    penable_i = 1'b0;
    pwrite_i  = 1'b0;
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    logic        error;
    apb_access(1'b1, addr, data, rdata, error);
    expect_equal(32'(error), 32'd0, $sformatf("pslverr_o of the write of %h to %h", data, addr));
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data);
    logic error;
    apb_access(1'b0, addr, '0, data, error);
    expect_equal(32'(error), 32'd0, $sformatf("pslverr_o of the read of %h", addr));
  endtask

  task automatic expect_read(input logic [11:0] addr, input logic [31:0] expected, input string what);
    logic [31:0] data;
    apb_read(addr, data);
    expect_equal(data, expected, what);
  endtask

  task automatic write_limits(input int laser);
    apb_write(laser_addr(laser, PowerTripOffset), PowerTrip);
    apb_write(laser_addr(laser, PowerWarnOffset), PowerWarn);
    apb_write(laser_addr(laser, PowerLowOffset), PowerLow);
    apb_write(laser_addr(laser, CurrentMaxOffset), CurrentMax);
  endtask

  // ===========================================================================
  // Directed test
  // ===========================================================================

  logic [31:0] status;
  longint      start_edges;
  longint      trip_edges;
  int          polls;

  initial begin
    rst_ni         = 1'b1;
    paddr_i        = '0;
    psel_i         = 1'b0;
    penable_i      = 1'b0;
    pwrite_i       = 1'b0;
    pwdata_i       = '0;
    pstrb_i        = '0;
    pprot_i        = '0;
    sample_valid_i = 1'b0;
    sample_laser_i = '0;
    sample_kind_i  = 1'b0;
    sample_data_i  = '0;
    sample_error_i = 1'b0;
    trip_ni        = '1;
    interlock_ok_i = 1'b1;

    // Reset across several cycles of both clocks
    #0.5 rst_ni = 1'b0;
    repeat (20) @(negedge clk_i);
    rst_ni      = 1'b1;
    reset_ended = 1'b1;
    repeat (10) @(negedge clk_i);

    // Key lock and configuration
    expect_read(IdAddr, IdValue, "ID");
    apb_write(LockAddr, LockKey);
    expect_read(LockAddr, 32'd1, "LOCK after the key");
    apb_write(SettleAddr, Settle);
    write_limits(0);
    write_limits(1);
    repeat (2) @(negedge clk_i);
    expect_read(laser_addr(0, StatusOffset), StateOff | LimitsOk, "STATUS of laser 0 with its limits");

    // Laser 0 from ENABLE to ON
    enable_allowed[0] = 1'b1;
    apb_write(laser_addr(0, CommandOffset), CmdEnable);
    expect_equal(32'(laser_en_o[0]), 32'd1, "laser_en_o[0] after ENABLE");
    expect_read(laser_addr(0, StatusOffset), StateStarting | LimitsOk, "STATUS of laser 0 after ENABLE");

    // STARTING lasts SETTLE ticks at least and one tick more at most
    start_edges = edges;
    polls = 0;
    do begin
      apb_read(laser_addr(0, StatusOffset), status);
      polls++;
    end while (status[1:0] != StateOn[1:0] && edges - start_edges <= (Settle + 1) * TickCycles + 8);
    expect_equal(status, StateOn | LimitsOk, "STATUS of laser 0 after the settle time");
    checks++;
    if (edges - start_edges < Settle * TickCycles - 8) begin
      errors++;
      $error("laser 0 reached ON after %0d edges, before %0d ticks", edges - start_edges,
             Settle);
    end

    // An over-limit POWER sample is valid in one cycle. Its edge 4 clears
    // the enable register, so laser_en_o is still high after edge 3.
    @(negedge clk_i);
    sample_valid_i = 1'b1;
    sample_laser_i = 6'd0;
    sample_kind_i  = 1'b0;
    sample_data_i  = OverSample[AdcW-1:0];
    @(negedge clk_i);
    sample_valid_i = 1'b0;
    sample_data_i  = '0;
    for (int edge_count = 1; edge_count <= 3; edge_count++) begin
      expect_equal(32'(laser_en_o[0]), 32'd1, $sformatf("laser_en_o[0] after sample edge %0d", edge_count));
      @(negedge clk_i);
    end
    expect_equal(32'(laser_en_o[0]), 32'd0, "laser_en_o[0] after sample edge 4");
    enable_allowed[0] = 1'b0;

    // FAULT with OVER_POWER, and the first-fault record of laser 0
    repeat (4) @(negedge clk_i);
    expect_equal(32'(fault_o), 32'd1, "fault_o after the over-limit sample");
    expect_read(laser_addr(0, StatusOffset), StateFault | LimitsOk | OverPower,
                "STATUS of laser 0 after the over-limit sample");
    expect_read(laser_addr(0, SamplesOffset), OverSample, "SAMPLES of laser 0");
    expect_read(FirstFaultAddr, 32'h8001_0000, "FIRST_FAULT after OVER_POWER of laser 0");
    expect_read(FirstSampleAddr, OverSample, "FIRST_SAMPLE after OVER_POWER of laser 0");

    // Laser 1 enabled, then a trip pulse of 0.5 ns placed in the low phase
    // of clk_i, so laser_en_o[1] must fall before the next rising edge
    enable_allowed[1] = 1'b1;
    apb_write(laser_addr(1, CommandOffset), CmdEnable);
    repeat (4) @(negedge clk_i);
    expect_equal(32'(laser_en_o[1]), 32'd1, "laser_en_o[1] after ENABLE");
    trip_edges = edges;
    #0.2 trip_ni[1] = 1'b0;
    #0.2;
    expect_equal(32'(laser_en_o[1]), 32'd0, "laser_en_o[1] during the trip pulse");
    expect_equal(32'(edges - trip_edges), 32'd0, "clk_i edges before laser_en_o[1] fell");
    enable_allowed[1] = 1'b0;
    #0.3 trip_ni[1] = 1'b1;

    // TRIP latches by the fourth edge after the catcher set, and the
    // catcher and its synchronized view clear a few edges later
    repeat (16) @(negedge clk_i);
    expect_read(laser_addr(1, StatusOffset), StateFault | LimitsOk | Trip,
                "STATUS of laser 1 after the trip pulse");
    expect_read(FirstFaultAddr, 32'h8001_0000, "FIRST_FAULT kept after the trip of laser 1");
    expect_read(FaultEventsAddr, 32'h0000_0003, "FAULT_EVENTS_LO after both faults");
    expect_read(FaultCountAddr, 32'd2, "FAULT_COUNT after both faults");
    expect_equal(32'(fault_o), 32'd1, "fault_o after the trip");
    repeat (10) @(negedge clk_i);

    // Result
    $display("NOTE    %0d checks, %0d status polls", checks, polls);
    if (errors == 0 && unknown == 0 && early_enable == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d failed checks, %0d unknown cycles, %0d early enables", errors, unknown,
             early_enable);
      $display("TEST FAILED");
    end
    $finish;
  end

  final begin
    $display("NOTE    control outputs checked on %0d cycles after reset, unknown on %0d", checked,
             unknown);
    if (checked == 0) begin
      $error("no cycle after reset was checked");
    end
  end

endmodule
