// =============================================================================
// sdw_sched_move.sv : move engine for slides that move levels
// =============================================================================

module sdw_sched_move
  import sdw_pkg::*;
  import sdw_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic sched_move_phase_odd,

    // Slow decision and fast switch of the trigger, S+6, and decided targets
    input logic                          slide_move_slow_s6,
    input book_side_t                    slide_move_side_s6,
    input logic                          slide_move_fast_s6,
    input key_t       [NumBookSides-1:0] slide_move_plan_key,
    input logic       [NumBookSides-1:0] slide_move_plan_void,

    // Side state
    input logic [NumBookSides-1:0] sched_move_anchor_valid,
    input key_t [NumBookSides-1:0] sched_move_anchor_key,
    input logic [    NumBooks-1:0] sched_move_book_active,

    // Sides pending or moving, and the engine switch
    output logic       [NumBookSides-1:0] move_slide_pending,
    output logic       [NumBookSides-1:0] move_slide_busy,
    output logic                          move_slide_switch_valid,
    output book_side_t                    move_slide_switch_side,
    output key_t                          move_slide_switch_key,

    // Flow
    output logic       [    NumBooks-1:0] move_sched_block,
    output logic                          move_sched_refill_pause,
    output logic       [NumBookSides-1:0] move_sched_side_moving,
    output logic                          move_sched_kill_valid,
    output book_side_t                    move_sched_kill_side,

    // Find-next
    output logic             move_sched_find_valid,
    output book_side_t       move_sched_find_side,
    output key_t             move_sched_find_key,
    output key_t             move_sched_find_anchor,
    output logic             move_sched_find_first,
    input  logic             sched_move_find_valid,
    input  logic       [2:0] sched_move_find_num,
    input  logic             sched_move_find_exhausted,
    input  key_t       [3:0] sched_move_find_keys,

    // Level read
    output logic       move_sched_read_valid,
    output book_side_t move_sched_read_side,
    output key_t       move_sched_read_key,
    input  logic       sched_move_read_ready,
    input  logic       sched_move_read_valid_r1,
    input  qty_t       sched_move_read_qty_r1,
    input  count_t     sched_move_read_count_r1,

    // Overflow store, of whose result only the level and flags are read
    output logic        move_sched_ovf_valid,
    output ovf_op_t     move_sched_ovf_op,
    input  logic        sched_move_ovf_ready,
    input  logic        sched_move_ovf_result_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  ovf_result_t sched_move_ovf_result,
    /* verilator lint_on UNUSEDSIGNAL */

    // Restore write through store slot B
    output logic       move_sched_write_valid,
    output book_side_t move_sched_write_side,
    output key_t       move_sched_write_key,
    output qty_t       move_sched_write_qty,
    output count_t     move_sched_write_count,
    input  logic       sched_move_write_ready,

    // Summary bits of reassigned words
    output logic       move_deep_clear_valid,
    output book_side_t move_deep_clear_side,
    output leaf_bits_t move_deep_clear_mask,

    // Lost levels
    output logic  move_sched_lost_valid,
    output book_t move_sched_lost_book
);

  localparam key_t WindowLast = key_t'(WindowKeys - 1);
  localparam key_t WindowSpan = key_t'(WindowKeys);

  function automatic logic key_lt(input key_t a, input key_t b);
    return $signed(a) < $signed(b);
  endfunction

  // Sides waiting for the engine
  logic [NumBookSides-1:0] pending_q;

  // ---------------------------------------------------------------------------
  // Engine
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

  assign book_quiet = !sched_move_book_active[eng_side_q[BookSideW-1:1]];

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

  // Plan the target the trigger decided, once nothing of the book is in
  // flight. A side that lost its anchor meanwhile is left alone.
  key_t plan_anchor;
  key_t plan_distance;
  logic plan_move;
  logic plan_better;
  logic plan_every;
  key_t plan_target;

  always_comb begin
    plan_anchor = sched_move_anchor_key[eng_side_q];
    plan_target = slide_move_plan_key[eng_side_q];
    plan_distance = plan_target - plan_anchor;
    plan_better = key_lt(plan_target, plan_anchor);
    plan_move = sched_move_anchor_valid[eng_side_q] && !slide_move_plan_void[eng_side_q] &&
        (plan_target != plan_anchor);
    plan_every = plan_better ? !key_lt(-WindowSpan, plan_distance) :
        !key_lt(plan_distance, WindowSpan);
  end

  logic find_issue;
  logic read_issue;
  logic ovf_issue;
  logic write_issue;
  logic [1:0] last_index;

  assign find_issue = (state_q == EngFind) && !sched_move_phase_odd;
  assign read_issue = state_q == EngRead;
  assign ovf_issue   = ((state_q == EngInsert) || (state_q == EngEvict) || (state_q == EngTake)) &&
                       sched_move_ovf_ready;
  assign write_issue = (state_q == EngWrite) && sched_move_write_ready;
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
      if (slide_move_slow_s6) pending_q[slide_move_side_s6] <= 1'b1;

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
          if (sched_move_find_valid) begin
            eng_num_q       <= sched_move_find_num;
            eng_exhausted_q <= sched_move_find_exhausted;
            eng_keys_q      <= sched_move_find_keys;
            eng_index_q     <= '0;
            state_q         <= (sched_move_find_num == '0) ? EngClear : EngRead;
          end
        end

        EngRead: begin
          if (sched_move_read_ready) state_q <= EngReadWait;
        end

        EngReadWait: begin
          if (sched_move_read_valid_r1) begin
            eng_level_q <= '{
                key: eng_keys_q[eng_index_q],
                qty: sched_move_read_qty_r1,
                count: sched_move_read_count_r1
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
          if (sched_move_ovf_result_valid) begin
            if (!sched_move_ovf_result.full) begin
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
          if (sched_move_ovf_result_valid) begin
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
          if (sched_move_ovf_result_valid) begin
            eng_level_q     <= sched_move_ovf_result.level0;
            eng_exhausted_q <= sched_move_ovf_result.exhausted;
            state_q         <= (sched_move_ovf_result.num_levels != '0) ? EngWrite : EngSwitch;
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
      move_sched_block <= '0;
    end else begin
      for (int b = 0; b < NumBooks; b++) begin
        move_sched_block[b] <= pending_q[book_side(book_t'(b), SideBid)] ||
            pending_q[book_side(book_t'(b), SideAsk)] ||
            (slide_move_slow_s6 && (slide_move_side_s6[BookSideW-1:1] == book_t'(b)));
      end
    end
  end
  // Refills of other sides keep running. Only the sliding side stops searching
  // from the plan to the switch, and any search waits for a cycle in which the
  // engine searches.
  assign move_sched_refill_pause = find_issue;

  always_comb begin
    move_sched_side_moving = '0;
    if ((state_q != EngIdle) && (state_q != EngWait)) move_sched_side_moving[eng_side_q] = 1'b1;
  end
  assign move_sched_kill_valid  = state_q == EngPlan;
  assign move_sched_kill_side   = eng_side_q;

  assign move_sched_find_valid  = find_issue;
  assign move_sched_find_side   = eng_side_q;
  assign move_sched_find_key    = eng_cursor_q;
  assign move_sched_find_anchor = eng_old_q;
  assign move_sched_find_first  = eng_first_q;

  assign move_sched_read_valid  = read_issue;
  assign move_sched_read_side   = eng_side_q;
  assign move_sched_read_key    = eng_keys_q[eng_index_q];

  always_comb begin
    move_sched_ovf_valid = (state_q == EngInsert) || (state_q == EngEvict) || (state_q == EngTake);
    move_sched_ovf_op = '0;
    move_sched_ovf_op.book_side = eng_side_q;
    move_sched_ovf_op.kind = OvfTake;
    if (state_q == EngInsert) begin
      move_sched_ovf_op.kind  = OvfInsert;
      move_sched_ovf_op.key   = eng_level_q.key;
      move_sched_ovf_op.qty   = eng_level_q.qty;
      move_sched_ovf_op.count = eng_level_q.count;
    end else if (state_q == EngEvict) begin
      move_sched_ovf_op.key   = eng_new_q + WindowLast;
      move_sched_ovf_op.limit = eng_old_q + WindowSpan;
    end else begin
      move_sched_ovf_op.key   = eng_old_q + WindowLast;
      move_sched_ovf_op.limit = eng_new_q + WindowSpan;
    end
  end

  assign move_sched_write_valid  = state_q == EngWrite;
  assign move_sched_write_side   = eng_side_q;
  assign move_sched_write_key    = eng_level_q.key;
  assign move_sched_write_qty    = eng_level_q.qty;
  assign move_sched_write_count  = eng_level_q.count;

  assign move_deep_clear_valid   = (state_q == EngClear) && eng_moved_q;
  assign move_deep_clear_side    = eng_side_q;
  assign move_deep_clear_mask    = eng_mask_q;

  // ---------------------------------------------------------------------------
  // Anchor switch and lost levels
  // ---------------------------------------------------------------------------
  assign switch_blocked          = eng_moved_q && slide_move_fast_s6;
  assign move_slide_switch_valid = (state_q == EngSwitch) && eng_moved_q && !slide_move_fast_s6;
  assign move_slide_switch_side  = eng_side_q;
  assign move_slide_switch_key   = eng_new_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      move_sched_lost_valid <= 1'b0;
      move_sched_lost_book  <= '0;
    end else begin
      move_sched_lost_valid <= (state_q == EngSwitch) && !switch_blocked && eng_lost_q;
      move_sched_lost_book  <= eng_side_q[BookSideW-1:1];
    end
  end

  // ---------------------------------------------------------------------------
  // Pending and moving sides
  // ---------------------------------------------------------------------------
  assign move_slide_pending = pending_q;

  always_comb begin
    move_slide_busy = pending_q;
    if (state_q != EngIdle) move_slide_busy[eng_side_q] = 1'b1;
  end

endmodule
