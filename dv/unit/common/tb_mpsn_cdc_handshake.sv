// =============================================================================
// tb_mpsn_cdc_handshake.sv : Random traffic and reset test of the crossing
// =============================================================================

// One crossing with its own two clocks, random traffic and resets of each side
module tb_mpsn_cdc_handshake_harness #(
    parameter realtime     SrcHalf   = 1.111,
    parameter realtime     DstHalf   = 4.444,
    parameter int unsigned Transfers = 2000,
    parameter string       Name      = "crossing"
) (
    output logic done_o,
    output int   errors_o
);

  localparam int unsigned Width = 32;
  localparam int unsigned MaxIds = 65536;

  // States of a request in the model
  localparam int unsigned Unused = 0;
  localparam int unsigned Outstanding = 1;
  localparam int unsigned Orphan = 2;
  localparam int unsigned Answered = 3;
  localparam int unsigned Aborted = 4;

  // Cycles a reset takes to reach the other side
  localparam int unsigned ResetReach = 4;

  logic             src_clk;
  logic             dst_clk;
  logic             src_rst_n;
  logic             dst_rst_n;
  logic             req_valid;
  logic             req_ready;
  logic [Width-1:0] req_data;
  logic             rsp_valid;
  logic             rsp_reset;
  logic [Width-1:0] rsp_data;
  logic             dst_in_reset;
  logic             dst_req_valid;
  logic [Width-1:0] dst_req_data;
  logic             dst_rsp_valid;
  logic [Width-1:0] dst_rsp_data;
  logic             src_in_reset;

  mpsn_cdc_handshake #(
      .ReqWidth(Width),
      .RspWidth(Width)
  ) u_dut (
      .src_clk_i      (src_clk),
      .src_rst_ni     (src_rst_n),
      .req_valid_i    (req_valid),
      .req_ready_o    (req_ready),
      .req_data_i     (req_data),
      .rsp_valid_o    (rsp_valid),
      .rsp_reset_o    (rsp_reset),
      .rsp_data_o     (rsp_data),
      .dst_in_reset_o (dst_in_reset),
      .dst_clk_i      (dst_clk),
      .dst_rst_ni     (dst_rst_n),
      .dst_req_valid_o(dst_req_valid),
      .dst_req_data_o (dst_req_data),
      .dst_rsp_valid_i(dst_rsp_valid),
      .dst_rsp_data_i (dst_rsp_data),
      .src_in_reset_o (src_in_reset)
  );

  // ===========================================================================
  // Clocks
  // ===========================================================================

  initial begin
    src_clk = 1'b0;
    forever #(SrcHalf) src_clk = !src_clk;
  end

  initial begin
    dst_clk = 1'b0;
    #(DstHalf / 3.0);
    forever #(DstHalf) dst_clk = !dst_clk;
  end

  // ===========================================================================
  // Model
  // ===========================================================================

  // Request words carry their identifier in the upper half
  function automatic logic [Width-1:0] answer_of(logic [Width-1:0] request);
    return {~request[15:0], request[31:16]} ^ 32'h5A5A_0F0F;
  endfunction

  function automatic int unsigned id_of(logic [Width-1:0] word);
    return int'(word[31:16]);
  endfunction

  int unsigned             state           [MaxIds];
  int unsigned             executed        [MaxIds];
  bit                      caught          [MaxIds];
  logic        [Width-1:0] request_of      [MaxIds];
  int                      outstanding;
  int                      last_executed;
  int unsigned             next_id;
  int                      errors;
  bit                      accepted;

  // Coverage of the run
  int unsigned             answers;
  int unsigned             aborts;
  int unsigned             orphans;
  int unsigned             src_resets;
  int unsigned             dst_resets;
  int unsigned             first_cycle_src;
  int unsigned             first_cycle_dst;

  function automatic void fail(string text);
    errors++;
    $error("[%0t] %s: %s", $time, Name, text);
  endfunction

  // ===========================================================================
  // Source monitor
  // ===========================================================================

  int unsigned dst_reset_age;

  always @(posedge src_clk) begin
    dst_reset_age <= dst_rst_n ? 0 : dst_reset_age + 1;

    if (!src_rst_n) begin
      if (req_ready) begin
        fail("ready while the source is in reset");
      end
    end else begin
      if (dst_reset_age > ResetReach && !dst_in_reset) begin
        fail("destination reset not reported");
      end
      if (rsp_valid && rsp_reset) begin
        fail("response and reset end together");
      end
      if (rsp_valid || rsp_reset) begin
        if (outstanding < 0) begin
          fail("response with nothing outstanding");
        end else if (rsp_valid) begin
          if (rsp_data !== answer_of(request_of[outstanding])) begin
            fail($sformatf(
                 "request %0d answered %h, expected %h",
                 outstanding,
                 rsp_data,
                 answer_of(
                     request_of[outstanding]
                 )
                 ));
          end
          if (executed[outstanding] != 1) begin
            fail($sformatf(
                 "request %0d answered after %0d executions", outstanding, executed[outstanding]));
          end
          state[outstanding] = Answered;
          answers++;
          outstanding = -1;
        end else begin
          if (executed[outstanding] != 0) begin
            fail($sformatf("request %0d ended by reset but executed", outstanding));
          end
          state[outstanding] = Aborted;
          aborts++;
          outstanding = -1;
        end
      end
      if (req_valid && req_ready) begin
        if (outstanding >= 0) begin
          fail("accepted while a transfer is outstanding");
        end
        if (dst_reset_age > ResetReach) begin
          fail("accepted while the destination is in reset");
        end
        state[id_of(req_data)] = Outstanding;
        request_of[id_of(req_data)] = req_data;
        outstanding = id_of(req_data);
        accepted = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Destination monitor
  // ===========================================================================

  int unsigned src_reset_age;
  bit          shown;

  always @(posedge dst_clk) begin
    int unsigned id;
    src_reset_age <= src_rst_n ? 0 : src_reset_age + 1;
    id = id_of(dst_req_data);

    if (dst_rst_n) begin
      if (src_reset_age > ResetReach && !src_in_reset) begin
        fail("source reset not reported");
      end
      if (dst_req_valid && !shown) begin
        if (src_reset_age > ResetReach) begin
          fail("request shown while the source is in reset");
        end
        if (state[id] != Outstanding && state[id] != Orphan) begin
          fail($sformatf("request %0d shown in state %0d", id, state[id]));
        end
        if (executed[id] != 0 || int'(id) <= last_executed) begin
          fail($sformatf("request %0d shown again after %0d", id, last_executed));
        end
        if (dst_req_data !== request_of[id]) begin
          fail($sformatf("request %0d shown as %h", id, dst_req_data));
        end
      end
      if (dst_req_valid && dst_rsp_valid) begin
        if (caught[id]) begin
          fail($sformatf("request %0d executed after a destination reset caught it", id));
        end
        executed[id]++;
        last_executed = int'(id);
      end
    end
    shown = dst_req_valid && !(dst_rsp_valid && dst_rst_n);
  end

  // ===========================================================================
  // Source driver
  // ===========================================================================

  bit          stop;
  bit          force_request;
  int unsigned request_percent;

  task automatic new_request();
    req_valid = 1'b1;
    req_data  = {16'(next_id), 16'($urandom())};
    next_id++;
  endtask

  always @(negedge src_clk) begin
    if (!src_rst_n) begin
      req_valid = 1'b0;
    end else if (!req_valid || accepted) begin
      req_valid = 1'b0;
      if (!stop && next_id < Transfers && (force_request || $urandom_range(
              99
          ) < request_percent)) begin
        new_request();
      end
    end
    accepted      = 1'b0;
    force_request = 1'b0;
  end

  // ===========================================================================
  // Destination responder
  // ===========================================================================

  int unsigned wait_cycles;
  bit          answer_now;

  always @(negedge dst_clk) begin
    if (!dst_rst_n) begin
      dst_rsp_valid = 1'b0;
    end else if (dst_req_valid) begin
      if (!shown || dst_rsp_valid) begin
        wait_cycles = answer_now ? 0 : $urandom_range(6);
      end
      answer_now    = 1'b0;
      dst_rsp_valid = (wait_cycles == 0);
      dst_rsp_data  = answer_of(dst_req_data);
      if (wait_cycles > 0) begin
        wait_cycles--;
      end
    end else begin
      dst_rsp_valid = 1'b0;
    end
  end

  // ===========================================================================
  // Resets
  // ===========================================================================

  // Half of the resets come just after a request is accepted, so that the
  // request reaches the destination while the source is still in reset
  task automatic reset_source();
    if ($urandom_range(1)) begin
      #($urandom_range(900, 100) * SrcHalf / 500.0);
    end else begin
      fork
        @(posedge src_clk iff (src_rst_n && req_valid && req_ready));
        repeat (200) @(posedge src_clk);
      join_any
      disable fork;
      #($urandom_range(10, 1) / 10.0);
    end
    src_rst_n = 1'b0;
    if (outstanding >= 0) begin
      state[outstanding] = Orphan;
      orphans++;
    end
    outstanding = -1;
    src_resets++;
    repeat ($urandom_range(12, 2)) @(negedge src_clk);

    // A new request in the first cycle out of reset
    src_rst_n = 1'b1;
    new_request();
    first_cycle_src++;
  endtask

  // Half of the resets catch a request that waits for its answer
  task automatic reset_destination();
    if ($urandom_range(1)) begin
      #($urandom_range(900, 100) * DstHalf / 500.0);
    end else begin
      fork
        @(posedge dst_clk iff (dst_rst_n && dst_req_valid && !dst_rsp_valid));
        repeat (200) @(posedge dst_clk);
      join_any
      disable fork;
      #($urandom_range(10, 1) / 10.0);
    end
    dst_rst_n     = 1'b0;
    dst_rsp_valid = 1'b0;
    if (shown) begin
      caught[id_of(dst_req_data)] = 1'b1;
    end
    dst_resets++;
    repeat ($urandom_range(12, 2)) @(negedge dst_clk);

    // The responder answers at once, and the source offers a request in its
    // first cycle
    dst_rst_n     = 1'b1;
    answer_now    = 1'b1;
    force_request = 1'b1;
    first_cycle_dst++;
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    foreach (state[i]) begin
      state[i]    = Unused;
      executed[i] = 0;
      caught[i]   = 1'b0;
    end
    outstanding     = -1;
    last_executed   = -1;
    next_id         = 0;
    errors          = 0;
    accepted        = 1'b0;
    answers         = 0;
    aborts          = 0;
    orphans         = 0;
    src_resets      = 0;
    dst_resets      = 0;
    first_cycle_src = 0;
    first_cycle_dst = 0;
    dst_reset_age   = 0;
    src_reset_age   = 0;
    shown           = 1'b0;
    stop            = 1'b0;
    force_request   = 1'b0;
    answer_now      = 1'b0;
    wait_cycles     = 0;
    request_percent = 70;
    done_o          = 1'b0;
    req_valid       = 1'b0;
    req_data        = '0;
    dst_rsp_valid   = 1'b0;
    dst_rsp_data    = '0;
    src_rst_n       = 1'b1;
    dst_rst_n       = 1'b1;

    // Power-on reset, asserted after time 0 so that every flop sees the edge
    #0.1;
    src_rst_n = 1'b0;
    dst_rst_n = 1'b0;
    repeat (3) @(negedge src_clk);
    repeat (3) @(negedge dst_clk);
    src_rst_n = 1'b1;
    dst_rst_n = 1'b1;

    // Traffic with a reset of one side, or rarely both, every few transfers
    while (next_id < Transfers) begin
      repeat ($urandom_range(400, 60)) @(posedge src_clk);
      request_percent = $urandom_range(100, 30);
      case ($urandom_range(
          9
      ))
        0, 1, 2, 3: reset_source();
        4, 5, 6, 7: reset_destination();
        default: begin
          fork
            reset_source();
            reset_destination();
          join
        end
      endcase
    end

    // Drain
    stop = 1'b1;
    fork
      begin
        wait (outstanding < 0 && !req_valid && req_ready);
        repeat (20) @(posedge dst_clk);
      end
      begin
        repeat (5000) @(posedge src_clk);
        fail("crossing did not drain");
      end
    join_any
    disable fork;

    // Every request ended once, and only answered requests were executed
    for (int unsigned id = 0; id < next_id; id++) begin
      case (state[id])
        Answered: begin
          if (executed[id] != 1)
            fail($sformatf("request %0d executed %0d times", id, executed[id]));
          if (caught[id]) fail($sformatf("request %0d answered after a reset caught it", id));
        end
        Aborted: if (executed[id] != 0) fail($sformatf("aborted request %0d executed", id));
        Orphan:  if (executed[id] > 1) fail($sformatf("orphan %0d executed twice", id));
        Unused:  ;
        default: fail($sformatf("request %0d never ended", id));
      endcase
    end

    // The run must have reached every case it is meant to test
    if (answers < Transfers / 2 || aborts == 0 || orphans == 0) begin
      fail($sformatf("%0d answers, %0d aborts, %0d orphans", answers, aborts, orphans));
    end
    if (src_resets == 0 || dst_resets == 0 || first_cycle_src != src_resets ||
        first_cycle_dst != dst_resets) begin
      fail($sformatf("%0d source and %0d destination resets", src_resets, dst_resets));
    end
    $display("%s: %0d answers, %0d aborts, %0d orphans, %0d source and %0d destination resets",
             Name, answers, aborts, orphans, src_resets, dst_resets);
    errors_o = errors;
    done_o   = 1'b1;
  end

endmodule

module tb_mpsn_cdc_handshake;

  logic [1:0] done;
  int         errors[2];

  // Core clock to instrument clock, as in the node bridge
  tb_mpsn_cdc_handshake_harness #(
      .SrcHalf(1.111),
      .DstHalf(4.444),
      .Name   ("core to instrument")
  ) u_fast_source (
      .done_o  (done[0]),
      .errors_o(errors[0])
  );

  // Test clock to core clock, as in the TAP path
  tb_mpsn_cdc_handshake_harness #(
      .SrcHalf(10.0),
      .DstHalf(1.111),
      .Name   ("TAP to core")
  ) u_slow_source (
      .done_o  (done[1]),
      .errors_o(errors[1])
  );

  // Time watchdog, far beyond the two runs
  initial begin
    #5ms;
    $display("watchdog expired");
    $display("TEST FAILED");
    $finish;
  end

  initial begin
    int total;
    wait (&done);
    total = errors[0] + errors[1];
    if (total == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("%0d errors", total);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
