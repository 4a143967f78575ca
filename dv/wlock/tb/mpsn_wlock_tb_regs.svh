// =============================================================================
// mpsn_wlock_tb_regs.svh : Register map and mirror of the testbench
// =============================================================================

// =============================================================================
// Register map of the specification
// =============================================================================

localparam logic [DataW-1:0] IdValue = 32'h574C_0103;

// Profile registers in offset order, reset values and writable bits
localparam logic [DataW-1:0] ProfileReset [9] = '{
  32'h0000_0000, 32'h0000_3200, 32'h4221_0020, 32'h0004_0058, 32'h0003_012C,
  32'h0008_0401, 32'h0008_0040, 32'h01F4_0020, 32'h0000_0803
};
localparam logic [DataW-1:0] ProfileMask [9] = '{
  32'h001F_FFFF, 32'h001F_FFFF, 32'hF77F_FFFF, 32'h00FF_FFFF, 32'h00FF_FFFF,
  32'h00FF_FF0F, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'h0000_FFFF
};

// Channel configuration registers CFG to PARK
localparam logic [DataW-1:0] ConfigReset [5] = '{
  32'h0000_0000, 32'h0000_0000, 32'hFFFF_0000, 32'hFFFF_0000, 32'h0000_0000
};
localparam logic [DataW-1:0] ConfigMask [5] = '{
  32'h0000_0031, 32'h0000_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF
};

localparam int RegGainP  = 0;
localparam int RegGainI  = 1;
localparam int RegDither = 2;
localparam int RegLock   = 3;
localparam int RegUnlock = 4;
localparam int RegLoss   = 5;
localparam int RegMotion = 6;
localparam int RegSweep  = 7;
localparam int RegLimits = 8;

localparam logic [63:0] ChannelMask = (NumChannels == 64) ? '1 : ((64'd1 << NumChannels) - 1);

function automatic logic [ApbAddrW-1:0] window_addr(int c, win_reg_e r);
  return ApbAddrW'(int'(WindowBase) + int'(WindowStride) * c + 4 * int'(r));
endfunction

function automatic logic [ApbAddrW-1:0] profile_addr(int p, int r);
  return ApbAddrW'(int'(ProfileBase) + int'(ProfileStride) * p + 4 * r);
endfunction

function automatic logic [ApbAddrW-1:0] event_addr(int c);
  return ApbAddrW'(int'(EventBase) + 4 * c);
endfunction

// =============================================================================
// Register mirror
// =============================================================================

bit           mirror_run;
bit           mirror_run_known;
int unsigned  mirror_slot_cycles;
int unsigned  mirror_timeout;
logic [3:0]   mirror_event_mask;
logic [63:0]  mirror_irq_enable;
logic [DataW-1:0] mirror_profile [NumProfiles][9];
logic [DataW-1:0] mirror_config  [NumChannels][5];
longint       slot_zero_cycle;
longint       run_stop_cycle;
longint       hold_change_cycle;
longint       locked_change_cycle;
logic [NumChannels-1:0] locked_last;
bit           window_after_reset;

// Profile each channel locks on
int           chan_profile [NumChannels];

function automatic void host_reset();
  mirror_run         = 1'b0;
  mirror_run_known   = 1'b0;
  mirror_slot_cycles = MinSlotCycles;
  mirror_timeout     = 'hFFFF;
  mirror_event_mask  = 4'hF;
  mirror_irq_enable  = '0;
  for (int p = 0; p < NumProfiles; p++) begin
    for (int r = 0; r < 9; r++) begin
      mirror_profile[p][r] = ProfileReset[r];
    end
  end
  for (int c = 0; c < NumChannels; c++) begin
    for (int r = 0; r < 5; r++) begin
      mirror_config[c][r] = ConfigReset[r];
    end
  end
  window_after_reset = 1'b1;
endfunction

