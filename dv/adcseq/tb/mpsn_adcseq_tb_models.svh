// =============================================================================
// mpsn_adcseq_tb_models.svh : Converters, multiplexers, sources and clients
// =============================================================================

// =============================================================================
// Routes as programmed
// =============================================================================

int route_conv_tb [192];
int route_mux_tb  [192];
int route_avg_tb  [192];
bit route_en_tb   [192];
int window_min_tb [NumConv];
int window_max_tb [NumConv];

// Analog node on each multiplexer input, -1 for a grounded input
int mux_wire [NumConv][NumInputs];

function automatic bit source_present(int src);
  if (src < 64) return src < NumChannels;
  if (src < 128) return src - 64 < NumLasers;
  return src < 192 && src - 128 < NumLasers;
endfunction

// =============================================================================
// Analog sources
// =============================================================================

// Ring monitor photodiodes, laser power and laser current, in converter codes
real source_level  [256];
real source_swing  [256];
real source_period [256];
real source_phase  [256];

localparam real Pi = 3.141592653589793;

function automatic void source_set(int src, real level, real swing = 0.0, real period = 200000.0);
  source_level[src]  = level;
  source_swing[src]  = swing;
  source_period[src] = (period < 1.0) ? 1.0 : period;
endfunction

function automatic real source_value(int src);
  if (src < 0) return 0.02 * real'(AdcMax);
  return source_level[src] + source_swing[src] *
         $sin(2.0 * Pi * real'(cycle) / source_period[src] + source_phase[src]);
endfunction

// =============================================================================
// Multiplexers
// =============================================================================

// An input sampled before the multiplexer has settled reads a blend of the
// previous and the new input
int     mux_settle    [NumConv];
int     mux_now       [NumConv];
int     mux_before    [NumConv];
longint mux_changed   [NumConv];

function automatic real mux_output(int k, longint at);
  real    fresh;
  real    stale;
  longint elapsed;
  fresh   = source_value(mux_wire[k][mux_now[k]]);
  elapsed = at - mux_changed[k];
  if (mux_settle[k] <= 0 || elapsed >= mux_settle[k]) return fresh;
  stale = source_value(mux_wire[k][mux_before[k]]);
  return stale + (fresh - stale) * real'(elapsed) / real'(mux_settle[k]);
endfunction

// =============================================================================
// Converters
// =============================================================================

typedef enum int {
  FaultNone,
  FaultStop,
  FaultLateEnd,
  FaultIgnoreAbort,
  FaultEarlyEnd,
  FaultSpuriousIn
} conv_fault_e;

int          conv_time_lo       [NumConv];
int          conv_time_hi       [NumConv];
real         conv_noise         [NumConv];
real         conv_offset        [NumConv];
real         conv_gain          [NumConv];
conv_fault_e conv_fault         [NumConv];
int          conv_fault_count   [NumConv];
int          conv_fault_percent [NumConv];
int          conv_fault_delay   [NumConv];
int          conv_idle_end_rate [NumConv];
longint      conv_starts        [NumConv];
longint      conv_ends          [NumConv];
longint      conv_aborts        [NumConv];
longint      conv_fault_taken   [6];
longint      conv_idle_ends     [NumConv];

// Conversion in progress and pulses to come
bit          conv_busy     [NumConv];
conv_fault_e conv_kind     [NumConv];
longint      conv_end_at   [NumConv];
int          conv_value    [NumConv];
longint      conv_extra[NumConv][$];
int          conv_extra_data[NumConv][$];
bit          eoc_next      [NumConv];
int          data_next     [NumConv];

function automatic int code_of(int k, real analog);
  real code;
  code = analog * conv_gain[k] + conv_offset[k] +
         conv_noise[k] * (real'($urandom_range(2000)) - 1000.0) / 1000.0;
  if (code < 0.0) return 0;
  if (code > real'(AdcMax)) return AdcMax;
  return int'(code);
endfunction

function automatic conv_fault_e next_fault(int k);
  conv_fault_e kind;
  if (conv_fault_count[k] != 0) begin
    if (conv_fault_count[k] > 0) conv_fault_count[k]--;
    return conv_fault[k];
  end
  if ($urandom_range(99) < conv_fault_percent[k]) begin
    kind = conv_fault_e'($urandom_range(int'(FaultSpuriousIn), int'(FaultStop)));
    return kind;
  end
  return FaultNone;
endfunction

function automatic int fault_delay(int k, int low, int high);
  if (conv_fault_delay[k] >= 0) return conv_fault_delay[k];
  if (high < low) return low;
  return $urandom_range(high, low);
endfunction

function automatic void add_pulse(int k, longint at, int data);
  conv_extra[k].push_back(at);
  conv_extra_data[k].push_back(data);
endfunction

function automatic void conv_start_seen(int k, longint s);
  int d;
  int wmin;
  int wmax;
  wmin = window_min_tb[k];
  wmax = window_max_tb[k];
  conv_starts[k]++;
  conv_busy[k]  = 1'b1;
  conv_kind[k]  = next_fault(k);
  conv_fault_taken[int'(conv_kind[k])]++;
  conv_value[k] = code_of(k, mux_output(k, s));
  d             = $urandom_range(conv_time_hi[k], conv_time_lo[k]);
  conv_end_at[k] = s + d;
  case (conv_kind[k])
    FaultStop, FaultLateEnd: conv_end_at[k] = -1;
    FaultIgnoreAbort: conv_end_at[k] = s + fault_delay(k, wmax + 1, 3 * wmax + wmin);
    FaultEarlyEnd: add_pulse(k, s + fault_delay(k, 1, wmin - 1), code_of(k, mux_output(k, s)));
    FaultSpuriousIn: begin
      if (d > wmin) add_pulse(k, s + fault_delay(k, wmin, d - 1), $urandom_range(AdcMax));
    end
    default: ;
  endcase
endfunction

function automatic void conv_abort_seen(int k, longint a);
  conv_aborts[k]++;
  if (!conv_busy[k] || conv_kind[k] == FaultIgnoreAbort) return;
  conv_busy[k]   = 1'b0;
  conv_end_at[k] = -1;
  if (conv_kind[k] == FaultLateEnd) begin
    add_pulse(k, a + fault_delay(k, 1, window_max_tb[k] + 50), conv_value[k]);
  end
endfunction

// Decides at each edge the pulse of the next cycle
always @(posedge clk_i) begin
  for (int k = 0; k < NumConv; k++) begin
    if (conv_sel_o[k] != mux_now[k]) begin
      mux_before[k]  = mux_now[k];
      mux_now[k]     = int'(conv_sel_o[k]);
      mux_changed[k] = cycle;
    end
    if (conv_start_o[k] === 1'b1) conv_start_seen(k, cycle);
    if (conv_abort_o[k] === 1'b1) conv_abort_seen(k, cycle);
    eoc_next[k]  = 1'b0;
    data_next[k] = $urandom_range(AdcMax);
    if (conv_end_at[k] == cycle + 1) begin
      eoc_next[k]    = 1'b1;
      data_next[k]   = conv_value[k];
      conv_busy[k]   = 1'b0;
      conv_end_at[k] = -1;
    end
    for (int i = 0; i < conv_extra[k].size(); i++) begin
      if (conv_extra[k][i] == cycle + 1) begin
        if (!eoc_next[k]) data_next[k] = conv_extra_data[k][i];
        eoc_next[k] = 1'b1;
        conv_extra[k].delete(i);
        conv_extra_data[k].delete(i);
        i--;
      end
    end
    if (!conv_busy[k] && !eoc_next[k] && conv_idle_end_rate[k] > 0 &&
        $urandom_range(99_999) < conv_idle_end_rate[k]) begin
      eoc_next[k] = 1'b1;
      conv_idle_ends[k]++;
    end
  end
end

// A pulse that is not the end of a conversion in progress is moved off a
// cycle with a start, where the specification does not say which conversion
// it would belong to
always @(negedge clk_i) begin
  for (int k = 0; k < NumConv; k++) begin
    if (eoc_next[k] && conv_start_o[k] === 1'b1) begin
      add_pulse(k, cycle + 1, data_next[k]);
      eoc_next[k] = 1'b0;
    end
    conv_eoc_i[k]  = eoc_next[k];
    conv_data_i[k] = AdcW'(data_next[k]);
    if (eoc_next[k]) conv_ends[k]++;
  end
end

// One end pulse in the next cycle
function automatic void conv_spurious(int k);
  add_pulse(k, cycle + 1, $urandom_range(AdcMax));
endfunction

// =============================================================================
// Lock client
// =============================================================================

// Requests as the wavelength-lock controller makes them: one outstanding per
// channel, tag {channel, count}, dropped after the client timeout
bit     lock_enable   [64];
bit     lock_hold;
int     lock_gap_lo;
int     lock_gap_hi;
int     lock_timeout;
longint lock_sent;
longint lock_answered;
longint lock_answered_error;
longint lock_unmatched;
longint lock_timeouts;

int     lock_count    [64];
bit     lock_live     [64];
int     lock_live_tag [64];
longint lock_issued   [64];
longint lock_next_at  [64];
int     lock_port_chan[$];
int     lock_port_tag [$];

function automatic int lock_gap();
  if (lock_gap_hi <= lock_gap_lo) return lock_gap_lo;
  return $urandom_range(lock_gap_hi, lock_gap_lo);
endfunction

// One request of a channel, queued at once. A live request of the channel is
// dropped first, as after its timeout.
function automatic void lock_issue(int chan);
  int tag;
  lock_count[chan]    = (lock_count[chan] + 1) % 4;
  tag                 = (chan << 2) | lock_count[chan];
  lock_live[chan]     = 1'b1;
  lock_live_tag[chan] = tag;
  lock_issued[chan]   = cycle;
  lock_port_chan.push_back(chan);
  lock_port_tag.push_back(tag);
endfunction

function automatic int lock_pending();
  int count;
  count = 0;
  for (int c = 0; c < 64; c++) if (lock_live[c]) count++;
  return count;
endfunction

always @(posedge clk_i) begin
  if (rst_ni !== 1'b1 || cycle == 0) begin
    lock_port_chan.delete();
    lock_port_tag.delete();
  end else begin
    if (lock_req_valid_i === 1'b1 && lock_req_ready_o === 1'b1 && lock_port_chan.size() != 0) begin
      void'(lock_port_chan.pop_front());
      void'(lock_port_tag.pop_front());
      lock_sent++;
    end
    if (lock_rsp_valid_o === 1'b1) begin
      int chan;
      chan = int'(lock_rsp_tag_o) >> 2;
      if (lock_live[chan] && lock_live_tag[chan] == int'(lock_rsp_tag_o)) begin
        lock_live[chan]    = 1'b0;
        lock_next_at[chan] = cycle + lock_gap();
        lock_answered++;
        if (lock_rsp_error_o === 1'b1) lock_answered_error++;
      end else begin
        lock_unmatched++;
      end
    end
    for (int c = 0; c < 64; c++) begin
      if (lock_live[c] && cycle - lock_issued[c] >= lock_timeout) begin
        lock_live[c]    = 1'b0;
        lock_next_at[c] = cycle + lock_gap();
        lock_timeouts++;
      end
      if (lock_enable[c] && !lock_hold && !lock_live[c] && cycle >= lock_next_at[c]) lock_issue(c);
    end
  end
end

// Valid stays high with its channel and tag until the transfer
always @(negedge clk_i) begin
  if (lock_port_chan.size() != 0) begin
    lock_req_valid_i = 1'b1;
    lock_req_chan_i  = chan_t'(lock_port_chan[0]);
    lock_req_tag_i   = tag_t'(lock_port_tag[0]);
  end else begin
    lock_req_valid_i = 1'b0;
    lock_req_chan_i  = chan_t'($urandom);
    lock_req_tag_i   = tag_t'($urandom);
  end
end

// =============================================================================
// Safety sink
// =============================================================================

typedef struct {
  longint cycle;
  int     laser;
  bit     kind;
  int     data;
  bit     error;
} safe_sample_t;

safe_sample_t safe_log[$];
longint       safe_count;
longint       safe_error_count;
int           safe_log_limit = 100_000;

// The first edge is left out, where the block's flops still hold their
// random start values
always @(posedge clk_i) begin
  if (safe_valid_o === 1'b1 && rst_ni === 1'b1 && cycle > 0) begin
    safe_sample_t sample;
    sample.cycle = cycle;
    sample.laser = int'(safe_laser_o);
    sample.kind  = safe_kind_o;
    sample.data  = int'(safe_data_o);
    sample.error = safe_error_o;
    if (safe_log.size() < safe_log_limit) safe_log.push_back(sample);
    safe_count++;
    if (safe_error_o === 1'b1) safe_error_count++;
  end
end

// =============================================================================
// Start and reset of the models
// =============================================================================

function automatic void models_init();
  for (int src = 0; src < 256; src++) begin
    real full;
    full = real'(AdcMax);
    if (src < 64) source_set(src, full * (0.3 + 0.4 * real'($urandom_range(100)) / 100.0), 0.02 * full,
                             50000.0 + real'($urandom_range(150000)));
    else if (src < 128) source_set(src, full * (0.4 + 0.2 * real'($urandom_range(100)) / 100.0),
                                   0.01 * full, 200000.0);
    else source_set(src, full * (0.3 + 0.2 * real'($urandom_range(100)) / 100.0), 0.005 * full,
                    300000.0);
    source_phase[src] = 2.0 * Pi * real'($urandom_range(1000)) / 1000.0;
    route_conv_tb[src % 192] = 0;
  end
  for (int src = 0; src < 192; src++) begin
    route_mux_tb[src] = 0;
    route_avg_tb[src] = 0;
    route_en_tb[src]  = 1'b0;
  end
  for (int k = 0; k < NumConv; k++) begin
    for (int m = 0; m < NumInputs; m++) mux_wire[k][m] = -1;
    window_min_tb[k]      = 20;
    window_max_tb[k]      = 4000;
    mux_settle[k]         = 6;
    mux_now[k]            = 0;
    mux_before[k]         = 0;
    mux_changed[k]        = -1000;
    conv_time_lo[k]       = 30;
    conv_time_hi[k]       = 40;
    conv_noise[k]         = 2.0;
    conv_offset[k]        = 0.0;
    conv_gain[k]          = 1.0;
    conv_fault[k]         = FaultNone;
    conv_fault_count[k]   = 0;
    conv_fault_percent[k] = 0;
    conv_fault_delay[k]   = -1;
    conv_idle_end_rate[k] = 0;
    conv_busy[k]          = 1'b0;
    conv_end_at[k]        = -1;
    eoc_next[k]           = 1'b0;
    data_next[k]          = 0;
  end
  lock_gap_lo  = 20;
  lock_gap_hi  = 200;
  lock_timeout = 100_000;
  for (int c = 0; c < 64; c++) begin
    lock_enable[c]  = 1'b0;
    lock_count[c]   = $urandom_range(3);
    lock_live[c]    = 1'b0;
    lock_next_at[c] = 0;
  end
endfunction

// The client forgets its requests, as the wavelength-lock controller times
// them out. Converters run on, since they are not reset with the block.
function automatic void models_reset();
  for (int c = 0; c < 64; c++) begin
    lock_live[c]    = 1'b0;
    lock_next_at[c] = cycle + 16 + lock_gap();
  end
endfunction
