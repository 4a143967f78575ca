// =============================================================================
// mpsn_apb_slave.sv : APB4 decode, descriptors and completion FIFO
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_apb_slave
  import mpsn_pkg::*;
  import mpsn_host_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic       [        31:0] paddr_i,
    input  logic                      psel_i,
    input  logic                      penable_i,
    input  logic                      pwrite_i,
    input  word_t                     pwdata_i,
    input  logic       [         3:0] pstrb_i,
    output word_t                     prdata_o,
    output logic                      pready_o,
    output logic                      pslverr_o,
    output csr_index_t                csr_addr_o,
    output logic                      csr_write_o,
    output word_t                     csr_wdata_o,
    output logic                      csr_read_o,
    input  word_t                     csr_rdata_i,
    output logic                      req_valid_o,
    output host_req_t                 req_o,
    input  logic       [NumRings-1:0] req_ready_i,
    input  logic                      cpl_valid_i,
    input  host_cpl_t                 cpl_i,
    output logic                      cpl_ready_o
);

  localparam cpl_level_t CplFull = cpl_level_t'(CplDepth);

  // ===========================================================================
  // Address decode
  // ===========================================================================

  csr_index_t   index;
  logic         in_csr;
  logic         in_window;
  logic         in_local;
  logic         strobe_ok;
  ring_t        push_ring;
  access_kind_e kind;

  assign index     = paddr_i[CsrIndexW+1:2];
  assign in_csr    = (paddr_i[31:12] == CsrPage);
  assign in_window = (paddr_i[31:30] == WindowPage);
  assign strobe_ok = (pstrb_i == 4'hF);

  // Descriptors, ticket and completion FIFO sit at 0x010 to 0x03F
  assign in_local  = in_csr && (index[CsrIndexW-1:4] == '0) && (index[3:2] != 2'b00);

  always_comb begin
    if (in_window && pwrite_i && strobe_ok) begin
      kind = AccessPush;
    end else if (!in_csr || (pwrite_i && !strobe_ok)) begin
      kind = AccessError;
    end else if (in_local && pwrite_i) begin
      kind = (index == RegDescPush) ? AccessPush : AccessLocalWrite;
    end else if (in_local) begin
      kind = AccessLocalRead;
    end else if (pwrite_i) begin
      kind = AccessCsrWrite;
    end else begin
      kind = AccessCsrRead;
    end
  end

  // ===========================================================================
  // Transfer control
  // ===========================================================================

  // A transfer is captured in its setup cycle, or in its access cycle when
  // reset ended under it, so a master left waiting across a reset completes.
  logic         active_q;
  logic         ready_q;
  logic         error_q;
  logic         go_q;
  access_kind_e kind_q;
  csr_index_t   index_q;
  word_t        wdata_q;
  word_t        rdata_q;
  logic         capture;
  logic         finish;
  logic         csr_wait;
  word_t        local_rdata;
  logic         push_go;

  assign capture  = psel_i && !active_q;
  assign finish   = active_q && ready_q;
  assign csr_wait = active_q && !ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      ready_q  <= 1'b0;
      error_q  <= 1'b0;
      go_q     <= 1'b0;
      kind_q   <= AccessError;
      index_q  <= '0;
      wdata_q  <= '0;
      rdata_q  <= '0;
    end else if (capture) begin
      active_q <= 1'b1;
      ready_q  <= (kind != AccessCsrRead);
      error_q  <= (kind == AccessError) || ((kind == AccessPush) && !push_go);
      go_q     <= (kind == AccessPush) && push_go;
      kind_q   <= kind;
      index_q  <= index;
      wdata_q  <= pwdata_i;
      rdata_q  <= (kind == AccessLocalRead) ? local_rdata : '0;
    end else if (csr_wait) begin
      ready_q <= 1'b1;
      rdata_q <= csr_rdata_i;
    end else if (finish) begin
      active_q <= 1'b0;
      ready_q  <= 1'b0;
      error_q  <= 1'b0;
      go_q     <= 1'b0;
    end
  end

  assign pready_o    = ready_q;
  assign pslverr_o   = ready_q && error_q;
  assign prdata_o    = rdata_q;

  assign csr_addr_o  = index_q;
  assign csr_wdata_o = wdata_q;
  assign csr_read_o  = csr_wait;
  assign csr_write_o = finish && (kind_q == AccessCsrWrite);

  // ===========================================================================
  // Descriptor registers
  // ===========================================================================

  host_op_e               desc_op_q;
  ring_t                  desc_ring_q;
  node_t                  desc_node_q;
  logic      [CountW-1:0] desc_ack_q;
  reg_addr_t              desc_addr_q;
  word_t                  desc_data_q;
  word_t                  desc_mask_q;
  logic      [ TickW-1:0] desc_interval_q;
  logic      [ TickW-1:0] desc_timeout_q;
  logic                   local_write;

  assign local_write = finish && (kind_q == AccessLocalWrite);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_op_q       <= OpRead;
      desc_ring_q     <= '0;
      desc_node_q     <= '0;
      desc_ack_q      <= '0;
      desc_addr_q     <= '0;
      desc_data_q     <= '0;
      desc_mask_q     <= '0;
      desc_interval_q <= '0;
      desc_timeout_q  <= '0;
    end else if (local_write) begin
      case (index_q)
        RegDescOp: begin
          desc_op_q   <= host_op_e'(wdata_q[2:0]);
          desc_ring_q <= wdata_q[5:4];
          desc_node_q <= wdata_q[13:8];
          desc_ack_q  <= wdata_q[22:16];
        end
        RegDescAddr: desc_addr_q <= wdata_q[15:0];
        RegDescData: desc_data_q <= wdata_q;
        RegDescMask: desc_mask_q <= wdata_q;
        RegDescPoll: begin
          desc_interval_q <= wdata_q[15:0];
          desc_timeout_q  <= wdata_q[31:16];
        end
        default: ;
      endcase
    end
  end

  // ===========================================================================
  // Request staging
  // ===========================================================================

  host_req_t req_d;
  host_req_t req_q;
  ticket_t   ticket_q;
  logic      accept;

  always_comb begin
    req_d      = '0;
    req_d.host = HostApb;
    if (in_window) begin
      req_d.op   = OpWrite;
      req_d.ring = paddr_i[25:24];
      req_d.node = paddr_i[23:18];
      req_d.addr = paddr_i[17:2];
      req_d.data = pwdata_i;
    end else begin
      req_d.op            = desc_op_q;
      req_d.ring          = desc_ring_q;
      req_d.node          = desc_node_q;
      req_d.addr          = desc_addr_q;
      req_d.data          = desc_data_q;
      req_d.mask          = desc_mask_q;
      req_d.poll_interval = desc_interval_q;
      req_d.poll_timeout  = desc_timeout_q;
      req_d.ack_expected  = desc_ack_q;
    end
  end

  assign push_ring = req_d.ring;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q <= '0;
    end else if (capture) begin
      req_q <= req_d;
    end
  end

  // Only this port fills its own ring queues, so a queue seen ready in the
  // capture cycle still has room one cycle later.
  logic cpl_free;
  logic ticket_busy_q;

  assign push_go     = req_ready_i[push_ring] && cpl_free && !ticket_busy_q;
  assign req_valid_o = finish && go_q;
  assign accept      = req_valid_o && req_ready_i[req_q.ring];

  always_comb begin
    req_o        = req_q;
    req_o.ticket = ticket_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ticket_q <= '0;
    end else if (accept) begin
      ticket_q <= ticket_q + ticket_t'(1);
    end
  end

  // ===========================================================================
  // Completion FIFO
  // ===========================================================================

  // Entries are kept in the RAM, and the oldest one or two are prefetched into
  // the head and next registers. CPL_HEAD and CPL_DATA read the head register,
  // and the RAM is driven from registered state only, so the bus decode never
  // reaches the macro pins. The pop is decided at capture and applied to the
  // head register and the counts in the access cycle, off the decode path. No
  // capture can fall in that cycle, so the next one sees the new counts.
  localparam int unsigned CplEntryW = $bits(cpl_entry_t);

  cpl_entry_t incoming;
  logic       write;
  logic       pop;
  cpl_level_t held_q;
  cpl_level_t reserved_q;
  cpl_level_t used_q;

  assign cpl_ready_o = 1'b1;
  assign write = cpl_valid_i;
  assign cpl_free = (used_q != CplFull);

  assign incoming = '{
          code: cpl_i.code,
          ring: cpl_i.ring,
          ticket: cpl_i.ticket,
          has_data: cpl_i.has_data,
          data: cpl_i.data
      };

  // RAM side
  logic       [  CplPtrW-1:0] ram_wr_ptr_q;
  logic       [  CplPtrW-1:0] ram_rd_ptr_q;
  cpl_level_t                 ram_count_q;
  logic                       ram_read_q;
  logic                       ram_write;
  logic                       ram_read;
  logic       [CplEntryW-1:0] ram_rdata;

  // Prefetch registers
  logic                       pop_q;
  cpl_entry_t                 head_q;
  cpl_entry_t                 next_q;
  logic                       head_valid_q;
  logic                       next_valid_q;
  cpl_entry_t                 head_d;
  cpl_entry_t                 next_d;
  logic                       head_valid_d;
  logic                       next_valid_d;
  logic                       prefetch_room;
  logic                       bypass;
  logic                       fill;
  cpl_entry_t                 fill_entry;

  // Two prefetch slots, counting a RAM read whose word arrives this cycle
  assign prefetch_room = !next_valid_q && !(head_valid_q && ram_read_q);

  // A completion goes straight to the prefetch registers when nothing older
  // waits in the RAM, so it is visible in the next cycle.
  assign bypass = write && (ram_count_q == '0) && !ram_read_q && !next_valid_q;
  assign ram_write = write && !bypass;
  assign ram_read = (ram_count_q != '0) && prefetch_room;
  assign fill = ram_read_q || bypass;
  assign fill_entry = ram_read_q ? cpl_entry_t'(ram_rdata) : incoming;

  mpsn_ram_1r1w #(
      .Depth(CplDepth),
      .Width(CplEntryW)
  ) u_cpl_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (ram_write),
      .wr_addr_i(ram_wr_ptr_q),
      .wr_data_i(incoming),
      .rd_en_i  (ram_read),
      .rd_addr_i(ram_rd_ptr_q),
      .rd_data_o(ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_wr_ptr_q <= '0;
      ram_rd_ptr_q <= '0;
      ram_count_q  <= '0;
      ram_read_q   <= 1'b0;
    end else begin
      if (ram_write) begin
        ram_wr_ptr_q <= ram_wr_ptr_q + 1'b1;
      end
      if (ram_read) begin
        ram_rd_ptr_q <= ram_rd_ptr_q + 1'b1;
      end
      ram_count_q <= ram_count_q + cpl_level_t'(ram_write) - cpl_level_t'(ram_read);
      ram_read_q  <= ram_read;
    end
  end

  // Reading CPL_HEAD pops an entry without data, CPL_DATA pops one with data.
  // The pop is taken at capture, because the access cycle always follows.
  always_comb begin
    pop = 1'b0;
    if (capture && (kind == AccessLocalRead) && head_valid_q) begin
      if (index == RegCplHead) begin
        pop = !head_q.has_data;
      end else if (index == RegCplData) begin
        pop = head_q.has_data;
      end
    end
  end

  // Pop first, then the new word takes the first free slot
  always_comb begin
    head_d       = head_q;
    next_d       = next_q;
    head_valid_d = head_valid_q;
    next_valid_d = next_valid_q;
    if (pop_q) begin
      head_d       = next_q;
      head_valid_d = next_valid_q;
      next_valid_d = 1'b0;
    end
    if (fill) begin
      if (head_valid_d) begin
        next_d       = fill_entry;
        next_valid_d = 1'b1;
      end else begin
        head_d       = fill_entry;
        head_valid_d = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_q        <= 1'b0;
      head_q       <= '0;
      next_q       <= '0;
      head_valid_q <= 1'b0;
      next_valid_q <= 1'b0;
    end else begin
      pop_q        <= pop;
      head_q       <= head_d;
      next_q       <= next_d;
      head_valid_q <= head_valid_d;
      next_valid_q <= next_valid_d;
    end
  end

  // Entries held and reserved
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q     <= '0;
      reserved_q <= '0;
      used_q     <= '0;
    end else begin
      held_q     <= held_q + cpl_level_t'(write) - cpl_level_t'(pop_q);
      reserved_q <= reserved_q + cpl_level_t'(accept) - cpl_level_t'(write);
      used_q     <= used_q + cpl_level_t'(accept) - cpl_level_t'(pop_q);
    end
  end

  // ===========================================================================
  // Outstanding tickets
  // ===========================================================================

  // A ticket is outstanding from the access cycle that accepts its request to
  // the access cycle of the read that pops its completion. The bit of the
  // next ticket is kept in ticket_busy_q, so the push decision at capture
  // reads one flop instead of a 256-way select. Accept and pop never share a
  // cycle, and no capture falls in either, so each cycle updates it one way.
  ticket_map_t outstanding_q;
  ticket_map_t outstanding_d;
  logic        ticket_busy_d;
  ticket_t     released;

  assign released = head_q.ticket;

  always_comb begin
    outstanding_d = outstanding_q;
    if (accept) begin
      outstanding_d[ticket_q] = 1'b1;
    end
    if (pop_q) begin
      outstanding_d[released] = 1'b0;
    end
  end

  always_comb begin
    ticket_busy_d = ticket_busy_q;
    if (accept) begin
      ticket_busy_d = outstanding_q[ticket_q+ticket_t'(1)];
    end else if (pop_q && (released == ticket_q)) begin
      ticket_busy_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      ticket_busy_q <= 1'b0;
    end else begin
      outstanding_q <= outstanding_d;
      ticket_busy_q <= ticket_busy_d;
    end
  end

  // ===========================================================================
  // Local read data
  // ===========================================================================

  always_comb begin
    local_rdata = '0;
    case (index)
      RegDescOp: begin
        local_rdata[2:0]   = desc_op_q;
        local_rdata[5:4]   = desc_ring_q;
        local_rdata[13:8]  = desc_node_q;
        local_rdata[22:16] = desc_ack_q;
      end
      RegDescAddr: local_rdata[15:0] = desc_addr_q;
      RegDescData: local_rdata = desc_data_q;
      RegDescMask: local_rdata = desc_mask_q;
      RegDescPoll: local_rdata = {desc_timeout_q, desc_interval_q};
      RegTicket:   local_rdata[TicketW-1:0] = ticket_q;
      RegCplHead: begin
        if (head_valid_q) begin
          local_rdata[31]    = 1'b1;
          local_rdata[30]    = head_q.has_data;
          local_rdata[27:24] = head_q.code;
          local_rdata[21:20] = head_q.ring;
          local_rdata[7:0]   = head_q.ticket;
        end
      end
      RegCplData: begin
        if (head_valid_q && head_q.has_data) begin
          local_rdata = head_q.data;
        end
      end
      RegCplLevel: begin
        local_rdata[CplLevelW-1:0]   = held_q;
        local_rdata[CplLevelW+7:8] = reserved_q;
      end
      default: ;
    endcase
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // APB master rules
  `MPSN_ASSERT(a_setup_then_access, psel_i && !penable_i |=> psel_i && penable_i, clk_i, rst_ni)
  `MPSN_ASSERT(a_access_held, psel_i && penable_i && !pready_o |=> psel_i && penable_i && $stable
                           ({paddr_i, pwrite_i, pwdata_i, pstrb_i}), clk_i, rst_ni)

  // Slave rules
  `MPSN_ASSERT(a_ready_in_access, pready_o |-> psel_i && penable_i, clk_i, rst_ni)
  `MPSN_ASSERT(a_error_with_ready, pslverr_o |-> pready_o, clk_i, rst_ni)
  `MPSN_ASSERT(a_one_wait_state, capture |-> ##[1:2] pready_o, clk_i, rst_ni)
  `MPSN_ASSERT(a_ready_after_capture, capture |=> active_q, clk_i, rst_ni)

  // Requests
  `MPSN_ASSERT(a_push_only_when_ready, req_valid_o |-> req_ready_i[req_o.ring], clk_i, rst_ni)
  `MPSN_ASSERT(a_push_has_entry, req_valid_o |-> used_q < CplFull, clk_i, rst_ni)
  `MPSN_ASSERT(a_push_is_host_apb, req_valid_o |-> req_o.host == HostApb, clk_i, rst_ni)

  // Tickets
  `MPSN_ASSERT(a_ticket_not_reused, accept |-> !outstanding_q[ticket_q], clk_i, rst_ni)
  `MPSN_ASSERT(a_release_was_outstanding, pop_q |-> outstanding_q[released], clk_i, rst_ni)
  `MPSN_ASSERT(a_cpl_ticket_outstanding, cpl_valid_i |-> outstanding_q[cpl_i.ticket], clk_i, rst_ni)
  `MPSN_ASSERT(a_ticket_busy_ahead, ticket_busy_q == outstanding_q[ticket_q], clk_i, rst_ni)
  `MPSN_ASSERT(a_one_ticket_per_entry, $countones(outstanding_q) == int'(used_q), clk_i, rst_ni)
  `MPSN_ASSERT(a_push_ticket_free, req_valid_o |-> !ticket_busy_q, clk_i, rst_ni)
  `MPSN_COVER(v_ticket_refused,
              capture && kind == AccessPush && ticket_busy_q && req_ready_i[push_ring] && cpl_free,
              clk_i, rst_ni)
  `MPSN_COVER(v_ticket_released, pop_q && released == ticket_q && ticket_busy_q, clk_i, rst_ni)

  // Completion FIFO and reservation count
  `MPSN_ASSERT(a_cpl_reserved, cpl_valid_i |-> reserved_q != '0, clk_i, rst_ni)
  `MPSN_ASSERT(a_cpl_for_apb, cpl_valid_i |-> cpl_i.host == HostApb, clk_i, rst_ni)
  `MPSN_ASSERT(a_used_is_sum, used_q == held_q + reserved_q, clk_i, rst_ni)
  `MPSN_ASSERT(a_used_bound, used_q <= CplFull, clk_i, rst_ni)
  `MPSN_ASSERT(a_pop_held, pop |-> held_q != '0, clk_i, rst_ni)
  `MPSN_ASSERT(a_no_push_and_pop, !(accept && pop_q), clk_i, rst_ni)

  // RAM and prefetch registers
  `MPSN_ASSERT(a_held_is_sum, held_q == ram_count_q + cpl_level_t'($countones
               ({head_valid_q, next_valid_q, ram_read_q})), clk_i, rst_ni)
  `MPSN_ASSERT(a_pointers_agree, ram_wr_ptr_q == ram_rd_ptr_q + ram_count_q[CplPtrW-1:0], clk_i,
               rst_ni)
  `MPSN_ASSERT(a_ram_no_overflow, ram_write |-> ram_count_q < CplFull, clk_i, rst_ni)
  `MPSN_ASSERT(a_next_behind_head, next_valid_q |-> head_valid_q, clk_i, rst_ni)
  `MPSN_ASSERT(a_fill_has_slot, fill && !pop_q |-> !next_valid_q, clk_i, rst_ni)
  `MPSN_ASSERT(a_one_fill, !(ram_read_q && bypass), clk_i, rst_ni)
  `MPSN_ASSERT(a_bypass_only_when_empty, bypass |-> ram_count_q == '0 && !ram_read_q, clk_i, rst_ni)
  `MPSN_ASSERT(a_popped_still_head, pop_q |-> head_valid_q, clk_i, rst_ni)

  // The RAM latency never shows at the bus. The head register is valid
  // exactly when an entry is held.
  `MPSN_ASSERT(a_head_prefetched, head_valid_q == (held_q != '0), clk_i, rst_ni)
  `MPSN_ASSERT(a_pop_in_access, pop_q |-> active_q && !capture, clk_i, rst_ni)
  `MPSN_ASSERT(a_no_capture_after_pop, pop |=> !capture, clk_i, rst_ni)
  `MPSN_ASSERT(a_empty_cpl_visible, write && held_q == '0 |=> head_valid_q, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_head_known, head_valid_q ? head_q : '0, clk_i, rst_ni)

  `MPSN_COVER(v_bypass, bypass && head_valid_q, clk_i, rst_ni)
  `MPSN_COVER(v_pop_with_fill, pop_q && fill, clk_i, rst_ni)
  `MPSN_COVER(v_pop_with_write, pop && write, clk_i, rst_ni)
  `MPSN_COVER(v_fifo_full, held_q == CplFull, clk_i, rst_ni)

  `MPSN_ASSERT_KNOWN(a_apb_out_known, {pready_o, pslverr_o}, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_req_known, req_valid_o, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_cpl_in_known, cpl_valid_i, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_sel_known, psel_i, clk_i, rst_ni)

endmodule
