// =============================================================================
// mpsn_adcseq_cal_formal.sv : Exactly-once proof harness of mpsn_adcseq_cal
// =============================================================================

module mpsn_adcseq_cal_formal
  import mpsn_adcseq_pkg::*;
#(
    parameter int unsigned NumConv = 2,
    parameter int unsigned AdcW    = 10
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic    [NumConv+1:0] load_i,
    input result_t [NumConv+1:0] load_res_i,
    input logic                  mark_i,
    input logic    [        3:0] mark_input_i,
    input logic                  host_rd_i,
    input logic                  host_wr_i,
    input logic    [   SrcW-1:0] host_index_i,
    input cal_t                  host_wdata_i,
    input logic                  host_flip_i
);

  localparam int unsigned NumSources = NumConv + 2;
  localparam int unsigned LockSource = NumConv;
  localparam int unsigned ScanSource = NumConv + 1;
  localparam int unsigned IdW = $bits(scan_entry_t);

  // A result leaves within this many cycles of its pop, and waits at most
  // NumConv + 1 cycles for it
  localparam int unsigned Budget = 7;
  localparam int unsigned WaitMax = NumConv + 1;
  localparam logic [IdW-1:0] MarkId = IdW'(7'h2A);

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // ===========================================================================
  // Sources
  // ===========================================================================

  // Each input is a register that holds its result until it is popped and
  // may take a new one at that edge. One load, chosen by the solver, carries
  // the mark in the low bits of its id, and no other result carries it.
  logic    [NumSources-1:0] present_q;
  result_t                  held_q    [NumSources];
  result_t                  shaped    [NumSources];
  logic    [NumSources-1:0] can_load;
  logic    [NumSources-1:0] loading;
  logic    [NumSources-1:0] mark_load;
  logic    [NumSources-1:0] res_valid;
  result_t                  res       [NumSources];
  logic    [NumSources-1:0] res_pop;
  logic                     mark_free;

  always_comb begin
    for (int k = 0; k < NumSources; k++) begin
      can_load[k]  = !present_q[k] || res_pop[k];
      loading[k]   = load_i[k] && can_load[k];
      mark_load[k] = loading[k] && mark_i && mark_free && (32'(mark_input_i) == k);
      shaped[k]    = load_res_i[k];
      if (k >= NumConv) begin
        shaped[k].error      = 1'b1;
        shaped[k].who.client = (k == LockSource) ? ClientLock : ClientSafety;
      end
      if (shaped[k].error) begin
        shaped[k].mean = '0;
      end else begin
        shaped[k].mean = sample_t'(load_res_i[k].mean[AdcW-1:0]);
      end
      if (shaped[k].who.client == ClientSafety) begin
        shaped[k].who.id[TagW-1] = 1'b0;
      end
      if (mark_load[k]) begin
        shaped[k].who.id[IdW-1:0] = MarkId;
      end else if (shaped[k].who.id[IdW-1:0] == MarkId) begin
        shaped[k].who.id[0] = !MarkId[0];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      present_q <= '0;
      for (int k = 0; k < NumSources; k++) begin
        held_q[k] <= '0;
      end
    end else begin
      for (int k = 0; k < NumSources; k++) begin
        if (loading[k]) begin
          present_q[k] <= 1'b1;
          held_q[k]    <= shaped[k];
        end else if (res_pop[k]) begin
          present_q[k] <= 1'b0;
        end
      end
    end
  end

  assign res_valid = present_q;
  assign res       = held_q;

  // ===========================================================================
  // Unit
  // ===========================================================================

  logic                  host_rd_valid;
  cal_entry_t            host_rd_data;
  logic                  init;
  logic                  lock_valid;
  tag_t                  lock_tag;
  logic       [AdcW-1:0] lock_data;
  logic                  lock_error;
  logic                  safe_valid;
  laser_t                safe_laser;
  logic                  safe_kind;
  logic       [AdcW-1:0] safe_data;
  logic                  safe_error;
  logic                  parity;
  logic                  clamp;
  logic                  lock_error_event;
  logic                  scan_error_event;
  logic                  idle;

  mpsn_adcseq_cal #(
      .NumConv(NumConv),
      .AdcW   (AdcW)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .res_valid_i     (res_valid),
      .res_i           (res),
      .res_pop_o       (res_pop),
      .host_rd_i       (host_rd_i),
      .host_wr_i       (host_wr_i),
      .host_index_i    (host_index_i),
      .host_wdata_i    (host_wdata_i),
      .host_flip_i     (host_flip_i),
      .host_rd_valid_o (host_rd_valid),
      .host_rd_data_o  (host_rd_data),
      .init_o          (init),
      .lock_rsp_valid_o(lock_valid),
      .lock_rsp_tag_o  (lock_tag),
      .lock_rsp_data_o (lock_data),
      .lock_rsp_error_o(lock_error),
      .safe_valid_o    (safe_valid),
      .safe_laser_o    (safe_laser),
      .safe_kind_o     (safe_kind),
      .safe_data_o     (safe_data),
      .safe_error_o    (safe_error),
      .parity_o        (parity),
      .clamp_o         (clamp),
      .lock_error_o    (lock_error_event),
      .scan_error_o    (scan_error_event),
      .idle_o          (idle)
  );

  // ===========================================================================
  // Register block contract
  // ===========================================================================

  // A host read is held with its index until answered, and neither reads
  // nor writes come in init. A write comes with no read open, and otherwise
  // in any cycle, because no property depends on the stored entries.
  logic            host_rd_q;
  logic            host_rd_valid_q;
  logic [SrcW-1:0] host_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_rd_q       <= 1'b0;
      host_rd_valid_q <= 1'b0;
      host_index_q    <= '0;
    end else begin
      host_rd_q       <= host_rd_i;
      host_rd_valid_q <= host_rd_valid;
      host_index_q    <= host_index_i;
    end
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    if (host_rd_i) begin
      assume (!init);
    end
    if (host_rd_q && !host_rd_valid_q && started_q && rst_ni) begin
      assume (host_rd_i && host_index_i == host_index_q);
    end
    if (host_wr_i) begin
      assume (!init && !host_rd_i);
    end
  end

  // ===========================================================================
  // Reference counts
  // ===========================================================================

  typedef enum logic [1:0] {
    MarkFree,
    MarkWaiting,
    MarkFlight,
    MarkGone
  } mark_e;

  logic          pop_any;
  logic          leave;
  logic          mark_on_lock;
  logic          mark_on_safe;
  logic          mark_out;
  logic    [3:0] flight_q;
  logic    [3:0] wait_q        [NumSources];
  mark_e         mark_q;
  logic    [3:0] mark_source_q;
  logic    [3:0] mark_age_q;
  result_t       mark_result_q;

  assign pop_any      = res_pop != '0;
  assign leave        = lock_valid || safe_valid;
  assign mark_free    = mark_q == MarkFree;
  assign mark_on_lock = lock_valid && lock_tag[IdW-1:0] == MarkId;
  assign mark_on_safe = safe_valid && {safe_kind, safe_laser} == MarkId;
  assign mark_out     = mark_on_lock || mark_on_safe;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q      <= '0;
      mark_q        <= MarkFree;
      mark_source_q <= '0;
      mark_age_q    <= '0;
      mark_result_q <= '0;
      for (int k = 0; k < NumSources; k++) begin
        wait_q[k] <= '0;
      end
    end else begin
      flight_q <= flight_q + 4'(pop_any) - 4'(leave);
      for (int k = 0; k < NumSources; k++) begin
        if (!present_q[k] || res_pop[k]) begin
          wait_q[k] <= '0;
        end else if (wait_q[k] != '1) begin
          wait_q[k] <= wait_q[k] + 1'b1;
        end
      end
      case (mark_q)
        MarkFree: begin
          for (int k = 0; k < NumSources; k++) begin
            if (mark_load[k]) begin
              mark_q        <= MarkWaiting;
              mark_source_q <= 4'(k);
              mark_result_q <= shaped[k];
            end
          end
        end
        MarkWaiting: begin
          if (res_pop[mark_source_q]) begin
            mark_q     <= MarkFlight;
            mark_age_q <= 4'd1;
          end
        end
        MarkFlight: begin
          if (mark_out) begin
            mark_q <= MarkGone;
          end else if (mark_age_q != '1) begin
            mark_age_q <= mark_age_q + 1'b1;
          end
        end
        default: begin
        end
      endcase
    end
  end

  // ===========================================================================
  // Converter pace
  // ===========================================================================

  // Two good results of one converter are popped at least NumConv + 1
  // cycles apart, which follows from the 20-cycle minimum conversion. The
  // host read bound holds only while that pace held from reset on.
  logic [3:0] since_good_q[NumConv];
  logic       pace_ok_q;
  logic       pace_break;

  always_comb begin
    pace_break = 1'b0;
    for (int k = 0; k < NumConv; k++) begin
      if (res_pop[k] && !held_q[k].error && 32'(since_good_q[k]) < NumConv + 1) begin
        pace_break = 1'b1;
      end
    end
  end

  logic [3:0] host_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pace_ok_q   <= 1'b1;
      host_wait_q <= '0;
      for (int k = 0; k < NumConv; k++) begin
        since_good_q[k] <= '1;
      end
    end else begin
      if (pace_break) begin
        pace_ok_q <= 1'b0;
      end
      for (int k = 0; k < NumConv; k++) begin
        if (res_pop[k] && !held_q[k].error) begin
          since_good_q[k] <= 4'd1;
        end else if (since_good_q[k] != '1) begin
          since_good_q[k] <= since_good_q[k] + 1'b1;
        end
      end
      if (!host_rd_i || host_rd_valid) begin
        host_wait_q <= '0;
      end else if (host_wait_q != '1) begin
        host_wait_q <= host_wait_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    if (started_q && rst_ni) begin
      // Pops
      p_pop_legal : assert ((res_pop & (res_pop - 1'b1)) == '0 && (res_pop & ~res_valid) == '0);
      p_work : assert (res_valid == '0 || pop_any);

      // Exactly once, on the right port, within the budget
      p_mark_once : assert (!mark_out || mark_q == MarkFlight);
      p_mark_budget : assert (mark_q != MarkFlight || 32'(mark_age_q) <= Budget);
      p_mark_port :
      assert (!mark_out || (mark_result_q.who.client == ClientLock ? mark_on_lock : mark_on_safe));
      p_mark_tag : assert (!mark_on_lock || lock_tag == mark_result_q.who.id);
      p_mark_error :
      assert (!mark_out || !mark_result_q.error ||
              (mark_on_lock ? lock_error && lock_data == '0 : safe_error && safe_data == '0));

      // No result made up, and idle exactly when none is inside
      p_one_port : assert (!(lock_valid && safe_valid));
      p_no_phantom : assert (!leave || flight_q != '0);
      p_idle : assert (idle == (flight_q == '0));

      // Host reads
      p_host_answer : assert (!host_rd_valid || (host_rd_i && host_wait_q != '0));
      p_host_bound : assert (!pace_ok_q || 32'(host_wait_q) <= WaitMax);
    end
  end

  for (genvar k = 0; k < NumSources; k++) begin : g_wait
    always_comb begin
      if (started_q && rst_ni) begin
        p_wait_bound : assert (32'(wait_q[k]) <= WaitMax);
      end
    end
  end

  // Each input picked, a full round, a marked result of each client, a
  // parity error and a host read that waited
  always_comb begin
    if (started_q && rst_ni) begin
      v_lock_mark : cover (mark_on_lock && mark_q == MarkFlight);
      v_safe_mark : cover (mark_on_safe && mark_q == MarkFlight && !safe_error);
      v_all_waiting : cover (res_valid == '1);
      v_parity : cover (parity);
      v_host_waited : cover (host_rd_valid && host_wait_q > 4'd1);
      v_lock_queue : cover (res_pop[LockSource]);
      v_scan_queue : cover (res_pop[ScanSource]);
    end
  end

endmodule
