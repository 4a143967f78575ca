// =============================================================================
// mpsn_wlock_pkg.sv : Wavelength-lock controller types and register map
// =============================================================================

package mpsn_wlock_pkg;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned MaxChannels = 64;
  localparam int unsigned ChanW       = 6;
  localparam int unsigned CountTagW   = 2;
  localparam int unsigned TagW        = ChanW + CountTagW;
  localparam int unsigned SampleW     = 16;
  localparam int unsigned CodeW       = 16;
  localparam int unsigned ApbAddrW    = 13;
  localparam int unsigned DataW       = 32;
  localparam int unsigned NumProfiles = 4;
  localparam int unsigned ProfileW    = 2;
  localparam int unsigned WinRegW     = 4;
  localparam int unsigned IntegW      = 34;
  localparam int unsigned IntegFracW  = 16;
  localparam int unsigned AccW        = 27;
  localparam int unsigned ErrorW      = 16;
  localparam int unsigned SlotW       = 16;
  localparam int unsigned TimeoutW    = 16;
  localparam int unsigned CounterW    = 32;
  localparam int unsigned RunW        = 8;
  localparam int unsigned TotalW      = 16;
  localparam int unsigned PhaseCntW   = 6;
  localparam int unsigned PeriodW     = 6;

  // Largest K and N exponents, so 2·K·N samples of 16 bits fit AccW
  localparam int unsigned MaxKLog2 = 5;
  localparam int unsigned MaxNLog2 = 5;
  localparam int unsigned MinSlotCycles = 16;

  typedef logic [ChanW-1:0]     chan_t;
  typedef logic [TagW-1:0]      adc_tag_t;
  typedef logic [SampleW-1:0]   sample_t;
  typedef logic [CodeW-1:0]     code_t;
  typedef logic [DataW-1:0]     word_t;
  typedef logic [WinRegW-1:0]   win_reg_t;
  typedef logic [ProfileW-1:0]  profile_sel_t;
  typedef logic [RunW-1:0]      run_t;
  typedef logic [TotalW-1:0]    total_t;

  // ===========================================================================
  // Identification
  // ===========================================================================

  localparam logic [15:0] BlockId      = 16'h574C;
  localparam logic [7:0]  ReleaseMajor = 8'd1;
  localparam logic [7:0]  ReleaseMinor = 8'd3;

  // ===========================================================================
  // Global register map, byte addresses
  // ===========================================================================

  localparam logic [ApbAddrW-1:0] AddrId            = 13'h000;
  localparam logic [ApbAddrW-1:0] AddrParams        = 13'h004;
  localparam logic [ApbAddrW-1:0] AddrCtrl          = 13'h008;
  localparam logic [ApbAddrW-1:0] AddrSlotCycles    = 13'h00C;
  localparam logic [ApbAddrW-1:0] AddrAdcTimeout    = 13'h010;
  localparam logic [ApbAddrW-1:0] AddrStatus        = 13'h014;
  localparam logic [ApbAddrW-1:0] AddrIrqEventMask  = 13'h018;
  localparam logic [ApbAddrW-1:0] AddrIrqPendingLo  = 13'h020;
  localparam logic [ApbAddrW-1:0] AddrIrqPendingHi  = 13'h024;
  localparam logic [ApbAddrW-1:0] AddrIrqEnableLo   = 13'h028;
  localparam logic [ApbAddrW-1:0] AddrIrqEnableHi   = 13'h02C;
  localparam logic [ApbAddrW-1:0] AddrLockedLo      = 13'h030;
  localparam logic [ApbAddrW-1:0] AddrLockedHi      = 13'h034;
  localparam logic [ApbAddrW-1:0] AddrRspDropped    = 13'h040;
  localparam logic [ApbAddrW-1:0] AddrRspFlagged    = 13'h044;
  localparam logic [ApbAddrW-1:0] AddrAdcTimeouts   = 13'h048;
  localparam logic [ApbAddrW-1:0] AddrSkipDac       = 13'h04C;
  localparam logic [ApbAddrW-1:0] AddrSkipBusy      = 13'h050;
  localparam logic [ApbAddrW-1:0] AddrSkipPort      = 13'h054;
  localparam logic [ApbAddrW-1:0] AddrDiscarded     = 13'h058;

  // Profile p at ProfileBase + p·ProfileStride, words below
  localparam logic [ApbAddrW-1:0] ProfileBase   = 13'h100;
  localparam int unsigned         ProfileStride = 'h40;
  localparam logic [5:0]          ProfGainP     = 6'h00;
  localparam logic [5:0]          ProfGainI     = 6'h04;
  localparam logic [5:0]          ProfDither    = 6'h08;
  localparam logic [5:0]          ProfLock      = 6'h0C;
  localparam logic [5:0]          ProfUnlock    = 6'h10;
  localparam logic [5:0]          ProfLoss      = 6'h14;
  localparam logic [5:0]          ProfMotion    = 6'h18;
  localparam logic [5:0]          ProfSweep     = 6'h1C;
  localparam logic [5:0]          ProfLimits    = 6'h20;

  // Sticky events of channel c at EventBase + 4·c
  localparam logic [ApbAddrW-1:0] EventBase = 13'h200;

  // Channel window of channel c at WindowBase + WindowStride·c + 4·register
  localparam logic [ApbAddrW-1:0] WindowBase   = 13'h400;
  localparam int unsigned         WindowStride = 'h40;

  // ===========================================================================
  // Channel window registers
  // ===========================================================================

  typedef enum logic [WinRegW-1:0] {
    WinCfg       = 4'd0,
    WinSetpoint  = 4'd1,
    WinWindow    = 4'd2,
    WinSweep     = 4'd3,
    WinPark      = 4'd4,
    WinCommand   = 4'd5,
    WinStatus    = 4'd6,
    WinBias      = 4'd7,
    WinIntegHi   = 4'd8,
    WinIntegLo   = 4'd9,
    WinErrPower  = 4'd10,
    WinPeak      = 4'd11,
    WinCounts    = 4'd12,
    WinMisses    = 4'd13,
    WinPhase     = 4'd14,
    WinRuns      = 4'd15
  } win_reg_e;

  typedef enum logic [2:0] {
    CmdNone    = 3'd0,
    CmdEnable  = 3'd1,
    CmdDisable = 3'd2,
    CmdHold    = 3'd3,
    CmdRelease = 3'd4,
    CmdManual  = 3'd5,
    CmdRestart = 3'd6
  } cmd_e;

  // ===========================================================================
  // Modes, fault reasons and event bits
  // ===========================================================================

  typedef enum logic [3:0] {
    ModeOff     = 4'd0,
    ModeQueued  = 4'd1,
    ModeMove    = 4'd2,
    ModeSweep   = 4'd3,
    ModeLocking = 4'd4,
    ModeLocked  = 4'd5,
    ModeHold    = 4'd6,
    ModeManual  = 4'd7,
    ModeFault   = 4'd8
  } mode_e;

  typedef enum logic [2:0] {
    FaultNone   = 3'd0,
    FaultNoPeak = 3'd1,
    FaultRail   = 3'd2,
    FaultSignal = 3'd3,
    FaultAdc    = 3'd4
  } fault_e;

  // Trigger of the re-acquisition chain under way
  typedef enum logic [1:0] {
    CauseNone = 2'd0,
    CauseLoss = 2'd1,
    CauseRail = 2'd2
  } cause_e;

  localparam int unsigned NumEvents = 4;
  localparam int unsigned EvLocked    = 0;
  localparam int unsigned EvUnlocked  = 1;
  localparam int unsigned EvReacquire = 2;
  localparam int unsigned EvFault     = 3;
  typedef logic [NumEvents-1:0] events_t;

  // What the scheduler gives a channel at its slot
  typedef enum logic [1:0] {
    ClassNone   = 2'd0,
    ClassSample = 2'd1,
    ClassTick   = 2'd2,
    ClassQueue  = 2'd3
  } class_e;

  // ===========================================================================
  // Servo profile
  // ===========================================================================

  typedef struct packed {
    logic signed [15:0] kp;
    logic [4:0]         kp_shift;
    logic signed [15:0] ki;
    logic [4:0]         ki_shift;
    code_t              amp;
    logic [3:0]         blank;
    logic [2:0]         k_log2;
    logic [2:0]         n_log2;
    logic [3:0]         err_shift;
    logic [15:0]        lock_thresh;
    run_t               lock_count;
    logic [15:0]        unlock_thresh;
    run_t               unlock_count;
    logic [3:0]         loss_shift;
    run_t               loss_count;
    run_t               rail_count;
    code_t              slew;
    code_t              move_step;
    code_t              sweep_step;
    sample_t            min_peak;
    run_t               reacq_limit;
    run_t               miss_limit;
  } profile_t;

  // Reset value of all four profiles. It keeps 0.05·MOVE_STEP·F and
  // 0.1·N·SWEEP_STEP below SLEW/2 with F = 2N(B+K) = 40 frames.
  localparam profile_t ProfileDefault = '{
      kp:            16'sd0,
      kp_shift:      5'd0,
      ki:            16'sd12800,
      ki_shift:      5'd0,
      amp:           16'd32,
      blank:         4'd1,
      k_log2:        3'd2,
      n_log2:        3'd2,
      err_shift:     4'd4,
      lock_thresh:   16'd88,
      lock_count:    8'd4,
      unlock_thresh: 16'd300,
      unlock_count:  8'd3,
      loss_shift:    4'd1,
      loss_count:    8'd4,
      rail_count:    8'd8,
      slew:          16'd64,
      move_step:     16'd8,
      sweep_step:    16'd32,
      min_peak:      16'd500,
      reacq_limit:   8'd3,
      miss_limit:    8'd8
  };

  // ===========================================================================
  // Channel context, one word of the context RAM
  // ===========================================================================

  typedef struct packed {
    logic               polarity;
    profile_sel_t       profile;
    logic signed [15:0] setpoint;
    code_t              win_min;
    code_t              win_max;
    code_t              sweep_start;
    code_t              sweep_stop;
    code_t              park;
    code_t              manual;
  } chan_cfg_t;

  typedef struct packed {
    mode_e                    mode;
    mode_e                    resume;
    mode_e                    asker;
    fault_e                   fault;
    cause_e                   cause;
    logic                     hold_cmd;
    logic                     hold_seen;
    logic                     token;
    code_t                    bias;
    code_t                    dest;
    code_t                    target;
    code_t                    code;
    logic signed [IntegW-1:0] integ;
    logic signed [ErrorW-1:0] error;
    sample_t                  power;
    sample_t                  peak_power;
    code_t                    peak_code;
    code_t                    amp;
    logic [3:0]               blank;
    logic [2:0]               k_log2;
    logic [2:0]               n_log2;
    logic                     minus;
    logic [PhaseCntW-1:0]     phase_samples;
    logic [PeriodW-1:0]       period;
    logic signed [AccW-1:0]   acc_err;
    logic [AccW-1:0]          acc_pwr;
    run_t                     lock_run;
    run_t                     unlock_run;
    run_t                     loss_run;
    run_t                     rail_run;
    run_t                     reacq;
    run_t                     miss_run;
    total_t                   lock_losses;
    total_t                   reacq_total;
    total_t                   misses;
    logic [3:0]               err_shift;
    logic                     code_valid;
  } chan_state_t;

  typedef struct packed {
    chan_cfg_t   cfg;
    chan_state_t st;
  } chan_ctx_t;

  localparam int unsigned CtxW = $bits(chan_ctx_t);

  // Context of every channel after reset
  localparam chan_cfg_t CfgDefault = '{
      polarity:    1'b0,
      profile:     '0,
      setpoint:    '0,
      win_min:     16'h0000,
      win_max:     16'hFFFF,
      sweep_start: 16'h0000,
      sweep_stop:  16'hFFFF,
      park:        16'h0000,
      manual:      16'h0000
  };

  localparam chan_ctx_t CtxDefault = '{cfg: CfgDefault, st: '0};

  // ===========================================================================
  // Engine operations
  // ===========================================================================

  typedef enum logic [2:0] {
    OpSample  = 3'd0,
    OpMissing = 3'd1,
    OpTick    = 3'd2,
    OpRead    = 3'd3,
    OpWrite   = 3'd4,
    OpCommand = 3'd5
  } op_kind_e;

  // Sample events and ticks, from the scheduler's event FIFO
  typedef struct packed {
    op_kind_e kind;
    chan_t    chan;
    logic     hold;
    logic     grant;
    sample_t  sample;
  } event_t;

  // Channel window operations, from the register block
  typedef struct packed {
    op_kind_e kind;
    chan_t    chan;
    win_reg_e reg_index;
    word_t    wdata;
  } host_op_t;

  // Results of the demodulator for the mode stage
  typedef struct packed {
    logic good;
    logic missing;
    logic phase_end;
    logic update_end;
    logic step_end;
    logic miss_limit;
  } demod_flags_t;

  // Power comparisons, formed at S3 for the mode stage
  typedef struct packed {
    logic step_peak;
    logic step_fall;
    logic peak_found;
    logic power_lost;
  } power_flags_t;

  // Servo inputs, taken at an update end
  typedef struct packed {
    logic signed [AccW-1:0]   acc_err;
    logic [AccW-1:0]          acc_pwr;
    logic [2:0]               k_log2;
    logic [2:0]               n_log2;
    logic                     polarity;
    logic signed [15:0]       setpoint;
    logic [3:0]               err_shift;
    logic signed [15:0]       kp;
    logic [4:0]               kp_shift;
    logic signed [15:0]       ki;
    logic [4:0]               ki_shift;
    logic signed [IntegW-1:0] integ;
    code_t                    bias;
    code_t                    amp;
    code_t                    win_min;
    code_t                    win_max;
    code_t                    slew;
  } servo_in_t;

  // Servo results, ServoStages cycles later
  typedef struct packed {
    logic signed [ErrorW-1:0] error;
    logic [ErrorW:0]          error_abs;
    sample_t                  power;
    logic signed [IntegW-1:0] integ;
    code_t                    target;
    logic                     rail;
    logic                     window_empty;
    code_t                    bias;
  } servo_out_t;

  localparam int unsigned ServoStages = 4;

  // Scheduler counts, at most one of each a cycle
  typedef struct packed {
    logic dropped;
    logic flagged;
    logic timeout;
    logic skip_dac;
    logic skip_busy;
    logic skip_port;
    logic discarded;
  } sched_count_t;

  // ===========================================================================
  // Functions
  // ===========================================================================

  function automatic logic is_sampling(mode_e mode);
    return mode inside {ModeSweep, ModeLocking, ModeLocked};
  endfunction

endpackage
