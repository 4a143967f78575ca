// =============================================================================
// mpsn_lsafe_tb_models.svh : Lasers, ADC sequencer, comparators, interlock
// =============================================================================

// =============================================================================
// Lasers with monitor photodiode and bias-current readback
// =============================================================================

typedef enum int {
  LaserSteady,
  LaserDrift,
  LaserRunaway,
  LaserDead
} laser_mode_e;

// Full scale of the two ADC channels
localparam real PowerFullScale   = 10.0;
localparam real CurrentFullScale = 100.0;

laser_mode_e laser_mode    [NumLasers];
real         laser_point   [NumLasers];
real         laser_bias    [NumLasers];
real         laser_drift   [NumLasers];
real         laser_power   [NumLasers];
real         laser_current [NumLasers];
real         comp_level    [NumLasers];
int          comp_bounce   [NumLasers];
bit          comp_state    [NumLasers];

function automatic void laser_set(int k, real point_mw, real bias_ma, laser_mode_e mode = LaserSteady,
                                  real drift = 0.0);
  laser_point[k] = point_mw;
  laser_bias[k]  = bias_ma;
  laser_mode[k]  = mode;
  laser_drift[k] = drift;
endfunction

// Power step of the operating point, as after a mode hop
function automatic void laser_step(int k, real delta_mw);
  laser_point[k] += delta_mw;
endfunction

