// =============================================================================
// mpsn_tap_tb.sv : TAP host port testbench with a core stand-in
// =============================================================================

`timescale 1ns / 1ps

module mpsn_tap_tb;

  import mpsn_pkg::*;

  localparam realtime CoreHalf = 1.111ns;
  localparam realtime TckHalf = 10ns;
  localparam int WatchdogCycles = 4000000;
  localparam int Slots = 8;
  localparam int QueueCap = 2;
  localparam int RandomRequests = 150;
  localparam int PacketBits = 144;
  localparam logic [31:0] Idcode = 32'h1D50_0001;
  localparam logic [3:0] IrIdcodeCode = 4'b0001;
  localparam logic [3:0] IrPacketCode = 4'b1000;
  localparam logic [3:0] BypassCodes[5] = '{4'b1111, 4'b0000, 4'b0101, 4'b0010, 4'b1001};

  // ===========================================================================
  // Clocks, resets and pins
  // ===========================================================================

  logic clk;
  logic clk_run;
  logic rst_pin_n;
  logic core_rst_n;
  logic tck;
  logic trst_n;
  logic tms;
  logic tdi;
  logic tdo;
  logic tdo_en;

  initial begin
    clk     = 1'b0;
    clk_run = 1'b1;
    forever begin
      #(CoreHalf);
      if (clk_run) begin
        clk = !clk;
      end
    end
  end

  mpsn_rst_sync u_core_rst_sync (
      .clk_i (clk),
      .rst_ni(rst_pin_n),
      .rst_no(core_rst_n)
  );

  logic                     req_valid;
  host_req_t                req;
  logic      [NumRings-1:0] req_ready;
  logic                     cpl_valid;
  host_cpl_t                cpl;
  logic                     cpl_ready;
  logic                     host_reset;

  mpsn_tap u_dut (
      .clk_i       (clk),
      .rst_ni      (core_rst_n),
      .tck_i       (tck),
      .trst_ni     (trst_n),
      .tms_i       (tms),
      .tdi_i       (tdi),
      .tdo_o       (tdo),
      .tdo_en_o    (tdo_en),
      .req_valid_o (req_valid),
      .req_o       (req),
      .req_ready_i (req_ready),
      .cpl_valid_i (cpl_valid),
      .cpl_i       (cpl),
      .cpl_ready_o (cpl_ready),
      .host_reset_o(host_reset)
  );

  int errors = 0;
  longint cycle = 0;

  function automatic void fail(string text);
    errors++;
    $error("%0t: %s", $time, text);
  endfunction

  // ===========================================================================
  // Expected result of one request, as the stand-in answers it
  // ===========================================================================

  function automatic logic wants_data(host_op_e op);
    return op inside {OpRead, OpRmw, OpPoll, OpBroadcast};
  endfunction

  function automatic host_cpl_t result_of(host_req_t request);
    host_cpl_t result;
    result          = '0;
    result.host     = HostTap;
    result.ring     = request.ring;
    result.ticket   = request.ticket;
    result.has_data = wants_data(request.op);
    if (request.op == OpInvalid) begin
      result.code = CplUnsupported;
    end else if (request.addr[11:8] == 4'hF) begin
      result.code = CplOk;
    end else begin
      result.code = cpl_code_e'(request.addr[11:8]);
    end
    if (result.has_data) begin
      result.data = request.data ^ {request.addr, request.mask[15:0]} ^ 32'h5A5A_0000;
    end
    return result;
  endfunction

  // ===========================================================================
  // Core stand-in
  // ===========================================================================

  // Host 1 queues of the rings, then tags in flight, answered in any order
  typedef struct {
    host_req_t request;
    longint    due;
  } held_t;

  held_t                    queue                  [NumRings] [$];
  held_t                    flight                 [       $];
  host_req_t                pushes                 [       $];
  logic      [NumRings-1:0] hold_admit = '0;
  bit                       hold_cpl = 1'b0;
  int                       latency_max = 600;
  bit                       host_reset_seen = 1'b0;
  bit                       fast_cpl = 1'b0;

  always @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      for (int r = 0; r < NumRings; r++) begin
        queue[r].delete();
      end
      flight.delete();
      req_ready <= '0;
      cpl_valid <= 1'b0;
      cpl       <= '0;
    end else begin
      held_t entry;
      int    pick;
      logic  [NumRings-1:0] ready_next;

      cycle++;
      if (!cpl_ready) begin
        fail("completion not taken at once");
      end
      if (host_reset) begin
        host_reset_seen = 1'b1;
      end

      if (req_valid) begin
        if (!req_ready[req.ring]) begin
          fail("request pushed into a full ring queue");
        end
        if (req.host != HostTap) begin
          fail($sformatf("request with host %0d", req.host));
        end
        entry.request = req;
        entry.due     = fast_cpl ? cycle : cycle + $urandom_range(2, 20);
        queue[req.ring].push_back(entry);
        pushes.push_back(req);
      end

      for (int r = 0; r < NumRings; r++) begin
        if (!hold_admit[r] && queue[r].size() != 0 && queue[r][0].due <= cycle) begin
          entry     = queue[r].pop_front();
          entry.due = fast_cpl ? cycle : cycle + $urandom_range(4, latency_max);
          flight.push_back(entry);
        end
        ready_next[r] = (queue[r].size() < QueueCap);
      end
      req_ready <= ready_next;

      pick = -1;
      if (!hold_cpl) begin
        for (int i = 0; i < flight.size(); i++) begin
          if (pick < 0 && flight[i].due <= cycle) begin
            pick = i;
          end
        end
      end
      if (pick >= 0) begin
        cpl_valid <= 1'b1;
        cpl       <= result_of(flight[pick].request);
        flight.delete(pick);
      end else begin
        cpl_valid <= 1'b0;
      end
    end
  end

  function automatic int in_core();
    int count;
    count = flight.size();
    for (int r = 0; r < NumRings; r++) begin
      count += queue[r].size();
    end
    return count;
  endfunction

  // ===========================================================================
  // Reference TAP state machine
  // ===========================================================================

  typedef enum int {
    MReset,
    MIdle,
    MSelDr,
    MCapDr,
    MShiftDr,
    MExit1Dr,
    MPauseDr,
    MExit2Dr,
    MUpdDr,
    MSelIr,
    MCapIr,
    MShiftIr,
    MExit1Ir,
    MPauseIr,
    MExit2Ir,
    MUpdIr
  } model_state_e;

  model_state_e model = MReset;

  function automatic model_state_e step(model_state_e s, logic m);
    case (s)
      MReset:   return m ? MReset : MIdle;
      MIdle:    return m ? MSelDr : MIdle;
      MSelDr:   return m ? MSelIr : MCapDr;
      MCapDr:   return m ? MExit1Dr : MShiftDr;
      MShiftDr: return m ? MExit1Dr : MShiftDr;
      MExit1Dr: return m ? MUpdDr : MPauseDr;
      MPauseDr: return m ? MExit2Dr : MPauseDr;
      MExit2Dr: return m ? MUpdDr : MShiftDr;
      MUpdDr:   return m ? MSelDr : MIdle;
      MSelIr:   return m ? MReset : MCapIr;
      MCapIr:   return m ? MExit1Ir : MShiftIr;
      MShiftIr: return m ? MExit1Ir : MShiftIr;
      MExit1Ir: return m ? MUpdIr : MPauseIr;
      MPauseIr: return m ? MExit2Ir : MPauseIr;
      MExit2Ir: return m ? MUpdIr : MShiftIr;
      default:  return m ? MSelDr : MIdle;
    endcase
  endfunction

  // Test data out may change only after a falling edge of TCK
  always @(tdo) begin
    if (trst_n === 1'b1 && tck !== 1'b0) begin
      fail("tdo_o changed while TCK was high");
    end
  end

  // ===========================================================================
  // JTAG host tasks
  // ===========================================================================

  task automatic jtag_cycle(input logic mode, input logic data, output logic sampled);
    tms = mode;
    tdi = data;
    #(TckHalf);
    sampled = tdo;
    if (tdo_en !== (model inside {MShiftDr, MShiftIr})) begin
      fail($sformatf("tdo_en_o %b in model state %s", tdo_en, model.name()));
    end
    tck   = 1'b1;
    model = step(model, mode);
    #(TckHalf);
    tck = 1'b0;
  endtask

  task automatic jtag_idle(input int count);
    logic unused;
    for (int i = 0; i < count; i++) begin
      jtag_cycle(1'b0, 1'b0, unused);
    end
  endtask

  task automatic to_logic_reset();
    logic unused;
    for (int i = 0; i < 5; i++) begin
      jtag_cycle(1'b1, 1'b0, unused);
    end
    if (model != MReset) begin
      fail("model not in Test-Logic-Reset");
    end
    jtag_cycle(1'b0, 1'b0, unused);
  endtask

  // From Run-Test/Idle back to Run-Test/Idle
  task automatic ir_scan(input logic [3:0] value, output logic [3:0] captured);
    logic bit_out;
    jtag_cycle(1'b1, 1'b0, bit_out);
    jtag_cycle(1'b1, 1'b0, bit_out);
    jtag_cycle(1'b0, 1'b0, bit_out);
    jtag_cycle(1'b0, 1'b0, bit_out);
    for (int i = 0; i < 4; i++) begin
      jtag_cycle(i == 3, value[i], bit_out);
      captured[i] = bit_out;
    end
    jtag_cycle(1'b1, 1'b0, bit_out);
    jtag_cycle(1'b0, 1'b0, bit_out);
  endtask

  task automatic dr_scan(input logic [PacketBits-1:0] value, input int length,
                         output logic [PacketBits-1:0] captured);
    logic bit_out;
    captured = '0;
    jtag_cycle(1'b1, 1'b0, bit_out);
    jtag_cycle(1'b0, 1'b0, bit_out);
    jtag_cycle(1'b0, 1'b0, bit_out);
    for (int i = 0; i < length; i++) begin
      jtag_cycle(i == length - 1, value[i], bit_out);
      captured[i] = bit_out;
    end
    jtag_cycle(1'b1, 1'b0, bit_out);
    jtag_cycle(1'b0, 1'b0, bit_out);
  endtask

  // ===========================================================================
  // Scoreboard of the JTAG host
  // ===========================================================================

  host_req_t expected           [int];
  bit        reset_allowed      [int];
  int        next_ticket = 0;
  int        unread = 0;
  int        returned = 0;
  int        core_resets = 0;
  bit        last_core_reset;
  bit        last_refused;
  bit        last_pending;
  int        pushes_checked = 0;

  function automatic logic [137:0] packed_request(host_req_t request);
    return {
      request.op,
      request.ring,
      request.node,
      request.addr,
      request.data,
      request.mask,
      request.poll_interval,
      request.poll_timeout,
      request.ack_expected,
      8'h00
    };
  endfunction

  function automatic bit same_request(host_req_t a, host_req_t b);
    return packed_request(a) == packed_request(b);
  endfunction

  function automatic void check_completion(logic [48:0] field);
    host_cpl_t got;
    host_cpl_t want;
    int ticket;
    got    = field;
    ticket = int'(got.ticket);
    if (got.host != HostTap) begin
      fail($sformatf("completion with host %0d", got.host));
    end
    if (!expected.exists(ticket)) begin
      fail($sformatf("completion for ticket %0d, which is not outstanding", ticket));
      return;
    end
    want        = result_of(expected[ticket]);
    want.ticket = got.ticket;
    if (got.code == CplCoreReset) begin
      if (!reset_allowed.exists(ticket)) begin
        fail($sformatf("ticket %0d ended CORE_RESET without a core reset", ticket));
      end
      want.code = CplCoreReset;
      want.data = '0;
      core_resets++;
    end
    if (got != want) begin
      fail($sformatf("ticket %0d: got %p, expected %p", ticket, got, want));
    end
    expected.delete(ticket);
    reset_allowed.delete(ticket);
    unread--;
    returned++;
  endfunction

  // One PACKET scan, which pops and checks the oldest completion
  task automatic packet_scan(input logic go, input host_req_t request, output bit got_cpl);
    logic [PacketBits-1:0] shifted;
    logic [PacketBits-1:0] captured;
    shifted        = '0;
    shifted[143]   = go;
    shifted[137:0] = packed_request(request);
    dr_scan(shifted, PacketBits, captured);
    last_core_reset = captured[142];
    last_refused    = captured[141];
    last_pending    = captured[140];
    got_cpl         = captured[143];
    if (captured[139:49] != '0) begin
      fail("reserved capture bits set");
    end
    if (captured[143]) begin
      check_completion(captured[48:0]);
    end else if (captured[48:0] != '0) begin
      fail("completion field set without a completion");
    end
  endtask

  task automatic status_scan();
    bit got_cpl;
    packet_scan(1'b0, '0, got_cpl);
  endtask

  // Hands one request over and waits for its outcome
  task automatic submit(input host_req_t request, output bit accepted);
    bit got_cpl;
    bit ticket_busy;
    int tries;
    int ticket;
    host_req_t stamped;

    // Entered before the outcome is known, since the completion can come
    // back in the same scan that reports the outcome. A next ticket that is
    // still outstanding keeps its entry, and the Capture-DR of this scan,
    // which comes before its Update-DR, may pop it.
    ticket         = next_ticket;
    stamped        = request;
    stamped.ticket = ticket_t'(ticket);
    ticket_busy    = expected.exists(ticket);
    if (!ticket_busy) begin
      expected[ticket] = stamped;
      unread++;
    end
    packet_scan(1'b1, request, got_cpl);
    if (ticket_busy && !expected.exists(ticket)) begin
      ticket_busy      = 1'b0;
      expected[ticket] = stamped;
      unread++;
    end
    tries = 0;
    do begin
      packet_scan(1'b0, '0, got_cpl);
      tries++;
    end while (last_pending && tries < 50);
    if (last_pending) begin
      fail("request still pending after 50 scans");
    end
    accepted = !last_refused;
    if (accepted && ticket_busy) begin
      fail($sformatf("ticket %0d issued again while outstanding", ticket));
    end
    if (accepted) begin
      next_ticket = (next_ticket + 1) % 256;
      if (pushes.size() != pushes_checked + 1) begin
        fail($sformatf("accepted request gave %0d pushes", pushes.size() - pushes_checked));
      end else if (!same_request(pushes[pushes_checked], request)) begin
        fail("pushed request differs from the shifted one");
      end
    end else begin
      if (!ticket_busy) begin
        if (expected.exists(ticket)) begin
          expected.delete(ticket);
          unread--;
        end else begin
          fail("refused request completed");
        end
      end
      if (pushes.size() != pushes_checked) begin
        fail("refused request was pushed");
      end
    end
    pushes_checked = pushes.size();
  endtask

  task automatic submit_expect(input host_req_t request, input bit want, input string why);
    bit accepted;
    submit(request, accepted);
    if (accepted != want) begin
      fail($sformatf("%s: request %s", why, accepted ? "accepted" : "refused"));
    end
  endtask

  // Scans until all but the given number of completions are back
  task automatic drain_to(input int left, input int limit);
    int scans;
    scans = 0;
    while (expected.size() > left && scans < limit) begin
      status_scan();
      scans++;
    end
    if (expected.size() > left) begin
      fail($sformatf("%0d completions missing after %0d scans", expected.size() - left, scans));
    end
  endtask

  task automatic drain(input int limit);
    drain_to(0, limit);
  endtask

  int serial = 0;

  function automatic host_req_t random_request(int ring);
    host_req_t request;
    request               = '0;
    request.op            = host_op_e'($urandom_range(0, 7));
    request.ring          = ring_t'(ring < 0 ? $urandom_range(0, NumRings - 1) : ring);
    request.node          = node_t'($urandom);
    request.addr          = reg_addr_t'($urandom);
    request.data          = {serial[15:0], 16'($urandom)};
    request.mask          = $urandom;
    request.poll_interval = 16'($urandom);
    request.poll_timeout  = 16'($urandom);
    request.ack_expected  = 7'($urandom);
    serial++;
    return request;
  endfunction

  task automatic tap_reset_pulse(input realtime width);
    trst_n = 1'b0;
    model  = MReset;
    #(width);
    trst_n = 1'b1;
    expected.delete();
    reset_allowed.delete();
    next_ticket = 0;
    unread      = 0;
  endtask

  task automatic core_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic finish_test();
    if (returned == 0) begin
      fail("no completion returned");
    end
    $display("%0d completions checked, %0d CORE_RESET, %0d requests pushed", returned, core_resets,
             pushes.size());
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  endtask

  // ===========================================================================
  // Completions that arrive while TCK is stopped (+stopped_tck)
  // ===========================================================================

  localparam int StoppedRounds = 24;
  localparam int StoppedIdle = 12;

  // The port keeps one fetch waiting in the core, so a lone completion that
  // arrives while TCK is stopped is already on its way to the TCK side. A
  // core reset after it must leave its own code and data, not CORE_RESET.
  task automatic stopped_tck_rounds();
    logic [3:0] ir_captured;
    int         first_returned;

    to_logic_reset();
    ir_scan(IrPacketCode, ir_captured);
    status_scan();
    first_returned = returned;

    for (int round = 0; round < StoppedRounds; round++) begin
      host_req_t request;

      // One request held in the core, then TCK stopped in Run-Test/Idle
      hold_cpl = 1'b1;
      request  = random_request(-1);
      if (round % 2 == 0) begin
        request.op = OpRead;
      end
      submit_expect(request, 1'b1, "before stopping TCK");
      if (expected.size() != 1) begin
        fail($sformatf("%0d requests outstanding, expected one", expected.size()));
      end
      jtag_idle(StoppedIdle);

      // Its completion reaches the port with TCK low
      hold_cpl = 1'b0;
      while (in_core() != 0) core_cycles(1);
      core_cycles($urandom_range(20, 400));

      // Core reset, still without TCK
      rst_pin_n = 1'b0;
      #($urandom_range(5, 200) * 1ns);
      rst_pin_n = 1'b1;
      core_cycles(10);

      // The first scan must see the reset, or the round checked nothing
      status_scan();
      if (!last_core_reset) begin
        fail($sformatf("round %0d: core reset not reported after TCK restarted", round));
      end
      while (last_core_reset) status_scan();
      drain(50);
    end

    if (returned - first_returned != StoppedRounds) begin
      fail($sformatf("%0d completions over %0d rounds", returned - first_returned,
                     StoppedRounds));
    end
    if (core_resets != 0) begin
      fail($sformatf("%0d completions taken before a core reset ended CORE_RESET",
                     core_resets));
    end
  endtask

  // ===========================================================================
  // Ticket guard (+ticket_guard)
  // ===========================================================================

  localparam int GuardRefusals = 4;

  // One request waits in the ring 3 queue while the others pass on rings 0
  // to 2 until the next ticket is its own. Every request from then on is
  // refused without a push, through scans that pop nothing, until the
  // Capture-DR that pops its completion. The request of that same scan is
  // accepted and takes the ticket.
  task automatic ticket_guard_rounds();
    logic [3:0] ir_captured;
    host_req_t  waiting;
    int         held_ticket;
    int         passed;

    to_logic_reset();
    ir_scan(IrPacketCode, ir_captured);
    status_scan();
    fast_cpl = 1'b1;

    for (int round = 0; round < 2; round++) begin
      hold_admit[NumRings-1] = 1'b1;
      waiting                = random_request(NumRings - 1);
      waiting.op             = OpRead;
      held_ticket            = next_ticket;
      submit_expect(waiting, 1'b1, "request left waiting");

      passed = 0;
      while (next_ticket != held_ticket && passed < 300) begin
        submit_expect(random_request($urandom_range(0, NumRings - 2)), 1'b1,
                      "request beside the waiting one");
        drain_to(1, 20);
        passed++;
      end
      if (passed != 255) begin
        fail($sformatf("%0d requests passed the waiting one, expected 255", passed));
      end

      for (int i = 0; i < GuardRefusals; i++) begin
        submit_expect(random_request($urandom_range(0, NumRings - 2)), 1'b0,
                      $sformatf("next ticket %0d outstanding", held_ticket));
        status_scan();
      end
      if (expected.size() != 1 || !expected.exists(held_ticket)) begin
        fail($sformatf("ticket %0d no longer the only one outstanding", held_ticket));
      end

      // Round 0 reads the completion in a status scan, round 1 in the scan
      // of the next request
      hold_admit[NumRings-1] = 1'b0;
      while (in_core() != 0) core_cycles(1);
      jtag_idle(12);
      if (round == 0) begin
        drain(20);
        submit_expect(random_request(-1), 1'b1, "request after the waiting one was read");
      end else begin
        submit_expect(random_request(-1), 1'b1, "request in the scan that reads the waiting one");
      end
      drain(20);
    end
    fast_cpl = 1'b0;
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================

  initial begin
    logic [3:0] ir_captured;
    logic [PacketBits-1:0] captured;
    logic [PacketBits-1:0] pattern;
    bit accepted;

    tck       = 1'b0;
    tms       = 1'b1;
    tdi       = 1'b0;
    trst_n    = 1'b1;
    rst_pin_n = 1'b1;

    // Both resets start with a falling edge, so that the asynchronous
    // resets act on a random start state
    #(1ns);
    trst_n    = 1'b0;
    rst_pin_n = 1'b0;
    #(50ns);
    rst_pin_n = 1'b1;
    #(20ns);
    trst_n = 1'b1;
    core_cycles(20);

    if ($test$plusargs("stopped_tck")) begin
      stopped_tck_rounds();
      finish_test();
    end
    if ($test$plusargs("ticket_guard")) begin
      ticket_guard_rounds();
      finish_test();
    end

    // Identification and bypass
    to_logic_reset();
    dr_scan('0, 32, captured);
    if (captured[31:0] != Idcode) begin
      fail($sformatf("IDCODE after reset %h", captured[31:0]));
    end
    ir_scan(4'b1111, ir_captured);
    if (ir_captured != 4'b0001) begin
      fail($sformatf("IR capture %b", ir_captured));
    end
    foreach (pattern[i]) pattern[i] = 1'($urandom);
    for (int i = 0; i < 5; i++) begin
      logic [3:0] code;
      code = BypassCodes[i];
      ir_scan(code, ir_captured);
      dr_scan(pattern, 40, captured);
      if (captured[0] != 1'b0 || captured[39:1] != pattern[38:0]) begin
        fail($sformatf("BYPASS of IR %b shifted %h", code, captured[39:0]));
      end
    end
    ir_scan(IrIdcodeCode, ir_captured);
    dr_scan(pattern, 64, captured);
    if (captured[31:0] != Idcode || captured[63:32] != pattern[31:0]) begin
      fail($sformatf("IDCODE shifted %h", captured[63:0]));
    end
    ir_scan(IrPacketCode, ir_captured);
    to_logic_reset();
    dr_scan('0, 32, captured);
    if (captured[31:0] != Idcode) begin
      fail("Test-Logic-Reset did not select IDCODE");
    end

    // Requests and completions with tickets
    $display("%0t: Requests and completions with tickets", $time);
    ir_scan(IrPacketCode, ir_captured);
    status_scan();
    if (last_core_reset || last_refused || last_pending) begin
      fail("status flags set after reset");
    end
    for (int i = 0; i < 12; i++) begin
      submit_expect(random_request(-1), 1'b1, "basic");
    end
    drain(200);

    // No free completion entry
    $display("%0t: No free completion entry", $time);
    hold_cpl = 1'b1;
    for (int i = 0; i < Slots; i++) begin
      submit_expect(random_request(i % NumRings), 1'b1, "filling entries");
    end
    submit_expect(random_request(0), 1'b0, "all entries reserved");
    hold_cpl = 1'b0;
    drain(200);

    // Ring queue full
    $display("%0t: Ring queue full", $time);
    hold_admit[2] = 1'b1;
    submit_expect(random_request(2), 1'b1, "ring 2 first");
    submit_expect(random_request(2), 1'b1, "ring 2 second");
    submit_expect(random_request(2), 1'b0, "ring 2 queue full");
    submit_expect(random_request(1), 1'b1, "ring 1 beside a full ring 2");
    hold_admit[2] = 1'b0;
    drain(200);

    // Random traffic, refused exactly when every entry is reserved
    $display("%0t: Random traffic, refused exactly when every entry is reserved", $time);
    for (int i = 0; i < RandomRequests; i++) begin
      bit want;
      hold_cpl = ($urandom_range(0, 3) == 0);
      want = (unread < Slots);
      submit_expect(random_request(-1), want, "random traffic");
      repeat ($urandom_range(0, 2)) status_scan();
    end
    hold_cpl = 1'b0;
    drain(400);

    // Completion in the cycle after the push, so that its fetch answer can
    // cross back on the same TCK edge as the acceptance
    $display("%0t: Completion in the cycle after the push", $time);
    fast_cpl = 1'b1;
    for (int i = 0; i < 48; i++) begin
      host_req_t request;
      request = random_request(-1);
      if (i % 3 == 0) begin
        request.op = OpInvalid;
      end else if (i % 3 == 1) begin
        request.op = OpRelease;
      end
      #($urandom_range(0, 19) * 1ns);
      submit_expect(request, 1'b1, "fast completion");
      drain(20);
    end
    fast_cpl = 1'b0;

    // Core reset with requests held in the core
    $display("%0t: Core reset with requests held in the core", $time);
    hold_cpl = 1'b1;
    for (int i = 0; i < 5; i++) begin
      submit_expect(random_request(-1), 1'b1, "before core reset");
    end
    foreach (expected[t]) reset_allowed[t] = 1'b1;
    rst_pin_n = 1'b0;
    core_cycles(3);
    status_scan();
    if (!last_core_reset) begin
      fail("core reset not reported");
    end
    submit_expect(random_request(-1), 1'b0, "during core reset");
    if (!last_core_reset) begin
      fail("refusal in core reset without the core reset flag");
    end
    rst_pin_n = 1'b1;
    hold_cpl  = 1'b0;
    do status_scan(); while (last_core_reset);
    submit_expect(random_request(-1), 1'b1, "first request after core reset");
    drain(200);
    if (core_resets != 5) begin
      fail($sformatf("%0d CORE_RESET completions, expected 5", core_resets));
    end

    // Core reset under flowing completions, either answer is correct
    $display("%0t: Core reset under flowing completions, either answer is correct", $time);
    latency_max = 20000;
    for (int round = 0; round < 4; round++) begin
      for (int i = 0; i < 6; i++) begin
        submit_expect(random_request(-1), unread < Slots, "flowing traffic");
      end
      foreach (expected[t]) reset_allowed[t] = 1'b1;
      #($urandom_range(0, 3000) * 1ns);
      rst_pin_n = 1'b0;
      #($urandom_range(5, 200) * 1ns);
      rst_pin_n = 1'b1;
      do status_scan(); while (last_core_reset);
      drain(200);
    end
    latency_max = 600;

    // TAP reset with requests running in the core
    $display("%0t: TAP reset with requests running in the core", $time);
    hold_cpl = 1'b1;
    for (int i = 0; i < 4; i++) begin
      submit_expect(random_request(-1), 1'b1, "before TAP reset");
    end
    #(3ns);
    tap_reset_pulse(7ns);
    host_reset_seen = 1'b0;
    jtag_cycle(1'b0, 1'b0, ir_captured[0]);
    ir_scan(IrPacketCode, ir_captured);
    submit_expect(random_request(-1), 1'b0, "first request after TAP reset, old ones running");
    if (!host_reset || !host_reset_seen) begin
      fail("ring host reset not held while old requests run");
    end
    hold_cpl = 1'b0;
    while (in_core() != 0) core_cycles(10);
    core_cycles(10);
    if (host_reset) begin
      fail("ring host reset still held after the old requests ended");
    end
    submit_expect(random_request(-1), 1'b1, "request after the old ones ended");
    drain(200);
    for (int i = 0; i < 4; i++) begin
      status_scan();
    end

    // TAP reset with nothing in the core, then an access on the first edge
    $display("%0t: TAP reset with nothing in the core, then an access on the first edge", $time);
    tap_reset_pulse(13ns);
    jtag_cycle(1'b0, 1'b0, ir_captured[0]);
    ir_scan(IrPacketCode, ir_captured);
    submit_expect(random_request(-1), 1'b1, "first request after an idle TAP reset");
    drain(200);

    // TAP resets at random points of traffic
    $display("%0t: TAP resets at random points of traffic", $time);
    for (int round = 0; round < 6; round++) begin
      latency_max = 300;
      for (int i = 0; i < 3; i++) begin
        submit_expect(random_request(-1), 1'b1, "before random TAP reset");
      end
      fork
        begin
          bit got_cpl;
          packet_scan(1'b1, random_request(-1), got_cpl);
        end
        begin
          #($urandom_range(0, 2500) * 1ns);
        end
      join_any
      disable fork;
      tck = 1'b0;
      tap_reset_pulse($urandom_range(1, 40) * 1ns);
      pushes_checked = pushes.size();
      jtag_cycle(1'b0, 1'b0, ir_captured[0]);
      ir_scan(IrPacketCode, ir_captured);
      while (in_core() != 0) core_cycles(10);
      core_cycles(20);
      submit_expect(random_request(-1), 1'b1, "after random TAP reset");
      drain(200);
      for (int i = 0; i < 3; i++) begin
        status_scan();
      end
    end

    // Update-DR while the previous request is still crossing
    $display("%0t: Update-DR while the previous request is still crossing", $time);
    clk_run = 1'b0;
    begin
      bit got_cpl;
      host_req_t first;
      host_req_t stamped;
      first = random_request(-1);
      packet_scan(1'b1, first, got_cpl);
      packet_scan(1'b0, '0, got_cpl);
      if (!last_pending) begin
        fail("request not pending with the core clock stopped");
      end
      packet_scan(1'b1, random_request(-1), got_cpl);
      packet_scan(1'b0, '0, got_cpl);
      if (!last_refused || !last_pending) begin
        fail("Update-DR while crossing not refused");
      end
      stamped = first;
      stamped.ticket = ticket_t'(next_ticket);
      expected[next_ticket] = stamped;
      next_ticket = (next_ticket + 1) % 256;
      unread++;
      clk_run = 1'b1;
      do packet_scan(1'b0, '0, got_cpl); while (last_pending);
      if (!last_refused) begin
        fail("refusal of the later request overwritten");
      end
      if (pushes.size() != pushes_checked + 1) begin
        fail("the crossing request was not pushed");
      end else if (!same_request(pushes[pushes_checked], first)) begin
        fail("the crossing request was pushed changed");
      end
      pushes_checked = pushes.size();
    end
    drain(200);

    finish_test();
  end

  // ===========================================================================
  // Watchdog
  // ===========================================================================

  initial begin
    int limit;
    limit = WatchdogCycles;
    void'($value$plusargs("watchdog=%d", limit));
    forever begin
      @(posedge clk);
      if (cycle > limit) begin
        $display("ERROR: watchdog after %0d core cycles", cycle);
        $display("TEST FAILED");
        $finish;
      end
    end
  end

endmodule
