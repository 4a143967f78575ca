// =============================================================================
// mpsn_seq_queue.sv : sequencer tickets and completion queue
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_seq_queue
  import mpsn_pkg::*;
  import mpsn_seq_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         accept_i,
    input  list_index_t  accept_index_i,
    output ticket_t      ticket_o,
    output logic         slot_free_o,
    input  logic         cpl_valid_i,
    input  host_cpl_t    cpl_i,
    output logic         cpl_ready_o,
    output logic         done_valid_o,
    output list_index_t  done_index_o,
    output cpl_code_e    done_code_o,
    output in_flight_t   in_flight_o,
    input  logic         head_read_i,
    input  logic         data_read_i,
    output logic         head_valid_o,
    output seq_cpl_t     head_o,
    output queue_level_t held_o
);

  localparam int unsigned QueuePtrW = $clog2(QueueDepth);
  localparam queue_level_t QueueFull = queue_level_t'(QueueDepth);

  // ===========================================================================
  // Tickets and slot reservation
  // ===========================================================================

  // A ticket stays busy until its completion is written, so a ticket that
  // wraps never names two requests in flight.
  ticket_t                       ticket_q;
  logic         [NumTickets-1:0] busy_q;
  queue_level_t                  used_q;
  queue_level_t                  held_q;
  in_flight_t                    in_flight_q;
  logic                          write;
  logic                          pop;

  assign slot_free_o = (used_q != QueueFull) && !busy_q[ticket_q];
  assign ticket_o    = ticket_q;
  assign cpl_ready_o = 1'b1;

  // ===========================================================================
  // Completion lookup
  // ===========================================================================

  list_index_t table_index;
  logic        s1_valid_q;
  ticket_t     s1_ticket_q;
  ring_t       s1_ring_q;
  cpl_code_e   s1_code_q;
  logic        s1_has_data_q;
  word_t       s1_data_q;

  mpsn_ram_1r1w #(
      .Depth(NumTickets),
      .Width(IndexW)
  ) u_index_table (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (accept_i),
      .wr_addr_i(ticket_q),
      .wr_data_i(accept_index_i),
      .rd_en_i  (cpl_valid_i),
      .rd_addr_i(cpl_i.ticket),
      .rd_data_o(table_index)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= cpl_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cpl_valid_i) begin
      s1_ticket_q   <= cpl_i.ticket;
      s1_ring_q     <= cpl_i.ring;
      s1_code_q     <= cpl_i.code;
      s1_has_data_q <= cpl_i.has_data;
      s1_data_q     <= cpl_i.data;
    end
  end

  assign write        = s1_valid_q;
  assign done_valid_o = s1_valid_q;
  assign done_index_o = table_index;
  assign done_code_o  = s1_code_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ticket_q    <= '0;
      busy_q      <= '0;
      used_q      <= '0;
      held_q      <= '0;
      in_flight_q <= '0;
    end else begin
      if (accept_i) begin
        ticket_q         <= ticket_q + ticket_t'(1);
        busy_q[ticket_q] <= 1'b1;
      end
      if (write) begin
        busy_q[s1_ticket_q] <= 1'b0;
      end
      used_q      <= used_q + queue_level_t'(accept_i) - queue_level_t'(pop);
      held_q      <= held_q + queue_level_t'(write) - queue_level_t'(pop);
      in_flight_q <= in_flight_q + in_flight_t'(accept_i) - in_flight_t'(write);
    end
  end

  assign in_flight_o = in_flight_q;
  assign held_o      = held_q;

  // ===========================================================================
  // Queue RAM and head register
  // ===========================================================================

  seq_cpl_t                     incoming;
  seq_cpl_t                     ram_rdata;
  seq_cpl_t                     head_q;
  logic                         head_valid_q;
  logic                         pending_q;
  logic                         fetch;
  queue_level_t                 ram_level_q;
  logic         [QueuePtrW-1:0] wr_ptr_q;
  logic         [QueuePtrW-1:0] rd_ptr_q;

  assign incoming = '{
          index: table_index,
          ring: s1_ring_q,
          code: s1_code_q,
          has_data: s1_has_data_q,
          data: s1_data_q
      };

  // Reading CQ_HEAD pops an entry without data, CQ_DATA one with data
  assign pop = head_valid_q && ((head_read_i && !head_q.has_data) || (data_read_i && head_q.has_data));
  assign fetch = (ram_level_q != '0) && !pending_q && (!head_valid_q || pop);

  mpsn_ram_1r1w #(
      .Depth(QueueDepth),
      .Width($bits(seq_cpl_t))
  ) u_queue_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (write),
      .wr_addr_i(wr_ptr_q),
      .wr_data_i(incoming),
      .rd_en_i  (fetch),
      .rd_addr_i(rd_ptr_q),
      .rd_data_o(ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q     <= '0;
      rd_ptr_q     <= '0;
      ram_level_q  <= '0;
      pending_q    <= 1'b0;
      head_valid_q <= 1'b0;
    end else begin
      if (write) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (fetch) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      ram_level_q <= ram_level_q + queue_level_t'(write) - queue_level_t'(fetch);
      pending_q   <= fetch;
      if (pending_q) begin
        head_valid_q <= 1'b1;
      end else if (pop) begin
        head_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pending_q) begin
      head_q <= ram_rdata;
    end
  end

  assign head_valid_o = head_valid_q;
  assign head_o       = head_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Completion reservation
  `MPSN_ASSERT(a_reserve_at_accept, accept_i |-> used_q != QueueFull, clk_i, rst_ni)
  `MPSN_ASSERT(a_ticket_free_at_accept, accept_i |-> !busy_q[ticket_q], clk_i, rst_ni)
  `MPSN_ASSERT(a_cpl_reserved, cpl_valid_i |-> in_flight_q != '0, clk_i, rst_ni)
  `MPSN_ASSERT(a_cpl_ticket_busy, cpl_valid_i |-> busy_q[cpl_i.ticket], clk_i, rst_ni)
  `MPSN_ASSERT(a_cpl_for_seq, cpl_valid_i |-> cpl_i.host == HostSeq, clk_i, rst_ni)
  `MPSN_ASSERT(a_used_is_sum, used_q == held_q + queue_level_t'(in_flight_q), clk_i, rst_ni)
  `MPSN_ASSERT(a_used_bound, used_q <= QueueFull, clk_i, rst_ni)
  `MPSN_ASSERT(a_busy_is_in_flight, $countones(busy_q) == int'(in_flight_q), clk_i, rst_ni)

  // Queue RAM and head
  `MPSN_ASSERT(a_held_is_sum,
               held_q == ram_level_q + queue_level_t'(pending_q) + queue_level_t'(head_valid_q),
               clk_i, rst_ni)
  `MPSN_ASSERT(a_pointers_agree, wr_ptr_q == rd_ptr_q + ram_level_q[QueuePtrW-1:0], clk_i, rst_ni)
  `MPSN_ASSERT(a_ram_level_bound, ram_level_q <= QueueFull, clk_i, rst_ni)
  `MPSN_ASSERT(a_pop_held, pop |-> head_valid_q, clk_i, rst_ni)
  `MPSN_ASSERT(a_pending_into_empty, pending_q |-> !head_valid_q, clk_i, rst_ni)
  `MPSN_ASSERT(a_write_not_read, write && fetch |-> wr_ptr_q != rd_ptr_q, clk_i, rst_ni)

  `MPSN_ASSERT_KNOWN(a_cpl_valid_known, cpl_valid_i, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_read_known, {head_read_i, data_read_i}, clk_i, rst_ni)

endmodule
