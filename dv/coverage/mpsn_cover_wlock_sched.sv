// =============================================================================
// mpsn_cover_wlock_sched.sv : Cover points of the scheduler and code table
// =============================================================================

module mpsn_cover_wlock_sched
  import mpsn_wlock_pkg::*;
(
    input logic                                   clk_i,
    input logic                                   rst_ni,
    // Converter side
    input logic                                   adc_rsp_valid_i,
    input logic                                   rsp_valid,
    input logic                                   rsp_match,
    input logic                                   rsp_error,
    input logic                                   rsp_discard,
    input chan_t                                  rsp_chan,
    input logic  [  CountTagW-1:0]                rsp_count,
    input logic                                   tmo_fire,
    input logic                                   tmo_discard,
    input chan_t                                  tmo_chan,
    input logic  [MaxChannels-1:0][CountTagW-1:0] count_view,
    // Slots and token
    input logic                                   skip_busy,
    input logic                                   skip_dac,
    input logic                                   skip_port,
    input logic                                   issue_tick,
    input logic                                   hold_change,
    input logic                                   grant,
    input chan_t                                  slot_chan,
    input logic                                   wb_valid,
    input chan_t                                  wb_chan,
    input logic                                   wb_token_release
);

  default clocking @(posedge clk_i);
  endclocking

  // ===========================================================================
  // Response cases
  // ===========================================================================

  // The last end of each channel tells a late response (its request timed
  // out) from a repeated one (its request was answered)
  typedef enum logic [1:0] {
    EndNone     = 2'd0,
    EndResponse = 2'd1,
    EndTimeout  = 2'd2
  } end_e;

  end_e [MaxChannels-1:0]                last_end_q;
  logic [MaxChannels-1:0][CountTagW-1:0] last_count_q;
  logic                                  dropped;
  logic                                  late;
  logic                                  repeated;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_end_q   <= {MaxChannels{EndNone}};
      last_count_q <= '0;
    end else begin
      if (rsp_match) begin
        last_end_q[rsp_chan]   <= EndResponse;
        last_count_q[rsp_chan] <= rsp_count;
      end
      if (tmo_fire) begin
        last_end_q[tmo_chan]   <= EndTimeout;
        last_count_q[tmo_chan] <= count_view[tmo_chan];
      end
    end
  end

  assign dropped = rsp_valid && !rsp_match;
  assign late     = dropped && (last_end_q[rsp_chan] == EndTimeout)
                 && (last_count_q[rsp_chan] == rsp_count);
  assign repeated = dropped && (last_end_q[rsp_chan] == EndResponse)
                 && (last_count_q[rsp_chan] == rsp_count);

  c_wlock_rsp_unmatched :
  cover property (disable iff (!rst_ni) dropped && !late && !repeated);
  c_wlock_rsp_late :
  cover property (disable iff (!rst_ni) late);
  c_wlock_rsp_duplicate :
  cover property (disable iff (!rst_ni) repeated);
  c_wlock_rsp_flagged :
  cover property (disable iff (!rst_ni) rsp_match && !rsp_discard && rsp_error);
  c_wlock_timeout :
  cover property (disable iff (!rst_ni) tmo_fire && !tmo_discard);
  c_wlock_discard_rsp :
  cover property (disable iff (!rst_ni) rsp_match && rsp_discard);
  c_wlock_discard_timeout :
  cover property (disable iff (!rst_ni) tmo_fire && tmo_discard);

  // Taken while the block is held in reset, so no disable here
  c_wlock_rsp_in_reset :
  cover property (!rst_ni && adc_rsp_valid_i);

  // ===========================================================================
  // Slots and token
  // ===========================================================================

  // The first write-back of the owner after a grant is that of the granting
  // tick, which releases the token only when the channel left QUEUED
  logic  granted_q;
  chan_t granted_chan_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      granted_q      <= 1'b0;
      granted_chan_q <= '0;
    end else if (grant) begin
      granted_q      <= 1'b1;
      granted_chan_q <= slot_chan;
    end else if (wb_valid && (wb_chan == granted_chan_q)) begin
      granted_q <= 1'b0;
    end
  end

  c_wlock_skip_busy :
  cover property (disable iff (!rst_ni) skip_busy);
  c_wlock_skip_dac :
  cover property (disable iff (!rst_ni) skip_dac);
  c_wlock_skip_port :
  cover property (disable iff (!rst_ni) skip_port);
  c_wlock_hold_tick :
  cover property (disable iff (!rst_ni) issue_tick && hold_change);
  c_wlock_token_grant :
  cover property (disable iff (!rst_ni) grant);
  c_wlock_grant_refused :
  cover property (disable iff (!rst_ni)
      granted_q && wb_valid && (wb_chan == granted_chan_q) && wb_token_release);

endmodule

module mpsn_cover_wlock_dac
  import mpsn_wlock_pkg::*;
#(
    parameter int unsigned NumChannels = 32
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    waiting,
    input logic                    wr_valid,
    input chan_t                   wr_chan,
    input logic  [NumChannels-1:0] pending,
    input logic                    port_valid,
    input chan_t                   port_chan
);

  default clocking @(posedge clk_i);
  endclocking

  logic [MaxChannels-1:0] pending_view;

  always_comb begin
    pending_view                  = '0;
    pending_view[NumChannels-1:0] = pending;
  end

  c_wlock_dac_stalled :
  cover property (disable iff (!rst_ni) waiting);
  c_wlock_code_replaces_pending :
  cover property (disable iff (!rst_ni) wr_valid && pending_view[wr_chan]);
  c_wlock_code_behind_offered :
  cover property (disable iff (!rst_ni) wr_valid && port_valid && (port_chan == wr_chan));

endmodule

bind mpsn_wlock_sched mpsn_cover_wlock_sched u_cover_wlock_sched (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .adc_rsp_valid_i (adc_rsp_valid_i),
    .rsp_valid       (rsp_valid_q),
    .rsp_match       (rsp_match),
    .rsp_error       (rsp_error_q),
    .rsp_discard     (rsp_discard),
    .rsp_chan        (rsp_chan),
    .rsp_count       (rsp_count),
    .tmo_fire        (tmo_fire),
    .tmo_discard     (tmo_discard),
    .tmo_chan        (tmo_chan),
    .count_view      (count_view),
    .skip_busy       (skip_busy),
    .skip_dac        (skip_dac),
    .skip_port       (skip_port),
    .issue_tick      (issue_tick),
    .hold_change     (hold_change),
    .grant           (grant),
    .slot_chan       (slot_q),
    .wb_valid        (wb_valid_i),
    .wb_chan         (wb_chan_i),
    .wb_token_release(wb_token_release_i)
);

bind mpsn_wlock_dac mpsn_cover_wlock_dac #(
    .NumChannels(NumChannels)
) u_cover_wlock_dac (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .waiting   (waiting_o),
    .wr_valid  (wr_valid_i),
    .wr_chan   (wr_chan_i),
    .pending   (pending_q),
    .port_valid(port_valid_q),
    .port_chan (port_chan_q)
);
