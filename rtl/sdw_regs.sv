// =============================================================================
// sdw_regs.sv : APB registers, counters and interrupt
// =============================================================================

module sdw_regs
  import sdw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                psel,
    input  logic                penable,
    input  logic                pwrite,
    input  logic [ApbAddrW-1:0] paddr,
    input  logic [ApbDataW-1:0] pwdata,
    input  logic [         3:0] pstrb,
    // verilator lint_off UNUSEDSIGNAL
    // Protection attributes are accepted and ignored, every access is served.
    input  logic [         2:0] pprot,
    // verilator lint_on UNUSEDSIGNAL
    output logic                pready,
    output logic [ApbDataW-1:0] prdata,
    output logic                pslverr,
    output logic                irq,

    input logic                          ordtab_ingress_init_done,
    input logic           [NumBooks-1:0] ingress_regs_stale,
    input epoch_t         [NumBooks-1:0] ingress_epochs,
    input logic                          ingress_regs_accept,
    input record_report_t                egress_regs_report,
    input logic                          sched_regs_refill,
    input logic           [ StashIdxW:0] ordtab_regs_stash_count,
    input logic           [ StashIdxW:0] ordtab_regs_stash_high,
    input logic           [        15:0] ordtab_regs_scrub_passes,
    input logic                          ingress_regs_clear_wait,
    input logic                          sched_regs_slide,
    input logic                          sched_regs_ovf_lost,
    input logic           [   OvfIdxW:0] ovf_regs_occupancy,
    input logic           [   OvfIdxW:0] ovf_regs_high_water,

    output logic  regs_egress_snap_start,
    output book_t regs_egress_snap_book,
    input  logic  egress_regs_snap_busy,
    input  logic  egress_regs_snap_done
);

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam logic [ApbAddrW-1:0] AddrId           = 12'h000;
  localparam logic [ApbAddrW-1:0] AddrVersion      = 12'h004;
  localparam logic [ApbAddrW-1:0] AddrStatus       = 12'h008;
  localparam logic [ApbAddrW-1:0] AddrStale        = 12'h00C;
  localparam logic [ApbAddrW-1:0] AddrErrStatus    = 12'h010;
  localparam logic [ApbAddrW-1:0] AddrIrqEnable    = 12'h014;
  localparam logic [ApbAddrW-1:0] AddrIrqStatus    = 12'h018;
  localparam logic [ApbAddrW-1:0] AddrCounterClear = 12'h01C;
  localparam logic [ApbAddrW-1:0] AddrSnapCtrl     = 12'h020;
  localparam logic [ApbAddrW-1:0] AddrSnapStatus   = 12'h024;
  localparam logic [ApbAddrW-1:0] AddrOvfLevel     = 12'h028;
  localparam logic [ApbAddrW-1:0] AddrStashLevel   = 12'h02C;
  localparam logic [ApbAddrW-1:0] AddrScrubStatus  = 12'h030;
  localparam logic [ApbAddrW-1:0] AddrEpochLo      = 12'h034;
  localparam logic [ApbAddrW-1:0] AddrEpochHi      = 12'h038;
  localparam logic [ApbAddrW-1:0] AddrCntEvents    = 12'h040;
  localparam logic [ApbAddrW-1:0] AddrCntErrBase   = 12'h060;
  localparam logic [ApbAddrW-1:0] AddrCntSlide     = 12'h090;
  localparam logic [ApbAddrW-1:0] AddrCntSnapshot  = 12'h094;

  localparam logic [ApbDataW-1:0] IdValue          = 32'h5344_5742;
  localparam logic [ApbDataW-1:0] VersionValue     = 32'h0001_0000;

  localparam int unsigned IrqStaleBit      = 16;
  localparam int unsigned StatusInitBit    = 0;
  localparam int unsigned StatusSnapBit    = 1;
  localparam int unsigned StatusWaitBit    = 2;
  localparam int unsigned SnapStartBit     = 8;
  localparam int unsigned SnapBookLsb      = 4;
  localparam int unsigned StashHighLsb     = 16;
  localparam int unsigned OvfHighLsb       = 16;
  localparam int unsigned OvfCountW        = OvfIdxW + 1;
  localparam int unsigned EpochWordBooks   = ApbDataW / EpochW;
  localparam int unsigned StashCountW      = StashIdxW + 1;

  // Event counters, the first eight in address order from CNT_EVENTS
  localparam int unsigned CntEvents        = 0;
  localparam int unsigned CntRecords       = 1;
  localparam int unsigned CntAdd           = 2;
  localparam int unsigned CntModify        = 3;
  localparam int unsigned CntDelete        = 4;
  localparam int unsigned CntExecute       = 5;
  localparam int unsigned CntClear         = 6;
  localparam int unsigned CntRefill        = 7;
  localparam int unsigned CntSlide         = 8;
  localparam int unsigned CntSnapshot      = 9;
  localparam int unsigned NumEventCounters = 10;
  localparam int unsigned NumBlockCounters = 8;

  localparam int unsigned FirstError       = 1;
  localparam int unsigned LastError        = NumErrors - 1;
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // APB handshake
  // ---------------------------------------------------------------------------
  logic                apb_capture;
  logic                apb_write_commit;
  logic [ApbAddrW-1:0] apb_addr_q;
  logic                apb_write_q;
  logic [ApbDataW-1:0] apb_byte_mask;
  // verilator lint_off UNUSEDSIGNAL
  // No W1C or WO field sits above bit 11.
  logic [ApbDataW-1:0] apb_write_bits;
  // verilator lint_on UNUSEDSIGNAL
  logic                apb_addr_hit;
  logic [ApbDataW-1:0] apb_read_data;

  // A transfer is captured in its first cycle that is not yet ready. A
  // transfer caught in its access phase by the end of reset therefore
  // completes with one wait state instead of hanging.
  assign apb_capture      = psel && !pready;
  assign apb_write_commit = psel && penable && pready && apb_write_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pready <= 1'b0;
    end else begin
      pready <= apb_capture;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_addr_q  <= '0;
      apb_write_q <= 1'b0;
    end else if (apb_capture) begin
      apb_addr_q  <= paddr;
      apb_write_q <= pwrite;
    end
  end

  always_comb begin
    for (int lane = 0; lane < ApbDataW / 8; lane++) begin
      apb_byte_mask[lane*8+:8] = {8{pstrb[lane]}};
    end
  end

  assign apb_write_bits = pwdata & apb_byte_mask;

  // Read data is taken from the registers in the access cycle, so a read
  // that meets an update returns the value before it. The address comes
  // from a flop to keep ports out of the output path.
  assign pslverr = pready && !apb_addr_hit;
  assign prdata = (pready && !apb_write_q) ? apb_read_data : '0;

  // ---------------------------------------------------------------------------
  // Write strobes
  // ---------------------------------------------------------------------------
  logic err_status_write;
  logic irq_enable_write;
  logic counter_clear;
  logic snap_ctrl_write;

  assign err_status_write = apb_write_commit && (apb_addr_q == AddrErrStatus);
  assign irq_enable_write = apb_write_commit && (apb_addr_q == AddrIrqEnable);
  assign counter_clear = apb_write_commit && (apb_addr_q == AddrCounterClear) && apb_write_bits[0];
  assign snap_ctrl_write = apb_write_commit && (apb_addr_q == AddrSnapCtrl);

  // ---------------------------------------------------------------------------
  // Snapshot request
  // ---------------------------------------------------------------------------
  // The walk raises its busy level a cycle or more after the start pulse, so
  // the request stays pending until then and counts as busy.
  book_t snap_book_q;
  book_t snap_walk_book_q;
  logic  snap_start_q;
  logic  snap_pending_q;
  logic  snap_busy;
  logic  snap_start_write;
  logic  snap_accept;
  logic  snap_reject;
  book_t snap_book_next;

  assign snap_busy        = egress_regs_snap_busy || snap_pending_q;
  assign snap_start_write = snap_ctrl_write && apb_write_bits[SnapStartBit];
  assign snap_accept      = snap_start_write && !snap_busy;
  assign snap_reject      = snap_start_write && snap_busy;
  assign snap_book_next   = apb_byte_mask[0] ? apb_write_bits[BookW-1:0] : snap_book_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_book_q <= '0;
    end else if (snap_ctrl_write) begin
      snap_book_q <= snap_book_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_walk_book_q <= '0;
    end else if (snap_accept) begin
      snap_walk_book_q <= snap_book_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_start_q   <= 1'b0;
      snap_pending_q <= 1'b0;
    end else begin
      snap_start_q <= snap_accept;
      snap_pending_q <= snap_accept || (snap_pending_q && !egress_regs_snap_busy);
    end
  end

  assign regs_egress_snap_start = snap_start_q;
  assign regs_egress_snap_book  = snap_walk_book_q;

  // ---------------------------------------------------------------------------
  // Record report decode
  // ---------------------------------------------------------------------------
  logic                               report_valid;
  logic                               report_applied;
  event_type_e                        report_type;
  logic        [NumEventCounters-1:0] event_count_inc;
  logic        [LastError:FirstError] error_report;
  logic        [LastError:FirstError] error_other;
  logic        [LastError:FirstError] error_raise;

  assign report_valid   = egress_regs_report.valid;
  assign report_applied = egress_regs_report.valid && egress_regs_report.applied;
  assign report_type    = egress_regs_report.event_type;

  always_comb begin
    event_count_inc              = '0;
    event_count_inc[CntEvents]   = ingress_regs_accept;
    event_count_inc[CntRecords]  = report_valid;
    event_count_inc[CntAdd]      = report_applied && (report_type == EvAdd);
    event_count_inc[CntModify]   = report_applied && (report_type == EvModify);
    event_count_inc[CntDelete]   = report_applied && (report_type == EvDelete);
    event_count_inc[CntExecute]  = report_applied && (report_type == EvExecute);
    event_count_inc[CntClear]    = report_valid && (report_type == EvClear);
    event_count_inc[CntRefill]   = sched_regs_refill;
    event_count_inc[CntSlide]    = sched_regs_slide;
    event_count_inc[CntSnapshot] = egress_regs_snap_done;
  end

  // A refused snapshot start and a slide that lost a level raise their
  // errors here, not through a record. The loss can meet a record of
  // ERR_OVF_FULL, so that counter may step by 2.
  always_comb begin
    for (int n = FirstError; n <= LastError; n++) begin
      error_report[n] = report_valid && (egress_regs_report.error == error_e'(n));
    end
    error_other              = '0;
    error_other[ErrSnapBusy] = snap_reject;
    error_other[ErrOvfFull]  = sched_regs_ovf_lost;
    error_raise              = error_report | error_other;
  end

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  logic [ApbDataW-1:0] event_count_q[NumEventCounters];
  logic [ApbDataW-1:0] error_count_q[LastError:FirstError];

  // A clear in the same cycle as an increment wins.
  for (genvar i = 0; i < NumEventCounters; i++) begin : g_event_count
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        event_count_q[i] <= '0;
      end else if (counter_clear || event_count_inc[i]) begin
        event_count_q[i] <= counter_clear ? '0 : event_count_q[i] + 1'b1;
      end
    end
  end

  for (genvar n = FirstError; n <= LastError; n++) begin : g_error_count
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        error_count_q[n] <= '0;
      end else if (counter_clear || error_raise[n]) begin
        error_count_q[n] <= counter_clear ? '0 :
            error_count_q[n] + ApbDataW'(error_report[n]) + ApbDataW'(error_other[n]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sticky errors and interrupt
  // ---------------------------------------------------------------------------
  logic [LastError:FirstError] err_status_q;
  logic [LastError:FirstError] err_status_clear;
  logic [LastError:FirstError] irq_enable_err_q;
  logic                        irq_enable_stale_q;
  logic [        ApbDataW-1:0] err_status_word;
  logic [        ApbDataW-1:0] irq_enable_word;
  logic [        ApbDataW-1:0] irq_status_word;
  logic [        ApbDataW-1:0] irq_enable_next;

  // A new error in the same cycle as its W1C keeps the bit set.
  assign err_status_clear = err_status_write ? apb_write_bits[LastError:FirstError] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_status_q <= '0;
    end else if (err_status_write || (|error_raise)) begin
      err_status_q <= (err_status_q & ~err_status_clear) | error_raise;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_err_q   <= '0;
      irq_enable_stale_q <= 1'b0;
    end else if (irq_enable_write) begin
      irq_enable_err_q   <= irq_enable_next[LastError:FirstError];
      irq_enable_stale_q <= irq_enable_next[IrqStaleBit];
    end
  end

  always_comb begin
    err_status_word                       = '0;
    err_status_word[LastError:FirstError] = err_status_q;
    irq_enable_word                       = '0;
    irq_enable_word[LastError:FirstError] = irq_enable_err_q;
    irq_enable_word[IrqStaleBit]          = irq_enable_stale_q;
    irq_status_word                       = err_status_word & irq_enable_word;
    irq_status_word[IrqStaleBit]          = irq_enable_stale_q && (|ingress_regs_stale);
  end

  assign irq_enable_next = (irq_enable_word & ~apb_byte_mask) | apb_write_bits;

  // No output flop, so irq follows IRQ_STATUS in the same cycle.
  assign irq = |irq_status_word;

  // ---------------------------------------------------------------------------
  // Read decode
  // ---------------------------------------------------------------------------
  // Epoch fields of books past the last are read as zero
  epoch_t [2*EpochWordBooks-1:0] epoch_fields;

  always_comb begin
    epoch_fields               = '0;
    epoch_fields[NumBooks-1:0] = ingress_epochs;
  end

  always_comb begin
    apb_addr_hit  = 1'b1;
    apb_read_data = '0;

    case (apb_addr_q)
      AddrId:          apb_read_data = IdValue;
      AddrVersion:     apb_read_data = VersionValue;
      AddrStatus: begin
        apb_read_data[StatusInitBit] = ordtab_ingress_init_done;
        apb_read_data[StatusSnapBit] = snap_busy;
        apb_read_data[StatusWaitBit] = ingress_regs_clear_wait;
      end
      AddrScrubStatus: apb_read_data[15:0] = ordtab_regs_scrub_passes;
      AddrStale:       apb_read_data[NumBooks-1:0] = ingress_regs_stale;
      AddrErrStatus:   apb_read_data = err_status_word;
      AddrIrqEnable:   apb_read_data = irq_enable_word;
      AddrIrqStatus:   apb_read_data = irq_status_word;
      AddrStashLevel: begin
        apb_read_data[StashCountW-1:0]           = ordtab_regs_stash_count;
        apb_read_data[StashHighLsb+:StashCountW] = ordtab_regs_stash_high;
      end
      AddrEpochLo:     apb_read_data = epoch_fields[EpochWordBooks-1:0];
      AddrEpochHi:     apb_read_data = epoch_fields[2*EpochWordBooks-1:EpochWordBooks];
      AddrSnapCtrl:    apb_read_data[BookW-1:0] = snap_book_q;
      AddrSnapStatus: begin
        apb_read_data[0]                  = snap_busy;
        apb_read_data[SnapBookLsb+:BookW] = snap_walk_book_q;
      end
      AddrOvfLevel: begin
        apb_read_data[OvfCountW-1:0]         = ovf_regs_occupancy;
        apb_read_data[OvfHighLsb+:OvfCountW] = ovf_regs_high_water;
      end
      AddrCntSlide:    apb_read_data = event_count_q[CntSlide];
      AddrCntSnapshot: apb_read_data = event_count_q[CntSnapshot];

      // Write-only
      AddrCounterClear: apb_read_data = '0;

      default: apb_addr_hit = 1'b0;
    endcase

    for (int i = 0; i < NumBlockCounters; i++) begin
      if (apb_addr_q == AddrCntEvents + ApbAddrW'(4 * i)) begin
        apb_addr_hit  = 1'b1;
        apb_read_data = event_count_q[i];
      end
    end

    for (int n = FirstError; n <= LastError; n++) begin
      if (apb_addr_q == AddrCntErrBase + ApbAddrW'(4 * n)) begin
        apb_addr_hit  = 1'b1;
        apb_read_data = error_count_q[n];
      end
    end
  end

endmodule
