// =============================================================================
// mpsn_lsafe_pkg.sv : Laser safety monitor types and register map
// =============================================================================

package mpsn_lsafe_pkg;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned MaxLasers  = 64;
  localparam int unsigned LaserW     = 6;
  localparam int unsigned SampleW    = 16;
  localparam int unsigned ApbAddrW   = 12;
  localparam int unsigned DataW      = 32;
  localparam int unsigned RunW       = 8;
  localparam int unsigned TimeoutW   = 24;
  localparam int unsigned SettleW    = 16;
  localparam int unsigned LimitCntW  = 16;
  localparam int unsigned CounterW   = 16;
  localparam int unsigned StampW     = 32;
  localparam int unsigned GroupW     = 4;
  localparam int unsigned NumGroups  = 1 << GroupW;
  localparam int unsigned NumLimits  = 4;
  localparam int unsigned ToggleDiv  = 64;

  typedef logic [LaserW-1:0]    laser_t;
  typedef logic [SampleW-1:0]   sample_t;
  typedef logic [DataW-1:0]     word_t;
  typedef logic [RunW-1:0]      run_t;
  typedef logic [TimeoutW-1:0]  timeout_t;
  typedef logic [SettleW-1:0]   settle_t;
  typedef logic [LimitCntW-1:0] limit_cnt_t;
  typedef logic [CounterW-1:0]  counter_t;
  typedef logic [StampW-1:0]    stamp_t;
  typedef logic [GroupW-1:0]    group_t;

  // ===========================================================================
  // Identification and key
  // ===========================================================================

  localparam logic [15:0] BlockId      = 16'h4C53;
  localparam logic [7:0]  ReleaseMajor = 8'd1;
  localparam logic [7:0]  ReleaseMinor = 8'd3;
  localparam word_t       KeyValue     = 32'h5AFE_4C53;

  // ===========================================================================
  // Laser state, sample kind, scope
  // ===========================================================================

  // Bit 0 is the laser's enable register
  typedef enum logic [1:0] {
    StateOff      = 2'b00,
    StateStarting = 2'b01,
    StateFault    = 2'b10,
    StateOn       = 2'b11
  } state_e;

  typedef enum logic {
    KindPower   = 1'b0,
    KindCurrent = 1'b1
  } kind_e;

  typedef enum logic [1:0] {
    ScopeSelf  = 2'd0,
    ScopeGroup = 2'd1,
    ScopeAll   = 2'd2
  } scope_e;

  // ===========================================================================
  // Causes, in the order that ranks faults of one cycle
  // ===========================================================================

  typedef struct packed {
    logic global_fault;
    logic group;
    logic test;
    logic config_fault;
    logic no_sample;
    logic trip;
    logic under_power;
    logic over_current;
    logic over_power;
  } causes_t;

  localparam int unsigned NumCauses = $bits(causes_t);

  typedef struct packed {
    logic ref_clock;
    logic clock;
    logic interlock;
  } globals_t;

  // Cause codes of the first-fault record
  typedef enum logic [3:0] {
    CauseOverPower   = 4'd0,
    CauseOverCurrent = 4'd1,
    CauseUnderPower  = 4'd2,
    CauseTrip        = 4'd3,
    CauseNoSample    = 4'd4,
    CauseConfig      = 4'd5,
    CauseTest        = 4'd6,
    CauseGroup       = 4'd7,
    CauseGlobal      = 4'd8,
    CauseInterlock   = 4'd9,
    CauseClock       = 4'd10,
    CauseRefClock    = 4'd11
  } cause_e;

  // ===========================================================================
  // Commands and limits
  // ===========================================================================

  typedef enum logic [2:0] {
    CmdNone    = 3'd0,
    CmdEnable  = 3'd1,
    CmdDisable = 3'd2,
    CmdClear   = 3'd3,
    CmdTest    = 3'd4,
    CmdInject  = 3'd5
  } cmd_e;

  typedef enum logic [1:0] {
    LimitTrip    = 2'd0,
    LimitWarn    = 2'd1,
    LimitLow     = 2'd2,
    LimitCurrent = 2'd3
  } limit_e;

  // ===========================================================================
  // Reset values
  // ===========================================================================

  localparam run_t       TripCountReset     = 8'd1;
  localparam run_t       LowCountReset      = 8'd4;
  localparam timeout_t   SampleTimeoutReset = 24'd450000;
  localparam settle_t    SettleReset        = 16'd10;
  localparam limit_cnt_t ClkLimitReset      = 16'd64;
  localparam limit_cnt_t RefLimitReset      = 16'd128;

  // ===========================================================================
  // Global register map, byte addresses
  // ===========================================================================

  localparam logic [ApbAddrW-1:0] AddrId            = 12'h000;
  localparam logic [ApbAddrW-1:0] AddrParams        = 12'h004;
  localparam logic [ApbAddrW-1:0] AddrLock          = 12'h008;
  localparam logic [ApbAddrW-1:0] AddrTripCount     = 12'h00C;
  localparam logic [ApbAddrW-1:0] AddrLowCount      = 12'h010;
  localparam logic [ApbAddrW-1:0] AddrSampleTimeout = 12'h014;
  localparam logic [ApbAddrW-1:0] AddrSettle        = 12'h018;
  localparam logic [ApbAddrW-1:0] AddrClkLimit      = 12'h01C;
  localparam logic [ApbAddrW-1:0] AddrRefLimit      = 12'h020;
  localparam logic [ApbAddrW-1:0] AddrGlobalFault   = 12'h030;
  localparam logic [ApbAddrW-1:0] AddrGlobalCmd     = 12'h034;
  localparam logic [ApbAddrW-1:0] AddrEvents        = 12'h040;
  localparam logic [ApbAddrW-1:0] AddrIrqEnable     = 12'h044;
  localparam logic [ApbAddrW-1:0] AddrIrqPending    = 12'h048;
  localparam logic [ApbAddrW-1:0] AddrFaultEventsLo = 12'h050;
  localparam logic [ApbAddrW-1:0] AddrFaultEventsHi = 12'h054;
  localparam logic [ApbAddrW-1:0] AddrWarnEventsLo  = 12'h058;
  localparam logic [ApbAddrW-1:0] AddrWarnEventsHi  = 12'h05C;
  localparam logic [ApbAddrW-1:0] AddrFirstFault    = 12'h060;
  localparam logic [ApbAddrW-1:0] AddrFirstSample   = 12'h064;
  localparam logic [ApbAddrW-1:0] AddrFirstTime     = 12'h068;
  localparam logic [ApbAddrW-1:0] AddrTimestamp     = 12'h06C;
  localparam logic [ApbAddrW-1:0] AddrFaultCount    = 12'h070;
  localparam logic [ApbAddrW-1:0] AddrWarnCount     = 12'h074;
  localparam logic [ApbAddrW-1:0] AddrErrorCount    = 12'h078;
  localparam logic [ApbAddrW-1:0] AddrDropCount     = 12'h07C;

  // ===========================================================================
  // Laser window: laser n at WindowBase + n * WindowStride
  // ===========================================================================

  localparam logic [ApbAddrW-1:0] WindowBase   = 12'h800;
  localparam int unsigned         WindowStride = 32;

  typedef enum logic [2:0] {
    WinPowerTrip  = 3'd0,
    WinPowerWarn  = 3'd1,
    WinPowerLow   = 3'd2,
    WinCurrentMax = 3'd3,
    WinConfig     = 3'd4,
    WinStatus     = 3'd5,
    WinSamples    = 3'd6,
    WinCommand    = 3'd7
  } win_reg_e;

  // ===========================================================================
  // Event and interrupt bits
  // ===========================================================================

  localparam int unsigned EventInterlock = 0;
  localparam int unsigned EventClock     = 1;
  localparam int unsigned EventRefClock  = 2;
  localparam int unsigned EventFirst     = 3;
  localparam int unsigned IrqFault       = 4;
  localparam int unsigned IrqWarn        = 5;
  localparam int unsigned NumEvents      = 4;
  localparam int unsigned NumIrqBits     = 6;

endpackage
