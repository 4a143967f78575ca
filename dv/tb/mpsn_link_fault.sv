// =============================================================================
// mpsn_link_fault.sv : ring link with injected faults and probes
// =============================================================================

// Paired errors: one byte error on a link before a target node and the same
// XOR at the same packet offset on a link after it. The links need a delay of
// more than one packet so each sees a whole packet before its first byte leaves.
package mpsn_pair_pkg;

  import mpsn_pkg::*;
  import mpsn_tb_pkg::*;

  localparam logic [15:0] PairFailMark = 16'h5AC3;

  localparam int PairIdle     = 0;
  localparam int PairArmed    = 1;
  localparam int PairFollow   = 2;
  localparam int PairDone     = 3;
  localparam int PairMissed   = 4;

  // Filters take -1 for any value
  typedef struct {
    int          target;
    int          first_link;
    int          second_link;
    int          offset;
    logic [7:0]  mask;
    int          kind;
    int          op;
    int          addr;
    int          retry;
    int          host;
    int          final_flag;
    bit          follow;
    bit          avoid;
  } pair_req_t;

  pair_req_t       pair_req        [NumRings];
  int              pair_state      [NumRings];
  pkt_bits_t       pair_first_in   [NumRings];
  pkt_bits_t       pair_first_out  [NumRings];
  pkt_bits_t       pair_second_in  [NumRings];
  pkt_bits_t       pair_second_out [NumRings];
  longint unsigned pair_first_at   [NumRings];
  longint unsigned pair_second_at  [NumRings];
  longint unsigned pair_deadline   [NumRings];
  bit              pair_converted  [NumRings];
  logic [15:0]     pair_syndrome   [NumRings];
  int unsigned     pair_placed     [NumRings];
  int unsigned     pair_missed     [NumRings];
  int unsigned     pair_unmarked   [NumRings];
  int unsigned     pair_skipped    [NumRings];

  // Phases already hit, so no phase takes a second pair when avoid is set
  hdr_bits_t       pair_recent     [NumRings][$];

  function automatic pair_req_t pair_any(int target, int first_link, int second_link, int offset,
                                         logic [7:0] mask);
    pair_req_t req;
    req.target      = target;
    req.first_link  = first_link;
    req.second_link = second_link;
    req.offset      = offset;
    req.mask        = mask;
    req.kind        = int'(KindRequest);
    req.op          = -1;
    req.addr        = -1;
    req.retry       = -1;
    req.host        = 0;
    req.final_flag  = -1;
    req.follow      = 1'b1;
    req.avoid       = 1'b0;
    return req;
  endfunction

  function automatic void pair_reset();
    for (int r = 0; r < NumRings; r++) begin
      pair_req[r]       = pair_any(0, 0, 1, 0, 8'h00);
      pair_state[r]     = PairIdle;
      pair_placed[r]    = 0;
      pair_missed[r]    = 0;
      pair_unmarked[r]  = 0;
      pair_skipped[r]   = 0;
      pair_converted[r] = 1'b0;
      pair_syndrome[r]  = 16'h0;
      pair_recent[r].delete();
    end
  endfunction

  // Header with the retry flag cleared, the same for every attempt of a phase
  function automatic hdr_bits_t pair_phase_of(pkt_bits_t p);
    hdr_bits_t hdr;
    hdr     = p[127:88];
    hdr[23] = 1'b0;
    return hdr;
  endfunction

  function automatic bit pair_was_hit(int r, pkt_bits_t p);
    for (int i = 0; i < pair_recent[r].size(); i++) begin
      if (pair_recent[r][i] == pair_phase_of(p)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit pair_filter(int want, int value);
    return want < 0 || want == value;
  endfunction

  // CRC-16 check of a packet as received, zero when it checks good
  function automatic logic [15:0] pair_check(pkt_bits_t p);
    return tb_crc16_pay(tb_crc16_seed(p[127:88]), p[79:16]) ^ p[15:0];
  endfunction

  function automatic pkt_bits_t pair_apply(pkt_bits_t p, int offset, logic [7:0] mask);
    p[127-8*offset-:8] = p[127-8*offset-:8] ^ mask;
    return p;
  endfunction

  function automatic string pair_bytes(pkt_bits_t p);
    string s;
    s = "";
    for (int i = 0; i < PktLen; i++) begin
      s = {s, $sformatf("%s%02X", (i == 0) ? "" : " ", p[127-8*i-:8])};
    end
    return s;
  endfunction

  function automatic string pair_text(int r);
    return $sformatf("ring %0d node %0d links %0d and %0d offset %0d XOR %02X",
                     r, pair_req[r].target, pair_req[r].first_link, pair_req[r].second_link,
                     pair_req[r].offset, pair_req[r].mask);
  endfunction

  function automatic void pair_report(int r);
    $display("NOTE    [%0d] pair %s", pair_first_at[r], pair_text(r));
    $display("NOTE        request before link %0d  %s", pair_req[r].first_link,
             pair_bytes(pair_first_in[r]));
    $display("NOTE        request after link %0d   %s", pair_req[r].first_link,
             pair_bytes(pair_first_out[r]));
    if (pair_state[r] == PairDone && pair_req[r].follow) begin
      $display("NOTE        packet before link %0d   %s  check %04X%s", pair_req[r].second_link,
               pair_bytes(pair_second_in[r]), pair_syndrome[r],
               pair_converted[r] ? ", converted" : ", not converted");
      $display("NOTE        packet after link %0d    %s", pair_req[r].second_link,
               pair_bytes(pair_second_out[r]));
    end
  endfunction

endpackage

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
  import mpsn_pair_pkg::*;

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
  bit          pair_armed;
  int          pair_wait;
  logic [7:0]  pair_mask;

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
    pair_armed    = 1'b0;
    pair_wait     = 0;
    pair_mask     = 8'h00;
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
    data_o = out_byte ^ flip_mask ^ ((corrupt_armed && corrupt_wait == 0) ? corrupt_mask : 8'h00)
           ^ ((pair_armed && pair_wait == 0) ? pair_mask : 8'h00);
  end

  // ===========================================================================
  // Fault sequencing
  // ===========================================================================

  function automatic pkt_bits_t window_at(int first_age);
    pkt_bits_t window;
    for (int i = 0; i < PktLen; i++) begin
      window[127-8*i-:8] = delay_buf[(write_pos + BufLen - first_age + i) % BufLen];
    end
    return window;
  endfunction

  function automatic bit window_is_idle(int first_age);
    return window_at(first_age) == tb_idle();
  endfunction

  // First error of a pair: a whole good packet that passes the filters
  function automatic bit pair_first_match(pkt_bits_t window);
    hdr_t        hdr;
    logic [63:0] plain;
    bit          hec_ok;
    bit          crc_ok;
    pair_req_t   req;
    req = pair_req[Ring];
    tb_parse(window, hdr, plain, hec_ok, crc_ok);
    return hec_ok && crc_ok && int'(hdr.kind) == req.kind && int'(hdr.node) == req.target
        && pair_filter(req.host, int'(hdr.host)) && pair_filter(req.op, int'(hdr.op))
        && pair_filter(req.addr, int'(hdr.addr)) && pair_filter(req.retry, int'(hdr.retry))
        && pair_filter(req.final_flag, int'(plain[63])) && !(req.avoid && pair_was_hit(Ring, window));
  endfunction

  // Second error: the same packet by its node field and header bytes 1 to 4,
  // with its kind as sent or converted by a node
  function automatic bit pair_second_match(pkt_bits_t window);
    pkt_bits_t sent;
    sent = pair_first_out[Ring];
    return window[125:120] == sent[125:120] && window[119:88] == sent[119:88]
        && (window[127:126] == sent[127:126] || window[127:126] == ~sent[127:126]);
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

    // Paired errors, placed from the bytes the delay line presents next
    if (pair_armed) begin
      if (pair_wait == 0) begin
        pair_armed <= 1'b0;
      end else begin
        pair_wait <= pair_wait - 1;
      end
    end
    if (next_delay >= PktLen + 1 && next_garbage == 0 && next_stall == 0 && next_probe == 0
        && !pair_armed) begin
      pkt_bits_t window;
      window = window_at(next_delay - 1);
      if (pair_state[Ring] == PairArmed && Link == pair_req[Ring].first_link
          && pair_first_match(window)) begin
        pair_first_in[Ring]  = window;
        pair_first_out[Ring] = pair_apply(window, pair_req[Ring].offset, pair_req[Ring].mask);
        pair_first_at[Ring]  = cycle + 1;
        pair_recent[Ring].push_back(pair_phase_of(window));
        if (pair_recent[Ring].size() > 64) begin
          void'(pair_recent[Ring].pop_front());
        end
        pair_deadline[Ring]  = cycle + 200 + 60 * (pair_req[Ring].second_link - Link);
        pair_state[Ring]     = pair_req[Ring].follow ? PairFollow : PairDone;
        pair_armed <= 1'b1;
        pair_wait  <= pair_req[Ring].offset;
        pair_mask  <= pair_req[Ring].mask;
        if (!pair_req[Ring].follow) begin
          pair_placed[Ring]++;
        end
      end else if (pair_state[Ring] == PairFollow && Link == pair_req[Ring].second_link
                   && cycle + 1 > pair_first_at[Ring] && pair_second_match(window)) begin
        logic [15:0] syndrome;
        bit          converted;
        syndrome  = pair_check(window);
        converted = window[127:126] != pair_first_out[Ring][127:126];
        // A packet that checks good is an answer the node built itself, and
        // never the one with the first error
        if (syndrome == 16'h0) begin
          pair_skipped[Ring]++;
        end else begin
          pair_second_in[Ring]  = window;
          pair_second_out[Ring] = pair_apply(window, pair_req[Ring].offset, pair_req[Ring].mask);
          pair_second_at[Ring]  = cycle + 1;
          pair_converted[Ring]  = converted;
          pair_syndrome[Ring]   = syndrome;
          pair_state[Ring]      = PairDone;
          pair_placed[Ring]++;
          pair_armed <= 1'b1;
          pair_wait  <= pair_req[Ring].offset;
          pair_mask  <= pair_req[Ring].mask;
          if (converted && syndrome != PairFailMark) begin
            pair_unmarked[Ring]++;
            tb_error($sformatf("pair %s: node %0d converted a request it could not verify, CRC-16 check off by %04X, expected the failure mark %04X",
                               pair_text(Ring), pair_req[Ring].target, syndrome, PairFailMark));
            pair_report(Ring);
          end
        end
      end
    end
    if (pair_state[Ring] == PairFollow && Link == pair_req[Ring].second_link
        && cycle > pair_deadline[Ring]) begin
      pair_state[Ring] = PairMissed;
      pair_missed[Ring]++;
      tb_error($sformatf("pair %s: the packet with the first error never reached link %0d with a CRC-16 error",
                         pair_text(Ring), Link));
      pair_report(Ring);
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
