// =============================================================================
// mpsn_adcseq_pkg.sv : Converter sequencer types and register map
// =============================================================================

package mpsn_adcseq_pkg;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned MaxConv     = 8;
  localparam int unsigned ConvIdW     = 3;
  localparam int unsigned MaxMuxW     = 6;
  localparam int unsigned MaxChannels = 64;
  localparam int unsigned ChanW       = 6;
  localparam int unsigned MaxLasers   = 64;
  localparam int unsigned LaserW      = 6;
  localparam int unsigned SampleW     = 16;
  localparam int unsigned TagW        = 8;
  localparam int unsigned SrcW        = 8;
  localparam int unsigned AvgW        = 2;
  localparam int unsigned MaxAvg      = 8;
  localparam int unsigned SumW        = SampleW + 3;
  localparam int unsigned ApbAddrW    = 12;
  localparam int unsigned DataW       = 32;
  localparam int unsigned CycleW      = 16;
  localparam int unsigned PeriodW     = 24;
  localparam int unsigned FailW       = 8;
  localparam int unsigned ShareW      = 8;
  localparam int unsigned CounterW    = 16;
  localparam int unsigned ScanDepth   = 128;
  localparam int unsigned ScanIdxW    = 7;
  localparam int unsigned ScanLenW    = 8;
  localparam int unsigned CalDepth    = 256;
  localparam int unsigned OffsetW     = 16;
  localparam int unsigned GainW       = 16;
  localparam int unsigned GainFrac    = 14;
  localparam int unsigned DiffW       = 18;
  localparam int unsigned ProductW    = DiffW + GainW;
  localparam int unsigned ErrDepth    = 4;
  localparam int unsigned MinConvTime = 20;

  typedef logic [DataW-1:0]    word_t;
  typedef logic [ChanW-1:0]    chan_t;
  typedef logic [LaserW-1:0]   laser_t;
  typedef logic [TagW-1:0]     tag_t;
  typedef logic [SrcW-1:0]     src_t;
  typedef logic [ConvIdW-1:0]  conv_id_t;
  typedef logic [MaxMuxW-1:0]  mux_t;
  typedef logic [AvgW-1:0]     avg_t;
  typedef logic [SampleW-1:0]  sample_t;
  typedef logic [SumW-1:0]     sum_t;
  typedef logic [CycleW-1:0]   cycles_t;
  typedef logic [PeriodW-1:0]  period_t;
  typedef logic [FailW-1:0]    fail_t;
  typedef logic [ShareW-1:0]   share_t;
  typedef logic [CounterW-1:0] counter_t;
  typedef logic [ScanIdxW-1:0] scan_idx_t;
  typedef logic [ScanLenW-1:0] scan_len_t;

  // ===========================================================================
  // Identification
  // ===========================================================================

  localparam logic [15:0] BlockId      = 16'h4153;
  localparam logic [7:0]  ReleaseMajor = 8'd1;
  localparam logic [7:0]  ReleaseMinor = 8'd3;

  // ===========================================================================
  // Sources
  // ===========================================================================

  // A source index is {kind, number}: lock channels, then laser POWER, then
  // laser CURRENT, 64 apart whatever the build
  typedef enum logic [1:0] {
    SrcLock    = 2'd0,
    SrcPower   = 2'd1,
    SrcCurrent = 2'd2,
    SrcSpare   = 2'd3
  } src_kind_e;

  typedef enum logic {
    KindPower   = 1'b0,
    KindCurrent = 1'b1
  } kind_e;

  typedef enum logic {
    ClientLock   = 1'b0,
    ClientSafety = 1'b1
  } client_e;

  // ===========================================================================
  // Table entries
  // ===========================================================================

  // Averaging count is 1 << avg
  typedef struct packed {
    logic     enable;
    conv_id_t conv;
    mux_t     mux;
    avg_t     avg;
  } route_t;

  // Parity is even over the whole entry
  typedef struct packed {
    logic   parity;
    route_t route;
  } route_entry_t;

  // Gain is unsigned Q2.14, offset signed converter codes
  typedef struct packed {
    logic [GainW-1:0]   gain;
    logic [OffsetW-1:0] offset;
  } cal_t;

  typedef struct packed {
    logic parity;
    cal_t cal;
  } cal_entry_t;

  localparam logic [GainW-1:0] GainOne = GainW'(1 << GainFrac);

  typedef struct packed {
    kind_e  kind;
    laser_t laser;
  } scan_entry_t;

  // ===========================================================================
  // Jobs and results
  // ===========================================================================

  // Client identity: the tag of a lock job, {0, kind, laser} of a safety job
  typedef struct packed {
    client_e client;
    tag_t    id;
  } who_t;

  typedef struct packed {
    who_t who;
    src_t src;
    mux_t mux;
    avg_t avg;
  } job_t;

  // Error results carry mean zero and skip the arithmetic
  typedef struct packed {
    who_t    who;
    src_t    src;
    logic    error;
    sample_t mean;
  } result_t;

  // ===========================================================================
  // Register map
  // ===========================================================================

  localparam logic [ApbAddrW-1:0] RegId          = 12'h000;
  localparam logic [ApbAddrW-1:0] RegBuild       = 12'h004;
  localparam logic [ApbAddrW-1:0] RegBuildDepth  = 12'h008;
  localparam logic [ApbAddrW-1:0] RegCtrl        = 12'h010;
  localparam logic [ApbAddrW-1:0] RegStatus      = 12'h014;
  localparam logic [ApbAddrW-1:0] RegCommand     = 12'h018;
  localparam logic [ApbAddrW-1:0] RegParityFlip  = 12'h01C;
  localparam logic [ApbAddrW-1:0] RegScanCtrl    = 12'h020;
  localparam logic [ApbAddrW-1:0] RegScanLength  = 12'h024;
  localparam logic [ApbAddrW-1:0] RegScanPeriod  = 12'h028;
  localparam logic [ApbAddrW-1:0] RegSettle      = 12'h030;
  localparam logic [ApbAddrW-1:0] RegFailLimit   = 12'h034;
  localparam logic [ApbAddrW-1:0] RegLockShare   = 12'h038;
  localparam logic [ApbAddrW-1:0] RegEvents      = 12'h040;
  localparam logic [ApbAddrW-1:0] RegIrqEnable   = 12'h044;
  localparam logic [ApbAddrW-1:0] RegIrqPending  = 12'h048;
  localparam logic [ApbAddrW-1:0] RegTimeouts    = 12'h060;
  localparam logic [ApbAddrW-1:0] RegSpurious    = 12'h064;
  localparam logic [ApbAddrW-1:0] RegOverruns    = 12'h068;
  localparam logic [ApbAddrW-1:0] RegParityErrs  = 12'h06C;
  localparam logic [ApbAddrW-1:0] RegLockErrors  = 12'h070;
  localparam logic [ApbAddrW-1:0] RegScanErrors  = 12'h074;
  localparam logic [ApbAddrW-1:0] RegClamps      = 12'h078;
  localparam logic [ApbAddrW-1:0] RegConvBase    = 12'h080;
  localparam logic [ApbAddrW-1:0] RegScanBase    = 12'h200;
  localparam logic [ApbAddrW-1:0] RegRouteBase   = 12'h400;
  localparam logic [ApbAddrW-1:0] RegCalBase     = 12'h800;

  localparam word_t   IdValue        = {BlockId, ReleaseMajor, ReleaseMinor};
  localparam period_t ScanPeriodInit = PeriodW'(45_000);
  localparam cycles_t SettleInit     = CycleW'(16);
  localparam cycles_t ConvMinInit    = CycleW'(20);
  localparam cycles_t ConvMaxInit    = CycleW'(4_000);
  localparam fail_t   FailLimitInit  = FailW'(4);
  localparam share_t  LockShareInit  = ShareW'(1);

  // Event bit positions
  localparam int unsigned EvTimeout   = 0;
  localparam int unsigned EvFailed    = 8;
  localparam int unsigned EvSpurious  = 16;
  localparam int unsigned EvOverrun   = 17;
  localparam int unsigned EvParity    = 18;
  localparam int unsigned EvLockError = 19;
  localparam int unsigned EvScanError = 20;
  localparam int unsigned NumEvents   = 21;

endpackage
