// =============================================================================
// sdw_sched_slide.sv : slide trigger and fast path
// =============================================================================

module sdw_sched_slide
  import sdw_pkg::*;
  import sdw_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Ladder result and the committed event in S+4
    input ladder_result_t ladder_slide_result_s4,
    input logic           sched_slide_event_valid_s4,
    input book_side_t     sched_slide_event_side_s4,
    input level_change_t  sched_slide_change0_s4,
    input level_change_t  sched_slide_change1_s4,
    input store_loc_e     sched_slide_loc0_s4,
    input store_loc_e     sched_slide_loc1_s4,

    // Side state
    input logic         [NumBookSides-1:0]            sched_slide_anchor_valid,
    input key_t         [NumBookSides-1:0]            sched_slide_anchor_key,
    input leaf_bits_t   [NumBookSides-1:0]            deep_slide_summary,
    input logic         [NumBookSides-1:0]            sched_slide_ovf_empty,
    input logic         [       OvfIdxW:0]            sched_slide_ovf_occupancy,
    input logic         [NumBookSides-1:0][OvfIdxW:0] sched_slide_ovf_levels,
    input level_total_t [NumBookSides-1:0]            sched_slide_level_total,
    input logic         [NumBookSides-1:0]            sched_slide_drain_recent,
    input logic         [    NumBooks-1:0]            sched_slide_book_active,
    input logic         [NumBookSides-1:0]            held_slide_ovf_pending,

    // Records
    output logic                slide_sched_park_s5,
    output logic [NumBooks-1:0] slide_sched_book_hold,

    // Anchor switch, one cycle after the decision
    output logic       slide_sched_switch_valid,
    output book_side_t slide_sched_switch_side,
    output key_t       slide_sched_switch_key,

    // Move engine
    output logic                          slide_move_slow_s6,
    output book_side_t                    slide_move_side_s6,
    output logic                          slide_move_fast_s6,
    output key_t       [NumBookSides-1:0] slide_move_plan_key,
    output logic       [NumBookSides-1:0] slide_move_plan_void,
    input  logic       [NumBookSides-1:0] move_slide_pending,
    input  logic       [NumBookSides-1:0] move_slide_busy,
    input  logic       [NumBookSides-1:0] move_slide_side_moving,
    input  logic                          move_slide_switch_valid,
    input  book_side_t                    move_slide_switch_side,
    input  key_t                          move_slide_switch_key,

    // Busy sides and slide count
    output logic       [NumBookSides-1:0] slide_sched_side_busy,
    output logic                          slide_regs_slide,
    output book_side_t                    slide_regs_slide_side
);

  localparam key_t GuardLowKey = key_t'(GuardLow);
  localparam key_t GuardHighKey = key_t'(GuardHigh);
  // A better slide leaves every word when floor64(D) - 320 <= -4096
  localparam key_t EveryBetter = key_t'(AnchorOffset + AnchorStep) - key_t'(WindowKeys);
  // A worse slide reuses every word when floor64(D) - 320 >= 4096
  localparam key_t EveryWorse = key_t'(WindowKeys + AnchorOffset);

  function automatic logic key_lt(input key_t a, input key_t b);
    return $signed(a) < $signed(b);
  endfunction

  // The tops, kind and book of the result are read
  /* verilator lint_off UNUSEDSIGNAL */
  ladder_result_t result;
  /* verilator lint_on UNUSEDSIGNAL */

  assign result = ladder_slide_result_s4;

  // ---------------------------------------------------------------------------
  // Candidate, S+4 to S+5
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic          valid;
    book_side_t    side;
    level_change_t change0;
    level_change_t change1;
    store_loc_e    loc0;
    store_loc_e    loc1;
  } event_view_t;

  logic        cand_s4;
  logic        event_valid_s5;
  logic        event_valid_s6;
  logic        cand_valid_s5;
  logic        cand_event_s5;
  logic        cand_empty_s5;
  book_side_t  cand_side_s5;
  side_top_t   cand_top_s5;
  event_view_t event_s4;
  event_view_t event_s5;
  // The valid bit travels in its own flop
  /* verilator lint_off UNUSEDSIGNAL */
  event_view_t event_s6;
  /* verilator lint_on UNUSEDSIGNAL */

  assign cand_s4 = result.valid && result.committed &&
                   ((result.kind == LadEvent) || (result.kind == LadAppend));
  assign event_s4 = '{
          valid: sched_slide_event_valid_s4,
          side: sched_slide_event_side_s4,
          change0: sched_slide_change0_s4,
          change1: sched_slide_change1_s4,
          loc0: sched_slide_loc0_s4,
          loc1: sched_slide_loc1_s4
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_valid_s5  <= 1'b0;
      event_valid_s5 <= 1'b0;
      event_valid_s6 <= 1'b0;
    end else begin
      cand_valid_s5  <= cand_s4;
      event_valid_s5 <= event_s4.valid;
      event_valid_s6 <= event_valid_s5;
    end
  end

  always_ff @(posedge clk) begin
    if (cand_s4) begin
      cand_event_s5 <= result.kind == LadEvent;
      cand_empty_s5 <= (result.status.count == '0) && result.status.horizon_inf;
      cand_side_s5  <= book_side(result.book, result.side);
      cand_top_s5   <= result.side ? result.ask_top : result.bid_top;
    end
    if (event_s4.valid) begin
      event_s5 <= event_s4;
    end
    if (event_valid_s5) begin
      event_s6 <= event_s5;
    end
  end

  // ---------------------------------------------------------------------------
  // Decided slides
  // ---------------------------------------------------------------------------
  // A side with a slide waiting for the engine is checked against the anchor
  // that slide will set, so that every event sees the anchor left by the
  // events before it. A plan is void once the side has lost its anchor.
  key_t       [NumBookSides-1:0] plan_key_q;
  logic       [NumBookSides-1:0] plan_void_q;
  logic       [NumBookSides-1:0] again_valid_q;
  key_t       [NumBookSides-1:0] again_key_q;
  logic       [NumBookSides-1:0] again_void_q;
  logic                          trigger_s6;
  book_side_t                    side_s6;
  key_t                          target_s6;

  // ---------------------------------------------------------------------------
  // Sides emptied during a slide
  // ---------------------------------------------------------------------------
  // A side that empties while it slides keeps its anchor for the engine. The
  // first level created on it then moves the anchor to floor64(T) - 320, as
  // on a side with no anchor, and that move is not counted in CNT_SLIDE.
  logic       [NumBookSides-1:0] emptied_q;

  // ---------------------------------------------------------------------------
  // Guard band check, S+5
  // ---------------------------------------------------------------------------
  // An anchor that switches in this cycle is taken from the switch, and a
  // slide decided in this cycle from its target, because the register shows
  // them only later.
  logic                          anchored_s5;
  key_t                          anchor_s5;
  key_t                          distance_s5;
  logic                          outside_s5;
  logic                          reanchor_s5;
  logic                          trigger_s5;
  logic                          better_s5;
  logic                          every_s5;
  key_t                          target_s5;
  leaf_bits_t                    mask_s5;

  always_comb begin
    anchored_s5 = sched_slide_anchor_valid[cand_side_s5];
    anchor_s5   = sched_slide_anchor_key[cand_side_s5];
    if (move_slide_pending[cand_side_s5] && !plan_void_q[cand_side_s5]) begin
      anchor_s5 = plan_key_q[cand_side_s5];
    end
    if (slide_sched_switch_valid && (slide_sched_switch_side == cand_side_s5)) begin
      anchored_s5 = 1'b1;
      anchor_s5   = slide_sched_switch_key;
    end
    if (again_valid_q[cand_side_s5] && !again_void_q[cand_side_s5]) begin
      anchor_s5 = again_key_q[cand_side_s5];
    end
    if (trigger_s6 && (side_s6 == cand_side_s5)) begin
      anchored_s5 = 1'b1;
      anchor_s5   = target_s6;
    end
    distance_s5 = cand_top_s5.level.key - anchor_s5;
    target_s5 = anchor_for(cand_top_s5.level.key);
    outside_s5 = key_lt(distance_s5, GuardLowKey) || key_lt(GuardHighKey, distance_s5);
    reanchor_s5 = cand_valid_s5 && anchored_s5 && cand_top_s5.valid && emptied_q[cand_side_s5];
    trigger_s5 = cand_valid_s5 && anchored_s5 && cand_top_s5.valid &&
        (outside_s5 || (reanchor_s5 && (target_s5 != anchor_s5)));
    better_s5 = reanchor_s5 ? key_lt(target_s5, anchor_s5) : key_lt(distance_s5, GuardLowKey);
    every_s5 = better_s5 ? key_lt(distance_s5, EveryBetter) : !key_lt(distance_s5, EveryWorse);
    mask_s5 = better_s5 ?
        word_range(target_s5[SlotW-1:LeafBitW], anchor_s5[SlotW-1:LeafBitW], every_s5) :
        word_range(anchor_s5[SlotW-1:LeafBitW], target_s5[SlotW-1:LeafBitW], every_s5);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emptied_q <= '0;
    end else begin
      for (int s = 0; s < NumBookSides; s++) begin
        if (!sched_slide_anchor_valid[s]) begin
          emptied_q[s] <= 1'b0;
        end else if (cand_valid_s5 && (cand_side_s5 == book_side_t'(s))) begin
          if (cand_event_s5 && cand_empty_s5) begin
            emptied_q[s] <= 1'b1;
          end else if (cand_top_s5.valid) begin
            emptied_q[s] <= 1'b0;
          end
        end
        if (result.valid && (result.kind == LadClear) && (result.book == book_t'(s >> 1))) begin
          emptied_q[s] <= 1'b0;
        end
      end
    end
  end

  // The record of a better slide waits for the slide when the side's window
  // levels could fill the store, so that a level lost by the spill is
  // reported with the event that caused it. The margin covers the trigger's
  // own level and entries taken by other books meanwhile. Every other record
  // leaves on time.
  localparam int unsigned ParkMargin = 64;

  typedef logic [TotalW:0] spill_sum_t;

  logic       [NumBookSides-1:0] spill_tight_q;
  spill_sum_t [NumBookSides-1:0] spill_bound;

  always_comb begin
    for (int s = 0; s < NumBookSides; s++) begin
      spill_bound[s] = spill_sum_t'(sched_slide_ovf_occupancy) +
          spill_sum_t'(sched_slide_level_total[s]) - spill_sum_t'(sched_slide_ovf_levels[s]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spill_tight_q <= '0;
    end else begin
      for (int s = 0; s < NumBookSides; s++) begin
        spill_tight_q[s] <= spill_bound[s] > spill_sum_t'(OvfEntries - ParkMargin);
      end
    end
  end

  assign slide_sched_park_s5 = trigger_s5 && cand_event_s5 && better_s5 &&
                               spill_tight_q[cand_side_s5];

  // ---------------------------------------------------------------------------
  // Fast path test, S+6
  // ---------------------------------------------------------------------------
  logic       event_trigger_s6;
  logic       reanchor_s6;
  logic       better_s6;
  leaf_bits_t mask_s6;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trigger_s6 <= 1'b0;
    end else begin
      trigger_s6 <= trigger_s5;
    end
  end

  always_ff @(posedge clk) begin
    if (trigger_s5) begin
      event_trigger_s6 <= cand_event_s5;
      reanchor_s6      <= reanchor_s5;
      side_s6          <= cand_side_s5;
      better_s6        <= better_s5;
      target_s6        <= target_s5;
      mask_s6          <= mask_s5;
    end
  end

  // A change that may create a level must land where the new anchor puts it.
  // Other changes hit levels that already exist, which the summary and
  // overflow tests below see.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic change_fits(input logic valid, input book_side_t side,
                                       input level_change_t change, input store_loc_e loc,
                                       input book_side_t slide_side, input key_t target);
    if (!valid || (side != slide_side) || !change.valid || (change.dcount != 2'b01)) return 1'b1;
    if (loc == LocHeld) return 1'b1;
    return locate(1'b1, change.key, target) == loc;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic fits_s6;
  logic quiet_s6;
  logic empty_s6;
  logic fast_s6;
  logic slow_s6;

  assign fits_s6 = change_fits(
      event_valid_s6, event_s6.side, event_s6.change0, event_s6.loc0, side_s6, target_s6
  ) && change_fits(
      event_valid_s6, event_s6.side, event_s6.change1, event_s6.loc1, side_s6, target_s6
  ) && change_fits(
      event_s4.valid, event_s4.side, event_s4.change0, event_s4.loc0, side_s6, target_s6
  ) && change_fits(
      event_s4.valid, event_s4.side, event_s4.change1, event_s4.loc1, side_s6, target_s6
  );
  // An append carries no change of its own, but events of its book placed
  // against the old anchor may be at any stage, so it takes the fast path
  // only while no event of its book is between its start and its last store
  // write.
  assign quiet_s6 = event_trigger_s6 ? fits_s6 : !sched_slide_book_active[side_s6[BookSideW-1:1]];
  // A held write on its way to the overflow store does not show in the
  // side's overflow count yet, so a worse slide then takes the engine, which
  // finds the level once it has landed.
  assign empty_s6 = better_s6 ? !(|(deep_slide_summary[side_s6] & mask_s6)) :
                                sched_slide_ovf_empty[side_s6] && !held_slide_ovf_pending[side_s6];
  assign fast_s6  = trigger_s6 && quiet_s6 && empty_s6 &&
                    !move_slide_pending[side_s6] && !move_slide_side_moving[side_s6] &&
                    !again_valid_q[side_s6] &&
                    !sched_slide_drain_recent[side_s6] &&
                    !(slide_sched_switch_valid && (slide_sched_switch_side == side_s6));
  assign slow_s6 = trigger_s6 && !fast_s6;

  // ---------------------------------------------------------------------------
  // Engine requests
  // ---------------------------------------------------------------------------
  // A slide decided while the side's last one still waits for the engine
  // replaces its target and is counted at once. One decided after the engine
  // has taken the side's plan waits in the side's own held-back slot and is
  // requested again once the engine lets the side go. The engine does not
  // plan a side in the cycle that side is requested, so a target is never
  // replaced after it has been taken.
  logic                          merge_s6;
  logic                          again_s6;
  logic                          fresh_s6;
  logic       [NumBookSides-1:0] again_ready;
  logic                          again_found;
  book_side_t                    again_side;
  logic                          again_issue;
  logic                          request;
  book_side_t                    request_side;
  key_t                          request_key;
  logic                          request_uncounted;
  logic       [NumBookSides-1:0] again_uncounted_q;
  logic       [NumBookSides-1:0] plan_uncounted_q;
  logic                          replaced_uncounted;

  assign merge_s6 = slow_s6 && ((move_slide_pending[side_s6] && !move_slide_side_moving[side_s6]) ||
                                again_valid_q[side_s6]);
  assign again_s6 = slow_s6 && (move_slide_side_moving[side_s6] || again_valid_q[side_s6]);
  assign fresh_s6 = slow_s6 && !again_s6;

  // Lowest held-back side that the engine has let go
  always_comb begin
    again_ready = again_valid_q & ~move_slide_pending;
    if (again_s6) again_ready[side_s6] = 1'b0;
    again_found = 1'b0;
    again_side  = '0;
    for (int s = NumBookSides - 1; s >= 0; s--) begin
      if (again_ready[s]) begin
        again_found = 1'b1;
        again_side  = book_side_t'(s);
      end
    end
  end

  assign again_issue = again_found && !fresh_s6;

  always_comb begin
    request = fresh_s6 || again_issue;
    request_side = again_issue ? again_side : side_s6;
    request_key = again_issue ? again_key_q[again_side] : target_s6;
    request_uncounted = again_issue ? again_uncounted_q[again_side] : reanchor_s6;
    replaced_uncounted = again_valid_q[side_s6] ? again_uncounted_q[side_s6] :
                                                  plan_uncounted_q[side_s6];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      again_valid_q <= '0;
      again_void_q  <= '0;
      plan_void_q   <= '0;
    end else begin
      for (int s = 0; s < NumBookSides; s++) begin
        if (again_s6 && (side_s6 == book_side_t'(s))) begin
          again_valid_q[s] <= 1'b1;
          again_void_q[s]  <= 1'b0;
        end else if (again_issue && (again_side == book_side_t'(s))) begin
          again_valid_q[s] <= 1'b0;
        end else if (!sched_slide_anchor_valid[s]) begin
          again_void_q[s] <= 1'b1;
        end
        if (request && (request_side == book_side_t'(s))) begin
          plan_void_q[s] <= again_issue && again_void_q[s];
        end else if (!sched_slide_anchor_valid[s]) begin
          plan_void_q[s] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      again_uncounted_q <= '0;
      plan_uncounted_q  <= '0;
    end else begin
      if (again_s6) again_uncounted_q[side_s6] <= reanchor_s6;
      if (request) plan_uncounted_q[request_side] <= request_uncounted;
    end
  end

  always_ff @(posedge clk) begin
    if (again_s6) again_key_q[side_s6] <= target_s6;
    if (request) plan_key_q[request_side] <= request_key;
  end

  assign slide_move_plan_key  = plan_key_q;
  assign slide_move_plan_void = plan_void_q;

  // ---------------------------------------------------------------------------
  // Anchor switch
  // ---------------------------------------------------------------------------
  assign slide_move_slow_s6   = request;
  assign slide_move_side_s6   = request_side;
  assign slide_move_fast_s6   = fast_s6;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slide_sched_switch_valid <= 1'b0;
      slide_sched_switch_side  <= '0;
      slide_sched_switch_key   <= '0;
    end else begin
      slide_sched_switch_valid <= fast_s6 || move_slide_switch_valid;
      if (fast_s6) begin
        slide_sched_switch_side <= side_s6;
        slide_sched_switch_key  <= target_s6;
      end else if (move_slide_switch_valid) begin
        slide_sched_switch_side <= move_slide_switch_side;
        slide_sched_switch_key  <= move_slide_switch_key;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Slide count
  // ---------------------------------------------------------------------------
  // Every decided slide is counted once: at its switch, after an engine run
  // that found the anchor gone or unchanged, or, when merged into a later
  // slide, in a later cycle that no switch uses. A move that sets the anchor
  // of an emptied side is never counted.
  localparam int unsigned OwedW = 2;

  typedef logic [OwedW-1:0] owed_t;

  logic       [NumBookSides-1:0] pending_last_q;
  logic       [NumBookSides-1:0] unmoved;
  owed_t      [NumBookSides-1:0] owed_q;
  logic                          owed_found;
  book_side_t                    owed_side;
  logic                          owed_pay;
  logic                          switch_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_last_q <= '0;
    end else begin
      pending_last_q <= move_slide_pending;
    end
  end

  always_comb begin
    for (int s = 0; s < NumBookSides; s++) begin
      unmoved[s] = pending_last_q[s] && !move_slide_pending[s] && !plan_uncounted_q[s] &&
          !(slide_sched_switch_valid && (slide_sched_switch_side == book_side_t'(s)));
    end
    owed_found = 1'b0;
    owed_side  = '0;
    for (int s = NumBookSides - 1; s >= 0; s--) begin
      if (owed_q[s] != '0) begin
        owed_found = 1'b1;
        owed_side  = book_side_t'(s);
      end
    end
  end

  assign switch_next = fast_s6 || move_slide_switch_valid;
  assign owed_pay    = owed_found && !switch_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else begin
      for (int s = 0; s < NumBookSides; s++) begin
        owed_q[s] <= owed_q[s] +
            owed_t'(merge_s6 && !replaced_uncounted && (side_s6 == book_side_t'(s))) +
            owed_t'(unmoved[s]) -
            owed_t'(owed_pay && (owed_side == book_side_t'(s)));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slide_regs_slide      <= 1'b0;
      slide_regs_slide_side <= '0;
    end else begin
      slide_regs_slide <= (fast_s6 && !reanchor_s6) ||
                          (move_slide_switch_valid && !plan_uncounted_q[move_slide_switch_side]) ||
                          owed_pay;
      if (fast_s6) begin
        slide_regs_slide_side <= side_s6;
      end else if (move_slide_switch_valid) begin
        slide_regs_slide_side <= move_slide_switch_side;
      end else begin
        slide_regs_slide_side <= owed_side;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Busy sides and held records
  // ---------------------------------------------------------------------------
  // A side stays busy for one cycle after the engine lets it go, because a
  // lost level reaches the park buffer only then and must patch the parked
  // record of its trigger.
  always_comb begin
    slide_sched_side_busy = move_slide_busy | pending_last_q | again_valid_q;
    if (trigger_s6) slide_sched_side_busy[side_s6] = 1'b1;
    for (int b = 0; b < NumBooks; b++) begin
      slide_sched_book_hold[b] = slide_sched_side_busy[book_side(book_t'(b), SideBid)] ||
          slide_sched_side_busy[book_side(book_t'(b), SideAsk)];
    end
    if (slide_sched_switch_valid) slide_sched_side_busy[slide_sched_switch_side] = 1'b1;
  end

endmodule
