// =============================================================================
// mpsn_wlock_mode.sv : Mode control stage of the lock engine
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_wlock_mode
  import mpsn_wlock_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         valid_i,
    input  chan_t        chan_i,
    input  op_kind_e     kind_i,
    input  logic         hold_i,
    input  logic         grant_i,
    input  cmd_e         cmd_i,
    input  chan_ctx_t    ctx_i,
    // verilator lint_off UNUSEDSIGNAL
    input  demod_flags_t flags_i,
    // verilator lint_on UNUSEDSIGNAL
    input  power_flags_t power_i,
    input  servo_out_t   servo_i,
    // verilator lint_off UNUSEDSIGNAL
    input  profile_t     profile_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic         valid_o,
    output chan_t        chan_o,
    output chan_ctx_t    ctx_o,
    output logic         code_valid_o,
    output code_t        code_o,
    output events_t      events_o,
    output logic         locked_o,
    output class_e       class_o,
    output logic         token_release_o
);

  localparam int unsigned BoundW = CodeW + 2;

  localparam run_t RunMax = '1;
  localparam total_t TotalMax = '1;

  // ===========================================================================
  // Mode properties
  // ===========================================================================

  function automatic run_t run_step(run_t run);
    return (run == RunMax) ? run : run + 1'b1;
  endfunction

  function automatic total_t total_step(total_t total);
    return (total == TotalMax) ? total : total + 1'b1;
  endfunction

  // A count field of zero acts as one
  function automatic logic run_reached(run_t run, run_t count);
    return (count == '0) ? (run != '0) : (run >= count);
  endfunction

  function automatic logic holdable(mode_e mode, mode_e asker);
    return mode inside {ModeQueued, ModeSweep, ModeLocking, ModeLocked} ||
           (mode == ModeMove && asker != ModeOff);
  endfunction

  function automatic mode_e resume_of(mode_e mode, mode_e asker);
    if (mode inside {ModeLocking, ModeLocked}) begin
      return ModeLocking;
    end else if (mode == ModeMove && asker == ModeManual) begin
      return ModeMove;
    end
    return ModeQueued;
  endfunction

  function automatic logic on_sweep_path(mode_e mode, mode_e asker);
    return (mode == ModeSweep) || (mode == ModeMove && asker inside {ModeSweep, ModeLocking});
  endfunction

  function automatic class_e class_of(mode_e mode);
    case (mode)
      ModeSweep, ModeLocking, ModeLocked: return ClassSample;
      ModeMove:                           return ClassTick;
      ModeQueued:                         return ClassQueue;
      default:                            return ClassNone;
    endcase
  endfunction

  chan_cfg_t   cfg;
  chan_state_t now;
  logic        tick;
  logic        hold_change;

  assign cfg         = ctx_i.cfg;
  assign now         = ctx_i.st;
  assign tick        = kind_i == OpTick;
  assign hold_change = tick && (hold_i != now.hold_seen);

  // ===========================================================================
  // Update start window
  // ===========================================================================

  // The bias that an update start limits is known from the operation alone:
  // the servo result at an update end, the destination of a tick that ends a
  // move, and the stored bias otherwise.
  logic        [   CodeW:0] start_low;
  logic signed [BoundW-1:0] start_high;
  logic                     start_empty;
  code_t                    start_base;
  code_t                    start_bias;

  assign start_low   = {1'b0, cfg.win_min} + {1'b0, profile_i.amp};
  assign start_high  = $signed({2'b00, cfg.win_max}) - $signed({2'b00, profile_i.amp});
  assign start_empty = $signed({1'b0, start_low}) > start_high;

  always_comb begin
    if (kind_i == OpSample && now.mode inside {ModeLocking, ModeLocked}) begin
      start_base = servo_i.bias;
    end else if (tick && now.mode == ModeMove) begin
      start_base = now.dest;
    end else begin
      start_base = now.bias;
    end
  end

  always_comb begin
    if ({1'b0, start_base} < start_low) begin
      start_bias = start_low[CodeW-1:0];
    end else if ($signed({2'b00, start_base}) > start_high) begin
      start_bias = start_high[CodeW-1:0];
    end else begin
      start_bias = start_base;
    end
  end

  // ===========================================================================
  // Move step
  // ===========================================================================

  logic  move_up;
  code_t move_distance;
  logic  move_arrive;
  code_t move_bias;

  assign move_up       = now.dest > now.bias;
  assign move_distance = move_up ? now.dest - now.bias : now.bias - now.dest;
  assign move_arrive   = move_distance <= profile_i.move_step;

  always_comb begin
    if (move_arrive) begin
      move_bias = now.dest;
    end else if (move_up) begin
      move_bias = now.bias + profile_i.move_step;
    end else begin
      move_bias = now.bias - profile_i.move_step;
    end
  end

  // ===========================================================================
  // Sweep step
  // ===========================================================================

  // The comparisons of the step power come registered from S3. A step
  // below half the held peak, once that peak has reached MIN_PEAK, ends the
  // sweep at the first resonance.
  sample_t           step_power;
  sample_t           peak_power;
  code_t             peak_code;
  logic              peak_here;
  logic    [CodeW:0] sweep_next;
  logic              sweep_done;

  // The accumulator holds K kept samples, so the mean fits a sample
  assign step_power = SampleW'(now.acc_pwr >> now.k_log2);
  assign peak_power = power_i.step_peak ? step_power : now.peak_power;
  assign peak_code  = power_i.step_peak ? now.bias : now.peak_code;
  assign peak_here  = power_i.step_peak || (now.peak_code == now.bias);
  assign sweep_next = {1'b0, now.bias} + {1'b0, profile_i.sweep_step};
  assign sweep_done = power_i.step_fall || (sweep_next > {1'b0, cfg.sweep_stop});

  // ===========================================================================
  // Update end runs
  // ===========================================================================

  logic power_lost;
  logic error_small;
  logic error_large;
  logic loss_hit;
  logic rail_hit;
  logic lock_hit;
  logic unlock_hit;
  run_t loss_run;
  run_t rail_run;
  run_t lock_run;
  run_t unlock_run;

  assign power_lost  = power_i.power_lost;
  assign error_small = servo_i.error_abs <= {1'b0, profile_i.lock_thresh};
  assign error_large = servo_i.error_abs > {1'b0, profile_i.unlock_thresh};
  assign loss_run    = power_lost ? run_step(now.loss_run) : '0;
  assign rail_run    = servo_i.rail ? run_step(now.rail_run) : '0;
  assign lock_run    = error_small ? run_step(now.lock_run) : '0;
  assign unlock_run  = error_large ? run_step(now.unlock_run) : '0;

  assign loss_hit   = run_reached(loss_run, profile_i.loss_count);
  assign rail_hit   = run_reached(rail_run, profile_i.rail_count);
  assign lock_hit   = run_reached(lock_run, profile_i.lock_count);
  assign unlock_hit = run_reached(unlock_run, profile_i.unlock_count);

  // Re-acquisition and failed sweep counts
  run_t   reacq_run;
  total_t reacq_total;
  logic   reacq_over;

  assign reacq_run   = run_step(now.reacq);
  assign reacq_total = total_step(now.reacq_total);
  assign reacq_over  = reacq_run > profile_i.reacq_limit;

  // ===========================================================================
  // Next state
  // ===========================================================================

  chan_state_t state;
  events_t     events;
  logic        grant_taken;
  logic        move_go;
  code_t       move_dest;
  mode_e       move_asker;
  logic        move_here;
  logic        arrive;
  logic        held;
  logic        latch_go;
  logic        start_go;
  logic        preset_go;
  code_t       start_origin;
  logic        fault_go;
  fault_e      fault_reason;
  logic        token_release;
  code_t       code;
  logic        code_live;
  logic        code_write;

  always_comb begin
    state        = now;
    events       = '0;
    grant_taken  = 1'b0;
    move_go      = 1'b0;
    move_dest    = now.bias;
    move_asker   = ModeOff;
    move_here    = 1'b0;
    arrive       = 1'b0;
    latch_go     = 1'b0;
    start_go     = 1'b0;
    preset_go    = 1'b0;
    fault_go     = 1'b0;
    fault_reason = FaultNone;

    case (kind_i)
      // Ticks: hold change, move step or sweep grant
      OpTick: begin
        if (hold_change) begin
          state.hold_seen = hold_i;
        end else if (now.mode == ModeMove) begin
          state.bias = move_bias;
          arrive     = move_arrive;
        end else if (now.mode == ModeQueued && grant_i) begin
          grant_taken = 1'b1;
          state.token = 1'b1;
          move_go     = 1'b1;
          move_dest   = cfg.sweep_start;
          move_asker  = ModeSweep;
          move_here   = cfg.sweep_start == now.bias;
        end
      end

      // Samples
      OpSample, OpMissing: begin
        if (flags_i.missing && flags_i.miss_limit && is_sampling(now.mode)) begin
          fault_go     = 1'b1;
          fault_reason = FaultAdc;
        end else if (flags_i.good && flags_i.step_end && now.mode == ModeSweep) begin
          state.peak_power = peak_power;
          state.peak_code  = peak_code;
          state.acc_pwr    = '0;
          if (!sweep_done) begin
            state.bias = sweep_next[CodeW-1:0];
          end else if (power_i.peak_found) begin
            move_go    = 1'b1;
            move_dest  = peak_code;
            move_asker = ModeLocking;
            move_here  = peak_here;
          end else begin
            events[EvReacquire] = 1'b1;
            state.reacq         = reacq_run;
            state.reacq_total   = reacq_total;
            if (!reacq_over) begin
              state.mode = ModeQueued;
            end else begin
              fault_go = 1'b1;
              case (now.cause)
                CauseLoss: fault_reason = FaultSignal;
                CauseRail: fault_reason = FaultRail;
                default:   fault_reason = FaultNoPeak;
              endcase
            end
          end
        end else if (flags_i.good && flags_i.update_end &&
                     now.mode inside {ModeLocking, ModeLocked}) begin
          if (servo_i.window_empty) begin
            fault_go     = 1'b1;
            fault_reason = FaultRail;
          end else begin
            state.error    = servo_i.error;
            state.power    = servo_i.power;
            state.integ    = servo_i.integ;
            state.target   = servo_i.target;
            state.bias     = servo_i.bias;
            state.loss_run = loss_run;
            state.rail_run = rail_run;
            if (loss_hit || rail_hit) begin
              events[EvReacquire] = 1'b1;
              state.reacq         = reacq_run;
              state.reacq_total   = reacq_total;
              state.cause         = loss_hit ? CauseLoss : CauseRail;
              state.loss_run      = '0;
              state.rail_run      = '0;
              state.lock_run      = '0;
              state.unlock_run    = '0;
              if (!reacq_over) begin
                state.mode = ModeQueued;
              end else begin
                fault_go     = 1'b1;
                fault_reason = loss_hit ? FaultSignal : FaultRail;
              end
            end else if (now.mode == ModeLocking) begin
              state.lock_run = lock_run;
              latch_go       = 1'b1;
              start_go       = 1'b1;
              if (lock_hit) begin
                events[EvLocked] = 1'b1;
                state.mode       = ModeLocked;
                state.reacq      = '0;
                state.cause      = CauseNone;
                state.lock_run   = '0;
                state.unlock_run = '0;
              end
            end else begin
              state.unlock_run = unlock_run;
              latch_go         = 1'b1;
              start_go         = 1'b1;
              if (unlock_hit) begin
                state.mode       = ModeLocking;
                state.lock_run   = '0;
                state.unlock_run = '0;
              end
            end
          end
        end
      end

      // Commands, of which only DISABLE, HOLD and RELEASE act in HOLD
      OpCommand: begin
        if (now.mode != ModeHold || cmd_i inside {CmdDisable, CmdHold, CmdRelease}) begin
          case (cmd_i)
            CmdEnable: begin
              if (now.mode inside {ModeOff, ModeManual} ||
                  (now.mode == ModeMove && now.asker inside {ModeOff, ModeManual})) begin
                state.mode  = ModeQueued;
                state.reacq = '0;
                state.cause = CauseNone;
                state.fault = FaultNone;
              end
            end
            CmdDisable: begin
              if (now.mode != ModeOff) begin
                state.hold_cmd = 1'b0;
                move_go        = 1'b1;
                move_dest      = cfg.park;
                move_asker     = ModeOff;
                move_here      = cfg.park == now.bias;
              end
            end
            CmdHold: begin
              state.hold_cmd = 1'b1;
            end
            CmdRelease: begin
              state.hold_cmd = 1'b0;
            end
            CmdManual: begin
              move_go    = 1'b1;
              move_dest  = cfg.manual;
              move_asker = ModeManual;
              move_here  = cfg.manual == now.bias;
            end
            CmdRestart: begin
              if (now.mode == ModeFault) begin
                state.mode  = ModeQueued;
                state.reacq = '0;
                state.cause = CauseNone;
                state.fault = FaultNone;
              end
            end
            default: begin
            end
          endcase
        end
      end

      default: begin
      end
    endcase

    // Move start
    if (move_go) begin
      state.dest  = move_dest;
      state.asker = move_asker;
      if (move_here) begin
        arrive = 1'b1;
      end else begin
        state.mode = ModeMove;
      end
    end

    // Arrival in the asker mode
    if (arrive) begin
      case (state.asker)
        ModeSweep: begin
          state.mode       = ModeSweep;
          state.peak_power = '0;
          state.peak_code  = state.bias;
          latch_go         = 1'b1;
        end
        ModeLocking: begin
          state.mode = ModeLocking;
          latch_go   = 1'b1;
          start_go   = 1'b1;
          preset_go  = 1'b1;
        end
        ModeManual: begin
          state.mode = ModeManual;
        end
        default: begin
          state.mode = ModeOff;
        end
      endcase
    end

    // Hold release
    held = state.hold_cmd || state.hold_seen;
    if (state.mode == ModeHold && !held) begin
      case (state.resume)
        ModeLocking: begin
          state.mode = ModeLocking;
          latch_go   = 1'b1;
          start_go   = 1'b1;
        end
        ModeMove: begin
          state.mode = ModeMove;
        end
        default: begin
          state.mode = ModeQueued;
        end
      endcase
    end

    // Update start: profile latch, plus phase, then window and bias limit
    start_origin = state.bias;
    if (latch_go) begin
      state.amp           = profile_i.amp;
      state.blank         = profile_i.blank;
      state.k_log2        = profile_i.k_log2;
      state.n_log2        = profile_i.n_log2;
      state.minus         = 1'b0;
      state.phase_samples = '0;
      state.period        = '0;
      state.acc_err       = '0;
      state.acc_pwr       = '0;
    end
    if (start_go) begin
      state.err_shift = profile_i.err_shift;
      if (start_empty) begin
        fault_go     = 1'b1;
        fault_reason = FaultRail;
      end else begin
        state.bias = start_bias;
        if (preset_go) begin
          state.integ      = $signed({2'b00, start_bias, {IntegFracW{1'b0}}});
          state.lock_run   = '0;
          state.unlock_run = '0;
        end
      end
    end

    // Fault entry
    if (fault_go) begin
      state.mode      = ModeFault;
      state.fault     = fault_reason;
      events[EvFault] = 1'b1;
    end

    // Hold entry
    if (held && holdable(state.mode, state.asker)) begin
      state.resume = resume_of(state.mode, state.asker);
      state.mode   = ModeHold;
    end

    // Loss of lock, on every exit from LOCKED made by a sample event. An
    // update end that enters LOCKED leaves it again only by a fault at its
    // update start.
    if (kind_i inside {OpSample, OpMissing} &&
        ((now.mode == ModeLocked && state.mode != ModeLocked) ||
         (events[EvLocked] && fault_go))) begin
      events[EvUnlocked] = 1'b1;
      state.lock_losses  = total_step(now.lock_losses);
    end

    // Sweep token
    token_release = tick && grant_i && !grant_taken;
    if (state.token && !on_sweep_path(state.mode, state.asker)) begin
      state.token   = 1'b0;
      token_release = 1'b1;
    end

    // Output code, none in OFF except the park code of the move that ends
    // there. The last code is unknown after reset, so the first one is
    // always written.
    if (state.mode inside {ModeLocking, ModeLocked}) begin
      code = state.minus ? state.bias - state.amp : state.bias + state.amp;
    end else begin
      code = state.bias;
    end
    // An unchanged code is stored again, which keeps the compare off the
    // path into the context
    code_live  = state.mode != ModeOff || arrive;
    code_write = code_live && (!now.code_valid || code != now.code);
    if (code_live) begin
      state.code       = code;
      state.code_valid = 1'b1;
    end
  end

  // ===========================================================================
  // Write-back registers
  // ===========================================================================

  logic      valid_q;
  chan_t     chan_q;
  chan_ctx_t ctx_q;
  logic      code_valid_q;
  code_t     code_q;
  events_t   events_q;
  logic      locked_q;
  class_e    class_q;
  logic      token_release_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q         <= 1'b0;
      code_valid_q    <= 1'b0;
      events_q        <= '0;
      locked_q        <= 1'b0;
      class_q         <= ClassNone;
      token_release_q <= 1'b0;
    end else begin
      valid_q         <= valid_i;
      code_valid_q    <= valid_i && code_write;
      events_q        <= valid_i ? events : '0;
      token_release_q <= valid_i && token_release;
      if (valid_i) begin
        locked_q <= state.mode == ModeLocked;
        class_q  <= class_of(state.mode);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      chan_q    <= chan_i;
      ctx_q.cfg <= cfg;
      ctx_q.st  <= state;
      code_q    <= code;
    end
  end

  assign valid_o         = valid_q;
  assign chan_o          = chan_q;
  assign ctx_o           = ctx_q;
  assign code_valid_o    = code_valid_q;
  assign code_o          = code_q;
  assign events_o        = events_q;
  assign locked_o        = locked_q;
  assign class_o         = class_q;
  assign token_release_o = token_release_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic written_held;
  logic written_holdable;
  logic written_on_path;
  logic dither_fits;

  assign written_held     = ctx_o.st.hold_cmd || ctx_o.st.hold_seen;
  assign written_holdable = holdable(ctx_o.st.mode, ctx_o.st.asker);
  assign written_on_path  = on_sweep_path(ctx_o.st.mode, ctx_o.st.asker);
  assign dither_fits      = (ctx_o.st.bias >= ctx_o.st.amp) && (ctx_o.st.bias <= ~ctx_o.st.amp);
`endif

  `MPSN_ASSERT(a_start_base_matches, valid_i && start_go |-> start_origin == start_base, clk_i,
               rst_ni)
  `MPSN_ASSERT(a_release_from_holder, valid_i && token_release |-> now.token || tick && grant_i,
               clk_i, rst_ni)
  `MPSN_ASSERT(a_code_is_written, code_valid_o |-> code_o == ctx_o.st.code && ctx_o.st.code_valid,
               clk_i, rst_ni)
  `MPSN_ASSERT(a_dither_in_range,
               valid_o && ctx_o.st.mode inside {ModeLocking, ModeLocked} |-> dither_fits, clk_i,
               rst_ni)
  `MPSN_ASSERT(a_locked_only_in_locked, valid_o |-> locked_o == (ctx_o.st.mode == ModeLocked),
               clk_i, rst_ni)
  `MPSN_ASSERT(a_token_on_sweep_path, valid_o && ctx_o.st.token |-> written_on_path, clk_i, rst_ni)
  `MPSN_ASSERT(a_held_channel_in_hold, valid_o && written_held |-> !written_holdable, clk_i, rst_ni)
  `MPSN_ASSERT(a_hold_only_while_held, valid_o && ctx_o.st.mode == ModeHold |-> written_held,
               clk_i, rst_ni)
  `MPSN_ASSERT(a_unlocked_on_exit, events_o[EvUnlocked] |-> ctx_o.st.mode != ModeLocked, clk_i,
               rst_ni)
  `MPSN_ASSERT(a_fault_event_on_entry, events_o[EvFault] |-> ctx_o.st.mode == ModeFault, clk_i,
               rst_ni)
  `MPSN_ASSERT(a_locked_event_on_entry,
               events_o[EvLocked] |-> ctx_o.st.mode == ModeLocked || events_o[EvFault], clk_i,
               rst_ni)
  `MPSN_ASSERT(a_events_with_valid,
               !valid_o |-> events_o == '0 && !code_valid_o && !token_release_o, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_valid_known, valid_o, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_code_valid_known, code_valid_o, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_release_known, token_release_o, clk_i, rst_ni)

endmodule
