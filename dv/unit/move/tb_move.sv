// =============================================================================
// tb_move.sv : slide engine unit testbench
// =============================================================================

module tb_move;
  import sdw_pkg::*;

  localparam int unsigned NumMovers = 4;
  localparam int unsigned BudgetCycles = 24;
  localparam int unsigned BudgetLevels = 4;

  // The trigger is accepted at most 2 cycles before it starts in S, and the
  // engine starts in S+5
  localparam int unsigned StartAfterAccept = 7;

  // Signed, so that window bounds compare correctly with negative keys
  localparam longint WindowSpan = WindowKeys;

  // ---------------------------------------------------------------------------
  // Clock, reset and phase
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  logic phase_odd;

  always #1 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  assign phase_odd = cycle[0];

  // ---------------------------------------------------------------------------
  // Testbench requests
  // ---------------------------------------------------------------------------
  logic          tb_a_valid = 1'b0;
  book_side_t    tb_a_side = '0;
  level_change_t tb_a_change = '0;
  logic          tb_a_store = 1'b0;
  level_t        tb_a_level = '0;
  logic          tb_b_valid = 1'b0;
  book_side_t    tb_b_side = '0;
  level_change_t tb_b_change = '0;
  logic          tb_b_store = 1'b0;
  level_t        tb_b_level = '0;
  logic          tb_ovf_valid = 1'b0;
  ovf_op_t       tb_ovf_op = '0;
  logic          tb_read_valid = 1'b0;
  book_side_t    tb_read_side = '0;
  key_t          tb_read_key = '0;
  logic          tb_find_valid = 1'b0;
  book_side_t    tb_find_side = '0;
  key_t          tb_find_key = '0;
  key_t          tb_find_anchor = '0;
  logic          tb_find_first = 1'b0;

  logic          start_valid = 1'b0;
  book_side_t    start_side = '0;
  key_t          start_anchor = '0;
  key_t          start_target = '0;
  logic          start_write_valid = 1'b0;
  level_t        start_write = '0;

  // Event traffic of other sides through slot A, one change in every even
  // cycle that the testbench leaves, at the given rate
  int            traffic_percent = 0;
  int            traffic_sides[$];
  logic          bg_a_valid = 1'b0;
  book_side_t    bg_a_side = '0;
  level_change_t bg_a_change = '0;
  int            traffic_changes = 0;

  // Port stalls, drawn every cycle
  int            stall_percent = 0;
  logic          stall_read = 1'b0;
  logic          stall_yield = 1'b0;
  logic          stall_ovf = 1'b0;
  logic          stall_write = 1'b0;

  always @(negedge clk) begin
    bg_a_valid = 1'b0;
    if (rst_n && !phase_odd && (traffic_sides.size() != 0) &&
        ($urandom_range(99) < traffic_percent)) begin
      int side;
      side = traffic_sides[$urandom_range(0, traffic_sides.size() - 1)];
      bg_a_valid  = 1'b1;
      bg_a_side   = book_side_t'(side);
      bg_a_change = '{valid: 1'b1,
                      key: key_t'(anchor_model[side] + longint'($urandom_range(0, WindowKeys - 1))),
                      dqty: delta_qty_t'($urandom_range(1, 100)), dcount: 2'b01};
    end
    stall_read  = ($urandom_range(99) < stall_percent);
    stall_yield = ($urandom_range(99) < stall_percent / 2);
    stall_ovf   = ($urandom_range(99) < stall_percent);
    stall_write = ($urandom_range(99) < stall_percent);
  end

  // ---------------------------------------------------------------------------
  // Engine
  // ---------------------------------------------------------------------------
  logic                          start_ready;
  logic                          done_valid;
  book_side_t                    done_side;
  key_t                          done_key;
  logic                          lost_valid;
  book_t                         lost_book;
  logic       [NumBookSides-1:0] side_busy;
  logic                          kill_valid;
  book_side_t                    kill_side;
  logic                          find_hold;
  leaf_bits_t [NumBookSides-1:0] summary;
  logic                          leaf_valid;
  book_side_t                    leaf_side;
  leaf_word_t [             1:0] leaf_word;
  leaf_bits_t [             1:0] leaf_bits;
  logic                          move_read_valid;
  book_side_t                    move_read_side;
  key_t                          move_read_key;
  logic                          move_read_ready;
  logic                          move_read_r1;
  logic                          move_ovf_valid;
  ovf_op_t                       move_ovf_op;
  logic                          move_ovf_ready;
  logic                          move_write_valid;
  book_side_t                    move_write_side;
  key_t                          move_write_key;
  qty_t                          move_write_qty;
  count_t                        move_write_count;
  logic                          move_write_ready;
  logic                          clear_valid;
  book_side_t                    clear_side;
  leaf_bits_t                    clear_mask;

  logic                          read_valid_r1;
  qty_t                          read_qty_r1;
  count_t                        read_count_r1;
  ovf_result_t                   ovf_result;
  logic                          move_ovf_s1;
  logic                          move_ovf_s2;

  sdw_sched_move #(
      .NumMovers(NumMovers),
      .MoverW   (2)
  ) dut (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .sched_move_phase_odd        (phase_odd),
      .sched_move_start_valid      (start_valid),
      .sched_move_start_side       (start_side),
      .sched_move_start_anchor     (start_anchor),
      .sched_move_start_target     (start_target),
      .sched_move_start_write_valid(start_write_valid),
      .sched_move_start_write_key  (start_write.key),
      .sched_move_start_write_qty  (start_write.qty),
      .sched_move_start_write_count(start_write.count),
      .move_sched_start_ready      (start_ready),
      .move_sched_done_valid       (done_valid),
      .move_sched_done_side        (done_side),
      .move_sched_done_key         (done_key),
      .move_sched_lost_valid       (lost_valid),
      .move_sched_lost_book        (lost_book),
      .move_sched_side_busy        (side_busy),
      .move_sched_kill_valid       (kill_valid),
      .move_sched_kill_side        (kill_side),
      .move_sched_find_hold        (find_hold),
      .deep_move_summary           (summary),
      .move_deep_leaf_valid        (leaf_valid),
      .move_deep_leaf_side         (leaf_side),
      .move_deep_leaf_word         (leaf_word),
      .deep_move_leaf_bits_r1      (leaf_bits),
      .move_sched_read_valid       (move_read_valid),
      .move_sched_read_side        (move_read_side),
      .move_sched_read_key         (move_read_key),
      .sched_move_read_ready       (move_read_ready),
      .sched_move_read_yield       (stall_yield),
      .sched_move_read_valid_r1    (move_read_r1 && read_valid_r1),
      .sched_move_read_qty_r1      (read_qty_r1),
      .sched_move_read_count_r1    (read_count_r1),
      .move_sched_ovf_valid        (move_ovf_valid),
      .move_sched_ovf_op           (move_ovf_op),
      .sched_move_ovf_ready        (move_ovf_ready),
      .sched_move_ovf_result_valid (ovf_result.valid && move_ovf_s2),
      .sched_move_ovf_result       (ovf_result),
      .move_sched_write_valid      (move_write_valid),
      .move_sched_write_side       (move_write_side),
      .move_sched_write_key        (move_write_key),
      .move_sched_write_qty        (move_write_qty),
      .move_sched_write_count      (move_write_count),
      .sched_move_write_ready      (move_write_ready),
      .move_deep_clear_valid       (clear_valid),
      .move_deep_clear_side        (clear_side),
      .move_deep_clear_mask        (clear_mask)
  );

  // ---------------------------------------------------------------------------
  // Port sharing, as the scheduler does it
  // ---------------------------------------------------------------------------
  // Testbench accesses go first. Engine writes take slot B in even cycles.
  logic          deep_b_valid;
  book_side_t    deep_b_side;
  level_change_t deep_b_change;
  logic          deep_b_store;
  level_t        deep_b_level;
  logic          deep_read_valid;
  book_side_t    deep_read_side;
  key_t          deep_read_key;
  logic          deep_read_grant;
  logic          ovf_valid;
  ovf_op_t       ovf_op;

  logic          deep_a_valid;
  book_side_t    deep_a_side;
  level_change_t deep_a_change;
  logic          deep_a_store;
  logic          traffic_taken;

  always_comb begin
    traffic_taken = bg_a_valid && !tb_a_valid;
    deep_a_valid  = tb_a_valid || traffic_taken;
    deep_a_side   = tb_a_valid ? tb_a_side : bg_a_side;
    deep_a_change = tb_a_valid ? tb_a_change : bg_a_change;
    deep_a_store  = tb_a_valid ? tb_a_store : 1'b1;
  end

  always_comb begin
    move_write_ready = move_write_valid && !phase_odd && !tb_b_valid && !stall_write;
    deep_b_valid = tb_b_valid || move_write_ready;
    deep_b_side = tb_b_side;
    deep_b_change = tb_b_change;
    deep_b_store = tb_b_store;
    deep_b_level = tb_b_level;
    if (!tb_b_valid) begin
      deep_b_side = move_write_side;
      deep_b_change = '{valid: 1'b1, key: move_write_key, dqty: '0, dcount: 2'b00};
      deep_b_store = 1'b0;
      deep_b_level = '{key: move_write_key, qty: move_write_qty, count: move_write_count};
    end

    deep_read_valid = tb_read_valid || move_read_valid;
    deep_read_side  = tb_read_valid ? tb_read_side : move_read_side;
    deep_read_key   = tb_read_valid ? tb_read_key : move_read_key;
    move_read_ready = deep_read_grant && !tb_read_valid && !stall_read;

    move_ovf_ready = !tb_ovf_valid && !stall_ovf;
    ovf_valid = tb_ovf_valid || (move_ovf_valid && move_ovf_ready);
    ovf_op = tb_ovf_valid ? tb_ovf_op : move_ovf_op;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      move_read_r1 <= 1'b0;
      move_ovf_s1  <= 1'b0;
      move_ovf_s2  <= 1'b0;
    end else begin
      move_read_r1 <= move_read_valid && move_read_ready;
      move_ovf_s1  <= move_ovf_valid && move_ovf_ready;
      move_ovf_s2  <= move_ovf_s1;
    end
  end

  // ---------------------------------------------------------------------------
  // Level store and overflow store
  // ---------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  qty_t                      a_qty;
  count_t                    a_count;
  logic                      a_wrap;
  qty_t                      b_qty;
  count_t                    b_count;
  logic                      b_wrap;
  logic                      find_valid_f3;
  logic       [       3:0]   find_tag_f3;
  logic       [       2:0]   find_num_f3;
  logic                      find_exhausted_f3;
  key_t       [       3:0]   find_keys_f3;
  bank_mask_t                read_bank_busy;
  book_side_t                read_side_r1;
  logic       [OvfIdxW:0]    ovf_occupancy;
  logic       [OvfIdxW:0]    ovf_high_water;
  /* verilator lint_on UNUSEDSIGNAL */

  sdw_deep #(
      .TagW(4)
  ) u_deep (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .sched_deep_a_valid_s4       (deep_a_valid),
      .sched_deep_a_clear_s4       (1'b0),
      .sched_deep_a_side_s4        (deep_a_side),
      .sched_deep_a_change_s4      (deep_a_change),
      .sched_deep_a_store_s4       (deep_a_store),
      .sched_deep_a_qty_s4         (tb_a_level.qty),
      .sched_deep_a_count_s4       (tb_a_level.count),
      .deep_sched_a_qty_s5         (a_qty),
      .deep_sched_a_count_s5       (a_count),
      .deep_sched_a_wrap_s5        (a_wrap),
      .sched_deep_b_valid_s4       (deep_b_valid),
      .sched_deep_b_side_s4        (deep_b_side),
      .sched_deep_b_change_s4      (deep_b_change),
      .sched_deep_b_store_s4       (deep_b_store),
      .sched_deep_b_qty_s4         (deep_b_level.qty),
      .sched_deep_b_count_s4       (deep_b_level.count),
      .deep_sched_b_qty_s6         (b_qty),
      .deep_sched_b_count_s6       (b_count),
      .deep_sched_b_wrap_s6        (b_wrap),
      .deep_sched_summary          (summary),
      .sched_deep_clear_valid      (clear_valid),
      .sched_deep_clear_side       (clear_side),
      .sched_deep_clear_mask       (clear_mask),
      .sched_deep_find_valid_f0    (tb_find_valid),
      .sched_deep_find_tag_f0      (4'd0),
      .sched_deep_find_side_f0     (tb_find_side),
      .sched_deep_find_key_f0      (tb_find_key),
      .sched_deep_find_anchor_f0   (tb_find_anchor),
      .sched_deep_find_first_f0    (tb_find_first),
      .deep_sched_find_valid_f3    (find_valid_f3),
      .deep_sched_find_tag_f3      (find_tag_f3),
      .deep_sched_find_num_f3      (find_num_f3),
      .deep_sched_find_exhausted_f3(find_exhausted_f3),
      .deep_sched_find_keys_f3     (find_keys_f3),
      .sched_deep_leaf_valid       (leaf_valid),
      .sched_deep_leaf_side        (leaf_side),
      .sched_deep_leaf_word        (leaf_word),
      .deep_sched_leaf_bits_r1     (leaf_bits),
      .sched_deep_read_valid       (deep_read_valid),
      .sched_deep_read_side        (deep_read_side),
      .sched_deep_read_key         (deep_read_key),
      .sched_deep_read_forward     (1'b1),
      .deep_sched_read_grant       (deep_read_grant),
      .deep_sched_read_bank_busy   (read_bank_busy),
      .deep_sched_read_valid_r1    (read_valid_r1),
      .deep_sched_read_side_r1     (read_side_r1),
      .deep_sched_read_qty_r1      (read_qty_r1),
      .deep_sched_read_count_r1    (read_count_r1)
  );

  sdw_ovf u_ovf (
      .clk                  (clk),
      .rst_n                (rst_n),
      .sched_ovf_op_valid   (ovf_valid),
      .sched_ovf_op         (ovf_op),
      .ovf_sched_result     (ovf_result),
      .ovf_sched_early_error(),
      .ovf_regs_occupancy   (ovf_occupancy),
      .ovf_regs_high_water  (ovf_high_water)
  );

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  // Levels in each side's window and in the overflow store, keyed by key
  level_t window_model[NumBookSides][longint];
  level_t overflow_model[NumBookSides][longint];
  longint anchor_model[NumBookSides];
  int lost_model[NumBooks];

  function automatic int overflow_size();
    int size = 0;
    for (int s = 0; s < NumBookSides; s++) size += overflow_model[s].size();
    return size;
  endfunction

  // Spill: leaving levels go to overflow deepest first, and those that find
  // the store full are lost. A slide that loses levels is reported once.
  task automatic model_spill(int side, longint anchor, longint target, bit write_valid,
                             level_t write, output int moved);
    longint leaving[$];
    level_t window[longint];
    bit     lost;
    moved = 0;
    lost = 1'b0;
    window = window_model[side];
    foreach (window[key]) begin
      if (key >= target + WindowSpan) leaving.push_back(key);
    end
    leaving.rsort();
    foreach (leaving[i]) begin
      if (overflow_size() < OvfEntries) begin
        overflow_model[side][leaving[i]] = window_model[side][leaving[i]];
      end else begin
        lost = 1'b1;
      end
      window_model[side].delete(leaving[i]);
      moved++;
    end
    if (lost) lost_model[side/2]++;
    if (write_valid) window_model[side][longint'($signed(write.key))] = write;
    anchor_model[side] = target;
  endtask

  // Restore: overflow levels of the arriving range come into the window
  task automatic model_restore(int side, longint anchor, longint target, output int moved);
    longint arriving[$];
    level_t stored[longint];
    moved = 0;
    stored = overflow_model[side];
    foreach (stored[key]) begin
      if ((key >= anchor + WindowSpan) && (key >= target) && (key < target + WindowSpan)) begin
        arriving.push_back(key);
      end
    end
    foreach (arriving[i]) begin
      window_model[side][arriving[i]] = overflow_model[side][arriving[i]];
      overflow_model[side].delete(arriving[i]);
      moved++;
    end
    anchor_model[side] = target;
  endtask

  // ---------------------------------------------------------------------------
  // Monitors
  // ---------------------------------------------------------------------------
  longint done_cycle[NumBookSides];
  longint done_key_seen[NumBookSides];
  int lost_seen[NumBooks];
  int errors = 0;
  bit verbose = 1'b0;
  int passed = 0;
  int failed = 0;
  string case_name;

  always @(posedge clk) begin
    if (rst_n && done_valid) begin
      done_cycle[done_side] = cycle;
      done_key_seen[done_side] = longint'($signed(done_key));
    end
    if (rst_n && lost_valid) lost_seen[lost_book]++;
    if (rst_n && traffic_taken) begin
      longint key;
      level_t level;
      key = longint'($signed(bg_a_change.key));
      level = '{key: bg_a_change.key, qty: bg_a_change.dqty[QtyW-1:0], count: 1};
      if (window_model[bg_a_side].exists(key)) begin
        level.qty   = window_model[bg_a_side][key].qty + bg_a_change.dqty[QtyW-1:0];
        level.count = window_model[bg_a_side][key].count + 1;
      end
      window_model[bg_a_side][key] = level;
      traffic_changes++;
    end
    if (rst_n && verbose) begin
      if (find_hold) $display("move: trace %0d find-next held", cycle);
      if (leaf_valid) $display("move: trace %0d leaf read %0d %0d", cycle, leaf_word[0], leaf_word[1]);
      if (move_read_valid && move_read_ready) $display("move: trace %0d level read %0d", cycle,
                                                       $signed(move_read_key));
      if (move_ovf_valid && move_ovf_ready) $display("move: trace %0d overflow op %0d", cycle,
                                                     move_ovf_op.kind);
      if (move_ovf_s2) $display("move: trace %0d overflow result", cycle);
      if (move_write_ready) $display("move: trace %0d write %0d", cycle, $signed(move_write_key));
      if (clear_valid) $display("move: trace %0d summary clear", cycle);
      if (done_valid) $display("move: trace %0d done", cycle);
    end
    if (rst_n && leaf_valid && !phase_odd) begin
      $display("ERROR %s: leaf read in an even cycle at %0d", case_name, cycle);
      errors++;
    end
    if (rst_n && find_hold && phase_odd) begin
      $display("ERROR %s: find-next held in an odd cycle at %0d", case_name, cycle);
      errors++;
    end
    if (rst_n && start_valid && !start_ready) begin
      $display("ERROR %s: start while no context is free at %0d", case_name, cycle);
      errors++;
    end
  end

  // ---------------------------------------------------------------------------
  // Cycle helpers
  // ---------------------------------------------------------------------------
  task automatic next_cycle();
    @(negedge clk);
  endtask

  task automatic to_even();
    next_cycle();
    while (phase_odd) next_cycle();
  endtask

  task automatic reset_all();
    rst_n = 1'b0;
    repeat (3) next_cycle();
    rst_n = 1'b1;
    next_cycle();
    for (int s = 0; s < NumBookSides; s++) begin
      window_model[s].delete();
      overflow_model[s].delete();
      anchor_model[s] = 0;
      done_cycle[s] = -1;
    end
    for (int b = 0; b < NumBooks; b++) begin
      lost_model[b] = 0;
      lost_seen[b]  = 0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Preload through the normal ports
  // ---------------------------------------------------------------------------
  // A level is written through slot A as an absolute level, like a change
  // the ladder applied
  task automatic put_level(int side, longint key, int qty, int count);
    to_even();
    tb_a_valid  = 1'b1;
    tb_a_side   = book_side_t'(side);
    tb_a_change = '{valid: 1'b1, key: key_t'(key), dqty: '0, dcount: 2'b00};
    tb_a_store  = 1'b0;
    tb_a_level  = '{key: key_t'(key), qty: qty_t'(qty), count: count_t'(count)};
    next_cycle();
    tb_a_valid = 1'b0;
    window_model[side][key] = tb_a_level;
  endtask

  task automatic put_overflow(int side, longint key, int qty, int count);
    next_cycle();
    tb_ovf_valid  = 1'b1;
    tb_ovf_op     = '0;
    tb_ovf_op.kind = OvfInsert;
    tb_ovf_op.book_side = book_side_t'(side);
    tb_ovf_op.key = key_t'(key);
    tb_ovf_op.qty = qty_t'(qty);
    tb_ovf_op.count = count_t'(count);
    next_cycle();
    tb_ovf_valid = 1'b0;
    overflow_model[side][key] = '{key: key_t'(key), qty: qty_t'(qty), count: count_t'(count)};
  endtask

  // ---------------------------------------------------------------------------
  // Slides
  // ---------------------------------------------------------------------------
  typedef struct {
    int     side;
    longint anchor;
    longint target;
    bit     write_valid;
    level_t write;
    longint remove_a;
    longint remove_b;
    bit     add_valid;
    level_t add;
    longint start;
    int     moved;
    int     words;
  } slide_t;

  slide_t slides[$];

  function automatic int words_of(int side, longint anchor, longint target);
    bit seen[longint];
    level_t window[longint];
    level_t stored[longint];
    window = window_model[side];
    stored = overflow_model[side];
    if (target < anchor) begin
      foreach (window[key]) if (key >= target + WindowSpan) seen[key>>>6] = 1;
    end else begin
      foreach (stored[key]) begin
        if ((key >= anchor + WindowSpan) && (key >= target) && (key < target + WindowSpan)) begin
          seen[key>>>6] = 1;
        end
      end
    end
    return seen.size();
  endfunction

  // One order leaves a level, whose quantity goes to 0
  task automatic take_order(int side, longint key);
    if (window_model[side][key].count == 1) begin
      window_model[side].delete(key);
    end else begin
      window_model[side][key].qty   = '0;
      window_model[side][key].count = window_model[side][key].count - 1;
    end
  endtask

  // The trigger's own store writes go out in S+4 (slot A removal, slot B
  // removal) and the engine starts in S+5
  task automatic start_slide(int index);
    slide_t slide;
    int moved;
    slide = slides[index];
    to_even();
    // A new level of the event before the trigger, landing in S+5
    if (slide.add_valid) begin
      tb_a_valid  = 1'b1;
      tb_a_side   = book_side_t'(slide.side);
      tb_a_change = '{valid: 1'b1, key: slide.add.key, dqty: '0, dcount: 2'b00};
      tb_a_store  = 1'b0;
      tb_a_level  = slide.add;
      window_model[slide.side][longint'($signed(slide.add.key))] = slide.add;
    end
    if (slide.remove_a != 0) begin
      tb_a_valid  = 1'b1;
      tb_a_side   = book_side_t'(slide.side);
      tb_a_change = '{valid: 1'b1, key: key_t'(slide.remove_a),
                      dqty: -delta_qty_t'(window_model[slide.side][slide.remove_a].qty),
                      dcount: 2'b11};
      tb_a_store  = 1'b1;
      take_order(slide.side, slide.remove_a);
    end
    if (slide.remove_b != 0) begin
      tb_b_valid  = 1'b1;
      tb_b_side   = book_side_t'(slide.side);
      tb_b_change = '{valid: 1'b1, key: key_t'(slide.remove_b),
                      dqty: -delta_qty_t'(window_model[slide.side][slide.remove_b].qty),
                      dcount: 2'b11};
      tb_b_store  = 1'b1;
      take_order(slide.side, slide.remove_b);
    end
    next_cycle();
    tb_a_valid        = 1'b0;
    tb_b_valid        = 1'b0;
    start_valid       = 1'b1;
    start_side        = book_side_t'(slide.side);
    start_anchor      = key_t'(slide.anchor);
    start_target      = key_t'(slide.target);
    start_write_valid = slide.write_valid;
    start_write       = slide.write;
    slide.start       = cycle;
    slide.words       = words_of(slide.side, slide.anchor, slide.target);
    if (slide.target < slide.anchor) begin
      model_spill(slide.side, slide.anchor, slide.target, slide.write_valid, slide.write, moved);
    end else begin
      model_restore(slide.side, slide.anchor, slide.target, moved);
    end
    slide.moved = moved;
    done_cycle[slide.side] = -1;
    slides[index] = slide;
    if (verbose) begin
      $display("move: start %s side %0d anchor %0d target %0d write %0d at %0d", case_name,
               slide.side, slide.anchor, slide.target, slide.write_valid, cycle);
    end
    next_cycle();
    start_valid = 1'b0;
  endtask

  task automatic wait_idle(int limit);
    int waited = 0;
    while ((side_busy != '0) && (waited < limit)) begin
      next_cycle();
      waited++;
    end
    if (side_busy != '0) begin
      $display("ERROR %s: engine still busy after %0d cycles", case_name, limit);
      errors++;
    end
    repeat (4) next_cycle();
  endtask

  // Slide times, counted from the trigger's acceptance
  task automatic report_times(bit timed, string label);
    foreach (slides[i]) begin
      longint total;
      string  kind;
      if (done_cycle[slides[i].side] < 0) begin
        $display("ERROR %s: side %0d never signalled done", case_name, slides[i].side);
        errors++;
        continue;
      end
      total = done_cycle[slides[i].side] - slides[i].start + StartAfterAccept;
      kind  = (slides[i].target < slides[i].anchor) ? "spill" : "restore";
      $display("move: time %s side %0d %s of %0d levels in %0d words, %0d cycles%s", case_name,
               slides[i].side, kind, slides[i].moved, slides[i].words, total, label);
      if (timed && (slides[i].moved <= BudgetLevels) && (total > BudgetCycles)) begin
        $display("ERROR %s: %0d cycles for %0d levels, budget %0d", case_name, total,
                 slides[i].moved, BudgetCycles);
        errors++;
      end
      if (done_key_seen[slides[i].side] != slides[i].target) begin
        $display("ERROR %s: side %0d switched to %0d, expected %0d", case_name, slides[i].side,
                 done_key_seen[slides[i].side], slides[i].target);
        errors++;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Checks through the normal ports
  // ---------------------------------------------------------------------------
  task automatic read_level(int side, longint key, output qty_t qty, output count_t count);
    next_cycle();
    tb_read_valid = 1'b1;
    tb_read_side  = book_side_t'(side);
    tb_read_key   = key_t'(key);
    next_cycle();
    tb_read_valid = 1'b0;
    qty   = read_qty_r1;
    count = read_count_r1;
  endtask

  // Every occupied key of a window, by find-next from the anchor
  task automatic window_keys(int side, longint anchor, output longint keys[$]);
    longint from = anchor;
    bit first = 1'b1;
    bit more = 1'b1;
    keys.delete();
    while (more) begin
      to_even();
      tb_find_valid  = 1'b1;
      tb_find_side   = book_side_t'(side);
      tb_find_key    = key_t'(from);
      tb_find_anchor = key_t'(anchor);
      tb_find_first  = first;
      next_cycle();
      tb_find_valid = 1'b0;
      while (!find_valid_f3) next_cycle();
      for (int k = 0; k < int'(find_num_f3); k++) keys.push_back(longint'($signed(find_keys_f3[k])));
      more = !find_exhausted_f3 && (find_num_f3 != 0);
      if (find_num_f3 != 0) from = longint'($signed(find_keys_f3[find_num_f3-1]));
      first = 1'b0;
      if (keys.size() > WindowKeys) more = 1'b0;
    end
  endtask

  task automatic check_side(int side);
    longint keys[$];
    qty_t   qty;
    count_t count;
    window_keys(side, anchor_model[side], keys);
    if (keys.size() != window_model[side].size()) begin
      $display("ERROR %s: side %0d holds %0d window levels, expected %0d", case_name, side,
               keys.size(), window_model[side].size());
      errors++;
    end
    begin
      level_t window[longint];
      bit present[longint];
      window = window_model[side];
      foreach (keys[i]) present[keys[i]] = 1'b1;
      foreach (window[key]) begin
        if (!present.exists(key)) begin
          $display("ERROR %s: side %0d misses window level %0d", case_name, side, key);
          errors++;
        end
      end
    end
    foreach (keys[i]) begin
      if (!window_model[side].exists(keys[i])) begin
        $display("ERROR %s: side %0d has unexpected window level %0d", case_name, side, keys[i]);
        errors++;
        continue;
      end
      read_level(side, keys[i], qty, count);
      if ((qty != window_model[side][keys[i]].qty) ||
          (count != window_model[side][keys[i]].count)) begin
        $display("ERROR %s: side %0d level %0d is %0d/%0d, expected %0d/%0d", case_name, side,
                 keys[i], qty, count, window_model[side][keys[i]].qty,
                 window_model[side][keys[i]].count);
        errors++;
      end
    end
  endtask

  task automatic check_overflow();
    level_t seen[NumBookSides][longint];
    int total = 0;
    for (int i = 0; i < OvfEntries; i++) begin
      if (u_ovf.entry_valid_q[i]) begin
        seen[u_ovf.entry_q[i].book_side][longint'($signed(u_ovf.entry_q[i].level.key))] =
            u_ovf.entry_q[i].level;
        total++;
      end
    end
    if (total != overflow_size()) begin
      $display("ERROR %s: overflow holds %0d levels, expected %0d", case_name, total,
               overflow_size());
      errors++;
    end
    for (int s = 0; s < NumBookSides; s++) begin
      level_t stored[longint];
      level_t found[longint];
      stored = overflow_model[s];
      found  = seen[s];
      foreach (stored[key]) begin
        if (!seen[s].exists(key)) begin
          $display("ERROR %s: overflow misses side %0d level %0d", case_name, s, key);
          errors++;
        end else if (seen[s][key] != overflow_model[s][key]) begin
          $display("ERROR %s: overflow side %0d level %0d differs", case_name, s, key);
          errors++;
        end
      end
      foreach (found[key]) begin
        if (!overflow_model[s].exists(key)) begin
          $display("ERROR %s: overflow holds unexpected side %0d level %0d", case_name, s, key);
          errors++;
        end
      end
    end
  endtask

  task automatic check_all();
    bit used[int];
    foreach (slides[i]) used[slides[i].side] = 1;
    for (int s = 0; s < NumBookSides; s++) begin
      if (window_model[s].size() != 0) used[s] = 1;
    end
    foreach (used[s]) check_side(s);
    check_overflow();
    for (int b = 0; b < NumBooks; b++) begin
      if (lost_seen[b] != lost_model[b]) begin
        $display("ERROR %s: book %0d reported %0d losing slides, expected %0d", case_name, b,
                 lost_seen[b],
                 lost_model[b]);
        errors++;
      end
    end
  endtask

  task automatic begin_case(string name);
    traffic_percent = 0;
    traffic_sides.delete();
    case_name = name;
    errors = 0;
    slides.delete();
    reset_all();
  endtask

  task automatic end_case();
    check_all();
    if (verbose && (traffic_changes != 0)) begin
      $display("move: %s applied %0d event changes of other sides", case_name, traffic_changes);
    end
    traffic_changes = 0;
    if (errors == 0) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s: %0d errors", case_name, errors);
    end
  endtask

  function automatic slide_t new_slide(int side, longint anchor, longint target);
    slide_t slide;
    slide.side = side;
    slide.anchor = anchor;
    slide.target = target;
    slide.write_valid = 1'b0;
    slide.write = '0;
    slide.remove_a = 0;
    slide.remove_b = 0;
    slide.add_valid = 1'b0;
    slide.add = '0;
    return slide;
  endfunction

  `include "move_cases.svh"

endmodule
