// =============================================================================
// sdw_ladder_pass.sv : compare-and-shift datapath for one ladder side
// =============================================================================

module sdw_ladder_pass
  import sdw_pkg::*;
(
    input  ladder_op_kind_e                         sched_pass_kind_s3,
    input  level_change_t                           sched_pass_change0_s3,
    input  level_change_t                           sched_pass_change1_s3,
    input  ladder_append_t                          sched_pass_append_s3,
    input  level_t                [LadderDepth-1:0] work_pass_entries_s3,
    input  ladder_status_t                          work_pass_status_s3,
    output level_t                [LadderDepth-1:0] pass_ladder_entries_s3,
    output ladder_status_t                          pass_ladder_status_s3,
    output ladder_change_result_t                   pass_ladder_change0_s3,
    output ladder_change_result_t                   pass_ladder_change1_s3,
    output logic                                    pass_ladder_append_accepted_s3
);

  // ---------------------------------------------------------------------------
  // Local sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned Depth = LadderDepth;
  localparam int unsigned Slots = LadderDepth + 1;
  localparam int unsigned NumMoves = 5;
  localparam int unsigned SumW = QtyW + 2;

  typedef logic signed [2:0] move_t;

  function automatic logic key_less(input key_t left, input key_t right);
    return $signed(left) < $signed(right);
  endfunction

  // First slot whose entry is not flagged, for a prefix-shaped flag vector
  function automatic logic [Slots-1:0] first_clear(input logic [Depth-1:0] flags);
    logic [Slots-1:0] slot;
    for (int p = 0; p < Slots; p++) begin
      slot[p] = (p == 0 || flags[p-1]) && (p == Depth || !flags[p]);
    end
    return slot;
  endfunction

  function automatic logic [Slots-1:0] slot_move(input logic [Slots-1:0] slot, input move_t move);
    logic [Slots-1:0] moved;
    case (move)
      3'sd1:   moved = {slot[Slots-2:0], 1'b0};
      -3'sd1:  moved = {1'b0, slot[Slots-1:1]};
      default: moved = slot;
    endcase
    return moved;
  endfunction

  // ---------------------------------------------------------------------------
  // Operands
  // ---------------------------------------------------------------------------
  level_change_t             change      [2];
  logic                      is_event;
  logic                      is_append;
  logic                      horizon_inf;
  key_t                      horizon;
  ladder_count_t             count;
  logic                      full;
  logic          [Depth-1:0] held;

  always_comb begin
    change[0]   = sched_pass_change0_s3;
    change[1]   = sched_pass_change1_s3;
    is_event    = sched_pass_kind_s3 == LadEvent;
    is_append   = sched_pass_kind_s3 == LadAppend;
    horizon_inf = work_pass_status_s3.horizon_inf;
    horizon     = work_pass_status_s3.horizon;
    count       = work_pass_status_s3.count;
    full        = count == ladder_count_t'(Depth);
    for (int i = 0; i < Depth; i++) begin
      held[i] = ladder_count_t'(i) < count;
    end
  end

  // ---------------------------------------------------------------------------
  // Parallel compare and per-entry update
  // ---------------------------------------------------------------------------
  logic   [Depth-1:0] below           [2];
  logic   [Depth-1:0] match           [2];
  logic   [Depth-1:0] above           [2];
  logic   [Depth-1:0] wraps           [2];
  logic   [Depth-1:0] empties         [2];
  qty_t               qty_next        [2] [Depth];
  count_t             count_next      [2] [Depth];
  logic   [ SumW-1:0] qty_sum;
  logic               within_horizon  [2];
  logic               key0_below_key1;
  logic               key1_below_key0;

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      for (int i = 0; i < Depth; i++) begin
        below[c][i] = held[i] && key_less(work_pass_entries_s3[i].key, change[c].key);
        match[c][i] = held[i] && (work_pass_entries_s3[i].key == change[c].key);
        above[c][i] = held[i] && key_less(change[c].key, work_pass_entries_s3[i].key);

        // The add is done in every entry so that it runs beside the compare
        qty_sum = {2'b00, work_pass_entries_s3[i].qty} +
                  {{(SumW - DeltaQtyW) {change[c].dqty[DeltaQtyW-1]}}, change[c].dqty};
        qty_next[c][i] = qty_sum[QtyW-1:0];
        wraps[c][i] = !qty_sum[SumW-1] && qty_sum[QtyW];
        count_next[c][i] = work_pass_entries_s3[i].count +
                           {{(CountW - 2) {change[c].dcount[1]}}, change[c].dcount};
        empties[c][i] = count_next[c][i] == '0;
      end
      within_horizon[c] = horizon_inf || !key_less(horizon, change[c].key);
    end
    key0_below_key1 = key_less(change[0].key, change[1].key);
    key1_below_key0 = key_less(change[1].key, change[0].key);
  end

  // ---------------------------------------------------------------------------
  // First change
  // ---------------------------------------------------------------------------
  logic  apply0;
  logic  hit0;
  logic  insert0;
  logic  remove0;
  logic  drop0;
  move_t move0;
  logic  full0;
  key_t  last_key0;
  logic  key1_within_last0;

  always_comb begin
    hit0    = |match[0];
    apply0  = is_event && change[0].valid && within_horizon[0];
    insert0 = apply0 && !hit0;
    remove0 = apply0 && |(match[0] & empties[0]);
    drop0   = insert0 && full;
    move0   = insert0 ? 3'sd1 : (remove0 ? -3'sd1 : 3'sd0);
    full0   = drop0 || (full && !remove0) || (insert0 && count == ladder_count_t'(Depth - 1));

    // Horizon after a first-change drop, and whether the second key still fits
    if (below[0][Depth-1]) begin
      last_key0         = work_pass_entries_s3[Depth-1].key;
      key1_within_last0 = !below[1][Depth-1];
    end else if (below[0][Depth-2]) begin
      last_key0         = change[0].key;
      key1_within_last0 = !key0_below_key1;
    end else begin
      last_key0         = work_pass_entries_s3[Depth-2].key;
      key1_within_last0 = !below[1][Depth-2];
    end
  end

  // ---------------------------------------------------------------------------
  // Second change, seen after the first
  // ---------------------------------------------------------------------------
  logic  apply1;
  logic  hit1;
  logic  insert1;
  logic  remove1;
  logic  drop1;
  move_t move1;

  always_comb begin
    hit1    = |match[1];
    apply1  = is_event && change[1].valid && (drop0 ? key1_within_last0 : within_horizon[1]);
    insert1 = apply1 && !hit1;
    remove1 = apply1 && |(match[1] & empties[1]);
    drop1   = insert1 && full0;
    move1   = insert1 ? 3'sd1 : (remove1 ? -3'sd1 : 3'sd0);
  end

  // ---------------------------------------------------------------------------
  // Append
  // ---------------------------------------------------------------------------
  ladder_append_t append;
  logic           append_accepted;
  logic           append_wants1;
  logic           append_wants2;
  logic           append_take1;
  logic           append_take2;
  logic           append_all;

  always_comb begin
    append          = sched_pass_append_s3;
    append_accepted = is_append && !horizon_inf && (horizon == append.search_key);

    // A num_levels of 3 is treated as 2
    append_wants2   = append.num_levels[1];
    append_wants1   = |append.num_levels;
    append_take1    = append_accepted && append_wants1 && !full;
    append_take2    = append_accepted && append_wants2 && count < ladder_count_t'(Depth - 1);
    append_all      = (append_wants1 == append_take1) && (append_wants2 == append_take2);
  end

  // ---------------------------------------------------------------------------
  // Destination of every candidate
  // ---------------------------------------------------------------------------
  level_t [Depth-1:0] updated;
  logic   [Depth-1:0] keep;
  move_t              move      [Depth];
  level_t             fresh0;
  level_t             fresh1;
  logic   [Slots-1:0] place0;
  logic   [Slots-1:0] place1;
  logic   [Slots-1:0] tail_slot;

  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      updated[i] = work_pass_entries_s3[i];
      if (match[0][i] && apply0) begin
        updated[i].qty   = qty_next[0][i];
        updated[i].count = count_next[0][i];
      end
      if (match[1][i] && apply1) begin
        updated[i].qty   = qty_next[1][i];
        updated[i].count = count_next[1][i];
      end
      keep[i] = held[i] && !(match[0][i] && remove0) && !(match[1][i] && remove1);
      move[i] = (above[0][i] ? move0 : 3'sd0) + (above[1][i] ? move1 : 3'sd0);
    end

    tail_slot = first_clear(held);
    if (is_append) begin
      fresh0 = append.level0;
      fresh1 = append.level1;
      place0 = append_take1 ? tail_slot : '0;
      place1 = append_take2 ? {tail_slot[Slots-2:0], 1'b0} : '0;
    end else begin
      fresh0 = '{key: change[0].key, qty: change[0].dqty[QtyW-1:0], count: count_t'(1)};
      fresh1 = '{key: change[1].key, qty: change[1].dqty[QtyW-1:0], count: count_t'(1)};
      place0 = insert0 ? slot_move(first_clear(below[0]), key1_below_key0 ? move1 : 3'sd0) : '0;
      place1 = insert1 ? slot_move(first_clear(below[1]), key0_below_key1 ? move0 : 3'sd0) : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Shift network
  // ---------------------------------------------------------------------------
  // Every held candidate has a distinct destination, so the slots are an AND-OR
  // of at most one source each and need no priority.
  always_comb begin
    for (int j = 0; j < Depth; j++) begin
      pass_ladder_entries_s3[j] = '0;
      for (int m = 0; m < NumMoves; m++) begin
        if (j - m + 2 >= 0 && j - m + 2 < Depth) begin
          if (keep[j-m+2] && move[j-m+2] == move_t'(m - 2)) begin
            pass_ladder_entries_s3[j] = pass_ladder_entries_s3[j] | updated[j-m+2];
          end
        end
      end
      if (place0[j]) begin
        pass_ladder_entries_s3[j] = pass_ladder_entries_s3[j] | fresh0;
      end
      if (place1[j]) begin
        pass_ladder_entries_s3[j] = pass_ladder_entries_s3[j] | fresh1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Count and horizon
  // ---------------------------------------------------------------------------
  always_comb begin
    pass_ladder_status_s3 = work_pass_status_s3;

    if (is_event) begin
      pass_ladder_status_s3.count = count + ladder_count_t'(insert0) - ladder_count_t'(remove0)
                                  - ladder_count_t'(drop0) + ladder_count_t'(insert1)
                                  - ladder_count_t'(remove1) - ladder_count_t'(drop1);
      if (drop1) begin
        pass_ladder_status_s3.horizon_inf = 1'b0;
        pass_ladder_status_s3.horizon     = pass_ladder_entries_s3[Depth-1].key;
      end else if (drop0) begin
        pass_ladder_status_s3.horizon_inf = 1'b0;
        pass_ladder_status_s3.horizon     = last_key0;
      end
    end

    if (append_accepted) begin
      pass_ladder_status_s3.count = count + ladder_count_t'(append_take1)
                                  + ladder_count_t'(append_take2);
      if (append_all && append.exhausted) begin
        pass_ladder_status_s3.horizon_inf = 1'b1;
      end else if (append_take2) begin
        pass_ladder_status_s3.horizon = append.level1.key;
      end else if (append_take1) begin
        pass_ladder_status_s3.horizon = append.level0.key;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Change results
  // ---------------------------------------------------------------------------
  always_comb begin
    pass_ladder_change0_s3           = '0;
    pass_ladder_change0_s3.valid     = is_event && change[0].valid;
    pass_ladder_change0_s3.in_ladder = apply0;
    pass_ladder_change0_s3.created   = insert0;
    pass_ladder_change0_s3.emptied   = remove0;
    pass_ladder_change1_s3           = '0;
    pass_ladder_change1_s3.valid     = is_event && change[1].valid;
    pass_ladder_change1_s3.in_ladder = apply1;
    pass_ladder_change1_s3.created   = insert1;
    pass_ladder_change1_s3.emptied   = remove1;

    for (int i = 0; i < Depth; i++) begin
      if (match[0][i] && apply0) begin
        pass_ladder_change0_s3.qty_wrap = pass_ladder_change0_s3.qty_wrap | wraps[0][i];
        if (!empties[0][i]) begin
          pass_ladder_change0_s3.qty   = pass_ladder_change0_s3.qty | qty_next[0][i];
          pass_ladder_change0_s3.count = pass_ladder_change0_s3.count | count_next[0][i];
        end
      end
      if (match[1][i] && apply1) begin
        pass_ladder_change1_s3.qty_wrap = pass_ladder_change1_s3.qty_wrap | wraps[1][i];
        if (!empties[1][i]) begin
          pass_ladder_change1_s3.qty   = pass_ladder_change1_s3.qty | qty_next[1][i];
          pass_ladder_change1_s3.count = pass_ladder_change1_s3.count | count_next[1][i];
        end
      end
    end

    if (insert0) begin
      pass_ladder_change0_s3.qty   = fresh0.qty;
      pass_ladder_change0_s3.count = count_t'(1);
    end
    if (insert1) begin
      pass_ladder_change1_s3.qty   = fresh1.qty;
      pass_ladder_change1_s3.count = count_t'(1);
    end

    pass_ladder_append_accepted_s3 = append_accepted;
  end

endmodule
