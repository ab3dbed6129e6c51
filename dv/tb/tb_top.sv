// =============================================================================
// tb_top.sv : top-level testbench for sdw_top
// =============================================================================

`timescale 1ns / 1ps

module tb_top;

  import sdw_pkg::*;
  import sdw_tb_pkg::*;

  // ---------------------------------------------------------------------------
  // Clock, reset and ports
  // ---------------------------------------------------------------------------
  logic                clk = 1'b0;
  logic                rst_n = 1'b1;
  logic                s_axis_tvalid = 1'b0;
  logic                s_axis_tready;
  logic [BeatW-1:0]    s_axis_tdata = '0;
  logic                m_axis_tvalid;
  logic                m_axis_tready = 1'b0;
  logic [BeatW-1:0]    m_axis_tdata;
  logic                m_axis_tlast;
  logic                psel = 1'b0;
  logic                penable = 1'b0;
  logic                pwrite = 1'b0;
  logic [ApbAddrW-1:0] paddr = '0;
  logic [ApbDataW-1:0] pwdata = '0;
  logic [3:0]          pstrb = '0;
  logic [2:0]          pprot = '0;
  logic                pready;
  logic [ApbDataW-1:0] prdata;
  logic                pslverr;
  logic                irq;

  always #1.25 clk = ~clk;

  sdw_top dut (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axis_tvalid (s_axis_tvalid),
    .s_axis_tready (s_axis_tready),
    .s_axis_tdata  (s_axis_tdata),
    .m_axis_tvalid (m_axis_tvalid),
    .m_axis_tready (m_axis_tready),
    .m_axis_tdata  (m_axis_tdata),
    .m_axis_tlast  (m_axis_tlast),
    .psel          (psel),
    .penable       (penable),
    .pwrite        (pwrite),
    .paddr         (paddr),
    .pwdata        (pwdata),
    .pstrb         (pstrb),
    .pprot         (pprot),
    .pready        (pready),
    .prdata        (prdata),
    .pslverr       (pslverr),
    .irq           (irq)
  );

  // ---------------------------------------------------------------------------
  // Test state
  // ---------------------------------------------------------------------------
  typedef enum int {
    PaceFixed,
    PaceRandom,
    PaceBurst
  } pace_e;

  typedef enum int {
    SourceGenerator,
    SourceDirected
  } source_e;

  string         test_name;
  int unsigned   seed;
  longint        event_budget;
  longint        cycle_limit;
  sdw_scoreboard scoreboard;
  sdw_sequence   directed;

  longint        cycle = 0;
  bit            reset_request = 1'b1;
  bit            drive_enable = 1'b0;
  pace_e         pace = PaceFixed;
  source_e       source = SourceGenerator;
  int            live_order_target = 0;
  bit            sink_random = 1'b0;
  bit            check_stalls = 1'b1;

  longint        events_fetched = 0;
  longint        events_accepted = 0;
  longint        release_cycle = 0;
  longint        first_accept_cycle = -1;
  longint        last_progress_cycle = 0;
  longint        input_stalls = 0;
  bit            input_throttled = 1'b0;
  bit            interleave_on = 1'b0;
  bit            offer_in_reset = 1'b0;
  bit            sink_hold = 1'b0;
  int            built_error_hits[NumErrors] = '{default: 0};

  // Pacing and backpressure draw from their own xorshift stream, so a run
  // repeats exactly for a given seed whatever the simulator does with $urandom.
  longint unsigned random_state = 64'h9E37_79B9_7F4A_7C15;

  function automatic int unsigned draw(int unsigned range);
    random_state ^= random_state << 13;
    random_state ^= random_state >> 7;
    random_state ^= random_state << 17;
    return int'(random_state[47:16] % range);
  endfunction

  function automatic void fail(string reason);
    scoreboard.fail(reason);
  endfunction

  function automatic void fail_figure(string reason);
    scoreboard.fail_figure(reason);
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!reset_request) rst_n <= 1'b1;
  end

  // Asserted mid-cycle to exercise the asynchronous path
  task automatic assert_reset();
    #0.4;
    reset_request = 1'b1;
    rst_n         = 1'b0;
    #0.2;
    check_reset_outputs("at assertion");
  endtask

  // Returns on the release edge
  task automatic release_reset(int cycles);
    repeat (cycles) @(posedge clk);
    #0.1;
    first_accept_cycle = -1;
    reset_request      = 1'b0;
    @(posedge clk);
    release_cycle       = cycle;
    last_progress_cycle = cycle;
  endtask

  function automatic void check_reset_outputs(string where);
    if (s_axis_tready || m_axis_tvalid || pready || pslverr || irq)
      fail($sformatf("outputs not low in reset (%s): tready=%0d tvalid=%0d pready=%0d pslverr=%0d irq=%0d",
                     where, s_axis_tready, m_axis_tvalid, pready, pslverr, irq));
  endfunction

  always @(posedge clk) begin
    if (!rst_n && scoreboard != null) check_reset_outputs("in reset");
  end

  // ---------------------------------------------------------------------------
  // Input driver and input monitor
  // ---------------------------------------------------------------------------
  bit offer_active = 1'b0;
  int idle_left = 0;

  function automatic int next_gap();
    case (pace)
      PaceFixed: return 1;
      PaceBurst: return 0;
      default:   return (draw(8) == 0) ? 0 : int'(draw(4));
    endcase
  endfunction

  function automatic bit fetch(output bit [BeatW-1:0] beat);
    if (interleave_on) return interleave_fetch(beat);
    if (!drive_enable) return 1'b0;
    if (source == SourceDirected) begin
      if (directed.beats.size() == 0) return 1'b0;
      beat = directed.beats.pop_front();
    end else begin
      if (events_fetched >= event_budget) return 1'b0;
      if (live_order_target > 0 && sdw_model_live_orders() >= live_order_target) return 1'b0;
      sdw_gen_next(beat);
    end
    events_fetched++;
    return 1'b1;
  endfunction

  always @(posedge clk) begin
    bit [BeatW-1:0] beat;
    if (rst_n && s_axis_tvalid && s_axis_tready) begin
      scoreboard.accept(s_axis_tdata, cycle, events_accepted);
      recovery_accept(s_axis_tdata);
      events_accepted++;
      last_progress_cycle = cycle;
      if (first_accept_cycle < 0) first_accept_cycle = cycle;
    end
    if (rst_n && s_axis_tvalid && !s_axis_tready && first_accept_cycle >= 0) begin
      input_stalls++;
      input_throttled = 1'b1;
      scoreboard.stall(int'(s_axis_tdata[11:8]));
      if (check_stalls)
        fail_figure($sformatf("s_axis_tready low at cycle %0d with beat %0d offered", cycle,
                              events_accepted));
    end

    if (reset_request) begin
      s_axis_tvalid <= offer_in_reset;
      offer_active = 1'b0;
      idle_left    = 0;
    end else begin
      if (s_axis_tvalid && s_axis_tready && rst_n) begin
        offer_active = 1'b0;
        idle_left    = next_gap();
      end
      if (!offer_active) begin
        if (idle_left > 0) begin
          idle_left--;
          s_axis_tvalid <= 1'b0;
        end else if (fetch(beat)) begin
          s_axis_tdata  <= beat;
          s_axis_tvalid <= 1'b1;
          offer_active = 1'b1;
        end else begin
          s_axis_tvalid <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output sink and output monitor
  // ---------------------------------------------------------------------------
  int ready_percent = 100;

  always @(posedge clk) begin
    if (sink_hold) begin
      m_axis_tready <= 1'b0;
    end else if (sink_random) begin
      if (cycle % 256 == 0) begin
        case (draw(4))
          0:       ready_percent = 10;
          1:       ready_percent = 50;
          2:       ready_percent = 85;
          default: ready_percent = 100;
        endcase
      end
      m_axis_tready <= draw(100) < ready_percent;
    end else begin
      m_axis_tready <= 1'b1;
    end
  end

  bit [BeatW-1:0] record_beats[$];
  bit             beat_waiting = 1'b0;
  longint         beat_first_valid = 0;
  longint         record_first_valid = 0;
  bit             output_held = 1'b0;
  bit [BeatW-1:0] held_data;
  bit             held_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      record_beats.delete();
      beat_waiting = 1'b0;
      output_held  = 1'b0;
    end else begin
      if (output_held && (!m_axis_tvalid || m_axis_tdata != held_data || m_axis_tlast != held_last))
        fail($sformatf("m_axis beat changed or withdrawn while stalled at cycle %0d", cycle));
      if (m_axis_tvalid && !beat_waiting) begin
        beat_waiting     = 1'b1;
        beat_first_valid = cycle;
      end

      if (m_axis_tvalid && m_axis_tready) begin
        if (record_beats.size() == 0) record_first_valid = beat_first_valid;
        record_beats.push_back(m_axis_tdata);
        beat_waiting = 1'b0;
        output_held  = 1'b0;
        if (m_axis_tlast || record_beats.size() > 2) begin
          if (!m_axis_tlast) fail($sformatf("record runs past 2 beats at cycle %0d", cycle));
          if (!recovery_output(record_beats)) scoreboard.record(record_beats, record_first_valid);
          record_beats.delete();
          last_progress_cycle = cycle;
        end
      end else if (m_axis_tvalid) begin
        output_held = 1'b1;
        held_data   = m_axis_tdata;
        held_last   = m_axis_tlast;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Port trace for debug, up to the cycle given by +trace_io
  // ---------------------------------------------------------------------------
  longint trace_until = 0;

  always @(posedge clk) begin
    if (cycle < trace_until && rst_n) begin
      if (s_axis_tvalid)
        $display("TRACE %0d in  ready=%0d %s", cycle, s_axis_tready, describe_event(s_axis_tdata));
      if (m_axis_tvalid)
        $display("TRACE %0d out ready=%0d last=%0d %s", cycle, m_axis_tready, m_axis_tlast,
                 describe_beat(m_axis_tdata));
    end
  end

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (scoreboard != null && rst_n) begin
      if (cycle - last_progress_cycle > 20000 && (offer_active || scoreboard.outstanding() > 0)) begin
        fail($sformatf("no progress for 20000 cycles at cycle %0d, %0d records outstanding",
                       cycle, scoreboard.outstanding()));
        finish_test();
      end
      if (cycle > cycle_limit) begin
        fail($sformatf("cycle limit %0d reached", cycle_limit));
        finish_test();
      end
    end
  end

  // ---------------------------------------------------------------------------
  // APB master
  // ---------------------------------------------------------------------------
  // Signals change 0.1 ns after an edge and pready is sampled on the edge.
  // Blocking writes are used because nonblocking writes from these tasks were
  // lost between back-to-back calls under Verilator timing.
  task automatic apb_read_access(input logic [ApbAddrW-1:0] address,
                                 output logic [ApbDataW-1:0] data, output bit error);
    #0.1;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = address;
    pstrb   = '0;
    @(posedge clk);
    #0.1;
    penable = 1'b1;
    @(posedge clk);
    while (!pready) @(posedge clk);
    data  = prdata;
    error = pslverr;
    #0.1;
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_write_access(input logic [ApbAddrW-1:0] address,
                                  input logic [ApbDataW-1:0] data, input logic [3:0] strobe);
    #0.1;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = address;
    pwdata  = data;
    pstrb   = strobe;
    @(posedge clk);
    #0.1;
    penable = 1'b1;
    @(posedge clk);
    while (!pready) @(posedge clk);
    if (pslverr) fail($sformatf("APB write to 0x%03h returned pslverr", address));
    #0.1;
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
  endtask

  // Every task call is inlined, and under --timing every copy lands in the
  // one C++ coroutine of the test process. APB accesses therefore run in a
  // process of their own and a call only hands over its request, which keeps
  // that coroutine, and the build time, small.
  bit                  apb_pending = 1'b0;
  bit                  apb_is_write;
  logic [ApbAddrW-1:0] apb_address;
  logic [ApbDataW-1:0] apb_wdata;
  logic [3:0]          apb_strobe;
  logic [ApbDataW-1:0] apb_rdata;
  bit                  apb_error;

  initial begin
    forever begin
      wait (apb_pending);
      if (apb_is_write) apb_write_access(apb_address, apb_wdata, apb_strobe);
      else apb_read_access(apb_address, apb_rdata, apb_error);
      apb_pending = 1'b0;
    end
  end

  task automatic apb_read(input logic [ApbAddrW-1:0] address, output logic [ApbDataW-1:0] data,
                          output bit error);
    apb_is_write = 1'b0;
    apb_address  = address;
    apb_pending  = 1'b1;
    wait (!apb_pending);
    data  = apb_rdata;
    error = apb_error;
  endtask

  task automatic apb_write(input logic [ApbAddrW-1:0] address, input logic [ApbDataW-1:0] data,
                           input logic [3:0] strobe = 4'hF);
    apb_is_write = 1'b1;
    apb_address  = address;
    apb_wdata    = data;
    apb_strobe   = strobe;
    apb_pending  = 1'b1;
    wait (!apb_pending);
  endtask

  task automatic expect_register(input string name, input logic [ApbAddrW-1:0] address,
                                 input logic [ApbDataW-1:0] expected);
    logic [ApbDataW-1:0] data;
    bit                  error;
    apb_read(address, data, error);
    if (error || data !== expected) begin
      fail($sformatf("register %s (0x%03h) expected 0x%08h actual 0x%08h pslverr=%0d", name,
                     address, expected, data, error));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Register checks against the model
  // ---------------------------------------------------------------------------
  function automatic logic [ApbDataW-1:0] model_stale_bits();
    logic [ApbDataW-1:0] bits = '0;
    for (int b = 0; b < NumBooks; b++) bits[b] = sdw_model_stale(b) != 0;
    return bits;
  endfunction

  // Occupancy from the model, high water from the records as they left
  function automatic logic [ApbDataW-1:0] expected_ovf_level();
    int high = scoreboard.ovf_high > 511 ? 511 : scoreboard.ovf_high;
    return (sdw_model_counter('h028) & 32'h1FF) | (ApbDataW'(high) << 16);
  endfunction

  function automatic logic [ApbDataW-1:0] model_epochs(int first_book);
    logic [ApbDataW-1:0] bits = '0;
    for (int b = 0; b < 8; b++) bits[4*b+:4] = 4'(sdw_model_epoch(first_book + b));
    return bits;
  endfunction

  function automatic string register_name(int offset);
    case (offset)
      'h000:   return "ID";
      'h004:   return "VERSION";
      'h008:   return "STATUS";
      'h00C:   return "STALE";
      'h010:   return "ERR_STATUS";
      'h014:   return "IRQ_ENABLE";
      'h018:   return "IRQ_STATUS";
      'h020:   return "SNAP_CTRL";
      'h024:   return "SNAP_STATUS";
      'h028:   return "OVF_LEVEL";
      'h02C:   return "STASH_LEVEL";
      'h030:   return "SCRUB_STATUS";
      'h034:   return "EPOCH_LO";
      'h038:   return "EPOCH_HI";
      'h040:   return "CNT_EVENTS";
      'h044:   return "CNT_RECORDS";
      'h048:   return "CNT_ADD";
      'h04C:   return "CNT_MODIFY";
      'h050:   return "CNT_DELETE";
      'h054:   return "CNT_EXECUTE";
      'h058:   return "CNT_CLEAR";
      'h05C:   return "CNT_REFILL";
      'h090:   return "CNT_SLIDE";
      'h094:   return "CNT_SNAPSHOT";
      default: return $sformatf("CNT_ERR[%0d]", (offset - 'h060) / 4);
    endcase
  endfunction

  // Every readable register the model predicts
  task automatic check_registers_against_model();
    int unsigned expected;
    int          checked = 0;
    for (int offset = 0; offset <= 'h094; offset += 4) begin
      expected = offset == 'h028 ? expected_ovf_level() : sdw_model_counter(offset);
      if (offset == 'h01C || offset == 'h03C || offset == 'h060 || expected == Unmodeled) continue;
      expect_register(register_name(offset), ApbAddrW'(offset), expected);
      checked++;
    end
    if (checked < 20) fail($sformatf("model predicts only %0d registers", checked));
    if (sdw_model_audit() != 0) fail("model audit found faults");
    for (int n = 1; n < NumErrors; n++) built_error_hits[n] += sdw_model_err_count(n);
  endtask

  // Reset values, read before any event can be accepted
  task automatic check_reset_registers();
    expect_register("ID", RegId, IdValue);
    expect_register("VERSION", RegVersion, VersionValue);
    expect_register("STALE", RegStale, '0);
    expect_register("ERR_STATUS", RegErrStatus, '0);
    expect_register("IRQ_ENABLE", RegIrqEnable, '0);
    expect_register("EPOCH_LO", RegEpochLo, '0);
    expect_register("EPOCH_HI", RegEpochHi, '0);
    for (int offset = 'h040; offset <= 'h058; offset += 4)
      expect_register(register_name(offset), ApbAddrW'(offset), '0);
    for (int offset = 'h064; offset <= 'h08C; offset += 4)
      expect_register(register_name(offset), ApbAddrW'(offset), '0);
  endtask

  // ---------------------------------------------------------------------------
  // Bring-up after reset
  // ---------------------------------------------------------------------------
  // Entered on the release edge: the first beat is already offered and the
  // first APB access starts in the same cycle.
  task automatic bring_up();
    logic [ApbDataW-1:0] data;
    bit                  error;
    longint              last_busy_read = -1;
    longint              first_done_read = -1;

    check_reset_registers();

    while (first_done_read < 0) begin
      apb_read(RegStatus, data, error);
      if (error) fail("STATUS read returned pslverr during initialization");
      if (data[0]) first_done_read = cycle;
      else last_busy_read = cycle;
      if (cycle - release_cycle > 3 * OrdSetsPerHalf) begin
        fail("STATUS.INIT_DONE never rose");
        finish_test();
      end
    end

    while (drive_enable && first_accept_cycle < 0 && cycle - first_done_read < 4) @(posedge clk);
    $display("INFO init: INIT_DONE read at %0d cycles, first beat accepted at %0d cycles",
             first_done_read - release_cycle,
             first_accept_cycle < 0 ? -1 : first_accept_cycle - release_cycle);
    if (first_accept_cycle >= 0 && first_accept_cycle <= last_busy_read)
      fail($sformatf("beat accepted at cycle %0d before INIT_DONE (read 0 at cycle %0d)",
                     first_accept_cycle, last_busy_read));
    if (first_accept_cycle >= 0 && first_accept_cycle - release_cycle < OrdSetsPerHalf)
      fail($sformatf("beat accepted %0d cycles after reset, before the table was written",
                     first_accept_cycle - release_cycle));
    if (drive_enable && (first_accept_cycle < 0 || first_accept_cycle > first_done_read + 2))
      fail("s_axis_tready did not rise after INIT_DONE");
  endtask

  // ---------------------------------------------------------------------------
  // Completion
  // ---------------------------------------------------------------------------
  function automatic bit source_empty();
    if (source == SourceDirected) return directed.beats.size() == 0;
    if (live_order_target > 0 && sdw_model_live_orders() >= live_order_target) return 1'b1;
    return events_fetched >= event_budget;
  endfunction

  task automatic wait_drained();
    longint drained_cycle;
    while (!(source_empty() && !offer_active && scoreboard.outstanding() == 0)) @(posedge clk);

    // Slides of the last triggers, replayed ones in particular, can end well
    // after the last record. Registers are read only once they have ended.
    drained_cycle = cycle;
    while (scoreboard.slides_outstanding() != 0 && cycle - drained_cycle < SlideDrainLimit) @(posedge clk);
    if (scoreboard.slides_outstanding() != 0)
      fail($sformatf("%0d slides still running %0d cycles after the last record",
                     scoreboard.slides_outstanding(), SlideDrainLimit));
    repeat (64) @(posedge clk);
  endtask

  task automatic start_traffic(source_e new_source, int profile, int unsigned profile_seed,
                               longint budget);
    source            = new_source;
    events_fetched    = 0;
    event_budget      = budget;
    if (new_source == SourceGenerator) sdw_gen_init(profile_seed, profile);
    drive_enable = 1'b1;
  endtask

  // Full reset of design, model and queues. Traffic is armed while reset is
  // held, so the first beat is offered in the first cycle after release. The
  // work runs in its own process for the reason given at the APB master.
  bit          restart_pending = 1'b0;
  source_e     restart_source;
  int          restart_profile;
  int unsigned restart_seed;
  longint      restart_budget;

  initial begin
    forever begin
      wait (restart_pending);
      drive_enable = 1'b0;
      assert_reset();
      sdw_model_reset();
      scoreboard.flush();
      start_traffic(restart_source, restart_profile, restart_seed, restart_budget);
      release_reset(16);
      bring_up();
      restart_pending = 1'b0;
    end
  end

  task automatic restart(source_e new_source, int profile, int unsigned profile_seed,
                         longint budget);
    restart_source  = new_source;
    restart_profile = profile;
    restart_seed    = profile_seed;
    restart_budget  = budget;
    restart_pending = 1'b1;
    wait (!restart_pending);
  endtask

  bit     assertions_off = 1'b0;
  longint assert_on_cycle = 0;

  function automatic void finish_test();
    int failures;
    fill_report();
    scoreboard.slide_summary();
    scoreboard.latency_summary();
    if (assertions_off) fail("assertions were off");
    $display("INFO records: %0d dropped events showed the order's side and best count",
             scoreboard.order_side_records);
    failures = scoreboard.failures;
    $display("RESULT test=%s seed=%0d events=%0d records=%0d mismatches=%0d max_latency=%0d stalls=%0d stopped=%0d stopped_max=%0d slide_max=%0d refill_max=%0d figures=%0d checks=%0d failures=%0d %s",
             test_name, seed, events_accepted, scoreboard.records, scoreboard.mismatches,
             scoreboard.max_latency, input_stalls, scoreboard.count_stopped(),
             scoreboard.worst_stopped_latency(), scoreboard.worst_slide_time(), fill_remove_max(),
             scoreboard.figure_failures, scoreboard.check_failures, failures,
             failures == 0 ? "PASS" : "FAIL");
    if (failures != 0) $fatal(1, "test %s failed", test_name);
    $finish;
  endfunction

  // ---------------------------------------------------------------------------
  // Directed sequences
  // ---------------------------------------------------------------------------
  function automatic int base_price(int book);
    return 1000 * (book + 1);
  endfunction

  function automatic bit [OrderIdW-1:0] order_id(int book, int serial);
    return {8'h5A, 4'(book), 20'h0, 32'(serial)};
  endfunction

  // Execute empties the best level, then an add lands at that price
  function automatic void corner_refill_race(int book);
    int p = base_price(book);
    directed.add(book, 0, order_id(book, 1), p, 5);
    directed.add(book, 0, order_id(book, 2), p - 1, 7);
    directed.add(book, 1, order_id(book, 3), p + 2, 4);
    directed.add(book, 1, order_id(book, 4), p + 3, 6);
    directed.execute(book, order_id(book, 1), 5);
    directed.add(book, 0, order_id(book, 5), p, 9);
    directed.delete_order(book, order_id(book, 3));
    directed.add(book, 1, order_id(book, 6), p + 2, 1);
    directed.execute(book, order_id(book, 5), 2);
    directed.execute(book, order_id(book, 5), 7);
    directed.add(book, 0, order_id(book, 7), p, 3);
    directed.execute(book, order_id(book, 6), 1);
    directed.execute(book, order_id(book, 4), 6);
    directed.add(book, 1, order_id(book, 8), p + 3, 2);
  endfunction

  // Every event type on one order ID, one event per slot
  function automatic void corner_same_order(int book);
    int                p = base_price(book);
    bit [OrderIdW-1:0] id = order_id(book, 100);
    directed.add(book, 1, id, p, 10);
    directed.modify(book, id, p, 20);
    directed.modify(book, id, p + 5, 20);
    directed.execute(book, id, 5);
    directed.modify(book, id, p + 1, 7);
    directed.execute(book, id, 7);
    directed.add(book, 1, id, p + 2, 3);
    directed.delete_order(book, id);
    directed.add(book, 0, id, p - 2, 1);
    directed.modify(book, id, p - 3, 1);
    directed.execute(book, id, 1);
    directed.add(book, 0, id, p - 2, 4);
    directed.delete_order(book, id);
  endfunction

  // IDs on one set: h0 alone, then h0 and h1 together to reach the stash
  function automatic void corner_same_set(int book, int orders, bit expect_full);
    bit [OrderIdW-1:0] null_space[$];
    bit [OrderIdW-1:0] base = order_id(book, 200);
    bit [OrderIdW-1:0] ids[$];
    bit [OrderIdW-1:0] id;
    int unsigned       model_set0;
    int unsigned       model_set1;
    int                p = base_price(book);

    for (int i = 1; i <= 6; i++) begin
      id = base ^ (64'(i) | (64'(i) << 13));
      if (hash_set0(4'(book), id) != hash_set0(4'(book), base))
        $fatal(1, "crafted ID misses the set");
      directed.add(book, 1, id, p + i, 2);
    end
    for (int i = 1; i <= 6; i++) directed.delete_order(book, base ^ (64'(i) | (64'(i) << 13)));

    hash_null_space(null_space);
    for (int i = 0; i < orders; i++) begin
      id = base;
      for (int j = 0; j < 6; j++) if (i[j]) id ^= null_space[j];
      if (hash_set0(4'(book), id) != hash_set0(4'(book), base) ||
          hash_set1(4'(book), id) != hash_set1(4'(book), base))
        $fatal(1, "crafted ID misses the set pair");
      sdw_model_hash(book, id, model_set0, model_set1);
      if (model_set0 != hash_set0(4'(book), id) || model_set1 != hash_set1(4'(book), id))
        fail($sformatf("model hashes ID %h to sets %0d/%0d, expected %0d/%0d", id, model_set0,
                       model_set1, hash_set0(4'(book), id), hash_set1(4'(book), id)));
      ids.push_back(id);
    end
    foreach (ids[i]) directed.add(book, i % 2, ids[i], (i % 2 != 0) ? p + 10 + i : p - 10 - i, 1 + i);
    if (expect_full) return;

    directed.delete_order(book, ids[2]);
    directed.add(book, 1, ids[2] ^ null_space[7], p + 40, 5);
    directed.modify(book, ids[10], p - 30, 8);
    directed.execute(book, ids[11], 12);
    directed.delete_order(book, ids[9]);
    directed.add(book, 0, ids[9], p - 5, 6);
    directed.execute(book, ids[9], 1);
    directed.delete_order(book, ids[0]);
    directed.delete_order(book, ids[1]);
  endfunction

  // Bid at or above the ask
  function automatic void corner_crossed(int book);
    int p = base_price(book);
    directed.add(book, 0, order_id(book, 300), p + 5, 10);
    directed.add(book, 1, order_id(book, 301), p, 4);
    directed.add(book, 1, order_id(book, 302), p + 5, 4);
    directed.delete_order(book, order_id(book, 301));
    directed.delete_order(book, order_id(book, 302));
    directed.add(book, 1, order_id(book, 303), p + 5, 1);
    directed.modify(book, order_id(book, 300), p + 4, 10);
    directed.modify(book, order_id(book, 303), p + 6, 1);
  endfunction

  // Best order moved below the ladder and back
  function automatic void corner_modify_below_ladder(int book);
    int p = base_price(book);
    for (int i = 0; i < 40; i++) directed.add(book, 1, order_id(book, 400 + i), p + i, 10 + i);
    directed.modify(book, order_id(book, 400), p + 100, 10);
    directed.modify(book, order_id(book, 401), p + 3000, 11);
    directed.modify(book, order_id(book, 439), p + 50, 49);
    directed.modify(book, order_id(book, 400), p - 1, 10);
    directed.modify(book, order_id(book, 402), p + 38, 7);
    for (int i = 0; i < 40; i++) directed.add(book, 0, order_id(book, 500 + i), p - 5 - i, 1);
    directed.modify(book, order_id(book, 500), p - 1200, 1);
    directed.delete_order(book, order_id(book, 501));
  endfunction

  // Clear with traffic of the book right behind it
  function automatic void corner_clear_then_events(int book);
    int p = base_price(book);
    directed.add(book, 0, order_id(book, 600), p, 10);
    directed.add(book, 1, order_id(book, 601), p + 1, 10);
    directed.clear(book);
    directed.add(book, 0, order_id(book, 600), p - 20, 3);
    directed.modify(book, order_id(book, 600), p - 21, 4);
    directed.delete_order(book, order_id(book, 601));
    directed.clear(book);
    directed.clear(book);
    directed.add(book, 1, order_id(book, 601), p + 30, 2);
    directed.delete_order(book, order_id(book, 601));
    directed.add(book, 1, order_id(book, 602), p + 30, 2);
  endfunction

  // All books in turn, one event per slot
  function automatic void corner_interleaved(int rounds);
    for (int r = 0; r < rounds; r++)
      for (int b = 0; b < NumBooks; b++)
        directed.add(b, r % 2, order_id(b, 700 + r), base_price(b) + ((r % 2 != 0) ? 500 + r : -500 - r),
                     r + 1);
    for (int r = 0; r < rounds; r++)
      for (int b = 0; b < NumBooks; b++)
        if (r % 3 == 0) directed.delete_order(b, order_id(b, 700 + r));
        else directed.execute(b, order_id(b, 700 + r), 1);
  endfunction

  // One case for each error row that is built
  function automatic void error_rows();
    int p;

    p = base_price(0);
    directed.add(0, 0, order_id(0, 1), p, 10);
    directed.skip_sequence(0, 3);
    directed.add(0, 0, order_id(0, 2), p - 1, 10);
    directed.delete_order(0, order_id(0, 1));
    directed.clear(0);
    directed.add(0, 0, order_id(0, 3), p, 10);

    p = base_price(1);
    directed.push(0, 1, 0, order_id(1, 1), p, 1);
    directed.push(6, 1, 0, order_id(1, 2), p, 1);
    directed.push(7, 1, 1, order_id(1, 3), p, 1);
    directed.add(1, 1, order_id(1, 4), p, 1);

    p = base_price(2);
    directed.add(2, 0, order_id(2, 1), p, 10);
    directed.add(2, 0, order_id(2, 1), p - 1, 10);

    p = base_price(3);
    directed.add(3, 1, order_id(3, 1), p, 10);
    directed.delete_order(3, order_id(3, 2));

    p = base_price(4);
    directed.add(4, 1, order_id(4, 1), p, 0);
    directed.add(5, 1, order_id(5, 9), base_price(5), 8);
    directed.execute(5, order_id(5, 9), 0);
    directed.add(4, 1, order_id(4, 2), p, 3);

    p = base_price(6);
    directed.add(6, 0, order_id(6, 1), p, 10);
    directed.execute(6, order_id(6, 1), 15);
    directed.add(6, 0, order_id(6, 2), p, 10);

    corner_same_set(7, 25, 1'b1);

    p = base_price(8);
    directed.add(8, 1, order_id(8, 1), p, 32'hFFFF_FFF0);
    directed.add(8, 1, order_id(8, 2), p, 32'h20);

    p = base_price(9);
    directed.add(9, 1, order_id(9, 1), p, 5);
    directed.add(9, 1, order_id(9, 2), p + 4500, 5);
    p = base_price(10);
    directed.add(10, 0, order_id(10, 1), p, 5);
    directed.add(10, 0, order_id(10, 2), p + 400, 5);
    p = base_price(11);
    directed.add(11, 0, order_id(11, 1), p, 5);
    directed.modify(11, order_id(11, 1), p - 5000, 5);

    for (int b = 0; b < 11; b++) begin
      directed.clear(b);
      directed.add(b, 1, order_id(b, 50), base_price(b) + 7, 7);
    end
  endfunction

  // An error, then the book's next event or clear in the very next slot. The
  // error's stale request reaches ingress after the clear has started, and
  // the event right behind an error must still be dropped.
  function automatic void late_error_rows();
    int p;

    p = base_price(12);
    directed.add(12, 0, order_id(12, 1), p, 10);
    directed.delete_order(12, order_id(12, 99));
    directed.clear(12);
    directed.add(12, 0, order_id(12, 2), p - 1, 4);
    directed.add(12, 1, order_id(12, 3), p + 1, 6);
    directed.execute(12, order_id(12, 2), 1);

    p = base_price(13);
    directed.add(13, 1, order_id(13, 1), p, 5);
    directed.execute(13, order_id(13, 1), 9);
    directed.add(13, 1, order_id(13, 2), p + 1, 3);
    directed.add(13, 0, order_id(13, 3), p - 1, 3);
    directed.clear(13);
    directed.add(13, 1, order_id(13, 4), p + 2, 2);

    p = base_price(14);
    directed.add(14, 1, order_id(14, 1), p, 5);
    directed.add(14, 1, order_id(14, 2), p + 4500, 5);
    directed.add(14, 1, order_id(14, 3), p + 1, 5);
    directed.clear(14);
    directed.add(14, 1, order_id(14, 4), p + 3, 5);
    directed.delete_order(14, order_id(14, 4));

    p = base_price(15);
    directed.add(15, 0, order_id(15, 1), p, 5);
    directed.add(15, 0, order_id(15, 1), p - 1, 5);
    directed.clear(15);
    directed.add(15, 0, order_id(15, 2), p - 2, 8);
  endfunction

  // ---------------------------------------------------------------------------
  // Register behaviour
  // ---------------------------------------------------------------------------
  task automatic check_register_rules();
    logic [ApbDataW-1:0] data;
    bit                  error;
    logic [ApbDataW-1:0] errors;
    logic [ApbDataW-1:0] stale;
    logic [ApbDataW-1:0] enable;
    logic [ApbDataW-1:0] irq_status;

    // Unmapped and unaligned addresses
    apb_read(RegUnmapped, data, error);
    if (!error || data !== '0)
      fail($sformatf("unmapped read: pslverr=%0d data=0x%08h", error, data));
    apb_read(RegStale + 2, data, error);
    if (!error || data !== '0)
      fail($sformatf("unaligned read: pslverr=%0d data=0x%08h", error, data));
    apb_write(RegId, 32'hFFFF_FFFF);
    expect_register("ID after write", RegId, IdValue);

    // Interrupt from enabled errors and stale books
    errors = sdw_model_err_status();
    stale  = model_stale_bits();
    enable = 32'h0001_0FFE;
    apb_write(RegIrqEnable, enable, 4'b0101);
    enable = 32'h0001_00FE;
    expect_register("IRQ_ENABLE", RegIrqEnable, enable);
    irq_status = (errors & enable & 32'h0FFE) | ((stale != 0 ? 32'h1 : 32'h0) << 16);
    expect_register("IRQ_STATUS", RegIrqStatus, irq_status);
    repeat (4) @(posedge clk);
    if (irq !== (irq_status != 0)) fail($sformatf("irq=%0d with IRQ_STATUS 0x%08h", irq, irq_status));

    // Sticky bits clear on write one, by byte
    apb_write(RegErrStatus, 32'h0000_0FFE, 4'b0000);
    expect_register("ERR_STATUS after W1C without strobes", RegErrStatus, sdw_model_err_status());
    apb_write(RegErrStatus, 32'h0000_0FFE, 4'b0001);
    sdw_model_err_clear(32'h0000_00FE);
    expect_register("ERR_STATUS after W1C of byte 0", RegErrStatus, sdw_model_err_status());
    apb_write(RegErrStatus, 32'h0000_0FFE, 4'b0010);
    sdw_model_err_clear(32'h0000_0F00);
    expect_register("ERR_STATUS after W1C of byte 1", RegErrStatus, sdw_model_err_status());
    irq_status = (stale != 0 ? 32'h1 : 32'h0) << 16;
    expect_register("IRQ_STATUS after W1C", RegIrqStatus, irq_status);
    apb_write(RegIrqEnable, '0);
    repeat (4) @(posedge clk);
    if (irq !== 1'b0) fail("irq high with IRQ_ENABLE 0");

    // Counters to zero, strobe first withheld
    apb_write(RegCounterClear, 32'h1, 4'b0000);
    expect_register("CNT_EVENTS after clear without strobes", RegCntEvents,
                    sdw_model_counter(int'(RegCntEvents)));
    apb_write(RegCounterClear, 32'h1);
    sdw_model_counter_clear();
    check_registers_against_model();
  endtask

`include "tests_recovery.svh"

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  task automatic run_generated(int profile, longint budget);
    restart(SourceGenerator, profile, seed, budget);
    wait_drained();
    check_registers_against_model();
  endtask

  `include "tests_slide.svh"
  `include "tests_window.svh"
  `include "tests_flow.svh"
  `include "tests_hazard.svh"
  `include "tests_stop.svh"
  `include "tests_limits.svh"
  `include "tests_errors.svh"

  initial begin
    longint events;

    if (!$value$plusargs("test=%s", test_name)) test_name = "uc1_mixed";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("events=%d", events)) events = -1;
    sdw_model_set_sliding(1);
    random_state ^= 64'(seed) * 64'hD1B5_4A32_D192_ED03;
    scoreboard  = new(seed);
    scoreboard.check_slides = SlideProbe;
    directed    = new();
    if (!$value$plusargs("trace_io=%d", trace_until)) trace_until = 0;
    // Diagnostic runs only: follows the data past a failing checker, and
    // +assert_on_cycle turns the checkers back on at a given cycle
    if ($test$plusargs("assert_off")) begin
      $display("INFO assertions off by +assert_off, so this run cannot pass");
      $assertoff;
      assertions_off = 1'b1;
      if ($value$plusargs("assert_on_cycle=%d", assert_on_cycle)) begin
        fork
          begin
            while (cycle < assert_on_cycle) @(posedge clk);
            $display("INFO assertions on again at cycle %0d", cycle);
            $asserton;
          end
        join_none
      end
    end
    if (!$value$plusargs("max_cycles=%d", cycle_limit)) cycle_limit = 64'd40_000_000;
    $display("INFO test=%s seed=%0d", test_name, seed);

    case (test_name)
      "uc1_mixed": begin
        run_generated(GenMixed, events > 0 ? events : 1_000_000);
      end

      "drain": begin
        run_generated(GenDrain, events > 0 ? events : 6_000);
      end

      "modify_stream": begin
        run_generated(GenModifyStream, events > 0 ? events : 20_000);
      end

      "errors": begin
        run_generated(GenErrors, events > 0 ? events : 100_000);
        error_rows();
        late_error_rows();
        overflow_full_row(9);
        restart(SourceDirected, 0, 0, 0);
        wait_drained();
        check_registers_against_model();
        for (int n = 1; n < NumErrors; n++) begin
          $display("INFO errors: row %0d raised %0d times", n, built_error_hits[n]);
          if (BuiltErrors[n] && built_error_hits[n] == 0)
            fail($sformatf("error row %0d never raised", n));
          if (n == ErrWindow && built_error_hits[n] != 0)
            fail("ERR_WINDOW raised with anchor sliding on");
        end
        check_register_rules();
      end

      "corners": begin
        corner_refill_race(0);
        corner_same_order(1);
        corner_same_set(2, 14, 1'b0);
        corner_crossed(3);
        corner_modify_below_ladder(4);
        corner_clear_then_events(5);
        corner_interleaved(6);
        restart(SourceDirected, 0, 0, 0);
        wait_drained();
        $display("INFO corners: stale 0x%04h, ERR_STATUS 0x%03h, STASH_LEVEL 0x%08h",
                 model_stale_bits(), sdw_model_err_status(), sdw_model_counter('h02C));
        if (model_stale_bits() != 0 || sdw_model_err_status() != 32'h1 << ErrUnknown ||
            sdw_model_counter('h02C) >> 16 < 6)
          fail("directed corner cases did not reach their intended state");
        check_registers_against_model();
        run_generated(GenCrossed, events > 0 ? events : 5_000);
      end

      "backpressure": begin
        pace          = PaceRandom;
        sink_random   = 1'b1;
        check_stalls  = 1'b0;
        scoreboard.check_latency = 1'b0;
        run_generated(GenMixed, events > 0 ? events : 150_000);
      end

      "burst": begin
        pace         = PaceBurst;
        check_stalls = 1'b0;
        run_generated(GenMixed, events > 0 ? events : 150_000);
        if (!input_throttled) fail("s_axis_tready never fell under back-to-back beats");
      end

      "reset": begin
        events = events > 0 ? events : 40_000;
        restart(SourceGenerator, GenMixed, seed, events);
        while (events_accepted < events / 2 + 37) @(posedge clk);
        $display("INFO reset: asserted with %0d records in flight", scoreboard.outstanding());
        if (scoreboard.outstanding() == 0) fail("no record in flight when reset was asserted");
        restart(SourceGenerator, GenMixed, seed + 1, events / 2);
        wait_drained();
        check_registers_against_model();
      end

      "fill": begin
        live_order_target = MaxLiveOrders;
        run_generated(GenFill, events > 0 ? events : 60_000);
        $display("INFO fill: %0d live orders, ERR_STASH_FULL %0d", sdw_model_live_orders(),
                 sdw_model_err_count(ErrStashFull));
        if (sdw_model_err_count(ErrStashFull) == 0 && sdw_model_live_orders() < MaxLiveOrders)
          fail($sformatf("fill reached only %0d live orders", sdw_model_live_orders()));
      end

      "recovery":       recovery_test(events > 0 ? events : 300_000);
      "stash_recovery": stash_recovery_test(events > 0 ? events : 200_000);
      "many_clears":    many_clears_test(events > 0 ? events : 150_000);
      "clear_wait":     clear_wait_test();
      "clear_race":     clear_race_test();
      "anchor_release": anchor_release_test();
      "reset_edges":    reset_edges_test();
      "snapshot":       snapshot_test();
      "sliding_cases":  sliding_cases_test();
      "ovf_recovery":   ovf_recovery_test(events > 0 ? events : 100_000);
      "uc3_limit_move": test_uc3_limit_move(events > 0 ? events : 60_000);
      "uc3_walk":       test_uc3_walk(events > 0 ? events : 300_000);
      "ovf_fill":       test_ovf_fill(events > 0 ? events : 24_000);
      "slide_corners":  test_slide_corners();
      "slide_drain":    test_slide_drain();
      "empty_ladder":   test_empty_ladder();
      "window_empty":   test_window_empty();
      "modify_window":  test_modify_window();
      "deep_refill":    test_deep_refill();
      "slide_dr1":        test_slide_dr1();
      "slide_dr5":        test_slide_dr5();
      "held_many":        test_held_many();
      "slide_many_sides": test_slide_many_sides();
      "slide_flow_rate":  test_slide_flow_rate(events > 0 ? events : 100_000);
      "clear_behind_defer": test_clear_behind_defer();
      "defer_errors":       test_defer_errors();
      "held_drop":          test_held_drop();
      "double_loss":        test_double_loss();
      "slide_refill":       test_slide_refill();
      "defer_better":       test_defer_better();
      "stop_spill_restore": test_stop_spill_restore();
      "stop_many_books":    test_stop_many_books();
      "stop_walk":          test_stop_walk(events > 0 ? events : 90_000);
      "stop_clear_gap":     test_stop_clear_gap();
      "stop_ovf_full":      test_stop_ovf_full();
      "stop_stash":         test_stop_stash();
      "stop_port_share":    test_stop_port_share();
      "stop_snapshot":      test_stop_snapshot();
      "stop_fast":          test_stop_fast();
      "stop_sweep":         test_stop_sweep();
      "stop_empty_reset":   test_stop_empty_reset();
      "stop_bank_modify":   test_stop_bank_modify();
      "out_room_replay":    test_out_room_replay(events > 0 ? events : 30_000);
      "key_extremes":       test_key_extremes();
      "refill_head_switch": test_refill_head_switch(events > 0 ? events : 250_000);
      "ingress_held_start": test_ingress_held_start();
      "stale_behind_error":    test_stale_behind_error();
      "modify_wrap_next":      test_modify_wrap_next();
      "deep_modify_next":      test_deep_modify_next();
      "slide_loss_clear":      test_slide_loss_clear();
      "stash_high_water":      test_stash_high_water();
      "undefined_side_refill": test_undefined_side_refill();
      "bank_modify_rounds":    test_bank_modify_rounds();
      "hold_release_order":    test_hold_release_order();
      "switch_drain":          test_switch_drain();
      "reg_after_record":      test_reg_after_record();
      "counter_edges":         counter_edges_test();

      default: fail($sformatf("unknown test %s", test_name));
    endcase

    finish_test();
  end

endmodule
