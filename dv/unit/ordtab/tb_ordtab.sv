// =============================================================================
// tb_ordtab.sv : order table unit testbench
// =============================================================================

module tb_ordtab;
  import sdw_pkg::*;

  // ---------------------------------------------------------------------------
  // Model interface
  // ---------------------------------------------------------------------------
  import "DPI-C" function void ot_setup(
    input int seed,
    input int random_events
  );
  import "DPI-C" function int ot_next(
    input longint cycle,
    output int event_type,
    output int type_valid,
    output int book,
    output int side,
    output longint order_id,
    output int price,
    output int qty,
    output int seq_num,
    output longint timestamp,
    output int epoch,
    output int drop,
    output int stale,
    output int error,
    output int stale_mark
  );
  import "DPI-C" function void ot_check(
    input longint cycle,
    input int event_type,
    input int type_valid,
    input int book,
    input int ev_side,
    input longint order_id,
    input int price,
    input int qty,
    input int seq_num,
    input longint timestamp,
    input int epoch,
    input int drop,
    input int stale,
    input int error,
    input int side,
    input int c0_valid,
    input longint c0_key,
    input longint c0_dqty,
    input int c0_dcount,
    input int c1_valid,
    input longint c1_key,
    input longint c1_dqty,
    input int c1_dcount,
    input int stale_valid,
    input int stale_book,
    input int stale_epoch
  );
  import "DPI-C" function void ot_check_select(
    input longint cycle,
    input int book
  );
  import "DPI-C" function void ot_check_missing(input longint cycle);
  import "DPI-C" function void ot_check_idle(
    input longint cycle,
    input int stash_count
  );
  import "DPI-C" function void ot_check_init(input longint cycles);
  import "DPI-C" function void ot_scrub_view(
    input longint cycle,
    input int block,
    input int passes,
    input int pointer0,
    input int state0,
    input int cancel0,
    input int pointer1,
    input int state1,
    input int cancel1
  );
  import "DPI-C" function void ot_fail(
    input longint cycle,
    input string  what
  );
  import "DPI-C" function int ot_finish(input int stash_count);

  localparam int ActSend = 1;
  localparam int ActReset = 2;
  localparam int ActDone = 3;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                        clk;
  logic                        rst_n;
  logic                        valid_s0;
  event_t                      event_s0;
  epoch_t       [NumBooks-1:0] epochs;
  logic         [NumBooks-1:0] stale_books;
  logic         [NumBooks-1:0] stale_next;
  logic                        init_done;
  stale_req_t                  stale;
  logic                        sel_valid_s2;
  book_t                       sel_book_s2;
  logic                        valid_s3;
  level_event_t                event_s3;
  logic         [ StashIdxW:0] stash_count;
  logic         [NumBooks-1:0] clear_block;
  logic         [        15:0] scrub_passes;

  sdw_ordtab u_dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .ingress_ordtab_valid_s0   (valid_s0),
      .ingress_ordtab_event_s0   (event_s0),
      .ingress_ordtab_epochs     (epochs),
      .ingress_ordtab_stale_books(stale_books),
      .ordtab_ingress_init_done  (init_done),
      .ordtab_ingress_stale      (stale),
      .ordtab_sched_sel_valid_s2 (sel_valid_s2),
      .ordtab_sched_sel_book_s2  (sel_book_s2),
      .ordtab_sched_valid_s3     (valid_s3),
      .ordtab_sched_event_s3     (event_s3),
      .ordtab_ingress_clear_block(clear_block),
      .ordtab_regs_stash_count   (stash_count),
      .ordtab_regs_scrub_passes  (scrub_passes)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Output checks, sampled mid-cycle
  // ---------------------------------------------------------------------------
  longint cycle;
  logic   checking;

  task automatic check_outputs();
    if (!checking) return;
    if (sel_valid_s2) begin
      ot_check_select(cycle, int'(sel_book_s2));
    end
    if (valid_s3) begin
      ot_check(cycle, int'(event_s3.ev.event_type), int'(event_s3.ev.type_valid),
               int'(event_s3.ev.book), int'(event_s3.ev.side), longint'(event_s3.ev.order_id),
               int'(event_s3.ev.price), int'(event_s3.ev.qty), int'(event_s3.ev.seq_num),
               longint'(event_s3.ev.timestamp), int'(event_s3.ev.epoch), int'(event_s3.ev.drop),
               int'(event_s3.ev.stale), int'(event_s3.ev.error), int'(event_s3.side),
               int'(event_s3.change0.valid), longint'(event_s3.change0.key),
               longint'(event_s3.change0.dqty), int'(event_s3.change0.dcount),
               int'(event_s3.change1.valid), longint'(event_s3.change1.key),
               longint'(event_s3.change1.dqty), int'(event_s3.change1.dcount), int'(stale.valid),
               int'(stale.book), int'(stale.epoch));
    end else begin
      ot_check_missing(cycle);
      if (stale.valid) ot_fail(cycle, "stale request without an event");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  int seed;
  int random_events;
  int action;
  int f_type, f_type_valid, f_book, f_side, f_price, f_qty, f_seq, f_epoch;
  int f_drop, f_stale, f_error, f_mark;
  longint f_id, f_stamp;
  longint release_cycle;
  longint last_start;
  logic init_seen;
  logic clear_pending;
  book_t clear_book;
  epoch_t clear_epoch;
  logic phase;
  int failed;

  task automatic do_reset();
    rst_n = 1'b0;
    valid_s0 = 1'b0;
    checking = 1'b0;
    epochs = '0;
    stale_books = '0;
    stale_next = '0;
    clear_pending = 1'b0;
    repeat (4) begin
      @(negedge clk);
      cycle++;
    end
    rst_n = 1'b1;
    release_cycle = cycle;
    init_seen = 1'b0;
    checking = 1'b1;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("events=%d", random_events)) random_events = 200000;
    ot_setup(seed, random_events);
    rst_n = 1'b0;
    cycle = 0;
    phase = 1'b0;
    last_start = -100;
    valid_s0 = 1'b0;
    event_s0 = '0;
    epochs = '0;
    stale_books = '0;
    stale_next = '0;
    @(negedge clk);
    do_reset();

    forever begin
      @(negedge clk);
      cycle++;
      phase = ~phase;
      valid_s0 = 1'b0;
      check_outputs();

      // Epoch increment of a clear is seen from S+1
      if (clear_pending) begin
        epochs[clear_book] = clear_epoch;
        clear_pending = 1'b0;
      end

      // Stale flags as ingress keeps them: a request of the current epoch
      // sets the flag from the next cycle, and a clear started in the same
      // cycle wins
      stale_books = stale_next;
      if (stale.valid && (stale.epoch == epochs[stale.book])) begin
        stale_next[stale.book] = 1'b1;
      end

      // Initialization
      if (!init_seen) begin
        if (init_done) begin
          init_seen = 1'b1;
          ot_check_init(cycle - release_cycle);
        end
      end else if (!init_done) begin
        ot_fail(cycle, "init_done fell");
      end

      // Scrubber state for the clear block check and the race timing
      if (init_seen) begin
        ot_scrub_view(cycle, int'(clear_block), int'(scrub_passes),
                      int'(u_dut.u_scrub.pointer_q[0]), int'(u_dut.u_scrub.half_state_q[0]),
                      int'(u_dut.u_scrub.cancel_q[0]), int'(u_dut.u_scrub.pointer_q[1]),
                      int'(u_dut.u_scrub.half_state_q[1]), int'(u_dut.u_scrub.cancel_q[1]));
      end

      // Stash occupancy once the pipeline is empty
      if (init_seen && (cycle - last_start == 4)) begin
        ot_check_idle(cycle, int'(stash_count));
      end

      if (init_seen && !phase) begin
        action = ot_next(
            cycle,
            f_type,
            f_type_valid,
            f_book,
            f_side,
            f_id,
            f_price,
            f_qty,
            f_seq,
            f_stamp,
            f_epoch,
            f_drop,
            f_stale,
            f_error,
            f_mark
        );
        if (action == ActSend) begin
          valid_s0            = 1'b1;
          event_s0            = '0;
          event_s0.event_type = event_type_e'(f_type);
          event_s0.type_valid = f_type_valid[0];
          event_s0.book       = book_t'(f_book);
          event_s0.side       = f_side[0];
          event_s0.order_id   = order_id_t'(f_id);
          event_s0.price      = price_t'(f_price);
          event_s0.qty        = qty_t'(f_qty);
          event_s0.seq_num    = seq_t'(f_seq);
          event_s0.timestamp  = stamp_t'(f_stamp);
          event_s0.epoch      = epoch_t'(f_epoch);
          event_s0.drop       = f_drop[0];
          event_s0.stale      = f_stale[0];
          event_s0.error      = error_e'(f_error);
          last_start          = cycle;

          // A flag raised from elsewhere rises in S or S+1 of the event it
          // precedes, both of which the event's S+1 view takes
          if (f_mark >= 0) begin
            stale_next[f_mark] = 1'b1;
            if ($urandom_range(1) == 1) stale_books[f_mark] = 1'b1;
          end
          if ((f_type == int'(EvClear)) && (f_drop == 0)) begin
            clear_pending = 1'b1;
            clear_book    = book_t'(f_book);
            clear_epoch   = epoch_t'(f_epoch);
            stale_next[f_book] = 1'b0;
          end
        end else if (action == ActReset) begin
          // Reset lands with up to two events in flight
          do_reset();
        end else if (action == ActDone) begin
          repeat (8) begin
            @(negedge clk);
            cycle++;
            check_outputs();
          end
          failed = ot_finish(int'(stash_count));
          if (failed != 0) $fatal(1, "ordtab: %0d checks failed", failed);
          $finish;
        end
      end
    end
  end

endmodule
