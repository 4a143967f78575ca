// =============================================================================
// mpsn_inst_model.sv : instrument registers behind one node
// =============================================================================

module mpsn_inst_model #(
  parameter int Ring = 0,
  parameter int Node = 0
) (
  input  logic        clk_i,
  input  logic        rst_ni,
  input  logic        req_i,
  input  logic        write_i,
  input  logic [14:0] addr_i,
  input  logic [31:0] wdata_i,
  output logic        ack_o,
  output logic [31:0] rdata_o,
  output logic        side_effect_o
);

  timeunit 1ps;
  timeprecision 1ps;

  import mpsn_pkg::*;
  import mpsn_tb_pkg::*;


  // ===========================================================================
  // Model state
  // ===========================================================================

  localparam int AdcDelay    = 40;
  localparam int DacSettle   = 64;
  localparam int MonitorRate = 32;

  logic [31:0] scratch      [InstScratchLen];
  logic [15:0] dac_code     [InstDacCount];
  logic [15:0] dac_out      [InstDacCount];
  int          dac_wait     [InstDacCount];
  logic [3:0]  adc_channel;
  int          adc_busy;
  logic [31:0] adc_data;
  logic [31:0] status;
  logic [15:0] heater;
  real         temperature;
  logic [31:0] monitor;
  int          monitor_count;
  logic [2:0]  tia_gain;
  logic [31:0] hw_count;
  int          idle_cycles;
  int          ack_wait;
  bit          pending;

  function automatic real heater_target(logic [15:0] drive);
    return 250.0 + real'(drive) / 16.0;
  endfunction

  function automatic bit thermal_settled();
    real diff;
    diff = temperature - heater_target(heater);
    return (diff < 0.5) && (diff > -0.5);
  endfunction

  function automatic logic [31:0] adc_sample(logic [3:0] channel);
    if (channel == 0) begin
      return monitor;
    end
    return {16'h0, channel, 12'h000} + {20'h0, dac_out[channel][11:0]};
  endfunction

  function automatic logic [31:0] read_value(logic [14:0] addr);
    if (addr >= InstScratch && addr < InstScratch + InstScratchLen) begin
      return scratch[addr-InstScratch];
    end
    if (addr < InstDacBase + InstDacCount) begin
      return {16'h0, dac_code[addr-InstDacBase]};
    end
    if (addr >= InstDacOutBase && addr < InstDacOutBase + InstDacCount) begin
      return {16'h0, dac_out[addr-InstDacOutBase]};
    end
    case (addr)
      InstAdcCtrl: return {(adc_busy != 0), 27'h0, adc_channel};
      InstAdcData: return adc_data;
      InstStatus:  return status;
      InstHeater:  return {16'h0, heater};
      InstMonitor: return monitor;
      InstThermal: return {31'h0, thermal_settled()};
      InstTiaGain: return {29'h0, tia_gain};
      InstHwCount: return hw_count;
      default:     return 32'h0;
    endcase
  endfunction

  function automatic void apply_write(logic [14:0] addr, logic [31:0] data);
    if (addr >= InstScratch && addr < InstScratch + InstScratchLen) begin
      scratch[addr-InstScratch] = data;
    end else if (addr < InstDacBase + InstDacCount) begin
      dac_code[addr-InstDacBase] = data[15:0];
      dac_wait[addr-InstDacBase] = DacSettle;
    end else begin
      case (addr)
        InstAdcCtrl: begin
          adc_channel = data[3:0];
          adc_busy    = AdcDelay;
        end
        InstHeater:  heater = data[15:0];
        InstTiaGain: tia_gain = data[2:0];
        InstHwCount: hw_count = data;
        default: ;
      endcase
    end
  endfunction

  // ===========================================================================
  // Reset values
  // ===========================================================================

  initial begin
    for (int i = 0; i < InstScratchLen; i++) begin
      scratch[i] = inst_scratch_init(Ring, Node, i);
    end
    for (int i = 0; i < InstDacCount; i++) begin
      dac_code[i] = 16'h0;
      dac_out[i]  = 16'h0;
      dac_wait[i] = 0;
    end
    adc_channel   = 4'h0;
    adc_busy      = 0;
    adc_data      = 32'h0;
    status        = 32'h0;
    heater        = 16'h0;
    temperature   = heater_target(16'h0);
    monitor       = 32'h0;
    monitor_count = 0;
    tia_gain      = 3'h0;
    hw_count      = 32'h0;
    idle_cycles   = 0;
    ack_wait      = 0;
    pending       = 1'b0;
    ack_o         = 1'b0;
    rdata_o       = 32'h0;
    side_effect_o = 1'b0;
  end

  // ===========================================================================
  // Access handshake
  // ===========================================================================

  // Request level, for tests that stop the clock on a raised access
  always @(req_i) begin
    inst_req_high[Ring][Node] = req_i;
  end

  always @(posedge clk_i) begin
    inst_access_t entry;

    // Completion edge
    if (req_i && ack_o) begin
      entry.write       = write_i;
      entry.addr        = addr_i;
      entry.at          = cycle;
      entry.side_effect = 1'b0;
      if (write_i) begin
        entry.prev = read_value(addr_i);
        entry.data = wdata_i;
        apply_write(addr_i, wdata_i);
      end else begin
        entry.prev        = rdata_o;
        entry.data        = rdata_o;
        entry.side_effect = side_effect_o;
        if (addr_i == InstStatus) begin
          status = 32'h0;
        end
      end
      inst_log[Ring][Node].push_back(entry);
      tb_debug($sformatf("inst %0d.%0d %s %04h data %08h", Ring, Node,
                         write_i ? "write" : "read", addr_i, entry.data));
      ack_o         <= 1'b0;
      side_effect_o <= 1'b0;
      pending        = 1'b0;
    end else if (!req_i) begin
      ack_o         <= 1'b0;
      side_effect_o <= 1'b0;
      pending        = 1'b0;
    end else if (!ack_o) begin
      if (!pending) begin
        pending  = 1'b1;
        ack_wait = (inst_ack_delay[Ring][Node] >= 0) ? inst_ack_delay[Ring][Node]
                 : $urandom_range(0, inst_ack_max);
      end
      if (ack_wait == 0) begin
        ack_o         <= 1'b1;
        rdata_o       <= write_i ? 32'h0 : read_value(addr_i);
        side_effect_o <= !write_i && (addr_i == InstStatus);
      end else begin
        ack_wait--;
      end
    end

    // Analog behaviour
    temperature = temperature + (heater_target(heater) - temperature) / 64.0;
    monitor_count++;
    if (monitor_count >= MonitorRate) begin
      monitor_count = 0;
      monitor       = {16'h0, 16'(int'(temperature * 16.0))};
    end
    for (int i = 0; i < InstDacCount; i++) begin
      if (dac_wait[i] > 0) begin
        dac_wait[i]--;
        if (dac_wait[i] == 0) begin
          dac_out[i] = dac_code[i];
          status[1]  = 1'b1;
        end
      end
    end
    if (adc_busy > 0) begin
      adc_busy--;
      if (adc_busy == 0) begin
        adc_data  = adc_sample(adc_channel);
        status[0] = 1'b1;
      end
    end
    if ($urandom_range(0, 999) == 0) begin
      status[$urandom_range(2, 7)] = 1'b1;
    end

    // The counter moves only while the port has been quiet for two cycles,
    // so a compare-and-write of the bridge never races it.
    idle_cycles = (req_i || ack_o) ? 0 : idle_cycles + 1;
    if (hw_count_run && idle_cycles >= 2 && $urandom_range(0, 31) == 0) begin
      hw_count++;
    end
  end

  // ===========================================================================
  // Port assertions
  // ===========================================================================

  property p_hold_stable;
    @(posedge clk_i) disable iff (!rst_ni)
      (req_i && !ack_o) |=> (!rst_ni || (req_i && $stable(write_i) && $stable(addr_i)
                                          && $stable(wdata_i)));
  endproperty

  a_hold_stable: assert property (p_hold_stable)
    else tb_error($sformatf("instrument %0d.%0d request changed before its acknowledge",
                            Ring, Node));

endmodule
