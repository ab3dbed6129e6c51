// =============================================================================
// tb_levelpipe.sv : sched, deep and ladder unit testbench
// =============================================================================

module tb_levelpipe;
  import sdw_pkg::*;
  import levelpipe_model_pkg::*;

  // ---------------------------------------------------------------------------
  // Clock and reset
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  logic                              ordtab_sched_sel_valid_s2;
  book_t                             ordtab_sched_sel_book_s2;
  logic                              ordtab_sched_valid_s3;
  level_event_t                      ordtab_sched_event_s3;
  logic                              sched_ladder_sel_valid_s2;
  book_t                             sched_ladder_sel_book_s2;
  logic                              sched_ladder_op_valid_s3;
  ladder_op_t                        sched_ladder_op_s3;
  logic                              sched_ladder_commit_s3;
  ladder_result_t                    ladder_sched_result_s4;
  ladder_status_t [NumBookSides-1:0] ladder_sched_status;
  logic                              sched_egress_valid_s6;
  event_done_t                       sched_egress_done_s6;
  stale_req_t                        sched_ingress_stale;
  logic                              sched_regs_refill;
  logic [OvfIdxW:0]                  record_high_water;
  logic                              ingress_sched_start_s0;
  logic [NumBooks-1:0]               sched_ingress_block;
  logic                              sched_regs_slide;
  book_side_t                        sched_regs_slide_side;
  logic [NumBookSides-1:0]           sched_snap_side_busy;
  leaf_bits_t [NumBookSides-1:0]     summary;
  logic                              sum_clear_valid;
  book_side_t                        sum_clear_side;
  leaf_bits_t                        sum_clear_mask;
  logic                              leaf_valid;
  book_side_t                        leaf_side;
  leaf_word_t [1:0]                  leaf_word;
  leaf_bits_t [1:0]                  leaf_bits_r1;
  logic                              find_first;
  logic                              ovf_op_valid;
  ovf_op_t                           ovf_op;
  ovf_result_t                       ovf_result;
  logic                              ovf_early_error;
  logic [OvfIdxW:0]                  ovf_occupancy;
  logic [OvfIdxW:0]                  ovf_high_water;

  logic                              a_valid;
  logic                              a_clear;
  book_side_t                        a_side;
  level_change_t                     a_change;
  logic                              a_store;
  qty_t                              a_qty;
  count_t                            a_count;
  qty_t                              a_qty_r;
  count_t                            a_count_r;
  logic                              a_wrap_r;
  logic                              b_valid;
  book_side_t                        b_side;
  level_change_t                     b_change;
  logic                              b_store;
  qty_t                              b_qty;
  count_t                            b_count;
  qty_t                              b_qty_r;
  count_t                            b_count_r;
  logic                              b_wrap_r;
  logic                              find_valid;
  logic [3:0]                        find_tag;
  book_side_t                        find_side;
  key_t                              find_key;
  key_t                              find_anchor;
  logic                              found_valid;
  logic [3:0]                        found_tag;
  logic [2:0]                        found_num;
  logic                              found_exhausted;
  key_t [3:0]                        found_keys;
  logic                              read_valid;
  book_side_t                        read_side;
  key_t                              read_key;
  logic                              read_forward;
  logic                              read_grant;
  bank_mask_t                        read_bank_busy;
  logic                              read_valid_r1;
  book_side_t                        read_side_r1;
  qty_t                              read_qty_r1;
  count_t                            read_count_r1;

  sdw_sched u_sched (
    .clk                          (clk),
    .rst_n                        (rst_n),
    .ingress_sched_start_s0       (ingress_sched_start_s0),
    .ingress_sched_book_s0        (ordtab_sched_sel_book_s2),
    .ordtab_sched_sel_valid_s2    (ordtab_sched_sel_valid_s2),
    .ordtab_sched_sel_book_s2     (ordtab_sched_sel_book_s2),
    .ordtab_sched_valid_s3        (ordtab_sched_valid_s3),
    .ordtab_sched_event_s3        (ordtab_sched_event_s3),
    .sched_ladder_sel_valid_s2    (sched_ladder_sel_valid_s2),
    .sched_ladder_sel_book_s2     (sched_ladder_sel_book_s2),
    .sched_ladder_op_valid_s3     (sched_ladder_op_valid_s3),
    .sched_ladder_op_s3           (sched_ladder_op_s3),
    .sched_ladder_commit_s3       (sched_ladder_commit_s3),
    .ladder_sched_result_s4       (ladder_sched_result_s4),
    .ladder_sched_status          (ladder_sched_status),
    .sched_deep_a_valid_s4        (a_valid),
    .sched_deep_a_clear_s4        (a_clear),
    .sched_deep_a_side_s4         (a_side),
    .sched_deep_a_change_s4       (a_change),
    .sched_deep_a_store_s4        (a_store),
    .sched_deep_a_qty_s4          (a_qty),
    .sched_deep_a_count_s4        (a_count),
    .deep_sched_a_qty_s5          (a_qty_r),
    .deep_sched_a_count_s5        (a_count_r),
    .deep_sched_a_wrap_s5         (a_wrap_r),
    .sched_deep_b_valid_s4        (b_valid),
    .sched_deep_b_side_s4         (b_side),
    .sched_deep_b_change_s4       (b_change),
    .sched_deep_b_store_s4        (b_store),
    .sched_deep_b_qty_s4          (b_qty),
    .sched_deep_b_count_s4        (b_count),
    .deep_sched_b_qty_s6          (b_qty_r),
    .deep_sched_b_count_s6        (b_count_r),
    .deep_sched_b_wrap_s6         (b_wrap_r),
    .deep_sched_summary           (summary),
    .sched_deep_clear_valid       (sum_clear_valid),
    .sched_deep_clear_side        (sum_clear_side),
    .sched_deep_clear_mask        (sum_clear_mask),
    .sched_deep_leaf_valid        (leaf_valid),
    .sched_deep_leaf_side         (leaf_side),
    .sched_deep_leaf_word         (leaf_word),
    .deep_sched_leaf_bits_r1      (leaf_bits_r1),
    .sched_deep_find_valid_f0     (find_valid),
    .sched_deep_find_tag_f0       (find_tag),
    .sched_deep_find_side_f0      (find_side),
    .sched_deep_find_key_f0       (find_key),
    .sched_deep_find_anchor_f0    (find_anchor),
    .sched_deep_find_first_f0     (find_first),
    .deep_sched_find_valid_f3     (found_valid),
    .deep_sched_find_tag_f3       (found_tag),
    .deep_sched_find_num_f3       (found_num),
    .deep_sched_find_exhausted_f3 (found_exhausted),
    .deep_sched_find_keys_f3      (found_keys),
    .sched_deep_read_valid        (read_valid),
    .sched_deep_read_side         (read_side),
    .sched_deep_read_key          (read_key),
    .sched_deep_read_forward      (read_forward),
    .deep_sched_read_grant        (read_grant),
    .deep_sched_read_bank_busy    (read_bank_busy),
    .deep_sched_read_valid_r1     (read_valid_r1),
    .deep_sched_read_side_r1      (read_side_r1),
    .deep_sched_read_qty_r1       (read_qty_r1),
    .deep_sched_read_count_r1     (read_count_r1),
    .sched_ovf_op_valid           (ovf_op_valid),
    .sched_ovf_op                 (ovf_op),
    .ovf_sched_result             (ovf_result),
    .ovf_sched_early_error        (ovf_early_error),
    .ovf_sched_occupancy          (ovf_occupancy),
    .sched_egress_valid_s6        (sched_egress_valid_s6),
    .sched_egress_done_s6         (sched_egress_done_s6),
    .sched_egress_wait_push       (),
    .sched_egress_wait_pop        (),
    .egress_sched_replay_room     (1'b1),
    .sched_ingress_stale          (sched_ingress_stale),
    .sched_regs_refill            (sched_regs_refill),
    .sched_regs_ovf_high_water    (record_high_water),
    .sched_regs_slide             (sched_regs_slide),
    .sched_regs_slide_side        (sched_regs_slide_side),
    .sched_snap_side_busy         (sched_snap_side_busy),
    .sched_ingress_block          (sched_ingress_block),
    .snap_sched_find_valid        (1'b0),
    .snap_sched_find_side         ('0),
    .snap_sched_find_key          ('0),
    .sched_snap_find_ready        (),
    .sched_snap_find_valid_f3     (),
    .sched_snap_find_num_f3       (),
    .sched_snap_find_exhausted_f3 (),
    .sched_snap_find_keys_f3      (),
    .snap_sched_read_valid        (1'b0),
    .snap_sched_read_side         ('0),
    .snap_sched_read_key          ('0),
    .sched_snap_read_ready        (),
    .sched_snap_read_valid_r1     (),
    .sched_snap_read_qty_r1       (),
    .sched_snap_read_count_r1     (),
    .snap_sched_ovf_valid         (1'b0),
    .snap_sched_ovf_side          ('0),
    .snap_sched_ovf_key           ('0),
    .sched_snap_ovf_ready         (),
    .sched_snap_ovf_valid         (),
    .sched_snap_ovf_result        (),
    .sched_snap_anchor_valid      (),
    .sched_snap_anchor_key        ()
  );

  sdw_ovf u_ovf (
    .clk                  (clk),
    .rst_n                (rst_n),
    .sched_ovf_op_valid   (ovf_op_valid),
    .sched_ovf_op         (ovf_op),
    .ovf_sched_result     (ovf_result),
    .ovf_sched_early_error(ovf_early_error),
    .ovf_regs_occupancy   (ovf_occupancy),
    .ovf_regs_high_water  (ovf_high_water)
  );

  sdw_deep #(
    .TagW (4)
  ) u_deep (
    .clk                          (clk),
    .rst_n                        (rst_n),
    .sched_deep_a_valid_s4        (a_valid),
    .sched_deep_a_clear_s4        (a_clear),
    .sched_deep_a_side_s4         (a_side),
    .sched_deep_a_change_s4       (a_change),
    .sched_deep_a_store_s4        (a_store),
    .sched_deep_a_qty_s4          (a_qty),
    .sched_deep_a_count_s4        (a_count),
    .deep_sched_a_qty_s5          (a_qty_r),
    .deep_sched_a_count_s5        (a_count_r),
    .deep_sched_a_wrap_s5         (a_wrap_r),
    .sched_deep_b_valid_s4        (b_valid),
    .sched_deep_b_side_s4         (b_side),
    .sched_deep_b_change_s4       (b_change),
    .sched_deep_b_store_s4        (b_store),
    .sched_deep_b_qty_s4          (b_qty),
    .sched_deep_b_count_s4        (b_count),
    .deep_sched_b_qty_s6          (b_qty_r),
    .deep_sched_b_count_s6        (b_count_r),
    .deep_sched_b_wrap_s6         (b_wrap_r),
    .deep_sched_summary           (summary),
    .sched_deep_clear_valid       (sum_clear_valid),
    .sched_deep_clear_side        (sum_clear_side),
    .sched_deep_clear_mask        (sum_clear_mask),
    .sched_deep_leaf_valid        (leaf_valid),
    .sched_deep_leaf_side         (leaf_side),
    .sched_deep_leaf_word         (leaf_word),
    .deep_sched_leaf_bits_r1      (leaf_bits_r1),
    .sched_deep_find_valid_f0     (find_valid),
    .sched_deep_find_tag_f0       (find_tag),
    .sched_deep_find_side_f0      (find_side),
    .sched_deep_find_key_f0       (find_key),
    .sched_deep_find_anchor_f0    (find_anchor),
    .sched_deep_find_first_f0     (find_first),
    .deep_sched_find_valid_f3     (found_valid),
    .deep_sched_find_tag_f3       (found_tag),
    .deep_sched_find_num_f3       (found_num),
    .deep_sched_find_exhausted_f3 (found_exhausted),
    .deep_sched_find_keys_f3      (found_keys),
    .sched_deep_read_valid        (read_valid),
    .sched_deep_read_side         (read_side),
    .sched_deep_read_key          (read_key),
    .sched_deep_read_forward      (read_forward),
    .deep_sched_read_grant        (read_grant),
    .deep_sched_read_bank_busy    (read_bank_busy),
    .deep_sched_read_valid_r1     (read_valid_r1),
    .deep_sched_read_side_r1      (read_side_r1),
    .deep_sched_read_qty_r1       (read_qty_r1),
    .deep_sched_read_count_r1     (read_count_r1)
  );

  sdw_ladder u_ladder (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .sched_ladder_sel_valid_s2 (sched_ladder_sel_valid_s2),
    .sched_ladder_sel_book_s2  (sched_ladder_sel_book_s2),
    .sched_ladder_op_valid_s3  (sched_ladder_op_valid_s3),
    .sched_ladder_op_s3        (sched_ladder_op_s3),
    .sched_ladder_commit_s3    (sched_ladder_commit_s3),
    .ladder_sched_result_s4    (ladder_sched_result_s4),
    .ladder_sched_status       (ladder_sched_status)
  );

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
  levelpipe_model model = new();
  levelpipe_model pass_model = new();

  typedef struct {
    event_done_t  done;
    longint       pass_cycle;
    bit           two_changes;
  } expect_t;

  expect_t  expected [$];
  longint   cycle;
  int       passed;
  int       failed;
  int       known;
  int       errors_shown;
  int       events_sent;
  int       records_late;
  longint   latency_max;

  function automatic bit top_equal(side_top_t actual, side_top_t wanted);
    if (actual.valid != wanted.valid) return 0;
    return !wanted.valid || (actual.level == wanted.level);
  endfunction

  function automatic bit report_equal(level_report_t actual, level_report_t wanted, bit applied);
    if (!applied) return 1;
    if (actual.valid != wanted.valid) return 0;
    return !wanted.valid || ((actual.key == wanted.key) && (actual.qty == wanted.qty) &&
                             (actual.count == wanted.count));
  endfunction

  function automatic void show_done(string name, event_done_t done);
    key_t bid_key;
    key_t ask_key;
    key_t key0;
    key_t key1;
    bid_key = done.bid_top.level.key;
    ask_key = done.ask_top.level.key;
    key0    = done.change0.key;
    key1    = done.change1.key;
    $display("  %s drop %0d stale %0d err %0d bid %0d %0d/%0d/%0d ask %0d %0d/%0d/%0d", name,
             done.ev.drop, done.ev.stale, done.ev.error, done.bid_top.valid, $signed(bid_key),
             done.bid_top.level.qty, done.bid_top.level.count, done.ask_top.valid,
             $signed(ask_key), done.ask_top.level.qty, done.ask_top.level.count);
    $display("  %s c0 %0d %0d/%0d/%0d c1 %0d %0d/%0d/%0d", name, done.change0.valid,
             $signed(key0), done.change0.qty, done.change0.count, done.change1.valid,
             $signed(key1), done.change1.qty, done.change1.count);
  endfunction

  task automatic check_done(event_done_t actual);
    expect_t  head;
    bit       good;
    longint   latency;
    if (expected.size() == 0) begin
      failed++;
      $display("ERROR cycle %0d: done bundle with no event outstanding", cycle);
      return;
    end
    // Records of one book keep their order, while a book whose record waits
    // behind a slide is passed by the others
    begin
      int index;
      index = -1;
      for (int i = 0; i < expected.size(); i++) begin
        if (expected[i].done.ev.book == actual.ev.book) begin
          index = i;
          break;
        end
      end
      if (index < 0) begin
        failed++;
        $display("ERROR cycle %0d: done bundle of book %0d with no event outstanding", cycle,
                 actual.ev.book);
        return;
      end
      head = expected[index];
      expected.delete(index);
    end
    latency = cycle - head.pass_cycle;
    good    = (actual.ev == head.done.ev) && (actual.side == head.done.side) &&
              top_equal(actual.bid_top, head.done.bid_top) &&
              top_equal(actual.ask_top, head.done.ask_top) &&
              report_equal(actual.change0, head.done.change0, !head.done.ev.drop) &&
              report_equal(actual.change1, head.done.change1, !head.done.ev.drop);
    // A record that waits behind a slide of its book is counted, not failed
    if (latency > (head.two_changes ? 4 : 3)) begin
      records_late++;
      flow_note_late(int'(head.done.ev.book), head.done.ev.seq_num);
      if (latency > latency_max) latency_max = latency;
    end
    if (latency < 3) good = 0;
    if (good) begin
      passed++;
    end else begin
      failed++;
      if (errors_shown < 12) begin
        errors_shown++;
        $display("ERROR cycle %0d book %0d seq %0d latency %0d", cycle, head.done.ev.book,
                 head.done.ev.seq_num, latency);
        show_done("expected", head.done);
        show_done("actual  ", actual);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stale requests
  // ---------------------------------------------------------------------------
  typedef struct {
    book_t   book;
    epoch_t  epoch;
    longint  cycle;
  } stale_want_t;

  stale_want_t stale_wanted [$];
  int          stale_seen;

  // Every error raised here must reach ingress within a few cycles, with the
  // epoch of its event; requests of one book may merge.
  always @(posedge clk) begin
    if (!rst_n) begin
      stale_wanted.delete();
    end else begin
      if (sched_ingress_stale.valid) begin
        int matched;
        matched = 0;
        for (int i = stale_wanted.size() - 1; i >= 0; i--) begin
          if (stale_wanted[i].book == sched_ingress_stale.book &&
              stale_wanted[i].epoch == sched_ingress_stale.epoch) begin
            stale_wanted.delete(i);
            matched++;
          end
        end
        if (matched == 0) begin
          failed++;
          $display("ERROR cycle %0d: stale request for book %0d epoch %0d with no error", cycle,
                   sched_ingress_stale.book, sched_ingress_stale.epoch);
        end else begin
          passed++;
          stale_seen++;
        end
      end
      if (stale_wanted.size() != 0 && cycle - stale_wanted[0].cycle > 24) begin
        failed++;
        $display("ERROR cycle %0d: no stale request for book %0d", cycle, stale_wanted[0].book);
        void'(stale_wanted.pop_front());
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Driver
  // ---------------------------------------------------------------------------
  typedef struct {
    level_event_t  event_in;
    event_done_t   done;
    int            total;
  } queued_t;

  queued_t      pending [$];
  queued_t      passing [NumBooks][$];
  queued_t      staged;
  bit           staged_valid;
  int           driven_total;

  always @(negedge clk) begin
    if (!rst_n) begin
      ordtab_sched_sel_valid_s2 <= 1'b0;
      ordtab_sched_valid_s3     <= 1'b0;
      ingress_sched_start_s0    <= 1'b0;
      staged_valid               = 0;
    end else begin
      ordtab_sched_valid_s3     <= 1'b0;
      ordtab_sched_sel_valid_s2 <= 1'b0;
      ingress_sched_start_s0    <= 1'b0;
      if (u_sched.phase_odd_q) begin
        if (staged_valid) begin
          expect_t entry;
          ordtab_sched_valid_s3 <= 1'b1;
          ordtab_sched_event_s3 <= staged.event_in;
          entry.done        = staged.done;
          passing[staged.event_in.ev.book].push_back(staged);
          entry.pass_cycle  = cycle;
          entry.two_changes = staged.event_in.change0.valid && staged.event_in.change1.valid;
          driven_total      = staged.total;
          expected.push_back(entry);
          events_sent++;
          staged_valid = 0;
        end
      end else if (pending.size() != 0 && !sched_ingress_block[pending[0].event_in.ev.book]) begin
        staged                     = pending.pop_front();
        staged_valid               = 1;
        ingress_sched_start_s0    <= 1'b1;
        ordtab_sched_sel_valid_s2 <= 1'b1;
        ordtab_sched_sel_book_s2  <= staged.event_in.ev.book;
      end
      if (sched_egress_valid_s6) check_done(sched_egress_done_s6);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  // Pass model
  // An event of a stopped book changes nothing until it replays from the
  // wait buffer, so the pass model takes each event at its own ladder pass
  // rather than when it is driven.
  always @(posedge clk) begin
    if (rst_n && u_sched.phase_odd_q && sched_ladder_op_valid_s3 &&
        sched_ladder_op_s3.kind != LadAppend) begin
      int      book;
      queued_t head;
      book = int'(sched_ladder_op_s3.book);
      if (passing[book].size() == 0) begin
        failed++;
        $display("ERROR cycle %0d: ladder pass of book %0d with no event driven", cycle, book);
      end else begin
        head = passing[book].pop_front();
        if ((sched_ladder_op_s3.side != head.event_in.side) ||
            (sched_ladder_op_s3.change0 != head.event_in.change0) ||
            (sched_ladder_op_s3.change1 != head.event_in.change1)) begin
          failed++;
          $display("ERROR cycle %0d: ladder pass of book %0d out of order, seq %0d expected",
                   cycle, book, head.event_in.ev.seq_num);
        end
        void'(pass_model.apply(head.event_in));
        if (!head.event_in.ev.drop && head.done.ev.error == ErrQtyOvf) begin
          stale_wanted.push_back('{book: head.event_in.ev.book,
                                   epoch: head.event_in.ev.epoch, cycle: cycle});
        end
      end
    end
  end

  int slide_moves;
  int ovf_updates;
  int ovf_moves;
  int ovf_peak;

  // Slides of the move engine per book side, from the slow decision to the
  // end of the side's pending flag
  int     engine_slides;
  longint engine_start [NumBookSides];
  int     engine_levels[NumBookSides];
  int     engine_small_max;
  int     engine_max;
  bit     engine_running[NumBookSides];

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (engine_running[s]) engine_running[s] = 0;
    end else begin
      for (int s = 0; s < NumBookSides; s++) begin
        int took;
        if (u_sched.u_slide.moving && u_sched.u_slide.side == book_side_t'(s) &&
            !engine_running[s]) begin
          engine_running[s] = 1;
          engine_start[s]   = cycle;
          engine_levels[s]  = 0;
        end
        if (engine_running[s] && ovf_result.valid && ovf_result.book_side == book_side_t'(s) &&
            (ovf_result.kind == OvfInsert ||
             (ovf_result.kind == OvfTake && ovf_result.num_levels != 0))) begin
          engine_levels[s]++;
        end
        if (engine_running[s] && !u_sched.side_pending[s] && !u_sched.side_moving[s] &&
            !(u_sched.u_slide.moving && u_sched.u_slide.side == book_side_t'(s))) begin
          engine_running[s] = 0;
          engine_slides++;
          took = int'(cycle - engine_start[s]);
          if (took > engine_max) engine_max = took;
          if (engine_levels[s] <= 4 && took > engine_small_max) engine_small_max = took;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && int'(ovf_occupancy) > ovf_peak) ovf_peak = int'(ovf_occupancy);
    if (rst_n && sched_regs_slide) slide_moves++;
    if (rst_n && ovf_op_valid && ovf_op.kind == OvfUpdate) ovf_updates++;
    if (rst_n && ovf_op_valid && ovf_op.kind inside {OvfInsert, OvfTake}) ovf_moves++;
  end

  task automatic wait_idle(int extra);
    while (pending.size() != 0 || staged_valid) @(posedge clk);
    repeat (extra) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Flow generator
  // ---------------------------------------------------------------------------
  // Orders per book side: key to a queue of order quantities
  typedef int unsigned order_list_t [$];
  order_list_t  orders     [NumBookSides][key_index_t];
  epoch_t       gen_epoch  [NumBooks];
  int unsigned  gen_seq    [NumBooks];
  longint       gen_center [NumBookSides];

  function automatic level_event_t blank_event(int book, int side, event_type_e kind);
    level_event_t e;
    e                 = '0;
    e.ev.event_type   = kind;
    e.ev.type_valid   = 1'b1;
    e.ev.book         = book_t'(book);
    e.ev.side         = side[0];
    e.ev.seq_num      = gen_seq[book];
    e.ev.epoch        = gen_epoch[book];
    e.side            = side[0];
    gen_seq[book]++;
    return e;
  endfunction

  function automatic level_change_t make_change(longint key, longint dqty, int dcount);
    level_change_t c;
    c.valid  = 1'b1;
    c.key    = key_t'(key);
    c.dqty   = delta_qty_t'(dqty);
    c.dcount = 2'(dcount);
    return c;
  endfunction

  // The model runs when an event is queued, in acceptance order, so the
  // generator can follow what it applied.
  function automatic bit queue_event(level_event_t e);
    queued_t entry;
    entry.event_in = e;
    entry.done     = model.apply(e);
    entry.total    = (watch_side >= 0) ? model.level_total(watch_side) : 0;
    pending.push_back(entry);
    if (e.ev.event_type == EvClear) begin
      orders[2*e.ev.book].delete();
      orders[2*e.ev.book+1].delete();
    end
    return !entry.done.ev.drop;
  endfunction

  // Order book edits
  function automatic void order_add(int bs, longint key, int unsigned qty);
    orders[bs][key_index(key)].push_back(qty);
  endfunction

  function automatic int unsigned order_take(int bs, longint key, int index);
    int unsigned qty;
    qty = orders[bs][key_index(key)][index];
    orders[bs][key_index(key)].delete(index);
    if (orders[bs][key_index(key)].size() == 0) orders[bs].delete(key_index(key));
    return qty;
  endfunction

  task automatic gen_add(int book, int side, longint key, int unsigned qty);
    level_event_t e;
    int           bs;
    bs        = 2 * book + side;
    e         = blank_event(book, side, EvAdd);
    e.ev.qty  = qty;
    e.change0 = make_change(key, longint'(qty), 1);
    if (queue_event(e)) order_add(bs, key, qty);
  endtask

  task automatic gen_delete(int book, int side, longint key, int index);
    level_event_t e;
    int           bs;
    int unsigned  qty;
    bs        = 2 * book + side;
    e         = blank_event(book, side, EvDelete);
    qty       = orders[bs][key_index(key)][index];
    e.change0 = make_change(key, -longint'(qty), -1);
    if (queue_event(e)) void'(order_take(bs, key, index));
  endtask

  task automatic gen_execute(int book, int side, longint key, int index, int unsigned amount);
    level_event_t e;
    int           bs;
    int unsigned  qty;
    bs  = 2 * book + side;
    e   = blank_event(book, side, EvExecute);
    qty = orders[bs][key_index(key)][index];
    if (amount >= qty) begin
      e.change0 = make_change(key, -longint'(qty), -1);
      if (queue_event(e)) void'(order_take(bs, key, index));
    end else begin
      e.change0 = make_change(key, -longint'(amount), 0);
      if (queue_event(e)) orders[bs][key_index(key)][index] = qty - amount;
    end
  endtask

  task automatic gen_modify(int book, int side, longint key, int index, longint new_key,
                            int unsigned new_qty);
    level_event_t e;
    int           bs;
    int unsigned  qty;
    bs  = 2 * book + side;
    e   = blank_event(book, side, EvModify);
    qty = orders[bs][key_index(key)][index];
    if (new_key == key) begin
      e.change0 = make_change(key, longint'(new_qty) - longint'(qty), 0);
      if (queue_event(e)) orders[bs][key_index(key)][index] = new_qty;
    end else begin
      e.change0 = make_change(key, -longint'(qty), -1);
      e.change1 = make_change(new_key, longint'(new_qty), 1);
      if (queue_event(e)) begin
        void'(order_take(bs, key, index));
        order_add(bs, new_key, new_qty);
      end
    end
  endtask

  task automatic gen_clear(int book);
    level_event_t e;
    gen_epoch[book]++;
    e = blank_event(book, 0, EvClear);
    void'(queue_event(e));
  endtask

  task automatic gen_upstream_drop(int book, int side);
    level_event_t e;
    e          = blank_event(book, side, EvDelete);
    e.ev.drop  = 1'b1;
    e.ev.stale = 1'b1;
    e.ev.error = ErrUnknown;
    void'(queue_event(e));
  endtask

  // Pick a random live order of a side
  function automatic bit pick_order(int bs, output longint key, output int index);
    int         n;
    int         target;
    int         seen;
    key_index_t k;
    n = orders[bs].num();
    if (n == 0) return 0;
    target = $urandom_range(n - 1);
    seen   = 0;
    void'(orders[bs].first(k));
    while (seen < target) begin
      void'(orders[bs].next(k));
      seen++;
    end
    key   = index_key(k);
    index = $urandom_range(orders[bs][k].size() - 1);
    return 1;
  endfunction

  // Best level of a side in the generator's view
  function automatic bit best_key(int bs, output longint key);
    key_index_t k;
    if (orders[bs].first(k) == 0) return 0;
    key = index_key(k);
    return 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Measurements
  // ---------------------------------------------------------------------------
  int      watch_side = -1;
  longint  watch_cycles;
  int      watch_min_count;
  int      watch_max_deficit;
  longint  watch_deficit_cycles;
  longint  watch_empty_cycles;
  longint  delete_cycle [$];
  longint  appended;
  longint  deletes_seen;
  longint  max_lag;
  longint  lag_over8;
  longint  lag_samples;
  int      last_count;

  task automatic watch_start(int bs);
    watch_side           = bs;
    watch_cycles         = 0;
    watch_min_count      = 99;
    watch_max_deficit    = 0;
    watch_deficit_cycles = 0;
    watch_empty_cycles   = 0;
    delete_cycle.delete();
    appended             = 0;
    deletes_seen         = 0;
    max_lag              = 0;
    lag_over8            = 0;
    lag_samples          = 0;
    last_count           = int'(ladder_sched_status[bs].count);
  endtask

  // A delete that takes a ladder level is repaid when the refills have put
  // back as many levels as were taken; the lag is measured per delete.
  always @(posedge clk) begin
    if (rst_n && watch_side >= 0) begin
      int n;
      int total;
      int target;
      n      = int'(ladder_sched_status[watch_side].count);
      total  = driven_total;
      target = (total < LadderDepth) ? total : LadderDepth;
      watch_cycles++;
      if (n < watch_min_count && total > 0) watch_min_count = n;
      if (target - n > watch_max_deficit) watch_max_deficit = target - n;
      if (n < target) watch_deficit_cycles++;
      if (n == 0 && total > 0) watch_empty_cycles++;
      if (ladder_sched_result_s4.valid && ladder_sched_result_s4.kind == LadAppend &&
          book_side(ladder_sched_result_s4.book, ladder_sched_result_s4.side) == watch_side &&
          ladder_sched_result_s4.append_accepted) begin
        appended += n - last_count;
      end
      while (delete_cycle.size() != 0 && appended > 0) begin
        longint lag;
        lag = cycle - delete_cycle.pop_front();
        appended--;
        lag_samples++;
        if (lag > max_lag) max_lag = lag;
        if (lag > 8) lag_over8++;
      end
      last_count = n;
    end
  end

  function automatic void note_ladder_take(int bs);
    if (bs == watch_side && driven_total >= LadderDepth) begin
      delete_cycle.push_back(cycle);
    end
  endfunction

  task automatic watch_report(string name);
    $display("%s: cycles %0d, min ladder count %0d, max deficit %0d, cycles below target %0d, ",
             name, watch_cycles, watch_min_count, watch_max_deficit, watch_deficit_cycles);
    $display("%s: cycles empty with levels left %0d, refill lag max %0d over 8: %0d of %0d",
             name, watch_empty_cycles, max_lag, lag_over8, lag_samples);
    watch_side = -1;
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  task automatic reset_all();
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    model.reset();
    pass_model.reset();
    pending.delete();
    foreach (passing[b]) passing[b].delete();
    staged_valid = 0;
    expected.delete();
    for (int s = 0; s < NumBookSides; s++) begin
      orders[s].delete();
    end
    for (int b = 0; b < NumBooks; b++) begin
      gen_epoch[b]        = '0;
      gen_seq[b]          = 0;
    end
    @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);
  endtask

  // Drain one side through sparse levels by deleting the best level
  task automatic test_drain(int book, int side, int levels, int spacing);
    longint base;
    int     bs;
    bs   = 2 * book + side;
    base = longint'($urandom_range(2000000)) - 1000000;
    for (int i = 0; i < levels; i++) begin
      gen_add(book, side, base + longint'(i * spacing), 100 + i);
    end
    wait_idle(40);
    watch_start(bs);
    for (int i = 0; i < levels; i++) begin
      longint key;
      void'(best_key(bs, key));
      wait_for_room();
      note_ladder_take_at_pass(bs);
      gen_delete(book, side, key, 0);
    end
    wait_idle(40);
    watch_report("drain");
  endtask

  // Deletes are timed by their pass, so the queue is kept short
  task automatic wait_for_room();
    while (pending.size() > 1) @(posedge clk);
  endtask

  bit note_next_pass;
  int note_side;

  task automatic note_ladder_take_at_pass(int bs);
    note_next_pass = 1;
    note_side      = bs;
  endtask

  // One modify every 2 cycles moving the best level's only order below the ladder
  task automatic test_modify_stream(int book, int side, int levels, int moves, int spacing);
    longint base;
    longint deepest;
    int     bs;
    bs      = 2 * book + side;
    base    = longint'($urandom_range(2000000)) - 1000000;
    for (int i = 0; i < levels; i++) begin
      gen_add(book, side, base + longint'(i * spacing), 50 + i);
    end
    deepest = base + longint'((levels - 1) * spacing);
    wait_idle(40);
    watch_start(bs);
    for (int i = 0; i < moves; i++) begin
      longint key;
      longint new_key;
      void'(best_key(bs, key));
      new_key = deepest + longint'($urandom_range(spacing, 1));
      if (new_key - model.anchor[bs] >= WindowKeys) begin
        new_key = key + longint'(LadderDepth * spacing) + longint'($urandom_range(spacing - 1, 1));
      end
      while (orders[bs].exists(key_index(new_key))) new_key++;
      if (new_key > deepest) deepest = new_key;
      wait_for_room();
      note_ladder_take_at_pass(bs);
      gen_modify(book, side, key, 0, new_key, 10 + $urandom_range(90));
    end
    wait_idle(40);
    watch_report("modify_stream");
  endtask

  // Random traffic on a few books, keys kept mostly inside the window
  task automatic test_random(int events, int book_count, int window_error_rate,
                             bit settle = 1);
    for (int s = 0; s < NumBookSides; s++) begin
      gen_center[s] = longint'($urandom_range(4000000)) - 2000000;
    end
    // Keys near the 33-bit limits on one book
    gen_center[2] = longint'(32'h7FFF_F000);
    gen_center[3] = -longint'(32'h7FFF_F000);
    for (int n = 0; n < events; n++) begin
      int     book;
      int     side;
      int     bs;
      int     pick;
      longint key;
      int     index;
      book = $urandom_range(book_count - 1);
      side = $urandom_range(1);
      bs   = 2 * book + side;
      pick = $urandom_range(99);
      if (model.stale[book] && $urandom_range(3) == 0) begin
        gen_clear(book);
      end else if (pick < 2) begin
        gen_clear(book);
      end else if (pick < 4) begin
        gen_upstream_drop(book, side);
      end else if (pick < 4 + window_error_rate) begin
        gen_add(book, side, gen_center[bs] + 9000 + $urandom_range(1000), 5);
      end else if (pick < 45 || orders[bs].num() == 0) begin
        key = gen_center[bs] + longint'($urandom_range(1200)) - 300;
        gen_add(book, side, key, 1 + $urandom_range(500));
      end else if (pick < 62) begin
        void'(pick_order(bs, key, index));
        gen_delete(book, side, key, index);
      end else if (pick < 75) begin
        void'(pick_order(bs, key, index));
        gen_execute(book, side, key, index, 1 + $urandom_range(600));
      end else if (pick < 85) begin
        void'(pick_order(bs, key, index));
        gen_modify(book, side, key, index, key, 1 + $urandom_range(500));
      end else begin
        longint new_key;
        void'(pick_order(bs, key, index));
        new_key = gen_center[bs] + longint'($urandom_range(1200)) - 300;
        gen_modify(book, side, key, index, new_key, 1 + $urandom_range(500));
      end
      if ($urandom_range(7) == 0) begin
        gen_center[bs] += longint'($urandom_range(40)) - 20;
      end
      wait_for_room();
      if ($urandom_range(9) == 0) repeat ($urandom_range(6)) @(posedge clk);
    end
    if (settle) wait_idle(40);
  endtask

  // Levels spread over more than a window, a jump of the touch to better
  // prices that spills the deep end, then a drain that restores it
  task automatic test_slide_walk(int book, int side, int jump);
    longint base;
    longint key;
    int     bs;
    bs   = 2 * book + side;
    base = longint'($urandom_range(2000000)) - 1000000;
    for (int i = 0; i < 60; i++) gen_add(book, side, base + longint'(i * 100), 10 + i);
    wait_idle(20);
    gen_add(book, side, base - longint'(jump), 7);
    gen_add(book, side, base - longint'(jump) + 3, 8);
    wait_idle(60);
    for (int i = 0; i < 70; i++) begin
      if (!best_key(bs, key)) break;
      gen_delete(book, side, key, 0);
      wait_for_room();
    end
    wait_idle(60);
  endtask

  // Deep levels of one side hit hard while refills run
  task automatic test_deep_churn(int events);
    int     book;
    int     side;
    int     bs;
    longint base;
    book = 5;
    side = 0;
    bs   = 2 * book + side;
    base = 12345;
    for (int i = 0; i < 60; i++) gen_add(book, side, base + longint'(i * 3), 10);
    for (int n = 0; n < events; n++) begin
      longint key;
      int     index;
      int     pick;
      pick = $urandom_range(99);
      if (orders[bs].num() < 20 || pick < 40) begin
        key = base + longint'($urandom_range(400));
        gen_add(book, side, key, 1 + $urandom_range(50));
      end else if (pick < 70) begin
        void'(best_key(bs, key));
        gen_delete(book, side, key, 0);
      end else if (pick < 85) begin
        void'(pick_order(bs, key, index));
        gen_delete(book, side, key, index);
      end else begin
        longint new_key;
        void'(pick_order(bs, key, index));
        new_key = base + longint'($urandom_range(400));
        gen_modify(book, side, key, index, new_key, 1 + $urandom_range(50));
      end
      wait_for_room();
    end
    wait_idle(40);
  endtask

  // Key of the n-th best level in the generator's view
  function automatic bit nth_key(int bs, int n, output longint key);
    key_index_t k;
    if (!orders[bs].first(k)) return 0;
    for (int i = 0; i < n; i++) begin
      if (!orders[bs].next(k)) return 0;
    end
    key = index_key(k);
    return 1;
  endfunction

  // Traffic aimed at the levels just past the ladder while refills run
  task automatic test_horizon_churn(int book, int side, int events);
    int     bs;
    longint base;
    bs   = 2 * book + side;
    base = longint'($urandom_range(100000)) - 50000;
    for (int i = 0; i < 70; i++) gen_add(book, side, base + longint'(i * 4), 20 + i);
    for (int n = 0; n < events; n++) begin
      longint key;
      longint near;
      int     index;
      int     pick;
      pick = $urandom_range(99);
      if (orders[bs].num() < 45) begin
        void'(nth_key(bs, orders[bs].num() - 1, key));
        gen_add(book, side, key + 1 + $urandom_range(6), 1 + $urandom_range(50));
      end else if (pick < 30) begin
        void'(best_key(bs, key));
        gen_delete(book, side, key, 0);
      end else begin
        void'(nth_key(bs, 32 + $urandom_range(6), near));
        if (pick < 50) begin
          gen_add(book, side, near + longint'($urandom_range(3)), 1 + $urandom_range(50));
        end else if (pick < 65) begin
          gen_add(book, side, near, 1 + $urandom_range(50));
        end else if (pick < 78) begin
          gen_delete(book, side, near, $urandom_range(orders[bs][key_index(near)].size() - 1));
        end else if (pick < 88) begin
          gen_execute(book, side, near, 0, 1 + $urandom_range(30));
        end else begin
          longint other;
          void'(nth_key(bs, 33 + $urandom_range(5), other));
          gen_modify(book, side, near, 0, other + longint'($urandom_range(2)),
                     1 + $urandom_range(50));
        end
      end
      wait_for_room();
    end
    wait_idle(40);
  endtask

  // Quantity wrap on a level in the ladder and on one below it
  task automatic test_wrap();
    int     book;
    longint base;
    book = 7;
    base = 5000;
    gen_add(book, 1, base, 32'hFFFF_FF00);
    for (int i = 1; i < 40; i++) gen_add(book, 1, base + longint'(i * 2), 1);
    gen_add(book, 0, -base, 7);
    gen_add(book, 1, base, 32'h0000_0200);
    for (int i = 0; i < 3; i++) gen_add(book, 0, -base - 1 - longint'(i), 1);
    gen_clear(book);
    gen_add(book, 1, base, 9);
    for (int i = 1; i < 40; i++) gen_add(book, 1, base + longint'(i * 2), 1);
    gen_add(book, 1, base + 78, 32'hFFFF_FFF0);
    for (int i = 0; i < 3; i++) gen_add(book, 0, -base - 1 - longint'(i), 1);
    gen_add(book, 1, base + 78, 32'h0000_0100);
    for (int i = 0; i < 3; i++) gen_add(book, 0, -base - 10 - longint'(i), 1);
    gen_clear(book);
    wait_idle(40);
  endtask

  // Wrap on the second level of a modify whose two levels are both below the
  // ladder, followed at once by another event of the book
  task automatic test_wrap_second();
    int     book;
    longint base;
    book = 10;
    base = 7000;
    for (int i = 0; i < 40; i++) gen_add(book, 1, base + longint'(i * 2), 1);
    gen_add(book, 1, base + 84, 1);
    gen_add(book, 1, base + 90, 32'hFFFF_FF00);
    wait_idle(20);
    gen_modify(book, 1, base + 84, 0, base + 90, 32'h0000_0200);
    gen_add(book, 0, -base, 5);
    gen_add(book, 0, -base - 1, 5);
    gen_clear(book);
    wait_idle(40);
  endtask

  always @(posedge clk) begin
    if (rst_n && note_next_pass && ordtab_sched_valid_s3 === 1'b1) begin
      note_ladder_take(note_side);
      note_next_pass = 0;
    end
  end

  `include "dv/unit/levelpipe/levelpipe_find_cases.svh"
  `include "dv/unit/levelpipe/levelpipe_ovf_cases.svh"
  `include "dv/unit/levelpipe/levelpipe_refill_cases.svh"
  `include "dv/unit/levelpipe/levelpipe_flow_cases.svh"
  `include "dv/unit/levelpipe/levelpipe_slide_refill_cases.svh"

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    passed       = 0;
    failed       = 0;
    known        = 0;
    errors_shown = 0;
    events_sent  = 0;
    ordtab_sched_event_s3 = '0;
    ordtab_sched_sel_book_s2 = '0;

    reset_all();
    test_find_anchor_word(12, 1);
    test_find_after_clear(13, 0);
    test_drain(3, 1, 500, 7);
    test_drain(4, 0, 500, 5);
    test_modify_stream(6, 1, 40, 500, 8);
    test_modify_stream(6, 0, 40, 500, 3);
    test_wrap();
    test_wrap_second();
    test_slide_walk(10, 1, 1500);
    test_slide_walk(11, 0, 5000);
    ovf_cases();
    refill_cases();
    flow_cases();
    slide_refill_cases();
    test_deep_churn(4000);
    test_horizon_churn(8, 0, 20000);
    test_horizon_churn(9, 1, 20000);
    test_random(30000, 4, 1);
    // Reset with events, store updates and refills in flight
    test_random(3000, 2, 0, 0);
    reset_all();
    test_drain(3, 1, 120, 7);
    test_random(30000, 16, 0);
    test_bank_rounds(60, 3);
    test_bank_rounds(60, 2);

    wait_idle(40);
    if (expected.size() != 0) begin
      failed += expected.size();
      $display("ERROR: %0d events without a done bundle", expected.size());
    end
    $display("events %0d, append mismatches %0d, stale requests %0d", events_sent,
             append_errors, stale_seen);
    $display("slide: anchor moves %0d, overflow updates %0d, spills and restores %0d",
             slide_moves, ovf_updates, ovf_moves);
    $display("slide: overflow peak %0d, late records %0d, max latency %0d",
             ovf_peak, records_late, latency_max);
    $display("slide: engine slides %0d, longest %0d cycles, longest with 4 levels or fewer %0d",
             engine_slides, engine_max, engine_small_max);
    if (ovf_peak == OvfEntries) begin
      failed++;
      $display("ERROR: the overflow store filled, which the model does not follow");
    end
    coverage_report();
    ovf_report();
    if (known != 0) $display("levelpipe: %0d known figure misses, listed in the known issues", known);
    $display("levelpipe: %0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Refill activity, to show which paths a run reached
  longint cov_search;
  longint cov_append;
  longint cov_append_accepted;
  longint cov_append_levels;
  longint cov_partial;
  longint cov_evict;
  longint cov_kill;
  longint cov_patch_insert;
  longint cov_patch_hit;
  longint cov_forward_read;
  longint cov_late_done;
  longint cov_store_read;
  longint cov_bank_share;
  longint cov_bank_other;

  always @(posedge clk) begin
    if (rst_n) begin
      if (find_valid) cov_search++;
      if (sched_ladder_op_valid_s3 && sched_ladder_op_s3.kind == LadAppend) begin
        cov_append++;
        cov_append_levels += sched_ladder_op_s3.append.num_levels;
        if (u_sched.u_refill.append_taken != sched_ladder_op_s3.append.num_levels &&
            u_sched.u_refill.append_accepted) cov_partial++;
      end
      if (ladder_sched_result_s4.valid && ladder_sched_result_s4.kind == LadAppend &&
          ladder_sched_result_s4.append_accepted) cov_append_accepted++;
      if (u_sched.u_refill.evict) cov_evict++;
      for (int i = 0; i < u_sched.u_refill.NumContexts; i++) begin
        if (u_sched.u_refill.head_dead[i]) cov_kill++;
      end
      if (read_valid && read_grant && read_forward) cov_forward_read++;
      if (a_valid && a_store) cov_store_read++;
      if (u_deep.refill_read && u_deep.event_read) cov_bank_share++;
      if (u_sched.u_refill.read_issue && u_sched.u_refill.use_other) cov_bank_other++;
      if (u_sched.valid_s6) cov_late_done++;
    end
  end



  // Patches per context
  for (genvar g = 0; g < 8; g++) begin : g_cov
    always @(posedge clk) begin
      if (rst_n && u_sched.phase_odd_q && u_sched.u_refill.g_ctx[g].u_ctx.active_q) begin
        if (u_sched.u_refill.g_ctx[g].u_ctx.create_slot != '0) cov_patch_insert++;
        for (int e = 0; e < 4; e++) begin
          if (u_sched.u_refill.g_ctx[g].u_ctx.slot_hit[e] &&
              u_sched.u_refill.g_ctx[g].u_ctx.slot_issued_q[e] &&
              !u_sched.u_refill.g_ctx[g].u_ctx.slot_known_q[e])
            cov_patch_hit++;
        end
      end
    end
  end

  task automatic coverage_report();
    $display("refill: searches %0d, appends %0d (accepted %0d, levels %0d, partial %0d)",
             cov_search, cov_append, cov_append_accepted, cov_append_levels, cov_partial);
    $display("refill: evictions %0d, killed %0d, created-level patches %0d, found-level patches %0d",
             cov_evict, cov_kill, cov_patch_insert, cov_patch_hit);
    $display("store: slot A reads %0d, even-cycle refill reads %0d, late done bundles %0d",
             cov_store_read, cov_forward_read, cov_late_done);
    $display("store: reads beside an event read %0d, refill reads moved to the other bank %0d",
             cov_bank_share, cov_bank_other);
  endtask

  // Every append must carry the next levels after its search key as they
  // stand after the event passes before it
  int append_errors;

  always @(posedge clk) begin
    if (rst_n && sched_ladder_op_valid_s3 && sched_ladder_op_s3.kind == LadAppend) begin
      int         bs;
      key_index_t key;
      longint     search;
      bit         found;
      level_t  wanted [2];
      int      available;
      bs        = 2 * int'(sched_ladder_op_s3.book) + int'(sched_ladder_op_s3.side);
      search    = longint'($signed(sched_ladder_op_s3.append.search_key));
      available = 0;
      found     = pass_model.levels[bs].first(key) != 0;
      while (found && index_key(key) <= search) found = pass_model.levels[bs].next(key) != 0;
      while (found && available < 3) begin
        if (available < 2) begin
          wanted[available].key   = key_t'(index_key(key));
          wanted[available].qty   = qty_t'(pass_model.levels[bs][key].qty);
          wanted[available].count = count_t'(pass_model.levels[bs][key].count);
        end
        available++;
        found = pass_model.levels[bs].next(key) != 0;
      end
      if ((ladder_sched_status[bs].horizon_inf == 1'b0) &&
          (ladder_sched_status[bs].horizon == sched_ladder_op_s3.append.search_key)) begin
        bit bad;
        bad = 0;
        if (int'(sched_ladder_op_s3.append.num_levels) > available) bad = 1;
        if (sched_ladder_op_s3.append.num_levels >= 1 &&
            sched_ladder_op_s3.append.level0 != wanted[0]) bad = 1;
        if (sched_ladder_op_s3.append.num_levels >= 2 &&
            sched_ladder_op_s3.append.level1 != wanted[1]) bad = 1;
        if (sched_ladder_op_s3.append.exhausted &&
            available != int'(sched_ladder_op_s3.append.num_levels)) bad = 1;
        if (bad) begin
          append_errors++;
          failed++;
          if (errors_shown < 12) begin
            key_t k0;
            key_t k1;
            errors_shown++;
            k0 = wanted[0].key;
            k1 = wanted[1].key;
            $display("ERROR cycle %0d append side %0d num %0d exh %0d: model has %0d after, next %0d q %0d c %0d, %0d q %0d c %0d",
                     cycle, bs, sched_ladder_op_s3.append.num_levels,
                     sched_ladder_op_s3.append.exhausted, available, $signed(k0), wanted[0].qty,
                     wanted[0].count, $signed(k1), wanted[1].qty, wanted[1].count);
          end
        end
      end
    end
  end

  // Refill trace
  bit trace_on;
  initial trace_on = $test$plusargs("trace");

  always @(posedge clk) begin
    if (trace_on && rst_n) begin
      if (find_valid) $display("T%0d search ctx %0d side %0d key %0d n %0d", cycle, find_tag,
                               find_side, $signed(find_key), ladder_sched_status[find_side].count);
      if (found_valid) $display("T%0d found ctx %0d num %0d exh %0d k0 %0d k3 %0d", cycle,
                                found_tag, found_num, found_exhausted, $signed(found_keys[0]),
                                $signed(found_keys[3]));
      if (read_valid && read_grant) $display("T%0d read %0d", cycle, $signed(read_key));
      if (sched_ladder_op_valid_s3 && sched_ladder_op_s3.kind == LadAppend) begin
        key_t search_key;
        key_t first_key;
        key_t second_key;
        search_key = sched_ladder_op_s3.append.search_key;
        first_key  = sched_ladder_op_s3.append.level0.key;
        second_key = sched_ladder_op_s3.append.level1.key;
        $display("T%0d append side %0d search %0d num %0d exh %0d k0 %0d q %0d c %0d k1 %0d q %0d c %0d",
                 cycle, book_side(sched_ladder_op_s3.book, sched_ladder_op_s3.side),
                 $signed(search_key), sched_ladder_op_s3.append.num_levels,
                 sched_ladder_op_s3.append.exhausted, $signed(first_key),
                 sched_ladder_op_s3.append.level0.qty, sched_ladder_op_s3.append.level0.count,
                 $signed(second_key), sched_ladder_op_s3.append.level1.qty,
                 sched_ladder_op_s3.append.level1.count);
      end
      if (ladder_sched_result_s4.valid && ladder_sched_result_s4.kind == LadAppend)
        $display("T%0d append result accepted %0d n %0d inf %0d H %0d", cycle,
                 ladder_sched_result_s4.append_accepted, ladder_sched_result_s4.status.count,
                 ladder_sched_result_s4.status.horizon_inf,
                 $signed(ladder_sched_result_s4.status.horizon));
    end
  end

  // Watchdog
  // Stop a run that retires no event and returns no overflow result for
  // StallLimit cycles while events are queued or in flight or the move engine
  // is busy. Appends do not count, because a stalled refill can repeat an
  // empty one forever. The longest wait of a run is printed at its end.
  localparam longint StallLimit = 20000;

  longint stall_cycles;
  longint stall_longest = 0;

  always @(posedge clk) begin
    if (!rst_n || sched_egress_valid_s6 || ovf_result.valid) begin
      stall_cycles = 0;
    end else if (pending.size() != 0 || staged_valid || expected.size() != 0 ||
                 u_sched.side_pending != '0 || (|u_sched.u_move.ctx_busy)) begin
      stall_cycles++;
      if (stall_cycles > stall_longest) stall_longest = stall_cycles;
      if (stall_cycles >= StallLimit) begin
        $display("ERROR cycle %0d: watchdog, no progress for %0d cycles with %0d events queued and %0d in flight",
                 cycle, stall_cycles, pending.size() + int'(staged_valid), expected.size());
        $display("levelpipe: %0d passed, %0d failed", passed, failed + 1);
        $finish;
      end
    end
  end

  final $display("stall: longest wait %0d cycles, limit %0d", stall_longest, StallLimit);

  initial begin
    #40000000;
    $display("ERROR: watchdog, time limit");
    $display("levelpipe: %0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
