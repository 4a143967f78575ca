// =============================================================================
// mpsn_wlock_engine.sv : Channel context pipeline of the wavelength lock
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_wlock_engine
  import mpsn_wlock_pkg::*;
#(
    parameter int unsigned NumChannels = 32
) (
    input logic clk_i,
    input logic rst_ni,

    // Event FIFO head
    input  logic   ev_valid_i,
    input  event_t ev_i,
    output logic   ev_ready_o,

    // Window operations
    input  logic     host_valid_i,
    input  host_op_t host_op_i,
    output logic     host_ready_o,
    output logic     host_done_o,
    output word_t    host_rdata_o,

    input  profile_t [NumProfiles-1:0] profiles_i,
    output logic                       init_done_o,

    // Scheduler view
    output logic  [NumChannels-1:0] inflight_o,
    output logic                    cmd_admit_o,
    output chan_t                   cmd_chan_o,

    // Write-back
    output logic    wb_valid_o,
    output chan_t   wb_chan_o,
    output class_e  wb_class_o,
    output logic    wb_token_release_o,
    output logic    wb_code_valid_o,
    output code_t   wb_code_o,
    output events_t wb_events_o,
    output logic    wb_locked_o
);

  // Admission in S0 to write-back in S8
  localparam int unsigned WbLatency = 8;

  // The RAM wrapper needs two words at least
  localparam int unsigned RamDepth = (NumChannels < 2) ? 2 : NumChannels;
  localparam int unsigned RamAddrW = $clog2(RamDepth);

  // Operation fields carried down the pipeline. The data word holds the
  // sample of an event or the write data of a window operation up to S1,
  // and the read data or command from S2 on.
  typedef struct packed {
    op_kind_e kind;
    chan_t    chan;
    logic     hold;
    logic     grant;
    word_t    data;
  } stage_op_t;

  // ===========================================================================
  // Context initialization
  // ===========================================================================

  logic  init_done_q;
  chan_t init_chan_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
      init_chan_q <= '0;
    end else if (!init_done_q) begin
      if (init_chan_q == chan_t'(NumChannels - 1)) begin
        init_done_q <= 1'b1;
      end else begin
        init_chan_q <= init_chan_q + 1'b1;
      end
    end
  end

  assign init_done_o = init_done_q;

  // ===========================================================================
  // Admission (S0)
  // ===========================================================================

  logic      [NumChannels-1:0] inflight_q;
  logic      [MaxChannels-1:0] inflight_all;
  logic                        ev_admit;
  logic                        host_admit;
  logic                        admit;
  chan_t                       admit_chan;
  stage_op_t                   admit_op;
  logic      [NumChannels-1:0] admit_onehot;

  always_comb begin
    inflight_all                  = '0;
    inflight_all[NumChannels-1:0] = inflight_q;
  end

  // Events come first, so a window operation waits while the FIFO holds one
  assign ev_ready_o = ev_valid_i && init_done_q && !inflight_all[ev_i.chan];
  assign host_ready_o = host_valid_i && !ev_valid_i && init_done_q && !inflight_all[host_op_i.chan];

  assign ev_admit = ev_ready_o;
  assign host_admit = host_ready_o;
  assign admit = ev_admit || host_admit;
  assign admit_chan = ev_valid_i ? ev_i.chan : host_op_i.chan;

  always_comb begin
    if (ev_valid_i) begin
      admit_op.kind  = ev_i.kind;
      admit_op.chan  = ev_i.chan;
      admit_op.hold  = ev_i.hold;
      admit_op.grant = ev_i.grant;
      admit_op.data  = DataW'(ev_i.sample);
    end else begin
      admit_op.kind  = host_op_i.kind;
      admit_op.chan  = host_op_i.chan;
      admit_op.hold  = 1'b0;
      admit_op.grant = 1'b0;
      admit_op.data  = host_op_i.wdata;
    end
  end

  // The scheduler still counts an event as queued in the cycle it enters,
  // so only a window operation entering now is added to the vector it
  // reads. That keeps the event FIFO head off the scheduler's slot decision.
  logic [NumChannels-1:0] host_onehot;

  always_comb begin
    for (int c = 0; c < NumChannels; c++) begin
      admit_onehot[c] = admit && (admit_chan == chan_t'(c));
      host_onehot[c]  = host_admit && (host_op_i.chan == chan_t'(c));
    end
  end

  assign inflight_o  = inflight_q | host_onehot;
  assign cmd_admit_o = host_admit && (host_op_i.kind == OpCommand);
  assign cmd_chan_o  = host_op_i.chan;

  // ===========================================================================
  // Context RAM
  // ===========================================================================

  logic                     wr_en;
  logic      [RamAddrW-1:0] wr_addr;
  chan_ctx_t                wr_ctx;
  chan_ctx_t                ram_ctx;
  logic                     mode_valid;
  chan_t                    mode_chan;
  chan_ctx_t                mode_ctx;

  // The walk owns the write port until it is done, and nothing is admitted
  // before then, so no write-back can meet it.
  assign wr_en   = !init_done_q || mode_valid;
  assign wr_addr = init_done_q ? mode_chan[RamAddrW-1:0] : init_chan_q[RamAddrW-1:0];
  assign wr_ctx  = init_done_q ? mode_ctx : CtxDefault;

  mpsn_ram_1r1w #(
      .Depth(RamDepth),
      .Width(CtxW)
  ) u_ctx_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (wr_en),
      .wr_addr_i(wr_addr),
      .wr_data_i(wr_ctx),
      .rd_en_i  (admit),
      .rd_addr_i(admit_chan[RamAddrW-1:0]),
      .rd_data_o(ram_ctx)
  );

  // ===========================================================================
  // Stage S1
  // ===========================================================================

  logic      s1_valid_q;
  stage_op_t s1_op_q;
  win_reg_e  s1_reg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_op_q    <= '0;
      s1_reg_q   <= WinCfg;
    end else begin
      s1_valid_q <= admit;
      if (admit) begin
        s1_op_q <= admit_op;
      end
      if (host_admit) begin
        s1_reg_q <= host_op_i.reg_index;
      end
    end
  end

  // Configuration write
  chan_ctx_t s1_ctx;
  word_t     s1_wdata;

  assign s1_wdata = s1_op_q.data;

  always_comb begin
    s1_ctx = ram_ctx;
    if (s1_op_q.kind == OpWrite) begin
      case (s1_reg_q)
        WinCfg: begin
          s1_ctx.cfg.polarity = s1_wdata[0];
          s1_ctx.cfg.profile  = s1_wdata[5:4];
        end
        WinSetpoint: begin
          s1_ctx.cfg.setpoint = s1_wdata[15:0];
        end
        WinWindow: begin
          s1_ctx.cfg.win_min = s1_wdata[15:0];
          s1_ctx.cfg.win_max = s1_wdata[31:16];
        end
        WinSweep: begin
          s1_ctx.cfg.sweep_start = s1_wdata[15:0];
          s1_ctx.cfg.sweep_stop  = s1_wdata[31:16];
        end
        WinPark: begin
          s1_ctx.cfg.park   = s1_wdata[15:0];
          s1_ctx.cfg.manual = s1_wdata[31:16];
        end
        default: begin
        end
      endcase
    end
  end

  // Window read, from the context as the operation found it
  word_t read_word;

  always_comb begin
    read_word = '0;
    case (s1_reg_q)
      WinCfg: begin
        read_word[0]   = ram_ctx.cfg.polarity;
        read_word[5:4] = ram_ctx.cfg.profile;
      end
      WinSetpoint: begin
        read_word[15:0] = ram_ctx.cfg.setpoint;
      end
      WinWindow: begin
        read_word[15:0]  = ram_ctx.cfg.win_min;
        read_word[31:16] = ram_ctx.cfg.win_max;
      end
      WinSweep: begin
        read_word[15:0]  = ram_ctx.cfg.sweep_start;
        read_word[31:16] = ram_ctx.cfg.sweep_stop;
      end
      WinPark: begin
        read_word[15:0]  = ram_ctx.cfg.park;
        read_word[31:16] = ram_ctx.cfg.manual;
      end
      WinStatus: begin
        read_word[3:0]   = ram_ctx.st.mode;
        read_word[7:4]   = ram_ctx.st.resume;
        read_word[11:8]  = ram_ctx.st.asker;
        read_word[14:12] = ram_ctx.st.fault;
        read_word[15]    = ram_ctx.st.token;
        read_word[16]    = ram_ctx.st.hold_cmd;
        read_word[17]    = ram_ctx.st.hold_seen;
        read_word[19:18] = ram_ctx.st.cause;
        read_word[20]    = ram_ctx.st.minus;
        read_word[31:24] = ram_ctx.st.reacq;
      end
      WinBias: begin
        read_word[15:0]  = ram_ctx.st.bias;
        read_word[31:16] = ram_ctx.st.target;
      end
      WinIntegHi: begin
        read_word = DataW'(ram_ctx.st.integ >>> IntegFracW);
      end
      WinIntegLo: begin
        read_word[15:0]  = ram_ctx.st.integ[IntegFracW-1:0];
        read_word[31:16] = ram_ctx.st.code;
      end
      WinErrPower: begin
        read_word[15:0]  = ram_ctx.st.error;
        read_word[31:16] = ram_ctx.st.power;
      end
      WinPeak: begin
        read_word[15:0]  = ram_ctx.st.peak_power;
        read_word[31:16] = ram_ctx.st.peak_code;
      end
      WinCounts: begin
        read_word[15:0]  = ram_ctx.st.lock_losses;
        read_word[31:16] = ram_ctx.st.reacq_total;
      end
      WinMisses: begin
        read_word[15:0]  = ram_ctx.st.misses;
        read_word[23:16] = ram_ctx.st.miss_run;
      end
      WinPhase: begin
        read_word[5:0]   = ram_ctx.st.phase_samples;
        read_word[13:8]  = ram_ctx.st.period;
        read_word[23:16] = ram_ctx.st.lock_run;
        read_word[31:24] = ram_ctx.st.unlock_run;
      end
      WinRuns: begin
        read_word[7:0]   = ram_ctx.st.loss_run;
        read_word[15:8]  = ram_ctx.st.rail_run;
        read_word[31:16] = ram_ctx.st.dest;
      end
      default: begin
      end
    endcase
  end

  // Data word and profile carried on
  stage_op_t s1_op;
  profile_t  s1_profile;

  always_comb begin
    s1_op = s1_op_q;
    case (s1_op_q.kind)
      OpRead:  s1_op.data = read_word;
      OpWrite: s1_op.data = '0;
      default: s1_op.data = s1_op_q.data;
    endcase
  end

  assign s1_profile = profiles_i[s1_ctx.cfg.profile];

  // ===========================================================================
  // Stage S2, demodulator
  // ===========================================================================

  logic      s2_valid_q;
  stage_op_t s2_op_q;
  chan_ctx_t s2_ctx_q;
  profile_t  s2_profile_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q   <= 1'b0;
      s2_op_q      <= '0;
      s2_ctx_q     <= '0;
      s2_profile_q <= '0;
    end else begin
      s2_valid_q <= s1_valid_q;
      if (s1_valid_q) begin
        s2_op_q      <= s1_op;
        s2_ctx_q     <= s1_ctx;
        s2_profile_q <= s1_profile;
      end
    end
  end

  chan_ctx_t    s3_ctx;
  demod_flags_t s3_flags;

  mpsn_wlock_demod u_demod (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .valid_i     (s2_valid_q),
      .kind_i      (s2_op_q.kind),
      .sample_i    (s2_op_q.data[SampleW-1:0]),
      .miss_limit_i(s2_profile_q.miss_limit),
      .ctx_i       (s2_ctx_q),
      .ctx_o       (s3_ctx),
      .flags_o     (s3_flags)
  );

  // ===========================================================================
  // Stage S3, servo input
  // ===========================================================================

  logic      s3_valid_q;
  stage_op_t s3_op_q;
  profile_t  s3_profile_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q   <= 1'b0;
      s3_op_q      <= '0;
      s3_profile_q <= '0;
    end else begin
      s3_valid_q <= s2_valid_q;
      if (s2_valid_q) begin
        s3_op_q      <= s2_op_q;
        s3_profile_q <= s2_profile_q;
      end
    end
  end

  // Gains and slew from the profile, the rest from the context. The error
  // shift and the power scale use the values latched at the update start.
  logic       servo_in_valid;
  servo_in_t  servo_in;
  logic       servo_out_valid;
  servo_out_t servo_out;

  assign servo_in_valid = s3_valid_q && s3_flags.update_end;

  always_comb begin
    servo_in.acc_err   = s3_ctx.st.acc_err;
    servo_in.acc_pwr   = s3_ctx.st.acc_pwr;
    servo_in.k_log2    = s3_ctx.st.k_log2;
    servo_in.n_log2    = s3_ctx.st.n_log2;
    servo_in.polarity  = s3_ctx.cfg.polarity;
    servo_in.setpoint  = s3_ctx.cfg.setpoint;
    servo_in.err_shift = s3_ctx.st.err_shift;
    servo_in.kp        = s3_profile_q.kp;
    servo_in.kp_shift  = s3_profile_q.kp_shift;
    servo_in.ki        = s3_profile_q.ki;
    servo_in.ki_shift  = s3_profile_q.ki_shift;
    servo_in.integ     = s3_ctx.st.integ;
    servo_in.bias      = s3_ctx.st.bias;
    servo_in.amp       = s3_ctx.st.amp;
    servo_in.win_min   = s3_ctx.cfg.win_min;
    servo_in.win_max   = s3_ctx.cfg.win_max;
    servo_in.slew      = s3_profile_q.slew;
  end

  // Power comparisons of a sweep step end and of an update end, for the
  // mode stage. They are formed here from registers so that the mode stage
  // only selects on them. The update's mean power is the servo's own.
  power_flags_t       s3_power;
  sample_t            s3_step_power;
  sample_t            s3_peak_half;
  logic         [3:0] s3_mean_shift;
  sample_t            s3_mean_power;

  assign s3_step_power = SampleW'(s3_ctx.st.acc_pwr >> s3_ctx.st.k_log2);
  assign s3_peak_half  = s3_ctx.st.peak_power >> 1;
  assign s3_mean_shift = 4'(s3_ctx.st.k_log2) + 4'(s3_ctx.st.n_log2) + 4'd1;
  assign s3_mean_power = SampleW'(s3_ctx.st.acc_pwr >> s3_mean_shift);

  always_comb begin
    s3_power.step_peak = s3_step_power > s3_ctx.st.peak_power;
    s3_power.step_fall  = (s3_ctx.st.peak_power >= s3_profile_q.min_peak) &&
                          (s3_step_power < s3_peak_half);
    s3_power.peak_found = s3_power.step_peak ? (s3_step_power >= s3_profile_q.min_peak) :
                                               (s3_ctx.st.peak_power >= s3_profile_q.min_peak);
    s3_power.power_lost = s3_mean_power < (s3_ctx.st.peak_power >> s3_profile_q.loss_shift);
  end

  mpsn_wlock_servo u_servo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (servo_in_valid),
      .in_i       (servo_in),
      .out_valid_o(servo_out_valid),
      .out_o      (servo_out)
  );

  // ===========================================================================
  // Stages S4 to S7, beside the servo
  // ===========================================================================

  localparam int unsigned LastDelay = ServoStages - 1;

  logic         delay_valid_q  [ServoStages];
  stage_op_t    delay_op_q     [ServoStages];
  chan_ctx_t    delay_ctx_q    [ServoStages];
  demod_flags_t delay_flags_q  [ServoStages];
  power_flags_t delay_power_q  [ServoStages];
  profile_t     delay_profile_q[ServoStages];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < ServoStages; s++) begin
        delay_valid_q[s]   <= 1'b0;
        delay_op_q[s]      <= '0;
        delay_ctx_q[s]     <= '0;
        delay_flags_q[s]   <= '0;
        delay_power_q[s]   <= '0;
        delay_profile_q[s] <= '0;
      end
    end else begin
      delay_valid_q[0] <= s3_valid_q;
      if (s3_valid_q) begin
        delay_op_q[0]      <= s3_op_q;
        delay_ctx_q[0]     <= s3_ctx;
        delay_flags_q[0]   <= s3_flags;
        delay_power_q[0]   <= s3_power;
        delay_profile_q[0] <= s3_profile_q;
      end
      for (int s = 1; s < ServoStages; s++) begin
        delay_valid_q[s] <= delay_valid_q[s-1];
        if (delay_valid_q[s-1]) begin
          delay_op_q[s]      <= delay_op_q[s-1];
          delay_ctx_q[s]     <= delay_ctx_q[s-1];
          delay_flags_q[s]   <= delay_flags_q[s-1];
          delay_power_q[s]   <= delay_power_q[s-1];
          delay_profile_q[s] <= delay_profile_q[s-1];
        end
      end
    end
  end

  // ===========================================================================
  // Stage S7, mode control
  // ===========================================================================

  logic         s7_valid;
  stage_op_t    s7_op;
  demod_flags_t s7_flags;
  cmd_e         s7_cmd;

  assign s7_valid = delay_valid_q[LastDelay];
  assign s7_op    = delay_op_q[LastDelay];
  assign s7_flags = delay_flags_q[LastDelay];
  assign s7_cmd   = (s7_op.kind == OpCommand) ? cmd_e'(s7_op.data[2:0]) : CmdNone;

  mpsn_wlock_mode u_mode (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .valid_i        (s7_valid),
      .chan_i         (s7_op.chan),
      .kind_i         (s7_op.kind),
      .hold_i         (s7_op.hold),
      .grant_i        (s7_op.grant),
      .cmd_i          (s7_cmd),
      .ctx_i          (delay_ctx_q[LastDelay]),
      .flags_i        (s7_flags),
      .power_i        (delay_power_q[LastDelay]),
      .servo_i        (servo_out),
      .profile_i      (delay_profile_q[LastDelay]),
      .valid_o        (mode_valid),
      .chan_o         (mode_chan),
      .ctx_o          (mode_ctx),
      .code_valid_o   (wb_code_valid_o),
      .code_o         (wb_code_o),
      .events_o       (wb_events_o),
      .locked_o       (wb_locked_o),
      .class_o        (wb_class_o),
      .token_release_o(wb_token_release_o)
  );

  assign wb_valid_o = mode_valid;
  assign wb_chan_o  = mode_chan;

  // ===========================================================================
  // Stage S8, write-back
  // ===========================================================================

  // The in-flight vector is cleared from these registers rather than from
  // the mode stage, so admission depends on the engine alone.
  logic  s8_valid_q;
  chan_t s8_chan_q;
  logic  s8_host_q;
  word_t s8_rdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s8_valid_q <= 1'b0;
      s8_chan_q  <= '0;
      s8_host_q  <= 1'b0;
      s8_rdata_q <= '0;
    end else begin
      s8_valid_q <= s7_valid;
      if (s7_valid) begin
        s8_chan_q  <= s7_op.chan;
        s8_host_q  <= s7_op.kind inside {OpRead, OpWrite, OpCommand};
        s8_rdata_q <= (s7_op.kind == OpRead) ? s7_op.data : '0;
      end
    end
  end

  assign host_done_o  = s8_valid_q && s8_host_q;
  assign host_rdata_o = s8_rdata_q;

  // ===========================================================================
  // In-flight vector
  // ===========================================================================

  // A channel stays in flight through its write-back cycle, so its next
  // operation reads the RAM after the write and needs no bypass.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
    end else begin
      for (int c = 0; c < NumChannels; c++) begin
        if (admit_onehot[c]) begin
          inflight_q[c] <= 1'b1;
        end else if (s8_valid_q && (s8_chan_q == chan_t'(c))) begin
          inflight_q[c] <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MPSN_ASSERT_INIT(c_num_channels, NumChannels >= 1 && NumChannels <= MaxChannels)

`ifndef SYNTHESIS
  // Channels held by the pipeline registers, S1 to S8
  logic  [    WbLatency:1] stage_valid;
  chan_t                   stage_chan  [WbLatency:1];
  logic  [NumChannels-1:0] staged;

  always_comb begin
    stage_valid[1] = s1_valid_q;
    stage_chan[1]  = s1_op_q.chan;
    stage_valid[2] = s2_valid_q;
    stage_chan[2]  = s2_op_q.chan;
    stage_valid[3] = s3_valid_q;
    stage_chan[3]  = s3_op_q.chan;
    for (int s = 0; s < ServoStages; s++) begin
      stage_valid[4+s] = delay_valid_q[s];
      stage_chan[4+s]  = delay_op_q[s].chan;
    end
    stage_valid[WbLatency] = s8_valid_q;
    stage_chan[WbLatency] = s8_chan_q;

    staged = '0;
    for (int s = 1; s <= WbLatency; s++) begin
      for (int c = 0; c < NumChannels; c++) begin
        if (stage_valid[s] && stage_chan[s] == chan_t'(c)) begin
          staged[c] = 1'b1;
        end
      end
    end
  end

  logic [MaxChannels-1:0] staged_all;

  always_comb begin
    staged_all                  = '0;
    staged_all[NumChannels-1:0] = staged;
  end
`endif

  `MPSN_ASSERT_INIT(c_stage_count, 4 + ServoStages == WbLatency)

  // Interface
  `MPSN_ASSERT_KNOWN(a_ev_valid_known, ev_valid_i, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_host_valid_known, host_valid_i, clk_i, rst_ni)
  `MPSN_ASSERT(a_ev_chan_range, ev_valid_i |-> 32'(ev_i.chan) < NumChannels, clk_i, rst_ni)
  `MPSN_ASSERT(a_host_chan_range, host_valid_i |-> 32'(host_op_i.chan) < NumChannels, clk_i, rst_ni)
  `MPSN_ASSERT(a_ev_kind, ev_valid_i |-> ev_i.kind inside {OpSample, OpMissing, OpTick}, clk_i,
               rst_ni)
  `MPSN_ASSERT(a_host_kind, host_valid_i |-> host_op_i.kind inside {OpRead, OpWrite, OpCommand},
               clk_i, rst_ni)
  `MPSN_ASSERT(
      a_host_write_reg,
      host_valid_i && host_op_i.kind == OpWrite |-> host_op_i.reg_index inside {WinCfg, WinSetpoint, WinWindow, WinSweep, WinPark},
      clk_i, rst_ni)
  `MPSN_ASSERT(a_ev_held, ev_valid_i && !ev_ready_o |=> ev_valid_i && $stable(ev_i), clk_i, rst_ni)
  `MPSN_ASSERT(a_host_held, host_valid_i && !host_ready_o |=> host_valid_i && $stable(host_op_i),
               clk_i, rst_ni)

  // Admission
  `MPSN_ASSERT(a_admit_after_init, admit |-> init_done_q, clk_i, rst_ni)
  `MPSN_ASSERT(a_host_behind_events, host_admit |-> !ev_valid_i, clk_i, rst_ni)
  `MPSN_ASSERT(a_one_in_flight, admit |-> !staged_all[admit_chan], clk_i, rst_ni)
  `MPSN_ASSERT(a_inflight_staged, inflight_q == staged, clk_i, rst_ni)
  `MPSN_ASSERT(a_ev_taken_when_free,
               ev_valid_i && init_done_q && !staged_all[ev_i.chan] |-> ev_ready_o, clk_i, rst_ni)

  // Write-back
  `MPSN_ASSERT(a_wb_latency, admit |-> ##WbLatency wb_valid_o && wb_chan_o == $past(admit_chan,
                                                                                    WbLatency),
               clk_i, rst_ni)
  `MPSN_ASSERT(a_wb_admitted, wb_valid_o |-> $past(admit, WbLatency), clk_i, rst_ni)
  `MPSN_ASSERT(a_wb_stage, wb_valid_o == s8_valid_q && (!wb_valid_o || wb_chan_o == s8_chan_q),
               clk_i, rst_ni)
  `MPSN_ASSERT(a_init_no_wb, !init_done_q |-> !mode_valid, clk_i, rst_ni)
  `MPSN_ASSERT(a_servo_aligned, servo_out_valid == (s7_valid && s7_flags.update_end), clk_i, rst_ni)
  `MPSN_ASSERT(a_done_with_wb, host_done_o |-> wb_valid_o, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_ready_known, {ev_ready_o, host_ready_o}, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_wb_known, {wb_valid_o, host_done_o, inflight_o}, clk_i, rst_ni)

endmodule
