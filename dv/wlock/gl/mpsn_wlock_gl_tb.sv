// =============================================================================
// mpsn_wlock_gl_tb.sv : Wavelength-lock netlist in the top-level testbench
// =============================================================================

module mpsn_wlock_gl_tb;

  timeunit 1ns;
  timeprecision 1ps;

  localparam int NumChannels = 32;
  localparam int AdcW        = 12;
  localparam int ReportLimit = 10;

  // The block of this testbench is the netlist, given on the command line.
  // It has no parameters, so the testbench takes the synthesized size.
  mpsn_wlock_tb #(
    .NumChannels(NumChannels),
    .AdcW       (AdcW)
  ) u_tb ();

  // ===========================================================================
  // Start from unknown state
  // ===========================================================================

  // The testbench asserts rst_ni at 0.5 ns. The register-driven outputs are
  // sampled before that, once the inputs of time zero have settled.
  int known_locked;

  initial begin
    #0.25;
    if (u_tb.rst_ni !== 1'b1) begin
      $error("rst_ni asserted before the start check");
    end
    if (!$isunknown(u_tb.adc_req_valid_o) || !$isunknown(u_tb.dac_valid_o) ||
        !$isunknown(u_tb.irq_o)) begin
      $error("adc_req_valid_o %b dac_valid_o %b irq_o %b known before reset, so the netlist did not start at X",
             u_tb.adc_req_valid_o, u_tb.dac_valid_o, u_tb.irq_o);
    end
    known_locked = 0;
    for (int channel = 0; channel < NumChannels; channel++) begin
      if (!$isunknown(u_tb.locked_o[channel])) known_locked++;
    end
    if (known_locked != 0) begin
      $error("locked_o %b has %0d bits known before reset, so the netlist did not start at X",
             u_tb.locked_o, known_locked);
    end
  end

  // ===========================================================================
  // Control outputs known from the end of reset
  // ===========================================================================

  // The release is the rising edge of rst_ni after its first falling edge
  bit     reset_ended = 1'b0;
  longint checked = 0;
  longint unknown = 0;

  initial begin
    @(negedge u_tb.rst_ni);
    @(posedge u_tb.rst_ni);
    reset_ended = 1'b1;
  end

  always @(negedge u_tb.clk_i) begin
    if (reset_ended) begin
      checked++;
      if ($isunknown({u_tb.pready_o, u_tb.pslverr_o, u_tb.adc_req_valid_o, u_tb.dac_valid_o,
                      u_tb.irq_o, u_tb.locked_o})) begin
        unknown++;
        if (unknown <= ReportLimit) begin
          $error("%0t: control output unknown: pready %b pslverr %b adc_req_valid %b dac_valid %b irq %b locked %h",
                 $time, u_tb.pready_o, u_tb.pslverr_o, u_tb.adc_req_valid_o,
                 u_tb.dac_valid_o, u_tb.irq_o, u_tb.locked_o);
        end
      end
    end
  end

  // ===========================================================================
  // Data outputs known while valid
  // ===========================================================================

  // Read data counts in the last cycle of a read, channel, tag and code
  // while their valid is high
  longint transfers = 0;
  longint unknown_data = 0;

  function automatic void data_unknown(string text);
    unknown_data++;
    if (unknown_data <= ReportLimit) begin
      $error("%0t: %s", $time, text);
    end
  endfunction

  always @(negedge u_tb.clk_i) begin
    if (reset_ended) begin
      if (u_tb.psel_i && u_tb.penable_i && !u_tb.pwrite_i && u_tb.pready_o) begin
        transfers++;
        if ($isunknown(u_tb.prdata_o)) begin
          data_unknown($sformatf("prdata_o %h unknown in a completed read", u_tb.prdata_o));
        end
      end
      if (u_tb.adc_req_valid_o) begin
        transfers++;
        if ($isunknown({u_tb.adc_req_chan_o, u_tb.adc_req_tag_o})) begin
          data_unknown($sformatf("ADC request chan %h tag %h unknown while valid",
                                 u_tb.adc_req_chan_o, u_tb.adc_req_tag_o));
        end
      end
      if (u_tb.dac_valid_o) begin
        transfers++;
        if ($isunknown({u_tb.dac_chan_o, u_tb.dac_code_o})) begin
          data_unknown($sformatf("DAC write chan %h code %h unknown while valid", u_tb.dac_chan_o,
                                 u_tb.dac_code_o));
        end
      end
    end
  end

  final begin
    $display("NOTE    control outputs checked on %0d cycles after reset, unknown on %0d", checked,
             unknown);
    $display("NOTE    data outputs checked on %0d valid cycles after reset, unknown on %0d",
             transfers, unknown_data);
    if (checked == 0) begin
      $error("no cycle after reset was checked");
    end
  end

endmodule
