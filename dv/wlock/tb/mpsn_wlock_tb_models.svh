// =============================================================================
// mpsn_wlock_tb_models.svh : Ring, ADC and DAC models
// =============================================================================

// =============================================================================
// Ring model
// =============================================================================

// Every position is in heater codes, every time in cycles
real    ring_fwhm;
real    ring_peak;
real    ring_depth;
real    ring_crosstalk;
real    ring_tau;
real    ring_base    [NumChannels];
real    ring_offset  [NumChannels];
bit     ring_through [NumChannels];
bit     laser_on     [NumChannels];
real    plan         [NumChannels];

// Height of the resonance, and a second resonance at an offset from it
// (height 0 for none)
real    ring_height        [NumChannels];
real    ring_second_offset [NumChannels];
real    ring_second_height [NumChannels];

// First-order heater, state at heat_time toward heat_code
real    heat_code    [NumChannels];
real    heat_state   [NumChannels];
longint heat_time    [NumChannels];

// Ambient drift, common to every ring
real    drift_level;
real    drift_rate;
longint drift_start;
real    drift_sine_amp;
real    drift_sine_period;
longint drift_sine_start;

function automatic real heater_at(int c, longint t);
  if (c < 0 || c >= NumChannels) begin
    return 0.0;
  end
  if (t <= heat_time[c]) begin
    return heat_state[c];
  end
  return heat_code[c] + (heat_state[c] - heat_code[c]) * $exp(-real'(t - heat_time[c]) / ring_tau);
endfunction

function automatic void heater_apply(int c, int code, longint t);
  heat_state[c] = heater_at(c, t);
  heat_time[c]  = t;
  heat_code[c]  = real'(code);
endfunction

function automatic real drift_at(longint t);
  real level;
  level = drift_level;
  if (drift_rate != 0.0) begin
    level += drift_rate * real'(t - drift_start);
  end
  if (drift_sine_amp != 0.0) begin
    level += drift_sine_amp * $sin(2.0 * Pi * real'(t - drift_sine_start) / drift_sine_period);
  end
  return level;
endfunction

// Ramp of the ambient drift, in codes per cycle from now on
function automatic void drift_ramp(real rate);
  drift_level = drift_level + drift_rate * real'(cycle - drift_start);
  drift_rate  = rate;
  drift_start = cycle;
endfunction

function automatic real resonance_at(int c, longint t);
  return ring_base[c] + ring_offset[c] + drift_at(t);
endfunction

// Own heater code at which channel c resonates, with its neighbours as at t
function automatic real lock_point(int c, longint t);
  return resonance_at(c, t) - ring_crosstalk * (heater_at(c - 1, t) + heater_at(c + 1, t));
endfunction

function automatic real optical_power(int c, longint t);
  real u;
  real line;
  if (!laser_on[c]) begin
    return 0.0;
  end
  u    = 2.0 * (heater_at(c, t) - lock_point(c, t)) / ring_fwhm;
  line = ring_height[c] / (1.0 + u * u);
  if (ring_second_height[c] > 0.0) begin
    u    = 2.0 * (heater_at(c, t) - lock_point(c, t) - ring_second_offset[c]) / ring_fwhm;
    line += ring_second_height[c] / (1.0 + u * u);
  end
  return ring_through[c] ? ring_peak * (1.0 - ring_depth * line) : ring_peak * line;
endfunction

// Rings placed so that each channel resonates at its planned code when every
// neighbour also sits at its own
function automatic void place_rings();
  for (int c = 0; c < NumChannels; c++) begin
    ring_base[c] = plan[c] + ring_crosstalk * ((c > 0 ? plan[c-1] : 0.0) +
                                               (c < NumChannels - 1 ? plan[c+1] : 0.0));
  end
endfunction

function automatic void plan_spread();
  for (int c = 0; c < NumChannels; c++) begin
    plan[c] = (NumChannels == 1) ? 30000.0 : 6000.0 + 52000.0 * real'(c) / real'(NumChannels - 1);
  end
  place_rings();
endfunction

// =============================================================================
// ADC model
// =============================================================================

typedef enum int {
  AdcGood,
  AdcFlagged,
  AdcLost,
  AdcLate,
  AdcTwice,
  AdcDelay
} adc_fate_e;

typedef struct {
  logic [TagW-1:0] tag;
  logic [AdcW-1:0] data;
  bit              error;
  longint          due;
} adc_answer_t;

real         adc_gain;
real         adc_offset;
real         adc_noise;
int          adc_latency_min;
int          adc_latency_max;
int          adc_ready_pct;
longint      adc_ready_low_until;
bit          adc_ready_low;

// Random faults, per thousand requests, and stray answers per thousand cycles
int          adc_flagged_pml;
int          adc_lost_pml;
int          adc_late_pml;
int          adc_twice_pml;
int          adc_stray_pml;

// Directed fate of the next requests of a channel (-1 for every request)
adc_fate_e   adc_force_fate  [NumChannels];
int          adc_force_count [NumChannels];
int          adc_force_delay [NumChannels];

adc_answer_t adc_answers[$];

// Requests as the block sees them, at most one outstanding a channel
bit              out_busy      [NumChannels];
logic [TagW-1:0] out_tag       [NumChannels];
longint          out_xfer      [NumChannels];
int              out_limit     [NumChannels];
bit              out_discarded [NumChannels];
int              req_count     [NumChannels];
logic [1:0]      req_last      [NumChannels];

// Request offer in progress
bit              offer_active;
logic [ChanW-1:0] offer_chan;
logic [TagW-1:0] offer_tag;
bit              slot_check;

// Expected counts since the last reset of the block
int unsigned exp_dropped;
int unsigned exp_flagged;
int unsigned exp_timeouts;
int unsigned exp_discarded;
int unsigned exp_ignored;
int unsigned exp_missing   [NumChannels];

// Activity for the tests
longint      adc_xfer_cycle   [NumChannels];
int unsigned adc_requests     [NumChannels];
int unsigned adc_strays_sent;

// Samples of matched good responses, as the block takes them
bit          sample_log_on    [NumChannels];
int          sample_log       [NumChannels][$];

function automatic real gauss();
  real u1;
  real u2;
  u1 = (real'($urandom) + 1.0) / 4294967297.0;
  u2 = real'($urandom) / 4294967296.0;
  return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * Pi * u2);
endfunction

function automatic logic [AdcW-1:0] adc_convert(int c, longint t);
  real value;
  int  code;
  value = adc_offset + adc_gain * optical_power(c, t) + adc_noise * gauss();
  if (value <= 0.0) begin
    return '0;
  end
  if (value >= real'(AdcMax)) begin
    return AdcW'(AdcMax);
  end
  code = $rtoi(value + 0.5);
  return AdcW'(code > AdcMax ? AdcMax : code);
endfunction

function automatic void adc_answer(logic [TagW-1:0] tag, logic [AdcW-1:0] data, bit error,
                                   longint due);
  adc_answer_t answer;
  answer.tag   = tag;
  answer.data  = data;
  answer.error = error;
  answer.due   = due;
  adc_answers.push_back(answer);
endfunction

function automatic int adc_latency();
  return $urandom_range(adc_latency_min, adc_latency_max);
endfunction

// End of an outstanding request, counted as the block must count it
function automatic void adc_end(int c, bit missing, bit flagged);
  out_busy[c] = 1'b0;
  if (out_discarded[c]) begin
    exp_discarded++;
  end else if (missing) begin
    exp_missing[c]++;
    if (flagged) begin
      exp_flagged++;
    end else begin
      exp_timeouts++;
    end
  end
  out_discarded[c] = 1'b0;
endfunction

// The timeout of a request is the one in force at its transfer
function automatic void adc_judge(longint now, logic [TagW-1:0] tag, logic [AdcW-1:0] data,
                                  bit error);
  int c;
  c = int'(tag[TagW-1:CountTagW]);
  if (c < NumChannels && out_busy[c] && out_tag[c] == tag && now >= out_xfer[c] + 1 &&
      now <= out_xfer[c] + out_limit[c] - 1) begin
    if (sample_log_on[c] && !error && !out_discarded[c]) begin
      sample_log[c].push_back(int'(data));
    end
    adc_end(c, error, error);
  end else begin
    exp_dropped++;
  end
endfunction

function automatic void adc_take(longint now, int limit);
  int              c;
  logic [TagW-1:0] tag;
  logic [AdcW-1:0] sample;
  adc_fate_e       fate;
  int              pick;
  int              delay;
  c   = int'(adc_req_chan_o);
  tag = adc_req_tag_o;
  if (c >= NumChannels) begin
    fail($sformatf("ADC request for channel %0d, only %0d built", c, NumChannels));
    return;
  end
  if (int'(tag[TagW-1:CountTagW]) != c) begin
    fail($sformatf("ADC request tag %02h does not carry its channel %0d", tag, c));
  end
  if (tag[CountTagW-1:0] != ((req_count[c] > 0) ? req_last[c] + 2'd1 : 2'd0)) begin
    fail($sformatf("ADC request count of channel %0d is %0d after %0d requests", c, tag[1:0],
                   req_count[c]));
  end
  if (out_busy[c]) begin
    fail($sformatf("channel %0d has two ADC requests outstanding", c));
  end
  out_busy[c]       = 1'b1;
  out_tag[c]        = tag;
  out_xfer[c]       = now;
  out_limit[c]      = limit;
  out_discarded[c]  = 1'b0;
  req_count[c]++;
  req_last[c]       = tag[CountTagW-1:0];
  adc_xfer_cycle[c] = now;
  adc_requests[c]++;
  sample = adc_convert(c, now);

  // Fate of the request
  fate  = AdcGood;
  delay = adc_latency();
  if (adc_force_count[c] != 0) begin
    fate = adc_force_fate[c];
    if (adc_force_delay[c] > 0) begin
      delay = adc_force_delay[c];
    end
    if (adc_force_count[c] > 0) begin
      adc_force_count[c]--;
    end
  end else begin
    pick = $urandom_range(0, 999);
    if (pick < adc_flagged_pml) begin
      fate = AdcFlagged;
    end else if (pick < adc_flagged_pml + adc_lost_pml) begin
      fate = AdcLost;
    end else if (pick < adc_flagged_pml + adc_lost_pml + adc_late_pml) begin
      fate = AdcLate;
    end else if (pick < adc_flagged_pml + adc_lost_pml + adc_late_pml + adc_twice_pml) begin
      fate = AdcTwice;
    end
  end

  case (fate)
    AdcGood, AdcDelay: adc_answer(tag, sample, 1'b0, now + delay);
    AdcFlagged:        adc_answer(tag, AdcW'($urandom), 1'b1, now + delay);
    AdcLost:           ;
    AdcLate:           adc_answer(tag, sample, 1'b0, now + limit + $urandom_range(0, 6));
    default: begin
      adc_answer(tag, sample, 1'b0, now + delay);
      adc_answer(tag, sample, 1'b0, now + delay + $urandom_range(1, 40));
    end
  endcase
endfunction

// A tag that can match no request, now or in the next cycle
function automatic logic [TagW-1:0] stray_tag(output bit found);
  int         c;
  logic [1:0] count;
  found = 1'b1;
  if (NumChannels < MaxChannels && $urandom_range(0, 1) == 1) begin
    c = $urandom_range(NumChannels, MaxChannels - 1);
    return {ChanW'(c), 2'($urandom)};
  end
  c = $urandom_range(0, NumChannels - 1);
  do begin
    count = 2'($urandom);
  end while ((out_busy[c] && count == out_tag[c][1:0]) ||
             count == ((req_count[c] > 0) ? req_last[c] + 2'd1 : 2'd0));
  return {ChanW'(c), count};
endfunction

function automatic void adc_stray_now(int count);
  for (int i = 0; i < count; i++) begin
    logic [TagW-1:0] tag;
    bit              found;
    tag = stray_tag(found);
    if (found) begin
      adc_answer(tag, AdcW'($urandom), 1'($urandom), cycle + 1);
      adc_strays_sent++;
    end
  end
endfunction

// A request is issued in a cycle of its channel's slot and first offered in
// the cycle after, and no slot starts after RUN is cleared
function automatic void check_slot(longint now, int c);
  longint issued;
  longint offset;
  int     frame;
  if (!slot_check || !mirror_run_known) begin
    return;
  end
  issued = now - 1;
  offset = issued - slot_zero_cycle;
  frame  = NumChannels * int'(mirror_slot_cycles);
  if (offset < 0 || (offset % frame) / mirror_slot_cycles != c ||
      (!mirror_run && issued - offset % mirror_slot_cycles > run_stop_cycle)) begin
    fail($sformatf("ADC request of channel %0d first offered in cycle %0d, outside its slot",
                   c, now));
  end
endfunction

logic            adc_next_ready;
logic            adc_next_valid;
logic [TagW-1:0] adc_next_tag;
logic [AdcW-1:0] adc_next_data;
logic            adc_next_error;

function automatic void adc_edge();
  longint now;
  bit     in_reset;
  int     limit;
  int     pick;
  now      = cycle;
  in_reset = sampled_in_reset();
  limit    = timeout_in_use();

  // Answer of this cycle, then the requests that time out in it
  if (adc_rsp_valid_i === 1'b1) begin
    if (in_reset) begin
      exp_ignored++;
    end else begin
      adc_judge(now, adc_rsp_tag_i, adc_rsp_data_i, adc_rsp_error_i);
    end
  end
  if (!in_reset) begin
    for (int c = 0; c < NumChannels; c++) begin
      if (out_busy[c] && now >= out_xfer[c] + out_limit[c]) begin
        adc_end(c, 1'b1, 1'b0);
      end
    end
  end

  // Request port
  if (in_reset) begin
    offer_active = 1'b0;
  end else if (adc_req_valid_o === 1'b1) begin
    if (!offer_active) begin
      offer_active = 1'b1;
      offer_chan   = adc_req_chan_o;
      offer_tag    = adc_req_tag_o;
      check_slot(now, int'(adc_req_chan_o));
    end else if (adc_req_chan_o != offer_chan || adc_req_tag_o != offer_tag) begin
      fail("ADC request changed before its transfer");
    end
    if (adc_req_ready_i) begin
      offer_active = 1'b0;
      adc_take(now, limit);
    end
  end else if (offer_active) begin
    fail("ADC request withdrawn before its transfer");
    offer_active = 1'b0;
  end

  // Answer for the next cycle, earliest due first
  pick = -1;
  foreach (adc_answers[i]) begin
    if (adc_answers[i].due <= now + 1 && (pick < 0 || adc_answers[i].due < adc_answers[pick].due)) begin
      pick = i;
    end
  end
  adc_next_tag   = TagW'($urandom);
  adc_next_data  = AdcW'($urandom);
  adc_next_error = 1'($urandom);
  adc_next_valid = 1'b0;
  if (pick >= 0) begin
    adc_next_valid = 1'b1;
    adc_next_tag   = adc_answers[pick].tag;
    adc_next_data  = adc_answers[pick].data;
    adc_next_error = adc_answers[pick].error;
    adc_answers.delete(pick);
  end else if (adc_stray_pml > 0 && $urandom_range(0, 999) < adc_stray_pml) begin
    bit found;
    adc_next_tag = stray_tag(found);
    if (found) begin
      adc_next_valid = 1'b1;
      adc_strays_sent++;
    end
  end

  adc_next_ready = 1'b1;
  if (adc_ready_low || now + 1 < adc_ready_low_until) begin
    adc_next_ready = 1'b0;
  end else if (adc_ready_pct < 100 && $urandom_range(0, 99) >= adc_ready_pct) begin
    adc_next_ready = 1'b0;
  end
endfunction

always @(posedge clk_i) begin
  adc_edge();
  adc_req_ready_i <= adc_next_ready;
  adc_rsp_valid_i <= adc_next_valid;
  adc_rsp_tag_i   <= adc_next_tag;
  adc_rsp_data_i  <= adc_next_data;
  adc_rsp_error_i <= adc_next_error;
end

// =============================================================================
// DAC model
// =============================================================================

int          dac_ready_pct;
longint      dac_stall_until;
bit          dac_stall;
int          dac_code     [NumChannels];
int          dac_prev     [NumChannels];
longint      dac_cycle    [NumChannels];
int unsigned dac_writes   [NumChannels];
int unsigned dac_total;
bit          code_log_on  [NumChannels];
int          code_log     [NumChannels][$];
longint      code_time    [NumChannels][$];

// Dither midpoints: a code exactly 2A below the one before closes a plus
// phase, and both share the bias of the update
int          bias_seen       [NumChannels];
longint      bias_seen_cycle [NumChannels];
real         bias_detune     [NumChannels];
int unsigned bias_count      [NumChannels];

// Detuning statistics while LOCKED
bit          meas_on;
int unsigned meas_count [NumChannels];
real         meas_sum   [NumChannels];
real         meas_abs   [NumChannels];
real         meas_worst [NumChannels];

bit               dac_offer_active;
logic [ChanW-1:0] dac_offer_chan;
logic [CodeW-1:0] dac_offer_code;
logic             dac_next_ready;

function automatic int dither_amplitude(int c);
  return int'(mirror_profile[mirror_config[c][0][5:4]][2][15:0]);
endfunction

function automatic void dac_take(longint now, int c, int code);
  int  previous;
  int  amplitude;
  real detune;
  heater_apply(c, code, now);
  previous      = dac_code[c];
  dac_prev[c]   = previous;
  dac_code[c]   = code;
  dac_cycle[c]  = now;
  dac_writes[c]++;
  dac_total++;
  if (code_log_on[c]) begin
    code_log[c].push_back(code);
    code_time[c].push_back(now);
  end
  amplitude = dither_amplitude(c);
  if (previous >= 0 && amplitude > 0 && previous - code == 2 * amplitude) begin
    detune                = real'(code + amplitude) - lock_point(c, now);
    bias_seen[c]          = code + amplitude;
    bias_seen_cycle[c]    = now;
    bias_detune[c]        = detune;
    bias_count[c]++;
    if (meas_on && locked_o[c]) begin
      meas_count[c]++;
      meas_sum[c] += detune;
      meas_abs[c] += (detune < 0.0) ? -detune : detune;
      if ((detune < 0.0 ? -detune : detune) > meas_worst[c]) begin
        meas_worst[c] = (detune < 0.0) ? -detune : detune;
      end
    end
  end
endfunction

function automatic void dac_edge();
  longint now;
  bit     in_reset;
  now      = cycle;
  in_reset = sampled_in_reset();
  if (in_reset) begin
    dac_offer_active = 1'b0;
  end else if (dac_valid_o === 1'b1) begin
    if (int'(dac_chan_o) >= NumChannels) begin
      fail($sformatf("DAC write for channel %0d, only %0d built", dac_chan_o, NumChannels));
    end else if (dac_offer_active && (dac_chan_o != dac_offer_chan || dac_code_o != dac_offer_code)) begin
      fail("DAC write changed before its transfer");
    end
    dac_offer_active = 1'b1;
    dac_offer_chan   = dac_chan_o;
    dac_offer_code   = dac_code_o;
    if (dac_ready_i) begin
      dac_offer_active = 1'b0;
      if (int'(dac_chan_o) < NumChannels) begin
        dac_take(now, int'(dac_chan_o), int'(dac_code_o));
      end
    end
  end else if (dac_offer_active) begin
    fail("DAC write withdrawn before its transfer");
    dac_offer_active = 1'b0;
  end

  dac_next_ready = 1'b1;
  if (dac_stall || now + 1 < dac_stall_until) begin
    dac_next_ready = 1'b0;
  end else if (dac_ready_pct < 100 && $urandom_range(0, 99) >= dac_ready_pct) begin
    dac_next_ready = 1'b0;
  end
endfunction

always @(posedge clk_i) begin
  dac_edge();
  dac_ready_i <= dac_next_ready;
end

// =============================================================================
// Model set-up
// =============================================================================

// Reference conditions of the targets
function automatic void models_init();
  ring_fwhm         = 512.0;
  ring_peak         = (AdcW >= 12) ? 3000.0 : 3000.0 / real'(1 << (12 - AdcW));
  ring_depth        = 1.0;
  ring_crosstalk    = 0.05;
  ring_tau          = real'(NumChannels * MinSlotCycles) / 4.0;
  drift_level       = 0.0;
  drift_rate        = 0.0;
  drift_start       = 0;
  drift_sine_amp    = 0.0;
  drift_sine_period = 1.0;
  drift_sine_start  = 0;
  adc_gain          = 1.0;
  adc_offset        = 0.0;
  adc_noise         = 2.0;
  adc_latency_min   = 6;
  adc_latency_max   = 6;
  adc_ready_pct     = 100;
  adc_ready_low     = 1'b0;
  adc_ready_low_until = 0;
  adc_flagged_pml   = 0;
  adc_lost_pml      = 0;
  adc_late_pml      = 0;
  adc_twice_pml     = 0;
  adc_stray_pml     = 0;
  adc_strays_sent   = 0;
  slot_check        = 1'b1;
  dac_ready_pct     = 100;
  dac_stall         = 1'b0;
  dac_stall_until   = 0;
  dac_total         = 0;
  meas_on           = 1'b0;
  for (int c = 0; c < NumChannels; c++) begin
    ring_offset[c]     = 0.0;
    ring_through[c]    = 1'b0;
    laser_on[c]        = 1'b1;
    ring_height[c]     = 1.0;
    ring_second_offset[c] = 0.0;
    ring_second_height[c] = 0.0;
    sample_log_on[c]   = 1'b0;
    plan[c]            = 0.0;
    heat_code[c]       = 0.0;
    heat_state[c]      = 0.0;
    heat_time[c]       = 0;
    adc_force_fate[c]  = AdcGood;
    adc_force_count[c] = 0;
    adc_force_delay[c] = 0;
    adc_requests[c]    = 0;
    dac_code[c]        = 0;
    dac_prev[c]        = -1;
    dac_cycle[c]       = 0;
    dac_writes[c]      = 0;
    code_log_on[c]     = 1'b0;
    bias_seen[c]       = -1;
    bias_seen_cycle[c] = 0;
    bias_detune[c]     = 0.0;
    bias_count[c]      = 0;
    chan_profile[c]    = 0;
    lock_drops[c]      = 0;
  end
  place_rings();
  measure_clear();
endfunction

// The block ends every request without an event, and the ADC drops the
// answers it still owes, since an old tag can match a new request. The DAC
// keeps its codes.
function automatic void models_reset();
  adc_answers.delete();
  exp_dropped   = 0;
  exp_flagged   = 0;
  exp_timeouts  = 0;
  exp_discarded = 0;
  exp_ignored   = 0;
  offer_active  = 1'b0;
  dac_offer_active = 1'b0;
  for (int c = 0; c < NumChannels; c++) begin
    out_busy[c]         = 1'b0;
    out_discarded[c]    = 1'b0;
    req_count[c]        = 0;
    req_last[c]         = '0;
    exp_missing[c]      = 0;
    adc_xfer_cycle[c]   = 0;
  end
endfunction

function automatic void measure_clear();
  for (int c = 0; c < NumChannels; c++) begin
    meas_count[c] = 0;
    meas_sum[c]   = 0.0;
    meas_abs[c]   = 0.0;
    meas_worst[c] = 0.0;
  end
endfunction
