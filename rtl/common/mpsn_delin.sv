// =============================================================================
// mpsn_delin.sv : 16-phase HEC packet delineator
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_delin
  import mpsn_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  byte_t              data_i,
    input  logic         [3:0] alpha_i,
    input  logic         [3:0] delta_i,
    output delin_state_e       state_o,
    output phase_t             byte_index_o,
    output logic               hdr_valid_o,
    output logic               hdr_good_o,
    output logic               last_good_o,
    output logic               lock_moved_o,
    output logic               sync_lost_o
);

  localparam int unsigned HistW = 8 * HdrBytes;
  localparam int unsigned FillW = 3;
  localparam int unsigned RunW = 4;
  localparam int unsigned NumPhases = PktBytes;
  localparam logic [FillW-1:0] FillFull = FillW'(HdrBytes);
  localparam logic [RunW-1:0] RunMax = '1;
  localparam phase_t HecIndex = phase_t'(HdrBytes);

  // ===========================================================================
  // Header window
  // ===========================================================================

  logic   [HistW-1:0] hist_q;
  logic   [FillW-1:0] fill_q;
  phase_t             phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_q  <= '0;
      fill_q  <= '0;
      phase_q <= '0;
    end else begin
      hist_q  <= {hist_q[HistW-9:0], data_i};
      phase_q <= phase_q + phase_t'(1);
      if (fill_q != FillFull) begin
        fill_q <= fill_q + FillW'(1);
      end
    end
  end

  // ===========================================================================
  // Header check stage
  // ===========================================================================

  // The verdict on the six bytes ending at data_i is registered, so it is
  // seen one cycle after the HEC byte, at the phase recorded with it.
  logic   check_valid_q;
  logic   check_good_q;
  phase_t check_phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_valid_q <= 1'b0;
      check_good_q  <= 1'b0;
      check_phase_q <= '0;
    end else begin
      check_valid_q <= (fill_q == FillFull);
      check_good_q  <= (hec_of(hist_q) == data_i);
      check_phase_q <= phase_q;
    end
  end

  // ===========================================================================
  // Thresholds
  // ===========================================================================

  logic [RunW-1:0] alpha;
  logic [RunW-1:0] delta;

  assign alpha = (alpha_i == '0) ? RunW'(1) : alpha_i;
  assign delta = (delta_i == '0) ? RunW'(1) : delta_i;

  // ===========================================================================
  // Per-phase good runs
  // ===========================================================================

  logic [NumPhases-1:0][RunW-1:0] run_q;
  logic [     RunW-1:0]           run_old;
  logic [     RunW-1:0]           run_new;
  logic                           run_reached;

  assign run_old = run_q[check_phase_q];

  always_comb begin
    if (!check_good_q) begin
      run_new = '0;
    end else if (run_old == RunMax) begin
      run_new = RunMax;
    end else begin
      run_new = run_old + RunW'(1);
    end
  end

  assign run_reached = check_good_q && (run_new >= delta);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= '0;
    end else if (check_valid_q) begin
      run_q[check_phase_q] <= run_new;
    end
  end

  // ===========================================================================
  // Move candidates
  // ===========================================================================

  // A failing lock moves to the ready phase whose header comes next
  logic   [NumPhases-1:0] ready;
  logic   [NumPhases-1:0] ready_after;
  logic                   ready_any;
  phase_t                 ready_step;
  phase_t                 ready_phase;

  always_comb begin
    for (int p = 0; p < NumPhases; p++) begin
      ready[p] = (run_q[p] >= delta) && (phase_t'(p) != check_phase_q);
    end
    ready_after = (ready >> (check_phase_q + phase_t'(1)))
                | (ready << (NumPhases - 32'(check_phase_q) - 1));
    ready_any = |ready;
    ready_step = '0;
    for (int p = NumPhases - 1; p >= 0; p--) begin
      if (ready_after[p]) begin
        ready_step = phase_t'(p);
      end
    end
    ready_phase = check_phase_q + phase_t'(1) + ready_step;
  end

  // ===========================================================================
  // Lock state
  // ===========================================================================

  // A run of more than DELTA good headers, or a saturated one, holds the lock
  // against a single bad header. A bad header that ends a shorter run marks
  // the lock failing, and it stays failing until its run is long again.
  logic              sync_q;
  logic              sync_d;
  phase_t            lock_q;
  phase_t            lock_d;
  logic   [RunW-1:0] bad_q;
  logic   [RunW-1:0] bad_d;
  logic              failing_q;
  logic              failing_d;
  logic              last_good_q;
  logic              last_good_d;
  logic              lock_moved_q;
  logic              lock_moved_d;
  logic              sync_lost_q;
  logic              sync_lost_d;
  logic              at_lock;
  logic   [RunW-1:0] bad_next;
  logic              old_held;
  logic              new_held;

  assign at_lock  = sync_q && (check_phase_q == lock_q);
  assign bad_next = (bad_q == RunMax) ? RunMax : bad_q + RunW'(1);
  assign old_held = (run_old > delta) || (run_old == RunMax);
  assign new_held = (run_new > delta) || (run_new == RunMax);

  always_comb begin
    sync_d       = sync_q;
    lock_d       = lock_q;
    bad_d        = bad_q;
    failing_d    = failing_q;
    last_good_d  = last_good_q;
    lock_moved_d = 1'b0;
    sync_lost_d  = 1'b0;

    if (check_valid_q) begin
      if (!sync_q) begin
        // Enter on the first phase whose run reaches DELTA
        if (run_reached) begin
          sync_d      = 1'b1;
          lock_d      = check_phase_q;
          bad_d       = '0;
          failing_d   = 1'b0;
          last_good_d = 1'b1;
        end
      end else if (at_lock) begin
        if (check_good_q) begin
          bad_d       = '0;
          failing_d   = failing_q && !new_held;
          last_good_d = 1'b1;
        end else if (!old_held && ready_any) begin
          // A ready phase wins over ALPHA, so the ring stays in SYNC
          lock_d       = ready_phase;
          bad_d        = '0;
          failing_d    = 1'b0;
          last_good_d  = 1'b1;
          lock_moved_d = 1'b1;
        end else if (bad_next >= alpha) begin
          sync_d      = 1'b0;
          bad_d       = '0;
          failing_d   = 1'b0;
          last_good_d = 1'b0;
          sync_lost_d = 1'b1;
        end else begin
          bad_d       = bad_next;
          failing_d   = !old_held;
          last_good_d = 1'b0;
        end
      end else if (run_reached && failing_q) begin
        lock_d       = check_phase_q;
        bad_d        = '0;
        failing_d    = 1'b0;
        last_good_d  = 1'b1;
        lock_moved_d = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q       <= 1'b0;
      lock_q       <= '0;
      bad_q        <= '0;
      failing_q    <= 1'b0;
      last_good_q  <= 1'b0;
      lock_moved_q <= 1'b0;
      sync_lost_q  <= 1'b0;
    end else begin
      sync_q       <= sync_d;
      lock_q       <= lock_d;
      bad_q        <= bad_d;
      failing_q    <= failing_d;
      last_good_q  <= last_good_d;
      lock_moved_q <= lock_moved_d;
      sync_lost_q  <= sync_lost_d;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  logic any_run;

  always_comb begin
    any_run = 1'b0;
    for (int p = 0; p < NumPhases; p++) begin
      any_run = any_run | (run_q[p] != '0);
    end
  end

  always_comb begin
    if (sync_q) begin
      state_o = DelinSync;
    end else if (any_run) begin
      state_o = DelinPresync;
    end else begin
      state_o = DelinHunt;
    end
  end

  // The HEC byte of the locked packet was at phase lock_q
  assign byte_index_o = phase_q - lock_q + HecIndex;
  assign hdr_valid_o  = check_valid_q && at_lock;
  assign hdr_good_o   = check_good_q;
  assign last_good_o  = last_good_q;
  assign lock_moved_o = lock_moved_q;
  assign sync_lost_o  = sync_lost_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MPSN_ASSERT_KNOWN(a_state_known, state_o, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_pulses_known, {hdr_valid_o, lock_moved_o, sync_lost_o}, clk_i, rst_ni)
  `MPSN_ASSERT(a_hdr_only_in_sync, hdr_valid_o |-> state_o == DelinSync, clk_i, rst_ni)
  `MPSN_ASSERT(a_hdr_at_byte_six, hdr_valid_o |-> byte_index_o == phase_t'(HdrBytes + 1), clk_i, rst_ni)
  `MPSN_ASSERT(a_move_in_sync, lock_moved_o |-> state_o == DelinSync, clk_i, rst_ni)
  `MPSN_ASSERT(a_lost_out_of_sync, sync_lost_o |-> state_o != DelinSync, clk_i, rst_ni)
  `MPSN_ASSERT(a_last_good_in_sync, last_good_o |-> state_o == DelinSync, clk_i, rst_ni)
  `MPSN_ASSERT(a_failing_in_sync, failing_q |-> sync_q, clk_i, rst_ni)

endmodule
