// =============================================================================
// mpsn_adcseq_conv_props_tb.sv : Converter controller properties as concurrent SVA
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_adcseq_conv_props_harness
  import mpsn_adcseq_pkg::*;
#(
    parameter int unsigned MuxW   = 5,
    parameter int unsigned AdcW   = 12,
    parameter int unsigned Cycles = 100000
) (
    input  logic clk_i,
    output logic done_o,
    output logic ok_o
);

  localparam int unsigned NumProps = 13;

  typedef logic [AdcW-1:0] data_t;

  logic               rst_n;
  cycles_t            settle;
  cycles_t            conv_min;
  cycles_t            conv_max;
  fail_t              fail_limit;
  share_t             lock_share;
  logic               restart;
  logic               safe_valid;
  job_t               safe_job;
  logic               safe_pop;
  logic               lock_valid;
  job_t               lock_job;
  logic               lock_pop;
  logic    [MuxW-1:0] sel;
  logic               start;
  logic               abort;
  logic               eoc;
  data_t              data;
  logic               res_valid;
  result_t            res;
  logic               res_pop;
  logic               timeout;
  logic               spurious;
  logic               failed_enter;
  logic               failed;
  logic               busy;

  mpsn_adcseq_conv #(
      .MuxW(MuxW),
      .AdcW(AdcW)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .settle_i      (settle),
      .conv_min_i    (conv_min),
      .conv_max_i    (conv_max),
      .fail_limit_i  (fail_limit),
      .lock_share_i  (lock_share),
      .restart_i     (restart),
      .safe_valid_i  (safe_valid),
      .safe_job_i    (safe_job),
      .safe_pop_o    (safe_pop),
      .lock_valid_i  (lock_valid),
      .lock_job_i    (lock_job),
      .lock_pop_o    (lock_pop),
      .sel_o         (sel),
      .start_o       (start),
      .abort_o       (abort),
      .eoc_i         (eoc),
      .data_i        (data),
      .res_valid_o   (res_valid),
      .res_o         (res),
      .res_pop_i     (res_pop),
      .timeout_o     (timeout),
      .spurious_o    (spurious),
      .failed_enter_o(failed_enter),
      .failed_o      (failed),
      .busy_o        (busy)
  );

  // ===========================================================================
  // Reference conversion, quiet period and FAILED
  // ===========================================================================

  logic    ref_conv_q;
  cycles_t ref_age_q;
  logic    ref_abort_q;
  logic    ref_quiet_q;
  cycles_t ref_quiet_age_q;
  logic    ref_failed_q;
  fail_t   ref_fails_q;
  logic    in_flight;
  cycles_t age;
  logic    ref_good;
  logic    ref_early;
  logic    ref_timeout;
  logic    ref_stray;
  logic    ref_failure;
  logic    ref_restart;
  logic    ref_quiet_cause;

  assign in_flight       = ref_conv_q || start;
  assign age             = start ? '0 : ref_age_q;
  assign ref_good        = in_flight && eoc && (age >= conv_min);
  assign ref_early       = in_flight && eoc && (age < conv_min);
  assign ref_timeout     = in_flight && !eoc && (age >= conv_max);
  assign ref_stray       = eoc && !in_flight;
  assign ref_failure     = ref_early || ref_timeout || (ref_stray && ref_quiet_q);
  assign ref_restart     = restart && ref_failed_q;
  assign ref_quiet_cause = ref_abort_q || ref_early || (ref_stray && ref_quiet_q) || ref_restart;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      ref_conv_q      <= 1'b0;
      ref_age_q       <= '0;
      ref_abort_q     <= 1'b0;
      ref_quiet_q     <= 1'b1;
      ref_quiet_age_q <= cycles_t'(1);
      ref_failed_q    <= 1'b0;
      ref_fails_q     <= '0;
    end else begin
      ref_conv_q  <= in_flight && !eoc && !ref_timeout;
      ref_age_q   <= age + 1'b1;
      ref_abort_q <= ref_timeout;

      if (ref_quiet_cause) begin
        ref_quiet_q     <= 1'b1;
        ref_quiet_age_q <= cycles_t'(1);
      end else if (ref_quiet_q && (ref_quiet_age_q >= conv_max)) begin
        ref_quiet_q <= 1'b0;
      end else if (ref_quiet_q) begin
        ref_quiet_age_q <= ref_quiet_age_q + 1'b1;
      end

      if (ref_restart) begin
        ref_fails_q  <= '0;
        ref_failed_q <= 1'b0;
      end else if (ref_good) begin
        ref_fails_q <= '0;
      end else if (ref_failure) begin
        ref_fails_q  <= (ref_fails_q < fail_limit) ? ref_fails_q + 1'b1 : ref_fails_q;
        ref_failed_q <= ref_failed_q || (ref_fails_q + 1'b1 >= fail_limit);
      end
    end
  end

  // ===========================================================================
  // Result accounting and safety wait
  // ===========================================================================

  logic       take;
  logic       load;
  job_t       taken;
  logic [1:0] owed_q;
  who_t       owed_who_q;
  src_t       owed_src_q;
  logic       res_valid_q;
  logic       res_pop_q;
  logic [2:0] passed_q;

  assign take  = safe_pop || lock_pop;
  assign taken = safe_pop ? safe_job : lock_job;
  assign load  = res_valid && (!res_valid_q || res_pop_q);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      owed_q      <= '0;
      owed_who_q  <= '0;
      owed_src_q  <= '0;
      res_valid_q <= 1'b0;
      res_pop_q   <= 1'b0;
      passed_q    <= '0;
    end else begin
      owed_q      <= owed_q + 2'(take) - 2'(load);
      res_valid_q <= res_valid;
      res_pop_q   <= res_pop;
      if (take) begin
        owed_who_q <= taken.who;
        owed_src_q <= taken.src;
      end
      if (!safe_valid || safe_pop) begin
        passed_q <= '0;
      end else if (lock_pop && (passed_q != '1)) begin
        passed_q <= passed_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  `MPSN_ASSERT(p_one_conversion, start |-> !ref_conv_q, clk_i, rst_n)
  `MPSN_ASSERT(p_start_quiet, start |-> !ref_quiet_q, clk_i, rst_n)
  `MPSN_ASSERT(p_start_failed, start |-> !ref_failed_q, clk_i, rst_n)
  `MPSN_ASSERT(p_abort, abort == ref_abort_q, clk_i, rst_n)
  `MPSN_ASSERT(p_failed, failed == ref_failed_q, clk_i, rst_n)
  `MPSN_ASSERT(p_result_held, res_valid && !res_pop |=> res_valid && $stable(res), clk_i, rst_n)
  `MPSN_ASSERT(p_owed, owed_q <= 2'd1, clk_i, rst_n)
  `MPSN_ASSERT(p_load_owed, load |-> owed_q == 2'd1, clk_i, rst_n)
  `MPSN_ASSERT(p_load_client, load |-> res.who == owed_who_q && res.src == owed_src_q, clk_i, rst_n)
  `MPSN_ASSERT(p_error_zero, res_valid && res.error |-> res.mean == '0, clk_i, rst_n)
  `MPSN_ASSERT(p_one_take, !(safe_pop && lock_pop), clk_i, rst_n)
  `MPSN_ASSERT(p_share_bound, lock_pop && safe_valid |-> 32'(passed_q) < 32'(lock_share), clk_i,
               rst_n)
  `MPSN_ASSERT(p_failed_safety, lock_pop && safe_valid |-> !ref_failed_q, clk_i, rst_n)

  // Attempts whose antecedent held, by property
  int unsigned attempts[NumProps];
  string names[NumProps] = '{
      "p_one_conversion",
      "p_start_quiet",
      "p_start_failed",
      "p_abort",
      "p_failed",
      "p_result_held",
      "p_owed",
      "p_load_owed",
      "p_load_client",
      "p_error_zero",
      "p_one_take",
      "p_share_bound",
      "p_failed_safety"
  };

  // Counted as the macros sample them, so a reset cycle counts nowhere. The
  // unconditional properties count the cycles in which their subject is
  // active (an abort, FAILED, a job owed, a take, a lock job taken while a
  // safety job waits at FAILED).
  logic rst_q;

  always @(posedge clk_i) begin
    rst_q <= rst_n;
    if (rst_n && rst_q) begin
      attempts[0] += 32'(start);
      attempts[1] += 32'(start);
      attempts[2] += 32'(start);
      attempts[3] += 32'(abort);
      attempts[4] += 32'(failed);
      attempts[5] += 32'(res_valid && !res_pop);
      attempts[6] += 32'(owed_q != '0);
      attempts[7] += 32'(load);
      attempts[8] += 32'(load);
      attempts[9] += 32'(res_valid && res.error);
      attempts[10] += 32'(take);
      attempts[11] += 32'(lock_pop && safe_valid);
      attempts[12] += 32'(take && safe_valid && lock_valid && failed);
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  // The converter ends each conversion well, early, late after its abort or
  // never, and gives stray ends at any time. The slot and the queue head
  // stay offered until taken, and the pipeline takes results at a random
  // rate. A reset, which also draws a new configuration, comes now and then.
  typedef struct {
    int    at;
    data_t value;
  } end_t;

  end_t        ends       [$];
  int          cycle;
  logic        slot_full;
  logic        queue_full;
  int unsigned pop_rate;

  function automatic logic chance(int unsigned per_mille);
    return $urandom_range(999) < per_mille;
  endfunction

  function automatic job_t random_job(client_e client);
    job_t job;
    job            = job_t'({$urandom, $urandom});
    job.who.client = client;
    job.mux        = mux_t'($urandom_range((1 << MuxW) - 1));
    return job;
  endfunction

  task automatic draw_config();
    int unsigned low;
    low        = $urandom_range(26, MinConvTime);
    conv_min   = cycles_t'(low);
    conv_max   = cycles_t'($urandom_range(low + 12, low));
    settle     = cycles_t'($urandom_range(4));
    fail_limit = fail_t'($urandom_range(3, 1));
    lock_share = share_t'($urandom_range(3));
    pop_rate   = $urandom_range(900, 100);
  endtask

  task automatic plan_end();
    int unsigned pick;
    end_t        entry;
    pick        = $urandom_range(99);
    entry.value = data_t'($urandom);
    if (pick < 80) begin
      entry.at = cycle + $urandom_range(int'(conv_max), int'(conv_min));
    end else if (pick < 88) begin
      entry.at = cycle + $urandom_range(int'(conv_min) - 1, 1);
    end else if (pick < 94) begin
      entry.at = cycle + int'(conv_max) + 1 + $urandom_range(int'(conv_max) + 2);
    end else begin
      return;
    end
    ends.push_back(entry);
  endtask

  always @(posedge clk_i) begin
    cycle++;
    if (!rst_n) begin
      ends.delete();
      slot_full  = 1'b0;
      queue_full = 1'b0;
    end else begin
      if (start) begin
        plan_end();
      end
      if (safe_pop) begin
        slot_full = 1'b0;
      end
      if (lock_pop) begin
        queue_full = 1'b0;
      end
    end
  end

  task automatic drive();
    eoc  = chance(3);
    data = data_t'($urandom);
    for (int k = ends.size() - 1; k >= 0; k--) begin
      if (ends[k].at == cycle) begin
        eoc  = 1'b1;
        data = ends[k].value;
      end
      if (ends[k].at <= cycle) begin
        ends.delete(k);
      end
    end
    if (!slot_full && chance(150)) begin
      slot_full = 1'b1;
      safe_job  = random_job(ClientSafety);
    end
    if (!queue_full && chance(200)) begin
      queue_full = 1'b1;
      lock_job   = random_job(ClientLock);
    end else if (queue_full && chance(20)) begin
      lock_job.who.id = tag_t'($urandom);
    end
    safe_valid = slot_full;
    lock_valid = queue_full;
    res_pop    = res_valid && chance(pop_rate);
    restart    = !restart && chance(failed ? 30 : 3);
  endtask

  initial begin
    done_o     = 1'b0;
    ok_o       = 1'b0;
    rst_n      = 1'b0;
    cycle      = 0;
    slot_full  = 1'b0;
    queue_full = 1'b0;
    restart    = 1'b0;
    res_pop    = 1'b0;
    eoc        = 1'b0;
    data       = '0;
    safe_job   = '0;
    lock_job   = '0;
    safe_valid = 1'b0;
    lock_valid = 1'b0;
    for (int p = 0; p < NumProps; p++) begin
      attempts[p] = 0;
    end
    draw_config();
    repeat (3) @(negedge clk_i);
    rst_n = 1'b1;

    for (int c = 0; c < Cycles; c++) begin
      @(negedge clk_i);
      if (rst_n && chance(1) && $urandom_range(9) == 0) begin
        rst_n = 1'b0;
        draw_config();
      end else begin
        rst_n = 1'b1;
      end
      drive();
    end

    ok_o = 1'b1;
    $display("conv props, MuxW %0d, AdcW %0d, %0d cycles:", MuxW, AdcW, Cycles);
    for (int p = 0; p < NumProps; p++) begin
      $display("  %s: %0d attempts with the antecedent true", names[p], attempts[p]);
      if (attempts[p] == 0) begin
        ok_o = 1'b0;
      end
    end
    done_o = 1'b1;
  end

endmodule

module mpsn_adcseq_conv_props_tb;

  logic       clk;
  logic [1:0] done;
  logic [1:0] ok;

  initial begin
    clk = 1'b0;
    forever #1.111 clk = !clk;
  end

  mpsn_adcseq_conv_props_harness #(
      .MuxW(5),
      .AdcW(12)
  ) u_default (
      .clk_i (clk),
      .done_o(done[0]),
      .ok_o  (ok[0])
  );

  mpsn_adcseq_conv_props_harness #(
      .MuxW(1),
      .AdcW(16)
  ) u_narrow (
      .clk_i (clk),
      .done_o(done[1]),
      .ok_o  (ok[1])
  );

  initial begin
    wait (done == 2'b11);
    if (ok != 2'b11) begin
      $display("ERROR: a property was never exercised");
      $fatal(1, "vacuous property");
    end
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #1000000;
    $display("ERROR: watchdog");
    $fatal(1, "watchdog");
  end

endmodule
