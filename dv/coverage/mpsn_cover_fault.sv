// =============================================================================
// mpsn_cover_fault.sv : Test-plan cover points of the fault log
// =============================================================================

module mpsn_cover_fault
  import mpsn_pkg::*;
  import mpsn_fault_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input ring_fault_t [NumRings-1:0]  fault,
    input logic                        stage_lost,
    input logic                        fifo_lost
);

  logic several;

  always_comb begin
    several = 1'b0;
    for (int r = 0; r < NumRings; r++) begin
      if ($countones(fault[r].valid) > 1) begin
        several = 1'b1;
      end
    end
  end

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  c_fault_several_one_ring: cover property (several);
  c_fault_lost_staging_full: cover property (stage_lost);
  c_fault_lost_fifo_full: cover property (fifo_lost);

endmodule

bind mpsn_error_log mpsn_cover_fault u_cover_fault (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .fault     (fault_i),
    .stage_lost(stage_lost != '0),
    .fifo_lost (refused != '0)
);
