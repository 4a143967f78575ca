// =============================================================================
// mpsn_engine_table_props.sv : Tag table proof properties, bound in
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_engine_table_props
  import mpsn_pkg::*;
  import mpsn_engine_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input slot_t     [NumTags-1:0] slot_o,
    input tag_view_t [NumTags-1:0] tag_view_o,
    input logic                    release_valid_i,
    input tag_t                    release_tag_i,
    input logic                    start_valid_o,
    input tag_t                    start_tag_o,
    input logic                    admit_ready_o,
    input tag_t                    admit_tag_o,
    input logic                    evt_valid_i,
    input rx_evt_t                 evt_i
);

  // ===========================================================================
  // Properties of every tag
  // ===========================================================================

  for (genvar t = 0; t < NumTags; t++) begin : g_tag
    logic released;
    logic started;

    assign released = release_valid_i && release_tag_i == tag_t'(t);
    assign started  = start_valid_o && start_tag_o == tag_t'(t);

    `MPSN_ASSERT(p_quarantine_held,
                 slot_o[t].state == SlotQuar && !released |=> slot_o[t].state == SlotQuar, clk_i,
                 rst_ni)
    `MPSN_ASSERT(p_quarantine_unmatched,
                 slot_o[t].state == SlotQuar && !released |=> $stable(slot_o[t].code) &&
                 $stable(slot_o[t].value) && $stable(slot_o[t].has_data), clk_i, rst_ni)
    `MPSN_ASSERT(p_wait_started,
                 slot_o[t].state != SlotWait && !started |=> slot_o[t].state != SlotWait, clk_i,
                 rst_ni)
    `MPSN_ASSERT(p_free_not_waiting, slot_o[t].state == SlotFree |-> tag_view_o[t].state == TagFree,
                 clk_i, rst_ni)
  end

  `MPSN_ASSERT(p_admit_free, admit_ready_o |-> slot_o[admit_tag_o].state == SlotFree, clk_i, rst_ni)

  // ===========================================================================
  // Exercise counts
  // ===========================================================================

  // A run that never releases a quarantined tag leaves the properties above
  // untried, so it fails here. Answers that reach the table for a
  // quarantined tag are counted only, because the receiver drops most of
  // them a cycle earlier.
  int releases = 0;
  int late_answers = 0;

  always_ff @(posedge clk_i) begin
    if (rst_ni && release_valid_i && slot_o[release_tag_i].state == SlotQuar) begin
      releases <= releases + 1;
    end
    if (rst_ni && evt_valid_i && slot_o[evt_i.hdr.tag].state == SlotQuar) begin
      late_answers <= late_answers + 1;
    end
  end

  final begin
    $display("tag table: %0d quarantine releases, %0d answers to quarantined tags", releases,
             late_answers);
    if (releases == 0) begin
      $error("tag table properties not exercised");
    end
  end

endmodule

bind mpsn_engine_table mpsn_engine_table_props u_table_props (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .slot_o         (slot_o),
    .tag_view_o     (tag_view_o),
    .release_valid_i(release_valid_i),
    .release_tag_i  (release_tag_i),
    .start_valid_o  (start_valid_o),
    .start_tag_o    (start_tag_o),
    .admit_ready_o  (admit_ready_o),
    .admit_tag_o    (admit_tag_o),
    .evt_valid_i    (evt_valid_i),
    .evt_i          (evt_i)
);
