// =============================================================================
// mpsn_cover_wlock_mode.sv : Test-plan cover points of the lock mode stage
// =============================================================================

module mpsn_cover_wlock_mode
  import mpsn_wlock_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input logic     valid,
    input op_kind_e kind,
    input cmd_e     cmd,
    input logic     hold_change,
    input logic     grant,
    input logic     grant_taken,
    input mode_e    from,
    input mode_e    from_asker,
    input logic     command_held,
    input logic     token_held,
    input mode_e    to,
    input cause_e   cause,
    input logic     update_end,
    input logic     step_end,
    input logic     step_peak,
    input logic     window_empty,
    input logic     start_go,
    input logic     start_empty,
    input logic     arrive,
    input logic     fault_go,
    input fault_e   fault_reason,
    input events_t  events,
    input logic     token_release
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  logic command;
  logic tick;
  logic hold_entered;
  logic hold_left;
  logic reacquire;

  assign command      = valid && kind == OpCommand;
  assign tick         = valid && kind == OpTick;
  assign hold_entered = valid && from != ModeHold && to == ModeHold;
  assign hold_left    = valid && from == ModeHold && to != ModeHold;
  assign reacquire    = valid && update_end && events[EvReacquire];

  // ===========================================================================
  // Commands
  // ===========================================================================

  c_wlock_enable_off: cover property (command && cmd == CmdEnable && from == ModeOff &&
                                      to == ModeQueued);
  c_wlock_enable_manual: cover property (command && cmd == CmdEnable && from == ModeManual &&
                                         to == ModeQueued);
  c_wlock_enable_move_off: cover property (command && cmd == CmdEnable && from == ModeMove &&
                                           from_asker == ModeOff && to == ModeQueued);
  c_wlock_enable_move_manual: cover property (command && cmd == CmdEnable && from == ModeMove &&
                                              from_asker == ModeManual && to == ModeQueued);
  c_wlock_enable_held: cover property (command && cmd == CmdEnable && to == ModeHold);

  c_wlock_disable_queued: cover property (command && cmd == CmdDisable && from == ModeQueued);
  c_wlock_disable_move: cover property (command && cmd == CmdDisable && from == ModeMove);
  c_wlock_disable_sweep: cover property (command && cmd == CmdDisable && from == ModeSweep);
  c_wlock_disable_locking: cover property (command && cmd == CmdDisable && from == ModeLocking);
  c_wlock_disable_locked: cover property (command && cmd == CmdDisable && from == ModeLocked);
  c_wlock_disable_hold: cover property (command && cmd == CmdDisable && from == ModeHold);
  c_wlock_disable_manual: cover property (command && cmd == CmdDisable && from == ModeManual);
  c_wlock_disable_fault: cover property (command && cmd == CmdDisable && from == ModeFault);
  c_wlock_disable_at_park: cover property (command && cmd == CmdDisable && from != ModeOff &&
                                           to == ModeOff);

  c_wlock_hold_cmd_off: cover property (command && cmd == CmdHold && !command_held &&
                                        from == ModeOff);
  c_wlock_hold_cmd_queued: cover property (command && cmd == CmdHold && !command_held &&
                                           from == ModeQueued);
  c_wlock_hold_cmd_move: cover property (command && cmd == CmdHold && !command_held &&
                                         from == ModeMove);
  c_wlock_hold_cmd_sweep: cover property (command && cmd == CmdHold && !command_held &&
                                          from == ModeSweep);
  c_wlock_hold_cmd_locking: cover property (command && cmd == CmdHold && !command_held &&
                                            from == ModeLocking);
  c_wlock_hold_cmd_locked: cover property (command && cmd == CmdHold && !command_held &&
                                           from == ModeLocked);
  c_wlock_hold_cmd_hold: cover property (command && cmd == CmdHold && !command_held &&
                                         from == ModeHold);
  c_wlock_hold_cmd_manual: cover property (command && cmd == CmdHold && !command_held &&
                                           from == ModeManual);
  c_wlock_hold_cmd_fault: cover property (command && cmd == CmdHold && !command_held &&
                                          from == ModeFault);

  c_wlock_release_leaves: cover property (command && cmd == CmdRelease && from == ModeHold &&
                                          to != ModeHold);
  c_wlock_release_stays: cover property (command && cmd == CmdRelease && command_held &&
                                         from == ModeHold && to == ModeHold);
  c_wlock_release_off: cover property (command && cmd == CmdRelease && command_held &&
                                       from == ModeOff);
  c_wlock_release_move: cover property (command && cmd == CmdRelease && command_held &&
                                        from == ModeMove);
  c_wlock_release_manual: cover property (command && cmd == CmdRelease && command_held &&
                                          from == ModeManual);
  c_wlock_release_fault: cover property (command && cmd == CmdRelease && command_held &&
                                         from == ModeFault);

  c_wlock_manual_off: cover property (command && cmd == CmdManual && from == ModeOff);
  c_wlock_manual_queued: cover property (command && cmd == CmdManual && from == ModeQueued);
  c_wlock_manual_move: cover property (command && cmd == CmdManual && from == ModeMove);
  c_wlock_manual_sweep: cover property (command && cmd == CmdManual && from == ModeSweep);
  c_wlock_manual_locking: cover property (command && cmd == CmdManual && from == ModeLocking);
  c_wlock_manual_locked: cover property (command && cmd == CmdManual && from == ModeLocked);
  c_wlock_manual_manual: cover property (command && cmd == CmdManual && from == ModeManual);
  c_wlock_manual_fault: cover property (command && cmd == CmdManual && from == ModeFault);
  c_wlock_manual_at_target: cover property (command && cmd == CmdManual && from != ModeManual &&
                                            to == ModeManual);

  c_wlock_restart_fault: cover property (command && cmd == CmdRestart && from == ModeFault);
  c_wlock_command_ignored_in_hold: cover property (command &&
                                                   cmd inside {CmdEnable, CmdManual, CmdRestart} &&
                                                   from == ModeHold);

  // ===========================================================================
  // Grants and moves
  // ===========================================================================

  c_wlock_grant_move: cover property (tick && grant_taken && to == ModeMove);
  c_wlock_grant_at_start: cover property (tick && grant_taken && to == ModeSweep);
  c_wlock_grant_unused: cover property (tick && grant && !grant_taken);
  c_wlock_move_step: cover property (tick && !hold_change && from == ModeMove && to == ModeMove);
  c_wlock_arrive_sweep: cover property (tick && arrive && from == ModeMove && to == ModeSweep);
  c_wlock_arrive_locking: cover property (tick && arrive && from == ModeMove && to == ModeLocking);
  c_wlock_arrive_manual: cover property (tick && arrive && from == ModeMove && to == ModeManual);
  c_wlock_arrive_off: cover property (tick && arrive && from == ModeMove && to == ModeOff);
  c_wlock_token_leaves_path: cover property (valid && token_held && token_release);

  // ===========================================================================
  // Sweep and update ends
  // ===========================================================================

  c_wlock_sweep_step: cover property (valid && step_end && to == ModeSweep);
  c_wlock_sweep_new_peak: cover property (valid && step_end && step_peak);
  c_wlock_sweep_peak_move: cover property (valid && step_end && to == ModeMove);
  c_wlock_sweep_peak_at_bias: cover property (valid && step_end && to == ModeLocking);
  c_wlock_sweep_fail_queued: cover property (valid && step_end && to == ModeQueued);
  c_wlock_sweep_fail_fault: cover property (valid && step_end && to == ModeFault);

  c_wlock_update_next_locking: cover property (valid && update_end && from == ModeLocking &&
                                               to == ModeLocking);
  c_wlock_update_next_locked: cover property (valid && update_end && from == ModeLocked &&
                                              to == ModeLocked);
  c_wlock_lock: cover property (valid && update_end && from == ModeLocking && to == ModeLocked);
  c_wlock_unlock: cover property (valid && update_end && from == ModeLocked && to == ModeLocking);
  c_wlock_reacq_loss_locking: cover property (reacquire && from == ModeLocking &&
                                              cause == CauseLoss);
  c_wlock_reacq_loss_locked: cover property (reacquire && from == ModeLocked && cause == CauseLoss);
  c_wlock_reacq_rail_locking: cover property (reacquire && from == ModeLocking &&
                                              cause == CauseRail);
  c_wlock_reacq_rail_locked: cover property (reacquire && from == ModeLocked && cause == CauseRail);
  c_wlock_reacq_queued: cover property (reacquire && to == ModeQueued);

  // ===========================================================================
  // Faults
  // ===========================================================================

  c_wlock_fault_no_peak: cover property (valid && fault_go && fault_reason == FaultNoPeak);
  c_wlock_fault_signal_reacq: cover property (reacquire && fault_go && fault_reason == FaultSignal);
  c_wlock_fault_signal_sweep: cover property (valid && step_end && fault_go &&
                                              fault_reason == FaultSignal);
  c_wlock_fault_rail_reacq: cover property (reacquire && fault_go && fault_reason == FaultRail);
  c_wlock_fault_rail_sweep: cover property (valid && step_end && fault_go &&
                                            fault_reason == FaultRail);
  c_wlock_fault_adc_sweep: cover property (valid && fault_go && fault_reason == FaultAdc &&
                                           from == ModeSweep);
  c_wlock_fault_adc_locking: cover property (valid && fault_go && fault_reason == FaultAdc &&
                                             from == ModeLocking);
  c_wlock_fault_adc_locked: cover property (valid && fault_go && fault_reason == FaultAdc &&
                                            from == ModeLocked);

  // Window empty at the servo or at an update start
  c_wlock_window_empty_update_end: cover property (valid && update_end && window_empty);
  c_wlock_window_empty_next_update: cover property (valid && update_end && !window_empty &&
                                                    start_go && start_empty);
  c_wlock_window_empty_arrival: cover property (valid && arrive && start_go && start_empty);
  c_wlock_window_empty_resume: cover property (hold_left && start_go && start_empty);

  // ===========================================================================
  // Hold
  // ===========================================================================

  c_wlock_hold_enter_queued: cover property (hold_entered && from == ModeQueued);
  c_wlock_hold_enter_sweep: cover property (hold_entered && from == ModeSweep);
  c_wlock_hold_enter_locking: cover property (hold_entered && from == ModeLocking);
  c_wlock_hold_enter_locked: cover property (hold_entered && from == ModeLocked);
  c_wlock_hold_enter_move_sweep: cover property (hold_entered && from == ModeMove &&
                                                 from_asker == ModeSweep);
  c_wlock_hold_enter_move_locking: cover property (hold_entered && from == ModeMove &&
                                                   from_asker == ModeLocking);
  c_wlock_hold_enter_move_manual: cover property (hold_entered && from == ModeMove &&
                                                  from_asker == ModeManual);
  c_wlock_hold_enter_by_input: cover property (hold_entered && tick && hold_change);
  c_wlock_hold_leave_queued: cover property (hold_left && to == ModeQueued);
  c_wlock_hold_leave_move: cover property (hold_left && to == ModeMove);
  c_wlock_hold_leave_locking: cover property (hold_left && to == ModeLocking);
  c_wlock_hold_leave_by_input: cover property (hold_left && tick && hold_change);
  c_wlock_hold_taken_idle: cover property (tick && hold_change &&
                                           from inside {ModeOff, ModeManual, ModeFault});

endmodule

bind mpsn_wlock_mode mpsn_cover_wlock_mode u_cover_wlock_mode (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .valid        (valid_i),
    .kind         (kind_i),
    .cmd          (cmd_i),
    .hold_change  (hold_change),
    .grant        (tick && grant_i),
    .grant_taken  (grant_taken),
    .from         (now.mode),
    .from_asker   (now.asker),
    .command_held (now.hold_cmd),
    .token_held   (now.token),
    .to           (state.mode),
    .cause        (state.cause),
    .update_end   (kind_i == OpSample && flags_i.good && flags_i.update_end &&
                   now.mode inside {ModeLocking, ModeLocked}),
    .step_end     (kind_i == OpSample && flags_i.good && flags_i.step_end && now.mode == ModeSweep),
    .step_peak    (step_peak),
    .window_empty (servo_i.window_empty),
    .start_go     (start_go),
    .start_empty  (start_empty),
    .arrive       (arrive),
    .fault_go     (fault_go),
    .fault_reason (fault_reason),
    .events       (events),
    .token_release(token_release)
);
