// =============================================================================
// mpsn_host_pkg.sv : host ports and register map types
// =============================================================================

package mpsn_host_pkg;

  import mpsn_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned CsrIndexW = 10;
  localparam int unsigned CplDepth = 128;
  localparam int unsigned CplPtrW = $clog2(CplDepth);
  localparam int unsigned CplLevelW = CplPtrW + 1;
  localparam int unsigned NumCounters = 8;
  localparam int unsigned CounterW = 16;
  localparam int unsigned TickDivW = 12;
  localparam int unsigned IrqW = 11;
  localparam int unsigned NodeCountW = 8;

  typedef logic [CsrIndexW-1:0] csr_index_t;
  typedef logic [CplLevelW-1:0] cpl_level_t;
  typedef logic [CounterW-1:0] counter_t;
  typedef logic [(1 << TicketW)-1:0] ticket_map_t;

  // ===========================================================================
  // Address map
  // ===========================================================================

  localparam logic [19:0] CsrPage = 20'h00000;
  localparam logic [1:0] WindowPage = 2'b10;

  // ===========================================================================
  // Register word indices
  // ===========================================================================

  localparam csr_index_t RegId = 10'h000;
  localparam csr_index_t RegBuild = 10'h001;
  localparam csr_index_t RegRingCtrl = 10'h002;
  localparam csr_index_t RegDescOp = 10'h004;
  localparam csr_index_t RegDescAddr = 10'h005;
  localparam csr_index_t RegDescData = 10'h006;
  localparam csr_index_t RegDescMask = 10'h007;
  localparam csr_index_t RegDescPoll = 10'h008;
  localparam csr_index_t RegDescPush = 10'h009;
  localparam csr_index_t RegTicket = 10'h00A;
  localparam csr_index_t RegCplHead = 10'h00C;
  localparam csr_index_t RegCplData = 10'h00D;
  localparam csr_index_t RegCplLevel = 10'h00E;
  localparam csr_index_t RegAttemptTime = 10'h010;
  localparam csr_index_t RegRetryLimit = 10'h011;
  localparam csr_index_t RegQuarantineTime = 10'h012;
  localparam csr_index_t RegFailLimit = 10'h013;
  localparam csr_index_t RegRmwLimit = 10'h014;
  localparam csr_index_t RegTickDiv = 10'h015;
  localparam csr_index_t RegIdleMin = 10'h016;
  localparam csr_index_t RegFlushLen = 10'h017;
  localparam csr_index_t RegDelin = 10'h018;
  localparam csr_index_t RegDownTime = 10'h019;
  localparam csr_index_t RegNodeCount = 10'h01C;
  localparam csr_index_t RegRingStatus = 10'h020;
  localparam csr_index_t RegFailed = 10'h040;
  localparam csr_index_t RegReserved = 10'h048;
  localparam csr_index_t RegBcastMap = 10'h060;
  localparam csr_index_t RegCount = 10'h080;
  localparam csr_index_t RegIrqStatus = 10'h0C0;
  localparam csr_index_t RegIrqMask = 10'h0C1;
  localparam csr_index_t RegFaultHead = 10'h0C2;
  localparam csr_index_t RegFaultOverflow = 10'h0C3;

  // ===========================================================================
  // Fixed values and reset values
  // ===========================================================================

  localparam word_t IdValue = 32'h4D50_0103;
  localparam logic [TimeW-1:0] AttemptTimeDefault = 24'h00_1000;
  localparam logic [3:0] RetryLimitDefault = 4'd3;
  localparam logic [TimeW-1:0] QuarantineDefault = 24'h00_1000;
  localparam logic [3:0] FailLimitDefault = 4'd4;
  localparam logic [3:0] RmwLimitDefault = 4'd4;
  localparam logic [TickDivW-1:0] TickDivDefault = 12'd450;
  localparam logic [4:0] IdleMinDefault = 5'd16;
  localparam logic [7:0] FlushLenDefault = 8'd32;
  localparam logic [TimeW-1:0] DownTimeDefault = 24'h01_0000;
  localparam logic [NodeCountW-1:0] NodeCountDefault = 8'h40;

  // ===========================================================================
  // APB transfer kinds
  // ===========================================================================

  typedef enum logic [2:0] {
    AccessError      = 3'd0,
    AccessLocalRead  = 3'd1,
    AccessLocalWrite = 3'd2,
    AccessPush       = 3'd3,
    AccessCsrRead    = 3'd4,
    AccessCsrWrite   = 3'd5
  } access_kind_e;

  // ===========================================================================
  // Completion FIFO entry
  // ===========================================================================

  typedef struct packed {
    cpl_code_e code;
    ring_t     ring;
    ticket_t   ticket;
    logic      has_data;
    word_t     data;
  } cpl_entry_t;

  // ===========================================================================
  // Interrupt causes
  // ===========================================================================

  typedef struct packed {
    logic                seq_done;
    logic                fault_overflow;
    logic                fault_record;
    logic [NumRings-1:0] node_failed;
    logic [NumRings-1:0] ring_down;
  } irq_cause_t;

endpackage
