// =============================================================================
// tb_regs.sv : directed APB testbench for sdw_regs
// =============================================================================

module tb_regs;
  import sdw_pkg::*;

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam logic [11:0] RegId           = 12'h000;
  localparam logic [11:0] RegVersion      = 12'h004;
  localparam logic [11:0] RegStatus       = 12'h008;
  localparam logic [11:0] RegStale        = 12'h00C;
  localparam logic [11:0] RegErrStatus    = 12'h010;
  localparam logic [11:0] RegIrqEnable    = 12'h014;
  localparam logic [11:0] RegIrqStatus    = 12'h018;
  localparam logic [11:0] RegCounterClear = 12'h01C;
  localparam logic [11:0] RegSnapCtrl     = 12'h020;
  localparam logic [11:0] RegSnapStatus   = 12'h024;
  localparam logic [11:0] RegOvfLevel     = 12'h028;
  localparam logic [11:0] RegStashLevel   = 12'h02C;
  localparam logic [11:0] RegScrubStatus  = 12'h030;
  localparam logic [11:0] RegEpochLo      = 12'h034;
  localparam logic [11:0] RegEpochHi      = 12'h038;
  localparam logic [11:0] RegCntEvents    = 12'h040;
  localparam logic [11:0] RegCntRecords   = 12'h044;
  localparam logic [11:0] RegCntAdd       = 12'h048;
  localparam logic [11:0] RegCntModify    = 12'h04C;
  localparam logic [11:0] RegCntDelete    = 12'h050;
  localparam logic [11:0] RegCntExecute   = 12'h054;
  localparam logic [11:0] RegCntClear     = 12'h058;
  localparam logic [11:0] RegCntRefill    = 12'h05C;
  localparam logic [11:0] RegCntErrBase   = 12'h060;
  localparam logic [11:0] RegCntSlide     = 12'h090;
  localparam logic [11:0] RegCntSnapshot  = 12'h094;

  localparam logic [31:0] IdValue         = 32'h5344_5742;
  localparam logic [31:0] VersionValue    = 32'h0001_0000;
  localparam logic [31:0] IrqEnableMask   = 32'h0001_0FFE;
  localparam logic [31:0] ErrStatusMask   = 32'h0000_0FFE;

  localparam int          NumCounters     = 8;
  localparam int          NumAllCounters  = NumCounters + 2;
  localparam int          ErrFirst        = 1;
  localparam int          ErrLast         = 11;

  // Counter slots of the model, CNT_EVENTS to CNT_REFILL then CNT_ERR[1..11]
  localparam int          SlotEvents      = 0;
  localparam int          SlotRecords     = 1;
  localparam int          SlotAdd         = 2;
  localparam int          SlotModify      = 3;
  localparam int          SlotDelete      = 4;
  localparam int          SlotExecute     = 5;
  localparam int          SlotClear       = 6;
  localparam int          SlotRefill      = 7;
  localparam int          SlotSlide       = NumCounters + ErrLast;
  localparam int          SlotSnapshot    = SlotSlide + 1;
  localparam int          NumSlots        = SlotSnapshot + 1;
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  logic                          clk;
  logic                          rst_n;
  logic                          psel;
  logic                          penable;
  logic                          pwrite;
  logic           [ApbAddrW-1:0] paddr;
  logic           [ApbDataW-1:0] pwdata;
  logic           [         3:0] pstrb;
  logic           [         2:0] pprot;
  logic                          pready;
  logic           [ApbDataW-1:0] prdata;
  logic                          pslverr;
  logic                          irq;
  logic                          init_done;
  logic           [NumBooks-1:0] stale;
  epoch_t         [NumBooks-1:0] epochs;
  logic                          accept;
  record_report_t                report;
  logic                          refill;
  logic           [ StashIdxW:0] stash_count;
  logic           [ StashIdxW:0] stash_high;
  logic           [ StashIdxW:0] stash_high_q;
  logic           [        15:0] scrub_passes;
  logic                          clear_wait;
  logic                          slide;
  logic                          ovf_lost;
  logic           [   OvfIdxW:0] ovf_occupancy;
  logic           [   OvfIdxW:0] ovf_high_water;
  logic                          snap_start;
  book_t                         snap_book;
  logic                          snap_busy;
  logic                          snap_done;

  sdw_regs dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .psel                    (psel),
      .penable                 (penable),
      .pwrite                  (pwrite),
      .paddr                   (paddr),
      .pwdata                  (pwdata),
      .pstrb                   (pstrb),
      .pprot                   (pprot),
      .pready                  (pready),
      .prdata                  (prdata),
      .pslverr                 (pslverr),
      .irq                     (irq),
      .ordtab_ingress_init_done(init_done),
      .ingress_regs_stale      (stale),
      .ingress_epochs          (epochs),
      .ingress_regs_accept     (accept),
      .egress_regs_report      (report),
      .sched_regs_refill       (refill),
      .ordtab_regs_stash_count (stash_count),
      .ordtab_regs_stash_high  (stash_high),
      .ordtab_regs_scrub_passes(scrub_passes),
      .ingress_regs_clear_wait (clear_wait),
      .sched_regs_slide        (slide),
      .sched_regs_ovf_lost     (ovf_lost),
      .ovf_regs_occupancy      (ovf_occupancy),
      .ovf_regs_high_water     (ovf_high_water),
      .regs_egress_snap_start  (snap_start),
      .regs_egress_snap_book   (snap_book),
      .egress_regs_snap_busy   (snap_busy),
      .egress_regs_snap_done   (snap_done)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  // Updated on the same edges as the design, from the port activity alone.
  logic [31:0] model_count        [NumSlots];
  logic [31:0] model_err_status;
  logic [31:0] model_irq_enable;
  logic [ 4:0] model_stash_high;
  logic [ 3:0] model_snap_book;
  logic [ 3:0] model_walk_book;
  logic        reset_seen;
  logic        model_snap_pending;
  logic        model_snap_start;
  int          snap_starts_seen;
  int          snap_rejects;

  // Order table high water, which includes the count of the same cycle
  assign stash_high = (stash_count > stash_high_q) ? stash_count : stash_high_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stash_high_q <= '0;
    end else begin
      stash_high_q <= stash_high;
    end
  end

  function automatic logic [31:0] strobe_mask(input logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (model_count[i]) model_count[i] <= '0;
      model_err_status   <= '0;
      model_irq_enable   <= '0;
      model_stash_high   <= '0;
      model_snap_book    <= '0;
      model_walk_book    <= '0;
      model_snap_pending <= 1'b0;
      model_snap_start   <= 1'b0;
      reset_seen         <= 1'b1;
    end else begin
      logic        commit;
      logic [31:0] bits;
      logic [31:0] next_err;
      logic        zero_all;
      logic        snap_write;
      logic        snap_refused;

      commit       = psel && penable && pready && pwrite;
      bits         = pwdata & strobe_mask(pstrb);
      zero_all     = commit && paddr == RegCounterClear && bits[0];

      // A start is refused while a walk runs or a started walk has not yet
      // raised its busy level
      snap_write   = commit && paddr == RegSnapCtrl && bits[8];
      snap_refused = snap_write && (snap_busy || model_snap_pending);
      if (commit && paddr == RegSnapCtrl && pstrb[0]) model_snap_book <= bits[3:0];
      if (snap_write && !snap_refused) model_walk_book <= pstrb[0] ? bits[3:0] : model_snap_book;
      model_snap_start <= snap_write && !snap_refused;
      model_snap_pending <= (snap_write && !snap_refused) || (model_snap_pending && !snap_busy);

      for (int i = 0; i < NumSlots; i++) begin
        int inc;
        inc = 0;
        case (i)
          SlotEvents: inc = accept;
          SlotRecords: inc = report.valid;
          SlotAdd: inc = report.valid && report.applied && report.event_type == EvAdd;
          SlotModify: inc = report.valid && report.applied && report.event_type == EvModify;
          SlotDelete: inc = report.valid && report.applied && report.event_type == EvDelete;
          SlotExecute: inc = report.valid && report.applied && report.event_type == EvExecute;
          SlotClear: inc = report.valid && report.event_type == EvClear;
          SlotRefill: inc = refill;
          SlotSlide: inc = slide;
          SlotSnapshot: inc = snap_done;
          NumCounters + ErrSnapBusy - 1:
          inc = snap_refused || (report.valid && report.error == ErrSnapBusy);
          // A slide that lost a level counts beside any record
          NumCounters + ErrOvfFull - 1:
          inc = int'(ovf_lost) + int'(report.valid && report.error == ErrOvfFull);
          default: inc = report.valid && int'(report.error) == i - NumCounters + 1;
        endcase
        if (zero_all) model_count[i] <= '0;
        else model_count[i] <= model_count[i] + 32'(inc);
      end

      next_err = model_err_status;
      if (commit && paddr == RegErrStatus) next_err = next_err & ~bits;
      if (report.valid && report.error != ErrNone) next_err[report.error] = 1'b1;
      if (snap_refused) next_err[ErrSnapBusy] = 1'b1;
      if (ovf_lost) next_err[ErrOvfFull] = 1'b1;
      model_err_status <= next_err & ErrStatusMask;

      if (commit && paddr == RegIrqEnable) begin
        model_irq_enable <= ((model_irq_enable & ~strobe_mask(pstrb)) | bits) & IrqEnableMask;
      end

      if (stash_count > model_stash_high) model_stash_high <= stash_count;
    end
  end

  function automatic logic model_snap_busy();
    return snap_busy || model_snap_pending;
  endfunction

  function automatic logic [31:0] model_irq_status();
    logic [31:0] value;
    value     = model_err_status & model_irq_enable;
    value[16] = model_irq_enable[16] && (|stale);
    return value;
  endfunction

  // Expected read data and PSLVERR for one address, from the register table
  function automatic logic [32:0] model_read(input logic [11:0] addr);
    logic [31:0] value;
    value = '0;
    case (addr)
      RegId:           return {1'b0, IdValue};
      RegVersion:      return {1'b0, VersionValue};
      RegStatus:       return {1'b0, 29'd0, clear_wait, model_snap_busy(), init_done};
      RegStale:        return {1'b0, 16'd0, stale};
      RegErrStatus:    return {1'b0, model_err_status};
      RegIrqEnable:    return {1'b0, model_irq_enable};
      RegIrqStatus:    return {1'b0, model_irq_status()};
      RegCounterClear: return {1'b0, 32'd0};
      RegSnapCtrl:     return {1'b0, 28'd0, model_snap_book};
      RegSnapStatus:   return {1'b0, 24'd0, model_walk_book, 3'd0, model_snap_busy()};
      RegOvfLevel:     return {1'b0, 7'd0, ovf_high_water, 7'd0, ovf_occupancy};
      RegStashLevel: begin
        // The high water includes the live count of the same cycle
        value[4:0]   = stash_count;
        value[20:16] = (stash_count > model_stash_high) ? stash_count : model_stash_high;
        return {1'b0, value};
      end
      RegScrubStatus:  return {1'b0, 16'd0, scrub_passes};
      RegEpochLo: begin
        for (int b = 0; b < 8; b++) value[4*b+:4] = epochs[b];
        return {1'b0, value};
      end
      RegEpochHi: begin
        for (int b = 0; b < 8; b++) value[4*b+:4] = epochs[8+b];
        return {1'b0, value};
      end
      RegCntSlide:     return {1'b0, model_count[SlotSlide]};
      RegCntSnapshot:  return {1'b0, model_count[SlotSnapshot]};
      default:         ;
    endcase
    for (int i = 0; i < NumCounters; i++) begin
      if (addr == RegCntEvents + 12'(4 * i)) return {1'b0, model_count[i]};
    end
    for (int n = ErrFirst; n <= ErrLast; n++) begin
      if (addr == RegCntErrBase + 12'(4 * n)) return {1'b0, model_count[NumCounters+n-1]};
    end
    return {1'b1, 32'd0};
  endfunction

  function automatic bit is_mapped(input logic [11:0] addr);
    logic [32:0] expected;
    expected = model_read(addr);
    return !expected[32];
  endfunction

  // ---------------------------------------------------------------------------
  // Snapshot walk
  // ---------------------------------------------------------------------------
  // Stands in for the walk: busy rises zero to two cycles after a start and
  // falls with done in its last cycle or just after it. While walk_auto is
  // low the cases drive busy and done themselves.
  logic walk_auto;
  int   walk_length;

  // The walk's done pulse is high in its last busy cycle
  initial begin
    walk_auto   = 1'b1;
    walk_length = 4;
    forever begin
      @(negedge clk);
      if (walk_auto && rst_n && snap_start) begin
        repeat ($urandom_range(0, 2)) @(negedge clk);
        snap_busy = 1'b1;
        repeat (walk_length) @(negedge clk);
        snap_done = 1'b1;
        @(negedge clk);
        snap_busy = 1'b0;
        snap_done = 1'b0;
      end
    end
  end

  // Every start pulse and its book against the model
  int pulse_errors;

  always @(negedge clk) begin
    if (rst_n && reset_seen && (snap_start !== model_snap_start ||
                  (snap_start && snap_book !== model_walk_book))) begin
      pulse_errors++;
      $display("  snapshot start %0b book %0d, expected %0b book %0d at %0t", snap_start,
               snap_book, model_snap_start, model_walk_book, $time);
    end
    if (rst_n && snap_start) snap_starts_seen++;
  end

  // ---------------------------------------------------------------------------
  // Case bookkeeping
  // ---------------------------------------------------------------------------
  int    cases_passed;
  int    cases_failed;
  int    case_errors;
  int    case_checks;
  string case_name;

  task automatic begin_case(input string name);
    case_name   = name;
    case_errors = 0;
    case_checks = 0;
  endtask

  task automatic end_case();
    check(pulse_errors == 0, $sformatf("%0d snapshot start pulses off the model", pulse_errors));
    pulse_errors = 0;
    if (case_errors == 0 && case_checks > 0) begin
      cases_passed++;
      $display("PASS %-28s %0d checks", case_name, case_checks);
    end else begin
      cases_failed++;
      $display("FAIL %-28s %0d of %0d checks failed", case_name, case_errors, case_checks);
    end
  endtask

  task automatic check(input bit condition, input string what);
    case_checks++;
    if (!condition) begin
      case_errors++;
      $display("  error in %s at %0t: %s", case_name, $time, what);
    end
  endtask

  task automatic check_eq(input logic [31:0] got, input logic [31:0] expected, input string what);
    check(got === expected, $sformatf("%s: got 0x%08h, expected 0x%08h", what, got, expected));
  endtask

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------
  // Every input changes at the falling edge and is sampled at the next rising
  // edge. One call of idle() is one clock cycle.
  task automatic idle(input int cycles = 1);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic clear_events();
    accept = 1'b0;
    refill   = 1'b0;
    slide    = 1'b0;
    ovf_lost = 1'b0;
    report   = '0;
  endtask

  task automatic drive_report(input event_type_e kind, input logic applied, input error_e error);
    report            = '0;
    report.valid      = 1'b1;
    report.event_type = kind;
    report.applied    = applied;
    report.error      = error;
  endtask

  // One cycle with a single record report
  task automatic pulse_report(input event_type_e kind, input logic applied, input error_e error);
    drive_report(kind, applied, error);
    idle();
    clear_events();
  endtask

  // Events that a transfer can meet, and the phase it meets them in
  typedef enum int {
    MeetNone,
    MeetAccess,
    MeetSetup
  } meet_phase_e;

  typedef enum int {
    MeetSeqGap,
    MeetExecute,
    MeetUnknown,
    MeetStashRise,
    MeetSlideLoss,
    MeetAccept
  } meet_event_e;

  task automatic drive_meet_event(input meet_event_e meet_event);
    case (meet_event)
      MeetSeqGap:    drive_report(EvAdd, 1'b1, ErrSeqGap);
      MeetExecute:   drive_report(EvExecute, 1'b1, ErrNone);
      MeetUnknown:   drive_report(EvDelete, 1'b0, ErrUnknown);
      MeetStashRise: stash_count = stash_count + 1'b1;
      MeetSlideLoss: ovf_lost = 1'b1;
      default:       accept = 1'b1;
    endcase
  endtask

  // Full APB transfer, optionally meeting one event in its setup or access
  // cycle. Returns the number of wait states.
  task automatic apb_transfer(
      input logic write, input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
      output logic [31:0] rdata, output logic slverr, output int waits,
      input meet_phase_e meet_phase = MeetNone, input meet_event_e meet_event = MeetAccept);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    pstrb   = write ? strb : 4'h0;
    pprot   = 3'b010;
    if (meet_phase == MeetSetup) drive_meet_event(meet_event);
    idle();
    if (meet_phase == MeetSetup) clear_events();

    penable = 1'b1;
    waits   = 0;
    while (!pready && waits < 8) begin
      idle();
      waits++;
    end
    if (meet_phase == MeetAccess) drive_meet_event(meet_event);
    // Sampled after every process driving at this edge has run
    #1;
    rdata  = prdata;
    slverr = pslverr;
    idle();

    if (meet_phase == MeetAccess) clear_events();
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    pwdata  = $urandom;
    paddr   = 12'($urandom);
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] rdata, output logic slverr);
    int waits;
    apb_transfer(1'b0, addr, 32'h0, 4'h0, rdata, slverr, waits);
    check(waits == 0, $sformatf("read 0x%03h took %0d wait states", addr, waits));
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    logic        slverr;
    int          waits;
    apb_transfer(1'b1, addr, data, strb, rdata, slverr, waits);
    check(waits == 0, $sformatf("write 0x%03h took %0d wait states", addr, waits));
    check(slverr == !is_mapped(addr), $sformatf("write 0x%03h pslverr %0b", addr, slverr));
  endtask

  // Model value at the completing edge of each read
  logic [32:0] last_expected;

  always @(posedge clk) begin
    if (psel && penable && pready && !pwrite) last_expected <= model_read(paddr);
  end

  // Read and compare against the model as it stands in the access cycle
  task automatic expect_read(input logic [11:0] addr, input string what = "");
    logic [31:0] rdata;
    logic        slverr;
    logic [32:0] expected;
    int          waits;
    apb_transfer(1'b0, addr, 32'h0, 4'h0, rdata, slverr, waits);
    check(waits == 0, $sformatf("read 0x%03h took %0d wait states", addr, waits));
    expected = last_expected;
    check(slverr === expected[32], $sformatf("%s 0x%03h pslverr %0b", what, addr, slverr));
    check_eq(rdata, expected[31:0], $sformatf("%s read 0x%03h", what, addr));
  endtask

  task automatic check_irq();
    check(irq === (|model_irq_status()), $sformatf(
          "irq %0b, IRQ_STATUS 0x%08h", irq, model_irq_status()));
  endtask

  task automatic check_all_registers(input string what);
    for (int addr = 0; addr <= 'h0A0; addr += 4) expect_read(12'(addr), what);
  endtask

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------
  task automatic apply_reset();
    rst_n = 1'b0;
    idle(4);
    rst_n = 1'b1;
  endtask

  task automatic case_reset_values();
    begin_case("reset_values");
    check_eq(model_read(RegId), IdValue, "model ID");
    check_all_registers("reset");
    check_irq();
    end_case();
  endtask

  task automatic case_unmapped();
    logic [31:0] rdata;
    logic slverr;
    logic [11:0] holes[$] = '{
        12'h03C,
        12'h060,
        12'h098,
        12'h09C,
        12'h0A0,
        12'h100,
        12'h400,
        12'h800,
        12'hFFC
    };
    // No register starts at a byte address that is not word aligned.
    logic [11:0] unaligned[$] = '{12'h001, 12'h002, 12'h003, 12'h016, 12'h041, 12'h0FE};
    begin_case("unmapped_pslverr");
    foreach (holes[i]) begin
      apb_read(holes[i], rdata, slverr);
      check(slverr === 1'b1, $sformatf("read 0x%03h pslverr", holes[i]));
      check_eq(rdata, 32'h0, $sformatf("read 0x%03h data", holes[i]));
      apb_write(holes[i], 32'hFFFF_FFFF);
    end
    foreach (unaligned[i]) begin
      apb_read(unaligned[i], rdata, slverr);
      check(slverr === 1'b1, $sformatf("read 0x%03h pslverr", unaligned[i]));
      check_eq(rdata, 32'h0, $sformatf("read 0x%03h data", unaligned[i]));
    end
    for (int addr = 0; addr < 'h098; addr += 4) begin
      if (is_mapped(12'(addr))) begin
        apb_read(12'(addr), rdata, slverr);
        check(slverr === 1'b0, $sformatf("read 0x%03h pslverr", addr));
      end
    end
    check_all_registers("after unmapped writes");
    end_case();
  endtask

  task automatic case_read_only();
    logic [11:0] ro[$] = '{
        RegId,
        RegVersion,
        RegStatus,
        RegStale,
        RegIrqStatus,
        RegStashLevel,
        RegEpochLo,
        RegEpochHi,
        RegCntEvents,
        RegCntRecords,
        RegCntAdd,
        RegCntModify,
        RegCntDelete,
        RegCntExecute,
        RegCntClear,
        RegCntRefill,
        RegSnapStatus,
        RegOvfLevel,
        RegScrubStatus,
        RegCntSlide,
        RegCntSnapshot,
        12'h064,
        12'h070,
        12'h08C
    };
    begin_case("read_only_ignored");
    init_done = 1'b1;
    stale     = 16'h8001;
    accept    = 1'b1;
    idle(3);
    clear_events();
    pulse_report(EvAdd, 1'b1, ErrSeqGap);
    foreach (ro[i]) begin
      apb_write(ro[i], 32'h0);
      apb_write(ro[i], 32'hFFFF_FFFF);
      expect_read(ro[i], "read-only");
    end
    check_all_registers("read-only");
    end_case();
  endtask

  task automatic case_write_only();
    begin_case("write_only");
    expect_read(RegCounterClear, "write-only");
    apb_write(RegCounterClear, 32'hFFFF_FFFE);
    expect_read(RegCntEvents, "COUNTER_CLEAR bit 0 low");
    check(model_count[SlotEvents] != 0, "events counted before the clear");
    apb_write(RegCounterClear, 32'hFFFF_FFFF, 4'b1110);
    expect_read(RegCntEvents, "COUNTER_CLEAR with byte 0 masked");
    check(model_count[SlotEvents] != 0, "masked clear left the counter");
    end_case();
  endtask

  task automatic case_ovf_level();
    begin_case("ovf_level");
    for (int round = 0; round < 40; round++) begin
      ovf_occupancy  = 9'($urandom_range(256));
      ovf_high_water = 9'($urandom_range(256));
      idle($urandom_range(2));
      expect_read(RegOvfLevel);
    end
    ovf_occupancy  = 9'd256;
    ovf_high_water = 9'd256;
    idle();
    expect_read(RegOvfLevel, "full store");
    apb_write(RegOvfLevel, 32'hFFFF_FFFF);
    apb_write(RegCounterClear, 32'h1);
    expect_read(RegOvfLevel, "after a write and COUNTER_CLEAR");
    ovf_occupancy  = '0;
    ovf_high_water = '0;
    end_case();
  endtask

  task automatic case_slide_count();
    logic [31:0] rdata;
    logic        slverr;
    int          waits;
    begin_case("cnt_slide");
    apb_write(RegCounterClear, 32'h1);
    expect_read(RegCntSlide, "cleared");
    for (int cycle = 0; cycle < 300; cycle++) begin
      slide = $urandom_range(1);
      idle();
    end
    clear_events();
    expect_read(RegCntSlide);
    check(model_count[SlotSlide] > 100, "model counted slides");
    slide = 1'b1;
    apb_transfer(1'b0, RegCntSlide, 32'h0, 4'h0, rdata, slverr, waits);
    clear_events();
    check_eq(rdata, last_expected[31:0], "read meets a slide");
    slide = 1'b1;
    apb_transfer(1'b1, RegCounterClear, 32'h1, 4'hF, rdata, slverr, waits);
    clear_events();
    expect_read(RegCntSlide, "clear meets a slide");
    check_eq(model_count[SlotSlide], 32'h0, "model CNT_SLIDE after the clear");
    end_case();
  endtask

  task automatic wait_walk_idle();
    int limit = 0;
    while ((snap_busy || model_snap_pending) && limit < 100) begin
      idle();
      limit++;
    end
    idle(2);
    check(!snap_busy && !model_snap_pending, "walk did not end");
  endtask

  task automatic case_snapshot();
    logic [31:0] rdata;
    logic        slverr;
    int          starts_before;
    begin_case("snapshot_start_busy");
    walk_auto   = 1'b1;
    walk_length = 6;
    apb_write(RegErrStatus, 32'hFFFF_FFFF);
    apb_write(RegCounterClear, 32'h1);
    apb_write(RegIrqEnable, 32'h0000_0800);

    // Book written without the start bit
    starts_before = snap_starts_seen;
    apb_write(RegSnapCtrl, 32'h0000_0005);
    expect_read(RegSnapCtrl, "book only");
    expect_read(RegSnapStatus, "book only");
    check(snap_starts_seen == starts_before, "start pulse without the start bit");

    // Start, then a second start while the walk runs
    apb_write(RegSnapCtrl, 32'h0000_0109);
    expect_read(RegSnapStatus, "walk started");
    expect_read(RegStatus, "walk started");
    check(model_snap_busy(), "model busy after the start");
    apb_write(RegSnapCtrl, 32'h0000_0103);
    expect_read(RegErrStatus, "start while busy");
    check(model_err_status[ErrSnapBusy], "model ERR_SNAP_BUSY");
    expect_read(RegCntErrBase + 12'(4 * ErrSnapBusy), "start while busy");
    expect_read(RegSnapStatus, "walked book kept");
    expect_read(RegSnapCtrl, "book field written");
    check_irq();
    check(irq === 1'b1, "irq on ERR_SNAP_BUSY");
    wait_walk_idle();
    expect_read(RegSnapStatus, "walk ended");
    expect_read(RegCntSnapshot, "walk ended");
    check_eq(model_count[SlotSnapshot], 32'd1, "model CNT_SNAPSHOT");
    check(snap_starts_seen == starts_before + 1, "one start forwarded");

    // Start with byte 0 masked walks the stored book
    apb_write(RegSnapCtrl, 32'h0000_01FF, 4'b0010);
    expect_read(RegSnapStatus, "byte 1 only");
    wait_walk_idle();

    // Start written right after the previous one, before busy rises
    walk_length = 2;
    apb_write(RegSnapCtrl, 32'h0000_0101);
    apb_write(RegSnapCtrl, 32'h0000_0102);
    expect_read(RegCntErrBase + 12'(4 * ErrSnapBusy), "start before busy rose");
    wait_walk_idle();
    expect_read(RegCntSnapshot);

    // Random starts against walks of random length
    for (int round = 0; round < 150; round++) begin
      walk_length = $urandom_range(0, 6);
      case ($urandom_range(
          4
      ))
        0: apb_write(RegSnapCtrl, 32'($urandom) | 32'h100, 4'($urandom));
        1: apb_write(RegSnapCtrl, 32'($urandom));
        2: expect_read(RegSnapStatus, "random");
        3: expect_read(RegStatus, "random");
        default: idle($urandom_range(1, 4));
      endcase
      if (round % 10 == 0) begin
        expect_read(RegCntSnapshot, "random");
        expect_read(RegCntErrBase + 12'(4 * ErrSnapBusy), "random");
        expect_read(RegSnapCtrl, "random");
      end
    end
    wait_walk_idle();
    expect_read(RegCntSnapshot, "after random starts");
    expect_read(RegErrStatus, "after random starts");
    check(model_count[SlotSnapshot] > 5, "model saw completed walks");
    check(model_count[NumCounters+ErrSnapBusy-1] > 2, "model saw refused starts");
    apb_write(RegIrqEnable, 32'h0);
    apb_write(RegErrStatus, 32'hFFFF_FFFF);
    end_case();
  endtask

  task automatic case_status_inputs();
    begin_case("status_stale_epochs");
    for (int round = 0; round < 16; round++) begin
      init_done    = round[0];
      clear_wait   = round[1];
      scrub_passes = 16'($urandom);
      stale        = 16'($urandom);
      for (int b = 0; b < NumBooks; b++) epochs[b] = epoch_t'($urandom);
      idle();
      expect_read(RegStatus);
      expect_read(RegScrubStatus);
      expect_read(RegStale);
      expect_read(RegEpochLo);
      expect_read(RegEpochHi);
    end
    for (int b = 0; b < NumBooks; b++) epochs[b] = epoch_t'(b);
    expect_read(RegEpochLo);
    expect_read(RegEpochHi);
    end_case();
  endtask

  task automatic case_irq_enable_strobes();
    begin_case("irq_enable_rw_strobes");
    apb_write(RegIrqEnable, 32'hFFFF_FFFF);
    expect_read(RegIrqEnable);
    check_eq(model_irq_enable, IrqEnableMask, "model IRQ_ENABLE all ones");
    apb_write(RegIrqEnable, 32'h0000_0000, 4'b0001);
    expect_read(RegIrqEnable);
    apb_write(RegIrqEnable, 32'h0000_0000, 4'b0100);
    expect_read(RegIrqEnable);
    apb_write(RegIrqEnable, 32'hFFFF_FFFF, 4'b1000);
    expect_read(RegIrqEnable);
    apb_write(RegIrqEnable, 32'hFFFF_FFFF, 4'b0000);
    expect_read(RegIrqEnable);
    for (int round = 0; round < 32; round++) begin
      apb_write(RegIrqEnable, $urandom, 4'($urandom));
      expect_read(RegIrqEnable);
    end
    apb_write(RegIrqEnable, 32'h0);
    expect_read(RegIrqEnable);
    end_case();
  endtask

  task automatic case_errors_w1c();
    begin_case("err_status_w1c_counters");
    apb_write(RegErrStatus, 32'hFFFF_FFFF);
    apb_write(RegCounterClear, 32'h1);
    for (int n = ErrFirst; n <= ErrLast; n++) begin
      repeat (n) pulse_report(EvAdd, 1'b0, error_e'(n));
    end
    pulse_report(EvAdd, 1'b1, ErrNone);
    expect_read(RegErrStatus);
    check_eq(model_err_status, ErrStatusMask, "model ERR_STATUS all set");
    for (int n = ErrFirst; n <= ErrLast; n++) begin
      expect_read(RegCntErrBase + 12'(4 * n));
      check_eq(model_count[NumCounters+n-1], 32'(n), $sformatf("model CNT_ERR[%0d]", n));
    end
    apb_write(RegErrStatus, 32'h0000_0000);
    expect_read(RegErrStatus, "W1C of zero");
    apb_write(RegErrStatus, 32'h0000_0022);
    expect_read(RegErrStatus, "W1C bits 1 and 5");
    apb_write(RegErrStatus, 32'hFFFF_FFFF, 4'b0010);
    expect_read(RegErrStatus, "W1C byte 1 only");
    apb_write(RegErrStatus, 32'hFFFF_FFFF, 4'b1101);
    expect_read(RegErrStatus, "W1C bytes 0, 2 and 3");
    check_eq(model_err_status, 32'h0, "model ERR_STATUS cleared");
    for (int n = ErrFirst; n <= ErrLast; n++) expect_read(RegCntErrBase + 12'(4 * n));
    end_case();
  endtask

  task automatic case_irq();
    begin_case("irq_and_irq_status");
    apb_write(RegErrStatus, 32'hFFFF_FFFF);
    apb_write(RegIrqEnable, 32'h0);
    stale = '0;
    idle();
    check_irq();
    check(irq === 1'b0, "irq low with nothing pending");

    pulse_report(EvModify, 1'b0, ErrUnknown);
    check_irq();
    check(irq === 1'b0, "error without enable");
    expect_read(RegIrqStatus);

    apb_write(RegIrqEnable, 32'h0000_0010);
    check_irq();
    check(irq === 1'b1, "enabled ERR_UNKNOWN");
    expect_read(RegIrqStatus);

    apb_write(RegErrStatus, 32'h0000_0010);
    idle();
    check_irq();
    check(irq === 1'b0, "irq low after W1C");

    apb_write(RegIrqEnable, 32'h0001_0000);
    stale = 16'h0400;
    idle();
    check_irq();
    check(irq === 1'b1, "stale book with enable");
    expect_read(RegIrqStatus);
    stale = 16'h0000;
    idle();
    check_irq();
    check(irq === 1'b0, "stale cleared");

    for (int round = 0; round < 200; round++) begin
      case ($urandom_range(
          3
      ))
        0: pulse_report(EvAdd, 1'b0, error_e'($urandom_range(ErrLast, ErrFirst)));
        1: apb_write(RegIrqEnable, $urandom);
        2: apb_write(RegErrStatus, $urandom);
        default: begin
          stale = ($urandom_range(3) == 0) ? 16'($urandom) : 16'h0;
          idle();
        end
      endcase
      check_irq();
      if (round % 8 == 0) expect_read(RegIrqStatus);
    end
    apb_write(RegIrqEnable, 32'h0);
    stale = '0;
    end_case();
  endtask

  task automatic case_counters();
    begin_case("counters_random");
    walk_auto = 1'b0;
    apb_write(RegCounterClear, 32'h1);
    for (int i = 0; i < NumCounters; i++) expect_read(RegCntEvents + 12'(4 * i), "cleared");
    for (int cycle = 0; cycle < 4000; cycle++) begin
      accept = $urandom_range(1);
      refill = $urandom_range(3) == 0;
      slide = $urandom_range(3) == 0;
      snap_done = $urandom_range(7) == 0;
      report = '0;
      if ($urandom_range(1)) begin
        event_type_e kind;
        kind = event_type_e'($urandom_range(7));
        drive_report(kind, kind == EvClear || $urandom_range(3) != 0, ($urandom_range(3
                     ) == 0) ? error_e'($urandom_range(ErrLast, ErrFirst)) : ErrNone);
      end
      idle();
    end
    clear_events();
    snap_done = 1'b0;
    for (int i = 0; i < NumCounters; i++) expect_read(RegCntEvents + 12'(4 * i));
    expect_read(RegCntSlide);
    expect_read(RegCntSnapshot);
    for (int n = ErrFirst; n <= ErrLast; n++) expect_read(RegCntErrBase + 12'(4 * n));
    check(model_count[SlotAdd] > 0 && model_count[SlotClear] > 0, "model saw adds and clears");
    check(model_count[SlotAdd] < model_count[SlotRecords], "unapplied adds were not counted");

    // Reads and writes interleaved with traffic
    for (int round = 0; round < 300; round++) begin
      logic [11:0] addr;
      accept = $urandom_range(1);
      refill = $urandom_range(1);
      slide  = $urandom_range(1);
      if ($urandom_range(1)) drive_report(event_type_e'($urandom_range(5, 1)), 1'b1, ErrNone);
      case ($urandom_range(
          2
      ))
        0: addr = RegCntEvents + 12'(4 * $urandom_range(7));
        1: addr = RegCntErrBase + 12'(4 * $urandom_range(ErrLast, ErrFirst));
        default: addr = RegCntSlide;
      endcase
      expect_read(addr, "under traffic");
      if (round % 50 == 49) apb_write(RegCounterClear, 32'h1);
    end
    clear_events();
    apb_write(RegCounterClear, 32'h1);
    for (int i = 0; i < NumCounters; i++) expect_read(RegCntEvents + 12'(4 * i), "cleared");
    for (int n = ErrFirst; n <= ErrLast; n++) expect_read(RegCntErrBase + 12'(4 * n), "cleared");
    expect_read(RegCntSlide, "cleared");
    expect_read(RegCntSnapshot, "cleared");
    walk_auto = 1'b1;
    end_case();
  endtask

  // Counting 2^32 events is out of reach, so the counter is forced close to
  // the top with assertions paused over the jump. The model is out of step
  // until the COUNTER_CLEAR at the end.
  task automatic case_counter_wrap();
    logic [31:0] rdata;
    logic        slverr;
    begin_case("counter_wrap");
    $assertoff;
    @(posedge clk);
    force dut.event_count_q[0] = 32'hFFFF_FFFD;
    @(negedge clk);
    release dut.event_count_q[0];
    idle(2);
    $asserton;
    accept = 1'b1;
    idle(2);
    clear_events();
    apb_read(RegCntEvents, rdata, slverr);
    check_eq(rdata, 32'hFFFF_FFFF, "CNT_EVENTS below the top");
    accept = 1'b1;
    idle(3);
    clear_events();
    apb_read(RegCntEvents, rdata, slverr);
    check_eq(rdata, 32'h0000_0002, "CNT_EVENTS wrapped");
    apb_write(RegCounterClear, 32'h1);
    expect_read(RegCntEvents, "cleared after wrap");
    end_case();
  endtask

  task automatic case_write_meets_update();
    logic [31:0] rdata;
    logic        slverr;
    int          waits;
    begin_case("write_meets_update");

    // W1C of ERR_SEQ_GAP while a new ERR_SEQ_GAP arrives
    pulse_report(EvAdd, 1'b1, ErrSeqGap);
    apb_transfer(1'b1, RegErrStatus, 32'h0000_0002, 4'hF, rdata, slverr, waits, MeetAccess,
                 MeetSeqGap);
    check(waits == 0 && !slverr, "W1C transfer");
    check(model_err_status[ErrSeqGap] === 1'b1, "model keeps the bit");
    expect_read(RegErrStatus, "W1C meets same error");

    // W1C of ERR_SEQ_GAP while ERR_UNKNOWN arrives
    apb_transfer(1'b1, RegErrStatus, 32'h0000_0002, 4'hF, rdata, slverr, waits, MeetAccess,
                 MeetUnknown);
    expect_read(RegErrStatus, "W1C meets other error");
    check(model_err_status[ErrSeqGap] === 1'b0, "model clears bit 1");

    // COUNTER_CLEAR while counters increment
    pulse_report(EvExecute, 1'b1, ErrNone);
    apb_transfer(1'b1, RegCounterClear, 32'h1, 4'hF, rdata, slverr, waits, MeetAccess, MeetExecute);
    expect_read(RegCntExecute, "clear meets increment");
    expect_read(RegCntRecords, "clear meets increment");
    check_eq(model_count[SlotExecute], 32'h0, "model CNT_EXECUTE");
    apb_transfer(1'b1, RegCounterClear, 32'h1, 4'hF, rdata, slverr, waits, MeetAccess, MeetAccept);
    expect_read(RegCntEvents, "clear meets accept");
    check_eq(model_count[SlotEvents], 32'h0, "model CNT_EVENTS");

    // Read in the access cycle of an increment returns the old value
    accept = 1'b1;
    idle(5);
    clear_events();
    apb_transfer(1'b0, RegCntEvents, 32'h0, 4'h0, rdata, slverr, waits, MeetAccess, MeetAccept);
    check_eq(rdata, 32'd5, "read meets increment");
    expect_read(RegCntEvents, "after the increment");
    check_eq(model_count[SlotEvents], 32'd6, "model CNT_EVENTS");

    // An increment in the setup cycle is already visible in the access cycle
    apb_transfer(1'b0, RegCntEvents, 32'h0, 4'h0, rdata, slverr, waits, MeetSetup, MeetAccept);
    check_eq(rdata, 32'd7, "read after setup-cycle increment");
    end_case();
  endtask

  task automatic case_stash_level();
    logic [31:0] rdata;
    logic        slverr;
    int          waits;
    begin_case("stash_level");
    apply_reset();
    expect_read(RegStashLevel, "after reset");

    // A count that rises in the access cycle is in the high water of that read
    apb_transfer(1'b0, RegStashLevel, 32'h0, 4'h0, rdata, slverr, waits, MeetAccess, MeetStashRise);
    check_eq(rdata, 32'h0001_0001, "first entry in the access cycle");
    idle(2);
    expect_read(RegStashLevel, "first entry");
    apb_transfer(1'b0, RegStashLevel, 32'h0, 4'h0, rdata, slverr, waits, MeetAccess, MeetStashRise);
    check_eq(rdata, 32'h0002_0002, "second entry in the access cycle");
    apb_transfer(1'b0, RegStashLevel, 32'h0, 4'h0, rdata, slverr, waits, MeetSetup, MeetStashRise);
    check_eq(rdata, 32'h0003_0003, "third entry in the setup cycle");

    stash_count = 5'd3;
    idle();
    expect_read(RegStashLevel);
    stash_count = 5'd16;
    idle();
    expect_read(RegStashLevel);
    check_eq(32'(model_stash_high), 32'd16, "model high water");
    stash_count = 5'd2;
    idle();
    expect_read(RegStashLevel);
    apb_write(RegCounterClear, 32'h1);
    expect_read(RegStashLevel, "high water is no counter");
    for (int round = 0; round < 50; round++) begin
      stash_count = 5'($urandom_range(16));
      idle($urandom_range(3));
      expect_read(RegStashLevel);
    end
    stash_count = '0;
    end_case();
  endtask

  // A slide that loses a level raises ERR_OVF_FULL beside the records
  task automatic case_slide_loss();
    logic [31:0] rdata;
    logic        slverr;
    int          waits;
    begin_case("slide_loss");
    apb_write(RegErrStatus, 32'hFFFF_FFFF);
    apb_write(RegCounterClear, 32'h1);

    ovf_lost = 1'b1;
    idle();
    clear_events();
    expect_read(RegErrStatus, "after a loss");
    check_eq(model_err_status, 32'h0000_0100, "model ERR_STATUS");
    expect_read(RegCntErrBase + 12'(4 * ErrOvfFull), "after a loss");
    check_eq(model_count[NumCounters+ErrOvfFull-1], 32'd1, "model CNT_ERR[8]");

    // A loss and a record of the same error in one cycle count twice
    drive_report(EvAdd, 1'b1, ErrOvfFull);
    ovf_lost = 1'b1;
    idle();
    clear_events();
    apb_transfer(1'b0, RegCntErrBase + 12'(4 * ErrOvfFull), 32'h0, 4'h0, rdata, slverr, waits);
    check_eq(rdata, 32'd3, "loss beside a record");

    // A loss in the access cycle of its W1C keeps the bit
    apb_transfer(1'b1, RegErrStatus, 32'h0000_0100, 4'hF, rdata, slverr, waits, MeetAccess,
                 MeetSlideLoss);
    expect_read(RegErrStatus, "loss meets W1C");
    check_eq(model_err_status, 32'h0000_0100, "model ERR_STATUS after W1C");
    apb_write(RegErrStatus, 32'h0000_0100);
    expect_read(RegErrStatus, "W1C alone");

    // COUNTER_CLEAR wins over a loss in its access cycle
    apb_transfer(1'b1, RegCounterClear, 32'h1, 4'hF, rdata, slverr, waits, MeetAccess,
                 MeetSlideLoss);
    apb_transfer(1'b0, RegCntErrBase + 12'(4 * ErrOvfFull), 32'h0, 4'h0, rdata, slverr, waits);
    check_eq(rdata, 32'd0, "clear meets a loss");
    expect_read(RegErrStatus, "bit set by the loss");

    // Losses at random beside records of every kind
    for (int cycle = 0; cycle < 500; cycle++) begin
      ovf_lost = $urandom_range(3) == 0;
      report   = '0;
      if ($urandom_range(1)) begin
        drive_report(EvAdd, 1'b0, ($urandom_range(1) == 0) ? ErrOvfFull : error_e'($urandom_range(
                     ErrLast, ErrFirst)));
      end
      idle();
    end
    clear_events();
    expect_read(RegErrStatus, "after random losses");
    for (int n = ErrFirst; n <= ErrLast; n++) expect_read(RegCntErrBase + 12'(4 * n), "random");
    end_case();
  endtask

  task automatic case_reset_mid_traffic();
    logic [31:0] rdata;
    logic        slverr;
    int          waits;
    begin_case("reset_mid_traffic");
    apb_write(RegIrqEnable, 32'h0001_0FFE);
    pulse_report(EvDelete, 1'b0, ErrUnknown);
    accept = 1'b1;
    refill = 1'b1;
    stale  = 16'h0001;
    idle();
    check(irq === 1'b1, "irq before reset");

    // Reset lands in the access phase of a read
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = RegId;
    idle();
    penable = 1'b1;
    #1;
    rst_n = 1'b0;
    #1;
    check(pready === 1'b0 && pslverr === 1'b0 && irq === 1'b0, "outputs fall with reset");
    for (int cycle = 0; cycle < 4; cycle++) begin
      idle();
      check(pready === 1'b0 && pslverr === 1'b0 && irq === 1'b0 && prdata === '0,
            "outputs low in reset");
    end

    // The stalled transfer still completes after reset
    clear_events();
    rst_n = 1'b1;
    waits = 0;
    while (!pready && waits < 4) begin
      idle();
      waits++;
    end
    check(pready === 1'b1, "stalled access completes");
    check_eq(prdata, IdValue, "stalled access data");
    idle();
    psel    = 1'b0;
    penable = 1'b0;
    stale   = 16'h0;
    idle();
    check_all_registers("after reset");
    end_case();

    begin_case("access_first_cycle_after_reset");
    rst_n = 1'b0;
    idle(3);
    // Setup phase in the first cycle with reset released
    rst_n = 1'b1;
    apb_transfer(1'b0, RegVersion, 32'h0, 4'h0, rdata, slverr, waits);
    check(waits == 0, "no wait state");
    check_eq(rdata, VersionValue, "VERSION");
    check(!slverr, "no error");

    rst_n = 1'b0;
    idle(3);
    rst_n = 1'b1;
    apb_transfer(1'b1, RegIrqEnable, 32'hFFFF_FFFF, 4'hF, rdata, slverr, waits);
    check(waits == 0 && !slverr, "write right after reset");
    expect_read(RegIrqEnable, "written right after reset");

    rst_n = 1'b0;
    idle(3);
    rst_n = 1'b1;
    apb_transfer(1'b0, 12'h03C, 32'h0, 4'h0, rdata, slverr, waits);
    check(waits == 0 && slverr === 1'b1, "unmapped right after reset");
    end_case();
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    rst_n            = 1'b1;
    psel             = 1'b0;
    penable          = 1'b0;
    pwrite           = 1'b0;
    paddr            = '0;
    pwdata           = '0;
    pstrb            = '0;
    pprot            = '0;
    init_done        = 1'b0;
    stale            = '0;
    epochs           = '0;
    stash_count      = '0;
    scrub_passes     = '0;
    clear_wait       = 1'b0;
    slide            = 1'b0;
    ovf_lost         = 1'b0;
    ovf_occupancy    = '0;
    ovf_high_water   = '0;
    snap_busy        = 1'b0;
    snap_done        = 1'b0;
    pulse_errors     = 0;
    snap_starts_seen = 0;
    reset_seen       = 1'b0;
    clear_events();

    // Reset falls before the first clock edge
    #1;
    rst_n = 1'b0;
    idle(4);
    rst_n = 1'b1;

    case_reset_values();
    case_unmapped();
    case_read_only();
    case_write_only();
    case_ovf_level();
    case_slide_count();
    case_snapshot();
    case_status_inputs();
    case_irq_enable_strobes();
    case_errors_w1c();
    case_irq();
    case_counters();
    case_counter_wrap();
    case_write_meets_update();
    case_stash_level();
    case_slide_loss();
    case_reset_mid_traffic();

    $display("regs: %0d passed, %0d failed", cases_passed, cases_failed);
    $finish;
  end

  initial begin
    #50ms;
    $display("regs: timeout");
    $fatal(1, "timeout");
  end

endmodule
