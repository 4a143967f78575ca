// =============================================================================
// mpsn_lsafe_sb.sv : Laser safety monitor cycle scoreboard
// =============================================================================

module mpsn_lsafe_sb #(
    parameter int unsigned NumLasers  = 16,
    parameter int unsigned AdcW       = 12,
    parameter int unsigned TickCycles = 450
) (
    input logic                 clk_i,
    input logic                 ref_clk_i,
    input logic                 rst_ni,
    input logic [11:0]          paddr_i,
    input logic                 psel_i,
    input logic                 penable_i,
    input logic                 pwrite_i,
    input logic [31:0]          pwdata_i,
    input logic [3:0]           pstrb_i,
    input logic [31:0]          prdata_o,
    input logic                 pready_o,
    input logic                 pslverr_o,
    input logic                 sample_valid_i,
    input logic [5:0]           sample_laser_i,
    input logic                 sample_kind_i,
    input logic [AdcW-1:0]      sample_data_i,
    input logic                 sample_error_i,
    input logic [NumLasers-1:0] trip_ni,
    input logic                 interlock_ok_i,
    input logic [NumLasers-1:0] laser_en_o,
    input logic                 fault_o,
    input logic                 irq_o
);

  import mpsn_lsafe_pkg::*;
  import mpsn_lsafe_model_pkg::*;

  lsafe_model  model;
  int unsigned errors;
  bit          suspended;
  bit          stopped;
  bit          keep_suspended;
  bit          trace;
  longint      trace_from;
  longint      trace_to;

  // The edge that closes cycle x reads cycle == x
  longint      cycle;
  longint      compared_cycles;
  longint      compared_reads;
  longint      compared_writes;
  longint      compared_errors;

  // Asynchronous inputs between two edges
  logic [63:0] trip_low_seen;
  bit          ilk_open_seen;
  bit          rst_pulse;

  initial begin
    model = new(NumLasers, AdcW, TickCycles);
    trace         = $test$plusargs("lsafe_sb_trace");
    if (!$value$plusargs("TRACE_FROM=%d", trace_from)) trace_from = 0;
    if (!$value$plusargs("TRACE_TO=%d", trace_to)) trace_to = 1 << 40;
    trip_low_seen = '0;
    ilk_open_seen = 1'b0;
    rst_pulse     = 1'b0;
  end

  bit ref_started;
  always @(posedge ref_clk_i) begin
    ref_started = 1'b1;
  end

  always @(trip_ni) begin
    trip_low_seen = trip_low_seen | 64'(~trip_ni);
  end

  always @(interlock_ok_i) begin
    if (interlock_ok_i !== 1'b1) ilk_open_seen = 1'b1;
  end

  always @(negedge rst_ni) begin
    rst_pulse = 1'b1;
    if (suspended && !stopped && !keep_suspended) begin
      model     = new(NumLasers, AdcW, TickCycles);
      suspended = 1'b0;
      $display("NOTE    [%0d] lsafe scoreboard resumes at reset", cycle);
    end
  end

  // ===========================================================================
  // Control from the tests
  // ===========================================================================

  // Comparison stops until the next reset, for stimulus whose outcome the
  // model gives only as a bound (stopped or slowed clocks, tight watch limits)
  function automatic void suspend(string reason, bit through_resets = 1'b0);
    if (!suspended) $display("NOTE    [%0d] lsafe scoreboard suspended: %s", cycle, reason);
    suspended      = 1'b1;
    keep_suspended = through_resets;
  endfunction

  function automatic void release_at_reset();
    keep_suspended = 1'b0;
  endfunction

  // State of one laser as the model holds it, to steer random stimulus
  function automatic state_e laser_state(int k);
    return model.st.las[k].state;
  endfunction

  function automatic bit laser_flipped(int k);
    return model.st.las[k].flip != '0;
  endfunction

  // A register as the model holds it, for a test that checks a read itself
  function automatic logic [31:0] register_value(logic [11:0] addr);
    return model.read_value(addr);
  endfunction

  function automatic int unsigned report();
    $display("SUMMARY lsafe scoreboard: %0d cycles, %0d reads, %0d writes, %0d error responses compared, %0d mismatches",
             compared_cycles, compared_reads, compared_writes, compared_errors, errors);
    $display("SUMMARY lsafe causes latched since the last model reset, bits 0 to 8: %0d %0d %0d %0d %0d %0d %0d %0d %0d",
             model.cause_counts[0], model.cause_counts[1], model.cause_counts[2],
             model.cause_counts[3], model.cause_counts[4], model.cause_counts[5],
             model.cause_counts[6], model.cause_counts[7], model.cause_counts[8]);
    return errors;
  endfunction

  // ===========================================================================
  // Comparison and step
  // ===========================================================================

  function automatic string differs(model_out_t want);
    logic [NumLasers-1:0] en_want;
    en_want = want.laser_en[NumLasers-1:0];
    if (laser_en_o !== en_want) begin
      return $sformatf("laser_en_o expected %h, seen %h", en_want, laser_en_o);
    end
    if (fault_o !== want.fault) return $sformatf("fault_o expected %b, seen %b", want.fault, fault_o);
    if (irq_o !== want.irq) return $sformatf("irq_o expected %b, seen %b", want.irq, irq_o);
    if (want.in_reset && pready_o !== 1'b0) return $sformatf("pready_o expected 0 in reset, seen %b", pready_o);
    if (want.access && pready_o !== want.pready) begin
      return $sformatf("pready_o expected %b, seen %b (address %03h)", want.pready, pready_o, paddr_i);
    end
    if (want.done && pslverr_o !== want.pslverr) begin
      return $sformatf("pslverr_o expected %b, seen %b (%s %03h data %08h strobes %h)", want.pslverr,
                       pslverr_o, want.write ? "write" : "read", paddr_i, pwdata_i, pstrb_i);
    end
    if (want.done && !want.write && prdata_o !== want.prdata) begin
      return $sformatf("prdata_o expected %08h, seen %08h (read %03h)", want.prdata, prdata_o, paddr_i);
    end
    return "";
  endfunction

  always @(posedge clk_i) begin
    automatic model_in_t  in;
    automatic model_out_t want;

    in.rst_n         = rst_ni === 1'b1;
    in.rst_pulse     = rst_pulse;
    in.psel          = psel_i === 1'b1;
    in.penable       = penable_i === 1'b1;
    in.pwrite        = pwrite_i === 1'b1;
    in.paddr         = paddr_i;
    in.pwdata        = pwdata_i;
    in.pstrb         = pstrb_i;
    in.sample_valid  = sample_valid_i === 1'b1;
    in.sample_laser  = sample_laser_i;
    in.sample_kind   = sample_kind_i;
    in.sample_data   = 16'(sample_data_i);
    in.sample_error  = sample_error_i === 1'b1;
    in.trip_low_now  = 64'(~trip_ni);
    in.trip_low_seen = trip_low_seen | in.trip_low_now;
    in.ilk_open_now  = interlock_ok_i !== 1'b1;
    in.ilk_open_seen = ilk_open_seen || in.ilk_open_now;
    trip_low_seen    = in.trip_low_now;
    ilk_open_seen    = in.ilk_open_now;
    rst_pulse        = 1'b0;

    // The block starts from a random state, and a reset synchronizer whose
    // output starts low gives its flops no event before their first clock
    // edge, so comparison starts once both clocks have had an edge
    if (!suspended && cycle > 0 && ref_started) begin
      string diff;
      model.outputs(in, want);
      diff = differs(want);
      compared_cycles++;
      if (want.done) begin
        if (want.write) compared_writes++;
        else compared_reads++;
        if (want.pslverr) compared_errors++;
      end
      if (diff != "") begin
        errors++;
        $error("lsafe scoreboard: cycle %0d, %s", cycle, diff);
        stopped   = 1'b1;
        suspended = 1'b1;
      end else begin
        model.advance(in);
        if (trace && cycle >= trace_from && cycle <= trace_to) begin
          $display("TRACE   [%0d] laser 0 state %0d causes %h | events %h first %b%b gbits %h interlock %b%b%b",
                   cycle, model.st.las[0].state, model.st.las[0].causes, model.st.events,
                   model.st.first_a.valid, model.st.first_b.valid, model.st.gbits,
                   model.st.ilk_catcher, model.st.ilk_sync1, model.st.ilk_sync2);
        end
      end
    end
    cycle <= cycle + 1;
  end

endmodule
