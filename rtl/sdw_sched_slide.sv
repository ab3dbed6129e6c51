// =============================================================================
// sdw_sched_slide.sv : slide trigger, fast path and move engine
// =============================================================================

module sdw_sched_slide
  import sdw_pkg::*;
  import sdw_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic sched_slide_phase_odd,

    // Ladder result and the committed event in S+4
    input ladder_result_t ladder_slide_result_s4,
    input logic           sched_slide_event_valid_s4,
    input book_side_t     sched_slide_event_side_s4,
    input level_change_t  sched_slide_change0_s4,
    input level_change_t  sched_slide_change1_s4,
    input store_loc_e     sched_slide_loc0_s4,
    input store_loc_e     sched_slide_loc1_s4,

    // Side state
    input logic       [NumBookSides-1:0] sched_slide_anchor_valid,
    input key_t       [NumBookSides-1:0] sched_slide_anchor_key,
    input leaf_bits_t [NumBookSides-1:0] deep_slide_summary,
    input logic       [NumBookSides-1:0] sched_slide_ovf_empty,
    input logic       [       OvfIdxW:0] sched_slide_ovf_occupancy,
    input logic       [NumBookSides-1:0] sched_slide_drain_recent,
    input logic       [    NumBooks-1:0] sched_slide_book_active,

    // Records
    output logic                slide_sched_park_s5,
    output logic [NumBooks-1:0] slide_sched_book_hold,

    // Anchor switch, one cycle after the decision
    output logic       slide_sched_switch_valid,
    output book_side_t slide_sched_switch_side,
    output key_t       slide_sched_switch_key,

    // Flow
    output logic       [    NumBooks-1:0] slide_sched_block,
    output logic                          slide_sched_refill_pause,
    output logic       [NumBookSides-1:0] slide_sched_side_moving,
    output logic                          slide_sched_kill_valid,
    output book_side_t                    slide_sched_kill_side,
    output logic       [NumBookSides-1:0] slide_sched_side_busy,

    // Find-next
    output logic             slide_sched_find_valid,
    output book_side_t       slide_sched_find_side,
    output key_t             slide_sched_find_key,
    output key_t             slide_sched_find_anchor,
    output logic             slide_sched_find_first,
    input  logic             sched_slide_find_valid,
    input  logic       [2:0] sched_slide_find_num,
    input  logic             sched_slide_find_exhausted,
    input  key_t       [3:0] sched_slide_find_keys,

    // Level read
    output logic       slide_sched_read_valid,
    output book_side_t slide_sched_read_side,
    output key_t       slide_sched_read_key,
    input  logic       sched_slide_read_ready,
    input  logic       sched_slide_read_valid_r1,
    input  qty_t       sched_slide_read_qty_r1,
    input  count_t     sched_slide_read_count_r1,

    // Overflow store, of whose result only the level and flags are read
    output logic        slide_sched_ovf_valid,
    output ovf_op_t     slide_sched_ovf_op,
    input  logic        sched_slide_ovf_ready,
    input  logic        sched_slide_ovf_result_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  ovf_result_t sched_slide_ovf_result,
    /* verilator lint_on UNUSEDSIGNAL */

    // Restore write through store slot B
    output logic       slide_sched_write_valid,
    output book_side_t slide_sched_write_side,
    output key_t       slide_sched_write_key,
    output qty_t       slide_sched_write_qty,
    output count_t     slide_sched_write_count,
    input  logic       sched_slide_write_ready,

    // Summary bits of reassigned words
    output logic       slide_deep_clear_valid,
    output book_side_t slide_deep_clear_side,
    output leaf_bits_t slide_deep_clear_mask,

    // Lost levels and slide count
    output logic       slide_sched_lost_valid,
    output book_t      slide_sched_lost_book,
    output logic       slide_regs_slide,
    output book_side_t slide_regs_slide_side
);

  localparam key_t GuardLowKey = key_t'(GuardLow);
  localparam key_t GuardHighKey = key_t'(GuardHigh);
  localparam key_t WindowLast = key_t'(WindowKeys - 1);
  localparam key_t WindowSpan = key_t'(WindowKeys);
  // A better slide leaves every word when floor64(D) - 320 <= -4096
  localparam key_t EveryBetter = key_t'(AnchorOffset + AnchorStep) - key_t'(WindowKeys);
  // A worse slide reuses every word when floor64(D) - 320 >= 4096
  localparam key_t EveryWorse = key_t'(WindowKeys + AnchorOffset);

  function automatic logic key_lt(input key_t a, input key_t b);
    return $signed(a) < $signed(b);
  endfunction

  // ---------------------------------------------------------------------------
  // Tops of every side
  // ---------------------------------------------------------------------------
  // The tops, kind and book of the result are read
  /* verilator lint_off UNUSEDSIGNAL */
  ladder_result_t result;
  /* verilator lint_on UNUSEDSIGNAL */
  side_top_t [NumBookSides-1:0] top_q;

  assign result = ladder_slide_result_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < NumBookSides; s++) top_q[s].valid <= 1'b0;
    end else if (result.valid) begin
      top_q[book_side(result.book, SideBid)] <= result.bid_top;
      top_q[book_side(result.book, SideAsk)] <= result.ask_top;
      if (result.kind == LadClear) begin
        top_q[book_side(result.book, SideBid)].valid <= 1'b0;
        top_q[book_side(result.book, SideAsk)].valid <= 1'b0;
      end
    end
  end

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
  // Guard band check, S+5
  // ---------------------------------------------------------------------------
  // An anchor that switches in this cycle is taken from the switch, because
  // the register shows it only from the next cycle.
  logic       anchored_s5;
  key_t       anchor_s5;
  key_t       distance_s5;
  logic       trigger_s5;
  logic       better_s5;
  logic       every_s5;
  key_t       target_s5;
  leaf_bits_t mask_s5;

  always_comb begin
    anchored_s5 = sched_slide_anchor_valid[cand_side_s5];
    anchor_s5   = sched_slide_anchor_key[cand_side_s5];
    if (slide_sched_switch_valid && (slide_sched_switch_side == cand_side_s5)) begin
      anchored_s5 = 1'b1;
      anchor_s5   = slide_sched_switch_key;
    end
    distance_s5 = cand_top_s5.level.key - anchor_s5;
    trigger_s5 = cand_valid_s5 && anchored_s5 && cand_top_s5.valid &&
        (key_lt(distance_s5, GuardLowKey) || key_lt(GuardHighKey, distance_s5));
    better_s5 = key_lt(distance_s5, GuardLowKey);
    every_s5 = better_s5 ? key_lt(distance_s5, EveryBetter) : !key_lt(distance_s5, EveryWorse);
    target_s5 = anchor_for(cand_top_s5.level.key);
    mask_s5 = better_s5 ?
        word_range(target_s5[SlotW-1:LeafBitW], anchor_s5[SlotW-1:LeafBitW], every_s5) :
        word_range(anchor_s5[SlotW-1:LeafBitW], target_s5[SlotW-1:LeafBitW], every_s5);
  end

  // The record of a better slide waits for the slide only when the store is
  // close to full, so that a level lost by a spill is reported with the event
  // that caused it. Every other record leaves on time.
  localparam int unsigned ParkMargin = 64;

  logic ovf_tight_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ovf_tight_q <= 1'b0;
    end else begin
      ovf_tight_q <= sched_slide_ovf_occupancy >= (OvfIdxW + 1)'(OvfEntries - ParkMargin);
    end
  end

  assign slide_sched_park_s5 = trigger_s5 && cand_event_s5 && better_s5 && ovf_tight_q;

  // Sides waiting for the move engine
  logic       [NumBookSides-1:0] pending_q;

  // ---------------------------------------------------------------------------
  // Fast path test, S+6
  // ---------------------------------------------------------------------------
  logic                          trigger_s6;
  logic                          event_trigger_s6;
  book_side_t                    side_s6;
  logic                          better_s6;
  key_t                          target_s6;
  leaf_bits_t                    mask_s6;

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
  assign empty_s6 = better_s6 ? !(|(deep_slide_summary[side_s6] & mask_s6)) :
                                sched_slide_ovf_empty[side_s6];
  assign fast_s6  = trigger_s6 && event_trigger_s6 && fits_s6 && empty_s6 &&
                    !pending_q[side_s6] && !slide_sched_side_moving[side_s6] &&
                    !sched_slide_drain_recent[side_s6] &&
                    !(slide_sched_switch_valid && (slide_sched_switch_side == side_s6));
  // An append that found the side out of band while an event of the side was
  // deciding the same slide is dropped, because appends leave the top alone
  // unless the ladder was empty, and then no event could have triggered.
  assign slow_s6  = trigger_s6 && !fast_s6 &&
                    !(!event_trigger_s6 && slide_sched_switch_valid &&
                      (slide_sched_switch_side == side_s6));

  // ---------------------------------------------------------------------------
  // Move engine
  // ---------------------------------------------------------------------------
  typedef enum logic [4:0] {
    EngIdle,
    EngWait,
    EngPick,
    EngPlan,
    EngFind,
    EngFindWait,
    EngRead,
    EngReadWait,
    EngInsert,
    EngInsertWait,
    EngEvict,
    EngEvictWait,
    EngNext,
    EngClear,
    EngTake,
    EngTakeWait,
    EngWrite,
    EngSwitch
  } engine_state_e;

  localparam int unsigned SettleCycles = 4;

  engine_state_e             state_q;
  logic          [      2:0] settle_q;
  book_side_t                eng_side_q;
  logic                      eng_moved_q;
  logic                      eng_better_q;
  logic                      eng_lost_q;
  key_t                      eng_old_q;
  logic                      engine_switch;
  logic                      switch_blocked;
  key_t                      eng_new_q;
  leaf_bits_t                eng_mask_q;
  key_t                      eng_cursor_q;
  logic                      eng_first_q;
  logic          [      2:0] eng_num_q;
  logic                      eng_exhausted_q;
  key_t          [      3:0] eng_keys_q;
  logic          [      1:0] eng_index_q;
  level_t                    eng_level_q;
  logic          [OvfIdxW:0] eng_kept_q;

  logic                      book_quiet;

  assign book_quiet = !sched_slide_book_active[eng_side_q[BookSideW-1:1]];

  // Lowest pending side
  logic       pick_found;
  book_side_t pick_side;

  always_comb begin
    pick_found = 1'b0;
    pick_side  = '0;
    for (int s = NumBookSides - 1; s >= 0; s--) begin
      if (pending_q[s]) begin
        pick_found = 1'b1;
        pick_side  = book_side_t'(s);
      end
    end
  end

  // Plan from the side as it stands once nothing of the book is in flight
  side_top_t plan_top;
  key_t      plan_anchor;
  key_t      plan_distance;
  logic      plan_move;
  logic      plan_better;
  logic      plan_every;
  key_t      plan_target;

  always_comb begin
    plan_top = top_q[eng_side_q];
    plan_anchor = sched_slide_anchor_key[eng_side_q];
    plan_distance = plan_top.level.key - plan_anchor;
    plan_better = key_lt(plan_distance, GuardLowKey);
    plan_move = sched_slide_anchor_valid[eng_side_q] && plan_top.valid &&
        (plan_better || key_lt(GuardHighKey, plan_distance));
    plan_every = plan_better ? key_lt(plan_distance, EveryBetter) :
        !key_lt(plan_distance, EveryWorse);
    plan_target = anchor_for(plan_top.level.key);
  end

  logic find_issue;
  logic read_issue;
  logic ovf_issue;
  logic write_issue;
  logic [1:0] last_index;

  assign find_issue = (state_q == EngFind) && !sched_slide_phase_odd;
  assign read_issue = state_q == EngRead;
  assign ovf_issue   = ((state_q == EngInsert) || (state_q == EngEvict) || (state_q == EngTake)) &&
                       sched_slide_ovf_ready;
  assign write_issue = (state_q == EngWrite) && sched_slide_write_ready;
  assign last_index = 2'(eng_num_q - 3'd1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= EngIdle;
      pending_q   <= '0;
      settle_q    <= '0;
      eng_side_q  <= '0;
      eng_moved_q <= 1'b0;
      eng_lost_q  <= 1'b0;
      eng_kept_q  <= '0;
      eng_index_q <= '0;
    end else begin
      if (slow_s6) pending_q[side_s6] <= 1'b1;

      case (state_q)
        EngIdle: begin
          settle_q    <= '0;
          eng_side_q  <= pick_side;
          eng_moved_q <= 1'b0;
          eng_lost_q  <= 1'b0;
          eng_kept_q  <= '0;
          if (pick_found) state_q <= EngWait;
        end

        // Events of the book already started and their store and overflow
        // writes drain, while other books go on
        EngWait: begin
          if (!book_quiet) begin
            settle_q <= '0;
          end else if (settle_q != 3'(SettleCycles)) begin
            settle_q <= settle_q + 3'd1;
          end else begin
            state_q <= EngPick;
          end
        end

        EngPick: begin
          state_q <= EngPlan;
        end


        EngPlan: begin
          eng_moved_q <= plan_move;
          eng_better_q <= plan_better;
          eng_old_q <= plan_anchor;
          eng_new_q <= plan_target;
          eng_cursor_q <= plan_every ? plan_anchor : plan_target + WindowLast;
          eng_first_q <= plan_every;
          eng_mask_q <= plan_better ? word_range(
              plan_target[SlotW-1:LeafBitW], plan_anchor[SlotW-1:LeafBitW], plan_every
          ) : word_range(
              plan_anchor[SlotW-1:LeafBitW], plan_target[SlotW-1:LeafBitW], plan_every
          );
          if (!plan_move) begin
            state_q <= EngSwitch;
          end else begin
            state_q <= plan_better ? EngFind : EngClear;
          end
        end

        // Spill: list the leaving levels against the old anchor
        EngFind: begin
          if (find_issue) state_q <= EngFindWait;
        end

        EngFindWait: begin
          if (sched_slide_find_valid) begin
            eng_num_q       <= sched_slide_find_num;
            eng_exhausted_q <= sched_slide_find_exhausted;
            eng_keys_q      <= sched_slide_find_keys;
            eng_index_q     <= '0;
            state_q         <= (sched_slide_find_num == '0) ? EngClear : EngRead;
          end
        end

        EngRead: begin
          if (sched_slide_read_ready) state_q <= EngReadWait;
        end

        EngReadWait: begin
          if (sched_slide_read_valid_r1) begin
            eng_level_q <= '{
                key: eng_keys_q[eng_index_q],
                qty: sched_slide_read_qty_r1,
                count: sched_slide_read_count_r1
            };
            state_q <= EngInsert;
          end
        end

        EngInsert: begin
          if (ovf_issue) state_q <= EngInsertWait;
        end

        // The levels go out shallowest first, so when the store fills the
        // shallowest spilled level is evicted to keep the deepest ones
        EngInsertWait: begin
          if (sched_slide_ovf_result_valid) begin
            if (!sched_slide_ovf_result.full) begin
              eng_kept_q <= eng_kept_q + 1'b1;
              state_q    <= EngNext;
            end else if (eng_kept_q != '0) begin
              eng_lost_q <= 1'b1;
              state_q    <= EngEvict;
            end else begin
              eng_lost_q <= 1'b1;
              state_q    <= EngNext;
            end
          end
        end

        EngEvict: begin
          if (ovf_issue) state_q <= EngEvictWait;
        end

        EngEvictWait: begin
          if (sched_slide_ovf_result_valid) begin
            eng_kept_q <= eng_kept_q - 1'b1;
            state_q    <= EngInsert;
          end
        end

        EngNext: begin
          eng_index_q <= eng_index_q + 2'd1;
          if (eng_index_q != last_index) begin
            state_q <= EngRead;
          end else if (eng_exhausted_q) begin
            state_q <= EngClear;
          end else begin
            eng_cursor_q <= eng_keys_q[last_index];
            eng_first_q  <= 1'b0;
            state_q      <= EngFind;
          end
        end

        // Spilled words are emptied after the spill, reused words before
        // the restore
        EngClear: begin
          state_q <= eng_better_q ? EngSwitch : EngTake;
        end

        EngTake: begin
          if (ovf_issue) state_q <= EngTakeWait;
        end

        EngTakeWait: begin
          if (sched_slide_ovf_result_valid) begin
            eng_level_q     <= sched_slide_ovf_result.level0;
            eng_exhausted_q <= sched_slide_ovf_result.exhausted;
            state_q         <= (sched_slide_ovf_result.num_levels != '0) ? EngWrite : EngSwitch;
          end
        end

        EngWrite: begin
          if (write_issue) state_q <= eng_exhausted_q ? EngSwitch : EngTake;
        end

        // A fast switch of another side takes the switch port first
        EngSwitch: begin
          if (!switch_blocked) begin
            pending_q[eng_side_q] <= 1'b0;
            state_q               <= EngIdle;
          end
        end

        default: state_q <= EngIdle;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Engine requests
  // ---------------------------------------------------------------------------
  // Books with a slide pending or running start no event. The block is
  // raised from the slow decision itself, so no event of the book starts
  // after the one two cycles behind the trigger.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slide_sched_block <= '0;
    end else begin
      for (int b = 0; b < NumBooks; b++) begin
        slide_sched_block[b] <= pending_q[book_side(book_t'(b), SideBid)] || pending_q[
            book_side(book_t'(b), SideAsk)] || (slow_s6 && (side_s6[BookSideW-1:1] == book_t'(b)));
      end
    end
  end
  // Refills of other sides keep running. Only the sliding side stops searching
  // from the plan to the switch, and any search waits for a cycle in which the
  // engine searches.
  assign slide_sched_refill_pause = find_issue;

  always_comb begin
    slide_sched_side_moving = '0;
    if ((state_q != EngIdle) && (state_q != EngWait)) slide_sched_side_moving[eng_side_q] = 1'b1;
  end
  assign slide_sched_kill_valid  = state_q == EngPlan;
  assign slide_sched_kill_side   = eng_side_q;

  assign slide_sched_find_valid  = find_issue;
  assign slide_sched_find_side   = eng_side_q;
  assign slide_sched_find_key    = eng_cursor_q;
  assign slide_sched_find_anchor = eng_old_q;
  assign slide_sched_find_first  = eng_first_q;

  assign slide_sched_read_valid  = read_issue;
  assign slide_sched_read_side   = eng_side_q;
  assign slide_sched_read_key    = eng_keys_q[eng_index_q];

  always_comb begin
    slide_sched_ovf_valid = (state_q == EngInsert) || (state_q == EngEvict) || (state_q == EngTake);
    slide_sched_ovf_op = '0;
    slide_sched_ovf_op.book_side = eng_side_q;
    slide_sched_ovf_op.kind = OvfTake;
    if (state_q == EngInsert) begin
      slide_sched_ovf_op.kind  = OvfInsert;
      slide_sched_ovf_op.key   = eng_level_q.key;
      slide_sched_ovf_op.qty   = eng_level_q.qty;
      slide_sched_ovf_op.count = eng_level_q.count;
    end else if (state_q == EngEvict) begin
      slide_sched_ovf_op.key   = eng_new_q + WindowLast;
      slide_sched_ovf_op.limit = eng_old_q + WindowSpan;
    end else begin
      slide_sched_ovf_op.key   = eng_old_q + WindowLast;
      slide_sched_ovf_op.limit = eng_new_q + WindowSpan;
    end
  end

  assign slide_sched_write_valid = state_q == EngWrite;
  assign slide_sched_write_side  = eng_side_q;
  assign slide_sched_write_key   = eng_level_q.key;
  assign slide_sched_write_qty   = eng_level_q.qty;
  assign slide_sched_write_count = eng_level_q.count;

  assign slide_deep_clear_valid  = (state_q == EngClear) && eng_moved_q;
  assign slide_deep_clear_side   = eng_side_q;
  assign slide_deep_clear_mask   = eng_mask_q;

  // ---------------------------------------------------------------------------
  // Anchor switch and reports
  // ---------------------------------------------------------------------------
  assign switch_blocked = eng_moved_q && fast_s6;
  assign engine_switch  = (state_q == EngSwitch) && eng_moved_q && !fast_s6;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slide_sched_switch_valid <= 1'b0;
      slide_sched_switch_side  <= '0;
      slide_sched_switch_key   <= '0;
      slide_sched_lost_valid   <= 1'b0;
      slide_sched_lost_book    <= '0;
    end else begin
      slide_sched_switch_valid <= fast_s6 || engine_switch;
      if (fast_s6) begin
        slide_sched_switch_side <= side_s6;
        slide_sched_switch_key  <= target_s6;
      end else if (engine_switch) begin
        slide_sched_switch_side <= eng_side_q;
        slide_sched_switch_key  <= eng_new_q;
      end
      slide_sched_lost_valid <= (state_q == EngSwitch) && !switch_blocked && eng_lost_q;
      slide_sched_lost_book  <= eng_side_q[BookSideW-1:1];
    end
  end

  assign slide_regs_slide      = slide_sched_switch_valid;
  assign slide_regs_slide_side = slide_sched_switch_side;

  // ---------------------------------------------------------------------------
  // Busy sides and held records
  // ---------------------------------------------------------------------------
  always_comb begin
    slide_sched_side_busy = pending_q;
    if (state_q != EngIdle) slide_sched_side_busy[eng_side_q] = 1'b1;
    if (trigger_s6) slide_sched_side_busy[side_s6] = 1'b1;
    for (int b = 0; b < NumBooks; b++) begin
      slide_sched_book_hold[b] = slide_sched_side_busy[book_side(book_t'(b), SideBid)] ||
          slide_sched_side_busy[book_side(book_t'(b), SideAsk)];
    end
    if (slide_sched_switch_valid) slide_sched_side_busy[slide_sched_switch_side] = 1'b1;
  end

endmodule
