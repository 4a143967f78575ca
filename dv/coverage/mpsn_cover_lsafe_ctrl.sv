// =============================================================================
// mpsn_cover_lsafe_ctrl.sv : Cover points of the laser control
// =============================================================================

module mpsn_cover_lsafe_ctrl
  import mpsn_lsafe_pkg::*;
#(
    parameter int unsigned NumLasers = 16
) (
    input logic     clk_i,
    input logic     rst_ni,
    input state_e   state        [NumLasers],
    input causes_t  causes       [NumLasers],
    input scope_e   scope        [NumLasers],
    input group_t   group        [NumLasers],
    input logic     cmd_valid,
    input laser_t   cmd_laser,
    input cmd_e     cmd_code,
    input globals_t global_latched,
    input globals_t global_rise,
    input logic     clear_global
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // ===========================================================================
  // Last cycle
  // ===========================================================================

  state_e               state_q        [NumLasers];
  causes_t              causes_q       [NumLasers];
  logic [NumLasers-1:0] group_source_q;
  logic                 all_source_q;
  logic [NumLasers-1:0] command_q;
  cmd_e                 code_q;
  globals_t             global_q;
  logic [NumLasers-1:0] group_source;
  logic                 all_source;

  // Lasers held by a hold source of scope GROUP, and the array held by one
  // of scope ALL, from the registered state
  always_comb begin
    all_source = 1'b0;
    for (int s = 0; s < NumLasers; s++) begin
      if (state[s] == StateFault && causes[s] != '0 && !causes[s].group &&
          scope[s] == ScopeAll) begin
        all_source = 1'b1;
      end
    end
    for (int n = 0; n < NumLasers; n++) begin
      group_source[n] = 1'b0;
      for (int s = 0; s < NumLasers; s++) begin
        if (state[s] == StateFault && causes[s] != '0 && !causes[s].group &&
            scope[s] == ScopeGroup && group[s] == group[n]) begin
          group_source[n] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_source_q <= '0;
      all_source_q   <= 1'b0;
      command_q      <= '0;
      code_q         <= CmdNone;
      global_q       <= '0;
      for (int n = 0; n < NumLasers; n++) begin
        state_q[n]  <= StateOff;
        causes_q[n] <= '0;
      end
    end else begin
      group_source_q <= group_source;
      all_source_q   <= all_source;
      code_q         <= cmd_code;
      global_q       <= global_latched;
      for (int n = 0; n < NumLasers; n++) begin
        state_q[n]   <= state[n];
        causes_q[n]  <= causes[n];
        command_q[n] <= cmd_valid && (32'(cmd_laser) == n);
      end
    end
  end

  // ===========================================================================
  // Events of the last edge, any laser
  // ===========================================================================

  logic [3:0][3:0]      moved;
  causes_t              latched;
  logic                 group_spread;
  logic                 all_spread;
  logic                 command_and_cause;
  logic                 clear_and_cause;
  logic                 enable_and_global;
  logic [NumLasers-1:0] new_cause;

  always_comb begin
    moved             = '0;
    latched           = '0;
    group_spread      = 1'b0;
    all_spread        = 1'b0;
    command_and_cause = 1'b0;
    clear_and_cause   = 1'b0;
    enable_and_global = 1'b0;
    for (int n = 0; n < NumLasers; n++) begin
      moved[state_q[n]][state[n]] = moved[state_q[n]][state[n]] || (state_q[n] != state[n]);
      latched |= causes[n] & ~causes_q[n];
      new_cause[n] = ((causes[n] & ~causes_q[n]) != '0) ||
          (command_q[n] && code_q == CmdClear && state_q[n] == StateFault &&
           state[n] == StateFault);
      if (causes[n].group && !causes_q[n].group) begin
        group_spread |= group_source_q[n];
        all_spread   |= all_source_q;
      end
      if (command_q[n] && code_q != CmdTest && new_cause[n]) begin
        command_and_cause = 1'b1;
      end
      if (command_q[n] && code_q == CmdClear && state_q[n] == StateFault &&
          state[n] == StateFault) begin
        clear_and_cause = 1'b1;
      end
      if (command_q[n] && code_q == CmdEnable && state_q[n] == StateOff &&
          (global_latched & ~global_q) != '0 && state[n] == StateFault) begin
        enable_and_global = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Cover points
  // ===========================================================================

  // State transitions
  c_lsafe_off_to_starting :
  cover property (moved[StateOff][StateStarting]);
  c_lsafe_starting_to_on :
  cover property (moved[StateStarting][StateOn]);
  c_lsafe_starting_to_off :
  cover property (moved[StateStarting][StateOff]);
  c_lsafe_on_to_off :
  cover property (moved[StateOn][StateOff]);
  c_lsafe_off_to_fault :
  cover property (moved[StateOff][StateFault]);
  c_lsafe_starting_to_fault :
  cover property (moved[StateStarting][StateFault]);
  c_lsafe_on_to_fault :
  cover property (moved[StateOn][StateFault]);
  c_lsafe_fault_to_off :
  cover property (moved[StateFault][StateOff]);

  // Causes latching
  c_lsafe_cause_over_power :
  cover property (latched.over_power);
  c_lsafe_cause_over_current :
  cover property (latched.over_current);
  c_lsafe_cause_under_power :
  cover property (latched.under_power);
  c_lsafe_cause_trip :
  cover property (latched.trip);
  c_lsafe_cause_no_sample :
  cover property (latched.no_sample);
  c_lsafe_cause_config :
  cover property (latched.config_fault);
  c_lsafe_cause_test :
  cover property (latched.test);
  c_lsafe_cause_group :
  cover property (latched.group);
  c_lsafe_cause_global :
  cover property (latched.global_fault);

  // Spread by scope
  c_lsafe_spread_group :
  cover property (group_spread);
  c_lsafe_spread_all :
  cover property (all_spread);

  // Global faults and their clear
  c_lsafe_global_interlock :
  cover property (global_rise.interlock);
  c_lsafe_global_clock :
  cover property (global_rise.clock);
  c_lsafe_global_ref_clock :
  cover property (global_rise.ref_clock);
  c_lsafe_clear_global :
  cover property (clear_global);

  // Meetings at one edge
  c_lsafe_command_and_cause :
  cover property (command_and_cause);
  c_lsafe_clear_at_new_cause :
  cover property (clear_and_cause);
  c_lsafe_enable_at_global_rise :
  cover property (enable_and_global);

endmodule

bind mpsn_lsafe_ctrl mpsn_cover_lsafe_ctrl #(
    .NumLasers(NumLasers)
) u_cover_lsafe_ctrl (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .state         (state_o),
    .causes        (causes_o),
    .scope         (scope_o),
    .group         (group_o),
    .cmd_valid     (cmd_valid_i),
    .cmd_laser     (cmd_laser_i),
    .cmd_code      (cmd_code_i),
    .global_latched(global_o),
    .global_rise   (global_rise_o),
    .clear_global  (clear_global_i)
);
