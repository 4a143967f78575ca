// =============================================================================
// mpsn_wlock_regs_formal.sv : Window answer proof harness of mpsn_wlock_regs
// =============================================================================

module mpsn_wlock_regs_formal
  import mpsn_wlock_pkg::*;
#(
    parameter int unsigned NumChannels = 32
) (
    input logic                                          clk_i,
    input logic                                          rst_ni,
    input logic         [   ApbAddrW-1:0]                paddr_i,
    input logic                                          psel_i,
    input logic                                          penable_i,
    input logic                                          pwrite_i,
    input word_t                                         pwdata_i,
    input logic         [            3:0]                pstrb_i,
    input logic         [            2:0]                pprot_i,
    input logic                                          host_ready_i,
    input logic                                          host_done_i,
    input word_t                                         host_rdata_i,
    input logic                                          init_done_i,
    input sched_count_t                                  counts_i,
    input logic                                          hold_i,
    input logic                                          dac_waiting_i,
    input logic         [NumChannels-1:0][NumEvents-1:0] events_i,
    input logic         [NumChannels-1:0]                pending_i,
    input logic         [NumChannels-1:0]                locked_i
);

  localparam int unsigned WindowEnd = WindowBase + NumChannels * WindowStride;
  localparam int unsigned CountW = 2;

  word_t                      prdata;
  logic                       pready;
  logic                       pslverr;
  logic                       run;
  logic     [      SlotW-1:0] slot_cycles;
  logic     [   TimeoutW-1:0] adc_timeout;
  profile_t [NumProfiles-1:0] profiles;
  logic                       host_valid;
  host_op_t                   host_op;
  logic                       ev_clear_valid;
  chan_t                      ev_clear_chan;
  events_t                    ev_clear_bits;
  events_t                    events         [NumChannels];
  logic     [NumChannels-1:0] irq_enable;
  events_t                    irq_event_mask;

  always_comb begin
    for (int c = 0; c < NumChannels; c++) begin
      events[c] = events_i[c];
    end
  end

  mpsn_wlock_regs #(
      .NumChannels(NumChannels),
      .AdcW       (12)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .paddr_i         (paddr_i),
      .psel_i          (psel_i),
      .penable_i       (penable_i),
      .pwrite_i        (pwrite_i),
      .pwdata_i        (pwdata_i),
      .pstrb_i         (pstrb_i),
      .pprot_i         (pprot_i),
      .prdata_o        (prdata),
      .pready_o        (pready),
      .pslverr_o       (pslverr),
      .run_o           (run),
      .slot_cycles_o   (slot_cycles),
      .adc_timeout_o   (adc_timeout),
      .profiles_o      (profiles),
      .host_valid_o    (host_valid),
      .host_op_o       (host_op),
      .host_ready_i    (host_ready_i),
      .host_done_i     (host_done_i),
      .host_rdata_i    (host_rdata_i),
      .init_done_i     (init_done_i),
      .counts_i        (counts_i),
      .hold_i          (hold_i),
      .dac_waiting_i   (dac_waiting_i),
      .ev_clear_valid_o(ev_clear_valid),
      .ev_clear_chan_o (ev_clear_chan),
      .ev_clear_bits_o (ev_clear_bits),
      .events_i        (events),
      .pending_i       (pending_i),
      .locked_i        (locked_i),
      .irq_enable_o    (irq_enable),
      .irq_event_mask_o(irq_event_mask)
  );

  // ===========================================================================
  // APB master
  // ===========================================================================

  // The master follows APB4 and is never reset. An access phase follows
  // each setup cycle and holds its address, direction, data and strobes
  // until pready. Reset may be asserted at any cycle after the first.
  localparam int unsigned BusW = ApbAddrW + 1 + $bits(word_t) + 4;

  logic            started_q = 1'b0;
  logic            setup_q = 1'b0;
  logic            waiting_q = 1'b0;
  logic [BusW-1:0] bus_q;
  logic [BusW-1:0] bus;
  logic            access;

  assign bus    = {paddr_i, pwrite_i, pwdata_i, pstrb_i};
  assign access = psel_i && penable_i;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    setup_q   <= psel_i && !penable_i;
    waiting_q <= access && !pready;
    bus_q     <= bus;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    assume (!penable_i || psel_i);
    if (setup_q || waiting_q) begin
      assume (access && (bus == bus_q));
    end else begin
      assume (!penable_i);
    end
  end

  // ===========================================================================
  // Engine
  // ===========================================================================

  // Any ready at any time, and one done for each taken operation, in any
  // later cycle. The engine is reset with the block.
  logic engine_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      engine_open_q <= 1'b0;
    end else if (host_valid && host_ready_i) begin
      engine_open_q <= 1'b1;
    end else if (host_done_i) begin
      engine_open_q <= 1'b0;
    end
  end

  always_comb begin
    assume (!host_done_i || engine_open_q);
  end

  // ===========================================================================
  // Reference decode
  // ===========================================================================

  // A window access that passes every check, from the address map alone
  int unsigned address;
  int unsigned register;
  logic        in_window;
  logic        window_ok;
  host_op_t    expected;

  assign address   = 32'(paddr_i);
  assign register  = (address % WindowStride) / 4;
  assign in_window = (address >= WindowBase) && (address < WindowEnd) && (address % 4 == 0);

  always_comb begin
    window_ok = in_window;
    if (pwrite_i) begin
      if (pstrb_i != 4'hF || register > 5) begin
        window_ok = 1'b0;
      end
      if (register == 5 && (pwdata_i[2:0] == 3'd0 || pwdata_i[2:0] == 3'd7)) begin
        window_ok = 1'b0;
      end
    end
  end

  always_comb begin
    expected.chan      = chan_t'((address - WindowBase) / WindowStride);
    expected.reg_index = win_reg_e'(register);
    expected.wdata     = pwdata_i;
    if (!pwrite_i) begin
      expected.kind = OpRead;
    end else if (register == 5) begin
      expected.kind = OpCommand;
    end else begin
      expected.kind = OpWrite;
    end
  end

  // ===========================================================================
  // Access tracking
  // ===========================================================================

  logic                  open_q;
  logic                  start;
  logic                  window_q;
  logic     [CountW-1:0] taken_q;
  logic     [CountW-1:0] dones_q;
  logic                  done_last_q;
  host_op_t              expected_q;
  logic                  taken;
  logic     [       3:0] answers_q;

  assign start = rst_ni && access && !open_q;
  assign taken = host_valid && host_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q      <= 1'b0;
      window_q    <= 1'b0;
      taken_q     <= '0;
      dones_q     <= '0;
      done_last_q <= 1'b0;
      expected_q  <= '0;
      answers_q   <= '0;
    end else begin
      open_q      <= access && !pready;
      done_last_q <= host_done_i;
      if (start) begin
        window_q   <= window_ok;
        taken_q    <= '0;
        dones_q    <= '0;
        expected_q <= expected;
      end else begin
        if (access && pready) begin
          window_q <= 1'b0;
        end
        if (taken && taken_q != '1) begin
          taken_q <= taken_q + 1'b1;
        end
        if (host_done_i && dones_q != '1) begin
          dones_q <= dones_q + 1'b1;
        end
      end
      if (access && pready && window_q && answers_q != '1) begin
        answers_q <= answers_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    if (started_q && rst_ni) begin
      p_ready_in_access : assert (!pready || access);
      p_error_with_ready : assert (!pslverr || pready);
      p_immediate : assert (!(start && !window_ok) || pready);
      p_window_waits : assert (!(start && window_ok) || !pready);
      p_ready_after_done :
      assert (!(pready && !start) || (window_q && done_last_q && taken_q == 1 && dones_q == 1));
      p_done_answered : assert (!(window_q && done_last_q) || pready);
      p_valid_in_window : assert (!host_valid || (window_q && !start && taken_q == 0));
      p_valid_raised : assert (!(window_q && !start && taken_q == 0) || host_valid);
      p_one_op : assert (taken_q <= 1);
      p_op_fields : assert (!host_valid || host_op == expected_q);
    end
  end

  // A wait of several cycles before the engine takes the operation, two
  // window answers in a row, and an answer after a reset that cut a window
  // access short
  logic waited_q;
  logic window_last_q;
  logic reset_hit_q = 1'b0;

  always_ff @(posedge clk_i) begin
    window_last_q <= window_q;
    if (!rst_ni && window_last_q) begin
      reset_hit_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waited_q <= 1'b0;
    end else if (start) begin
      waited_q <= 1'b0;
    end else if (host_valid && !host_ready_i) begin
      waited_q <= 1'b1;
    end
  end

  always_comb begin
    if (started_q && rst_ni) begin
      v_window_read : cover (pready && window_q && expected_q.kind == OpRead);
      v_window_command : cover (pready && window_q && expected_q.kind == OpCommand);
      v_window_error : cover (start && in_window && pslverr);
      v_waited : cover (pready && window_q && waited_q);
      v_two_answers : cover (answers_q == 2 && start && window_ok);
      v_after_reset : cover (reset_hit_q && pready && window_q);
    end
  end

endmodule
