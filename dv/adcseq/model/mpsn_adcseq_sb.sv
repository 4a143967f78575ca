// =============================================================================
// mpsn_adcseq_sb.sv : Converter sequencer scoreboard
// =============================================================================

module mpsn_adcseq_sb
  import mpsn_adcseq_pkg::*;
#(
    parameter int unsigned NumConv     = 4,
    parameter int unsigned MuxW        = 5,
    parameter int unsigned NumChannels = 32,
    parameter int unsigned NumLasers   = 16,
    parameter int unsigned AdcW        = 12,
    parameter int unsigned LockDepth   = 16
) (
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic [ApbAddrW-1:0]                paddr_i,
    input logic                               psel_i,
    input logic                               penable_i,
    input logic                               pwrite_i,
    input word_t                              pwdata_i,
    input logic [3:0]                         pstrb_i,
    input word_t                              prdata_o,
    input logic                               pready_o,
    input logic                               pslverr_o,
    input logic                               lock_req_valid_i,
    input logic                               lock_req_ready_o,
    input chan_t                              lock_req_chan_i,
    input tag_t                               lock_req_tag_i,
    input logic                               lock_rsp_valid_o,
    input tag_t                               lock_rsp_tag_o,
    input logic [AdcW-1:0]                    lock_rsp_data_o,
    input logic                               lock_rsp_error_o,
    input logic                               safe_valid_o,
    input laser_t                             safe_laser_o,
    input logic                               safe_kind_o,
    input logic [AdcW-1:0]                    safe_data_o,
    input logic                               safe_error_o,
    input logic [NumConv-1:0][MuxW-1:0]       conv_sel_o,
    input logic [NumConv-1:0]                 conv_start_o,
    input logic [NumConv-1:0]                 conv_abort_o,
    input logic [NumConv-1:0]                 conv_eoc_i,
    input logic [NumConv-1:0][AdcW-1:0]       conv_data_i,
    input logic                               irq_o
);

  import mpsn_adcseq_model_pkg::*;

  adcseq_model model;
  longint      cycle;
  bit          seen_reset;
  bit          stopped;

  initial begin
    model       = new(NumConv, MuxW, NumChannels, NumLasers, AdcW, LockDepth);
    model.trace = $test$plusargs("adcseq_trace");
  end

  // ===========================================================================
  // Reset synchronizer copy
  // ===========================================================================

  // The block leaves reset on the third rising edge after rst_ni rises
  logic sync1;
  logic sync2;
  logic sync3;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync1 <= 1'b0;
      sync2 <= 1'b0;
      sync3 <= 1'b0;
    end else begin
      sync1 <= 1'b1;
      sync2 <= sync1;
      sync3 <= sync2;
    end
  end

  always @(negedge rst_ni) seen_reset = 1'b1;

  // ===========================================================================
  // Failure
  // ===========================================================================

  function automatic void stop_run(string text);
    if (stopped) return;
    stopped = 1'b1;
    $display("ERROR: adcseq scoreboard %s", text);
    $display("TEST FAILED");
    $fatal(1, "adcseq scoreboard stopped the run");
  endfunction

  // ===========================================================================
  // Sampling
  // ===========================================================================

  function automatic bit outputs_unknown();
    return $isunknown({prdata_o, pready_o, pslverr_o, lock_req_ready_o, lock_rsp_valid_o,
                       lock_rsp_tag_o, lock_rsp_data_o, lock_rsp_error_o, safe_valid_o,
                       safe_laser_o, safe_kind_o, safe_data_o, safe_error_o, conv_sel_o,
                       conv_start_o, conv_abort_o, irq_o});
  endfunction

  always @(posedge clk_i) begin
    automatic ports_t p;
    // The first edge is skipped: a reset synchronizer whose output starts low
    // gives the block's flops no reset event before their first clock edge
    if (seen_reset && !stopped && cycle > 0) begin
      if (outputs_unknown()) stop_run($sformatf("[%0d] an output is unknown", cycle));
      p.in_reset   = rst_ni !== 1'b1 || sync3 !== 1'b1;
      p.psel       = psel_i === 1'b1;
      p.penable    = penable_i === 1'b1;
      p.pwrite     = pwrite_i === 1'b1;
      p.paddr      = paddr_i;
      p.pwdata     = pwdata_i;
      p.pstrb      = pstrb_i;
      p.prdata     = prdata_o;
      p.pready     = pready_o === 1'b1;
      p.pslverr    = pslverr_o === 1'b1;
      p.req_valid  = lock_req_valid_i === 1'b1;
      p.req_ready  = lock_req_ready_o === 1'b1;
      p.req_chan   = int'(lock_req_chan_i);
      p.req_tag    = int'(lock_req_tag_i);
      p.rsp_valid  = lock_rsp_valid_o === 1'b1;
      p.rsp_tag    = int'(lock_rsp_tag_o);
      p.rsp_data   = int'(lock_rsp_data_o);
      p.rsp_error  = lock_rsp_error_o === 1'b1;
      p.safe_valid = safe_valid_o === 1'b1;
      p.safe_laser = int'(safe_laser_o);
      p.safe_kind  = safe_kind_o === 1'b1;
      p.safe_data  = int'(safe_data_o);
      p.safe_error = safe_error_o === 1'b1;
      p.irq        = irq_o === 1'b1;
      for (int k = 0; k < MaxConv; k++) begin
        if (k < NumConv) begin
          p.sel[k]   = int'(conv_sel_o[k]);
          p.start[k] = conv_start_o[k] === 1'b1;
          p.abort[k] = conv_abort_o[k] === 1'b1;
          p.eoc[k]   = conv_eoc_i[k] === 1'b1;
          p.data[k]  = int'(conv_data_i[k]);
        end else begin
          p.sel[k]   = 0;
          p.start[k] = 1'b0;
          p.abort[k] = 1'b0;
          p.eoc[k]   = 1'b0;
          p.data[k]  = 0;
        end
      end
      model.step(cycle, p);
      if (model.failure != "") stop_run(model.failure);
    end
    cycle <= cycle + 1;
  end

  // ===========================================================================
  // Queries
  // ===========================================================================

  function automatic longint lock_responses();
    return model.lock_responses;
  endfunction

  function automatic longint lock_error_responses();
    return model.lock_error_responses;
  endfunction

  function automatic longint safety_samples();
    return model.safety_samples;
  endfunction

  function automatic longint safety_error_samples();
    return model.safety_error_samples;
  endfunction

  function automatic int lock_open();
    return model.lock_open();
  endfunction

  function automatic int safety_open();
    return model.safety_open();
  endfunction

  function automatic longint conversions(int k);
    return model.total_conversions[k];
  endfunction

  function automatic longint timeouts_seen(int k);
    return model.total_timeouts[k];
  endfunction

  function automatic longint spurious_seen();
    return model.spurious_seen;
  endfunction

  function automatic longint passes_started();
    return model.passes_started;
  endfunction

  function automatic longint worst_lock_latency();
    return model.worst_lock_latency;
  endfunction

  function automatic longint worst_result_latency();
    return model.worst_result_latency;
  endfunction

  function automatic longint alone_results();
    return model.alone_results;
  endfunction

  function automatic longint crowded_results();
    return model.crowded_results;
  endfunction

  function automatic longint worst_alone_latency();
    return model.worst_alone_latency;
  endfunction

  function automatic longint worst_start_delay();
    return model.worst_start_delay;
  endfunction

  function automatic int worst_cal_waits();
    return model.worst_cal_waits;
  endfunction

  function automatic void counter_range(logic [ApbAddrW-1:0] addr, output int lo, output int hi);
    int counter;
    counter = model.counter_of(addr);
    lo      = 0;
    hi      = 0;
    if (counter >= 0) model.counters[counter].range(cycle, lo, hi);
  endfunction

  function automatic void event_range(int bit_index, output bit lo, output bit hi);
    model.event_range(bit_index, cycle, lo, hi);
  endfunction

  function automatic bit conv_failed(int k);
    return model.convs[k].failed;
  endfunction

  function automatic bit idle_sure();
    return model.sure_idle(cycle);
  endfunction

  function automatic int report();
    $display("SUMMARY adcseq scoreboard: %0d lock responses (%0d errors), %0d safety samples (%0d errors), %0d passes",
             model.lock_responses, model.lock_error_responses, model.safety_samples,
             model.safety_error_samples, model.passes_started);
    $display("SUMMARY adcseq scoreboard: %0d reads, %0d writes, %0d refusals, %0d spurious ends, %0d tag races",
             model.reads_compared, model.writes_compared, model.refusals_compared,
             model.spurious_seen, model.races);
    $display("SUMMARY adcseq latencies: lock %0d, result %0d, start delay %0d, calibration read waits %0d",
             model.worst_lock_latency, model.worst_result_latency, model.worst_start_delay,
             model.worst_cal_waits);
    $display("SUMMARY adcseq bounds checked: %0d lock latencies, %0d scan entries, %0d job starts",
             model.lock_bounds_checked, model.scan_bounds_checked, model.start_bounds_checked);
    $display("SUMMARY adcseq result bounds: %0d results alone within 10 cycles (worst %0d), %0d others within NumConv + 11 = %0d (worst of all %0d)",
             model.alone_results, model.worst_alone_latency, model.crowded_results, NumConv + 11,
             model.worst_result_latency);
    return stopped ? 1 : 0;
  endfunction

endmodule
