// =============================================================================
// sdw_ovf.sv : sorted overflow level store in flops
// =============================================================================

module sdw_ovf
  import sdw_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    sched_ovf_op_valid,
    input  ovf_op_t                 sched_ovf_op,
    output ovf_result_t             ovf_sched_result,
    output logic                    ovf_sched_early_error,
    output logic        [OvfIdxW:0] ovf_regs_occupancy,
    output logic        [OvfIdxW:0] ovf_regs_high_water
);

  // ---------------------------------------------------------------------------
  // Local types and helpers
  // ---------------------------------------------------------------------------
  localparam int unsigned Entries = OvfEntries;
  localparam int unsigned OrderW = BookSideW + KeyW;
  localparam int unsigned SumW = QtyW + 2;
  localparam int unsigned TreeW = 2 * Entries - 1;

  typedef logic [Entries-1:0] entry_mask_t;
  typedef logic [OrderW-1:0] order_t;

  typedef struct packed {
    book_side_t book_side;
    level_t     level;
  } entry_t;

  // The key sign bit is inverted so that one unsigned compare of book-side
  // and key gives the store order.
  function automatic order_t order_of(input book_side_t side, input key_t key);
    return {side, ~key[KeyW-1], key[KeyW-2:0]};
  endfunction

  // Inclusive OR from index 0 upward, in log depth
  function automatic entry_mask_t prefix_or(input entry_mask_t bits);
    entry_mask_t acc;
    acc = bits;
    for (int span = 1; span < Entries; span = span * 2) begin
      acc = acc | (acc << span);
    end
    return acc;
  endfunction

  // Inclusive OR from the top index downward, in log depth
  function automatic entry_mask_t suffix_or(input entry_mask_t bits);
    entry_mask_t acc;
    acc = bits;
    for (int span = 1; span < Entries; span = span * 2) begin
      acc = acc | (acc >> span);
    end
    return acc;
  endfunction

  function automatic entry_mask_t lowest_set(input entry_mask_t bits);
    return bits & ~(prefix_or(bits) << 1);
  endfunction

  // ---------------------------------------------------------------------------
  // Entry array
  // ---------------------------------------------------------------------------
  entry_mask_t               entry_valid_q;
  entry_t      [Entries-1:0] entry_q;

  // Entry fields for the bound checkers
  /* verilator lint_off UNUSEDSIGNAL */
  book_side_t  [Entries-1:0] entry_side;
  key_t        [Entries-1:0] entry_key;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      entry_side[i] = entry_q[i].book_side;
      entry_key[i]  = entry_q[i].level.key;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 0: compare the new op with every entry
  // ---------------------------------------------------------------------------
  // The limit is only compared in stage 0 but travels with the op
  /* verilator lint_off UNUSEDSIGNAL */
  ovf_op_t     op_s1;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        op_valid_s1;
  order_t      op_order_s1;

  order_t      op_order_s0;
  order_t      op_limit_order_s0;
  order_t      entry_order_s0        [Entries];
  entry_mask_t below_s0;
  entry_mask_t match_s0;
  entry_mask_t under_limit_s0;
  entry_mask_t same_book_s0;
  level_t      match_tree_s0         [  TreeW];
  logic        placed_below_s0;
  logic        placed_match_s0;
  logic        placed_under_limit_s0;
  logic        placed_same_book_s0;

  always_comb begin
    op_order_s0       = order_of(sched_ovf_op.book_side, sched_ovf_op.key);
    op_limit_order_s0 = order_of(sched_ovf_op.book_side, sched_ovf_op.limit);

    for (int i = 0; i < Entries; i++) begin
      entry_order_s0[i] = order_of(entry_q[i].book_side, entry_q[i].level.key);
      below_s0[i] = entry_order_s0[i] < op_order_s0;
      match_s0[i] = entry_order_s0[i] == op_order_s0;
      under_limit_s0[i] = entry_order_s0[i] < op_limit_order_s0;
      same_book_s0[i]   = entry_q[i].book_side[BookSideW-1:1] ==
                          sched_ovf_op.book_side[BookSideW-1:1];
    end

    // Stored value of the matching level, as the array stands before the
    // op now in stage 1
    for (int i = 0; i < Entries; i++) begin
      match_tree_s0[Entries-1+i] = (match_s0[i] && entry_valid_q[i]) ? entry_q[i].level : '0;
    end
    for (int n = Entries - 2; n >= 0; n--) begin
      match_tree_s0[n] = match_tree_s0[2*n+1] | match_tree_s0[2*n+2];
    end

    // Against the level that the op in stage 1 may place
    placed_below_s0       = op_order_s1 < op_order_s0;
    placed_match_s0       = op_order_s1 == op_order_s0;
    placed_under_limit_s0 = op_order_s1 < op_limit_order_s0;
    placed_same_book_s0   = op_s1.book_side[BookSideW-1:1] == sched_ovf_op.book_side[BookSideW-1:1];
  end

  // ---------------------------------------------------------------------------
  // Stage 1 registers
  // ---------------------------------------------------------------------------
  entry_mask_t below_s1;
  entry_mask_t match_s1;
  entry_mask_t under_limit_s1;
  entry_mask_t same_book_s1;
  qty_t        stored_qty_s1;
  count_t      stored_count_s1;
  logic        placed_below_s1;
  logic        placed_match_s1;
  logic        placed_under_limit_s1;
  logic        placed_same_book_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_s1 <= 1'b0;
    end else begin
      op_valid_s1 <= sched_ovf_op_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (sched_ovf_op_valid) begin
      op_s1                 <= sched_ovf_op;
      op_order_s1           <= op_order_s0;
      below_s1              <= below_s0;
      match_s1              <= match_s0;
      under_limit_s1        <= under_limit_s0;
      same_book_s1          <= same_book_s0;
      stored_qty_s1         <= match_tree_s0[0].qty;
      stored_count_s1       <= match_tree_s0[0].count;
      placed_below_s1       <= placed_below_s0;
      placed_match_s1       <= placed_match_s0;
      placed_under_limit_s1 <= placed_under_limit_s0;
      placed_same_book_s1   <= placed_same_book_s0;
    end
  end

  // ---------------------------------------------------------------------------
  // Early error of an update, stage 0
  // ---------------------------------------------------------------------------
  // The error is registered a cycle ahead of the result, so that the
  // scheduler can drop the next event of a modify's book. It is exact when the
  // op in stage 1 is an update of another key that creates no level, as the
  // first change of a modify is, so only that op's removal is taken into
  // account.
  logic              early_found_s0;
  logic [SumW-1:0]   early_sum_s0;
  logic              early_wrap_s0;
  logic              early_full_s0;
  logic              early_error_s0;
  logic              frees_entry;

  always_comb begin
    early_found_s0 = |(match_s0 & entry_valid_q);
    early_sum_s0   = {2'b00, match_tree_s0[0].qty} +
                     {{(SumW - DeltaQtyW) {sched_ovf_op.dqty[DeltaQtyW-1]}}, sched_ovf_op.dqty};
    early_wrap_s0  = early_found_s0 && !early_sum_s0[SumW-1] && early_sum_s0[QtyW];
    early_full_s0  = !early_found_s0 && (sched_ovf_op.dcount == 2'b01) && (&entry_valid_q) &&
                     !frees_entry;
    early_error_s0 = sched_ovf_op_valid && (sched_ovf_op.kind == OvfUpdate) &&
                     (early_wrap_s0 || early_full_s0);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ovf_sched_early_error <= 1'b0;
    end else begin
      ovf_sched_early_error <= early_error_s0;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: replay the previous op's moves on the compare vectors
  // ---------------------------------------------------------------------------
  // The stage 0 compares missed the op that left stage 1 at the last edge.
  // Its moves are kept for one cycle and applied here to each vector.
  entry_mask_t shift_down_q;
  entry_mask_t shift_up_q;
  entry_mask_t place_q;
  logic        wrote_q;
  qty_t        wrote_qty_q;
  count_t      wrote_count_q;

  entry_mask_t stay;
  entry_mask_t below;
  entry_mask_t match;
  entry_mask_t under_limit;
  entry_mask_t same_book;

  always_comb begin
    stay = ~(shift_down_q | shift_up_q | place_q);
    below = entry_valid_q & ((below_s1 & stay) |
                             ((below_s1 << 1) & shift_down_q) |
                             ((below_s1 >> 1) & shift_up_q) |
                             ({Entries{placed_below_s1}} & place_q));
    match = entry_valid_q & ((match_s1 & stay) |
                             ((match_s1 << 1) & shift_down_q) |
                             ((match_s1 >> 1) & shift_up_q) |
                             ({Entries{placed_match_s1}} & place_q));
    under_limit = entry_valid_q & ((under_limit_s1 & stay) |
                                   ((under_limit_s1 << 1) & shift_down_q) |
                                   ((under_limit_s1 >> 1) & shift_up_q) |
                                   ({Entries{placed_under_limit_s1}} & place_q));
    same_book = entry_valid_q & ((same_book_s1 & stay) |
                                 ((same_book_s1 << 1) & shift_down_q) |
                                 ((same_book_s1 >> 1) & shift_up_q) |
                                 ({Entries{placed_same_book_s1}} & place_q));
  end

  // ---------------------------------------------------------------------------
  // Stage 1: op decode and level arithmetic
  // ---------------------------------------------------------------------------
  logic              is_update;
  logic              is_insert;
  logic              is_find;
  logic              is_take;
  logic              is_clear;
  logic              found;
  logic              store_full;
  qty_t              old_qty;
  count_t            old_count;
  logic   [SumW-1:0] qty_sum;
  qty_t              qty_next;
  count_t            count_next;
  logic              qty_wraps;
  logic              emptied;
  logic              amend;
  logic              create;
  logic              place_wanted;
  logic              place;
  entry_t            new_entry;

  always_comb begin
    is_update  = op_valid_s1 && op_s1.kind == OvfUpdate;
    is_insert  = op_valid_s1 && op_s1.kind == OvfInsert;
    is_find    = op_valid_s1 && op_s1.kind == OvfFind;
    is_take    = op_valid_s1 && op_s1.kind == OvfTake;
    is_clear   = op_valid_s1 && op_s1.kind == OvfClear;
    found      = |match;
    store_full = &entry_valid_q;

    // A level written by the previous op is newer than the stage 0 read
    if (placed_match_s1 && wrote_q) begin
      old_qty   = wrote_qty_q;
      old_count = wrote_count_q;
    end else begin
      old_qty   = stored_qty_s1;
      old_count = stored_count_s1;
    end
    qty_sum = {2'b00, old_qty} + {{(SumW - DeltaQtyW) {op_s1.dqty[DeltaQtyW-1]}}, op_s1.dqty};
    qty_next = qty_sum[QtyW-1:0];
    qty_wraps = !qty_sum[SumW-1] && qty_sum[QtyW];
    count_next = old_count + {{(CountW - 2) {op_s1.dcount[1]}}, op_s1.dcount};
    emptied = count_next == '0;

    amend = is_update && found;
    create = is_update && !found && op_s1.dcount == 2'b01;
    place_wanted = create || is_insert;
    place = place_wanted && !store_full;
    frees_entry = amend && emptied;

    new_entry.book_side = op_s1.book_side;
    new_entry.level.key = op_s1.key;
    if (is_insert) begin
      new_entry.level.qty   = op_s1.qty;
      new_entry.level.count = op_s1.count;
    end else begin
      new_entry.level.qty   = op_s1.dqty[QtyW-1:0];
      new_entry.level.count = count_t'(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: insertion point and shift
  // ---------------------------------------------------------------------------
  // The new level is placed just after the last entry ordered before it, and
  // the entries from there to the next hole move down one place. When no hole
  // follows, the entries between the nearest earlier hole and that last entry
  // move up one place instead.
  entry_mask_t lower;
  entry_mask_t upper;
  entry_mask_t upper_holes;
  entry_mask_t lower_holes;
  entry_mask_t down_span;
  entry_mask_t down_slot;
  entry_mask_t up_span;
  entry_mask_t up_slot;
  logic        can_shift_down;
  entry_mask_t shift_down;
  entry_mask_t shift_up;
  entry_mask_t place_mask;

  always_comb begin
    lower          = suffix_or(below);
    upper          = ~lower;
    upper_holes    = upper & ~entry_valid_q;
    lower_holes    = lower & ~entry_valid_q;
    can_shift_down = |upper_holes;

    down_span      = upper & ~(prefix_or(upper_holes) << 1);
    down_slot      = upper & ((lower << 1) | entry_mask_t'(1));
    up_span        = lower & ~(suffix_or(lower_holes) >> 1);
    up_slot        = lower & ((upper >> 1) | {1'b1, {(Entries - 1) {1'b0}}});

    shift_down     = '0;
    shift_up       = '0;
    place_mask     = '0;
    if (place) begin
      if (can_shift_down) begin
        place_mask = down_slot;
        shift_down = down_span & ~down_slot;
      end else begin
        place_mask = up_slot;
        shift_up   = up_span & ~up_slot;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: search after a key
  // ---------------------------------------------------------------------------
  entry_mask_t candidate;
  entry_mask_t first;
  entry_mask_t second;
  entry_mask_t beyond_first;
  entry_mask_t beyond_second;
  level_t      first_tree    [TreeW];
  level_t      second_tree   [TreeW];

  always_comb begin
    candidate     = entry_valid_q & ~below & ~match & under_limit;
    first         = lowest_set(candidate);
    beyond_first  = candidate & ~first;
    second        = lowest_set(beyond_first);
    beyond_second = beyond_first & ~second;

    for (int i = 0; i < Entries; i++) begin
      first_tree[Entries-1+i]  = first[i] ? entry_q[i].level : '0;
      second_tree[Entries-1+i] = second[i] ? entry_q[i].level : '0;
    end
    for (int n = Entries - 2; n >= 0; n--) begin
      first_tree[n]  = first_tree[2*n+1] | first_tree[2*n+2];
      second_tree[n] = second_tree[2*n+1] | second_tree[2*n+2];
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: next array state
  // ---------------------------------------------------------------------------
  entry_mask_t remove;
  entry_mask_t amend_mask;
  entry_mask_t entry_write;
  entry_mask_t entry_valid_next;
  entry_t      entry_next       [Entries];

  always_comb begin
    remove = '0;
    if (amend && emptied) begin
      remove = match;
    end
    if (is_take) begin
      remove = first;
    end
    if (is_clear) begin
      remove = same_book;
    end
    amend_mask       = (amend && !emptied) ? match : '0;
    entry_write      = place_mask | shift_down | shift_up | amend_mask;
    entry_valid_next = (entry_valid_q & ~remove) | place_mask | shift_down | shift_up;

    for (int i = 0; i < Entries; i++) begin
      entry_next[i] = entry_q[i];
      if (place_mask[i]) begin
        entry_next[i] = new_entry;
      end else if (shift_down[i]) begin
        entry_next[i] = entry_q[(i+Entries-1)%Entries];
      end else if (shift_up[i]) begin
        entry_next[i] = entry_q[(i+1)%Entries];
      end else if (amend_mask[i]) begin
        entry_next[i].level.qty   = qty_next;
        entry_next[i].level.count = count_next;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q <= '0;
    end else if (op_valid_s1) begin
      entry_valid_q <= entry_valid_next;
    end
  end

  // Payload has no reset because the valid bit guards it
  always_ff @(posedge clk) begin
    for (int i = 0; i < Entries; i++) begin
      if (entry_write[i]) begin
        entry_q[i] <= entry_next[i];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Moves kept for the next op
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_down_q <= '0;
      shift_up_q   <= '0;
      place_q      <= '0;
      wrote_q      <= 1'b0;
    end else begin
      shift_down_q <= shift_down;
      shift_up_q   <= shift_up;
      place_q      <= place_mask;
      wrote_q      <= place || (amend && !emptied);
    end
  end

  always_ff @(posedge clk) begin
    if (place) begin
      wrote_qty_q   <= new_entry.level.qty;
      wrote_count_q <= new_entry.level.count;
    end else if (amend) begin
      wrote_qty_q   <= qty_next;
      wrote_count_q <= count_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Result
  // ---------------------------------------------------------------------------
  ovf_result_t result_s1;

  always_comb begin
    result_s1           = '0;
    result_s1.valid     = op_valid_s1;
    result_s1.kind      = op_s1.kind;
    result_s1.book_side = op_s1.book_side;

    if (is_update) begin
      result_s1.found      = found;
      result_s1.created    = create && !store_full;
      result_s1.emptied    = amend && emptied;
      result_s1.qty_wrap   = amend && qty_wraps;
      result_s1.full       = create && store_full;
      result_s1.level0.key = op_s1.key;
      if (amend) begin
        result_s1.level0.qty   = qty_next;
        result_s1.level0.count = count_next;
      end else if (place) begin
        result_s1.level0 = new_entry.level;
      end
    end

    if (is_insert) begin
      result_s1.created = !store_full;
      result_s1.full    = store_full;
    end

    if (is_find || is_take) begin
      result_s1.found      = |first;
      result_s1.num_levels = {1'b0, |first};
      result_s1.level0     = first_tree[0];
      result_s1.exhausted  = !(|beyond_first);
    end

    if (is_find) begin
      result_s1.num_levels = 2'(|first) + 2'(|second);
      result_s1.level1     = second_tree[0];
      result_s1.exhausted  = !(|beyond_second);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ovf_sched_result <= '0;
    end else begin
      ovf_sched_result <= result_s1;
    end
  end

  // ---------------------------------------------------------------------------
  // Occupancy
  // ---------------------------------------------------------------------------
  // Counted from the valid bits a cycle after they change, to keep the
  // population count off the stage 1 path.
  logic [OvfIdxW:0] valid_count;

  always_comb begin
    valid_count = (OvfIdxW + 1)'($countones(entry_valid_q));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ovf_regs_occupancy  <= '0;
      ovf_regs_high_water <= '0;
    end else begin
      ovf_regs_occupancy <= valid_count;
      if (valid_count > ovf_regs_high_water) begin
        ovf_regs_high_water <= valid_count;
      end
    end
  end

endmodule
