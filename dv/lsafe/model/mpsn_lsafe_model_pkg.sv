// =============================================================================
// mpsn_lsafe_model_pkg.sv : Laser safety monitor reference model
// =============================================================================

package mpsn_lsafe_model_pkg;

  import mpsn_lsafe_pkg::*;

  // ===========================================================================
  // Inputs and outputs of one clk_i edge
  // ===========================================================================

  // Inputs as sampled at the edge, and what the asynchronous inputs did in
  // the cycle that the edge ends
  typedef struct {
    bit                  rst_n;
    bit                  rst_pulse;
    bit                  psel;
    bit                  penable;
    bit                  pwrite;
    logic [ApbAddrW-1:0] paddr;
    logic [DataW-1:0]    pwdata;
    logic [3:0]          pstrb;
    bit                  sample_valid;
    logic [LaserW-1:0]   sample_laser;
    bit                  sample_kind;
    logic [SampleW-1:0]  sample_data;
    bit                  sample_error;
    logic [63:0]         trip_low_seen;
    logic [63:0]         trip_low_now;
    bit                  ilk_open_seen;
    bit                  ilk_open_now;
  } model_in_t;

  // Outputs expected in the cycle that the edge ends
  typedef struct {
    logic [63:0]      laser_en;
    bit               fault;
    bit               irq;
    bit               in_reset;
    bit               access;
    bit               pready;
    bit               done;
    bit               write;
    bit               pslverr;
    logic [DataW-1:0] prdata;
  } model_out_t;

  // ===========================================================================
  // State
  // ===========================================================================

  typedef struct packed {
    state_e                     state;
    causes_t                    causes;
    settle_t                    settle;
    logic [NumLimits-1:0][15:0] limit;
    logic [NumLimits-1:0]       flip;
    logic [1:0]                 scope;
    group_t                     group;
    logic                       consistent;
    logic                       parity_fail;
    logic                       recompute;
    logic                       cons_prev;
    logic                       fail_prev;
    sample_t                    last_power;
    sample_t                    last_current;
    run_t                       run_op;
    run_t                       run_oc;
    run_t                       run_up;
    logic                       seen;
    logic                       armed;
    logic                       fault_event;
    logic                       warn_event;
    logic                       catcher;
    logic                       sync1;
    logic                       sync2;
  } laser_state_t;

  // Sample after edge 1, edge 2 and edge 3
  typedef struct packed {
    logic    valid;
    laser_t  laser;
    logic    kind;
    sample_t data;
    logic    error;
    logic    drop;
  } stage1_t;

  typedef struct packed {
    logic                       valid;
    laser_t                     laser;
    logic                       kind;
    sample_t                    data;
    logic [NumLimits-1:0][15:0] limit;
  } stage2_t;

  typedef struct packed {
    logic    valid;
    laser_t  laser;
    logic    kind;
    sample_t data;
    logic    op_hit;
    logic    oc_hit;
    logic    up_hit;
    logic    warn;
  } stage3_t;

  // First-fault candidate on its way to the record
  typedef struct packed {
    logic    valid;
    word_t   fault;
    sample_t sample;
    stamp_t  stamp;
  } first_t;

  typedef struct {
    laser_state_t las[MaxLasers];
    int           reset_edges;
    logic         lock;
    run_t         trip_count;
    run_t         low_count;
    timeout_t     timeout;
    settle_t      settle;
    limit_cnt_t   clk_limit;
    limit_cnt_t   ref_limit;
    globals_t     gbits;
    logic [3:0]   events;
    logic [5:0]   irq_enable;
    word_t        first_fault;
    sample_t      first_sample;
    stamp_t       first_time;
    stamp_t       stamp;
    counter_t     fault_count;
    counter_t     warn_count;
    counter_t     error_count;
    counter_t     drop_count;
    logic         fault_q;
    logic         irq_q;
    int           period_count;
    int           tick_count;
    logic         ilk_catcher;
    logic         ilk_sync1;
    logic         ilk_sync2;
    logic         apb_armed;
    word_t        rdata_q;
    stage1_t      s1;
    stage2_t      s2;
    stage3_t      s3;
    first_t       first_a;
    first_t       first_b;
    int           entries_a;
    int           entries_b;
    logic [63:0]  entered_q;
    logic [63:0]  warned_q;
    logic [2:0]   rose_q;
    int           scan_read;
    int           scan_last;
  } model_state_t;

  // ===========================================================================
  // Model
  // ===========================================================================

  class lsafe_model;

    int unsigned  num_lasers;
    int unsigned  adc_w;
    int unsigned  tick_cycles;
    model_state_t st;

    // Causes latched anew, by cause bit, for the test summary
    longint       cause_counts[NumCauses];

    function new(int unsigned num_lasers, int unsigned adc_w, int unsigned tick_cycles);
      this.num_lasers  = num_lasers;
      this.adc_w       = adc_w;
      this.tick_cycles = tick_cycles;
      reset_state();
      st.reset_edges = 0;
      for (int k = 0; k < MaxLasers; k++) begin
        st.las[k].catcher = 1'b0;
      end
      st.ilk_catcher = 1'b0;
    endfunction

    // =========================================================================
    // Helpers
    // =========================================================================

    function logic [15:0] limit_mask();
      return 16'((32'd1 << adc_w) - 1);
    endfunction

    function bit running(state_e state);
      return state == StateStarting || state == StateOn;
    endfunction

    function int count_of(int unsigned field);
      return (field == 0) ? 1 : int'(field);
    endfunction

    function run_t run_inc(run_t run);
      return (run == 8'hFF) ? run : run + 8'd1;
    endfunction

    function counter_t counter_add(counter_t value, int unsigned amount);
      int unsigned total;
      total = int'(value) + amount;
      return (total > 32'hFFFF) ? 16'hFFFF : counter_t'(total);
    endfunction

    // A command with no effect in the laser's state leaves the tick to act
    function bit command_acts(state_e state, logic [2:0] code);
      case (code)
        CmdEnable:  return state == StateOff;
        CmdDisable: return running(state);
        CmdClear:   return state == StateFault;
        default:    return 1'b0;
      endcase
    endfunction

    function bit consistent_of(logic [NumLimits-1:0][15:0] limit);
      return limit[LimitLow] < limit[LimitWarn] && limit[LimitWarn] <= limit[LimitTrip];
    endfunction

    // A laser is held while a hold source of scope GROUP has its group, or
    // one of scope ALL exists
    function void held_lasers(output logic [63:0] held);
      logic [NumGroups-1:0] group_held;
      bit                   all_held;
      group_held = '0;
      all_held   = 1'b0;
      for (int k = 0; k < num_lasers; k++) begin
        if (st.las[k].state == StateFault && st.las[k].causes != '0 && !st.las[k].causes.group) begin
          if (st.las[k].scope == ScopeGroup) group_held[st.las[k].group] = 1'b1;
          if (st.las[k].scope == ScopeAll) all_held = 1'b1;
        end
      end
      held = '0;
      for (int k = 0; k < num_lasers; k++) begin
        held[k] = all_held || group_held[st.las[k].group];
      end
    endfunction

    function bit held_one(int k);
      logic [63:0] held;
      held_lasers(held);
      return held[k];
    endfunction

    // =========================================================================
    // Reset
    // =========================================================================

    function void reset_state();
      for (int k = 0; k < MaxLasers; k++) begin
        laser_state_t las;
        las.state        = StateOff;
        las.causes       = '0;
        las.settle       = '0;
        for (int l = 0; l < NumLimits; l++) las.limit[l] = limit_mask();
        las.flip         = '0;
        las.scope        = '0;
        las.group        = '0;
        las.consistent   = 1'b0;
        las.parity_fail  = 1'b0;
        las.recompute    = 1'b0;
        las.cons_prev    = 1'b0;
        las.fail_prev    = 1'b0;
        las.last_power   = '0;
        las.last_current = '0;
        las.run_op       = '0;
        las.run_oc       = '0;
        las.run_up       = '0;
        las.seen         = 1'b0;
        las.armed        = 1'b0;
        las.fault_event  = 1'b0;
        las.warn_event   = 1'b0;
        las.catcher      = st.las[k].catcher;
        las.sync1        = 1'b0;
        las.sync2        = 1'b0;
        st.las[k]        = las;
      end
      st.lock          = 1'b0;
      st.trip_count    = TripCountReset;
      st.low_count     = LowCountReset;
      st.timeout       = SampleTimeoutReset;
      st.settle        = SettleReset;
      st.clk_limit     = ClkLimitReset;
      st.ref_limit     = RefLimitReset;
      st.gbits         = '0;
      st.events        = '0;
      st.irq_enable    = '0;
      st.first_fault   = '0;
      st.first_sample  = '0;
      st.first_time    = '0;
      st.stamp         = '0;
      st.fault_count   = '0;
      st.warn_count    = '0;
      st.error_count   = '0;
      st.drop_count    = '0;
      st.fault_q       = 1'b0;
      st.irq_q         = 1'b0;
      st.period_count  = 0;
      st.tick_count    = 0;
      st.ilk_sync1     = 1'b0;
      st.ilk_sync2     = 1'b0;
      st.apb_armed     = 1'b0;
      st.rdata_q       = '0;
      st.s1            = '0;
      st.s2            = '0;
      st.s3            = '0;
      st.first_a       = '0;
      st.first_b       = '0;
      st.entries_a     = 0;
      st.entries_b     = 0;
      st.entered_q     = '0;
      st.warned_q      = '0;
      st.rose_q        = '0;
      st.scan_read     = 0;
      st.scan_last     = -1;
    endfunction

    function bit in_reset();
      return st.reset_edges < 3;
    endfunction

    // =========================================================================
    // Register reads
    // =========================================================================

    // 0 mapped, 1 unmapped or unaligned or past the last laser
    function bit address_error(logic [ApbAddrW-1:0] addr);
      if (addr[1:0] != 2'b00) return 1'b1;
      if (addr >= WindowBase) return ((addr - WindowBase) / WindowStride) >= num_lasers;
      return !(addr inside {AddrId, AddrParams, AddrLock, AddrTripCount, AddrLowCount,
                            AddrSampleTimeout, AddrSettle, AddrClkLimit, AddrRefLimit,
                            AddrGlobalFault, AddrGlobalCmd, AddrEvents, AddrIrqEnable,
                            AddrIrqPending, AddrFaultEventsLo, AddrFaultEventsHi,
                            AddrWarnEventsLo, AddrWarnEventsHi, AddrFirstFault, AddrFirstSample,
                            AddrFirstTime, AddrTimestamp, AddrFaultCount, AddrWarnCount,
                            AddrErrorCount, AddrDropCount});
    endfunction

    function logic [63:0] fault_events();
      logic [63:0] bits;
      bits = '0;
      for (int k = 0; k < num_lasers; k++) bits[k] = st.las[k].fault_event;
      return bits;
    endfunction

    function logic [63:0] warn_events();
      logic [63:0] bits;
      bits = '0;
      for (int k = 0; k < num_lasers; k++) bits[k] = st.las[k].warn_event;
      return bits;
    endfunction

    function logic [5:0] irq_pending();
      logic [5:0] pending;
      pending[3:0] = st.events & st.irq_enable[3:0];
      pending[4]   = (fault_events() != '0) && st.irq_enable[IrqFault];
      pending[5]   = (warn_events() != '0) && st.irq_enable[IrqWarn];
      return pending;
    endfunction

    function word_t status_word(int k);
      word_t word;
      word        = '0;
      word[1:0]   = st.las[k].state;
      word[4]     = held_one(k);
      word[5]     = st.las[k].consistent;
      word[6]     = st.las[k].parity_fail;
      word[7]     = st.las[k].sync2;
      word[24:16] = st.las[k].causes;
      return word;
    endfunction

    function word_t read_value(logic [ApbAddrW-1:0] addr);
      logic [63:0] bits;
      int          k;
      if (address_error(addr)) return '0;
      if (addr >= WindowBase) begin
        k = (addr - WindowBase) / WindowStride;
        case (win_reg_e'(addr[4:2]))
          WinPowerTrip:  return word_t'(st.las[k].limit[LimitTrip]);
          WinPowerWarn:  return word_t'(st.las[k].limit[LimitWarn]);
          WinPowerLow:   return word_t'(st.las[k].limit[LimitLow]);
          WinCurrentMax: return word_t'(st.las[k].limit[LimitCurrent]);
          WinConfig:     return word_t'({st.las[k].group, 2'b00, st.las[k].scope});
          WinStatus:     return status_word(k);
          WinSamples:    return {st.las[k].last_current, st.las[k].last_power};
          default:       return '0;
        endcase
      end
      case (addr)
        AddrId:            return {BlockId, ReleaseMajor, ReleaseMinor};
        AddrParams:        return word_t'({5'(adc_w), 1'b0, 7'(num_lasers)});
        AddrLock:          return word_t'(st.lock);
        AddrTripCount:     return word_t'(st.trip_count);
        AddrLowCount:      return word_t'(st.low_count);
        AddrSampleTimeout: return word_t'(st.timeout);
        AddrSettle:        return word_t'(st.settle);
        AddrClkLimit:      return word_t'(st.clk_limit);
        AddrRefLimit:      return word_t'(st.ref_limit);
        AddrGlobalFault:   return word_t'({3'b000, st.ilk_sync2, 5'b0, st.gbits});
        AddrEvents:        return word_t'(st.events);
        AddrIrqEnable:     return word_t'(st.irq_enable);
        AddrIrqPending:    return word_t'(irq_pending());
        AddrFaultEventsLo: begin bits = fault_events(); return bits[31:0]; end
        AddrFaultEventsHi: begin bits = fault_events(); return bits[63:32]; end
        AddrWarnEventsLo:  begin bits = warn_events(); return bits[31:0]; end
        AddrWarnEventsHi:  begin bits = warn_events(); return bits[63:32]; end
        AddrFirstFault:    return st.first_fault;
        AddrFirstSample:   return word_t'(st.first_sample);
        AddrFirstTime:     return st.first_time;
        AddrTimestamp:     return st.stamp;
        AddrFaultCount:    return word_t'(st.fault_count);
        AddrWarnCount:     return word_t'(st.warn_count);
        AddrErrorCount:    return word_t'(st.error_count);
        AddrDropCount:     return word_t'(st.drop_count);
        default:           return '0;
      endcase
    endfunction

    // =========================================================================
    // Write decisions, from the registered state of the access cycle
    // =========================================================================

    function bit command_refused(int k, logic [2:0] code);
      case (code)
        CmdEnable:  return !st.lock || st.las[k].state == StateFault || st.gbits != '0 ||
                           held_one(k) || !st.las[k].consistent;
        CmdDisable: return 1'b0;
        CmdClear:   return !st.lock || st.las[k].sync2 || st.las[k].parity_fail ||
                           (st.las[k].causes.group && held_one(k));
        CmdTest:    return !st.lock;
        CmdInject:  return !st.lock;
        default:    return 1'b1;
      endcase
    endfunction

    function bit global_live();
      return st.ilk_sync2;
    endfunction

    function bit write_error(logic [ApbAddrW-1:0] addr, word_t data, logic [3:0] strb);
      int k;
      if (address_error(addr) || strb != 4'hF) return 1'b1;
      if (addr >= WindowBase) begin
        k = (addr - WindowBase) / WindowStride;
        case (win_reg_e'(addr[4:2]))
          WinPowerTrip, WinPowerWarn, WinPowerLow, WinCurrentMax:
            return !st.lock || running(st.las[k].state);
          WinConfig:
            return !st.lock || running(st.las[k].state) || data[1:0] == 2'd3;
          WinCommand:
            return command_refused(k, data[2:0]);
          default:
            return 1'b1;
        endcase
      end
      case (addr)
        AddrLock, AddrEvents, AddrIrqEnable, AddrFaultEventsLo, AddrFaultEventsHi,
        AddrWarnEventsLo, AddrWarnEventsHi, AddrFaultCount, AddrWarnCount, AddrErrorCount,
        AddrDropCount:
          return 1'b0;
        AddrTripCount, AddrLowCount, AddrSampleTimeout, AddrSettle, AddrClkLimit, AddrRefLimit:
          return !st.lock;
        AddrGlobalCmd:
          return !st.lock || (data[0] && global_live());
        default:
          return 1'b1;
      endcase
    endfunction

    // =========================================================================
    // Outputs of the cycle that the next edge ends
    // =========================================================================

    function void outputs(model_in_t in, output model_out_t out);
      bit reset_now;
      reset_now    = !in.rst_n || in.rst_pulse || in_reset();
      out.in_reset = reset_now;
      out.laser_en = '0;
      if (!reset_now) begin
        for (int k = 0; k < num_lasers; k++) begin
          out.laser_en[k] = st.las[k].state[0] && !st.las[k].catcher && !in.trip_low_seen[k] &&
                            !st.ilk_catcher && !in.ilk_open_seen;
        end
      end
      out.fault   = !reset_now && st.fault_q;
      out.irq     = !reset_now && st.irq_q;
      out.access  = in.psel && in.penable;
      out.pready  = !reset_now && st.apb_armed;
      out.done    = out.access && out.pready;
      out.write   = in.pwrite;
      out.pslverr = 1'b0;
      out.prdata  = '0;
      if (out.done) begin
        if (in.pwrite) begin
          out.pslverr = write_error(in.paddr, in.pwdata, in.pstrb);
        end else begin
          out.pslverr = address_error(in.paddr);
          out.prdata  = out.pslverr ? '0 : st.rdata_q;
        end
      end
    endfunction

    // =========================================================================
    // Next state at the edge
    // =========================================================================

    function void advance(model_in_t in);
      model_state_t n;
      logic [63:0]  held;
      logic [63:0]  fail_now;
      logic [63:0]  cons_now;
      logic [63:0]  entered;
      logic [63:0]  warned;
      logic [2:0]   rose;
      bit           done;
      bit           wr;
      bit           wr_ok;
      bit           capture;
      bit           period_end;
      bit           tick;
      bit           ilk_rise;
      bit           clear_global;
      int           cmd_laser;
      logic [2:0]   cmd_code;
      logic [1:0]   inject_limit;
      int           win_laser;
      win_reg_e     win_reg;
      word_t        wdata;
      int           entries;
      first_t       first;

      // Reset and the three edges of the reset synchronizer
      if (!in.rst_n || in.rst_pulse) begin
        reset_state();
        for (int k = 0; k < MaxLasers; k++) st.las[k].catcher = in.trip_low_now[k];
        st.ilk_catcher = in.ilk_open_now;
        st.reset_edges = in.rst_n ? 1 : 0;
        return;
      end
      if (in_reset()) begin
        for (int k = 0; k < MaxLasers; k++) st.las[k].catcher = in.trip_low_now[k];
        st.ilk_catcher = in.ilk_open_now;
        st.reset_edges++;
        return;
      end

      n = st;
      held_lasers(held);

      // APB slave: read data captured in the first selected cycle
      done          = in.psel && in.penable && st.apb_armed;
      capture       = in.psel && !st.apb_armed;
      n.apb_armed   = in.psel && !done;
      if (capture) n.rdata_q = read_value(in.paddr);
      wr            = done && in.pwrite;
      wr_ok         = wr && !write_error(in.paddr, in.pwdata, in.pstrb);
      wdata         = in.pwdata;
      win_laser     = -1;
      win_reg       = WinPowerTrip;
      if (in.paddr >= WindowBase) begin
        win_laser = (in.paddr - WindowBase) / WindowStride;
        win_reg   = win_reg_e'(in.paddr[4:2]);
      end
      cmd_laser     = -1;
      cmd_code      = CmdNone;
      inject_limit  = wdata[5:4];
      if (wr_ok && win_laser >= 0 && win_reg == WinCommand) begin
        cmd_laser = win_laser;
        cmd_code  = wdata[2:0];
      end
      clear_global = wr_ok && in.paddr == AddrGlobalCmd && wdata[0];

      // Shared timers
      period_end     = st.period_count + 1 >= count_of(st.timeout);
      n.period_count = period_end ? 0 : st.period_count + 1;
      tick           = st.tick_count + 1 >= int'(tick_cycles);
      n.tick_count   = tick ? 0 : st.tick_count + 1;
      n.stamp        = st.stamp + 1;

      // Interlock catcher and global INTERLOCK
      ilk_rise      = st.ilk_sync2 && !st.gbits.interlock;
      n.ilk_sync1   = st.ilk_catcher || in.ilk_open_seen;
      n.ilk_sync2   = st.ilk_sync1;
      n.ilk_catcher = (st.ilk_sync2 && st.gbits.interlock && !in.ilk_open_now) ? 1'b0 :
                      (st.ilk_catcher || in.ilk_open_seen);
      if (ilk_rise) n.gbits.interlock = 1'b1;
      if (clear_global) begin
        n.gbits.interlock = 1'b0;
        n.gbits.ref_clock = 1'b0;
      end
      rose = {1'b0, 1'b0, ilk_rise};

      // Lasers
      entered = '0;
      warned  = '0;
      entries = 0;
      first   = '0;
      if (ilk_rise) begin
        first.valid       = 1'b1;
        first.fault[8]    = 1'b1;
        first.fault[15:12] = CauseInterlock;
        first.stamp       = st.stamp;
      end
      for (int k = 0; k < num_lasers; k++) begin
        laser_state_t l;
        laser_state_t m;
        causes_t      add;
        causes_t      fresh;
        bit           sample_here;
        bit           enable_k;
        bit           disable_k;
        bit           clear_k;
        l           = st.las[k];
        m           = l;
        sample_here = st.s3.valid && st.s3.laser == k;
        enable_k    = cmd_laser == k && cmd_code == CmdEnable;
        disable_k   = cmd_laser == k && cmd_code == CmdDisable;
        clear_k     = cmd_laser == k && cmd_code == CmdClear && l.state == StateFault;

        add              = '0;
        add.over_power   = sample_here && st.s3.op_hit;
        add.over_current = sample_here && st.s3.oc_hit;
        add.trip         = l.sync2;
        add.no_sample    = period_end && l.armed && !l.seen && running(l.state);
        add.config_fault = l.parity_fail;
        add.test         = cmd_laser == k && cmd_code == CmdTest;
        add.group        = held[k] && running(l.state);
        add.global_fault = ilk_rise && (l.state != StateOff || enable_k);
        if (sample_here && st.s3.up_hit && l.state == StateOn && add == '0 && !disable_k) begin
          add.under_power = 1'b1;
        end

        if (add != '0) begin
          fresh    = clear_k ? add : (add & ~l.causes);
          for (int b = 0; b < NumCauses; b++) if (fresh[b]) cause_counts[b]++;
          m.causes = (clear_k ? causes_t'('0) : l.causes) | add;
          m.state  = StateFault;
          if (l.state != StateFault || clear_k) begin
            entered[k] = 1'b1;
            entries++;
          end
          if (fresh != '0 && !first.valid) begin
            first.valid = 1'b1;
            first.stamp = st.stamp;
            first.fault[5:0] = 6'(k);
            for (int b = NumCauses - 1; b >= 0; b--) begin
              if (fresh[b]) first.fault[15:12] = 4'(b);
            end
            if (first.fault[15:12] <= CauseUnderPower) begin
              first.fault[16] = 1'b1;
              first.sample    = st.s3.data;
            end
          end
        end else if (cmd_laser == k && command_acts(l.state, cmd_code)) begin
          case (cmd_code)
            CmdEnable:  if (l.state == StateOff) begin
                          m.state  = StateStarting;
                          m.settle = st.settle;
                        end
            CmdDisable: if (running(l.state)) m.state = StateOff;
            CmdClear:   if (l.state == StateFault) begin
                          m.state  = StateOff;
                          m.causes = '0;
                        end
            default:    ;
          endcase
        end else if (tick && l.state == StateStarting) begin
          if (l.settle == 0) m.state = StateOn;
          else m.settle = l.settle - 1'b1;
        end
        if (cmd_laser == k && cmd_code == CmdInject) begin
          m.flip[inject_limit] = ~l.flip[inject_limit];
        end

        // Sample timeout flags
        if (period_end) begin
          m.seen  = sample_here && st.s3.kind == KindPower;
          m.armed = running(l.state) && add == '0;
        end else if (sample_here && st.s3.kind == KindPower) begin
          m.seen = 1'b1;
        end
        if (!running(m.state)) m.armed = 1'b0;

        // Warning
        if (sample_here && st.s3.kind == KindPower && st.s3.warn && running(l.state)) begin
          warned[k] = 1'b1;
        end

        // Trip catcher and its synchronizer
        m.sync1   = l.catcher || in.trip_low_seen[k];
        m.sync2   = l.sync1;
        m.catcher = (l.sync2 && l.causes.trip && !in.trip_low_now[k]) ? 1'b0 :
                    (l.catcher || in.trip_low_seen[k]);

        // Under-power run cleared in every cycle that is not ON
        if (l.state != StateOn) m.run_up = '0;

        n.las[k] = m;
      end

      // Edge 3: compare, runs and last samples
      n.s3 = '0;
      if (st.s2.valid) begin
        laser_state_t m;
        int           k;
        bit           on;
        k  = st.s2.laser;
        m  = n.las[k];
        on = st.las[k].state == StateOn;
        n.s3.valid = 1'b1;
        n.s3.laser = st.s2.laser;
        n.s3.kind  = st.s2.kind;
        n.s3.data  = st.s2.data;
        if (st.s2.kind == KindPower) begin
          bit above;
          bit below;
          above        = st.s2.data > st.s2.limit[LimitTrip];
          below        = st.s2.data < st.s2.limit[LimitLow];
          m.run_op     = above ? run_inc(st.las[k].run_op) : '0;
          m.run_up     = (on && below) ? run_inc(st.las[k].run_up) : '0;
          n.s3.op_hit  = above && m.run_op >= count_of(st.trip_count);
          n.s3.up_hit  = on && below && m.run_up >= count_of(st.low_count);
          n.s3.warn    = st.s2.data > st.s2.limit[LimitWarn];
          m.last_power = st.s2.data;
        end else begin
          bit above;
          above          = st.s2.data > st.s2.limit[LimitCurrent];
          m.run_oc       = above ? run_inc(st.las[k].run_oc) : '0;
          n.s3.oc_hit    = above && m.run_oc >= count_of(st.trip_count);
          m.last_current = st.s2.data;
        end
        n.las[k] = m;
      end

      // Edge 2: limits of the cycle after the port cycle, counters
      n.s2 = '0;
      if (st.s1.valid) begin
        if (st.s1.drop) begin
          n.drop_count = counter_add(st.drop_count, 1);
        end else if (st.s1.error) begin
          n.error_count = counter_add(st.error_count, 1);
        end else begin
          n.s2.valid = 1'b1;
          n.s2.laser = st.s1.laser;
          n.s2.kind  = st.s1.kind;
          n.s2.data  = st.s1.data;
          n.s2.limit = st.las[st.s1.laser].limit;
        end
      end

      // Edge 1: capture
      n.s1 = '0;
      if (in.sample_valid) begin
        n.s1.valid = 1'b1;
        n.s1.laser = in.sample_laser;
        n.s1.kind  = in.sample_kind;
        n.s1.data  = in.sample_data & limit_mask();
        n.s1.error = in.sample_error;
        n.s1.drop  = in.sample_laser >= num_lasers;
      end

      // Consistency and parity flags: a write recomputes its laser, the scan
      // updates one laser an edge with the values that it read a cycle earlier
      for (int k = 0; k < num_lasers; k++) begin
        fail_now[k] = st.las[k].flip != '0;
        cons_now[k] = consistent_of(st.las[k].limit);
      end
      scan_visit(n, fail_now, cons_now);

      // Register writes
      if (wr_ok) begin
        if (win_laser >= 0) begin
          laser_state_t m;
          m = n.las[win_laser];
          case (win_reg)
            WinPowerTrip, WinPowerWarn, WinPowerLow, WinCurrentMax: begin
              m.limit[win_reg]  = wdata[15:0] & limit_mask();
              m.flip[win_reg]   = 1'b0;
              m.recompute       = 1'b1;
            end
            WinConfig: begin
              m.scope = wdata[1:0];
              m.group = wdata[7:4];
            end
            default: ;
          endcase
          n.las[win_laser] = m;
        end else begin
          case (in.paddr)
            AddrLock:          n.lock        = wdata == KeyValue;
            AddrTripCount:     n.trip_count  = wdata[7:0];
            AddrLowCount:      n.low_count   = wdata[7:0];
            AddrSampleTimeout: n.timeout     = wdata[23:0];
            AddrSettle:        n.settle      = wdata[15:0];
            AddrClkLimit:      n.clk_limit   = wdata[15:0];
            AddrRefLimit:      n.ref_limit   = wdata[15:0];
            AddrEvents:        n.events      = st.events & ~wdata[3:0];
            AddrIrqEnable:     n.irq_enable  = wdata[5:0];
            AddrFaultEventsLo, AddrFaultEventsHi, AddrWarnEventsLo, AddrWarnEventsHi: begin
              for (int k = 0; k < num_lasers; k++) begin
                bit hit;
                hit = (k < 32) ? (in.paddr inside {AddrFaultEventsLo, AddrWarnEventsLo}) && wdata[k] :
                                 (in.paddr inside {AddrFaultEventsHi, AddrWarnEventsHi}) &&
                                 wdata[k-32];
                if (hit && in.paddr inside {AddrFaultEventsLo, AddrFaultEventsHi}) begin
                  n.las[k].fault_event = 1'b0;
                end
                if (hit && in.paddr inside {AddrWarnEventsLo, AddrWarnEventsHi}) begin
                  n.las[k].warn_event = 1'b0;
                end
              end
            end
            AddrFaultCount:    n.fault_count = '0;
            AddrWarnCount:     n.warn_count  = '0;
            AddrErrorCount:    n.error_count = '0;
            AddrDropCount:     n.drop_count  = '0;
            default: ;
          endcase
        end
      end

      // Events and counts of the previous edges; a set beats its clearing write
      for (int k = 0; k < num_lasers; k++) begin
        if (st.entered_q[k]) n.las[k].fault_event = 1'b1;
        if (st.warned_q[k]) n.las[k].warn_event = 1'b1;
      end
      if (st.warned_q != '0 && !(wr_ok && in.paddr == AddrWarnCount)) begin
        n.warn_count = counter_add(st.warn_count, 1);
      end
      if (st.entries_b != 0 && !(wr_ok && in.paddr == AddrFaultCount)) begin
        n.fault_count = counter_add(st.fault_count, st.entries_b);
      end
      n.events[2:0] = n.events[2:0] | st.rose_q;
      // A record due in the cycle of a write that clears FIRST is captured
      if (st.first_b.valid && (!st.events[EventFirst] || !n.events[EventFirst])) begin
        n.events[EventFirst] = 1'b1;
        n.first_fault        = st.first_b.fault | 32'h8000_0000;
        n.first_sample       = st.first_b.sample;
        n.first_time         = st.first_b.stamp;
      end

      n.first_b   = st.first_a;
      n.first_a   = first;
      n.entries_b = st.entries_a;
      n.entries_a = entries;
      n.entered_q = entered;
      n.warned_q  = warned;
      n.rose_q    = rose;

      // Registered outputs
      n.fault_q = st.gbits != '0;
      for (int k = 0; k < num_lasers; k++) begin
        if (st.las[k].state == StateFault) n.fault_q = 1'b1;
      end
      n.irq_q = irq_pending() != '0;

      st = n;
    endfunction

    // The laser read in one cycle has its flags updated at the edge after
    // the one that ends that cycle
    function void scan_visit(ref model_state_t n, input logic [63:0] fail_now,
                             input logic [63:0] cons_now);
      for (int k = 0; k < num_lasers; k++) begin
        if (st.las[k].recompute) begin
          n.las[k].parity_fail = fail_now[k];
          n.las[k].consistent  = cons_now[k];
          n.las[k].recompute   = 1'b0;
        end else if (k == st.scan_last) begin
          n.las[k].parity_fail = st.las[k].fail_prev;
          n.las[k].consistent  = st.las[k].cons_prev;
        end
        n.las[k].fail_prev = fail_now[k];
        n.las[k].cons_prev = cons_now[k];
      end
      n.scan_last = st.scan_read;
      n.scan_read = (st.scan_read + 1) % num_lasers;
    endfunction

  endclass

endpackage