function automatic int timeout_in_use();
  int frame;
  int limit;
  frame = NumChannels * int'(mirror_slot_cycles);
  limit = int'(mirror_timeout);
  if (limit < 1) begin
    limit = 1;
  end
  if (limit > frame - 1) begin
    limit = frame - 1;
  end
  return limit;
endfunction

// Falls of locked_o outside reset, for the tests that require a lock to hold,
// and the last rise of each bit
int unsigned lock_drops        [NumChannels];
longint      locked_rise_cycle [NumChannels];

always @(posedge clk_i) begin
  if (locked_o !== locked_last) begin
    locked_change_cycle <= cycle;
  end
  if (!sampled_in_reset()) begin
    for (int c = 0; c < NumChannels; c++) begin
      if (locked_last[c] === 1'b1 && locked_o[c] === 1'b0) begin
        lock_drops[c]++;
      end
      if (locked_last[c] !== 1'b1 && locked_o[c] === 1'b1) begin
        locked_rise_cycle[c] = cycle;
      end
    end
  end
  locked_last <= locked_o;
end

function automatic int unsigned drops_of(int first, int last);
  int unsigned total;
  total = 0;
  for (int c = first; c <= last; c++) begin
    total += lock_drops[c];
  end
  return total;
endfunction

always @(hold_i) begin
  hold_change_cycle = cycle;
end

// =============================================================================
// Access outcome by the specification
// =============================================================================

typedef enum int {
  AreaGlobal,
  AreaProfile,
  AreaEvent,
  AreaWindow,
  AreaNone
} area_e;

