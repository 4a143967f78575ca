// =============================================================================
// mpsn_seq.sv : command-list sequencer, host 2
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_seq
  import mpsn_pkg::*;
  import mpsn_host_pkg::*;
  import mpsn_seq_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  csr_index_t csr_addr_i,
    input  logic       csr_write_i,
    input  word_t      csr_wdata_i,
    input  logic       csr_read_i,
    output word_t      csr_rdata_o,
    output logic       req_valid_o,
    output host_req_t  req_o,
    input  logic       req_ready_i,
    input  logic       cpl_valid_i,
    input  host_cpl_t  cpl_i,
    output logic       cpl_ready_o,
    output logic       done_o
);

  // ===========================================================================
  // Register decode
  // ===========================================================================

  logic                 ctrl_write;
  logic                 start_cmd;
  logic                 stop_cmd;
  logic                 abort_cmd;
  logic                 idle;
  logic                 list_write;
  logic                 range_write;
  logic                 addr_write;
  logic [ListWords-1:0] word_write;

  assign ctrl_write  = csr_write_i && (csr_addr_i == RegSeqCtrl);
  assign start_cmd   = ctrl_write && csr_wdata_i[0];
  assign stop_cmd    = ctrl_write && csr_wdata_i[1];
  assign abort_cmd   = ctrl_write && csr_wdata_i[2];
  assign list_write  = csr_write_i && (csr_addr_i == RegSeqListWrite) && idle;
  assign range_write = csr_write_i && (csr_addr_i == RegSeqRange) && idle;
  assign addr_write  = csr_write_i && (csr_addr_i == RegSeqListAddr);

  always_comb begin
    for (int w = 0; w < ListWords; w++) begin
      word_write[w] = csr_write_i && (csr_addr_i == RegSeqListWord + csr_index_t'(w));
    end
  end

  // ===========================================================================
  // List staging and range
  // ===========================================================================

  list_words_t words_q;
  list_index_t list_addr_q;
  list_index_t first_q;
  list_index_t last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      words_q     <= '0;
      list_addr_q <= '0;
      first_q     <= '0;
      last_q      <= RangeLastDefault;
    end else begin
      for (int w = 0; w < ListWords; w++) begin
        if (word_write[w]) begin
          words_q[w] <= csr_wdata_i;
        end
      end
      if (addr_write) begin
        list_addr_q <= csr_wdata_i[IndexW-1:0];
      end else if (list_write) begin
        list_addr_q <= list_addr_q + list_index_t'(1);
      end
      if (range_write) begin
        first_q <= csr_wdata_i[IndexW-1:0];
        last_q  <= csr_wdata_i[16+:IndexW];
      end
    end
  end

  // ===========================================================================
  // Control
  // ===========================================================================

  // Abort wins over stop, and stop over start, when one write holds several
  seq_state_e  state_q;
  seq_state_e  state_d;
  logic        done_q;
  logic        aborted_q;
  logic        restart;
  logic        enable;
  logic        finished;
  logic        offered;
  logic        list_end;
  in_flight_t  in_flight;
  next_index_t next_index;

  assign idle     = (state_q == SeqIdle);
  assign restart  = idle && start_cmd && !stop_cmd && !abort_cmd;
  assign enable   = (state_q == SeqRun) && !stop_cmd && !abort_cmd;
  assign finished = (state_q == SeqEnding) && (in_flight == '0) && !offered;

  always_comb begin
    state_d = state_q;
    case (state_q)
      SeqIdle: begin
        if (restart) begin
          state_d = SeqRun;
        end
      end
      SeqRun: begin
        if (abort_cmd || list_end) begin
          state_d = SeqEnding;
        end else if (stop_cmd) begin
          state_d = SeqStopped;
        end
      end
      SeqStopped: begin
        if (abort_cmd) begin
          state_d = SeqEnding;
        end else if (start_cmd && !stop_cmd) begin
          state_d = SeqRun;
        end
      end
      SeqEnding: begin
        if (finished) begin
          state_d = SeqIdle;
        end
      end
      default: state_d = SeqIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= SeqIdle;
      done_q    <= 1'b0;
      aborted_q <= 1'b0;
    end else begin
      state_q <= state_d;
      if (restart) begin
        done_q    <= 1'b0;
        aborted_q <= 1'b0;
      end else begin
        if (finished) begin
          done_q <= 1'b1;
        end
        if (abort_cmd && ((state_q == SeqRun) || (state_q == SeqStopped))) begin
          aborted_q <= 1'b1;
        end
      end
    end
  end

  assign done_o = finished;

  // ===========================================================================
  // Issue and completion queue
  // ===========================================================================

  logic         accept;
  list_index_t  accept_index;
  ticket_t      ticket;
  logic         slot_free;
  logic         done_valid;
  list_index_t  done_index;
  cpl_code_e    done_code;
  logic         head_read;
  logic         data_read;
  logic         head_valid;
  seq_cpl_t     head;
  queue_level_t held;

  mpsn_seq_issue u_issue (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .list_write_i  (list_write),
      .list_index_i  (list_addr_q),
      .list_entry_i  (entry_of_words(words_q)),
      .restart_i     (restart),
      .enable_i      (enable),
      .first_i       (first_q),
      .last_i        (last_q),
      .req_valid_o   (req_valid_o),
      .req_o         (req_o),
      .req_ready_i   (req_ready_i),
      .offered_o     (offered),
      .ticket_i      (ticket),
      .slot_free_i   (slot_free),
      .in_flight_i   (in_flight),
      .accept_o      (accept),
      .accept_index_o(accept_index),
      .done_valid_i  (done_valid),
      .done_index_i  (done_index),
      .done_code_i   (done_code),
      .next_index_o  (next_index),
      .list_end_o    (list_end)
  );

  assign head_read = csr_read_i && (csr_addr_i == RegSeqCqHead);
  assign data_read = csr_read_i && (csr_addr_i == RegSeqCqData);

  mpsn_seq_queue u_queue (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .accept_i      (accept),
      .accept_index_i(accept_index),
      .ticket_o      (ticket),
      .slot_free_o   (slot_free),
      .cpl_valid_i   (cpl_valid_i),
      .cpl_i         (cpl_i),
      .cpl_ready_o   (cpl_ready_o),
      .done_valid_o  (done_valid),
      .done_index_o  (done_index),
      .done_code_o   (done_code),
      .in_flight_o   (in_flight),
      .head_read_i   (head_read),
      .data_read_i   (data_read),
      .head_valid_o  (head_valid),
      .head_o        (head),
      .held_o        (held)
  );

  // ===========================================================================
  // Read data
  // ===========================================================================

  always_comb begin
    csr_rdata_o = '0;
    for (int w = 0; w < ListWords; w++) begin
      if (csr_addr_i == RegSeqListWord + csr_index_t'(w)) begin
        csr_rdata_o = words_q[w];
      end
    end
    case (csr_addr_i)
      RegSeqStatus: begin
        csr_rdata_o[0]     = !idle;
        csr_rdata_o[1]     = (state_q == SeqStopped);
        csr_rdata_o[2]     = (state_q == SeqEnding);
        csr_rdata_o[3]     = done_q;
        csr_rdata_o[4]     = aborted_q;
        csr_rdata_o[17:8]  = next_index;
        csr_rdata_o[28:20] = in_flight;
      end
      RegSeqRange: begin
        csr_rdata_o[IndexW-1:0] = first_q;
        csr_rdata_o[16+:IndexW] = last_q;
      end
      RegSeqListAddr: csr_rdata_o[IndexW-1:0] = list_addr_q;
      RegSeqCqHead: begin
        if (head_valid) begin
          csr_rdata_o[31]         = 1'b1;
          csr_rdata_o[30]         = head.has_data;
          csr_rdata_o[27:24]      = head.code;
          csr_rdata_o[21:20]      = head.ring;
          csr_rdata_o[IndexW-1:0] = head.index;
        end
      end
      RegSeqCqData: begin
        if (head_valid && head.has_data) begin
          csr_rdata_o = head.data;
        end
      end
      RegSeqCqLevel: begin
        csr_rdata_o[QueueLevelW-1:0] = held;
        csr_rdata_o[16+:InFlightW]   = in_flight;
      end
      default:        ;
    endcase
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MPSN_ASSERT(a_list_write_idle, list_write |-> state_q == SeqIdle, clk_i, rst_ni)
  `MPSN_ASSERT(a_offer_only_running, req_valid_o && !offered |-> state_q == SeqRun, clk_i, rst_ni)
  `MPSN_ASSERT(a_no_offer_on_stop, (stop_cmd || abort_cmd) && !offered |-> !req_valid_o, clk_i, rst_ni)
  `MPSN_ASSERT(a_idle_nothing_in_flight, state_q == SeqIdle |-> in_flight == '0 && !offered, clk_i,
               rst_ni)
  `MPSN_ASSERT(a_done_once, done_o |=> !done_o, clk_i, rst_ni)
  `MPSN_ASSERT(a_cpl_always_taken, cpl_ready_o, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_state_known, state_q, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_done_known, done_o, clk_i, rst_ni)

endmodule
