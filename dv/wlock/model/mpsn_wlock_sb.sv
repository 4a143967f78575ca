// =============================================================================
// mpsn_wlock_sb.sv : Wavelength-lock controller scoreboard
// =============================================================================

module mpsn_wlock_sb #(
    parameter int unsigned NumChannels = 32,
    parameter int unsigned AdcW        = 12
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic [12:0]            paddr_i,
    input logic                   psel_i,
    input logic                   penable_i,
    input logic                   pwrite_i,
    input logic [31:0]            pwdata_i,
    input logic [3:0]             pstrb_i,
    input logic [2:0]             pprot_i,
    input logic [31:0]            prdata_o,
    input logic                   pready_o,
    input logic                   pslverr_o,
    input logic                   adc_req_valid_o,
    input logic                   adc_req_ready_i,
    input logic [5:0]             adc_req_chan_o,
    input logic [7:0]             adc_req_tag_o,
    input logic                   adc_rsp_valid_i,
    input logic [7:0]             adc_rsp_tag_i,
    input logic [AdcW-1:0]        adc_rsp_data_i,
    input logic                   adc_rsp_error_i,
    input logic                   dac_valid_o,
    input logic                   dac_ready_i,
    input logic [5:0]             dac_chan_o,
    input logic [15:0]            dac_code_o,
    input logic                   hold_i,
    input logic [NumChannels-1:0] locked_o,
    input logic                   irq_o
);

  import mpsn_wlock_pkg::*;
  import mpsn_wlock_model_pkg::*;

  localparam int unsigned MaxReports = 20;

  wlock_model  model;
  int unsigned errors;

  // The edge that closes cycle x reads cycle == x
  longint      cycle;
  bit          seen_reset;
  bit          reset_pulse;
  int unsigned high_edges;
  longint      pready_flagged;

  // Checked transactions
  longint      n_dac;
  longint      n_requests;
  longint      n_reads;
  longint      n_writes;
  longint      n_errors;
  longint      n_resets;
  longint      n_reset_cycles;

  initial begin
    model          = new(NumChannels, AdcW);
    model.trace    = $test$plusargs("wlock_sb_trace");
    pready_flagged = -1;
  end

  function automatic void mismatch(string what, string expected, string seen);
    errors++;
    if (errors <= MaxReports) begin
      $error("wlock scoreboard: %s, expected %s, seen %s, cycle %0d", what, expected, seen, cycle);
    end else if (errors == MaxReports + 1) begin
      $display("NOTE    wlock scoreboard: further mismatches are counted, not printed");
    end
  endfunction

  // Catches a reset pulse that falls between two clock edges
  always @(negedge rst_ni) begin
    reset_pulse = 1'b1;
    seen_reset  = 1'b1;
  end

  // ===========================================================================
  // Reset
  // ===========================================================================

  // The block leaves reset at the second rising edge after rst_ni rises, and
  // every output is low until then.
  function automatic bit block_in_reset();
    bit in_reset;
    if (!rst_ni) begin
      high_edges = 0;
      in_reset   = 1'b1;
    end else begin
      if (reset_pulse) high_edges = 0;
      in_reset = high_edges < 2;
      if (high_edges < 2) high_edges++;
    end
    reset_pulse = 1'b0;
    return in_reset;
  endfunction

  function automatic void check_reset_outputs();
    if ({prdata_o, pready_o, pslverr_o, adc_req_valid_o, adc_req_chan_o, adc_req_tag_o,
         dac_valid_o, dac_chan_o, dac_code_o, locked_o, irq_o} !== '0) begin
      mismatch("outputs in reset", "all low",
               $sformatf("pready %b pslverr %b prdata %h adc_req %b dac %b locked %h irq %b",
                         pready_o, pslverr_o, prdata_o, adc_req_valid_o, dac_valid_o, locked_o,
                         irq_o));
    end
  endfunction

  // ===========================================================================
  // Comparison
  // ===========================================================================

  function automatic void check_adc(model_out_t exp);
    if (adc_req_valid_o !== exp.adc_req_valid) begin
      mismatch("adc_req_valid_o", $sformatf("%b chan %0d tag %h", exp.adc_req_valid,
                                            exp.adc_req_chan, exp.adc_req_tag),
               $sformatf("%b chan %0d tag %h", adc_req_valid_o, adc_req_chan_o, adc_req_tag_o));
    end else if (exp.adc_req_valid) begin
      if (adc_req_chan_o !== exp.adc_req_chan || adc_req_tag_o !== exp.adc_req_tag) begin
        mismatch("ADC request", $sformatf("chan %0d tag %h", exp.adc_req_chan, exp.adc_req_tag),
                 $sformatf("chan %0d tag %h", adc_req_chan_o, adc_req_tag_o));
      end else if (adc_req_ready_i) begin
        n_requests++;
      end
    end
  endfunction

  function automatic void check_dac(model_out_t exp);
    if (dac_valid_o !== exp.dac_valid) begin
      mismatch("dac_valid_o", $sformatf("%b chan %0d code %h", exp.dac_valid, exp.dac_chan,
                                        exp.dac_code),
               $sformatf("%b chan %0d code %h", dac_valid_o, dac_chan_o, dac_code_o));
    end else if (exp.dac_valid) begin
      if (dac_chan_o !== exp.dac_chan || dac_code_o !== exp.dac_code) begin
        mismatch("DAC write", $sformatf("chan %0d code %h", exp.dac_chan, exp.dac_code),
                 $sformatf("chan %0d code %h", dac_chan_o, dac_code_o));
      end else if (dac_ready_i) begin
        n_dac++;
      end
    end
  endfunction

  function automatic void check_status(model_out_t exp);
    if (locked_o !== exp.locked[NumChannels-1:0]) begin
      mismatch("locked_o", $sformatf("%h", exp.locked[NumChannels-1:0]),
               $sformatf("%h", locked_o));
    end
    if (irq_o !== exp.irq) mismatch("irq_o", $sformatf("%b", exp.irq), $sformatf("%b", irq_o));
  endfunction

  // The cycle of pready_o is checked in every cycle of an access phase, and
  // reported once an access. Outside access phases pready_o is not defined.
  function automatic void check_apb(model_out_t exp);
    if (!exp.access) return;
    if (pready_o !== exp.pready) begin
      if (pready_flagged != model.acc.start) begin
        pready_flagged = model.acc.start;
        mismatch($sformatf("pready_o of %s %s", exp.read ? "read" : "write", exp.what),
                 $sformatf("%b", exp.pready), $sformatf("%b", pready_o));
      end
      return;
    end
    if (!exp.pready) return;
    if (exp.read) n_reads++;
    else n_writes++;
    if (pslverr_o !== exp.pslverr) begin
      mismatch($sformatf("pslverr_o of %s %s", exp.read ? "read" : "write", exp.what),
               $sformatf("%b", exp.pslverr), $sformatf("%b", pslverr_o));
      return;
    end
    if (exp.pslverr) n_errors++;
    if (!exp.read) return;
    if (((prdata_o ^ exp.prdata) & exp.prdata_mask) !== '0) begin
      mismatch($sformatf("read of %s", exp.what),
               $sformatf("%h (mask %h)", exp.prdata, exp.prdata_mask), $sformatf("%h", prdata_o));
    end
  endfunction

  // ===========================================================================
  // Clock
  // ===========================================================================

  always @(posedge clk_i) begin
    model_in_t  inputs;
    model_out_t exp;

    if (!seen_reset && rst_ni !== 1'b0) begin
      reset_pulse = 1'b0;
    end else begin
      seen_reset = 1'b1;
      if (block_in_reset()) begin
        if (n_reset_cycles == 0 || model.release_cycle != model.cycle) n_resets++;
        n_reset_cycles++;
        // The first edge after the start may still show the random start
        // value of flops whose reset net saw no falling edge
        if (n_reset_cycles > 1) check_reset_outputs();
        model.reset_cycle(hold_i);
      end else begin
        inputs.psel          = psel_i;
        inputs.penable       = penable_i;
        inputs.pwrite        = pwrite_i;
        inputs.paddr         = paddr_i;
        inputs.pwdata        = pwdata_i;
        inputs.pstrb         = pstrb_i;
        inputs.pready        = pready_o;
        inputs.adc_req_ready = adc_req_ready_i;
        inputs.adc_rsp_valid = adc_rsp_valid_i;
        inputs.adc_rsp_tag   = adc_rsp_tag_i;
        inputs.adc_rsp_data  = sample_t'(adc_rsp_data_i);
        inputs.adc_rsp_error = adc_rsp_error_i;
        inputs.dac_ready     = dac_ready_i;
        inputs.hold          = hold_i;
        model.step(inputs, exp);
        if (model.trace && (adc_req_valid_o || exp.adc_req_valid)) begin
          $display("SB      [%0d] ADC request seen %b chan %0d tag %h ready %b, expected %b chan %0d tag %h",
                   model.cycle - 1, adc_req_valid_o, adc_req_chan_o, adc_req_tag_o, adc_req_ready_i,
                   exp.adc_req_valid, exp.adc_req_chan, exp.adc_req_tag);
        end
        if (model.trace && (dac_valid_o || exp.dac_valid)) begin
          $display("SB      [%0d] DAC seen %b chan %0d code %h ready %b, expected %b chan %0d code %h",
                   model.cycle - 1, dac_valid_o, dac_chan_o, dac_code_o, dac_ready_i, exp.dac_valid,
                   exp.dac_chan, exp.dac_code);
        end
        check_adc(exp);
        check_dac(exp);
        check_status(exp);
        check_apb(exp);
      end
    end
    cycle++;
  end

  // ===========================================================================
  // Summary
  // ===========================================================================

  function automatic int unsigned report();
    $display("INFO    wlock scoreboard: %0d cycles checked, %0d resets", model.n_cycles, n_resets);
    $display("INFO    wlock scoreboard: %0d DAC writes, %0d ADC requests, %0d responses",
             n_dac, n_requests, model.n_responses);
    $display("INFO    wlock scoreboard: %0d engine operations, %0d ticks, %0d skipped slots, %0d discarded requests, %0d cycles with a discard count waiting behind another",
             model.n_ops, model.n_ticks, model.n_skips, model.n_discarded, model.n_discards_behind);
    $display("INFO    wlock scoreboard: %0d reads, %0d writes, %0d answered with an error",
             n_reads, n_writes, n_errors);
    $display("INFO    wlock scoreboard: window reads %0d, writes %0d, commands %0d",
             model.n_window_reads, model.n_window_writes, model.n_commands);
    $display("INFO    wlock scoreboard: %0d mismatches", errors);
    return errors;
  endfunction

endmodule
