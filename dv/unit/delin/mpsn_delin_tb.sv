// =============================================================================
// mpsn_delin_tb.sv : delineator testbench against a phase model
// =============================================================================

`timescale 1ns / 1ps

module mpsn_delin_tb;

  import mpsn_pkg::*;

  localparam int Phases = 16;
  localparam int WatchdogCycles = 2000000;

  typedef logic [8*PktBytes-1:0] pkt_bits_t;

  // ===========================================================================
  // Clock, reset and device
  // ===========================================================================

  logic               clk;
  logic               rst_n;
  byte_t              data;
  logic         [3:0] alpha;
  logic         [3:0] delta;
  delin_state_e       state;
  phase_t             byte_index;
  logic               hdr_valid;
  logic               hdr_good;
  logic               last_good;
  logic               lock_moved;
  logic               sync_lost;

  initial clk = 1'b0;
  always #1.111 clk = ~clk;

  mpsn_delin dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .data_i      (data),
      .alpha_i     (alpha),
      .delta_i     (delta),
      .state_o     (state),
      .byte_index_o(byte_index),
      .hdr_valid_o (hdr_valid),
      .hdr_good_o  (hdr_good),
      .last_good_o (last_good),
      .lock_moved_o(lock_moved),
      .sync_lost_o (sync_lost)
  );

  int errors;
  int cycle;
  int watchdog = WatchdogCycles;

  task automatic fail(string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
  endtask

  // ===========================================================================
  // Packets built with the package functions
  // ===========================================================================

  function automatic pkt_bits_t build(hdr_t hdr, logic [63:0] plain);
    logic [15:0] seed;
    logic [63:0] wire_payload;
    seed = crc16_hdr(hdr);
    wire_payload = plain ^ scramble_key(seed);
    return {hdr, hec_of(hdr), wire_payload, crc16_payload(seed, wire_payload)};
  endfunction

  function automatic hdr_t random_hdr();
    hdr_t h;
    h = 40'({$urandom(), $urandom()});
    return h;
  endfunction

  // A plain payload whose wire bytes 8 to 13 hold a good header, which gives
  // the stream a second phase with good headers
  function automatic pkt_bits_t build_ghost(hdr_t hdr, hdr_t ghost);
    logic [63:0] want;
    want = {16'h0000, ghost, hec_of(ghost)};
    want[63:48] = 16'($urandom());
    return build(hdr, want ^ scramble_key(crc16_hdr(hdr)));
  endfunction

  // ===========================================================================
  // Independent header check and phase model
  // ===========================================================================

  function automatic byte_t serial_hec(logic [39:0] bits);
    byte_t r;
    r = 8'h00;
    for (int i = 39; i >= 0; i--) begin
      r = {r[6:0], 1'b0} ^ ((r[7] ^ bits[i]) ? 8'h07 : 8'h00);
    end
    return r ^ 8'h55;
  endfunction

  bit trace;
  int m_fill;
  logic [39:0] m_hist;
  int m_count[Phases];
  bit m_sync;
  int m_lock;
  int m_bad;
  bit m_failing;
  int true_index;
  bit m_last_good;

  // Expected outputs, indexed by cycle modulo 4
  bit e_hv[4];
  bit e_hg[4];
  bit e_sync[4];
  bit e_any[4];
  int e_lock[4];
  bit e_last[4];
  bit e_moved[4];
  bit e_lost[4];

  function automatic int eff(logic [3:0] v);
    return (v == 0) ? 1 : int'(v);
  endfunction

  task automatic model_reset();
    m_fill = 0;
    m_hist = '0;
    foreach (m_count[p]) m_count[p] = 0;
    m_sync = 0;
    m_lock = 0;
    m_bad = 0;
    m_failing = 0;
    m_last_good = 0;
    for (int i = 0; i < 4; i++) begin
      e_hv[i] = 0;
      e_hg[i] = 0;
      e_sync[i] = 0;
      e_any[i] = 0;
      e_lock[i] = 0;
      e_last[i] = 0;
      e_moved[i] = 0;
      e_lost[i] = 0;
    end
  endtask

  // A run of more than DELTA good headers, or of 15, holds the lock
  function automatic bit held(int run);
    return (run > eff(delta)) || (run == 15);
  endfunction

  // Byte b is on the data input in cycle u
  task automatic model_byte(int u, byte_t b);
    bit good;
    bit moved;
    bit lost;
    bit any;
    int ph;
    int a;
    int d;
    int run_before;
    a = eff(alpha);
    d = eff(delta);
    ph = u % Phases;
    moved = 0;
    lost = 0;
    e_hv[(u+1)%4] = 0;
    e_hg[(u+1)%4] = 0;
    if (m_fill >= 5) begin
      good = (serial_hec(m_hist) == b);
      e_hv[(u+1)%4] = m_sync && (m_lock == ph);
      e_hg[(u+1)%4] = good;
      run_before = m_count[ph];
      m_count[ph] = good ? ((m_count[ph] == 15) ? 15 : m_count[ph] + 1) : 0;
      if (!m_sync) begin
        if (good && m_count[ph] >= d) begin
          m_sync = 1;
          m_lock = ph;
          m_bad = 0;
          m_failing = 0;
          m_last_good = 1;
        end
      end else if (ph == m_lock) begin
        if (good) begin
          m_bad = 0;
          m_failing = m_failing && !held(m_count[ph]);
          m_last_good = 1;
        end else begin
          int cand;
          m_bad++;
          m_last_good = 0;
          m_failing = !held(run_before);
          cand = -1;
          if (m_failing) begin
            for (int k = 1; k < Phases; k++) begin
              if (cand < 0 && m_count[(ph+k)%Phases] >= d) cand = (ph + k) % Phases;
            end
          end
          if (cand >= 0) begin
            m_lock = cand;
            m_bad = 0;
            m_failing = 0;
            m_last_good = 1;
            moved = 1;
          end else if (m_bad >= a) begin
            m_sync = 0;
            m_bad  = 0;
            m_failing = 0;
            lost   = 1;
          end
        end
      end else if (good && m_count[ph] >= d && m_failing) begin
        m_lock = ph;
        m_bad = 0;
        m_failing = 0;
        m_last_good = 1;
        moved = 1;
      end
    end
    if (trace && m_fill >= 5) begin
      $display("TRACE   u %0d index %0d ph %0d byte %02h good %0b count %0d sync %0b lock %0d bad %0d",
               u, true_index, ph, b, good, m_count[ph], m_sync, m_lock, m_bad);
    end
    m_hist = {m_hist[31:0], b};
    if (m_fill < 5) m_fill++;
    any = 0;
    foreach (m_count[p]) any |= (m_count[p] != 0);
    e_sync[(u+2)%4]  = m_sync;
    e_any[(u+2)%4]   = any;
    e_lock[(u+2)%4]  = m_lock;
    e_last[(u+2)%4]  = m_last_good && m_sync;
    e_moved[(u+2)%4] = moved;
    e_lost[(u+2)%4]  = lost;
  endtask

  int check_limit;

  task automatic compare(int u);
    delin_state_e want;
    int idx;
    want = e_sync[u%4] ? DelinSync : (e_any[u%4] ? DelinPresync : DelinHunt);
    if (check_limit > 20) return;
    if (state !== want) fail($sformatf("state %s, model %s", state.name(), want.name()));
    if (hdr_valid !== e_hv[u%4]) fail($sformatf("hdr_valid %0b, model %0b", hdr_valid, e_hv[u%4]));
    if (e_hv[u%4] && hdr_good !== e_hg[u%4]) begin
      fail($sformatf("hdr_good %0b, model %0b", hdr_good, e_hg[u%4]));
    end
    if (last_good !== e_last[u%4]) fail("last_good differs from the model");
    if (lock_moved !== e_moved[u%4]) fail("lock_moved differs from the model");
    if (sync_lost !== e_lost[u%4]) fail("sync_lost differs from the model");
    idx = (u - e_lock[u%4] + 5) % Phases;
    if (e_sync[u%4] && byte_index !== phase_t'(idx)) begin
      fail($sformatf("byte_index %0d, model %0d", byte_index, idx));
    end
    if (errors > 0) check_limit++;
  endtask

  // ===========================================================================
  // Stream driver
  // ===========================================================================

  // cyc counts cycles since the last reset release, in the model's terms
  int        cyc;
  int        worst[2];
  int        misses;
  bit        last_ok;
  pkt_bits_t cur;
  int        cur_pos;

  // Sends one byte in the next cycle and checks the cycle before it
  task automatic send(byte_t b, int index);
    @(negedge clk);
    cycle++;
    if (cycle > watchdog) begin
      $display("ERROR   watchdog expired at cycle %0d", cycle);
      $display("TEST FAILED");
      $fatal(1, "watchdog");
    end
    compare(cyc);
    last_ok = (state == DelinSync) && (byte_index == phase_t'(index));
    data = b;
    true_index = index;
    model_byte(cyc, b);
    cyc++;
  endtask

  task automatic new_packet(bit ghost = 0);
    hdr_t h;
    h = random_hdr();
    if ($urandom_range(0, 7) == 0) h = '0;
    cur = ghost ? build_ghost(h, random_hdr()) : build(h, {$urandom(), $urandom()});
    cur_pos = 0;
  endtask

  task automatic stream_bytes(int n, bit ghost = 0);
    for (int i = 0; i < n; i++) begin
      if (cur_pos == PktBytes) new_packet(ghost);
      send(cur[8*(PktBytes-cur_pos)-1-:8], cur_pos);
      cur_pos++;
    end
  endtask

  task automatic finish_packet();
    stream_bytes(PktBytes - cur_pos);
  endtask

  // Outputs of a cycle describe the byte driven in it
  function automatic bit locked_right();
    return last_ok;
  endfunction

  // A burst is garbage on the wire, a slip a dropped or duplicated byte
  typedef enum int {
    Burst,
    Slip
  } upset_e;

  // Bytes after a burst (DELTA+1 packet times) or after a slip (the same at
  // DELTA 2 and above, 34 bytes at DELTA 1) until SYNC at the true phase.
  // A miss is counted when count_only is set, and fails the test otherwise.
  bit count_only;
  int last_n;

  task automatic expect_relock(string what, upset_e kind = Burst);
    int n;
    int limit;
    limit = (eff(delta) + 1) * PktBytes;
    if ((kind == Slip) && (eff(delta) == 1)) limit = 34;
    n = 0;
    while (n <= limit + 4 * PktBytes) begin
      stream_bytes(1);
      n++;
      if (locked_right()) break;
    end
    if (n > limit) begin
      misses++;
      if (count_only) $display("MISS    %s: SYNC after %0d bytes, limit %0d", what, n, limit);
      else fail($sformatf("%s: SYNC after %0d bytes, limit %0d", what, n, limit));
    end else if (!count_only) begin
      $display("NOTE    %s: SYNC after %0d bytes, limit %0d", what, n, limit);
    end
    worst[kind] = (n > worst[kind]) ? n : worst[kind];
    last_n = n;
  endtask

  // ===========================================================================
  // Scenarios
  // ===========================================================================

  task automatic do_reset();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    if (state !== DelinHunt || hdr_valid || lock_moved || sync_lost || last_good) begin
      fail("outputs not at their reset values");
    end
    // Released just after an edge, so the next edge takes the first byte
    @(posedge clk);
    #0.2;
    model_reset();
    cyc   = 0;
    rst_n = 1'b1;
  endtask

  task automatic garbage(int n);
    for (int i = 0; i < n; i++) send(byte_t'($urandom()), -1);
  endtask

  task automatic corrupt_header_bytes(int count);
    for (int k = 0; k < count; k++) begin
      int pos;
      new_packet();
      pos = $urandom_range(0, 5);
      cur[8*(PktBytes-pos)-1-:8] ^= byte_t'(1 << $urandom_range(0, 7));
      finish_packet();
    end
  endtask

  task automatic run_recovery(string tag_name);
    int moves;
    int losses;

    // From reset on a packet stream
    new_packet();
    expect_relock({tag_name, " start"});
    stream_bytes(PktBytes * 4);

    // Garbage written over the stream
    repeat (6) begin
      int n;
      n = $urandom_range(1, 120);
      for (int i = 0; i < n; i++) begin
        if (cur_pos == PktBytes) new_packet();
        send(byte_t'($urandom()), -1);
        cur_pos++;
      end
      expect_relock($sformatf("%s overwrite %0d", tag_name, n));
      stream_bytes(PktBytes * 3);
    end

    // Garbage inserted, packets resume at byte 0
    repeat (6) begin
      int n;
      finish_packet();
      n = $urandom_range(1, 90);
      garbage(n);
      new_packet();
      expect_relock($sformatf("%s insert %0d", tag_name, n));
      stream_bytes(PktBytes * 3);
    end

    // Dropped and duplicated bytes
    repeat (6) begin
      stream_bytes($urandom_range(PktBytes, 2 * PktBytes));
      if ($urandom_range(0, 1) == 0) begin
        if (cur_pos == PktBytes) new_packet();
        cur_pos++;
        if (cur_pos == PktBytes) new_packet();
        expect_relock($sformatf("%s drop", tag_name), Slip);
      end else begin
        if (cur_pos == PktBytes) new_packet();
        send(cur[8*(PktBytes-cur_pos)-1-:8], -1);
        expect_relock($sformatf("%s duplicate", tag_name), Slip);
      end
      stream_bytes(PktBytes * 3);
    end

    // A single header error after more than DELTA good ones never moves the
    // lock. At ALPHA 1 it leaves SYNC instead, and the lock is taken anew.
    moves  = 0;
    losses = 0;
    finish_packet();
    repeat (8) begin
      fork
        begin
          corrupt_header_bytes(1);
          stream_bytes(PktBytes * (eff(delta) + 1));
        end
        begin
          repeat ((eff(delta) + 2) * PktBytes) begin
            @(posedge clk);
            #0.1;
            moves += lock_moved;
            losses += sync_lost;
          end
        end
      join
    end
    if (eff(alpha) > 1 && moves != 0) begin
      fail($sformatf("%s: lock moved on single header errors", tag_name));
    end
    if (eff(alpha) > 1 && losses != 0) fail($sformatf("%s: single errors lost SYNC", tag_name));
    if (!locked_right()) fail($sformatf("%s: lost the true phase on single errors", tag_name));

    // ALPHA consecutive bad headers
    finish_packet();
    losses = 0;
    fork
      begin
        corrupt_header_bytes(eff(alpha) - 1);
      end
      begin
        repeat ((eff(
            alpha
        ) - 1) * PktBytes) begin
          @(posedge clk);
          #0.1;
          losses += sync_lost;
        end
      end
    join
    if (losses != 0 || state != DelinSync) fail($sformatf("%s: SYNC left before ALPHA", tag_name));
    losses = 0;
    fork
      corrupt_header_bytes(1);
      begin
        repeat (PktBytes) begin
          @(posedge clk);
          #0.1;
          losses += sync_lost;
        end
      end
    join
    if (losses != 1) fail($sformatf("%s: SYNC not left at ALPHA bad headers", tag_name));
    else $display("NOTE    %s: left SYNC after %0d bad headers", tag_name, eff(alpha));
    expect_relock({tag_name, " after ALPHA"});
    stream_bytes(PktBytes * 2);
  endtask

  // A second phase with good headers takes over only when the lock fails twice
  task automatic run_ghost();
    int moves;
    finish_packet();
    stream_bytes(PktBytes * (eff(delta) + 2), 1);
    if (!locked_right()) fail("ghost phase took the lock from a good phase");
    moves = 0;
    fork
      begin
        new_packet(1);
        cur[8*(PktBytes-5)-1-:8] ^= 8'h01;
        finish_packet();
        stream_bytes(PktBytes * 2, 1);
      end
      begin
        repeat (3 * PktBytes) begin
          @(posedge clk);
          #0.1;
          moves += lock_moved;
        end
      end
    join
    if (moves != 0) fail("single error moved the lock to the ghost phase");
    for (int k = 0; k < 2; k++) begin
      new_packet(1);
      cur[8*(PktBytes-5)-1-:8] ^= 8'h01;
      finish_packet();
    end
    stream_bytes(4, 1);
    if (state != DelinSync || byte_index != phase_t'((true_index + 8) % PktBytes)) begin
      fail("lock did not move to the ready ghost phase on the second error");
    end else begin
      $display("NOTE    lock moved to the ready ghost phase");
    end
    stream_bytes(PktBytes * (eff(delta) + 3));
    if (!locked_right()) fail("lock did not return to the true phase");
  endtask

  // Many bursts or many slips at each DELTA, at three ALPHA values, every
  // miss of the bound counted
  task automatic run_sweep(int first, int last, upset_e sweep_kind, int upsets);
    int worst_of[2][16];
    int alphas[3] = '{7, 2, 15};
    count_only = 1;
    watchdog   = 12 * WatchdogCycles;
    for (int d = first; d <= last; d++) begin
      int misses_before;
      misses_before      = misses;
      worst_of[Burst][d] = 0;
      worst_of[Slip][d]  = 0;
      foreach (alphas[i]) begin
        alpha = 4'(alphas[i]);
        delta = 4'(d);
        do_reset();
        new_packet();
        stream_bytes(PktBytes * (d + 4));
        repeat (upsets) begin
          upset_e kind;
          int     n;
          string  what;
          kind = sweep_kind;
          case ((sweep_kind == Burst) ? $urandom_range(1, 0) : $urandom_range(3, 2))
            0: begin
              n = $urandom_range((alphas[i] + 2) * PktBytes, 1);
              what = $sformatf("overwrite %0d", n);
              for (int k = 0; k < n; k++) begin
                if (cur_pos == PktBytes) new_packet();
                send(byte_t'($urandom()), -1);
                cur_pos++;
              end
            end
            1: begin
              n = $urandom_range((alphas[i] + 2) * PktBytes, 1);
              what = $sformatf("insert %0d", n);
              finish_packet();
              garbage(n);
              new_packet();
            end
            2: begin
              what = "drop";
              stream_bytes($urandom_range(PktBytes - 1, 0));
              if (cur_pos == PktBytes) new_packet();
              cur_pos++;
              if (cur_pos == PktBytes) new_packet();
            end
            default: begin
              what = "duplicate";
              stream_bytes($urandom_range(PktBytes - 1, 0));
              if (cur_pos == PktBytes) new_packet();
              send(cur[8*(PktBytes-cur_pos)-1-:8], -1);
            end
          endcase
          expect_relock($sformatf("delta %0d alpha %0d %s", d, alphas[i], what), kind);
          if (last_n > worst_of[kind][d]) worst_of[kind][d] = last_n;
          stream_bytes(PktBytes * $urandom_range(3, 1));
        end
      end
      $display("NOTE    delta %0d: worst %0d bytes after a %s, %0d of %0d over the bound", d,
               worst_of[sweep_kind][d], (sweep_kind == Burst) ? "burst" : "slip",
               misses - misses_before, 3 * upsets);
    end
    if (misses != 0) fail($sformatf("%0d of %0d upsets missed the bound", misses,
                                    (last - first + 1) * 3 * upsets));
  endtask

  initial begin
    hdr_t v2;
    int   sweep_first;
    int   sweep_last;
    int   upsets;
    errors = 0;
    cycle = 0;
    trace = $test$plusargs("trace");
    worst = '{0, 0};
    misses = 0;
    count_only = 0;
    check_limit = 0;
    data = '0;
    alpha = 4'd7;
    delta = 4'd6;
    rst_n = 1'b0;
    model_reset();
    cyc = 0;

    // Builder against the worked vectors
    v2 = '0;
    v2.kind = KindRequest;
    v2.node = 6'd5;
    v2.tag = 4'd3;
    v2.op = PktWrite;
    v2.seq = 7'd5;
    v2.addr = 16'h0010;
    if (build('0, '0) !== 128'h00_00_00_00_00_55_54_44_D7_13_14_C9_71_20_00_68) fail("V1 differs");
    if (build(
            v2, {32'h12345678, 32'h0}
        ) !== 128'h45_31_05_00_10_7F_38_CA_A4_7A_EE_52_11_00_F5_C7) begin
      fail("V2 differs");
    end

    repeat (3) @(negedge clk);
    if ($value$plusargs("SWEEP_FROM=%d", sweep_first)) begin
      void'($value$plusargs("SWEEP_TO=%d", sweep_last));
      if (!$value$plusargs("UPSETS=%d", upsets)) upsets = 300;
      run_sweep(sweep_first, sweep_last, $test$plusargs("SLIPS") ? Slip : Burst, upsets);
      finish();
    end

    do_reset();
    run_recovery("defaults");

    // Reset in mid-packet, with a byte in the first cycle after release
    stream_bytes($urandom_range(3, 20));
    do_reset();
    expect_relock("after mid-stream reset");
    run_ghost();

    alpha = 4'd3;
    delta = 4'd2;
    do_reset();
    run_recovery("alpha 3 delta 2");

    alpha = 4'd15;
    delta = 4'd15;
    do_reset();
    run_recovery("alpha 15 delta 15");

    alpha = 4'd0;
    delta = 4'd0;
    do_reset();
    run_recovery("alpha 0 delta 0");

    alpha = 4'd2;
    delta = 4'd9;
    do_reset();
    run_recovery("alpha 2 delta 9");
    run_ghost();

    finish();
  end

  task automatic finish();
    $display("NOTE    worst time to SYNC %0d bytes after a burst, %0d after a slip, over %0d cycles",
             worst[Burst], worst[Slip], cycle);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $error("%0d errors", errors);
    end
    $finish;
  endtask

endmodule
