// =============================================================================
// mpsn_lsafe_regs.sv : APB4 slave, key lock and register decode
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_lsafe_regs
  import mpsn_lsafe_pkg::*;
#(
    parameter int unsigned NumLasers = 16,
    parameter int unsigned AdcW      = 12
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4
    input  logic  [ApbAddrW-1:0] paddr_i,
    input  logic                 psel_i,
    input  logic                 penable_i,
    input  logic                 pwrite_i,
    input  word_t                pwdata_i,
    input  logic  [         3:0] pstrb_i,
    output word_t                prdata_o,
    output logic                 pready_o,
    output logic                 pslverr_o,

    // Configuration
    output run_t       trip_count_o,
    output run_t       low_count_o,
    output timeout_t   sample_timeout_o,
    output settle_t    settle_o,
    output limit_cnt_t ref_limit_o,
    output limit_cnt_t clk_limit_o,
    output logic       clk_limit_write_o,

    // Limit store
    output logic                   lim_write_o,
    output laser_t                 lim_laser_o,
    output limit_e                 lim_sel_o,
    output logic   [     AdcW-1:0] lim_value_o,
    output logic                   inject_o,
    output laser_t                 inject_laser_o,
    output limit_e                 inject_sel_o,
    output laser_t                 host_laser_o,
    input  logic   [     AdcW-1:0] host_limits_i [NumLimits],
    input  logic   [NumLasers-1:0] limits_ok_i,
    input  logic   [NumLasers-1:0] parity_bad_i,

    // Control, accepted requests
    output logic   cmd_valid_o,
    output laser_t cmd_laser_o,
    output cmd_e   cmd_code_o,
    output logic   scope_write_o,
    output laser_t scope_laser_o,
    output scope_e scope_o,
    output group_t group_o,
    output logic   clear_global_o,

    // Control, state
    input state_e                   state_i      [NumLasers],
    input causes_t                  causes_i     [NumLasers],
    input scope_e                   scope_i      [NumLasers],
    input group_t                   group_i      [NumLasers],
    input logic     [NumLasers-1:0] held_i,
    input logic     [NumLasers-1:0] trip_live_i,
    input globals_t                 global_i,
    input globals_t                 global_live_i,

    // Control, events
    input logic     [NumLasers-1:0] fault_enter_i,
    input globals_t                 global_rise_i,
    input logic                     warn_valid_i,
    input laser_t                   warn_laser_i,

    // Control, first-fault candidate
    input logic              first_valid_i,
    input logic              first_global_i,
    input laser_t            first_laser_i,
    input cause_e            first_cause_i,
    input logic              first_sample_valid_i,
    input logic   [AdcW-1:0] first_sample_i,

    // Checker
    input logic [AdcW-1:0] last_power_i  [NumLasers],
    input logic [AdcW-1:0] last_current_i[NumLasers],
    input logic            error_sample_i,
    input logic            drop_sample_i,

    output logic irq_o
);

  localparam int unsigned WindowShift = $clog2(WindowStride);
  localparam int unsigned IndexW = (NumLasers > 1) ? $clog2(NumLasers) : 1;
  localparam int unsigned HalfLasers = MaxLasers / 2;
  localparam logic [3:0] StrobeFull = 4'hF;
  localparam int unsigned RegionShift = WindowShift + LaserW;
  localparam word_t IdValue = {BlockId, ReleaseMajor, ReleaseMinor};

  typedef enum logic [4:0] {
    SelNone          = 5'd0,
    SelId            = 5'd1,
    SelParams        = 5'd2,
    SelLock          = 5'd3,
    SelTripCount     = 5'd4,
    SelLowCount      = 5'd5,
    SelSampleTimeout = 5'd6,
    SelSettle        = 5'd7,
    SelClkLimit      = 5'd8,
    SelRefLimit      = 5'd9,
    SelGlobalFault   = 5'd10,
    SelGlobalCmd     = 5'd11,
    SelEvents        = 5'd12,
    SelIrqEnable     = 5'd13,
    SelIrqPending    = 5'd14,
    SelFaultEvents   = 5'd15,
    SelWarnEvents    = 5'd16,
    SelFirstFault    = 5'd17,
    SelFirstSample   = 5'd18,
    SelFirstTime     = 5'd19,
    SelTimestamp     = 5'd20,
    SelCounter       = 5'd21,
    SelLimit         = 5'd22,
    SelConfig        = 5'd23,
    SelStatus        = 5'd24,
    SelSamples       = 5'd25,
    SelCommand       = 5'd26
  } sel_e;

  // Counter order within the counter block
  localparam logic [1:0] CountFault = 2'd0;
  localparam logic [1:0] CountWarn = 2'd1;
  localparam logic [1:0] CountError = 2'd2;
  localparam logic [1:0] CountDrop = 2'd3;

  // ===========================================================================
  // Laser views
  // ===========================================================================

  localparam int unsigned Slots = 1 << IndexW;

  typedef struct packed {
    state_e          state;
    causes_t         causes;
    scope_e          scope;
    group_t          group;
    logic            held;
    logic            trip_live;
    logic            limits_ok;
    logic            parity_bad;
    logic [AdcW-1:0] last_power;
    logic [AdcW-1:0] last_current;
  } view_t;

  // Flags that decide a command, kept apart from the read view
  typedef struct packed {
    state_e state;
    logic   group_cause;
    logic   held;
    logic   trip_live;
    logic   limits_ok;
    logic   parity_bad;
  } gate_t;

  // Window row of one laser, with the limit already picked by the address
  typedef struct packed {
    logic [AdcW-1:0] limit;
    view_t           view;
  } row_t;

  // Padded to a power of two, so no read can pass the end of an input array
  view_t views[Slots];
  gate_t gates[Slots];

  for (genvar n = 0; n < Slots; n++) begin : g_view
    if (n < NumLasers) begin : g_laser
      assign views[n] = '{
              state: state_i[n],
              causes: causes_i[n],
              scope: scope_i[n],
              group: group_i[n],
              held: held_i[n],
              trip_live: trip_live_i[n],
              limits_ok: limits_ok_i[n],
              parity_bad: parity_bad_i[n],
              last_power: last_power_i[n],
              last_current: last_current_i[n]
          };
      assign gates[n] = '{
              state: state_i[n],
              group_cause: causes_i[n].group,
              held: held_i[n],
              trip_live: trip_live_i[n],
              limits_ok: limits_ok_i[n],
              parity_bad: parity_bad_i[n]
          };
    end else begin : g_pad
      assign views[n] = '0;
      assign gates[n] = '0;
    end
  end

  // ===========================================================================
  // Setup-phase decode
  // ===========================================================================

  logic     [ApbAddrW-1:0] word_addr;
  laser_t                  win_laser;
  win_reg_e                win_reg;
  logic                    window_hit;
  logic                    laser_ok;
  laser_t                  read_laser;
  sel_e                    read_sel;
  logic                    read_error;
  logic                    window_read;

  assign word_addr  = {paddr_i[ApbAddrW-1:2], 2'b00};
  assign win_laser  = paddr_i[WindowShift+LaserW-1:WindowShift];
  assign win_reg    = win_reg_e'(paddr_i[WindowShift-1:2]);
  assign window_hit = (paddr_i[ApbAddrW-1:RegionShift] == WindowBase[ApbAddrW-1:RegionShift]);
  assign laser_ok   = (32'(win_laser) < NumLasers);
  assign read_laser = laser_ok ? win_laser : '0;

  always_comb begin
    read_sel = SelNone;
    if (window_hit) begin
      if (laser_ok) begin
        case (win_reg)
          WinPowerTrip, WinPowerWarn, WinPowerLow, WinCurrentMax: read_sel = SelLimit;
          WinConfig:                                              read_sel = SelConfig;
          WinStatus:                                              read_sel = SelStatus;
          WinSamples:                                             read_sel = SelSamples;
          WinCommand:                                             read_sel = SelCommand;
          default:                                                ;
        endcase
      end
    end else begin
      case (word_addr)
        AddrId:                               read_sel = SelId;
        AddrParams:                           read_sel = SelParams;
        AddrLock:                             read_sel = SelLock;
        AddrTripCount:                        read_sel = SelTripCount;
        AddrLowCount:                         read_sel = SelLowCount;
        AddrSampleTimeout:                    read_sel = SelSampleTimeout;
        AddrSettle:                           read_sel = SelSettle;
        AddrClkLimit:                         read_sel = SelClkLimit;
        AddrRefLimit:                         read_sel = SelRefLimit;
        AddrGlobalFault:                      read_sel = SelGlobalFault;
        AddrGlobalCmd:                        read_sel = SelGlobalCmd;
        AddrEvents:                           read_sel = SelEvents;
        AddrIrqEnable:                        read_sel = SelIrqEnable;
        AddrIrqPending:                       read_sel = SelIrqPending;
        AddrFaultEventsLo, AddrFaultEventsHi: read_sel = SelFaultEvents;
        AddrWarnEventsLo, AddrWarnEventsHi:   read_sel = SelWarnEvents;
        AddrFirstFault:                       read_sel = SelFirstFault;
        AddrFirstSample:                      read_sel = SelFirstSample;
        AddrFirstTime:                        read_sel = SelFirstTime;
        AddrTimestamp:                        read_sel = SelTimestamp;
        AddrFaultCount, AddrWarnCount:        read_sel = SelCounter;
        AddrErrorCount, AddrDropCount:        read_sel = SelCounter;
        default:                              ;
      endcase
    end
  end

  assign read_error   = (paddr_i[1:0] != 2'b00) || (read_sel == SelNone);
  assign window_read  = window_hit && !read_error && !pwrite_i;
  assign host_laser_o = read_laser;

  // ===========================================================================
  // Capture at the end of the setup phase
  // ===========================================================================

  // A setup phase that fell in reset was not captured, so its first access
  // cycle captures instead and answers one cycle later. The bus is stable
  // through the access phase, so that capture sees the same request.
  logic           capture;
  logic           ready_q;
  sel_e           sel_q;
  logic           error_q;
  logic           write_q;
  logic           strobe_ok_q;
  laser_t         laser_q;
  logic     [1:0] word_q;
  word_t          read_word;
  row_t           read_row;
  word_t          global_q;
  row_t           row_q;
  win_reg_e       win_reg_q;
  logic           window_q;
  word_t          row_word;

  assign capture = psel_i && !(penable_i && ready_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q     <= 1'b0;
      sel_q       <= SelNone;
      error_q     <= 1'b0;
      write_q     <= 1'b0;
      strobe_ok_q <= 1'b0;
      laser_q     <= '0;
      word_q      <= '0;
      global_q    <= '0;
      row_q       <= '0;
      win_reg_q   <= WinPowerTrip;
      window_q    <= 1'b0;
    end else begin
      ready_q <= capture;
      if (capture) begin
        sel_q       <= read_sel;
        error_q     <= read_error;
        write_q     <= pwrite_i;
        strobe_ok_q <= (pstrb_i == StrobeFull);
        laser_q     <= read_laser;
        word_q      <= paddr_i[3:2];
        global_q    <= (pwrite_i || (paddr_i[1:0] != 2'b00)) ? '0 : read_word;
        row_q       <= read_row;
        win_reg_q   <= win_reg;
        window_q    <= window_read;
      end
    end
  end

  // Read data leaves from registers only. A window read takes its word from
  // the captured row, and any other access from the captured global word,
  // which is zero for writes, windows and failed reads.
  assign pready_o = ready_q;
  assign prdata_o = window_q ? row_word : global_q;

  // ===========================================================================
  // Access-phase checks
  // ===========================================================================

  logic                access_end;
  logic   [IndexW-1:0] access_index;
  gate_t               access_gate;
  state_e              access_state;
  logic                access_running;
  logic                access_held;
  logic                access_group;
  cmd_e                command;
  logic                lock_q;
  logic                guarded;
  logic                read_only;
  logic                refused;
  logic                accept;
  logic                command_effect;

  assign access_end     = psel_i && penable_i && ready_q;
  assign access_index   = laser_q[IndexW-1:0];
  assign access_gate    = gates[access_index];
  assign access_state   = access_gate.state;
  assign access_running = access_gate.state[0];
  assign access_held    = access_gate.held;
  assign access_group   = access_gate.group_cause;
  assign command        = cmd_e'(pwdata_i[2:0]);

  always_comb begin
    guarded   = 1'b0;
    read_only = 1'b0;
    case (sel_q)
      SelTripCount, SelLowCount, SelSampleTimeout, SelSettle: guarded = 1'b1;
      SelClkLimit, SelRefLimit, SelGlobalCmd:                 guarded = 1'b1;
      SelLimit, SelConfig:                                    guarded = 1'b1;
      SelId, SelParams, SelGlobalFault, SelIrqPending:        read_only = 1'b1;
      SelFirstFault, SelFirstSample, SelFirstTime:            read_only = 1'b1;
      SelTimestamp, SelStatus, SelSamples:                    read_only = 1'b1;
      default:                                                ;
    endcase
  end

  // DISABLE is the only command that passes a closed lock
  always_comb begin
    refused = error_q;
    if (write_q) begin
      if (!strobe_ok_q || read_only || (guarded && !lock_q)) begin
        refused = 1'b1;
      end
      case (sel_q)
        SelLimit: begin
          if (access_running) begin
            refused = 1'b1;
          end
        end
        SelConfig: begin
          if (access_running || (pwdata_i[1:0] == 2'd3)) begin
            refused = 1'b1;
          end
        end
        SelGlobalCmd: begin
          if (pwdata_i[0] && (global_live_i != '0)) begin
            refused = 1'b1;
          end
        end
        SelCommand: begin
          case (command)
            CmdEnable: begin
              if (!lock_q || (access_state == StateFault) || (global_i != '0) || access_held ||
                  !access_gate.limits_ok) begin
                refused = 1'b1;
              end
            end
            CmdDisable: ;
            CmdClear: begin
              if (!lock_q || access_gate.trip_live || access_gate.parity_bad ||
                  (access_group && access_held)) begin
                refused = 1'b1;
              end
            end
            CmdTest, CmdInject: begin
              if (!lock_q) begin
                refused = 1'b1;
              end
            end
            default: refused = 1'b1;
          endcase
        end
        default: ;
      endcase
    end
  end

  assign accept    = access_end && write_q && !refused;
  assign pslverr_o = access_end && refused;

  // Commands without effect in the laser's state are not passed on
  always_comb begin
    case (command)
      CmdEnable:  command_effect = (access_state == StateOff);
      CmdDisable: command_effect = access_running;
      CmdClear:   command_effect = (access_state == StateFault);
      CmdTest:    command_effect = 1'b1;
      default:    command_effect = 1'b0;
    endcase
  end

  // ===========================================================================
  // Requests to the control unit and the limit store
  // ===========================================================================

  assign cmd_valid_o       = accept && (sel_q == SelCommand) && command_effect;
  assign cmd_laser_o       = laser_q;
  assign cmd_code_o        = command;

  assign inject_o          = accept && (sel_q == SelCommand) && (command == CmdInject);
  assign inject_laser_o    = laser_q;
  assign inject_sel_o      = limit_e'(pwdata_i[5:4]);

  assign lim_write_o       = accept && (sel_q == SelLimit);
  assign lim_laser_o       = laser_q;
  assign lim_sel_o         = limit_e'(word_q);
  assign lim_value_o       = pwdata_i[AdcW-1:0];

  assign scope_write_o     = accept && (sel_q == SelConfig);
  assign scope_laser_o     = laser_q;
  assign scope_o           = scope_e'(pwdata_i[1:0]);
  assign group_o           = pwdata_i[GroupW+3:4];

  assign clear_global_o    = accept && (sel_q == SelGlobalCmd) && pwdata_i[0];
  assign clk_limit_write_o = accept && (sel_q == SelClkLimit);

  // ===========================================================================
  // Lock and configuration
  // ===========================================================================

  run_t       trip_count_q;
  run_t       low_count_q;
  timeout_t   sample_timeout_q;
  settle_t    settle_q;
  limit_cnt_t clk_limit_q;
  limit_cnt_t ref_limit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_q           <= 1'b0;
      trip_count_q     <= TripCountReset;
      low_count_q      <= LowCountReset;
      sample_timeout_q <= SampleTimeoutReset;
      settle_q         <= SettleReset;
      clk_limit_q      <= ClkLimitReset;
      ref_limit_q      <= RefLimitReset;
    end else if (accept) begin
      case (sel_q)
        SelLock:          lock_q <= (pwdata_i == KeyValue);
        SelTripCount:     trip_count_q <= pwdata_i[RunW-1:0];
        SelLowCount:      low_count_q <= pwdata_i[RunW-1:0];
        SelSampleTimeout: sample_timeout_q <= pwdata_i[TimeoutW-1:0];
        SelSettle:        settle_q <= pwdata_i[SettleW-1:0];
        SelClkLimit:      clk_limit_q <= pwdata_i[LimitCntW-1:0];
        SelRefLimit:      ref_limit_q <= pwdata_i[LimitCntW-1:0];
        default:          ;
      endcase
    end
  end

  assign trip_count_o     = trip_count_q;
  assign low_count_o      = low_count_q;
  assign sample_timeout_o = sample_timeout_q;
  assign settle_o         = settle_q;
  assign clk_limit_o      = clk_limit_q;
  assign ref_limit_o      = ref_limit_q;

  // ===========================================================================
  // Events, interrupt, counters and record
  // ===========================================================================

  logic     [ NumEvents-1:0] events_clear;
  logic                      clear_high;
  logic     [ NumLasers-1:0] laser_clear;
  logic     [ NumLasers-1:0] fault_events_clear;
  logic     [ NumLasers-1:0] warn_events_clear;
  logic                      irq_enable_write;
  logic     [           3:0] counter_clear;
  logic     [ NumEvents-1:0] events;
  logic     [NumIrqBits-1:0] irq_enable;
  logic     [NumIrqBits-1:0] irq_pending;
  logic     [ NumLasers-1:0] fault_events;
  logic     [ NumLasers-1:0] warn_events;
  word_t                     first_fault;
  word_t                     first_sample;
  word_t                     first_time;
  word_t                     timestamp;
  counter_t                  fault_count;
  counter_t                  warn_count;
  counter_t                  error_count;
  counter_t                  drop_count;

  assign events_clear     = (accept && (sel_q == SelEvents)) ? pwdata_i[NumEvents-1:0] : '0;
  assign clear_high       = word_q[0];
  assign irq_enable_write = accept && (sel_q == SelIrqEnable);

  // LO registers hold lasers 31 to 0, HI registers lasers 63 to 32
  always_comb begin
    for (int n = 0; n < NumLasers; n++) begin
      laser_clear[n] = (clear_high == (n >= HalfLasers)) && pwdata_i[n%HalfLasers];
    end
  end

  assign fault_events_clear = (accept && (sel_q == SelFaultEvents)) ? laser_clear : '0;
  assign warn_events_clear  = (accept && (sel_q == SelWarnEvents)) ? laser_clear : '0;

  always_comb begin
    counter_clear = '0;
    if (accept && (sel_q == SelCounter)) begin
      counter_clear[word_q] = 1'b1;
    end
  end

  mpsn_lsafe_events #(
      .NumLasers(NumLasers),
      .AdcW     (AdcW)
  ) u_events (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .events_clear_i      (events_clear),
      .fault_events_clear_i(fault_events_clear),
      .warn_events_clear_i (warn_events_clear),
      .irq_enable_write_i  (irq_enable_write),
      .irq_enable_i        (pwdata_i[NumIrqBits-1:0]),
      .fault_count_clear_i (counter_clear[CountFault]),
      .warn_count_clear_i  (counter_clear[CountWarn]),
      .error_count_clear_i (counter_clear[CountError]),
      .drop_count_clear_i  (counter_clear[CountDrop]),
      .fault_enter_i       (fault_enter_i),
      .global_rise_i       (global_rise_i),
      .warn_valid_i        (warn_valid_i),
      .warn_laser_i        (warn_laser_i),
      .first_valid_i       (first_valid_i),
      .first_global_i      (first_global_i),
      .first_laser_i       (first_laser_i),
      .first_cause_i       (first_cause_i),
      .first_sample_valid_i(first_sample_valid_i),
      .first_sample_i      (first_sample_i),
      .error_sample_i      (error_sample_i),
      .drop_sample_i       (drop_sample_i),
      .events_o            (events),
      .irq_enable_o        (irq_enable),
      .irq_pending_o       (irq_pending),
      .fault_events_o      (fault_events),
      .warn_events_o       (warn_events),
      .first_fault_o       (first_fault),
      .first_sample_o      (first_sample),
      .first_time_o        (first_time),
      .timestamp_o         (timestamp),
      .fault_count_o       (fault_count),
      .warn_count_o        (warn_count),
      .error_count_o       (error_count),
      .drop_count_o        (drop_count),
      .irq_o               (irq_o)
  );

  // ===========================================================================
  // Read data
  // ===========================================================================

  logic [MaxLasers-1:0] fault_events_wide;
  logic [MaxLasers-1:0] warn_events_wide;

  always_comb begin
    fault_events_wide                = '0;
    warn_events_wide                 = '0;
    fault_events_wide[NumLasers-1:0] = fault_events;
    warn_events_wide[NumLasers-1:0]  = warn_events;
  end

  // Global word
  always_comb begin
    read_word = '0;
    case (word_addr)
      AddrId:            read_word = IdValue;
      AddrParams: begin
        read_word[6:0]  = 7'(NumLasers);
        read_word[12:8] = 5'(AdcW);
      end
      AddrLock:          read_word[0] = lock_q;
      AddrTripCount:     read_word[RunW-1:0] = trip_count_q;
      AddrLowCount:      read_word[RunW-1:0] = low_count_q;
      AddrSampleTimeout: read_word[TimeoutW-1:0] = sample_timeout_q;
      AddrSettle:        read_word[SettleW-1:0] = settle_q;
      AddrClkLimit:      read_word[LimitCntW-1:0] = clk_limit_q;
      AddrRefLimit:      read_word[LimitCntW-1:0] = ref_limit_q;
      AddrGlobalFault: begin
        read_word[2:0]  = global_i;
        read_word[10:8] = global_live_i;
      end
      AddrEvents:        read_word[NumEvents-1:0] = events;
      AddrIrqEnable:     read_word[NumIrqBits-1:0] = irq_enable;
      AddrIrqPending:    read_word[NumIrqBits-1:0] = irq_pending;
      AddrFaultEventsLo, AddrFaultEventsHi: begin
        read_word = paddr_i[2] ? fault_events_wide[MaxLasers-1:HalfLasers] :
            fault_events_wide[HalfLasers-1:0];
      end
      AddrWarnEventsLo, AddrWarnEventsHi: begin
        read_word = paddr_i[2] ? warn_events_wide[MaxLasers-1:HalfLasers] :
            warn_events_wide[HalfLasers-1:0];
      end
      AddrFirstFault:    read_word = first_fault;
      AddrFirstSample:   read_word = first_sample;
      AddrFirstTime:     read_word = first_time;
      AddrTimestamp:     read_word = timestamp;
      AddrFaultCount:    read_word[CounterW-1:0] = fault_count;
      AddrWarnCount:     read_word[CounterW-1:0] = warn_count;
      AddrErrorCount:    read_word[CounterW-1:0] = error_count;
      AddrDropCount:     read_word[CounterW-1:0] = drop_count;
      default:           ;
    endcase
  end

  // Laser row, an AND-OR over the decoded laser number
  always_comb begin
    read_row.limit = host_limits_i[paddr_i[3:2]];
    read_row.view  = '0;
    for (int n = 0; n < NumLasers; n++) begin
      read_row.view |= views[n] & {$bits(view_t){win_laser == laser_t'(n)}};
    end
  end

  // Access-cycle pick from the captured row
  always_comb begin
    row_word = '0;
    case (win_reg_q)
      WinPowerTrip, WinPowerWarn, WinPowerLow, WinCurrentMax: row_word[AdcW-1:0] = row_q.limit;
      WinConfig: begin
        row_word[1:0]        = row_q.view.scope;
        row_word[GroupW+3:4] = row_q.view.group;
      end
      WinStatus: begin
        row_word[1:0]             = row_q.view.state;
        row_word[4]               = row_q.view.held;
        row_word[5]               = row_q.view.limits_ok;
        row_word[6]               = row_q.view.parity_bad;
        row_word[7]               = row_q.view.trip_live;
        row_word[NumCauses+15:16] = row_q.view.causes;
      end
      WinSamples: begin
        row_word[AdcW-1:0]               = row_q.view.last_power;
        row_word[AdcW+SampleW-1:SampleW] = row_q.view.last_current;
      end
      default: ;
    endcase
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MPSN_ASSERT_INIT(c_lasers, NumLasers >= 1 && NumLasers <= MaxLasers)
  `MPSN_ASSERT_INIT(c_adc_width, AdcW >= 10 && AdcW <= SampleW)

  logic [5:0] pulses;
  assign pulses = {
    cmd_valid_o, inject_o, lim_write_o, scope_write_o, clear_global_o, clk_limit_write_o
  };

  // APB master rules
  `MPSN_ASSERT(a_setup_then_access, psel_i && !penable_i |=> psel_i && penable_i, clk_i, rst_ni)
  `MPSN_ASSERT(a_enable_selected, penable_i |-> psel_i, clk_i, rst_ni)
  `MPSN_ASSERT(a_access_held, psel_i && penable_i && !pready_o |=> psel_i && penable_i && $stable
                              ({paddr_i, pwrite_i, pwdata_i, pstrb_i}), clk_i, rst_ni)
  `MPSN_ASSERT(a_setup_stable, psel_i && !penable_i |=> $stable({paddr_i, pwrite_i, pwdata_i,
                                                                 pstrb_i}), clk_i, rst_ni)

  // Slave rules
  `MPSN_ASSERT_KNOWN(a_apb_out_known, {pready_o, pslverr_o}, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_rdata_known, prdata_o, clk_i, rst_ni)
  `MPSN_ASSERT(a_error_in_access, pslverr_o |-> psel_i && penable_i && pready_o, clk_i, rst_ni)
  `MPSN_ASSERT(a_error_read_zero, pslverr_o && !pwrite_i |-> prdata_o == '0, clk_i, rst_ni)
  `MPSN_ASSERT(a_no_wait, psel_i && penable_i && $past(psel_i && !penable_i && rst_ni) |-> pready_o,
               clk_i, rst_ni)

  // Requests
  `MPSN_ASSERT(a_one_pulse, $onehot0(pulses), clk_i, rst_ni)
  `MPSN_ASSERT(a_pulse_in_write,
               pulses != '0 |-> psel_i && penable_i && pready_o && pwrite_i && !pslverr_o, clk_i,
               rst_ni)
  `MPSN_ASSERT(a_pulse_laser, pulses != '0 |-> 32'(laser_q) < NumLasers, clk_i, rst_ni)
  `MPSN_ASSERT(a_command_code,
               cmd_valid_o |-> cmd_code_o inside {CmdEnable, CmdDisable, CmdClear, CmdTest}, clk_i,
               rst_ni)
  `MPSN_ASSERT(a_host_laser, 32'(host_laser_o) < NumLasers, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_pulses_known, pulses, clk_i, rst_ni)

endmodule
