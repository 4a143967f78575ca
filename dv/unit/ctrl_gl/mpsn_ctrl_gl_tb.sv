// =============================================================================
// mpsn_ctrl_gl_tb.sv : Controller netlist in the top-level testbench
// =============================================================================

module mpsn_ctrl_gl_tb;

  timeunit 1ps; timeprecision 1ps;

  localparam int ReportLimit = 10;

  // The controller of this testbench is the netlist, given on the command line
  mpsn_tb_top u_tb ();

  // ===========================================================================
  // Control outputs known from the end of reset
  // ===========================================================================

  // The first edge of por_n comes from X at time zero, so the release is the
  // rising edge that follows its first falling edge.
  bit     reset_ended = 1'b0;
  longint checked = 0;
  longint unknown = 0;

  // Outputs driven by registers are unknown until the reset, unless the run
  // did not start from X
  initial begin
    #0;
    if (!$isunknown({u_tb.ring_tx, u_tb.tdo, u_tb.tdo_en})) begin
      $error("control outputs known before reset, so the netlist did not start at X");
    end
  end

  initial begin
    @(negedge u_tb.por_n);
    @(posedge u_tb.por_n);
    reset_ended = 1'b1;
  end

  always @(negedge u_tb.clk) begin
    if (reset_ended) begin
      checked++;
      if ($isunknown({u_tb.apb_if.pready, u_tb.apb_if.pslverr, u_tb.ring_tx, u_tb.irq, u_tb.tdo,
                      u_tb.tdo_en})) begin
        unknown++;
        if (unknown <= ReportLimit) begin
          $error("%0t: control output unknown: pready %b pslverr %b irq %b tdo %b tdo_en %b ring_tx %h",
                 $time, u_tb.apb_if.pready, u_tb.apb_if.pslverr, u_tb.irq, u_tb.tdo, u_tb.tdo_en,
                 u_tb.ring_tx);
        end
      end
    end
  end

  final begin
    $display("NOTE    control outputs checked on %0d cycles after reset, unknown on %0d", checked,
             unknown);
    if (checked == 0) begin
      $error("no cycle after reset was checked");
    end
  end

endmodule
