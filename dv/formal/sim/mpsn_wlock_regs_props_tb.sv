// =============================================================================
// mpsn_wlock_regs_props_tb.sv : Window answer properties as concurrent SVA
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_wlock_regs_props_harness
  import mpsn_wlock_pkg::*;
#(
    parameter int unsigned NumChannels = 32,
    parameter int unsigned Accesses    = 6000
) (
    input  logic clk_i,
    output logic done_o,
    output logic ok_o
);

  localparam int unsigned WindowEnd = WindowBase + NumChannels * WindowStride;
  localparam int unsigned CountW = 2;

  logic                           rst_n;
  logic         [   ApbAddrW-1:0] paddr;
  logic                           psel;
  logic                           penable;
  logic                           pwrite;
  word_t                          pwdata;
  logic         [            3:0] pstrb;
  word_t                          prdata;
  logic                           pready;
  logic                           pslverr;
  logic                           run;
  logic         [      SlotW-1:0] slot_cycles;
  logic         [   TimeoutW-1:0] adc_timeout;
  profile_t     [NumProfiles-1:0] profiles;
  logic                           host_valid;
  host_op_t                       host_op;
  logic                           host_ready;
  logic                           host_done;
  word_t                          host_rdata;
  sched_count_t                   counts;
  logic                           ev_clear_valid;
  chan_t                          ev_clear_chan;
  events_t                        ev_clear_bits;
  events_t                        events         [NumChannels];
  logic         [NumChannels-1:0] pending;
  logic         [NumChannels-1:0] locked;
  logic         [NumChannels-1:0] irq_enable;
  events_t                        irq_event_mask;

  mpsn_wlock_regs #(
      .NumChannels(NumChannels),
      .AdcW       (12)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .paddr_i         (paddr),
      .psel_i          (psel),
      .penable_i       (penable),
      .pwrite_i        (pwrite),
      .pwdata_i        (pwdata),
      .pstrb_i         (pstrb),
      .pprot_i         (3'b000),
      .prdata_o        (prdata),
      .pready_o        (pready),
      .pslverr_o       (pslverr),
      .run_o           (run),
      .slot_cycles_o   (slot_cycles),
      .adc_timeout_o   (adc_timeout),
      .profiles_o      (profiles),
      .host_valid_o    (host_valid),
      .host_op_o       (host_op),
      .host_ready_i    (host_ready),
      .host_done_i     (host_done),
      .host_rdata_i    (host_rdata),
      .init_done_i     (1'b1),
      .counts_i        (counts),
      .hold_i          (1'b0),
      .dac_waiting_i   (1'b0),
      .ev_clear_valid_o(ev_clear_valid),
      .ev_clear_chan_o (ev_clear_chan),
      .ev_clear_bits_o (ev_clear_bits),
      .events_i        (events),
      .pending_i       (pending),
      .locked_i        (locked),
      .irq_enable_o    (irq_enable),
      .irq_event_mask_o(irq_event_mask)
  );

  // ===========================================================================
  // Engine model
  // ===========================================================================

  // Ready at random, and each taken operation done 1 to 16 cycles later
  logic       open_q;
  logic [4:0] delay_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      open_q     <= 1'b0;
      delay_q    <= '0;
      host_ready <= 1'b0;
      host_done  <= 1'b0;
      host_rdata <= '0;
    end else begin
      host_ready <= ($urandom_range(99) < 40);
      host_done  <= 1'b0;
      if (host_valid && host_ready) begin
        open_q  <= 1'b1;
        delay_q <= 5'($urandom_range(15));
      end else if (open_q && delay_q == '0) begin
        open_q     <= 1'b0;
        host_done  <= 1'b1;
        host_rdata <= $urandom;
      end else if (open_q) begin
        delay_q <= delay_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    counts <= sched_count_t'($urandom);
    for (int c = 0; c < NumChannels; c++) begin
      events[c] <= events_t'($urandom);
    end
    pending <= NumChannels'({$urandom, $urandom});
    locked  <= NumChannels'({$urandom, $urandom});
  end

  // ===========================================================================
  // Reference decode and access tracking
  // ===========================================================================

  int unsigned address;
  int unsigned register;
  logic        in_window;
  logic        window_ok;
  host_op_t    expected;
  logic        access;
  logic        start;
  logic        taken;

  assign address   = 32'(paddr);
  assign register  = (address % WindowStride) / 4;
  assign in_window = (address >= WindowBase) && (address < WindowEnd) && (address % 4 == 0);
  assign access    = psel && penable;
  assign taken     = host_valid && host_ready;

  always_comb begin
    window_ok = in_window;
    if (pwrite) begin
      if (pstrb != 4'hF || register > 5) begin
        window_ok = 1'b0;
      end
      if (register == 5 && (pwdata[2:0] == 3'd0 || pwdata[2:0] == 3'd7)) begin
        window_ok = 1'b0;
      end
    end
  end

  always_comb begin
    expected.chan      = chan_t'((address - WindowBase) / WindowStride);
    expected.reg_index = win_reg_e'(register);
    expected.wdata     = pwdata;
    if (!pwrite) begin
      expected.kind = OpRead;
    end else if (register == 5) begin
      expected.kind = OpCommand;
    end else begin
      expected.kind = OpWrite;
    end
  end

  logic                  open_access_q;
  logic                  window_q;
  logic     [CountW-1:0] taken_q;
  logic     [CountW-1:0] dones_q;
  logic                  done_last_q;
  host_op_t              expected_q;

  assign start = rst_n && access && !open_access_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      open_access_q <= 1'b0;
      window_q      <= 1'b0;
      taken_q       <= '0;
      dones_q       <= '0;
      done_last_q   <= 1'b0;
      expected_q    <= '0;
    end else begin
      open_access_q <= access && !pready;
      done_last_q   <= host_done;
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
        if (host_done && dones_q != '1) begin
          dones_q <= dones_q + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  `MPSN_ASSERT(p_ready_in_access, pready |-> access, clk_i, rst_n)
  `MPSN_ASSERT(p_error_with_ready, pslverr |-> pready, clk_i, rst_n)
  `MPSN_ASSERT(p_immediate, start && !window_ok |-> pready, clk_i, rst_n)
  `MPSN_ASSERT(p_window_waits, start && window_ok |-> !pready, clk_i, rst_n)
  `MPSN_ASSERT(p_ready_after_done,
               pready && !start |-> window_q && done_last_q && taken_q == 1 && dones_q == 1, clk_i,
               rst_n)
  `MPSN_ASSERT(p_done_answered, window_q && done_last_q |-> pready, clk_i, rst_n)
  `MPSN_ASSERT(p_valid_in_window, host_valid |-> window_q && !start && taken_q == 0, clk_i, rst_n)
  `MPSN_ASSERT(p_valid_raised, window_q && !start && taken_q == 0 |-> host_valid, clk_i, rst_n)
  `MPSN_ASSERT(p_one_op, taken_q <= 1, clk_i, rst_n)
  `MPSN_ASSERT(p_op_fields, host_valid |-> host_op == expected_q, clk_i, rst_n)

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  int window_answers = 0;
  int immediate_answers = 0;
  int errors = 0;
  int long_waits = 0;
  int reset_cuts = 0;
  int wait_cycles = 0;

  always_ff @(posedge clk_i) begin
    if (rst_n && access && pready) begin
      if (window_q) begin
        window_answers <= window_answers + 1;
      end else begin
        immediate_answers <= immediate_answers + 1;
      end
      if (pslverr) begin
        errors <= errors + 1;
      end
      if (wait_cycles > 10) begin
        long_waits <= long_waits + 1;
      end
    end
    if (access && !pready) begin
      wait_cycles <= wait_cycles + 1;
    end else begin
      wait_cycles <= 0;
    end
  end

  // Addresses: windows in and out of range, globals, profiles, events and
  // anything at all
  function automatic logic [ApbAddrW-1:0] pick_address();
    int unsigned kind;
    int unsigned offset;
    kind   = $urandom_range(99);
    offset = 4 * $urandom_range(15);
    if (kind < 45) begin
      return ApbAddrW'(WindowBase + WindowStride * $urandom_range(NumChannels - 1) + offset);
    end else if (kind < 50) begin
      return ApbAddrW'(WindowBase + WindowStride * $urandom_range(MaxChannels - 1) + offset);
    end else if (kind < 65) begin
      return ApbAddrW'(4 * $urandom_range(23));
    end else if (kind < 75) begin
      return ApbAddrW'(ProfileBase + 4 * $urandom_range(63));
    end else if (kind < 85) begin
      return ApbAddrW'(EventBase + 4 * $urandom_range(MaxChannels - 1));
    end
    return ApbAddrW'($urandom);
  endfunction

  logic completed_q;

  always_ff @(posedge clk_i) begin
    completed_q <= access && pready;
  end

  initial begin
    done_o  = 1'b0;
    ok_o    = 1'b0;
    rst_n   = 1'b0;
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    pstrb   = '0;
    repeat (3) @(posedge clk_i);

    // Each access starts at the falling edge after the last one ended
    @(negedge clk_i);
    for (int n = 0; n < Accesses; n++) begin
      if ($urandom_range(3) == 0) begin
        psel    = 1'b0;
        penable = 1'b0;
        repeat ($urandom_range(3)) @(negedge clk_i);
      end

      // Reset released in some setup cycles, so that the access phase is
      // the first cycle after reset
      if (!rst_n && $urandom_range(1) == 0) begin
        rst_n = 1'b1;
      end

      psel    = 1'b1;
      penable = 1'b0;
      paddr   = pick_address();
      pwrite  = $urandom_range(1);
      pwdata  = $urandom;
      pstrb   = ($urandom_range(9) == 0) ? 4'($urandom) : 4'hF;
      if ($urandom_range(3) != 0) begin
        pwdata[2:0] = 3'($urandom_range(6, 1));
      end

      // Otherwise the access waits across the end of reset
      @(negedge clk_i);
      penable = 1'b1;
      rst_n   = 1'b1;
      do begin
        // A reset now and then, held over a few edges, cuts an access short
        if ($urandom_range(399) == 0) begin
          reset_cuts += int'(window_q);
          rst_n = 1'b0;
          repeat ($urandom_range(3, 1)) @(negedge clk_i);
          rst_n = 1'b1;
        end
        @(negedge clk_i);
      end while (!completed_q);
    end

    psel    = 1'b0;
    penable = 1'b0;
    $display(
        "regs props, %0d channels: %0d window answers, %0d at once, %0d errors, %0d waits over 10 cycles, %0d resets in a window access",
        NumChannels, window_answers, immediate_answers, errors, long_waits, reset_cuts);
    ok_o = (window_answers > Accesses / 4) && (immediate_answers > Accesses / 4) &&
        (errors > Accesses / 20) && (long_waits > 0) && (reset_cuts > 0);
    done_o = 1'b1;
  end

endmodule

module mpsn_wlock_regs_props_tb;

  logic       clk;
  logic [1:0] done;
  logic [1:0] ok;

  initial begin
    clk = 1'b0;
    forever #1.111 clk = !clk;
  end

  mpsn_wlock_regs_props_harness #(
      .NumChannels(32)
  ) u_full (
      .clk_i (clk),
      .done_o(done[0]),
      .ok_o  (ok[0])
  );

  mpsn_wlock_regs_props_harness #(
      .NumChannels(3)
  ) u_three (
      .clk_i (clk),
      .done_o(done[1]),
      .ok_o  (ok[1])
  );

  // Cycle watchdog
  initial begin
    repeat (200000) @(posedge clk);
    $display("watchdog expired");
    $display("TEST FAILED");
    $finish;
  end

  initial begin
    wait (&done);
    if (&ok) begin
      $display("TEST PASSED");
    end else begin
      $display("too few answers, errors, long waits or reset cuts to exercise the properties");
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
