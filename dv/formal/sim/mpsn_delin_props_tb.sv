// =============================================================================
// mpsn_delin_props_tb.sv : Delineator proof properties as assertions
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_delin_props_tb;

  import mpsn_pkg::*;

  localparam int unsigned HistW = 40;
  localparam int unsigned RunW = 4;
  localparam int unsigned Segments = 12;
  localparam int unsigned PacketsPerSegment = 400;
  localparam logic [RunW-1:0] RunMax = '1;

  logic         clk;
  logic         rst_n;
  byte_t        data;
  logic   [3:0] alpha_cfg;
  logic   [3:0] delta_cfg;
  delin_state_e state;
  phase_t       byte_index;
  logic         hdr_valid;
  logic         hdr_good;
  logic         last_good;
  logic         lock_moved;
  logic         sync_lost;

  mpsn_delin u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .data_i      (data),
      .alpha_i     (alpha_cfg),
      .delta_i     (delta_cfg),
      .state_o     (state),
      .byte_index_o(byte_index),
      .hdr_valid_o (hdr_valid),
      .hdr_good_o  (hdr_good),
      .last_good_o (last_good),
      .lock_moved_o(lock_moved),
      .sync_lost_o (sync_lost)
  );

  // ===========================================================================
  // Reference header check and counts
  // ===========================================================================

  // CRC-8 (x^8+x^2+x+1) bit by bit, most significant bit first, then the
  // coset 01010101
  function automatic byte_t ref_hec(logic [HistW-1:0] bits);
    byte_t r;
    logic  feedback;
    r = '0;
    for (int b = HistW - 1; b >= 0; b--) begin
      feedback = r[7] ^ bits[b];
      r = {r[6:0], 1'b0} ^ (feedback ? 8'h07 : 8'h00);
    end
    return r ^ 8'h55;
  endfunction

  logic [RunW-1:0] alpha;
  logic [RunW-1:0] delta;
  logic [HistW-1:0] hist_q;
  logic [2:0] fill_q;
  phase_t phase_q;
  logic checked;
  logic good;
  logic [15:0][RunW-1:0] run_q;
  logic [RunW-1:0] run_next;
  logic reach;
  logic [RunW-1:0] bad_q;
  logic [RunW-1:0] bad_base;
  logic checked_q;
  logic good_q;
  phase_t check_phase_q;
  logic [RunW-1:0] before_q;
  logic [RunW-1:0] after_q;
  phase_t lock_now;
  logic at_lock;
  logic failing_q;
  logic failing;
  logic may_move;

  assign alpha    = (alpha_cfg == '0) ? RunW'(1) : alpha_cfg;
  assign delta    = (delta_cfg == '0) ? RunW'(1) : delta_cfg;
  assign checked  = fill_q == 3'd5;
  assign good     = checked && (ref_hec(hist_q) == data);
  assign run_next = !good ? '0 : (run_q[phase_q] == RunMax) ? RunMax : run_q[phase_q] + 1'b1;
  assign reach    = good && run_next >= delta;
  assign bad_base = (state == DelinSync && !lock_moved) ? bad_q : '0;

  function automatic logic held(logic [RunW-1:0] run);
    return (run > delta) || (run == RunMax);
  endfunction

  // The lock is failing from a bad header that ends a run of DELTA or fewer
  // good headers there until its run passes DELTA or saturates. The verdict
  // and runs are registered to line up with the check stage of the
  // delineator, and the lock is read from the byte index.
  assign lock_now = phase_q - byte_index + phase_t'(HdrBytes);
  assign at_lock  = checked_q && state == DelinSync && check_phase_q == lock_now;
  assign failing  = failing_q && !lock_moved && state == DelinSync;
  assign may_move = state == DelinSync && (at_lock ? !good_q && !held(before_q) : failing);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_q  <= '0;
      fill_q  <= '0;
      phase_q <= '0;
      run_q   <= '0;
      bad_q   <= '0;
      checked_q     <= 1'b0;
      good_q        <= 1'b0;
      check_phase_q <= '0;
      before_q      <= '0;
      after_q       <= '0;
      failing_q     <= 1'b0;
    end else begin
      checked_q     <= checked;
      good_q        <= good;
      check_phase_q <= phase_q;
      before_q      <= run_q[phase_q];
      after_q       <= run_next;
      if (at_lock) begin
        failing_q <= good_q ? failing && !held(after_q) : !held(before_q);
      end else begin
        failing_q <= failing;
      end
      hist_q  <= {hist_q[HistW-9:0], data};
      phase_q <= phase_q + 1'b1;
      if (!checked) begin
        fill_q <= fill_q + 1'b1;
      end else begin
        run_q[phase_q] <= run_next;
      end
      if (hdr_valid && !hdr_good) begin
        bad_q <= (bad_base == RunMax) ? RunMax : bad_base + 1'b1;
      end else if (hdr_valid) begin
        bad_q <= '0;
      end else begin
        bad_q <= bad_base;
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  `MPSN_ASSERT(p_verdict, hdr_valid |-> hdr_good == $past(good), clk, rst_n)
  `MPSN_ASSERT(p_move_needs_failing, lock_moved |-> $past(may_move), clk, rst_n)
  `MPSN_ASSERT(p_alpha_leaves, state == DelinSync && !lock_moved |-> bad_q < alpha, clk, rst_n)
  `MPSN_ASSERT(p_lost_at_alpha, sync_lost |-> bad_q == alpha, clk, rst_n)
  `MPSN_ASSERT(p_delta_enters, reach |-> ##2 state == DelinSync, clk, rst_n)

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  initial begin
    clk = 1'b0;
    forever #1.111 clk = !clk;
  end

  int moves = 0;
  int losses = 0;
  int entries = 0;

  always_ff @(posedge clk) begin
    if (rst_n && lock_moved) begin
      moves <= moves + 1;
    end
    if (rst_n && sync_lost) begin
      losses <= losses + 1;
    end
    if (rst_n && reach && state != DelinSync) begin
      entries <= entries + 1;
    end
  end

  // Cycle watchdog, beyond a run in which every packet had the longest burst
  initial begin
    repeat (Segments * PacketsPerSegment * 250) @(posedge clk);
    $display("watchdog expired");
    $display("TEST FAILED");
    $finish;
  end

  task automatic send(byte_t value);
    @(negedge clk);
    data = value;
  endtask

  // One packet with a good header, and now and then a fault
  task automatic send_packet();
    byte_t bytes[PktBytes];
    int unsigned fault;
    logic [HistW-1:0] header;
    for (int i = 0; i < PktBytes; i++) begin
      bytes[i] = byte_t'($urandom);
    end
    for (int i = 0; i < HdrBytes; i++) begin
      header = {header[HistW-9:0], bytes[i]};
    end
    bytes[HdrBytes] = ref_hec(header);
    fault = $urandom_range(99);
    if (fault < 4) begin
      bytes[$urandom_range(HdrBytes)] ^= byte_t'($urandom_range(255, 1));
    end
    for (int i = 0; i < PktBytes; i++) begin
      // Dropped or repeated byte, which moves the packet phase
      if (fault == 4 && i == 9) begin
        continue;
      end
      send(bytes[i]);
      if (fault == 5 && i == 9) begin
        send(bytes[i]);
      end
    end
    // Garbage burst
    if (fault == 6) begin
      repeat ($urandom_range(200, 1)) send(byte_t'($urandom));
    end
  endtask

  initial begin
    rst_n     = 1'b0;
    data      = '0;
    alpha_cfg = 4'd7;
    delta_cfg = 4'd6;
    for (int segment = 0; segment < Segments; segment++) begin
      // Thresholds change only in reset
      rst_n = 1'b0;
      if (segment > 0) begin
        alpha_cfg = 4'($urandom_range(15));
        delta_cfg = 4'($urandom_range(15));
      end
      repeat (2) @(posedge clk);
      @(negedge clk);
      rst_n = 1'b1;
      repeat (PacketsPerSegment) send_packet();
    end

    $display("%0d SYNC entries, %0d lock moves, %0d SYNC losses", entries, moves, losses);
    if (entries > 0 && moves > 0 && losses > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("the properties were not all exercised");
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
