// =============================================================================
// mpsn_ring_model.sv : behavioral ring of nodes for the ring unit test
// =============================================================================

`timescale 1ns / 1ps

module mpsn_ring_model
  import mpsn_pkg::*;
(
    input  logic  clk_i,
    input  logic  rst_ni,
    input  byte_t tx_data_i,
    output byte_t rx_data_o
);

  // ===========================================================================
  // Controls, set by the testbench
  // ===========================================================================

  int unsigned num_nodes = 1;
  int unsigned line_delay = 24;
  int unsigned access_min = 8;
  int unsigned access_max = 60;
  // per million packets
  int unsigned fwd_error_ppm = 0;
  int unsigned ret_error_ppm = 0;
  int unsigned late_ppm = 0;
  int unsigned late_delay = 0;
  // corrupted bytes are drawn from bytes 14 and 15 only, in percent
  int unsigned crc_error_pct = 30;
  // this node applies broadcasts but its acknowledgements are lost
  int          mute_node = -1;
  // this node leaves requests unserved, as if it were absent
  int          deaf_node = -1;
  // the next access of this node takes slow_delay cycles
  int          slow_node = -1;
  int unsigned slow_delay = 0;
  // the next broadcast reaches every node with a bad CRC-16
  bit          spoil_bcast = 1'b0;
  // the next write request to this node arrives with a bad CRC-16
  int          spoil_node = -1;
  // every access of this node takes busy_delay cycles
  int          busy_node = -1;
  int unsigned busy_delay = 0;
  // 1 the ring stops forwarding (zero bytes), 2 it returns garbage
  int unsigned break_mode = 0;

  // ===========================================================================
  // Statistics
  // ===========================================================================

  int unsigned fwd_errors = 0;
  int unsigned ret_errors = 0;
  int unsigned executed = 0;
  int unsigned replays = 0;
  int unsigned pendings = 0;
  int unsigned busies = 0;
  int unsigned inserted = 0;
  int unsigned unserved = 0;
  int unsigned late_accesses = 0;
  int unsigned double_applied = 0;
  int unsigned sync_pendings = 0;
  int unsigned no_records = 0;

  // ===========================================================================
  // Node state
  // ===========================================================================

  localparam int MaxNodes = 64;

  typedef struct {
    bit         valid;
    bit         done;
    seq_t       seq;
    pkt_op_e    op;
    reg_addr_t  addr;
    node_code_e code;
    word_t      data;
  } record_t;

  typedef struct {
    bit   valid;
    bit   applied;
    seq_t seq;
  } bcast_record_t;

  typedef struct {
    bit     valid;
    bit     bcast;
    hdr_t   hdr;
    word_t  word0;
    word_t  word1;
    longint due;
  } entry_t;

  record_t                        record    [MaxNodes] [NumHosts];
  entry_t                         entry     [MaxNodes] [NumHosts];
  bcast_record_t                  brecord   [MaxNodes] [NumHosts];
  word_t                          group_mask[MaxNodes];
  int unsigned                    syncs     [MaxNodes] [NumHosts];
  word_t                          regs      [int];
  int unsigned                    write_seen[longint];
  logic          [8*PktBytes-1:0] pool      [       $];
  byte_t                          line      [       $];
  longint                         now = 0;

  function automatic word_t reg_init(int node, reg_addr_t addr);
    return 32'hA500_0000 ^ (node << 16) ^ 32'(addr) * 32'h0001_0003;
  endfunction

  function automatic word_t reg_read(int node, reg_addr_t addr);
    int key;
    key = node * 65536 + int'(addr);
    if (!regs.exists(key)) begin
      regs[key] = reg_init(node, addr);
    end
    return regs[key];
  endfunction

  function automatic void reg_write(int node, reg_addr_t addr, word_t data);
    regs[node*65536+int'(addr)] = data;
  endfunction

  function automatic bit chance(int unsigned ppm);
    return ppm != 0 && ($urandom_range(999_999) < ppm);
  endfunction

  // ===========================================================================
  // Packet helpers
  // ===========================================================================

  function automatic logic [8*PktBytes-1:0] build(hdr_t hdr, logic [63:0] plain);
    logic [8*PktBytes-1:0] bits;
    logic [15:0] seed;
    logic [63:0] wire_payload;
    seed = crc16_hdr(hdr);
    wire_payload = plain ^ scramble_key(seed);
    bits = {hdr, hec_of(hdr), wire_payload, crc16_payload(seed, wire_payload)};
    return bits;
  endfunction

  function automatic logic [63:0] response(bit final_rsp, node_code_e code, bit replay,
                                           word_t data);
    rsp_payload_t rsp;
    rsp = '0;
    rsp.status.final_rsp = final_rsp;
    rsp.status.code = code;
    rsp.status.replay = replay;
    rsp.data = data;
    return rsp;
  endfunction

  function automatic void corrupt(ref logic [8*PktBytes-1:0] bits);
    int position;
    int bit_index;
    if ($urandom_range(99) < crc_error_pct) begin
      position = 14 + $urandom_range(1);
    end else begin
      position = $urandom_range(PktBytes - 1);
    end
    bit_index = $urandom_range(7);
    bits[8*(PktBytes-1-position)+bit_index] ^= 1'b1;
  endfunction

  // A sync op drops the host's responses still waiting for insertion
  function automatic void drop_waiting(int node, int host);
    logic [8*PktBytes-1:0] kept[$];
    hdr_t                  hdr;
    foreach (pool[i]) begin
      hdr = pool[i][8*PktBytes-1-:8*HdrBytes];
      if (!(int'(hdr.node) == node && int'(hdr.host) == host)) begin
        kept.push_back(pool[i]);
      end
    end
    pool = kept;
  endfunction

  // Ring-side reset of one node: records, queue and broadcast records lost
  function automatic void reset_node(int node);
    for (int h = 0; h < NumHosts; h++) begin
      record[node][h].valid = 1'b0;
      record[node][h].done = 1'b0;
      entry[node][h].valid = 1'b0;
      brecord[node][h].valid = 1'b0;
      brecord[node][h].applied = 1'b0;
    end
  endfunction

  // ===========================================================================
  // Request decision
  // ===========================================================================

  function automatic logic [8*PktBytes-1:0] serve(hdr_t hdr, logic [63:0] plain);
    int                  node;
    int                  host;
    hdr_t                rsp_hdr;
    req_payload_t        req;
    record_t             rec;
    sync_record_t        sync_rec;
    logic         [63:0] answer;

    node = int'(hdr.node);
    host = int'(hdr.host);
    req = plain;
    rsp_hdr = hdr;
    rsp_hdr.kind = KindResponse;
    rec = record[node][host];

    if (hdr.op == PktSync) begin
      // rule 1, PENDING while the host's queue entry is occupied
      if (entry[node][host].valid) begin
        answer = response(1'b0, NodeOk, 1'b0, '0);
        sync_pendings++;
      end else begin
        if (!rec.valid) begin
          rec.valid = 1'b1;
          rec.seq   = hdr.seq;
          rec.done  = 1'b0;
        end
        brecord[node][host].valid = 1'b1;
        brecord[node][host].applied = 1'b0;
        brecord[node][host].seq = seq_t'(hdr.addr);
        drop_waiting(node, host);
        syncs[node][host]++;
        sync_rec = '0;
        sync_rec.valid = rec.valid;
        sync_rec.done = rec.done;
        sync_rec.seq = rec.seq;
        answer = response(1'b1, NodeOk, 1'b0, word_t'(sync_rec));
      end
    end else if (entry[node][host].valid && entry[node][host].hdr.seq == hdr.seq) begin
      // rule 2
      if (!rec.valid || rec.seq != hdr.seq) begin
        rec.done = 1'b0;
      end
      rec.valid = 1'b1;
      rec.seq = hdr.seq;
      rec.op = hdr.op;
      rec.addr = hdr.addr;
      answer = response(1'b0, NodeOk, 1'b0, '0);
      pendings++;
    end else if (hdr.retry && !rec.valid) begin
      // rule 3, the record stays invalid until a sync op
      answer = response(1'b1, NodeNoRecord, 1'b0, '0);
      no_records++;
    end else if (hdr.retry && rec.seq == hdr.seq && rec.op == hdr.op && rec.addr == hdr.addr &&
                 rec.done) begin
      // rule 4, refusals included
      answer = response(1'b1, rec.code, 1'b1, rec.data);
      replays++;
    end else begin
      rec.valid = 1'b1;
      rec.seq = hdr.seq;
      rec.op = hdr.op;
      rec.addr = hdr.addr;
      if (hdr.addr[15]) begin
        // rule 5
        rec.done = 1'b1;
        if (hdr.addr == 16'h8000 && hdr.op == PktRead) begin
          rec.code = NodeOk;
          rec.data = {16'h0000, 8'h01, 2'b00, hdr.node};
        end else if (hdr.addr == 16'h8001 && hdr.op inside {PktRead, PktWrite}) begin
          rec.code = NodeOk;
          rec.data = group_mask[node];
          if (hdr.op == PktWrite) begin
            group_mask[node] = req.word0;
          end
        end else begin
          rec.code = NodeBadReg;
          rec.data = '0;
        end
        if (hdr.op == PktWrite) begin
          rec.data = '0;
        end
        answer = response(1'b1, rec.code, 1'b0, rec.data);
      end else if (entry[node][host].valid) begin
        // rule 6, the refusal is kept for a retry
        rec.done = 1'b1;
        rec.code = NodeBusy;
        rec.data = '0;
        answer   = response(1'b1, NodeBusy, 1'b0, '0);
        busies++;
      end else begin
        // rule 9
        rec.done = 1'b0;
        entry[node][host].valid = 1'b1;
        entry[node][host].bcast = 1'b0;
        entry[node][host].hdr = rsp_hdr;
        entry[node][host].word0 = req.word0;
        entry[node][host].word1 = req.word1;
        entry[node][host].due = now + longint'($urandom_range(access_max, access_min));
        if (node == slow_node) begin
          entry[node][host].due = now + longint'(slow_delay);
          slow_node = -1;
        end else if (node == busy_node) begin
          entry[node][host].due = now + longint'(busy_delay);
        end else if (chance(late_ppm)) begin
          entry[node][host].due = now + longint'(late_delay);
          late_accesses++;
        end
        answer = response(1'b0, NodeOk, 1'b0, '0);
        pendings++;
      end
    end
    record[node][host] = rec;
    return build(rsp_hdr, answer);
  endfunction

  // ===========================================================================
  // Queued accesses
  // ===========================================================================

  function automatic void complete(int node, int host);
    entry_t     e;
    word_t      old;
    node_code_e code;
    e = entry[node][host];
    old = reg_read(node, e.hdr.addr);
    code = NodeOk;
    case (e.hdr.op)
      PktWrite: begin
        reg_write(node, e.hdr.addr, e.word0);
        if (write_seen.exists({node, e.word0})) begin
          double_applied++;
          $error("write %h to node %0d applied twice", e.word0, node);
        end
        write_seen[{node, e.word0}] = 1;
      end
      PktCas: begin
        if (old == e.word0) begin
          reg_write(node, e.hdr.addr, e.word1);
        end else begin
          code = NodeCasMismatch;
        end
      end
      default: begin
      end
    endcase
    executed++;
    entry[node][host].valid = 1'b0;
    if (e.bcast) begin
      if (brecord[node][host].valid && brecord[node][host].seq == e.hdr.seq) begin
        brecord[node][host].applied = 1'b1;
      end
      if (node != mute_node) begin
        pool.push_back(build(e.hdr, response(1'b1, code, 1'b0, '0)));
      end
      return;
    end
    if (e.hdr.op == PktWrite) begin
      old = '0;
    end
    if (record[node][host].valid && record[node][host].seq == e.hdr.seq) begin
      record[node][host].done = 1'b1;
      record[node][host].code = code;
      record[node][host].data = old;
    end
    pool.push_back(build(e.hdr, response(1'b1, code, 1'b0, old)));
    entry[node][host].valid = 1'b0;
  endfunction

  // ===========================================================================
  // Broadcasts
  // ===========================================================================

  function automatic void broadcast(hdr_t hdr, logic [63:0] plain);
    int           host;
    hdr_t         ack_hdr;
    req_payload_t req;
    bit           member;
    req  = plain;
    host = int'(hdr.host);
    for (int n = 0; n < int'(num_nodes); n++) begin
      ack_hdr = hdr;
      ack_hdr.kind = KindResponse;
      ack_hdr.node = node_t'(n);
      member = hdr.node < NumGroups && group_mask[n][hdr.node];
      if (hdr.retry && !brecord[n][host].valid) begin
        if (member && n != mute_node) begin
          pool.push_back(build(ack_hdr, response(1'b1, NodeNoRecord, 1'b0, '0)));
        end
      end else if (brecord[n][host].valid && brecord[n][host].seq == hdr.seq &&
                   brecord[n][host].applied) begin
        if (member && n != mute_node) begin
          pool.push_back(build(ack_hdr, response(1'b1, NodeOk, 1'b1, '0)));
          replays++;
        end
      end else begin
        brecord[n][host].valid = 1'b1;
        brecord[n][host].seq = hdr.seq;
        brecord[n][host].applied = 1'b0;
        if (member && !entry[n][host].valid) begin
          entry[n][host].valid = 1'b1;
          entry[n][host].bcast = 1'b1;
          entry[n][host].hdr   = ack_hdr;
          entry[n][host].word0 = req.word0;
          entry[n][host].word1 = '0;
          entry[n][host].due   = now + longint'($urandom_range(access_max, access_min));
        end
      end
    end
  endfunction

  // ===========================================================================
  // Packet processing
  // ===========================================================================

  function automatic logic [8*PktBytes-1:0] process(logic [8*PktBytes-1:0] bits);
    hdr_t                hdr;
    logic         [15:0] seed;
    logic         [63:0] wire_payload;
    logic                hec_good;
    logic                crc_good;
    rsp_payload_t        rsp;
    logic                droppable;
    logic                hit;

    hit = chance(fwd_error_ppm);
    if (hit) begin
      corrupt(bits);
      fwd_errors++;
    end
    if (spoil_bcast && bits[8*PktBytes-1-:2] == KindBroadcast) begin
      bits[0] ^= 1'b1;
      spoil_bcast = 1'b0;
      hit = 1'b1;
    end
    hdr = bits[8*PktBytes-1-:8*HdrBytes];
    if (spoil_node >= 0 && hdr.kind == KindRequest && int'(hdr.node) == spoil_node &&
        hdr.op == PktWrite) begin
      bits[0] ^= 1'b1;
      spoil_node = -1;
      hit = 1'b1;
    end

    hdr = bits[8*PktBytes-1-:8*HdrBytes];
    seed = crc16_hdr(hdr);
    wire_payload = bits[8*(PktBytes-HdrBytes-1)-1-:64];
    hec_good = hec_of(hdr) == bits[8*(PktBytes-HdrBytes)-1-:8];
    crc_good = crc16_payload(seed, wire_payload) == bits[15:0];
    rsp = wire_payload ^ scramble_key(seed);

    if (hec_good && crc_good && hdr.kind == KindBroadcast) begin
      broadcast(hdr, wire_payload ^ scramble_key(seed));
    end
    if (hec_good && hdr.kind == KindRequest) begin
      if (int'(hdr.node) >= int'(num_nodes) || int'(hdr.node) == deaf_node) begin
        unserved++;
      end else if (crc_good) begin
        bits = serve(hdr, wire_payload ^ scramble_key(seed));
      end else begin
        // Kind flipped and HEC corrected, payload passed unchanged, and
        // fresh check bytes marked because the conversion is not verified
        bits[8*PktBytes-1-:2] = KindResponse;
        bits[8*(PktBytes-HdrBytes)-1-:8] ^= HecKindFix;
        hdr = bits[8*PktBytes-1-:8*HdrBytes];
        bits[15:0] = crc16_payload(crc16_hdr(hdr), wire_payload) ^ CrcFailMark;
      end
    end

    // insertion replaces the next idle or PENDING response
    hdr = bits[8*PktBytes-1-:8*HdrBytes];
    seed = crc16_hdr(hdr);
    wire_payload = bits[8*(PktBytes-HdrBytes-1)-1-:64];
    rsp = wire_payload ^ scramble_key(seed);
    hec_good = hec_of(hdr) == bits[8*(PktBytes-HdrBytes)-1-:8];
    droppable = hec_good && (hdr.kind == KindIdle ||
                             (hdr.kind == KindResponse && !rsp.status.final_rsp));
    if (droppable && pool.size() > 0) begin
      bits = pool.pop_front();
      inserted++;
    end

    // A second hit on one packet can restore the bit that the first one
    // flipped, which no check can see, so a packet is corrupted once at most.
    if (!hit && chance(ret_error_ppm)) begin
      corrupt(bits);
      ret_errors++;
    end
    return bits;
  endfunction

  // ===========================================================================
  // Byte stream
  // ===========================================================================

  bit          locked = 1'b0;
  int unsigned index = 0;
  int unsigned bad_run = 0;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line.delete();
      pool.delete();
      locked = 1'b0;
      index  = 0;
      rx_data_o <= '0;
      for (int n = 0; n < MaxNodes; n++) begin
        group_mask[n] = '0;
        for (int h = 0; h < NumHosts; h++) begin
          record[n][h].valid = 1'b0;
          record[n][h].done = 1'b0;
          entry[n][h].valid = 1'b0;
          brecord[n][h].valid = 1'b0;
          brecord[n][h].applied = 1'b0;
          syncs[n][h] = 0;
        end
      end
    end else begin
      now++;
      line.push_back(tx_data_i);

      // packet boundaries from the first good header
      if (!locked && line.size() >= HdrBytes + 1) begin
        logic [8*HdrBytes-1:0] h;
        for (int i = 0; i < HdrBytes; i++) begin
          h[8*(HdrBytes-1-i)+:8] = line[line.size()-HdrBytes-1+i];
        end
        if (hec_of(h) == line[line.size()-1]) begin
          locked = 1'b1;
          index  = HdrBytes;
        end
      end else if (locked) begin
        index = (index + 1) % PktBytes;

        // the controller restarts its stream after its own reset
        if (index == HdrBytes) begin
          logic [8*HdrBytes-1:0] h;
          for (int i = 0; i < HdrBytes; i++) begin
            h[8*(HdrBytes-1-i)+:8] = line[line.size()-HdrBytes-1+i];
          end
          bad_run = (hec_of(h) == line[line.size()-1]) ? 0 : bad_run + 1;
          if (bad_run >= 3) begin
            locked  = 1'b0;
            bad_run = 0;
          end
        end

        if (index == PktBytes - 1) begin
          logic [8*PktBytes-1:0] bits;
          int base;
          base = line.size() - PktBytes;
          for (int i = 0; i < PktBytes; i++) begin
            bits[8*(PktBytes-1-i)+:8] = line[base+i];
          end
          bits = process(bits);
          for (int i = 0; i < PktBytes; i++) begin
            line[base+i] = bits[8*(PktBytes-1-i)+:8];
          end
        end
      end

      // accesses finishing
      for (int n = 0; n < MaxNodes; n++) begin
        for (int h = 0; h < NumHosts; h++) begin
          if (entry[n][h].valid && entry[n][h].due <= now) begin
            complete(n, h);
          end
        end
      end

      if (line.size() > line_delay) begin
        case (break_mode)
          0: rx_data_o <= line.pop_front();
          1: begin
            void'(line.pop_front());
            rx_data_o <= '0;
          end
          default: begin
            void'(line.pop_front());
            rx_data_o <= byte_t'($urandom());
          end
        endcase
      end else begin
        rx_data_o <= '0;
      end
    end
  end

endmodule
