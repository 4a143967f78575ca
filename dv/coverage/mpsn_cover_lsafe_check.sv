// =============================================================================
// mpsn_cover_lsafe_check.sv : Cover points of the laser sample checker
// =============================================================================

module mpsn_cover_lsafe_check
  import mpsn_lsafe_pkg::*;
#(
    parameter int unsigned NumLasers = 16
) (
    input logic   clk_i,
    input logic   rst_ni,
    input logic   sample_valid,
    input laser_t sample_laser,
    input kind_e  sample_kind,
    input logic   sample_error
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  logic   good;
  logic   good_q;
  laser_t laser_q;
  kind_e  kind_q;

  assign good = sample_valid && !sample_error && (32'(sample_laser) < NumLasers);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      good_q  <= 1'b0;
      laser_q <= '0;
      kind_q  <= KindPower;
    end else begin
      good_q  <= good;
      laser_q <= sample_laser;
      kind_q  <= sample_kind;
    end
  end

  // Two good samples of one laser and kind in consecutive cycles
  c_lsafe_samples_back_to_back :
  cover property (good && good_q && sample_laser == laser_q && sample_kind == kind_q);

endmodule

bind mpsn_lsafe_check mpsn_cover_lsafe_check #(
    .NumLasers(NumLasers)
) u_cover_lsafe_check (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .sample_valid(sample_valid_i),
    .sample_laser(sample_laser_i),
    .sample_kind (sample_kind_i),
    .sample_error(sample_error_i)
);
