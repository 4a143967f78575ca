// =============================================================================
// mpsn_tap_ctrl.sv : IEEE 1149.1 TAP controller and data registers
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_tap_ctrl
  import mpsn_pkg::*;
  import mpsn_tap_pkg::*;
(
    input  logic        tck_i,
    input  logic        trst_ni,
    input  logic        tms_i,
    input  logic        tdi_i,
    output logic        tdo_o,
    output logic        tdo_en_o,
    output logic        capture_o,
    input  tap_status_t status_i,
    output logic        update_o,
    output tap_req_t    update_req_o
);

  // The controller takes trst_ni without a synchronizer, so the first TCK
  // edge after its release is already a state transition as the standard
  // requires. trst_ni must meet recovery to tck_i, as at any TAP.

  // ===========================================================================
  // State machine
  // ===========================================================================

  tap_state_e state_q;
  tap_state_e state_d;

  always_comb begin
    case (state_q)
      TapLogicReset: state_d = tms_i ? TapLogicReset : TapRunIdle;
      TapRunIdle:    state_d = tms_i ? TapSelectDr : TapRunIdle;
      TapSelectDr:   state_d = tms_i ? TapSelectIr : TapCaptureDr;
      TapCaptureDr:  state_d = tms_i ? TapExit1Dr : TapShiftDr;
      TapShiftDr:    state_d = tms_i ? TapExit1Dr : TapShiftDr;
      TapExit1Dr:    state_d = tms_i ? TapUpdateDr : TapPauseDr;
      TapPauseDr:    state_d = tms_i ? TapExit2Dr : TapPauseDr;
      TapExit2Dr:    state_d = tms_i ? TapUpdateDr : TapShiftDr;
      TapUpdateDr:   state_d = tms_i ? TapSelectDr : TapRunIdle;
      TapSelectIr:   state_d = tms_i ? TapLogicReset : TapCaptureIr;
      TapCaptureIr:  state_d = tms_i ? TapExit1Ir : TapShiftIr;
      TapShiftIr:    state_d = tms_i ? TapExit1Ir : TapShiftIr;
      TapExit1Ir:    state_d = tms_i ? TapUpdateIr : TapPauseIr;
      TapPauseIr:    state_d = tms_i ? TapExit2Ir : TapPauseIr;
      TapExit2Ir:    state_d = tms_i ? TapUpdateIr : TapShiftIr;
      TapUpdateIr:   state_d = tms_i ? TapSelectDr : TapRunIdle;
      default:       state_d = TapLogicReset;
    endcase
  end

  always_ff @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      state_q <= TapLogicReset;
    end else begin
      state_q <= state_d;
    end
  end

  // ===========================================================================
  // Instruction register
  // ===========================================================================

  ir_t        ir_shift_q;
  ir_t        ir_q;
  dr_select_e dr_select;

  always_ff @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      ir_shift_q <= '0;
      ir_q       <= IrIdcode;
    end else begin
      case (state_q)
        TapLogicReset: ir_q <= IrIdcode;
        TapCaptureIr:  ir_shift_q <= IrCaptureValue;
        TapShiftIr:    ir_shift_q <= {tdi_i, ir_shift_q[IrW-1:1]};
        TapUpdateIr:   ir_q <= ir_shift_q;
        default:       ;
      endcase
    end
  end

  always_comb begin
    case (ir_q)
      IrIdcode: dr_select = DrIdcode;
      IrPacket: dr_select = DrPacket;
      default:  dr_select = DrBypass;
    endcase
  end

  // ===========================================================================
  // Data registers
  // ===========================================================================

  logic               bypass_q;
  logic [IdcodeW-1:0] idcode_q;
  logic [PacketW-1:0] packet_q;
  logic               capture;
  logic               shift;

  assign capture = (state_q == TapCaptureDr);
  assign shift   = (state_q == TapShiftDr);

  always_ff @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      bypass_q <= 1'b0;
      idcode_q <= '0;
      packet_q <= '0;
    end else begin
      case (dr_select)
        DrIdcode: begin
          if (capture) begin
            idcode_q <= IdcodeValue;
          end else if (shift) begin
            idcode_q <= {tdi_i, idcode_q[IdcodeW-1:1]};
          end
        end
        DrPacket: begin
          if (capture) begin
            packet_q <= status_i;
          end else if (shift) begin
            packet_q <= {tdi_i, packet_q[PacketW-1:1]};
          end
        end
        default: begin
          if (capture) begin
            bypass_q <= 1'b0;
          end else if (shift) begin
            bypass_q <= tdi_i;
          end
        end
      endcase
    end
  end

  // ===========================================================================
  // Store side strobes
  // ===========================================================================

  tap_update_t update_view;
  logic        unused_update;

  assign update_view   = packet_q;
  assign unused_update = ^update_view.reserved;
  assign capture_o     = capture && (dr_select == DrPacket);
  assign update_o      = (state_q == TapUpdateDr) && (dr_select == DrPacket) && update_view.go;
  assign update_req_o  = update_view.req;

  // ===========================================================================
  // Test data out
  // ===========================================================================

  logic tdo_q;
  logic tdo_en_q;
  logic serial_out;

  always_comb begin
    if (state_q == TapShiftIr) begin
      serial_out = ir_shift_q[0];
    end else begin
      case (dr_select)
        DrIdcode: serial_out = idcode_q[0];
        DrPacket: serial_out = packet_q[0];
        default:  serial_out = bypass_q;
      endcase
    end
  end

  always_ff @(negedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      tdo_q    <= 1'b0;
      tdo_en_q <= 1'b0;
    end else begin
      tdo_q    <= serial_out;
      tdo_en_q <= (state_q == TapShiftIr) || (state_q == TapShiftDr);
    end
  end

  assign tdo_o    = tdo_q;
  assign tdo_en_o = tdo_en_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MPSN_ASSERT_KNOWN(a_state_known, state_q, tck_i, trst_ni)
  `MPSN_ASSERT_KNOWN(a_tms_known, tms_i, tck_i, trst_ni)
  `MPSN_ASSERT(a_five_ones_reset, tms_i [* 5] |=> state_q == TapLogicReset, tck_i, trst_ni)
  `MPSN_ASSERT(a_reset_selects_idcode, state_q == TapLogicReset |=> ir_q == IrIdcode, tck_i, trst_ni)
  `MPSN_ASSERT(a_ir_captured, state_q == TapCaptureIr |=> ir_shift_q == IrCaptureValue, tck_i, trst_ni)
  `MPSN_ASSERT(a_update_one_pulse, update_o |=> !update_o, tck_i, trst_ni)
  `MPSN_ASSERT(a_capture_one_pulse, capture_o |=> !capture_o, tck_i, trst_ni)
  `MPSN_ASSERT(a_no_capture_and_update, !(capture_o && update_o), tck_i, trst_ni)
  `MPSN_ASSERT(a_enable_in_shift, tdo_en_o == (state_q inside {TapShiftIr, TapShiftDr}), tck_i, trst_ni)

endmodule
