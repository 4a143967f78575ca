// =============================================================================
// mpsn_link_fault.sv : ring link with injected faults and probes
// =============================================================================

module mpsn_link_fault #(
  parameter int Ring  = 0,
  parameter int Link  = 0,
  parameter int Nodes = 4
) (
  input  logic       clk_i,
  input  logic [7:0] data_i,
  output logic [7:0] data_o
);

  timeunit 1ps;
  timeprecision 1ps;

  import mpsn_pkg::*;
  import mpsn_tb_pkg::*;


  // ===========================================================================
  // State
  // ===========================================================================

  localparam int BufLen = 64;

  logic [7:0]  delay_buf [BufLen];
  int unsigned write_pos;
  int          slip_total;
  int          delay;
  int unsigned garbage_seen;
  int unsigned stall_seen;
  int unsigned slip_seen;
  int unsigned corrupt_seen;
  int unsigned garbage_left;
  int unsigned stall_left;
  logic [7:0]  stall_byte;
  logic [7:0]  garbage_byte;
  logic [7:0]  flip_mask;
  logic [47:0] out_window;
  logic [47:0] in_window;
  bit          corrupt_armed;
  int          corrupt_wait;
  logic [7:0]  corrupt_mask;
  pkt_bits_t   probe_pkt;
  int          probe_left;
  int unsigned probe_seq;
  int unsigned idle_count;
  logic [7:0]  pass_byte;
  logic [7:0]  out_byte;

  initial begin
    for (int i = 0; i < BufLen; i++) begin
      delay_buf[i] = 8'h00;
    end
    write_pos     = 0;
    slip_total    = 0;
    garbage_seen  = 0;
    stall_seen    = 0;
    slip_seen     = 0;
    corrupt_seen  = 0;
    garbage_left  = 0;
    stall_left    = 0;
    stall_byte    = 8'h00;
    garbage_byte  = 8'h00;
    flip_mask     = 8'h00;
    out_window    = 48'h0;
    in_window     = 48'h0;
    corrupt_armed = 1'b0;
    corrupt_wait  = 0;
    corrupt_mask  = 8'h00;
    probe_pkt     = '0;
    probe_left    = 0;
    probe_seq     = 0;
    idle_count    = 0;
  end

  // ===========================================================================
  // Output path
  // ===========================================================================

  always_comb begin
    delay = link_ctl[Ring][Link].base_delay + slip_total;
    if (delay <= 0) begin
      pass_byte = data_i;
    end else begin
      pass_byte = delay_buf[(write_pos + BufLen - delay) % BufLen];
    end
    if (garbage_left != 0) begin
      out_byte = garbage_byte;
    end else if (stall_left != 0) begin
      out_byte = stall_byte;
    end else if (probe_left != 0) begin
      out_byte = pkt_byte(probe_pkt, PktLen - probe_left);
    end else begin
      out_byte = pass_byte;
    end
    data_o = out_byte ^ flip_mask ^ ((corrupt_armed && corrupt_wait == 0) ? corrupt_mask : 8'h00);
  end

  // ===========================================================================
  // Fault sequencing
  // ===========================================================================

  function automatic bit window_is_idle(int first_age);
    pkt_bits_t window;
    for (int i = 0; i < PktLen; i++) begin
      window[127-8*i-:8] = delay_buf[(write_pos + BufLen - first_age + i) % BufLen];
    end
    return window == tb_idle();
  endfunction

  // State that feeds data_o is updated with nonblocking assignments only, so
  // the node after this link samples the byte of the cycle that just ended.
  always @(posedge clk_i) begin
    link_ctl_t   ctl;
    hdr_t        hdr;
    int unsigned next_pos;
    int          next_slip;
    int unsigned next_garbage;
    int unsigned next_stall;
    bit          next_armed;
    int          next_wait;
    int          next_probe;
    int          next_delay;
    ctl          = link_ctl[Ring][Link];
    next_pos     = (write_pos + 1) % BufLen;
    next_slip    = slip_total;
    next_garbage = garbage_left;
    next_stall   = stall_left;
    next_armed   = corrupt_armed;
    next_wait    = corrupt_wait;
    next_probe   = probe_left;

    // Windows of the last six bytes on each side
    out_window <= {out_window[39:0], data_o};
    in_window  <= {in_window[39:0], data_i};

    // Targeted corruption of one packet byte
    if (next_armed) begin
      if (next_wait == 0) begin
        next_armed = 1'b0;
        link_corrupted[Ring][Link]++;
      end else begin
        next_wait--;
      end
    end
    if (ctl.corrupt_cmd != corrupt_seen && !corrupt_armed
        && tb_hec(out_window[39:0]) == data_o) begin
      hdr = hdr_t'(out_window[39:0]);
      if (int'(hdr.kind) == ctl.corrupt_kind
          && (ctl.corrupt_node < 0 || int'(hdr.node) == ctl.corrupt_node)) begin
        corrupt_seen  = ctl.corrupt_cmd;
        next_armed    = 1'b1;
        next_wait     = ctl.corrupt_offset - 6;
        corrupt_mask <= 8'h01 << $urandom_range(0, 7);
      end
    end

    // Delay line and slips
    delay_buf[write_pos % BufLen] <= data_i;
    if (ctl.slip_cmd != slip_seen) begin
      slip_seen  = ctl.slip_cmd;
      next_slip  = next_slip + ctl.slip_dir;
      link_fault_end[Ring][Link] = cycle + 1;
    end

    // Garbage bursts and held output
    if (next_garbage != 0) begin
      next_garbage--;
      if (next_garbage == 0) begin
        link_fault_end[Ring][Link] = cycle + 1;
      end
    end
    if (ctl.garbage_cmd != garbage_seen) begin
      garbage_seen = ctl.garbage_cmd;
      next_garbage = ctl.garbage_len;
    end
    garbage_byte <= 8'($urandom);
    if (next_stall != 0) begin
      next_stall--;
      if (next_stall == 0) begin
        link_fault_end[Ring][Link] = cycle + 1;
      end
    end
    if (ctl.stall_cmd != stall_seen) begin
      stall_seen  = ctl.stall_cmd;
      next_stall  = ctl.stall_len;
      stall_byte <= data_o;
    end

    // Random corruption, one byte per flip_every on average
    if (ctl.flip_every != 0 && $urandom_range(0, ctl.flip_every - 1) == 0) begin
      flip_mask <= 8'h01 << $urandom_range(0, 7);
      link_flips[Ring][Link]++;
    end else begin
      flip_mask <= 8'h00;
    end

    // Probes replace idle packets for the node this link feeds. The window
    // test runs on the bytes the delay line will present next.
    if (next_probe != 0) begin
      next_probe--;
    end
    next_delay = ctl.base_delay + next_slip;
    // Each link takes one idle in every Nodes, so idles are left for the
    // links further down the ring.
    if (ctl.probe && Link < Nodes && next_probe == 0 && next_garbage == 0 && next_stall == 0
        && next_delay >= PktLen + 1 && window_is_idle(next_delay - 1)
        && (idle_count++ % Nodes) == Link) begin
      probe_seq++;
      probe_pkt  <= tb_build(tb_hdr(int'(KindRequest), Link, 15, ProbeHost, int'(PktRead), 0,
                                    int'(probe_seq % 128), 16'h8000), 64'h0);
      next_probe = PktLen;
    end

    // Probe answers of the upstream node, timed at that node's input
    if (Link > 0 && tb_hec(in_window[39:0]) == data_i) begin
      hdr = hdr_t'(in_window[39:0]);
      if (int'(hdr.host) == ProbeHost && int'(hdr.tag) == 15 && int'(hdr.node) == Link - 1) begin
        probe_seen[Ring][Link-1]++;
        if (hdr.kind == KindResponse) begin
          if (probe_first_conv[Ring][Link-1] == 0) begin
            probe_first_conv[Ring][Link-1] = cycle - 7;
          end
        end else if (hdr.kind == KindRequest) begin
          probe_last_unconv[Ring][Link-1] = cycle - 7;
        end
      end
    end

    write_pos     <= next_pos;
    slip_total    <= next_slip;
    garbage_left  <= next_garbage;
    stall_left    <= next_stall;
    corrupt_armed <= next_armed;
    corrupt_wait  <= next_wait;
    probe_left    <= next_probe;
  end

endmodule
