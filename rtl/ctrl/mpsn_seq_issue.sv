// =============================================================================
// mpsn_seq_issue.sv : list RAM, prefetch and host 2 issue
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_seq_issue
  import mpsn_pkg::*;
  import mpsn_seq_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        list_write_i,
    input  list_index_t list_index_i,
    input  seq_entry_t  list_entry_i,
    input  logic        restart_i,
    input  logic        enable_i,
    input  list_index_t first_i,
    input  list_index_t last_i,
    output logic        req_valid_o,
    output host_req_t   req_o,
    input  logic        req_ready_i,
    output logic        offered_o,
    input  ticket_t     ticket_i,
    input  logic        slot_free_i,
    input  in_flight_t  in_flight_i,
    output logic        accept_o,
    output list_index_t accept_index_o,
    input  logic        done_valid_i,
    input  list_index_t done_index_i,
    input  cpl_code_e   done_code_i,
    output next_index_t next_index_o,
    output logic        list_end_o
);

  // Three slots cover the RAM read latency at one issue per cycle without a
  // path from the issue handshake to the RAM enable.
  localparam int unsigned BufDepth = 3;
  localparam int unsigned BufPtrW = 2;
  localparam int unsigned BufCountW = 2;
  localparam logic [BufPtrW-1:0] BufLast = BufPtrW'(BufDepth - 1);
  localparam logic [BufCountW-1:0] BufFull = BufCountW'(BufDepth);

  // ===========================================================================
  // Skip decision
  // ===========================================================================

  logic                    skip_wait_q;
  logic                    skip_on_timeout_q;
  logic        [SkipW-1:0] skip_count_q;
  list_index_t             skip_index_q;
  logic                    skip_met;
  logic                    skip_taken;
  next_index_t             skip_target;
  logic                    flush;

  assign skip_met = skip_on_timeout_q ? (done_code_i == CplPollTimeout) : (done_code_i == CplOk);
  assign skip_taken = skip_wait_q && done_valid_i && skip_met;
  assign skip_target = next_index_t'(skip_index_q) + next_index_t'(skip_count_q) + next_index_t'(1);
  assign flush = restart_i || skip_taken;

  // ===========================================================================
  // List RAM and fetch
  // ===========================================================================

  next_index_t                 fetch_q;
  logic                        pending_q;
  list_index_t                 pending_index_q;
  logic        [BufCountW-1:0] count_q;
  logic                        fetch;
  logic                        ram_req;
  list_index_t                 ram_addr;
  seq_entry_t                  ram_rdata;

  assign fetch = enable_i && !flush && (fetch_q <= next_index_t'(last_i)) &&
      ((count_q + BufCountW'(pending_q)) < BufFull);
  assign ram_req = fetch || list_write_i;
  assign ram_addr = list_write_i ? list_index_i : fetch_q[IndexW-1:0];

  mpsn_ram_1p #(
      .Depth(ListDepth),
      .Width($bits(seq_entry_t))
  ) u_list_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req),
      .we_i   (list_write_i),
      .addr_i (ram_addr),
      .wdata_i(list_entry_i),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_q         <= '0;
      pending_q       <= 1'b0;
      pending_index_q <= '0;
    end else begin
      pending_q <= fetch;
      if (fetch) begin
        pending_index_q <= fetch_q[IndexW-1:0];
      end
      if (restart_i) begin
        fetch_q <= next_index_t'(first_i);
      end else if (skip_taken) begin
        fetch_q <= skip_target;
      end else if (fetch) begin
        fetch_q <= fetch_q + next_index_t'(1);
      end
    end
  end

  // ===========================================================================
  // Prefetch buffer
  // ===========================================================================

  seq_entry_t                buf_entry_q[BufDepth];
  list_index_t               buf_index_q[BufDepth];
  logic        [BufPtrW-1:0] wr_ptr_q;
  logic        [BufPtrW-1:0] rd_ptr_q;
  logic                      push;
  logic                      pop;
  seq_entry_t                head;
  list_index_t               head_index;
  logic                      head_valid;

  assign push       = pending_q && !flush;
  assign head_valid = (count_q != '0);

  // Pointer value 3 never occurs and reads slot 0, so simulation and netlist
  // agree.
  always_comb begin
    head       = buf_entry_q[0];
    head_index = buf_index_q[0];
    for (int i = 1; i < BufDepth; i++) begin
      if (rd_ptr_q == BufPtrW'(i)) begin
        head       = buf_entry_q[i];
        head_index = buf_index_q[i];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      buf_entry_q[wr_ptr_q] <= ram_rdata;
      buf_index_q[wr_ptr_q] <= pending_index_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else if (flush) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= (wr_ptr_q == BufLast) ? '0 : wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= (rd_ptr_q == BufLast) ? '0 : rd_ptr_q + 1'b1;
      end
      count_q <= count_q + BufCountW'(push) - BufCountW'(pop);
    end
  end

  // ===========================================================================
  // Issue
  // ===========================================================================

  logic        needs_fence;
  logic        fence_clear;
  logic        offer;
  logic        offered_q;
  next_index_t next_q;

  assign needs_fence = head.fence || entry_skips(head.op, head.skip_count);
  assign fence_clear = !needs_fence || (in_flight_i == '0);
  assign offer       = enable_i && head_valid && slot_free_i && !skip_wait_q && fence_clear;

  // A request not yet taken by its ring queue stays offered through stop and
  // abort, because the queue requires a push to be held until taken. Its
  // head, ticket and slot cannot change in the meantime.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offered_q <= 1'b0;
    end else begin
      offered_q <= req_valid_o && !req_ready_i;
    end
  end

  assign req_valid_o = offer || offered_q;
  assign offered_o   = offered_q;
  assign accept_o    = req_valid_o && req_ready_i;
  assign pop = accept_o;
  assign accept_index_o = head_index;

  always_comb begin
    req_o               = '0;
    req_o.op            = head.op;
    req_o.ring          = head.ring;
    req_o.node          = head.node;
    req_o.addr          = head.addr;
    req_o.data          = head.data;
    req_o.mask          = head.mask;
    req_o.poll_interval = head.poll_interval;
    req_o.poll_timeout  = head.poll_timeout;
    req_o.ack_expected  = head.ack_expected;
    req_o.host          = HostSeq;
    req_o.ticket        = ticket_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q            <= '0;
      skip_wait_q       <= 1'b0;
      skip_on_timeout_q <= 1'b0;
      skip_count_q      <= '0;
      skip_index_q      <= '0;
    end else if (restart_i) begin
      next_q      <= next_index_t'(first_i);
      skip_wait_q <= 1'b0;
    end else begin
      if (skip_taken) begin
        next_q <= skip_target;
      end else if (accept_o) begin
        next_q <= next_index_t'(head_index) + next_index_t'(1);
      end

      if (accept_o && entry_skips(head.op, head.skip_count)) begin
        skip_wait_q       <= 1'b1;
        skip_on_timeout_q <= head.skip_on_timeout;
        skip_count_q      <= head.skip_count;
        skip_index_q      <= head_index;
      end else if (done_valid_i) begin
        skip_wait_q <= 1'b0;
      end
    end
  end

  assign next_index_o = next_q;
  assign list_end_o   = (next_q > next_index_t'(last_i));

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // RAM access
  `MPSN_ASSERT(a_ram_one_access, !(fetch && list_write_i), clk_i, rst_ni)
  `MPSN_ASSERT(a_fetch_in_list, fetch |-> fetch_q <= next_index_t'(last_i), clk_i, rst_ni)
  `MPSN_ASSERT(a_read_lands, pending_q |-> $past(fetch), clk_i, rst_ni)
  `MPSN_ASSERT(a_pointer_range, rd_ptr_q <= BufLast && wr_ptr_q <= BufLast, clk_i, rst_ni)
  `MPSN_ASSERT(a_buffer_room, push |-> count_q != BufFull, clk_i, rst_ni)
  `MPSN_ASSERT(a_buffer_bound, int'(count_q) + int'(pending_q) <= BufDepth, clk_i, rst_ni)

  // Issue order, fence and skip
  `MPSN_ASSERT(a_issue_in_order, accept_o |-> next_index_t'(head_index) == next_q, clk_i, rst_ni)
  `MPSN_ASSERT(a_issue_has_slot, req_valid_o |-> slot_free_i, clk_i, rst_ni)
  `MPSN_ASSERT(a_req_held_until_taken, req_valid_o && !req_ready_i |=> req_valid_o && $stable(req_o),
               clk_i, rst_ni)
  `MPSN_ASSERT(a_offered_keeps_head, offered_q |-> head_valid && !flush, clk_i, rst_ni)
  `MPSN_ASSERT(a_fence_rule, accept_o && needs_fence |-> in_flight_i == '0, clk_i, rst_ni)
  `MPSN_ASSERT(a_skip_holds_issue, skip_wait_q |-> !req_valid_o, clk_i, rst_ni)
  `MPSN_ASSERT(a_skip_result_is_poll, done_valid_i && skip_wait_q |-> done_index_i == skip_index_q,
               clk_i, rst_ni)
  `MPSN_ASSERT(a_skip_alone, skip_wait_q && !done_valid_i |-> in_flight_i != '0, clk_i, rst_ni)
  `MPSN_ASSERT(a_skip_forward, skip_taken |-> skip_target > next_q, clk_i, rst_ni)

  `MPSN_ASSERT_KNOWN(a_valid_known, req_valid_o, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_req_known, req_valid_o ? req_o : '0, clk_i, rst_ni)

endmodule
