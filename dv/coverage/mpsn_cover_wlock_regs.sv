// =============================================================================
// mpsn_cover_wlock_regs.sv : Cover points of the wavelength-lock registers
// =============================================================================

module mpsn_cover_wlock_regs
  import mpsn_wlock_pkg::*;
#(
    parameter int unsigned NumChannels = 32
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                access,
    input logic                pready,
    input logic                pslverr,
    input logic                window_answer,
    input logic                write,
    input logic [ApbAddrW-1:0] addr,
    input logic [         3:0] strobe,
    input logic                read_only,
    input logic                run_guarded,
    input logic                profile_refused,
    input logic                command_refused
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  localparam int unsigned WaitW = 4;
  localparam int unsigned WindowEnd = WindowBase + NumChannels * WindowStride;
  localparam int unsigned EventEnd = EventBase + NumChannels * 4;

  logic             up_q;
  logic [WaitW-1:0] wait_q;
  logic             aligned;
  logic             bad_channel;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      up_q   <= 1'b0;
      wait_q <= '0;
    end else begin
      up_q <= 1'b1;
      if (!access || pready) begin
        wait_q <= '0;
      end else if (wait_q != '1) begin
        wait_q <= wait_q + 1'b1;
      end
    end
  end

  assign aligned = (addr[1:0] == 2'b00);
  assign bad_channel = aligned && (
      ((32'(addr) >= EventEnd) && (addr < EventBase + MaxChannels * 4)) ||
      ((32'(addr) >= WindowEnd) && (addr < WindowBase + MaxChannels * WindowStride)));

  // Each refusal case of the register map
  c_wlock_err_unaligned :
  cover property (pslverr && !aligned);
  c_wlock_err_unmapped :
  cover property (pslverr && aligned && !bad_channel && !write);
  c_wlock_err_channel :
  cover property (pslverr && bad_channel);
  c_wlock_err_read_only :
  cover property (pslverr && write && read_only && strobe == 4'hF);
  c_wlock_err_strobe :
  cover property (pslverr && write && strobe != 4'hF && !read_only);
  c_wlock_err_run :
  cover property (pslverr && write && run_guarded && strobe == 4'hF);
  c_wlock_err_profile :
  cover property (pslverr && write && profile_refused && strobe == 4'hF);
  c_wlock_err_command :
  cover property (pslverr && write && command_refused && strobe == 4'hF);

  // A window access answered after more than 10 wait cycles
  c_wlock_window_wait_over_10 :
  cover property (window_answer && wait_q > WaitW'(10));

  // An access answered in the first cycle after reset
  c_wlock_access_after_reset :
  cover property (pready && !up_q);

endmodule

module mpsn_cover_wlock_status
  import mpsn_wlock_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic set_and_clear
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // An event bit set at write-back and cleared by the host in one cycle
  c_wlock_event_set_and_clear :
  cover property (set_and_clear);

endmodule

bind mpsn_wlock_regs mpsn_cover_wlock_regs #(
    .NumChannels(NumChannels)
) u_cover_wlock_regs (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .access(access),
    .pready(pready_o),
    .pslverr(pslverr_o),
    .window_answer(answer_q),
    .write(write_q),
    .addr(addr_q),
    .strobe(pstrb_i),
    .read_only      (write_q && (sel_q inside {SelId, SelParams, SelPendingLo, SelPendingHi,
                                               SelLockedLo, SelLockedHi} ||
                                 (sel_q == SelWindow && addr_q[5:2] >= WinStatus))),
    .run_guarded(run_q && (sel_q inside {SelSlotCycles, SelAdcTimeout})),
    .profile_refused(sel_q == SelProfile && profile_refused(profile_offset, wdata_q)),
    .command_refused(sel_q == SelWindow && addr_q[5:2] == WinCommand &&
                     (wdata_q[2:0] == 3'd0 || wdata_q[2:0] == 3'd7))
);

bind mpsn_wlock_status mpsn_cover_wlock_status u_cover_wlock_status (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .set_and_clear(wb_valid_i && clear_valid_i && wb_chan_i == clear_chan_i &&
                   |(wb_events_i & clear_bits_i))
);
