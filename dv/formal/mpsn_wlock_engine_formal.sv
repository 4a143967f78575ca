// =============================================================================
// mpsn_wlock_engine_formal.sv : Admission proof harness of mpsn_wlock_engine
// =============================================================================

module mpsn_wlock_engine_formal
  import mpsn_wlock_pkg::*;
#(
    parameter int unsigned NumChannels = 4
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       ev_valid_i,
    input event_t                     ev_i,
    input logic                       host_valid_i,
    input host_op_t                   host_op_i,
    input profile_t [NumProfiles-1:0] profiles_i
);

  localparam int unsigned WbLatency = 8;
  localparam int unsigned InitW = ChanW + 1;

  logic                      started_q = 1'b0;

  // ===========================================================================
  // Engine
  // ===========================================================================

  logic                      ev_ready;
  logic                      host_ready;
  logic                      host_done;
  word_t                     host_rdata;
  logic                      init_done;
  logic    [NumChannels-1:0] inflight;
  logic                      cmd_admit;
  chan_t                     cmd_chan;
  logic                      wb_valid;
  chan_t                     wb_chan;
  class_e                    wb_class;
  logic                      wb_token_release;
  logic                      wb_code_valid;
  code_t                     wb_code;
  events_t                   wb_events;
  logic                      wb_locked;

  mpsn_wlock_engine #(
      .NumChannels(NumChannels)
  ) u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .ev_valid_i        (ev_valid_i),
      .ev_i              (ev_i),
      .ev_ready_o        (ev_ready),
      .host_valid_i      (host_valid_i),
      .host_op_i         (host_op_i),
      .host_ready_o      (host_ready),
      .host_done_o       (host_done),
      .host_rdata_o      (host_rdata),
      .profiles_i        (profiles_i),
      .init_done_o       (init_done),
      .inflight_o        (inflight),
      .cmd_admit_o       (cmd_admit),
      .cmd_chan_o        (cmd_chan),
      .wb_valid_o        (wb_valid),
      .wb_chan_o         (wb_chan),
      .wb_class_o        (wb_class),
      .wb_token_release_o(wb_token_release),
      .wb_code_valid_o   (wb_code_valid),
      .wb_code_o         (wb_code),
      .wb_events_o       (wb_events),
      .wb_locked_o       (wb_locked)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================

  // Start in reset, with a reset again at any later cycle. Event channels
  // and kinds are free within the interface, and so are window operations.
  // The FIFO head and a window operation stay in place until taken.
  event_t   ev_q;
  host_op_t host_op_q;
  logic     ev_waiting_q;
  logic     host_waiting_q;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_q           <= '0;
      host_op_q      <= '0;
      ev_waiting_q   <= 1'b0;
      host_waiting_q <= 1'b0;
    end else begin
      ev_q           <= ev_i;
      host_op_q      <= host_op_i;
      ev_waiting_q   <= ev_valid_i && !ev_ready;
      host_waiting_q <= host_valid_i && !host_ready;
    end
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    if (ev_valid_i) begin
      assume (32'(ev_i.chan) < NumChannels);
      assume (ev_i.kind inside {OpSample, OpMissing, OpTick});
    end
    if (host_valid_i) begin
      assume (32'(host_op_i.chan) < NumChannels);
      assume (host_op_i.kind inside {OpRead, OpWrite, OpCommand});
    end
    if (rst_ni && ev_waiting_q) begin
      assume (ev_valid_i && ev_i == ev_q);
    end
    if (rst_ni && host_waiting_q) begin
      assume (host_valid_i && host_op_i == host_op_q);
    end
  end

  // ===========================================================================
  // Reference pipeline
  // ===========================================================================

  // Every admission seen at the ports, shifted for eight cycles
  logic                    ev_taken;
  logic                    host_taken;
  logic                    taken;
  chan_t                   taken_chan;
  logic  [    WbLatency:1] ref_valid_q;
  logic  [    WbLatency:1] ref_host_q;
  chan_t                   ref_chan_q   [WbLatency:1];
  logic  [NumChannels-1:0] ref_inflight;
  logic  [NumChannels-1:0] ref_taken;
  logic  [NumChannels-1:0] ref_host_taken;
  logic  [      InitW-1:0] cycles_q;

  assign ev_taken   = ev_valid_i && ev_ready;
  assign host_taken = host_valid_i && host_ready;
  assign taken      = ev_taken || host_taken;
  assign taken_chan = ev_taken ? ev_i.chan : host_op_i.chan;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_valid_q <= '0;
      ref_host_q  <= '0;
      cycles_q    <= '0;
      for (int s = 1; s <= WbLatency; s++) begin
        ref_chan_q[s] <= '0;
      end
    end else begin
      ref_valid_q[1] <= taken;
      ref_host_q[1]  <= host_taken;
      ref_chan_q[1]  <= taken_chan;
      for (int s = 2; s <= WbLatency; s++) begin
        ref_valid_q[s] <= ref_valid_q[s-1];
        ref_host_q[s]  <= ref_host_q[s-1];
        ref_chan_q[s]  <= ref_chan_q[s-1];
      end
      if (32'(cycles_q) < NumChannels) begin
        cycles_q <= cycles_q + 1'b1;
      end
    end
  end

  // Channels in flight from the admissions of the last eight cycles
  always_comb begin
    ref_inflight = '0;
    ref_taken    = '0;
    ref_host_taken = '0;
    for (int c = 0; c < NumChannels; c++) begin
      ref_taken[c] = taken && taken_chan == chan_t'(c);
      ref_host_taken[c] = host_taken && host_op_i.chan == chan_t'(c);
      for (int s = 1; s <= WbLatency; s++) begin
        if (ref_valid_q[s] && ref_chan_q[s] == chan_t'(c)) begin
          ref_inflight[c] = 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    if (started_q && rst_ni) begin
      p_one_in_flight : assert ((ref_inflight & ref_taken) == '0);
      p_wb_latency :
      assert (wb_valid == ref_valid_q[WbLatency] &&
                             (!wb_valid || wb_chan == ref_chan_q[WbLatency]));
      p_inflight : assert (inflight == (ref_inflight | ref_host_taken));
      p_init_done : assert (init_done == (32'(cycles_q) >= NumChannels));
      p_admit_after_init : assert (!taken || init_done);
      p_host_alone : assert (!host_taken || !ev_valid_i);
      p_ev_taken : assert (!(ev_valid_i && init_done) || ev_ready == !ref_inflight[ev_i.chan]);
      p_host_taken :
      assert (!(host_valid_i && !ev_valid_i && init_done) ||
                             host_ready == !ref_inflight[host_op_i.chan]);
      p_command :
      assert (cmd_admit == (host_taken && host_op_i.kind == OpCommand) &&
                          (!cmd_admit || cmd_chan == host_op_i.chan));
      p_host_done : assert (host_done == (ref_valid_q[WbLatency] && ref_host_q[WbLatency]));
    end
  end

  // Admissions back to back, an event that waited for its channel, a window
  // operation that waited behind the FIFO, and a channel taken again in the
  // cycle after its write-back
  logic ev_waited_q;
  logic host_behind_q;
  logic wb_valid_q;
  chan_t wb_chan_q;
  logic [WbLatency:1] ref_command_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_waited_q   <= 1'b0;
      host_behind_q <= 1'b0;
      wb_valid_q    <= 1'b0;
      wb_chan_q     <= '0;
      ref_command_q <= '0;
    end else begin
      ev_waited_q   <= ev_valid_i && init_done && !ev_ready;
      host_behind_q <= host_valid_i && ev_valid_i;
      wb_valid_q    <= wb_valid;
      wb_chan_q     <= wb_chan;
      ref_command_q <= {ref_command_q[WbLatency-1:1], cmd_admit};
    end
  end

  always_comb begin
    if (started_q && rst_ni) begin
      v_back_to_back : cover (taken && ref_valid_q[1] && taken_chan != ref_chan_q[1]);
      v_event_waited : cover (ev_taken && ev_waited_q);
      v_host_behind : cover (host_taken && host_behind_q);
      v_next_after_wb : cover (taken && wb_valid_q && wb_chan_q == taken_chan);
      v_command_done : cover (host_done && ref_command_q[WbLatency]);
    end
  end

endmodule
