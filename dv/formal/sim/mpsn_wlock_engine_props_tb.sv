// =============================================================================
// mpsn_wlock_engine_props_tb.sv : Engine proof properties as concurrent SVA
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_wlock_engine_props_harness
  import mpsn_wlock_pkg::*;
#(
    parameter int unsigned NumChannels = 4,
    parameter int unsigned Cycles      = 20000
) (
    input  logic clk_i,
    output logic done_o,
    output logic good_o
);

  localparam int unsigned WbLatency = 8;
  localparam int unsigned InitW = ChanW + 1;

  logic                       rst_n;
  logic                       ev_valid;
  event_t                     ev;
  logic                       ev_ready;
  logic                       host_valid;
  host_op_t                   host_op;
  logic                       host_ready;
  logic                       host_done;
  word_t                      host_rdata;
  profile_t [NumProfiles-1:0] profiles;
  logic                       init_done;
  logic     [NumChannels-1:0] inflight;
  logic                       cmd_admit;
  chan_t                      cmd_chan;
  logic                       wb_valid;
  chan_t                      wb_chan;
  class_e                     wb_class;
  logic                       wb_token_release;
  logic                       wb_code_valid;
  code_t                      wb_code;
  events_t                    wb_events;
  logic                       wb_locked;

  mpsn_wlock_engine #(
      .NumChannels(NumChannels)
  ) u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .ev_valid_i        (ev_valid),
      .ev_i              (ev),
      .ev_ready_o        (ev_ready),
      .host_valid_i      (host_valid),
      .host_op_i         (host_op),
      .host_ready_o      (host_ready),
      .host_done_o       (host_done),
      .host_rdata_o      (host_rdata),
      .profiles_i        (profiles),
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
  // Stimulus
  // ===========================================================================

  int unsigned ev_bias = 50;
  int unsigned host_bias = 50;

  function automatic event_t random_event();
    event_t e;
    int unsigned pick;
    pick    = $urandom_range(99);
    e.kind  = (pick < 60) ? OpSample : (pick < 80) ? OpMissing : OpTick;
    e.chan  = chan_t'($urandom_range(NumChannels - 1));
    e.hold  = $urandom_range(9) == 0;
    e.grant = $urandom_range(3) == 0;
    e.sample = sample_t'($urandom);
    return e;
  endfunction

  function automatic host_op_t random_host_op();
    host_op_t op;
    int unsigned pick;
    pick = $urandom_range(99);
    op.chan = chan_t'($urandom_range(NumChannels - 1));
    op.wdata = $urandom;
    if (pick < 50) begin
      op.kind      = OpRead;
      op.reg_index = win_reg_e'($urandom_range(15));
    end else if (pick < 85) begin
      op.kind      = OpWrite;
      op.reg_index = win_reg_e'($urandom_range(4));
    end else begin
      op.kind      = OpCommand;
      op.reg_index = WinCommand;
      op.wdata     = word_t'($urandom_range(6, 1));
    end
    return op;
  endfunction

  // The FIFO head and a window operation stay in place until taken
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      ev_valid   <= 1'b0;
      ev         <= '0;
      host_valid <= 1'b0;
      host_op    <= '0;
    end else begin
      if (!ev_valid || ev_ready) begin
        ev_valid <= $urandom_range(99) < ev_bias;
        ev       <= random_event();
      end
      if (!host_valid || host_ready) begin
        host_valid <= $urandom_range(99) < host_bias;
        host_op    <= random_host_op();
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NumProfiles; p++) begin
      profiles[p] = ProfileDefault;
    end
  end

  // ===========================================================================
  // Reference pipeline
  // ===========================================================================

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

  assign ev_taken   = ev_valid && ev_ready;
  assign host_taken = host_valid && host_ready;
  assign taken      = ev_taken || host_taken;
  assign taken_chan = ev_taken ? ev.chan : host_op.chan;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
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

  always_comb begin
    ref_inflight = '0;
    ref_taken    = '0;
    ref_host_taken = '0;
    for (int c = 0; c < NumChannels; c++) begin
      ref_taken[c] = taken && taken_chan == chan_t'(c);
      ref_host_taken[c] = host_taken && host_op.chan == chan_t'(c);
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

  `MPSN_ASSERT(p_one_in_flight, taken |-> !ref_inflight[taken_chan], clk_i, rst_n)
  `MPSN_ASSERT(
      p_wb_latency,
      wb_valid == ref_valid_q[WbLatency] && (!wb_valid || wb_chan == ref_chan_q[WbLatency]), clk_i,
      rst_n)
  `MPSN_ASSERT(p_wb_after_taken, taken |-> ##WbLatency wb_valid && wb_chan == $past(taken_chan,
                                                                                    WbLatency),
               clk_i, rst_n)
  `MPSN_ASSERT(p_inflight, inflight == (ref_inflight | ref_host_taken), clk_i, rst_n)
  `MPSN_ASSERT(p_init_done, init_done == (32'(cycles_q) >= NumChannels), clk_i, rst_n)
  `MPSN_ASSERT(p_admit_after_init, taken |-> init_done, clk_i, rst_n)
  `MPSN_ASSERT(p_host_alone, host_taken |-> !ev_valid, clk_i, rst_n)
  `MPSN_ASSERT(p_ev_taken, ev_valid && init_done |-> ev_ready == !ref_inflight[ev.chan], clk_i,
               rst_n)
  `MPSN_ASSERT(p_host_taken,
               host_valid && !ev_valid && init_done |-> host_ready == !ref_inflight[host_op.chan],
               clk_i, rst_n)
  `MPSN_ASSERT(
      p_command,
      cmd_admit == (host_taken && host_op.kind == OpCommand) && (!cmd_admit || cmd_chan == host_op.chan),
      clk_i, rst_n)
  `MPSN_ASSERT(p_host_done, host_done == (ref_valid_q[WbLatency] && ref_host_q[WbLatency]), clk_i,
               rst_n)

  // ===========================================================================
  // Configuration scoreboard
  // ===========================================================================

  // Writes take effect in admission order, and a read returns the fields
  // written before it, so both are settled at admission.
  typedef struct packed {
    logic  check;
    word_t data;
  } expect_t;

  chan_cfg_t cfg_model         [NumChannels];
  expect_t   expect_q          [          $];
  int        reads_checked = 0;
  int        read_errors = 0;

  function automatic expect_t expected_read(chan_cfg_t cfg, win_reg_e index);
    expect_t e;
    e.check = 1'b1;
    case (index)
      WinCfg:      e.data = {26'b0, cfg.profile, 3'b0, cfg.polarity};
      WinSetpoint: e.data = {16'b0, cfg.setpoint};
      WinWindow:   e.data = {cfg.win_max, cfg.win_min};
      WinSweep:    e.data = {cfg.sweep_stop, cfg.sweep_start};
      WinPark:     e.data = {cfg.manual, cfg.park};
      WinCommand:  e.data = '0;
      default: begin
        e.check = 1'b0;
        e.data  = '0;
      end
    endcase
    return e;
  endfunction

  always @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NumChannels; c++) begin
        cfg_model[c] = CfgDefault;
      end
      expect_q.delete();
    end else begin
      if (host_done) begin
        expect_t e;
        e = expect_q.pop_front();
        if (e.check) begin
          reads_checked++;
          if (host_rdata !== e.data) begin
            read_errors++;
            $error("channels %0d: read 0x%08h, expected 0x%08h", NumChannels, host_rdata, e.data);
          end
        end
      end
      if (host_taken) begin
        chan_cfg_t cfg;
        word_t     data;
        cfg  = cfg_model[host_op.chan];
        data = host_op.wdata;
        if (host_op.kind == OpRead) begin
          expect_q.push_back(expected_read(cfg, host_op.reg_index));
        end else begin
          expect_q.push_back('0);
        end
        if (host_op.kind == OpWrite) begin
          case (host_op.reg_index)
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
            default: begin
            end
          endcase
          cfg_model[host_op.chan] = cfg;
        end
      end
    end
  end

  // ===========================================================================
  // Run
  // ===========================================================================

  int   admissions = 0;
  int   ev_waits = 0;
  int   host_behind = 0;
  int   back_to_back = 0;
  logic taken_q;

  always_ff @(posedge clk_i) begin
    taken_q <= rst_n && taken;
    if (rst_n && taken) begin
      admissions <= admissions + 1;
    end
    if (rst_n && taken && taken_q) begin
      back_to_back <= back_to_back + 1;
    end
    if (rst_n && init_done && ev_valid && !ev_ready) begin
      ev_waits <= ev_waits + 1;
    end
    if (rst_n && host_valid && ev_valid) begin
      host_behind <= host_behind + 1;
    end
  end

  initial begin
    done_o = 1'b0;
    good_o = 1'b0;
    rst_n  = 1'b0;
    repeat (3) @(posedge clk_i);
    @(negedge clk_i);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk_i);
      // Event load from none to a FIFO that is never empty
      if (cycle % 500 == 0) begin
        case ($urandom_range(
            5
        ))
          0:       ev_bias = 0;
          1:       ev_bias = 2;
          2:       ev_bias = 10;
          3:       ev_bias = 30;
          4:       ev_bias = 60;
          default: ev_bias = 100;
        endcase
        host_bias = $urandom_range(90, 10);
      end

      // Reset held across a rising edge, now and then
      if ($urandom_range(4999) == 0) begin
        rst_n = 1'b0;
        @(posedge clk_i);
        @(negedge clk_i);
        rst_n = 1'b1;
      end
    end

    $display(
        "channels %0d: %0d admissions, %0d back to back, %0d event waits, %0d host waits, %0d reads checked",
        NumChannels, admissions, back_to_back, ev_waits, host_behind, reads_checked);
    good_o = admissions > Cycles / 12 && reads_checked > Cycles / 200 && host_behind > 100 &&
        ev_waits > 100 && read_errors == 0 && (NumChannels == 1 || back_to_back > Cycles / 40);
    done_o = 1'b1;
  end

endmodule

module mpsn_wlock_engine_props_tb;

  logic       clk;
  logic [2:0] done;
  logic [2:0] good;

  initial begin
    clk = 1'b0;
    forever #1.111 clk = !clk;
  end

  mpsn_wlock_engine_props_harness #(
      .NumChannels(1)
  ) u_chan1 (
      .clk_i (clk),
      .done_o(done[0]),
      .good_o(good[0])
  );

  mpsn_wlock_engine_props_harness #(
      .NumChannels(4)
  ) u_chan4 (
      .clk_i (clk),
      .done_o(done[1]),
      .good_o(good[1])
  );

  mpsn_wlock_engine_props_harness #(
      .NumChannels(32)
  ) u_chan32 (
      .clk_i (clk),
      .done_o(done[2]),
      .good_o(good[2])
  );

  // Cycle watchdog
  initial begin
    repeat (100000) @(posedge clk);
    $display("watchdog expired");
    $display("TEST FAILED");
    $finish;
  end

  initial begin
    wait (&done);
    if (&good) begin
      $display("TEST PASSED");
    end else begin
      $display("too little traffic or a wrong read");
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
