// =============================================================================
// mpsn_wlock_model_pkg.sv : Wavelength-lock controller reference model
// =============================================================================

package mpsn_wlock_model_pkg;

  import mpsn_wlock_pkg::*;

  // ===========================================================================
  // Operations and write-back results
  // ===========================================================================

  typedef struct {
    op_kind_e    kind;
    int unsigned chan;
    bit          hold;
    bit          grant;
    sample_t     sample;
    win_reg_e    reg_index;
    word_t       wdata;
  } model_op_t;

  typedef struct {
    int unsigned chan;
    op_kind_e    kind;
    win_reg_e    reg_index;
    bit          host;
    class_e      cls;
    bit          token_release;
    bit          code_valid;
    code_t       code;
    events_t     events;
    bit          locked;
    word_t       rdata;
    word_t       rmask;
  } model_wb_t;

  // ===========================================================================
  // Arithmetic helpers
  // ===========================================================================

  function automatic longint sext(longint value, int unsigned bits);
    longint span;
    span  = longint'(1) <<< bits;
    value = value & (span - 1);
    if (value >= (span >>> 1)) value -= span;
    return value;
  endfunction

  function automatic longint sat(longint value, int unsigned bits);
    longint top;
    longint bottom;
    top    = (longint'(1) <<< (bits - 1)) - 1;
    bottom = -(longint'(1) <<< (bits - 1));
    if (value > top) return top;
    if (value < bottom) return bottom;
    return value;
  endfunction

  function automatic longint clamp(longint value, longint lo, longint hi);
    if (value < lo) return lo;
    if (value > hi) return hi;
    return value;
  endfunction

  function automatic run_t run_inc(run_t run);
    return (run == 8'hFF) ? run : run + 8'd1;
  endfunction

  function automatic total_t total_inc(total_t total);
    return (total == 16'hFFFF) ? total : total + 16'd1;
  endfunction

  // A count field of zero acts as one
  function automatic int unsigned count_of(run_t field);
    return (field == 0) ? 1 : int'(field);
  endfunction

  function automatic class_e class_of(mode_e mode);
    case (mode)
      ModeSweep, ModeLocking, ModeLocked: return ClassSample;
      ModeMove:                           return ClassTick;
      ModeQueued:                         return ClassQueue;
      default:                            return ClassNone;
    endcase
  endfunction

  function automatic string mode_name(mode_e mode);
    case (mode)
      ModeOff:     return "OFF";
      ModeQueued:  return "QUEUED";
      ModeMove:    return "MOVE";
      ModeSweep:   return "SWEEP";
      ModeLocking: return "LOCKING";
      ModeLocked:  return "LOCKED";
      ModeHold:    return "HOLD";
      ModeManual:  return "MANUAL";
      ModeFault:   return "FAULT";
      default:     return $sformatf("mode%0d", mode);
    endcase
  endfunction

  function automatic string op_name(op_kind_e kind);
    case (kind)
      OpSample:  return "sample";
      OpMissing: return "missing";
      OpTick:    return "tick";
      OpRead:    return "read";
      OpWrite:   return "write";
      OpCommand: return "command";
      default:   return "op?";
    endcase
  endfunction

  // ===========================================================================
  // Channel context model
  // ===========================================================================

  class wlock_chan_model;

    chan_cfg_t   cfg;
    chan_state_t st;

    // Fields whose value the specification leaves open at times. A window
    // read masks them until an operation sets them to a defined value.
    bit          samples_known;
    bit          phase_known;
    bit          integ_known;
    bit          runs_known;

    // Update and sweep ends, for the coverage of a test
    int unsigned update_ends;
    int unsigned sweep_ends;

    protected profile_t prof;
    protected events_t  op_events;
    protected bit       op_release;
    protected bit       op_parked;

    function new();
      reset();
    endfunction

    function void reset();
      cfg           = CfgDefault;
      st            = '0;
      samples_known = 1'b1;
      phase_known   = 1'b1;
      integ_known   = 1'b1;
      runs_known    = 1'b1;
    endfunction

    // -------------------------------------------------------------------------
    // One engine operation
    // -------------------------------------------------------------------------

    function model_wb_t apply(model_op_t op, profile_t profiles[NumProfiles]);
      model_wb_t result;
      code_t     out;

      prof       = profiles[cfg.profile];
      op_events  = '0;
      op_release = 1'b0;
      op_parked  = 1'b0;

      result.chan          = op.chan;
      result.kind          = op.kind;
      result.reg_index     = op.reg_index;
      result.host          = op.kind inside {OpRead, OpWrite, OpCommand};
      result.rdata         = '0;
      result.rmask         = '0;
      result.code_valid    = 1'b0;
      result.code          = '0;

      case (op.kind)
        OpSample:  take_sample(op.sample);
        OpMissing: take_missing();
        OpTick:    take_tick(op.hold, op.grant);
        OpRead:    result.rdata = read_reg(op.reg_index, result.rmask);
        OpWrite:   write_reg(op.reg_index, op.wdata);
        OpCommand: take_command(cmd_e'(op.wdata[2:0]));
        default:   ;
      endcase

      // Hold rule at the end of every operation but a tick, which applies it
      // itself
      if (op.kind != OpTick) void'(hold_rule());

      // Output code, which OFF has only in the operation that parks the
      // channel
      if (st.mode != ModeOff || op_parked) begin
        out = output_code();
        if (out != st.code || !st.code_valid) begin
          result.code_valid = 1'b1;
          result.code       = out;
          st.code           = out;
          st.code_valid     = 1'b1;
        end
      end

      result.cls           = class_of(st.mode);
      result.events        = op_events;
      result.token_release = op_release;
      result.locked        = (st.mode == ModeLocked);
      return result;
    endfunction

    function code_t output_code();
      if (st.mode inside {ModeLocking, ModeLocked}) begin
        return st.minus ? code_t'(st.bias - st.amp) : code_t'(st.bias + st.amp);
      end
      return st.bias;
    endfunction

    // -------------------------------------------------------------------------
    // Samples
    // -------------------------------------------------------------------------

    protected function void take_sample(sample_t sample);
      if (!is_sampling(st.mode)) return;
      st.miss_run = '0;
      if (st.mode == ModeSweep) sweep_sample(sample);
      else lock_sample(sample);
    endfunction

    protected function void take_missing();
      if (!is_sampling(st.mode)) return;
      st.misses   = total_inc(st.misses);
      st.miss_run = run_inc(st.miss_run);
      if (st.miss_run > prof.miss_limit) enter_fault(FaultAdc);
    endfunction

    protected function void lock_sample(sample_t sample);
      int unsigned index;
      int unsigned last;
      longint      acc_err;
      bit          update_end;

      index      = st.phase_samples;
      last       = int'(st.blank) + (1 << st.k_log2) - 1;
      update_end = 1'b0;

      if (index >= st.blank) begin
        acc_err    = sext(st.acc_err, AccW);
        acc_err    = st.minus ? acc_err - longint'(sample) : acc_err + longint'(sample);
        st.acc_err = AccW'(acc_err);
        st.acc_pwr = AccW'(longint'(st.acc_pwr) + longint'(sample));
      end

      if (index == last) begin
        st.phase_samples = '0;
        if (!st.minus) begin
          st.minus = 1'b1;
        end else begin
          st.minus = 1'b0;
          if (int'(st.period) == (1 << st.n_log2) - 1) update_end = 1'b1;
          else st.period = st.period + 1'b1;
        end
      end else begin
        st.phase_samples = st.phase_samples + 1'b1;
      end

      if (update_end) end_update();
    endfunction

    // -------------------------------------------------------------------------
    // Update start and end
    // -------------------------------------------------------------------------

    protected function void latch_dither();
      st.amp    = prof.amp;
      st.blank  = prof.blank;
      st.k_log2 = prof.k_log2;
      st.n_log2 = prof.n_log2;
    endfunction

    protected function void start_update();
      longint lo;
      longint hi;

      latch_dither();
      st.err_shift     = prof.err_shift;
      st.phase_samples = '0;
      st.period        = '0;
      st.minus         = 1'b0;
      st.acc_err       = '0;
      st.acc_pwr       = '0;
      samples_known    = 1'b1;
      phase_known      = 1'b1;

      lo = longint'(cfg.win_min) + longint'(st.amp);
      hi = longint'(cfg.win_max) - longint'(st.amp);
      if (lo > hi) enter_fault(FaultRail);
      else st.bias = code_t'(clamp(longint'(st.bias), lo, hi));
    endfunction

    protected function void end_update();
      longint lo;
      longint hi;
      longint d;
      longint e;
      longint e_abs;
      longint power;
      longint pi;
      longint integ;
      longint pp;
      longint total;
      longint unclamped;
      longint target;
      longint step;
      longint slew;
      bit     rail;
      mode_e  mode_at_end;

      update_ends++;

      // The phase counts after the last phase are not fixed, and an update
      // start below sets them again
      samples_known = 1'b0;
      phase_known   = 1'b0;

      lo = longint'(cfg.win_min) + longint'(st.amp);
      hi = longint'(cfg.win_max) - longint'(st.amp);
      if (lo > hi) begin
        enter_fault(FaultRail);
        return;
      end

      // Servo
      d = sext(st.acc_err, AccW) >>> st.err_shift;
      if (cfg.polarity) d = -d;
      e      = sat(d - sext(cfg.setpoint, 16), ErrorW);
      e_abs  = (e < 0) ? -e : e;
      power  = (longint'(st.acc_pwr) >> (int'(st.k_log2) + int'(st.n_log2) + 1)) & 'hFFFF;
      pi     = sext(sext(prof.ki, 16) * e, 32) >>> prof.ki_shift;
      integ     = sat(sext(st.integ, IntegW) + pi, IntegW);
      pp        = sext(sext(prof.kp, 16) * e, 32) >>> prof.kp_shift;
      unclamped = sat(integ + pp, IntegW);
      rail      = (unclamped >>> IntegFracW) < lo || (unclamped >>> IntegFracW) > hi;
      integ     = clamp(integ, lo <<< IntegFracW, hi <<< IntegFracW);
      total     = sat(integ + pp, IntegW);
      target    = clamp(total >>> IntegFracW, lo, hi);
      slew   = longint'(prof.slew);
      step   = clamp(target - longint'(st.bias), -slew, slew);

      st.error    = ErrorW'(e);
      st.power    = sample_t'(power);
      st.integ    = IntegW'(integ);
      st.target   = code_t'(target);
      st.bias     = code_t'(longint'(st.bias) + step);
      integ_known = 1'b1;

      // Mode checks
      mode_at_end = st.mode;
      if (power < longint'(st.peak_power >> prof.loss_shift)) st.loss_run = run_inc(st.loss_run);
      else st.loss_run = '0;
      if (rail) st.rail_run = run_inc(st.rail_run);
      else st.rail_run = '0;

      if (st.loss_run >= count_of(prof.loss_count)) begin
        reacquire(CauseLoss);
      end else if (st.rail_run >= count_of(prof.rail_count)) begin
        reacquire(CauseRail);
      end else if (mode_at_end == ModeLocking) begin
        if (e_abs <= longint'(prof.lock_thresh)) st.lock_run = run_inc(st.lock_run);
        else st.lock_run = '0;
        if (st.lock_run >= count_of(prof.lock_count)) begin
          st.mode              = ModeLocked;
          op_events[EvLocked]  = 1'b1;
          st.reacq             = '0;
          st.cause             = CauseNone;
          st.lock_run          = '0;
          st.unlock_run        = '0;
          runs_known           = 1'b1;
        end
      end else begin
        if (e_abs > longint'(prof.unlock_thresh)) st.unlock_run = run_inc(st.unlock_run);
        else st.unlock_run = '0;
        if (st.unlock_run >= count_of(prof.unlock_count)) begin
          lose_lock();
          st.mode       = ModeLocking;
          st.lock_run   = '0;
          st.unlock_run = '0;
          runs_known    = 1'b1;
        end
      end

      if (st.mode inside {ModeLocking, ModeLocked}) start_update();
    endfunction

    protected function void reacquire(cause_e cause);
      op_events[EvReacquire] = 1'b1;
      if (st.mode == ModeLocked) lose_lock();
      st.mode        = ModeQueued;
      st.reacq_total = total_inc(st.reacq_total);
      st.reacq       = run_inc(st.reacq);
      st.cause       = cause;
      st.loss_run    = '0;
      st.rail_run    = '0;
      st.lock_run    = '0;
      st.unlock_run  = '0;
      runs_known     = 1'b1;
      if (st.reacq > prof.reacq_limit) enter_fault((cause == CauseLoss) ? FaultSignal : FaultRail);
    endfunction

    // Every exit from LOCKED in a sample or missing-sample operation, where
    // the mode is still LOCKED when the exit is taken
    protected function void lose_lock();
      op_events[EvUnlocked] = 1'b1;
      st.lock_losses        = total_inc(st.lock_losses);
    endfunction

    // -------------------------------------------------------------------------
    // Sweep
    // -------------------------------------------------------------------------

    protected function void start_sweep();
      st.mode          = ModeSweep;
      st.peak_power    = '0;
      st.peak_code     = st.bias;
      latch_dither();
      st.phase_samples = '0;
      st.acc_pwr       = '0;
      samples_known    = 1'b1;
      phase_known      = 1'b0;
    endfunction

    protected function void sweep_sample(sample_t sample);
      int unsigned last;
      longint      step_power;
      longint      held;
      longint      next;

      last = int'(st.blank) + (1 << st.k_log2) - 1;
      if (st.phase_samples >= st.blank) begin
        st.acc_pwr = AccW'(longint'(st.acc_pwr) + longint'(sample));
      end

      if (st.phase_samples == last) begin
        step_power = (longint'(st.acc_pwr) >> st.k_log2) & 'hFFFF;
        held       = longint'(st.peak_power);
        if (step_power > held) begin
          st.peak_power = sample_t'(step_power);
          st.peak_code  = st.bias;
        end
        st.acc_pwr       = '0;
        st.phase_samples = '0;
        next             = longint'(st.bias) + longint'(prof.sweep_step);

        // A step below half the peak held ends the sweep at the first
        // resonance, otherwise the range end does
        if (held >= longint'(prof.min_peak) && step_power < (held >> 1)) end_sweep();
        else if (next > longint'(cfg.sweep_stop) || next > 'hFFFF) end_sweep();
        else st.bias = code_t'(next);
      end else begin
        st.phase_samples = st.phase_samples + 1'b1;
      end
    endfunction

    protected function void end_sweep();
      sweep_ends++;
      if (st.peak_power >= prof.min_peak) begin
        start_move(st.peak_code, ModeLocking);
        return;
      end
      op_events[EvReacquire] = 1'b1;
      st.reacq_total         = total_inc(st.reacq_total);
      st.reacq               = run_inc(st.reacq);
      release_token();
      if (st.reacq > prof.reacq_limit) begin
        case (st.cause)
          CauseLoss: enter_fault(FaultSignal);
          CauseRail: enter_fault(FaultRail);
          default:   enter_fault(FaultNoPeak);
        endcase
      end else begin
        st.mode = ModeQueued;
      end
    endfunction

    // -------------------------------------------------------------------------
    // Moves
    // -------------------------------------------------------------------------

    protected function void start_move(code_t dest, mode_e asker);
      st.dest  = dest;
      st.asker = asker;
      if (dest == st.bias) arrive();
      else st.mode = ModeMove;
    endfunction

    protected function void step_move();
      longint bias;
      longint dest;
      longint step;

      bias = longint'(st.bias);
      dest = longint'(st.dest);
      step = longint'(prof.move_step);
      if (bias < dest) bias = (bias + step > dest) ? dest : bias + step;
      else if (bias > dest) bias = (bias - step < dest) ? dest : bias - step;
      st.bias = code_t'(bias);
      if (bias == dest) arrive();
    endfunction

    protected function void arrive();
      case (st.asker)
        ModeSweep: start_sweep();
        ModeLocking: begin
          st.mode = ModeLocking;
          start_update();
          st.lock_run   = '0;
          st.unlock_run = '0;
          if (st.mode == ModeLocking) begin
            st.integ    = IntegW'(longint'(st.bias) <<< IntegFracW);
            integ_known = 1'b1;
            runs_known  = 1'b1;
          end else begin
            // The preset and the run clearing are not fixed when the update
            // start faults
            integ_known = 1'b0;
            runs_known  = 1'b0;
          end
          release_token();
        end
        ModeManual: st.mode = ModeManual;
        default: begin
          st.mode   = ModeOff;
          op_parked = 1'b1;
        end
      endcase
    endfunction

    // -------------------------------------------------------------------------
    // Faults, token and hold
    // -------------------------------------------------------------------------

    protected function void enter_fault(fault_e reason);
      if (st.mode == ModeLocked) lose_lock();
      st.mode            = ModeFault;
      st.fault           = reason;
      op_events[EvFault] = 1'b1;
      release_token();
    endfunction

    protected function void release_token();
      if (st.token) begin
        st.token   = 1'b0;
        op_release = 1'b1;
      end
    endfunction

    function bit holdable();
      case (st.mode)
        ModeQueued, ModeSweep, ModeLocking, ModeLocked: return 1'b1;
        ModeMove:                                       return st.asker != ModeOff;
        default:                                        return 1'b0;
      endcase
    endfunction

    protected function void enter_hold();
      case (st.mode)
        ModeLocking, ModeLocked: st.resume = ModeLocking;
        ModeMove:                st.resume = (st.asker == ModeManual) ? ModeMove : ModeQueued;
        default:                 st.resume = ModeQueued;
      endcase
      st.mode = ModeHold;
      release_token();
    endfunction

    protected function void leave_hold();
      case (st.resume)
        ModeMove: st.mode = ModeMove;
        ModeLocking: begin
          st.mode = ModeLocking;
          start_update();
        end
        default: st.mode = ModeQueued;
      endcase
    endfunction

    // Returns whether the mode changed
    protected function bit hold_rule();
      bit held;
      held = st.hold_cmd || st.hold_seen;
      if (st.mode != ModeHold && holdable() && held) begin
        enter_hold();
        return 1'b1;
      end
      if (st.mode == ModeHold && !held) begin
        leave_hold();
        return 1'b1;
      end
      return 1'b0;
    endfunction

    // -------------------------------------------------------------------------
    // Ticks and commands
    // -------------------------------------------------------------------------

    protected function void take_tick(bit hold, bit grant);
      bit used;
      used = 1'b0;
      if (hold != st.hold_seen) begin
        st.hold_seen = hold;
        void'(hold_rule());
      end else if (!hold_rule()) begin
        if (st.mode == ModeQueued && grant) begin
          used     = 1'b1;
          st.token = 1'b1;
          start_move(cfg.sweep_start, ModeSweep);
        end else if (st.mode == ModeMove) begin
          step_move();
        end
      end
      if (grant && !used) op_release = 1'b1;
    endfunction

    protected function void take_command(cmd_e cmd);
      case (cmd)
        CmdEnable: begin
          if (st.mode inside {ModeOff, ModeManual} ||
              (st.mode == ModeMove && st.asker inside {ModeOff, ModeManual})) begin
            st.mode  = ModeQueued;
            st.reacq = '0;
            st.cause = CauseNone;
            st.fault = FaultNone;
          end
        end
        CmdDisable: begin
          if (st.mode != ModeOff) begin
            st.hold_cmd = 1'b0;
            release_token();
            start_move(cfg.park, ModeOff);
          end
        end
        CmdHold: begin
          st.hold_cmd = 1'b1;
          if (st.mode != ModeHold && holdable()) enter_hold();
        end
        CmdRelease: begin
          st.hold_cmd = 1'b0;
          if (st.mode == ModeHold && !st.hold_seen) leave_hold();
        end
        CmdManual: begin
          if (st.mode != ModeHold) begin
            release_token();
            start_move(cfg.manual, ModeManual);
          end
        end
        CmdRestart: begin
          if (st.mode == ModeFault) begin
            st.mode  = ModeQueued;
            st.reacq = '0;
            st.cause = CauseNone;
            st.fault = FaultNone;
          end
        end
        default: ;
      endcase
    endfunction

    // -------------------------------------------------------------------------
    // Window registers
    // -------------------------------------------------------------------------

    protected function void write_reg(win_reg_e index, word_t data);
      case (index)
        WinCfg: begin
          cfg.polarity = data[0];
          cfg.profile  = data[5:4];
        end
        WinSetpoint: cfg.setpoint = data[15:0];
        WinWindow: begin
          cfg.win_min = data[15:0];
          cfg.win_max = data[31:16];
        end
        WinSweep: begin
          cfg.sweep_start = data[15:0];
          cfg.sweep_stop  = data[31:16];
        end
        WinPark: begin
          cfg.park   = data[15:0];
          cfg.manual = data[31:16];
        end
        default: ;
      endcase
    endfunction

    // The mask holds the bits that the specification fixes
    function word_t read_reg(win_reg_e index, output word_t mask);
      word_t value;
      mask  = '1;
      value = '0;
      case (index)
        WinCfg:      value = {26'd0, cfg.profile, 3'd0, cfg.polarity};
        WinSetpoint: value = {16'd0, cfg.setpoint};
        WinWindow:   value = {cfg.win_max, cfg.win_min};
        WinSweep:    value = {cfg.sweep_stop, cfg.sweep_start};
        WinPark:     value = {cfg.manual, cfg.park};
        WinCommand:  value = '0;
        WinStatus: begin
          value = {st.reacq, 3'd0, st.minus, st.cause, st.hold_seen, st.hold_cmd, st.token,
                   st.fault, st.asker, st.resume, st.mode};
          if (!phase_known) mask[20] = 1'b0;
        end
        WinBias: value = {st.target, st.bias};
        WinIntegHi: begin
          value = word_t'(sext(st.integ >>> IntegFracW, IntegW - IntegFracW));
          if (!integ_known) mask = '0;
        end
        WinIntegLo: begin
          value = {st.code, st.integ[15:0]};
          if (!integ_known) mask[15:0] = '0;
        end
        WinErrPower: value = {st.power, st.error};
        WinPeak:     value = {st.peak_code, st.peak_power};
        WinCounts:   value = {st.reacq_total, st.lock_losses};
        WinMisses:   value = {8'd0, st.miss_run, st.misses};
        WinPhase: begin
          value = {st.unlock_run, st.lock_run, 2'd0, st.period, 2'd0, st.phase_samples};
          if (!samples_known) mask[5:0] = '0;
          if (!phase_known) mask[13:8] = '0;
          if (!runs_known) mask[31:16] = '0;
        end
        WinRuns: value = {st.dest, st.rail_run, st.loss_run};
        default: ;
      endcase
      return value;
    endfunction

  endclass

  // ===========================================================================
  // Counter and skip-bit timing
  // ===========================================================================

  // An event noted at cycle x is taken by its register in cycle x+1, and a
  // read returns it from cycle x+2 on. A clearing write in cycle p loses a
  // count taken in cycle p, while a STATUS skip bit taken then stays set.
  class count_track;

    localparam int SettleCycles = 16;

    bit     flag;
    longint settled;
    longint recent[$];

    function new(bit is_flag = 1'b0);
      flag = is_flag;
      reset();
    endfunction

    function void reset();
      settled = 0;
      recent.delete();
    endfunction

    function void add(longint x);
      recent.push_back(x);
      while (recent.size() > 0 && recent[0] < x - SettleCycles) begin
        settled++;
        void'(recent.pop_front());
      end
    endfunction

    function void clear(longint p);
      longint keep[$];
      foreach (recent[i]) if (recent[i] >= (flag ? p - 1 : p)) keep.push_back(recent[i]);
      settled = 0;
      recent  = keep;
    endfunction

    // Count returned by a read with its access phase in cycle p
    function longint value(longint p);
      longint total;
      total = settled;
      foreach (recent[i]) if (recent[i] + 2 <= p) total++;
      return (total > 64'hFFFF_FFFF) ? 64'hFFFF_FFFF : total;
    endfunction

    // A count noted in cycles p+first to p+last
    function bit near(longint p, int first, int last);
      foreach (recent[i]) if (recent[i] >= p + first && recent[i] <= p + last) return 1'b1;
      return 1'b0;
    endfunction

  endclass

  // ===========================================================================
  // Cycle model of the block
  // ===========================================================================

  typedef struct {
    bit          psel;
    bit          penable;
    bit          pwrite;
    logic [12:0] paddr;
    word_t       pwdata;
    logic [3:0]  pstrb;
    bit          pready;
    bit          adc_req_ready;
    bit          adc_rsp_valid;
    adc_tag_t    adc_rsp_tag;
    sample_t     adc_rsp_data;
    bit          adc_rsp_error;
    bit          dac_ready;
    bit          hold;
  } model_in_t;

  typedef struct {
    bit          adc_req_valid;
    chan_t       adc_req_chan;
    adc_tag_t    adc_req_tag;
    bit          dac_valid;
    chan_t       dac_chan;
    code_t       dac_code;
    logic [63:0] locked;
    bit          irq;
    bit          access;
    bit          access_start;
    bit          pready;
    bit          pslverr;
    bit          read;
    word_t       prdata;
    word_t       prdata_mask;
    string       what;
  } model_out_t;

  // Counters of the register map, in address order from RSP_DROPPED
  typedef enum int {
    CntDropped   = 0,
    CntFlagged   = 1,
    CntTimeouts  = 2,
    CntSkipDac   = 3,
    CntSkipBusy  = 4,
    CntSkipPort  = 5,
    CntDiscarded = 6
  } counter_e;

  localparam int NumCounters = 7;

  typedef struct {
    bit     valid;
    int     count;
    bit     transferred;
    longint transfer_cycle;
    longint deadline;
    bit     answered;
    bit     discarded;
    bit     flagged;
    sample_t data;
  } request_t;

  typedef struct {
    bit     active;
    longint start;
    bit     window;
    bit     done;
    longint due;
    bit     pslverr;
    bit     read;
    word_t  prdata;
    word_t  mask;
    string  what;
  } access_t;

  typedef struct {
    longint    cycle;
    model_wb_t result;
  } wb_slot_t;

  typedef struct {
    longint      cycle;
    int unsigned chan;
    code_t       code;
    longint      serial;
  } dac_transfer_t;

  typedef struct {
    longint    admit;
    model_op_t op;
  } admitted_t;

  // Reset value of every profile register, in offset order
  localparam word_t ResetProfile [9] = '{
      32'h0000_0000, 32'h0000_3200, 32'h4221_0020, 32'h0004_0058, 32'h0003_012C,
      32'h0008_0401, 32'h0008_0040, 32'h01F4_0020, 32'h0000_0803
  };
  localparam logic [5:0] ProfileOffsets [9] = '{
      ProfGainP, ProfGainI, ProfDither, ProfLock, ProfUnlock, ProfLoss, ProfMotion, ProfSweep,
      ProfLimits
  };

  class wlock_model;

    int unsigned     num_channels;
    int unsigned     adc_width;
    bit              trace;
    longint          cycle;
    longint          release_cycle;

    // Registers
    bit              run;
    int unsigned     slot_cycles;
    int unsigned     timeout_raw;
    logic [3:0]      event_mask;
    logic [63:0]     irq_enable;
    profile_t        profiles     [NumProfiles];
    events_t         events       [MaxChannels];
    logic [63:0]     locked;
    bit              irq_q;
    count_track      counters     [NumCounters];
    count_track      skip_flags   [3];
    int unsigned     discards_owed;

    // Engine
    wlock_chan_model ctx          [MaxChannels];
    class_e          classes      [MaxChannels];
    longint          last_admit   [MaxChannels];
    model_op_t       fifo         [$];
    model_op_t       host_ops     [$];
    longint          host_earliest[$];
    admitted_t       stage1       [$];
    wb_slot_t        writebacks   [$];

    // Scheduler
    longint          next_slot;
    int unsigned     slot_index;
    bit              slot_open;
    int unsigned     slot_chan;
    longint          slot_last;
    bit              token_held;
    int              token_holder;
    bit              carried_hold [MaxChannels];
    int unsigned     req_count    [MaxChannels];
    request_t        requests     [MaxChannels];
    bit              port_valid;
    int unsigned     port_chan;
    adc_tag_t        port_tag;
    bit              rsp_due;
    int unsigned     rsp_chan;
    bit              hold_d1;
    bit              hold_d2;

    // Code table, port register and second register
    bit              pending      [MaxChannels];
    code_t           table_code   [MaxChannels];
    longint          table_serial [MaxChannels];
    bit              dac_valid;
    int unsigned     dac_chan;
    code_t           dac_code;
    longint          dac_serial;
    bit              second_valid;
    int unsigned     second_chan;
    code_t           second_code;
    longint          second_serial;
    int unsigned     last_taken;
    longint          next_serial;

    // Codes written to the table and transferred, for tests that follow them
    // to the port. Every written code gets a serial number.
    bit              history_on;
    longint          history_serial [MaxChannels][$];
    dac_transfer_t   transfers    [$];
    longint          n_replaced;
    longint          n_behind;
    longint          n_second_moves;
    longint          n_back_to_back;
    longint          last_transfer;

    // APB
    access_t         acc;
    bit              dac_ready_now;

    // Statistics
    longint          n_cycles;
    longint          n_dac;
    longint          n_requests;
    longint          n_responses;
    longint          n_ticks;
    longint          n_ops;
    longint          n_window_reads;
    longint          n_window_writes;
    longint          n_commands;
    longint          n_global_reads;
    longint          n_global_writes;
    longint          n_errors_answered;
    longint          n_skips;
    longint          n_discarded;
    longint          n_discards_behind;

    // Reads of each counter, then of the STATUS skip bits, in the first
    // cycle that shows a count or the cycle before, and clearing writes
    // within a cycle of the one that takes a count
    longint          n_edge_reads  [NumCounters + 1];
    longint          n_edge_clears [NumCounters + 1];

    function new(int unsigned num_channels, int unsigned adc_width);
      this.num_channels = num_channels;
      this.adc_width    = adc_width;
      foreach (ctx[c]) ctx[c] = new();
      foreach (counters[i]) counters[i] = new();
      foreach (skip_flags[i]) skip_flags[i] = new(1'b1);
      cycle   = 0;
      hold_d1 = 1'b0;
      hold_d2 = 1'b0;
      reset();
    endfunction

    // -------------------------------------------------------------------------
    // Reset
    // -------------------------------------------------------------------------

    // Called in every cycle in which the block is held in reset
    function void reset();
      run         = 1'b0;
      slot_cycles = MinSlotCycles;
      timeout_raw = 'hFFFF;
      event_mask  = 4'hF;
      irq_enable  = '0;
      locked      = '0;
      irq_q       = 1'b0;
      foreach (profiles[p]) begin
        foreach (ResetProfile[i]) profile_write(p, ProfileOffsets[i], ResetProfile[i]);
      end
      foreach (counters[i]) counters[i].reset();
      foreach (skip_flags[i]) skip_flags[i].reset();
      discards_owed = 0;
      for (int c = 0; c < MaxChannels; c++) begin
        ctx[c].reset();
        events[c]       = '0;
        classes[c]      = ClassNone;
        last_admit[c]   = -1000;
        carried_hold[c] = 1'b0;
        req_count[c]    = 0;
        requests[c]     = '{default: 0};
        pending[c]      = 1'b0;
        table_code[c]   = '0;
        table_serial[c] = 0;
      end
      fifo.delete();
      host_ops.delete();
      host_earliest.delete();
      stage1.delete();
      writebacks.delete();
      next_slot     = 0;
      slot_index    = 0;
      slot_open     = 1'b0;
      slot_chan     = 0;
      slot_last     = 0;
      token_held    = 1'b0;
      token_holder  = -1;
      port_valid    = 1'b0;
      port_chan     = 0;
      port_tag      = '0;
      rsp_due       = 1'b0;
      dac_valid     = 1'b0;
      dac_chan      = 0;
      dac_code      = '0;
      dac_serial    = 0;
      second_valid  = 1'b0;
      second_chan   = 0;
      second_code   = '0;
      second_serial = 0;
      last_taken    = num_channels - 1;
      last_transfer = -10;
      clear_access();
      release_cycle = cycle + 1;
    endfunction

    function void clear_access();
      acc.active   = 1'b0;
      acc.start    = 0;
      acc.window   = 1'b0;
      acc.done     = 1'b0;
      acc.due      = 0;
      acc.pslverr  = 1'b0;
      acc.read     = 1'b0;
      acc.prdata   = '0;
      acc.mask     = '0;
      acc.what     = "";
    endfunction

    function void reset_cycle(bit hold);
      reset();
      advance_hold(hold);
      cycle++;
    endfunction

    // -------------------------------------------------------------------------
    // Derived values
    // -------------------------------------------------------------------------

    function bit init_done();
      return cycle >= release_cycle + longint'(num_channels);
    endfunction

    function bit in_flight(int unsigned chan);
      return cycle - last_admit[chan] <= 8;
    endfunction

    function int unsigned timeout_in_use();
      longint frame;
      longint value;
      frame = longint'(num_channels) * longint'(slot_cycles);
      value = clamp(longint'(timeout_raw), 1, frame - 1);
      return 32'(value);
    endfunction

    function logic [63:0] pending_vector();
      logic [63:0] vector;
      vector = '0;
      for (int c = 0; c < num_channels; c++) vector[c] = |(events[c] & event_mask);
      return vector;
    endfunction

    // RO bits of STATUS: INIT_DONE, DAC_WAITING and HOLD
    function logic [2:0] status_state();
      return {init_done(), dac_valid && !dac_ready_now, hold_d2};
    endfunction

    function logic [63:0] channel_mask();
      return (num_channels >= 64) ? '1 : ((64'd1 << num_channels) - 1);
    endfunction

    // -------------------------------------------------------------------------
    // Register decoding
    // -------------------------------------------------------------------------

    // Returns 1 for an access that ends with an error
    function bit access_error(logic [12:0] addr, bit write, word_t data, logic [3:0] strobe);
      int unsigned chan;
      int unsigned offset;
      if (addr[1:0] != 2'b00) return 1'b1;
      if (write && strobe != 4'hF) return 1'b1;
      if (addr < ProfileBase) begin
        case (addr)
          AddrId, AddrParams, AddrIrqPendingLo, AddrIrqPendingHi, AddrLockedLo, AddrLockedHi:
            return write;
          AddrSlotCycles, AddrAdcTimeout:
            return write && run;
          AddrCtrl, AddrStatus, AddrIrqEventMask, AddrIrqEnableLo, AddrIrqEnableHi,
          AddrRspDropped, AddrRspFlagged, AddrAdcTimeouts, AddrSkipDac, AddrSkipBusy,
          AddrSkipPort, AddrDiscarded:
            return 1'b0;
          default:
            return 1'b1;
        endcase
      end
      if (addr < EventBase) begin
        offset = addr & 13'h3F;
        if (offset > ProfLimits) return 1'b1;
        if (!write) return 1'b0;
        if (offset == ProfDither) return data[22:20] > MaxKLog2 || data[26:24] > MaxNLog2;
        if (offset == ProfMotion) return data[31:16] == 0;
        if (offset == ProfSweep) return data[15:0] == 0;
        return 1'b0;
      end
      if (addr < EventBase + 13'h100) begin
        chan = (addr - EventBase) >> 2;
        return chan >= num_channels;
      end
      if (addr < WindowBase) return 1'b1;
      chan = (addr - WindowBase) / WindowStride;
      if (chan >= num_channels) return 1'b1;
      if (!write) return 1'b0;
      case (win_reg_e'(addr[5:2]))
        WinCfg, WinSetpoint, WinWindow, WinSweep, WinPark: return 1'b0;
        WinCommand: return data[2:0] == CmdNone || data[2:0] == 3'd7;
        default: return 1'b1;
      endcase
    endfunction

    function bit is_window(logic [12:0] addr);
      return addr >= WindowBase;
    endfunction

    function string reg_name(logic [12:0] addr);
      if (addr >= WindowBase)
        return $sformatf("window %0d reg %0d", (addr - WindowBase) / WindowStride, addr[5:2]);
      if (addr >= EventBase) return $sformatf("EVENT[%0d]", (addr - EventBase) >> 2);
      if (addr >= ProfileBase)
        return $sformatf("profile %0d offset 0x%02h", (addr - ProfileBase) >> 6, addr & 13'h3F);
      return $sformatf("global 0x%03h", addr);
    endfunction

    function word_t profile_read(int unsigned index, int unsigned offset);
      profile_t p;
      p = profiles[index];
      case (offset)
        ProfGainP:  return {11'd0, p.kp_shift, p.kp};
        ProfGainI:  return {11'd0, p.ki_shift, p.ki};
        ProfDither: return {p.err_shift, 1'b0, p.n_log2, 1'b0, p.k_log2, p.blank, p.amp};
        ProfLock:   return {8'd0, p.lock_count, p.lock_thresh};
        ProfUnlock: return {8'd0, p.unlock_count, p.unlock_thresh};
        ProfLoss:   return {8'd0, p.rail_count, p.loss_count, 4'd0, p.loss_shift};
        ProfMotion: return {p.move_step, p.slew};
        ProfSweep:  return {p.min_peak, p.sweep_step};
        ProfLimits: return {16'd0, p.miss_limit, p.reacq_limit};
        default:    return '0;
      endcase
    endfunction

    function void profile_write(int unsigned index, int unsigned offset, word_t data);
      case (offset)
        ProfGainP: begin
          profiles[index].kp       = data[15:0];
          profiles[index].kp_shift = data[20:16];
        end
        ProfGainI: begin
          profiles[index].ki       = data[15:0];
          profiles[index].ki_shift = data[20:16];
        end
        ProfDither: begin
          profiles[index].amp       = data[15:0];
          profiles[index].blank     = data[19:16];
          profiles[index].k_log2    = data[22:20];
          profiles[index].n_log2    = data[26:24];
          profiles[index].err_shift = data[31:28];
        end
        ProfLock: begin
          profiles[index].lock_thresh = data[15:0];
          profiles[index].lock_count  = data[23:16];
        end
        ProfUnlock: begin
          profiles[index].unlock_thresh = data[15:0];
          profiles[index].unlock_count  = data[23:16];
        end
        ProfLoss: begin
          profiles[index].loss_shift = data[3:0];
          profiles[index].loss_count = data[15:8];
          profiles[index].rail_count = data[23:16];
        end
        ProfMotion: begin
          profiles[index].slew      = data[15:0];
          profiles[index].move_step = data[31:16];
        end
        ProfSweep: begin
          profiles[index].sweep_step = data[15:0];
          profiles[index].min_peak   = data[31:16];
        end
        ProfLimits: begin
          profiles[index].reacq_limit = data[7:0];
          profiles[index].miss_limit  = data[15:8];
        end
        default: ;
      endcase
    endfunction

    // Read of a global, profile or event register in access cycle p = now
    function void global_read(logic [12:0] addr, output word_t value, output word_t mask);
      logic [63:0] vector;
      logic [2:0]  status_now;
      int unsigned index;

      value = '0;
      mask  = '1;
      if (addr >= EventBase) begin
        value = {28'd0, events[(addr - EventBase) >> 2]};
        return;
      end
      if (addr >= ProfileBase) begin
        value = profile_read((addr - ProfileBase) >> 6, addr & 13'h3F);
        return;
      end
      case (addr)
        AddrId:           value = 32'h574C_0103;
        AddrParams:       value = {19'd0, 5'(adc_width), 1'b0, 7'(num_channels)};
        AddrCtrl:         value = {31'd0, run};
        AddrSlotCycles:   value = slot_cycles;
        AddrAdcTimeout:   value = timeout_in_use();
        AddrStatus: begin
          status_now = status_state();
          for (int i = 0; i < 3; i++) begin
            value[i]   = skip_flags[i].value(cycle) > 0;
            value[8+i] = status_now[i];
          end
          if (skip_flags[0].near(cycle, -2, -1) || skip_flags[1].near(cycle, -2, -1) ||
              skip_flags[2].near(cycle, -2, -1)) begin
            n_edge_reads[NumCounters]++;
          end
        end
        AddrIrqEventMask: value = {28'd0, event_mask};
        AddrIrqPendingLo: begin
          vector = pending_vector();
          value  = vector[31:0];
        end
        AddrIrqPendingHi: begin
          vector = pending_vector();
          value  = vector[63:32];
        end
        AddrIrqEnableLo:  value = irq_enable[31:0];
        AddrIrqEnableHi:  value = irq_enable[63:32];
        AddrLockedLo:     value = locked[31:0];
        AddrLockedHi:     value = locked[63:32];
        default: begin
          if (addr >= AddrRspDropped && addr <= AddrDiscarded) begin
            index = (addr - AddrRspDropped) >> 2;
            value = word_t'(counters[index].value(cycle));
            if (counters[index].near(cycle, -2, -1)) n_edge_reads[index]++;
          end
        end
      endcase
    endfunction

    function void global_write(logic [12:0] addr, word_t data);
      int unsigned chan;
      int unsigned index;
      if (addr >= EventBase) begin
        chan         = (addr - EventBase) >> 2;
        events[chan] = events[chan] & ~data[3:0];
        return;
      end
      if (addr >= ProfileBase) begin
        profile_write((addr - ProfileBase) >> 6, addr & 13'h3F, data);
        return;
      end
      case (addr)
        AddrCtrl: begin
          if (data[0] && !run) begin
            next_slot  = cycle + 2;
            slot_index = 0;
          end
          run = data[0];
        end
        AddrSlotCycles:   slot_cycles = (data[15:0] < MinSlotCycles) ? MinSlotCycles : data[15:0];
        AddrAdcTimeout:   timeout_raw = data[15:0];
        AddrStatus: begin
          for (int i = 0; i < 3; i++) begin
            if (data[i] && skip_flags[i].near(cycle, -2, 0)) begin
              n_edge_clears[NumCounters]++;
              break;
            end
          end
          for (int i = 0; i < 3; i++) if (data[i]) skip_flags[i].clear(cycle);
        end
        AddrIrqEventMask: event_mask = data[3:0];
        AddrIrqEnableLo:  irq_enable[31:0] = data & channel_mask();
        AddrIrqEnableHi:  irq_enable[63:32] = data & (channel_mask() >> 32);
        default: begin
          if (addr >= AddrRspDropped && addr <= AddrDiscarded) begin
            index = (addr - AddrRspDropped) >> 2;
            if (counters[index].near(cycle, -2, 0)) n_edge_clears[index]++;
            counters[index].clear(cycle);
          end
        end
      endcase
    endfunction

    // -------------------------------------------------------------------------
    // Scheduler helpers
    // -------------------------------------------------------------------------

    function bit fifo_holds(int unsigned chan);
      foreach (fifo[i]) if (fifo[i].chan == chan) return 1'b1;
      return 1'b0;
    endfunction

    function void count(counter_e which);
      counters[which].add(cycle);
    endfunction

    function void skip(counter_e which, int flag);
      count(which);
      skip_flags[flag].add(cycle);
      n_skips++;
    endfunction

    function void advance_hold(bit hold);
      hold_d2 = hold_d1;
      hold_d1 = hold;
    endfunction

    // -------------------------------------------------------------------------
    // One clock cycle out of reset
    // -------------------------------------------------------------------------

    // Fills out with the outputs of the current cycle, then takes the inputs
    // sampled at its closing edge.
    function void step(model_in_t in, output model_out_t out);
      bit          irq_next;
      bit          admitted;
      model_op_t   op;
      model_op_t   tick;
      bit          tick_valid;
      model_op_t   rsp_event;
      bit          rsp_event_valid;
      model_op_t   timeout_events[$];
      bit          port_load;
      bit          take;
      bit          transfer;
      int unsigned take_chan;
      int unsigned chan;
      bit          busy;
      bit          port_held;
      bit          dac_wait;
      bit          want_request;
      bit          want_tick;
      bit          sync_hold;
      bit          write_commit;
      logic [12:0] write_addr;
      word_t       write_data;

      n_cycles++;
      dac_ready_now = in.dac_ready;

      // Outputs of this cycle
      out.adc_req_valid = port_valid;
      out.adc_req_chan  = chan_t'(port_chan);
      out.adc_req_tag   = port_tag;
      out.dac_valid     = dac_valid;
      out.dac_chan      = chan_t'(dac_chan);
      out.dac_code      = dac_code;
      out.locked        = locked;
      out.irq           = irq_q;
      out.access        = in.psel && in.penable;
      out.access_start  = 1'b0;
      out.pready        = 1'b0;
      out.pslverr       = 1'b0;
      out.read          = 1'b0;
      out.prdata        = '0;
      out.prdata_mask   = '0;
      out.what          = "";
      irq_next          = |(pending_vector() & irq_enable);
      write_commit      = 1'b0;
      write_addr        = '0;
      write_data        = '0;

      // APB access start
      if (out.access && !acc.active) begin
        clear_access();
        acc.active       = 1'b1;
        acc.start        = cycle;
        acc.read         = !in.pwrite;
        acc.what         = reg_name(in.paddr);
        out.access_start = 1'b1;
        if (trace) begin
          $display("MODEL   [%0d] APB %s %s data %h", cycle, in.pwrite ? "write" : "read",
                   reg_name(in.paddr), in.pwdata);
        end
        if (access_error(in.paddr, in.pwrite, in.pwdata, in.pstrb)) begin
          acc.done    = 1'b1;
          acc.due     = cycle;
          acc.pslverr = 1'b1;
          acc.prdata  = '0;
          acc.mask    = '1;
          n_errors_answered++;
        end else if (is_window(in.paddr)) begin
          acc.window  = 1'b1;
          op.kind      = in.pwrite ? ((win_reg_e'(in.paddr[5:2]) == WinCommand) ? OpCommand : OpWrite)
                                   : OpRead;
          op.chan      = (in.paddr - WindowBase) / WindowStride;
          op.hold      = 1'b0;
          op.grant     = 1'b0;
          op.sample    = '0;
          op.reg_index = win_reg_e'(in.paddr[5:2]);
          op.wdata     = in.pwdata;
          host_ops.push_back(op);
          host_earliest.push_back(cycle + 1);
          case (op.kind)
            OpRead:    n_window_reads++;
            OpWrite:   n_window_writes++;
            default:   n_commands++;
          endcase
        end else begin
          acc.done = 1'b1;
          acc.due  = cycle;
          if (in.pwrite) begin
            write_commit = 1'b1;
            write_addr   = in.paddr;
            write_data   = in.pwdata;
            n_global_writes++;
          end else begin
            global_read(in.paddr, acc.prdata, acc.mask);
            n_global_reads++;
          end
        end
      end

      if (acc.active && out.access) begin
        out.pready      = acc.done && cycle >= acc.due;
        out.pslverr     = acc.pslverr;
        out.read        = acc.read;
        out.prdata      = acc.prdata;
        out.prdata_mask = acc.mask;
        out.what        = acc.what;
      end
      if (acc.active && (!out.access || in.pready)) acc.active = 1'b0;

      // Admission
      admitted = 1'b0;
      if (fifo.size() > 0) begin
        if (init_done() && !in_flight(fifo[0].chan)) begin
          op       = fifo.pop_front();
          admitted = 1'b1;
        end
      end else if (host_ops.size() > 0 && cycle >= host_earliest[0] && init_done() &&
                   !in_flight(host_ops[0].chan)) begin
        op       = host_ops.pop_front();
        void'(host_earliest.pop_front());
        admitted = 1'b1;
      end
      if (admitted) begin
        if (trace) $display("MODEL   [%0d] admit %s chan %0d", cycle, op_name(op.kind), op.chan);
        last_admit[op.chan] = cycle;
        stage1.push_back('{admit: cycle, op: op});
        n_ops++;
        if (op.kind == OpCommand && requests[op.chan].valid) requests[op.chan].discarded = 1'b1;
      end

      // Stage 1: context and live profiles of this cycle
      if (stage1.size() > 0 && stage1[0].admit == cycle - 1) begin
        admitted_t entry;
        wb_slot_t  slot;
        entry       = stage1.pop_front();
        slot.cycle  = entry.admit + 8;
        slot.result = ctx[entry.op.chan].apply(entry.op, profiles);
        writebacks.push_back(slot);
        if (trace) begin
          $display("MODEL   [%0d] %s chan %0d sample %0d hold %b grant %b: mode %s bias %0d code %s%h events %b",
                   cycle, op_name(entry.op.kind), entry.op.chan, entry.op.sample, entry.op.hold,
                   entry.op.grant, mode_name(ctx[entry.op.chan].st.mode), ctx[entry.op.chan].st.bias,
                   slot.result.code_valid ? "new " : "", ctx[entry.op.chan].st.code,
                   slot.result.events);
        end
      end

      // Slot start
      tick_valid = 1'b0;
      port_load  = 1'b0;
      sync_hold  = hold_d2;
      // A channel that cannot be served at its slot start is tried in every
      // later cycle of its slot, and a skip is counted only in the last one
      if (!run) begin
        slot_open = 1'b0;
      end else if (cycle == next_slot) begin
        slot_open  = 1'b1;
        slot_chan  = slot_index;
        slot_last  = next_slot + slot_cycles - 1;
        next_slot  = next_slot + slot_cycles;
        slot_index = (slot_index + 1) % num_channels;
      end
      if (slot_open) begin
        chan         = slot_chan;
        want_tick    = 1'b0;
        want_request = 1'b0;
        if (sync_hold != carried_hold[chan]) want_tick = 1'b1;
        else if (classes[chan] == ClassSample) want_request = 1'b1;
        else if (classes[chan] inside {ClassTick, ClassQueue}) want_tick = 1'b1;

        if (!(want_tick || want_request)) begin
          slot_open = 1'b0;
        end else begin
          // An earlier request that transfers in this cycle no longer
          // waits, as the port register loads when it is empty or transfers
          port_held = port_valid && !in.adc_req_ready;
          busy      = in_flight(chan) || fifo_holds(chan) || requests[chan].valid;
          dac_wait  = pending[chan] || (dac_valid && dac_chan == chan) ||
                      (second_valid && second_chan == chan);
          if (trace) begin
            $display("MODEL   [%0d] slot chan %0d %s%s%s%s", cycle, chan,
                     want_request ? "request" : "tick", busy ? " busy" : "",
                     (!busy && dac_wait) ? " dac" : "",
                     (!busy && !dac_wait && want_request && port_held) ? " port" : "");
          end
          if (busy || dac_wait || (want_request && port_held)) begin
            if (cycle == slot_last) begin
              slot_open = 1'b0;
              if (busy) begin
                skip(CntSkipBusy, 1);
              end else if (dac_wait) begin
                skip(CntSkipDac, 0);
              end else begin
                skip(CntSkipPort, 2);
              end
            end
          end else if (want_request) begin
            slot_open            = 1'b0;
            requests[chan]       = '{default: 0};
            requests[chan].valid = 1'b1;
            requests[chan].count = req_count[chan];
            port_load            = 1'b1;
            port_tag             = {chan_t'(chan), 2'(req_count[chan])};
            req_count[chan]      = (req_count[chan] + 1) % 4;
            carried_hold[chan]   = sync_hold;
            n_requests++;
          end else begin
            slot_open      = 1'b0;
            tick.kind      = OpTick;
            tick.chan      = chan;
            tick.hold      = sync_hold;
            tick.grant     = (classes[chan] == ClassQueue) && !token_held &&
                             sync_hold == carried_hold[chan];
            tick.sample    = '0;
            tick.reg_index = WinCfg;
            tick.wdata     = '0;
            tick_valid     = 1'b1;
            if (tick.grant) begin
              token_held   = 1'b1;
              token_holder = chan;
            end
            carried_hold[chan] = sync_hold;
            n_ticks++;
          end
        end
      end

      // ADC request port
      if (port_valid && in.adc_req_ready) begin
        requests[port_chan].transferred    = 1'b1;
        requests[port_chan].transfer_cycle = cycle;
        requests[port_chan].deadline       = cycle + timeout_in_use();
        port_valid                         = 1'b0;
      end
      if (port_load) begin
        port_valid = 1'b1;
        port_chan  = chan;
      end

      // Response sampled in the cycle before
      rsp_event_valid = 1'b0;
      if (rsp_due) begin
        rsp_due = 1'b0;
        chan    = rsp_chan;
        if (requests[chan].discarded) begin
          discards_owed++;
          n_discarded++;
        end else begin
          rsp_event.kind      = requests[chan].flagged ? OpMissing : OpSample;
          rsp_event.chan      = chan;
          rsp_event.hold      = carried_hold[chan];
          rsp_event.grant     = 1'b0;
          rsp_event.sample    = requests[chan].data;
          rsp_event.reg_index = WinCfg;
          rsp_event.wdata     = '0;
          rsp_event_valid     = 1'b1;
          if (requests[chan].flagged) count(CntFlagged);
        end
        requests[chan] = '{default: 0};
      end

      // Timeouts
      for (int c = 0; c < num_channels; c++) begin
        if (requests[c].valid && requests[c].transferred && !requests[c].answered &&
            requests[c].deadline == cycle) begin
          if (requests[c].discarded) begin
            discards_owed++;
            n_discarded++;
          end else begin
            model_op_t missing;
            missing.kind      = OpMissing;
            missing.chan      = c;
            missing.hold      = carried_hold[c];
            missing.grant     = 1'b0;
            missing.sample    = '0;
            missing.reg_index = WinCfg;
            missing.wdata     = '0;
            timeout_events.push_back(missing);
            count(CntTimeouts);
          end
          requests[c] = '{default: 0};
        end
      end

      // DISCARDED takes one count a cycle, in the order the requests ended
      if (discards_owed > 1) n_discards_behind++;
      if (discards_owed > 0) begin
        count(CntDiscarded);
        discards_owed--;
      end

      // Response sampled in this cycle
      if (in.adc_rsp_valid) begin
        n_responses++;
        chan = in.adc_rsp_tag[7:2];
        if (chan < num_channels && requests[chan].valid && !requests[chan].answered &&
            requests[chan].transferred && requests[chan].count == int'(in.adc_rsp_tag[1:0]) &&
            requests[chan].transfer_cycle < cycle && cycle < requests[chan].deadline) begin
          requests[chan].answered = 1'b1;
          requests[chan].flagged  = in.adc_rsp_error;
          requests[chan].data     = in.adc_rsp_data;
          rsp_due                 = 1'b1;
          rsp_chan                = chan;
          if (trace) $display("MODEL   [%0d] response chan %0d matched", cycle, chan);
        end else begin
          counters[CntDropped].add(cycle + 1);
          if (trace) $display("MODEL   [%0d] response tag %h dropped", cycle, in.adc_rsp_tag);
        end
      end

      // Table pick, from the pending bits and codes of this cycle. It does
      // not look at dac_ready_i, only at the second register.
      take = 1'b0;
      if (!second_valid) begin
        for (int i = 1; i <= num_channels; i++) begin
          chan = (last_taken + i) % num_channels;
          if (pending[chan]) begin
            take          = 1'b1;
            take_chan     = chan;
            pending[chan] = 1'b0;
            last_taken    = chan;
            break;
          end
        end
      end

      // Port register and second register
      transfer = dac_valid && in.dac_ready;
      if (transfer) begin
        n_dac++;
        if (last_transfer == cycle - 1) n_back_to_back++;
        last_transfer = cycle;
        if (history_on) transfers.push_back(dac_transfer_t'{cycle, dac_chan, dac_code, dac_serial});
      end
      if (transfer && second_valid) begin
        if (trace) $display("MODEL   [%0d] DAC port takes chan %0d from the second register", cycle, second_chan);
        n_second_moves++;
        dac_chan     = second_chan;
        dac_code     = second_code;
        dac_serial   = second_serial;
        second_valid = 1'b0;
      end else if (take && (transfer || !dac_valid)) begin
        if (trace) $display("MODEL   [%0d] DAC port loads chan %0d code %h", cycle, take_chan, table_code[take_chan]);
        dac_valid  = 1'b1;
        dac_chan   = take_chan;
        dac_code   = table_code[take_chan];
        dac_serial = table_serial[take_chan];
      end else if (take) begin
        if (trace) $display("MODEL   [%0d] DAC second register loads chan %0d code %h", cycle, take_chan, table_code[take_chan]);
        second_valid  = 1'b1;
        second_chan   = take_chan;
        second_code   = table_code[take_chan];
        second_serial = table_serial[take_chan];
      end else if (transfer) begin
        dac_valid = 1'b0;
      end

      // Global write, ahead of the engine's event bits, which win
      if (write_commit) global_write(write_addr, write_data);

      // Write-back
      if (writebacks.size() > 0 && writebacks[0].cycle == cycle) begin
        wb_slot_t  slot;
        model_wb_t result;
        slot   = writebacks.pop_front();
        result = slot.result;
        chan   = result.chan;
        classes[chan] = result.cls;
        locked[chan]  = result.locked;
        events[chan]  = events[chan] | result.events;
        if (result.token_release) begin
          token_held   = 1'b0;
          token_holder = -1;
        end
        if (trace) begin
          $display("MODEL   [%0d] write-back %s chan %0d class %0d release %b code %b %h", cycle,
                   op_name(result.kind), chan, result.cls, result.token_release, result.code_valid,
                   result.code);
        end
        if (result.code_valid) begin
          if (pending[chan]) n_replaced++;
          if ((dac_valid && dac_chan == chan) || (second_valid && second_chan == chan)) begin
            n_behind++;
          end
          next_serial++;
          table_code[chan]   = result.code;
          table_serial[chan] = next_serial;
          pending[chan]      = 1'b1;
          if (history_on) history_serial[chan].push_back(next_serial);
        end
        if (result.host && acc.active && acc.window && !acc.done) begin
          acc.done   = 1'b1;
          acc.due    = cycle + 1;
          acc.prdata = result.rdata;
          acc.mask   = (result.kind == OpRead) ? result.rmask : '0;
        end
      end

      // Event FIFO, in the order response, timeout, tick
      if (rsp_event_valid) fifo.push_back(rsp_event);
      foreach (timeout_events[i]) fifo.push_back(timeout_events[i]);
      if (tick_valid) fifo.push_back(tick);

      irq_q       = irq_next;
      advance_hold(in.hold);
      cycle++;
    endfunction

    // -------------------------------------------------------------------------
    // Query API
    // -------------------------------------------------------------------------

    // Expected values for directed tests, as u_sb.model in the scoreboard.
    // A channel value is the one left by every engine operation applied so
    // far, which is one cycle after the operation enters the engine.
    //
    //   exp_mode(chan)         mode (mode_e)
    //   exp_bias(chan)         bias
    //   exp_code(chan)         last code written to the code table
    //   exp_class(chan)        slot class the scheduler holds (class_e)
    //   exp_locked(chan)       locked_o bit as driven now
    //   exp_events(chan)       sticky event bits as held now
    //   exp_state(chan)        whole state word (chan_state_t)
    //   exp_cfg(chan)          configuration word (chan_cfg_t)
    //   exp_window(chan, reg)  value a window read would return now
    //   exp_global(addr)       value a read of a global, profile or event
    //                          register would return now
    //   exp_profile(index)     profile registers (profile_t)
    //   exp_run()              CTRL.RUN
    //   exp_init_done()        contexts initialized
    //   exp_token_holder()     channel holding the sweep token, or -1
    //   exp_count(addr)        counter at addr eight cycles on, from the counts so far

    function mode_e exp_mode(int unsigned chan);
      return ctx[chan].st.mode;
    endfunction

    function code_t exp_bias(int unsigned chan);
      return ctx[chan].st.bias;
    endfunction

    function code_t exp_code(int unsigned chan);
      return ctx[chan].st.code;
    endfunction

    function class_e exp_class(int unsigned chan);
      return classes[chan];
    endfunction

    function bit exp_locked(int unsigned chan);
      return locked[chan];
    endfunction

    function events_t exp_events(int unsigned chan);
      return events[chan];
    endfunction

    function chan_state_t exp_state(int unsigned chan);
      return ctx[chan].st;
    endfunction

    function chan_cfg_t exp_cfg(int unsigned chan);
      return ctx[chan].cfg;
    endfunction

    function word_t exp_window(int unsigned chan, win_reg_e index);
      word_t mask;
      return ctx[chan].read_reg(index, mask);
    endfunction

    function word_t exp_global(logic [12:0] addr);
      word_t value;
      word_t mask;
      global_read(addr, value, mask);
      return value;
    endfunction

    function profile_t exp_profile(int unsigned index);
      return profiles[index];
    endfunction

    function bit exp_run();
      return run;
    endfunction

    function bit exp_init_done();
      return init_done();
    endfunction

    function int exp_token_holder();
      return token_held ? token_holder : -1;
    endfunction

    function longint exp_count(logic [12:0] addr);
      return counters[(addr - AddrRspDropped) >> 2].value(cycle + 8);
    endfunction

  endclass

endpackage