function automatic area_e area_of(logic [ApbAddrW-1:0] addr, output int index,
                                  output int offset);
  int a;
  a      = int'(addr);
  index  = 0;
  offset = 0;
  if (a[1:0] != 2'b00) begin
    return AreaNone;
  end
  if (a < 'h100) begin
    offset = a;
    case (a)
      'h000, 'h004, 'h008, 'h00C, 'h010, 'h014, 'h018, 'h020, 'h024, 'h028, 'h02C, 'h030,
      'h034, 'h040, 'h044, 'h048, 'h04C, 'h050, 'h054, 'h058: return AreaGlobal;
      default: return AreaNone;
    endcase
  end
  if (a < 'h200) begin
    index  = (a - 'h100) / 'h40;
    offset = (a % 'h40) / 4;
    return (offset <= RegLimits) ? AreaProfile : AreaNone;
  end
  if (a < 'h300) begin
    index = (a - 'h200) / 4;
    return (index < NumChannels) ? AreaEvent : AreaNone;
  end
  if (a < 'h400) begin
    return AreaNone;
  end
  index  = (a - 'h400) / 'h40;
  offset = (a % 'h40) / 4;
  return (index < NumChannels) ? AreaWindow : AreaNone;
endfunction

function automatic bit refused(bit write, logic [ApbAddrW-1:0] addr, logic [DataW-1:0] data,
                               logic [3:0] strb);
  area_e area;
  int    index;
  int    offset;
  area = area_of(addr, index, offset);
  if (area == AreaNone) begin
    return 1'b1;
  end
  if (!write) begin
    return 1'b0;
  end
  if (strb != 4'hF) begin
    return 1'b1;
  end
  case (area)
    AreaGlobal: begin
      if (offset inside {'h000, 'h004, 'h020, 'h024, 'h030, 'h034}) begin
        return 1'b1;
      end
      if (offset inside {'h00C, 'h010} && mirror_run) begin
        return 1'b1;
      end
    end
    AreaProfile: begin
      if (offset == RegDither && (data[22:20] > MaxKLog2 || data[26:24] > MaxNLog2)) begin
        return 1'b1;
      end
      if (offset == RegMotion && data[31:16] == 16'h0) begin
        return 1'b1;
      end
      if (offset == RegSweep && data[15:0] == 16'h0) begin
        return 1'b1;
      end
    end
    AreaWindow: begin
      if (offset >= int'(WinStatus)) begin
        return 1'b1;
      end
      if (offset == int'(WinCommand) && (data[2:0] == 3'd0 || data[2:0] == 3'd7)) begin
        return 1'b1;
      end
    end
    default: ;
  endcase
  return 1'b0;
endfunction

// Read value that the mirror predicts, with the bits it predicts
function automatic bit mirror_value(logic [ApbAddrW-1:0] addr, output logic [DataW-1:0] value,
                                    output logic [DataW-1:0] mask);
  area_e area;
  int    index;
  int    offset;
  area  = area_of(addr, index, offset);
  value = '0;
  mask  = '1;
  case (area)
    AreaGlobal: begin
      case (offset)
        'h000: value = IdValue;
        'h004: value = DataW'((AdcW << 8) | NumChannels);
        'h008: value = DataW'(mirror_run);
        'h00C: value = DataW'(mirror_slot_cycles);
        'h010: value = DataW'(timeout_in_use());
        'h014: begin
          // Only the bits that are settled can be predicted
          mask = 32'hFFFF_F8F8;
          if (cycle > reset_end_cycle + NumChannels + 4) begin
            mask[10]  = 1'b1;
            value[10] = 1'b1;
          end
          if (cycle > hold_change_cycle + 4) begin
            mask[8]  = 1'b1;
            value[8] = hold_i;
          end
        end
        'h018: value = DataW'(mirror_event_mask);
        'h028: value = mirror_irq_enable[31:0] & ChannelMask[31:0];
        'h02C: value = mirror_irq_enable[63:32] & ChannelMask[63:32];
        'h020, 'h024: mask = (offset == 'h020) ? ~ChannelMask[31:0] : ~ChannelMask[63:32];
        'h030, 'h034: begin
          logic [63:0] locked;
          locked = 64'(locked_o);
          if (cycle > locked_change_cycle + 4) begin
            value = (offset == 'h030) ? locked[31:0] : locked[63:32];
          end else begin
            mask = (offset == 'h030) ? ~ChannelMask[31:0] : ~ChannelMask[63:32];
          end
        end
        default: return 1'b0;
      endcase
      return 1'b1;
    end
    AreaProfile: begin
      value = mirror_profile[index][offset];
      return 1'b1;
    end
    AreaEvent: begin
      mask = 32'hFFFF_FFF0;
      return 1'b1;
    end
    AreaWindow: begin
      if (offset < int'(WinCommand)) begin
        value = mirror_config[index][offset];
        return 1'b1;
      end
      if (offset == int'(WinCommand)) begin
        return 1'b1;
      end
      return 1'b0;
    end
    default: return 1'b0;
  endcase
endfunction

function automatic void mirror_write(logic [ApbAddrW-1:0] addr, logic [DataW-1:0] data,
                                     longint access_cycle);
  area_e area;
  int    index;
  int    offset;
  area = area_of(addr, index, offset);
  case (area)
    AreaGlobal: begin
      case (offset)
        'h008: begin
          if (data[0] && !mirror_run) begin
            slot_zero_cycle = access_cycle + 2;
          end
          if (!data[0] && mirror_run) begin
            run_stop_cycle = access_cycle;
          end
          mirror_run       = data[0];
          mirror_run_known = 1'b1;
        end
        'h00C: mirror_slot_cycles = (data[15:0] < MinSlotCycles) ? MinSlotCycles : data[15:0];
        'h010: mirror_timeout = data[15:0];
        'h018: mirror_event_mask = data[3:0];
        'h028: mirror_irq_enable[31:0] = data;
        'h02C: mirror_irq_enable[63:32] = data;
        default: ;
      endcase
    end
    AreaProfile: mirror_profile[index][offset] = data & ProfileMask[offset];
    AreaWindow: begin
      if (offset < int'(WinCommand)) begin
        mirror_config[index][offset] = data & ConfigMask[offset];
      end
    end
    default: ;
  endcase
endfunction
