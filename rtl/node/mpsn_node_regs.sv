// =============================================================================
// mpsn_node_regs.sv : node-local registers and counters
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_node_regs
  import mpsn_pkg::*;
  import mpsn_node_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  node_t                         node_id_i,
    input  reg_addr_t                     rd_addr_i,
    output word_t                         rd_data_o,
    output logic                          rd_exists_o,
    output logic                          rd_writable_o,
    input  logic                          wr_valid_i,
    input  reg_addr_t                     wr_addr_i,
    input  word_t                         wr_data_i,
    input  delin_state_e                  delin_state_i,
    input  logic                          stalled_i,
    input  logic                          inst_reset_i,
    input  logic          [ NumHosts-1:0] busy_i,
    input  host_record_t  [ NumHosts-1:0] records_i,
    input  bcast_record_t [ NumHosts-1:0] bcast_records_i,
    input  logic                          hec_error_i,
    input  logic                          crc_error_i,
    input  logic          [          1:0] insert_drops_i,
    output logic          [NumGroups-1:0] group_mask_o,
    output logic          [          3:0] alpha_o,
    output logic          [          3:0] delta_o,
    output logic          [         15:0] bridge_timeout_o,
    output logic          [         15:0] insert_limit_o
);

  localparam logic [CounterW-1:0] CounterMax = '1;

  // ===========================================================================
  // Address decode
  // ===========================================================================

  function automatic logic is_local(reg_addr_t addr);
    return addr[RegW-1] && (addr[RegW-2:LocalIndexW] == '0);
  endfunction

  function automatic logic is_record(local_index_t index, local_index_t base);
    return (index >= base) && (index < base + local_index_t'(NumHosts));
  endfunction

  function automatic logic is_writable(reg_addr_t addr);
    local_index_t index;
    index = addr[LocalIndexW-1:0];
    return is_local(
        addr
    ) && ((index == RegGroupMask) || (index == RegDelin) || (index == RegBridgeTimeout) ||
          (index == RegInsertLimit));
  endfunction

  // ===========================================================================
  // Writable registers
  // ===========================================================================

  logic         [NumGroups-1:0] group_mask_q;
  logic         [          3:0] alpha_q;
  logic         [          3:0] delta_q;
  logic         [         15:0] bridge_timeout_q;
  logic         [         15:0] insert_limit_q;
  local_index_t                 wr_index;
  logic                         wr_enable;

  assign wr_index  = wr_addr_i[LocalIndexW-1:0];
  assign wr_enable = wr_valid_i && is_writable(wr_addr_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_mask_q     <= '0;
      alpha_q          <= AlphaDefault;
      delta_q          <= DeltaDefault;
      bridge_timeout_q <= BridgeTimeoutDefault;
      insert_limit_q   <= InsertLimitDefault;
    end else if (wr_enable) begin
      case (wr_index)
        RegGroupMask:     group_mask_q <= wr_data_i[NumGroups-1:0];
        RegDelin: begin
          alpha_q <= wr_data_i[3:0];
          delta_q <= wr_data_i[11:8];
        end
        RegBridgeTimeout: bridge_timeout_q <= wr_data_i[15:0];
        RegInsertLimit:   insert_limit_q <= wr_data_i[15:0];
        default:          ;
      endcase
    end
  end

  // ===========================================================================
  // Counters
  // ===========================================================================

  logic [CounterW-1:0] hec_errors_q;
  logic [CounterW-1:0] crc_errors_q;
  logic [CounterW-1:0] insert_drops_q;
  logic [  CounterW:0] insert_drops_sum;

  assign insert_drops_sum = {1'b0, insert_drops_q} + (CounterW + 1)'(insert_drops_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hec_errors_q   <= '0;
      crc_errors_q   <= '0;
      insert_drops_q <= '0;
    end else begin
      if (hec_error_i && (hec_errors_q != CounterMax)) begin
        hec_errors_q <= hec_errors_q + CounterW'(1);
      end
      if (crc_error_i && (crc_errors_q != CounterMax)) begin
        crc_errors_q <= crc_errors_q + CounterW'(1);
      end
      if (insert_drops_sum[CounterW]) begin
        insert_drops_q <= CounterMax;
      end else begin
        insert_drops_q <= insert_drops_sum[CounterW-1:0];
      end
    end
  end

  // ===========================================================================
  // Read port
  // ===========================================================================

  local_index_t       rd_index;
  host_t              rd_host;
  logic         [8:0] rd_record;
  logic         [8:0] rd_bcast;

  assign rd_index = rd_addr_i[LocalIndexW-1:0];
  assign rd_host  = rd_addr_i[HostW-1:0];

  always_comb begin
    rd_record = '0;
    rd_bcast  = '0;
    for (int h = 0; h < NumHosts; h++) begin
      if (rd_host == host_t'(h)) begin
        rd_record = {records_i[h].valid, records_i[h].done, records_i[h].seq};
        rd_bcast  = {bcast_records_i[h].valid, bcast_records_i[h].applied, bcast_records_i[h].seq};
      end
    end
  end

  always_comb begin
    rd_data_o   = '0;
    rd_exists_o = is_local(rd_addr_i);
    case (rd_index)
      RegNodeInfo:      rd_data_o = {16'h0, NodeVersion, 2'b00, node_id_i};
      RegGroupMask:     rd_data_o = group_mask_q;
      RegDelin:         rd_data_o = {20'h0, delta_q, 4'h0, alpha_q};
      RegBridgeTimeout: rd_data_o = {16'h0, bridge_timeout_q};
      RegInsertLimit:   rd_data_o = {16'h0, insert_limit_q};
      RegHecErrors:     rd_data_o = {16'h0, hec_errors_q};
      RegCrcErrors:     rd_data_o = {16'h0, crc_errors_q};
      RegInsertDrops:   rd_data_o = {16'h0, insert_drops_q};
      RegNodeStatus: begin
        rd_data_o[1:0]  = delin_state_i;
        rd_data_o[4]    = stalled_i;
        rd_data_o[5]    = inst_reset_i;
        rd_data_o[10:8] = busy_i;
      end
      default: begin
        if (is_record(rd_index, RegRecord)) begin
          rd_data_o[8:0] = rd_record;
        end else if (is_record(rd_index, RegBcastRecord)) begin
          rd_data_o[8:0] = rd_bcast;
        end else begin
          rd_exists_o = 1'b0;
        end
      end
    endcase
  end

  assign rd_writable_o    = is_writable(rd_addr_i);

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign group_mask_o     = group_mask_q;
  assign alpha_o          = alpha_q;
  assign delta_o          = delta_q;
  assign bridge_timeout_o = (bridge_timeout_q == '0) ? 16'd1 : bridge_timeout_q;
  assign insert_limit_o   = insert_limit_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MPSN_ASSERT_KNOWN(a_write_known, wr_valid_i, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_count_events_known, {hec_error_i, crc_error_i, insert_drops_i}, clk_i, rst_ni)
  `MPSN_ASSERT(a_host_index_in_range, rd_exists_o && rd_addr_i[4] |-> rd_host < host_t'(NumHosts),
               clk_i, rst_ni)

endmodule
