// =============================================================================
// mpsn_adcseq_sys_models.svh : Rings, lasers, converters and heater DACs
// =============================================================================

// =============================================================================
// Lasers
// =============================================================================

localparam real LaserPoint       = 5.0;
localparam real LaserBias        = 50.0;
localparam real PowerFullScale   = 10.0;
localparam real CurrentFullScale = 100.0;

real laser_power   [NumLasers];
real laser_current [NumLasers];

function automatic int power_code(real mw);
  return int'(mw / PowerFullScale * real'(AdcMax));
endfunction

function automatic int current_code(real ma);
  return int'(ma / CurrentFullScale * real'(AdcMax));
endfunction

// The optical output follows the driver's enable within a few cycles
always @(posedge clk_i) begin
  for (int k = 0; k < NumLasers; k++) begin
    real target;
    target            = (laser_en_o[k] === 1'b1) ? LaserPoint : 0.0;
    laser_power[k]   += (target - laser_power[k]) * 0.25;
    laser_current[k]  = (laser_en_o[k] === 1'b1) ? LaserBias : 0.0;
  end
end

// =============================================================================
// Rings and heaters
// =============================================================================

localparam real RingFwhm = 512.0;
localparam real RingPeak = 3000.0;
localparam real RingTau  = 80.0;
localparam real Pi       = 3.141592653589793;

real    ring_point [NumChannels];
real    heat_code  [NumChannels];
real    heat_state [NumChannels];
longint heat_time  [NumChannels];

function automatic real heater_at(int c, longint t);
  if (t <= heat_time[c]) return heat_state[c];
  return heat_code[c] + (heat_state[c] - heat_code[c]) * $exp(-real'(t - heat_time[c]) / RingTau);
endfunction

function automatic void heater_apply(int c, int code, longint t);
  heat_state[c] = heater_at(c, t);
  heat_time[c]  = t;
  heat_code[c]  = real'(code);
endfunction

// Drop-port power in converter codes, scaled by the light of laser c
function automatic real ring_power(int c, longint t);
  real u;
  u = 2.0 * (heater_at(c, t) - ring_point[c]) / RingFwhm;
  return RingPeak * (laser_power[c] / LaserPoint) / (1.0 + u * u);
endfunction

// =============================================================================
// Multiplexer inputs
// =============================================================================

localparam int MuxRingBase    = 0;
localparam int MuxPowerBase   = 8;
localparam int MuxCurrentBase = 16;

// Cycles for a multiplexer output to reach a new input, below SETTLE
localparam int MuxSettle = 12;

function automatic real source_level(int source, longint t);
  if (source >= MuxRingBase && source < MuxRingBase + NumChannels) begin
    return ring_power(source - MuxRingBase, t);
  end
  if (source >= MuxPowerBase && source < MuxPowerBase + NumLasers) begin
    return laser_power[source - MuxPowerBase] / PowerFullScale * real'(AdcMax);
  end
  if (source >= MuxCurrentBase && source < MuxCurrentBase + NumLasers) begin
    return laser_current[source - MuxCurrentBase] / CurrentFullScale * real'(AdcMax);
  end
  return 0.0;
endfunction

int     mux_input   [NumConv];
longint mux_changed [NumConv];
real    mux_old     [NumConv];

// An input read before it has settled is a blend of the old and new ones
function automatic real mux_level(int k, longint t);
  real settled;
  real part;
  settled = source_level(mux_input[k], t);
  if (t - mux_changed[k] >= MuxSettle) return settled;
  part = real'(t - mux_changed[k]) / real'(MuxSettle);
  return mux_old[k] * (1.0 - part) + settled * part;
endfunction

// =============================================================================
// Converters
// =============================================================================

localparam int  ConvTimeMin = 24;
localparam int  ConvTimeMax = 36;
localparam real ConvNoise   = 2.0;

bit     conv_busy    [NumConv];
bit     conv_stopped [NumConv];
longint conv_due     [NumConv];
int     conv_result  [NumConv];
longint conv_started [NumConv];
longint conv_ends    [NumConv];

function automatic real gauss();
  real u1;
  real u2;
  u1 = (real'($urandom) + 1.0) / 4294967297.0;
  u2 = real'($urandom) / 4294967296.0;
  return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * Pi * u2);
endfunction

function automatic int quantize(real level);
  int code;
  if (level <= 0.0) return 0;
  if (level >= real'(AdcMax)) return AdcMax;
  code = $rtoi(level + 0.5);
  return (code > AdcMax) ? AdcMax : code;
endfunction

logic [NumConv-1:0]           eoc_next;
logic [NumConv-1:0][AdcW-1:0] data_next;

// A converter samples its multiplexer in the cycle of the start and ends the
// conversion ConvTimeMin to ConvTimeMax cycles later. A stopped converter
// takes starts and aborts but never ends.
always @(posedge clk_i) begin
  for (int k = 0; k < NumConv && live; k++) begin
    int input_now;
    input_now = int'(conv_sel_o[k]);
    eoc_next[k]  = 1'b0;
    data_next[k] = AdcW'($urandom);

    if (input_now != mux_input[k]) begin
      if (conv_busy[k]) begin
        fail($sformatf("converter %0d select changed during a conversion", k));
      end
      mux_old[k]     = mux_level(k, cycle);
      mux_input[k]   = input_now;
      mux_changed[k] = cycle;
    end

    if (conv_start_o[k] === 1'b1 && conv_busy[k]) begin
      fail($sformatf("converter %0d started while its conversion of cycle %0d was in progress",
                     k, conv_started[k]));
    end
    if (conv_busy[k] && (conv_abort_o[k] === 1'b1 || (!conv_stopped[k] && cycle == conv_due[k]))) begin
      conv_busy[k] = 1'b0;
    end
    if (conv_start_o[k] === 1'b1) begin
      if (cycle - mux_changed[k] < seq_settle) begin
        fail($sformatf("converter %0d started %0d cycles after its select changed, SETTLE is %0d",
                       k, cycle - mux_changed[k], seq_settle));
      end
      conv_busy[k]    = 1'b1;
      conv_started[k] = cycle;
      conv_due[k]     = cycle + $urandom_range(ConvTimeMin, ConvTimeMax);
      conv_result[k]  = quantize(mux_level(k, cycle) + ConvNoise * gauss());
    end
    if (conv_busy[k] && !conv_stopped[k] && conv_due[k] == cycle + 1) begin
      eoc_next[k]  = 1'b1;
      data_next[k] = AdcW'(conv_result[k]);
      conv_ends[k]++;
    end
  end
  if (!live) begin
    eoc_next  = '0;
    data_next = '0;
  end
  conv_eoc_i  <= eoc_next;
  conv_data_i <= data_next;
end

// =============================================================================
// Heater DACs
// =============================================================================

always @(posedge clk_i) begin
  if (live && dac_valid === 1'b1 && dac_ready === 1'b1) begin
    if (int'(dac_chan) >= NumChannels) begin
      fail($sformatf("DAC write for channel %0d, only %0d built", dac_chan, NumChannels));
    end else begin
      heater_apply(int'(dac_chan), int'(dac_code), cycle);
    end
  end
end

assign dac_ready = 1'b1;

// =============================================================================
// Initial state
// =============================================================================

function automatic void models_init();
  for (int c = 0; c < NumChannels; c++) begin
    ring_point[c] = 16000.0 + 8000.0 * real'(c);
    heat_code[c]  = 0.0;
    heat_state[c] = 0.0;
    heat_time[c]  = 0;
  end
  for (int k = 0; k < NumLasers; k++) begin
    laser_power[k]   = 0.0;
    laser_current[k] = 0.0;
  end
  for (int k = 0; k < NumConv; k++) begin
    mux_input[k]    = 0;
    mux_changed[k]  = 0;
    mux_old[k]      = 0.0;
    conv_busy[k]    = 1'b0;
    conv_stopped[k] = 1'b0;
    conv_due[k]     = 0;
    conv_result[k]  = 0;
    conv_started[k] = 0;
    conv_ends[k]    = 0;
  end
endfunction
