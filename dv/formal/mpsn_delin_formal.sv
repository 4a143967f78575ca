// =============================================================================
// mpsn_delin_formal.sv : Lock rule proof harness of the delineator
// =============================================================================

module mpsn_delin_formal
  import mpsn_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input byte_t        data_i,
    input logic   [3:0] alpha_i,
    input logic   [3:0] delta_i,
    input phase_t       track_i
);

  localparam int unsigned HistW = 40;
  localparam int unsigned RunW = 4;
  localparam logic [RunW-1:0] RunMax = '1;

  delin_state_e state;
  phase_t       byte_index;
  logic         hdr_valid;
  logic         hdr_good;
  logic         last_good;
  logic         lock_moved;
  logic         sync_lost;

  mpsn_delin u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .data_i      (data_i),
      .alpha_i     (alpha_i),
      .delta_i     (delta_i),
      .state_o     (state),
      .byte_index_o(byte_index),
      .hdr_valid_o (hdr_valid),
      .hdr_good_o  (hdr_good),
      .last_good_o (last_good),
      .lock_moved_o(lock_moved),
      .sync_lost_o (sync_lost)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================

  // ALPHA and DELTA are any values held from reset on. The tracked phase is
  // any one phase, so a proof on it holds for all sixteen.
  logic            started_q = 1'b0;
  logic [     3:0] alpha_q;
  logic [     3:0] delta_q;
  phase_t          track_q;
  logic [RunW-1:0] alpha;
  logic [RunW-1:0] delta;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    if (!started_q) begin
      alpha_q <= alpha_i;
      delta_q <= delta_i;
      track_q <= track_i;
    end
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end else begin
      assume (alpha_i == alpha_q && delta_i == delta_q);
    end
  end

  assign alpha = (alpha_q == '0) ? RunW'(1) : alpha_q;
  assign delta = (delta_q == '0) ? RunW'(1) : delta_q;

  // ===========================================================================
  // Reference header check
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

  logic   [HistW-1:0] hist_q;
  logic   [      2:0] fill_q;
  phase_t             phase_q;
  logic               checked;
  logic               good;

  assign checked = fill_q == 3'd5;
  assign good    = checked && (ref_hec(hist_q) == data_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_q  <= '0;
      fill_q  <= '0;
      phase_q <= '0;
    end else begin
      hist_q  <= {hist_q[HistW-9:0], data_i};
      phase_q <= phase_q + 1'b1;
      if (!checked) begin
        fill_q <= fill_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Reference counts
  // ===========================================================================

  // Good run of the tracked phase, taken from the registered verdict so
  // that it lines up with the run counts of the delineator
  logic            good_q;
  logic            checked_q;
  phase_t          check_phase_q;
  logic [RunW-1:0] run_q;
  logic [RunW-1:0] run_next;
  logic            at_track;
  logic            reach;
  logic            reach_q;

  assign at_track = checked_q && check_phase_q == track_q;
  assign run_next = !good_q ? '0 : (run_q == RunMax) ? RunMax : run_q + 1'b1;
  assign reach    = at_track && good_q && run_next >= delta;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      good_q        <= 1'b0;
      checked_q     <= 1'b0;
      check_phase_q <= '0;
      run_q         <= '0;
      reach_q       <= 1'b0;
    end else begin
      good_q        <= good;
      checked_q     <= checked;
      check_phase_q <= phase_q;
      reach_q       <= reach;
      if (at_track) begin
        run_q <= run_next;
      end
    end
  end

  // Consecutive bad headers at the locked phase, seen at the outputs. A lock
  // move or a state other than SYNC starts the count again.
  logic [RunW-1:0] bad_q;
  logic [RunW-1:0] bad_base;

  assign bad_base = (state == DelinSync && !lock_moved) ? bad_q : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bad_q <= '0;
    end else if (hdr_valid && !hdr_good) begin
      bad_q <= (bad_base == RunMax) ? RunMax : bad_base + 1'b1;
    end else if (hdr_valid) begin
      bad_q <= '0;
    end else begin
      bad_q <= bad_base;
    end
  end

  // The tracked phase as the lock is failing from a bad header that ends a
  // run of DELTA or fewer good headers until its run passes DELTA or
  // saturates. The lock is read from the byte index.
  phase_t lock_now;
  logic   locked_track;
  logic   locked_track_q;
  logic   held_before;
  logic   held_after;
  logic   failing_q;
  logic   may_move;
  logic   may_move_q;

  assign lock_now     = phase_q - byte_index + phase_t'(HdrBytes);
  assign locked_track = (state == DelinSync) && (lock_now == track_q);
  assign held_before  = (run_q > delta) || (run_q == RunMax);
  assign held_after   = (run_next > delta) || (run_next == RunMax);
  assign may_move     = locked_track && (at_track ? !good_q && !held_before : failing_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      failing_q      <= 1'b0;
      locked_track_q <= 1'b0;
      may_move_q     <= 1'b0;
    end else begin
      locked_track_q <= locked_track;
      may_move_q     <= may_move;
      if (!locked_track) begin
        failing_q <= 1'b0;
      end else if (at_track) begin
        failing_q <= good_q ? failing_q && !held_after : !held_before;
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    if (started_q && rst_ni) begin
      p_verdict : assert (!hdr_valid || hdr_good == good_q);
      p_move_needs_failing : assert (!lock_moved || !locked_track_q || may_move_q);
      p_alpha_leaves : assert (state != DelinSync || lock_moved || bad_q < alpha);
      p_lost_at_alpha : assert (!sync_lost || bad_q == alpha);
      p_delta_enters : assert (!reach_q || state == DelinSync);
    end
  end

  // The run count of the tracked phase equals that of the delineator. This
  // helper is proved with the rest and lets the engine close the proof.
  always_comb begin
    if (started_q && rst_ni) begin
      l_run_matches : assert (u_dut.run_q[track_q] == run_q);
      l_failing_matches : assert (!locked_track || u_dut.failing_q == failing_q);
      // Backs the coverage exclusion of the saturation arm of the bad count
      l_bad_below_max : assert (u_dut.bad_q != RunMax);
    end
  end

  always_comb begin
    if (started_q && rst_ni) begin
      v_moved : cover (lock_moved);
      v_lost : cover (sync_lost);
    end
  end

endmodule