function automatic int power_code(real mw);
  real code;
  code = mw / PowerFullScale * real'(AdcMax);
  if (code < 0.0) return 0;
  if (code > real'(AdcMax)) return AdcMax;
  return int'(code);
endfunction

function automatic int current_code(real ma);
  real code;
  code = ma / CurrentFullScale * real'(AdcMax);
  if (code < 0.0) return 0;
  if (code > real'(AdcMax)) return AdcMax;
  return int'(code);
endfunction

// The optical output follows the driver's enable with a short time constant
always @(posedge clk_i) begin
  for (int k = 0; k < NumLasers; k++) begin
    real target;
    case (laser_mode[k])
      LaserDrift:   laser_point[k] += laser_drift[k];
      LaserRunaway: begin
        laser_point[k] *= 1.002;
        laser_bias[k]  *= 1.001;
      end
      default: ;
    endcase
    target = (laser_en_o[k] === 1'b1 && laser_mode[k] != LaserDead) ? laser_point[k] : 0.0;
    laser_power[k]   += (target - laser_power[k]) * 0.25;
    laser_current[k]  = (laser_en_o[k] === 1'b1 && laser_mode[k] != LaserDead) ? laser_bias[k] : 0.0;
  end
end

// =============================================================================
// Trip lines: test pulses and the analog over-power comparators
// =============================================================================

logic [NumLasers-1:0] trip_test;
logic [NumLasers-1:0] trip_comp;
bit                   comp_enable;

assign trip_ni = ~(trip_test | trip_comp);

// Waits for the edge that closes cycle c, then for a fraction of a period
task automatic at_cycle(longint c, real fraction = 0.0);
  while (cycle < c) @(posedge clk_i);
  if (fraction > 0.0) #(fraction * clk_period);
endtask

// A low pulse starting at a fraction of the cycle after edge c, lasting
// width periods. Both transitions are kept clear of the clk_i edges.
task automatic trip_pulse(int k, longint c, real start, real width);
  fork
    begin
      at_cycle(c, start);
      trip_test[k] = 1'b1;
      #(width * clk_period);
      trip_test[k] = 1'b0;
    end
  join_none
endtask

// Called at an edge: the line changes at 30 % of the next cycle
task automatic trip_hold(int k, bit low);
  #(0.3 * clk_period);
  trip_test[k] = low;
endtask

// The comparators decide at 40 % of each period, and a bouncing comparator
// chatters for a few periods at 30 % and 65 %, clear of the clk_i edges
always @(posedge clk_i) begin
  if (comp_enable) begin
    #(0.4 * clk_period);
    for (int k = 0; k < NumLasers; k++) begin
      bit over;
      over = laser_power[k] > comp_level[k];
      if (over != comp_state[k]) begin
        comp_state[k] = over;
        if (comp_bounce[k] > 0) begin
          comp_chatter(k, comp_bounce[k], over);
        end else begin
          trip_comp[k] = over;
        end
      end
    end
  end
end

task automatic comp_chatter(int k, int periods, bit settle);
  fork
    begin
      for (int p = 0; p < periods; p++) begin
        trip_comp[k] = ~settle;
        #(0.25 * clk_period);
        trip_comp[k] = settle;
        #(0.75 * clk_period);
      end
      trip_comp[k] = comp_state[k];
    end
  join_none
endtask

// =============================================================================
// Interlock
// =============================================================================

bit interlock_closed;
assign interlock_ok_i = interlock_closed;

task automatic interlock_pulse(longint c, real start, real width);
  fork
    begin
      at_cycle(c, start);
      interlock_closed = 1'b0;
      #(width * clk_period);
      interlock_closed = 1'b1;
    end
  join_none
endtask

task automatic interlock_hold(bit open);
  #(0.3 * clk_period);
  interlock_closed = !open;
endtask

// Opens, bounces for a few periods and closes again
task automatic interlock_bounce(longint c, int bounces);
  at_cycle(c, 0.3);
  for (int b = 0; b < bounces; b++) begin
    interlock_closed = 1'b0;
    #(0.35 * clk_period);
    interlock_closed = 1'b1;
    #(0.65 * clk_period);
  end
endtask

// =============================================================================
// ADC sequencer
// =============================================================================

typedef enum int {
  SeqStop,
  SeqRoundRobin,
  SeqRandom,
  SeqBurst
} seq_mode_e;

typedef struct packed {
  logic [LaserW-1:0] laser;
  logic              kind;
  logic [15:0]       data;
  logic              error;
} planned_sample_t;

seq_mode_e       seq_mode;
int              seq_gap_percent;
int              seq_error_percent;
int              seq_range_percent;
int              seq_burst_left;
int              seq_last;
int              seq_next;
longint          seq_sent;
longint          seq_errors;
longint          seq_drops;
planned_sample_t sample_plan[longint];

// A sample whose port cycle is c, so that its edge 4 closes cycle c + 3.
// Planned samples take the port from the sequencer.
function automatic void plan_sample(longint c, int laser, bit kind, int data, bit error = 1'b0);
  planned_sample_t planned;
  planned.laser = LaserW'(laser);
  planned.kind  = kind;
  planned.data  = 16'(data);
  planned.error = error;
  sample_plan[c] = planned;
endfunction

// One sample in the second cycle after the present edge, waiting for its edge 4
task automatic drive_sample(int laser, bit kind, int data, bit error = 1'b0);
  longint port;
  port = cycle + 2;
  plan_sample(port, laser, kind, data, error);
  while (cycle < port + 3) @(posedge clk_i);
endtask

always @(posedge clk_i) begin
  int laser;
  bit kind;
  sample_valid_i <= 1'b0;
  sample_error_i <= 1'b0;
  if (sample_plan.exists(cycle + 1)) begin
    planned_sample_t planned;
    planned = sample_plan[cycle + 1];
    sample_plan.delete(cycle + 1);
    sample_valid_i <= 1'b1;
    sample_laser_i <= planned.laser;
    sample_kind_i  <= planned.kind;
    sample_data_i  <= AdcW'(planned.data);
    sample_error_i <= planned.error;
    seq_sent++;
  end else if (seq_mode != SeqStop && $urandom_range(99) >= seq_gap_percent) begin
    case (seq_mode)
      SeqRoundRobin: begin
        laser    = seq_next;
        seq_next = (seq_next + 1) % NumLasers;
      end
      SeqBurst: begin
        if (seq_burst_left == 0) begin
          seq_last       = $urandom_range(NumLasers - 1);
          seq_burst_left = $urandom_range(6, 1);
        end
        seq_burst_left--;
        laser = seq_last;
      end
      default: laser = $urandom_range(NumLasers - 1);
    endcase
    kind = $urandom_range(1);
    sample_valid_i <= 1'b1;
    sample_kind_i  <= kind;
    sample_data_i  <= AdcW'(kind ? current_code(laser_current[laser]) :
                                   power_code(laser_power[laser]));
    if ($urandom_range(99) < seq_range_percent && NumLasers < 64) begin
      sample_laser_i <= LaserW'($urandom_range(63, NumLasers));
      seq_drops++;
    end else begin
      bit error;
      error = $urandom_range(99) < seq_error_percent;
      sample_laser_i <= LaserW'(laser);
      sample_error_i <= error;
      if (error) seq_errors++;
    end
    seq_sent++;
  end
end

// =============================================================================
// Initial state
// =============================================================================

function automatic void models_init();
  for (int k = 0; k < NumLasers; k++) begin
    laser_set(k, 5.0, 50.0);
    laser_power[k]   = 0.0;
    laser_current[k] = 0.0;
    comp_level[k]    = 9.0;
    comp_bounce[k]   = 0;
    comp_state[k]    = 1'b0;
  end
  trip_test         = '0;
  trip_comp         = '0;
  comp_enable       = 1'b0;
  interlock_closed  = 1'b1;
  seq_mode          = SeqStop;
  seq_gap_percent   = 0;
  seq_error_percent = 0;
  seq_range_percent = 0;
  seq_burst_left    = 0;
  seq_last          = 0;
  seq_next          = 0;
  seq_sent          = 0;
  seq_errors        = 0;
  seq_drops         = 0;
endfunction
