// =============================================================================
// tb_ladder.sv : ladder unit testbench against the reference model
// =============================================================================

module tb_ladder;
  import sdw_pkg::*;

  // ---------------------------------------------------------------------------
  // Model interface
  // ---------------------------------------------------------------------------
  import "DPI-C" function void lm_init(input int seed);

  import "DPI-C" function void lm_cycle(
    output bit     sel_valid,
    output int     sel_book,
    output bit     op_valid,
    output int     kind,
    output int     book,
    output int     side,
    output bit     commit,
    output bit     c0_valid,
    output longint c0_key,
    output longint c0_dqty,
    output int     c0_dcount,
    output bit     c1_valid,
    output longint c1_key,
    output longint c1_dqty,
    output int     c1_dcount,
    output longint search_key,
    output int     num_levels,
    output bit     exhausted,
    output longint l0_key,
    output int     l0_qty,
    output int     l0_count,
    output longint l1_key,
    output int     l1_qty,
    output int     l1_count
  );

  import "DPI-C" function int lm_check_result(
    input bit     valid,
    input int     kind,
    input int     book,
    input int     side,
    input bit     committed,
    input bit     append_accepted,
    input int     change_flags,
    input int     c0_qty,
    input int     c0_count,
    input int     c1_qty,
    input int     c1_count,
    input bit     bid_valid,
    input longint bid_key,
    input int     bid_qty,
    input int     bid_count,
    input bit     ask_valid,
    input longint ask_key,
    input int     ask_qty,
    input int     ask_count,
    input int     status_count,
    input bit     status_inf,
    input longint status_horizon
  );

  import "DPI-C" function int lm_check_status(
    input int     bs,
    input int     count,
    input bit     horizon_inf,
    input longint horizon
  );

  import "DPI-C" function int lm_entry_count(input int bs);

  import "DPI-C" function int lm_check_entry(
    input int     bs,
    input int     index,
    input longint key,
    input int     qty,
    input int     count
  );

  import "DPI-C" function int lm_invariant_errors();

  import "DPI-C" function void lm_print_stats();

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                              clk;
  logic                              rst_n;
  logic                              sched_ladder_sel_valid_s2;
  book_t                             sched_ladder_sel_book_s2;
  logic                              sched_ladder_op_valid_s3;
  ladder_op_t                        sched_ladder_op_s3;
  logic                              sched_ladder_commit_s3;
  ladder_result_t                    ladder_sched_result_s4;
  ladder_status_t [NumBookSides-1:0] ladder_sched_status;

  sdw_ladder dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .sched_ladder_sel_valid_s2(sched_ladder_sel_valid_s2),
      .sched_ladder_sel_book_s2 (sched_ladder_sel_book_s2),
      .sched_ladder_op_valid_s3 (sched_ladder_op_valid_s3),
      .sched_ladder_op_s3       (sched_ladder_op_s3),
      .sched_ladder_commit_s3   (sched_ladder_commit_s3),
      .ladder_sched_result_s4   (ladder_sched_result_s4),
      .ladder_sched_status      (ladder_sched_status)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic longint key_value(input key_t key);
    return longint'($signed(key));
  endfunction

  function automatic level_change_t make_change(input bit valid, input longint key,
                                                input longint dqty, input int dcount);
    level_change_t change;
    change.valid  = valid;
    change.key    = key_t'(key);
    change.dqty   = delta_qty_t'(dqty);
    change.dcount = 2'(dcount);
    return change;
  endfunction

  function automatic level_t make_level(input longint key, input int qty, input int count);
    level_t level;
    level.key   = key_t'(key);
    level.qty   = qty_t'(qty);
    level.count = count_t'(count);
    return level;
  endfunction

  task automatic drive_idle();
    sched_ladder_sel_valid_s2 = 1'b0;
    sched_ladder_sel_book_s2  = '0;
    sched_ladder_op_valid_s3  = 1'b0;
    sched_ladder_op_s3        = '0;
    sched_ladder_commit_s3    = 1'b0;
  endtask

  task automatic drive_cycle();
    bit     sel_valid;
    int     sel_book;
    bit     op_valid;
    int     kind;
    int     book;
    int     side;
    bit     commit;
    bit     c0_valid;
    longint c0_key;
    longint c0_dqty;
    int     c0_dcount;
    bit     c1_valid;
    longint c1_key;
    longint c1_dqty;
    int     c1_dcount;
    longint search_key;
    int     num_levels;
    bit     exhausted;
    longint l0_key;
    int     l0_qty;
    int     l0_count;
    longint l1_key;
    int     l1_qty;
    int     l1_count;

    lm_cycle(sel_valid, sel_book, op_valid, kind, book, side, commit, c0_valid, c0_key, c0_dqty,
             c0_dcount, c1_valid, c1_key, c1_dqty, c1_dcount, search_key, num_levels, exhausted,
             l0_key, l0_qty, l0_count, l1_key, l1_qty, l1_count);

    sched_ladder_sel_valid_s2            = sel_valid;
    sched_ladder_sel_book_s2             = book_t'(sel_book);
    sched_ladder_op_valid_s3             = op_valid;
    sched_ladder_commit_s3               = commit;
    sched_ladder_op_s3.kind              = ladder_op_kind_e'(kind);
    sched_ladder_op_s3.book              = book_t'(book);
    sched_ladder_op_s3.side              = side[0];
    sched_ladder_op_s3.change0           = make_change(c0_valid, c0_key, c0_dqty, c0_dcount);
    sched_ladder_op_s3.change1           = make_change(c1_valid, c1_key, c1_dqty, c1_dcount);
    sched_ladder_op_s3.append.search_key = key_t'(search_key);
    sched_ladder_op_s3.append.num_levels = 2'(num_levels);
    sched_ladder_op_s3.append.exhausted  = exhausted;
    sched_ladder_op_s3.append.level0     = make_level(l0_key, l0_qty, l0_count);
    sched_ladder_op_s3.append.level1     = make_level(l1_key, l1_qty, l1_count);
  endtask

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  function automatic int check_result();
    ladder_result_t result;
    int             flags;
    result = ladder_sched_result_s4;
    flags = {
      22'd0,
      result.change1.qty_wrap,
      result.change1.emptied,
      result.change1.created,
      result.change1.in_ladder,
      result.change1.valid,
      result.change0.qty_wrap,
      result.change0.emptied,
      result.change0.created,
      result.change0.in_ladder,
      result.change0.valid
    };
    return lm_check_result(
        result.valid,
        int'(result.kind),
        int'(result.book),
        int'(result.side),
        result.committed,
        result.append_accepted,
        flags,
        int'(result.change0.qty),
        int'(result.change0.count),
        int'(result.change1.qty),
        int'(result.change1.count),
        result.bid_top.valid,
        key_value(
            result.bid_top.level.key
        ),
        int'(result.bid_top.level.qty),
        int'(result.bid_top.level.count),
        result.ask_top.valid,
        key_value(
            result.ask_top.level.key
        ),
        int'(result.ask_top.level.qty),
        int'(result.ask_top.level.count),
        int'(result.status.count),
        result.status.horizon_inf,
        key_value(
            result.status.horizon)
    );
  endfunction

  function automatic int check_status();
    int errors = 0;
    for (int bs = 0; bs < NumBookSides; bs++) begin
      errors += lm_check_status(
          bs,
          int'(ladder_sched_status[bs].count),
          ladder_sched_status[bs].horizon_inf,
          key_value(
              ladder_sched_status[bs].horizon)
      );
    end
    return errors;
  endfunction

  // Held entries are read from inside the design, because only the tops leave
  // it. A pass result waits one cycle in the result register before it is
  // written to the ladder flops, so it is read there until then.
  function automatic level_t held_entry(input int bs, input int index);
    if (dut.writeback_entries_q[bs]) return dut.recent_entries_q[index];
    return dut.ladder_entries_q[bs][index];
  endfunction

  function automatic int check_entries(input int bs);
    int     errors = 0;
    level_t entry;
    for (int i = 0; i < lm_entry_count(bs); i++) begin
      entry = held_entry(bs, i);
      errors += lm_check_entry(bs, i, key_value(entry.key), int'(entry.qty), int'(entry.count));
    end
    return errors;
  endfunction

  // ---------------------------------------------------------------------------
  // Bypass coverage
  // ---------------------------------------------------------------------------
  // Passes that read the previous pass from the result register, on the same
  // side and on the other side, and selections taken from it
  int chained_same;
  int chained_other;
  int recent_selects;

  initial begin
    chained_same   = 0;
    chained_other  = 0;
    recent_selects = 0;
  end

  always @(posedge clk) begin
    if (rst_n && sched_ladder_op_valid_s3 && dut.chain_q) begin
      if (sched_ladder_op_s3.side == dut.recent_side_q) chained_same++;
      else chained_other++;
    end
    if (rst_n && sched_ladder_sel_valid_s2 && |dut.select_recent_s2) recent_selects++;
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  int seed;
  int segments;
  int segment_passes;
  int passed;
  int failed;
  int idle_failures;
  int errors;
  int passes;
  bit pass_pending;
  int pass_book;
  int trace;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("trace=%d", trace)) trace = 0;
    if (!$value$plusargs("segments=%d", segments)) segments = 4;
    if (!$value$plusargs("passes=%d", segment_passes)) segment_passes = 55000;
    passed        = 0;
    failed        = 0;
    idle_failures = 0;
    rst_n         = 1'b0;
    drive_idle();

    for (int segment = 0; segment < segments; segment++) begin
      // Reset lands in the middle of the previous segment's traffic
      if (segment > 0) begin
        drive_cycle();
        @(posedge clk);
        #1;
      end else begin
        @(negedge clk);
      end
      rst_n = 1'b0;
      lm_init(seed * 1000 + segment);
      pass_pending = 1'b0;
      drive_idle();
      repeat (3) begin
        @(negedge clk);
        errors = check_status() + (ladder_sched_result_s4.valid ? 1 : 0);
        if (errors != 0) idle_failures++;
      end
      rst_n  = 1'b1;
      passes = 0;

      while (passes < segment_passes) begin
        @(negedge clk);
        errors = check_result() + check_status();
        if (pass_pending) begin
          errors += check_entries(2 * pass_book) + check_entries(2 * pass_book + 1);
          if (errors == 0) passed++;
          else failed++;
        end else if (errors != 0) begin
          idle_failures++;
        end

        drive_cycle();
        if (trace) begin
          $display("%0t sel %0d/%0d pass %0d kind %0d book %0d side %0d commit %0d", $time,
                   sched_ladder_sel_valid_s2, sched_ladder_sel_book_s2, sched_ladder_op_valid_s3,
                   sched_ladder_op_s3.kind, sched_ladder_op_s3.book, sched_ladder_op_s3.side,
                   sched_ladder_commit_s3);
        end
        pass_pending = sched_ladder_op_valid_s3;
        pass_book    = int'(sched_ladder_op_s3.book);
        if (pass_pending) passes++;
      end

      // Every ladder at the end of the segment
      @(negedge clk);
      errors = check_result() + check_status();
      for (int bs = 0; bs < NumBookSides; bs++) errors += check_entries(bs);
      if (pass_pending) begin
        if (errors == 0) passed++;
        else failed++;
      end else if (errors != 0) begin
        idle_failures++;
      end
    end

    lm_print_stats();
    $display(
        "ladder: %0d chained passes on the same side, %0d on the other side, %0d selections from the result register",
        chained_same, chained_other, recent_selects);
    if (chained_same == 0 || chained_other == 0 || recent_selects == 0) begin
      $display("ladder: a bypass case was never exercised");
      failed++;
    end
    $display("ladder: %0d idle-cycle failures, %0d model invariant failures", idle_failures,
             lm_invariant_errors());
    failed += idle_failures + lm_invariant_errors();
    $display("ladder: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
