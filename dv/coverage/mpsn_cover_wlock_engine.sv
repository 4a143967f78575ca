// =============================================================================
// mpsn_cover_wlock_engine.sv : Cover points of the lock engine
// =============================================================================

module mpsn_cover_wlock_engine
  import mpsn_wlock_pkg::*;
#(
    parameter int unsigned NumChannels = 32
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    // Admission
    input logic                        ev_valid,
    input logic                        ev_ready,
    input logic                        host_valid,
    input logic                        init_done,
    input logic                        admit,
    input chan_t                       admit_chan,
    input op_kind_e                    admit_kind,
    // Stage S1
    input logic                        s1_valid,
    input op_kind_e                    s1_kind,
    input chan_ctx_t                   s1_ctx,
    input profile_t  [NumProfiles-1:0] profiles,
    // Write-back
    input logic                        wb_valid,
    input chan_t                       wb_chan,
    input chan_ctx_t                   wb_ctx
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  function automatic logic in_update(chan_ctx_t ctx);
    return ctx.st.mode inside {ModeLocking, ModeLocked} &&
        (ctx.st.phase_samples != '0 || ctx.st.period != '0 || ctx.st.minus);
  endfunction

  // ===========================================================================
  // Admission
  // ===========================================================================

  logic  admit_q;
  logic  wb_valid_q;
  chan_t wb_chan_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      admit_q    <= 1'b0;
      wb_valid_q <= 1'b0;
      wb_chan_q  <= '0;
    end else begin
      admit_q    <= admit;
      wb_valid_q <= wb_valid;
      wb_chan_q  <= wb_chan;
    end
  end

  c_wlock_admit_sample :
  cover property (admit && admit_kind == OpSample);
  c_wlock_admit_missing :
  cover property (admit && admit_kind == OpMissing);
  c_wlock_admit_tick :
  cover property (admit && admit_kind == OpTick);
  c_wlock_admit_read :
  cover property (admit && admit_kind == OpRead);
  c_wlock_admit_write :
  cover property (admit && admit_kind == OpWrite);
  c_wlock_admit_command :
  cover property (admit && admit_kind == OpCommand);
  c_wlock_admit_back_to_back :
  cover property (admit && admit_q);
  c_wlock_admit_after_wb :
  cover property (admit && wb_valid_q && admit_chan == wb_chan_q);
  c_wlock_event_waits_channel :
  cover property (ev_valid && init_done && !ev_ready);
  c_wlock_window_behind_events :
  cover property (host_valid && ev_valid && init_done);
  c_wlock_init_done :
  cover property (init_done && !$past(init_done));

  // ===========================================================================
  // Writes during an update
  // ===========================================================================

  c_wlock_cfg_write_mid_update :
  cover property (s1_valid && s1_kind == OpWrite && in_update(s1_ctx));

  // Each channel's update state and profile as last written back, so that a
  // profile change can be matched with the channels in mid-update using it
  logic         [NumChannels-1:0] updating_q;
  profile_sel_t [NumChannels-1:0] profile_sel_q;
  profile_t     [NumProfiles-1:0] profiles_q;
  logic                           profile_mid_update;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      updating_q    <= '0;
      profile_sel_q <= '0;
      profiles_q    <= '0;
    end else begin
      profiles_q <= profiles;
      for (int c = 0; c < NumChannels; c++) begin
        if (wb_valid && wb_chan == chan_t'(c)) begin
          updating_q[c]    <= in_update(wb_ctx);
          profile_sel_q[c] <= wb_ctx.cfg.profile;
        end
      end
    end
  end

  always_comb begin
    profile_mid_update = 1'b0;
    for (int c = 0; c < NumChannels; c++) begin
      if (updating_q[c] && profiles[profile_sel_q[c]] != profiles_q[profile_sel_q[c]]) begin
        profile_mid_update = 1'b1;
      end
    end
  end

  c_wlock_profile_write_mid_update :
  cover property (profile_mid_update);

endmodule

bind mpsn_wlock_engine mpsn_cover_wlock_engine #(
    .NumChannels(NumChannels)
) u_cover_wlock_engine (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .ev_valid  (ev_valid_i),
    .ev_ready  (ev_ready_o),
    .host_valid(host_valid_i),
    .init_done (init_done_q),
    .admit     (admit),
    .admit_chan(admit_chan),
    .admit_kind(admit_op.kind),
    .s1_valid  (s1_valid_q),
    .s1_kind   (s1_op_q.kind),
    .s1_ctx    (ram_ctx),
    .profiles  (profiles_i),
    .wb_valid  (mode_valid),
    .wb_chan   (mode_chan),
    .wb_ctx    (mode_ctx)
);
