// =============================================================================
// tb_ingress.sv : ingress clear wait testbench
// =============================================================================

module tb_ingress;
  import sdw_pkg::*;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                      clk;
  logic                      rst_n;
  logic                      s_axis_tvalid;
  logic                      s_axis_tready;
  logic       [   BeatW-1:0] s_axis_tdata;
  logic                      init_done;
  logic                      room;
  logic                      start;
  logic                      valid_s0;
  event_t                    event_s0;
  epoch_t     [NumBooks-1:0] epochs;
  stale_req_t                ordtab_stale;
  stale_req_t                sched_stale;
  logic       [NumBooks-1:0] clear_block;
  logic       [NumBooks-1:0] regs_stale;
  logic                      regs_accept;
  logic                      regs_clear_wait;

  sdw_ingress u_dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .s_axis_tvalid             (s_axis_tvalid),
      .s_axis_tready             (s_axis_tready),
      .s_axis_tdata              (s_axis_tdata),
      .ordtab_ingress_init_done  (init_done),
      .egress_ingress_room       (room),
      .ingress_egress_start      (start),
      .ingress_ordtab_valid_s0   (valid_s0),
      .ingress_ordtab_event_s0   (event_s0),
      .ingress_epochs            (epochs),
      .ordtab_ingress_stale      (ordtab_stale),
      .sched_ingress_stale       (sched_stale),
      .ordtab_ingress_clear_block(clear_block),
      .ingress_regs_stale        (regs_stale),
      .ingress_regs_accept       (regs_accept),
      .ingress_regs_clear_wait   (regs_clear_wait)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Reference queue and scoreboard
  // ---------------------------------------------------------------------------
  // Accepted beats wait here until they start, in order. A clear at the head
  // of a blocked book must wait, and the wait flag must say so.
  in_beat_t held_beats    [       $];
  int       clears_started[NumBooks];
  logic     accepted;
  int       passed;
  int       failed;
  longint   cycle;

  task automatic fail(input string what);
    failed++;
    if (failed <= 20) $display("ingress: FAIL cycle %0d: %s", cycle, what);
  endtask

  task automatic check(input logic ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      fail(what);
    end
  endtask

  function automatic logic head_blocked();
    if (held_beats.size() == 0) return 1'b0;
    return (held_beats[0].event_type[2:0] == 3'(EvClear)) && clear_block[held_beats[0].book[BookW-1:0]];
  endfunction

  // Sampled just before the rising edge, with inputs settled
  task automatic sample ();
    in_beat_t head;
    epoch_t   old_epoch;
    check(regs_clear_wait == head_blocked(), "clear wait flag");
    if (start) begin
      if (held_beats.size() == 0) begin
        fail("start with no beat held");
        return;
      end
      head = held_beats.pop_front();
      check(
          (event_s0.book == head.book[BookW-1:0]) && (event_s0.order_id == head.order_id)
            && (event_s0.event_type == event_type_e'(head.event_type[2:0])),
          "started beat out of order");
      if (head.event_type[2:0] == 3'(EvClear)) begin
        old_epoch = epochs[head.book[BookW-1:0]];
        check(!clear_block[head.book[BookW-1:0]], "blocked clear started");
        check(event_s0.epoch == old_epoch + epoch_t'(1), "clear epoch");
        clears_started[head.book[BookW-1:0]]++;
      end
    end
    accepted = s_axis_tvalid && s_axis_tready;
    if (accepted) held_beats.push_back(in_beat_t'(s_axis_tdata));
  endtask

  always @(negedge clk) begin
    if (rst_n) begin
      cycle++;
    end
  end

  // ---------------------------------------------------------------------------
  // Source
  // ---------------------------------------------------------------------------
  in_beat_t                pending      [$];
  int                      offer_gap;
  int                      gap_left;
  longint                  tag;
  int                      toggle_rate;
  logic     [NumBooks-1:0] release_mask;

  function automatic in_beat_t make_beat(input int event_type, input int book);
    in_beat_t beat;
    beat            = '0;
    beat.event_type = 8'(event_type);
    beat.book       = 8'(book);
    beat.order_id   = 64'(tag);
    beat.seq_num    = 32'(tag);
    beat.quantity   = 32'd1;
    tag++;
    return beat;
  endfunction

  // Drive at the falling edge, sample just old_epoch the rising edge
  task automatic step();
    @(negedge clk);
    clear_block  = clear_block & ~release_mask;
    release_mask = '0;
    if ((toggle_rate != 0) && ($urandom_range(0, toggle_rate - 1) == 0)) begin
      clear_block[$urandom_range(0, 3)] ^= 1'b1;
    end
    if (accepted) begin
      void'(pending.pop_front());
      gap_left = offer_gap;
    end else if (!s_axis_tvalid && gap_left > 0) begin
      gap_left--;
    end
    s_axis_tvalid = (pending.size() != 0) && (gap_left == 0);
    if (s_axis_tvalid) s_axis_tdata = BeatW'(pending[0]);
    #0.9;
    sample ();
  endtask

  task automatic run(input int cycles);
    repeat (cycles) step();
  endtask

  task automatic drain(input int limit);
    int n = 0;
    while (((pending.size() != 0) || (held_beats.size() != 0)) && (n < limit)) begin
      step();
      n++;
    end
    check((pending.size() == 0) && (held_beats.size() == 0), "beats left after drain");
  endtask

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------
  int low_cycles;
  int wait_cycles;
  int release_delay;

  initial begin
    rst_n         = 1'b0;
    s_axis_tvalid = 1'b0;
    s_axis_tdata  = '0;
    init_done     = 1'b0;
    room          = 1'b1;
    ordtab_stale  = '0;
    sched_stale   = '0;
    clear_block   = '0;
    offer_gap     = 0;
    gap_left      = 0;
    toggle_rate   = 0;
    release_mask  = '0;
    tag           = 1;
    passed        = 0;
    failed        = 0;
    cycle         = 0;
    accepted      = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (10) @(negedge clk);
    init_done = 1'b1;
    repeat (2) @(negedge clk);

    // One beat every two cycles never sees tready low
    offer_gap = 1;
    for (int i = 0; i < 40; i++) pending.push_back(make_beat(1 + (i % 5), i % NumBooks));
    low_cycles = 0;
    for (int i = 0; i < 90; i++) begin
      step();
      if (s_axis_tvalid && !s_axis_tready) low_cycles++;
    end
    check(low_cycles == 0, "tready low at half rate with no block");
    drain(100);

    // A blocked clear holds the input until the block lifts
    offer_gap = 0;
    clear_block[3] = 1'b1;
    pending.push_back(make_beat(1, 3));
    pending.push_back(make_beat(1, 4));
    pending.push_back(make_beat(5, 3));
    for (int i = 0; i < 6; i++) pending.push_back(make_beat(1 + (i % 4), 5 + i));
    pending.push_back(make_beat(5, 4));
    wait_cycles = 0;
    low_cycles  = 0;
    for (int i = 0; i < 60; i++) begin
      step();
      if (regs_clear_wait) begin
        wait_cycles++;
        if (!s_axis_tready) low_cycles++;
        check(!start, "start during a clear wait");
      end
    end
    check(wait_cycles >= 55, "blocked clear did not wait at the head");
    check(low_cycles >= wait_cycles - 1, "tready high during a clear wait");
    check(pending.size() >= 5, "beats behind the waiting clear were taken");
    check(held_beats.size() <= 2, "more than two beats held");

    // Release: the clear starts within two cycles, the rest follow
    release_mask[3] = 1'b1;
    step();
    release_delay = 0;
    while ((clears_started[3] == 0) && (release_delay < 10)) begin
      step();
      release_delay++;
    end
    check(release_delay <= 2, $sformatf("clear started %0d cycles after release", release_delay));
    drain(100);
    run(2);
    check(epochs[3] == epoch_t'(clears_started[3]), "epoch of book 3 after its clear");
    check(epochs[4] == epoch_t'(clears_started[4]), "epoch of book 4 after its clear");

    // Random blocks on a few books under a full-rate burst
    for (int round = 0; round < 200; round++) begin
      offer_gap = $urandom_range(0, 2);
      for (int i = 0; i < 8; i++) begin
        int book = $urandom_range(0, 3);
        pending.push_back(make_beat(($urandom_range(0, 3) == 0) ? 5 : 1 + $urandom_range(0, 3), book
                          ));
      end
      toggle_rate = 8;
      run(24);
    end
    toggle_rate  = 0;
    release_mask = '1;
    drain(8000);
    run(2);
    for (int b = 0; b < NumBooks; b++) begin
      check(epochs[b] == epoch_t'(clears_started[b]), $sformatf("epoch of book %0d", b));
    end

    $display("ingress: %0d beats, %0d passed, %0d failed", tag - 1, passed, failed);
    $finish;
  end

endmodule
