// =============================================================================
// mpsn_node_pass_final_tb.sv : Responses passing a node with insertions
// =============================================================================

// Every round writes to the node and follows the write with responses of
// other nodes and no idle, so the node inserts its FINAL while the ring is
// busy and holds the later packets in its insertion buffer. Every FINAL
// response of another node must leave the node once and unchanged, and
// every PENDING response or idle that meets an occupied buffer drains it.
module mpsn_node_pass_final_tb;

  timeunit 1ps; timeprecision 1ps;

  import mpsn_pkg::*;
  import mpsn_tb_pkg::*;

  localparam int    CorePeriod  = 2222;
  localparam int    InstPeriod  = 8888;
  localparam int    Rounds      = 40;
  localparam int    Foreign     = 8;
  localparam int    NodeLatency = 2;
  localparam int    Watchdog    = 200000;
  localparam node_t NodeId      = 6'd5;
  localparam int    OtherNode   = 9;

  // ===========================================================================
  // Clocks, resets and the node
  // ===========================================================================

  logic                 clk;
  logic                 rst_n;
  logic                 inst_clk;
  logic                 inst_rst_n;
  byte_t                ring_in;
  byte_t                ring_out;
  logic                 inst_req;
  logic                 inst_write;
  logic  [InstRegW-1:0] inst_addr;
  word_t                inst_wdata;
  logic                 inst_ack;
  word_t                inst_rdata;

  initial begin
    clk = 1'b0;
    forever #(CorePeriod / 2) clk = !clk;
  end

  initial begin
    inst_clk = 1'b0;
    #1300;
    forever #(InstPeriod / 2) inst_clk = !inst_clk;
  end

  mpsn_node u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .node_id_i         (NodeId),
      .ring_data_i       (ring_in),
      .ring_data_o       (ring_out),
      .inst_clk_i        (inst_clk),
      .inst_rst_ni       (inst_rst_n),
      .inst_req_o        (inst_req),
      .inst_write_o      (inst_write),
      .inst_addr_o       (inst_addr),
      .inst_wdata_o      (inst_wdata),
      .inst_ack_i        (inst_ack),
      .inst_rdata_i      (inst_rdata),
      .inst_side_effect_i(1'b0)
  );

  // ===========================================================================
  // Instrument
  // ===========================================================================

  word_t inst_mem[logic [InstRegW-1:0]];

  always @(posedge inst_clk) begin
    inst_ack <= 1'b0;
    if (inst_req && !inst_ack) begin
      inst_ack <= 1'b1;
      if (inst_write) begin
        inst_mem[inst_addr] = inst_wdata;
      end else begin
        inst_rdata <= inst_mem.exists(inst_addr) ? inst_mem[inst_addr] : '0;
      end
    end
  end

  // ===========================================================================
  // Ring driver and monitor
  // ===========================================================================

  int          errors;
  int          cycle;
  bit          running;
  pkt_bits_t   tx_queue      [$];
  pkt_bits_t   tx_current;
  pkt_bits_t   rx_current;
  pkt_bits_t   rx_pkts       [$];
  int          rx_cycles     [$];
  int          tx_cycle_of   [pkt_bits_t];
  int          tx_index;
  int          index_hist1;
  int          index_hist2;
  int          rx_start;

  task automatic check(bit condition, string what);
    if (!condition) begin
      errors++;
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  always @(negedge clk) begin
    cycle++;
    if (running) begin
      if (index_hist2 >= 0) begin
        if (index_hist2 == 0) begin
          rx_start = cycle;
        end
        rx_current[8*PktLen-1-8*index_hist2-:8] = ring_out;
        if (index_hist2 == PktLen - 1) begin
          rx_pkts.push_back(rx_current);
          rx_cycles.push_back(rx_start);
        end
      end
      index_hist2 = index_hist1;
      index_hist1 = tx_index;
      if (tx_index == 0) begin
        tx_current = (tx_queue.size() != 0) ? tx_queue.pop_front() : tb_idle();
        tx_cycle_of[tx_current] = cycle;
      end
      ring_in  = pkt_byte(tx_current, tx_index);
      tx_index = (tx_index + 1) % PktLen;
    end
    if (cycle > Watchdog) begin
      $display("ERROR: watchdog after %0d cycles", cycle);
      $display("TEST FAILED");
      $fatal(1, "watchdog");
    end
  end

  function automatic int count_of(pkt_bits_t want);
    int n;
    n = 0;
    foreach (rx_pkts[i]) begin
      if (rx_pkts[i] === want) begin
        n++;
      end
    end
    return n;
  endfunction

  function automatic int first_of(pkt_bits_t want);
    foreach (rx_pkts[i]) begin
      if (rx_pkts[i] === want) begin
        return i;
      end
    end
    return -1;
  endfunction

  // ===========================================================================
  // Rounds
  // ===========================================================================

  pkt_bits_t finals   [$];
  pkt_bits_t pendings [$];
  pkt_bits_t answers  [$];
  pkt_bits_t markers  [$];

  initial begin
    hdr_bits_t   write_hdr;
    hdr_bits_t   answer_hdr;
    hdr_bits_t   other_hdr;
    pkt_bits_t   other;
    logic [31:0] data;
    int          tag;
    errors      = 0;
    cycle       = 0;
    running     = 1'b0;
    tx_index    = 0;
    index_hist1 = -1;
    index_hist2 = -1;
    ring_in     = '0;
    inst_ack    = 1'b0;
    inst_rdata  = '0;
    rst_n       = 1'b0;
    inst_rst_n  = 1'b0;
    repeat (8) @(negedge clk);
    rst_n      = 1'b1;
    inst_rst_n = 1'b1;
    running    = 1'b1;

    // Idles until the node is in SYNC and its bridge link is up
    repeat (40 * PktLen) @(negedge clk);

    for (int round = 0; round < Rounds; round++) begin
      data       = $urandom();
      write_hdr  = tb_hdr(int'(KindRequest), int'(NodeId), round % 16, 2, int'(PktWrite), 0,
                          round % 128, 16'h0010 + 16'(round % 8));
      answer_hdr = write_hdr;
      answer_hdr[39:38] = 2'(KindResponse);
      tx_queue.push_back(tb_build(write_hdr, {data, 32'h0}));
      answers.push_back(tb_build(answer_hdr, tb_rsp_plain(1'b1, int'(NodeOk), 1'b0, 1'b0, '0)));

      // Responses of another node and no idle, so the buffer stays occupied
      for (int i = 0; i < Foreign; i++) begin
        tag       = int'($urandom_range(0, 15));
        other_hdr = tb_hdr(int'(KindResponse), OtherNode, tag, int'($urandom_range(0, 1)),
                           int'(PktRead), 0, int'($urandom_range(0, 127)), int'($urandom()));
        if ($urandom_range(0, 3) == 0) begin
          other = tb_build(other_hdr, tb_rsp_plain(1'b0, int'(NodeOk), 1'b0, 1'b0, '0));
          pendings.push_back(other);
        end else begin
          other = tb_build(other_hdr, tb_rsp_plain(1'b1, int'(NodeOk), 1'b0, 1'b0,
                                                   $urandom()));
          finals.push_back(other);
        end
        tx_queue.push_back(other);
      end

      // A request to another node after the drain shows the path restored
      repeat (2) tx_queue.push_back(tb_idle());
      other_hdr = tb_hdr(int'(KindRequest), OtherNode, round % 16, 0, int'(PktRead), 0,
                         round % 128, 16'h0200 + 16'(round));
      markers.push_back(tb_build(other_hdr, {$urandom(), $urandom()}));
      tx_queue.push_back(markers[$]);
      while (tx_queue.size() != 0) @(negedge clk);
      repeat (6 * PktLen) @(negedge clk);
    end
    repeat (4 * PktLen) @(negedge clk);

    // Checks
    foreach (answers[i]) begin
      check(count_of(answers[i]) == 1, $sformatf("FINAL of write %0d seen %0d times", i,
                                                 count_of(answers[i])));
    end
    foreach (finals[i]) begin
      check(count_of(finals[i]) == 1, $sformatf("FINAL of another node %032h seen %0d times",
                                                finals[i], count_of(finals[i])));
    end
    foreach (markers[i]) begin
      int at;
      at = first_of(markers[i]);
      check(at >= 0, $sformatf("request %0d behind the drain lost", i));
      if (at >= 0) begin
        check(rx_cycles[at] - tx_cycle_of[markers[i]] == NodeLatency, $sformatf(
              "request %0d behind the drain took %0d cycles", i,
              rx_cycles[at] - tx_cycle_of[markers[i]]));
      end
    end
    $display("pass-through: %0d writes, %0d FINAL and %0d PENDING responses of another node",
             answers.size(), finals.size(), pendings.size());
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
    end
    $finish;
  end

endmodule
