// =============================================================================
// sdw_sched_move_ctx.sv : one slide context of the move engine
// =============================================================================

module sdw_sched_move_ctx
  import sdw_pkg::*;
  import sdw_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic move_ctx_phase_odd,

    // Side handed to the context
    input  logic       move_ctx_start,
    input  book_side_t move_ctx_start_side,
    output logic       ctx_move_busy,
    output logic       ctx_move_moving,
    output book_side_t ctx_move_side,

    // State of the context's side
    input key_t      move_ctx_plan_key,
    input logic      move_ctx_plan_void,
    input logic      move_ctx_anchor_valid,
    input key_t      move_ctx_anchor_key,
    input logic      move_ctx_book_storing,
    input logic      move_ctx_drain_recent,
    input logic      move_ctx_ovf_room,

    // Refill kill at the plan
    output logic ctx_move_kill_valid,
    input  logic move_ctx_kill_ready,

    // Find-next
    output logic       ctx_move_find_valid,
    output key_t       ctx_move_find_key,
    output key_t       ctx_move_find_anchor,
    output logic       ctx_move_find_first,
    input  logic       move_ctx_find_ready,
    input  logic       move_ctx_found_valid,
    input  logic [2:0] move_ctx_found_num,
    input  logic       move_ctx_found_exhausted,
    input  key_t [3:0] move_ctx_found_keys,

    // Level read
    output logic   ctx_move_read_valid,
    output key_t   ctx_move_read_key,
    input  logic   move_ctx_read_ready,
    input  logic   move_ctx_read_valid_r1,
    input  qty_t   move_ctx_read_qty_r1,
    input  count_t move_ctx_read_count_r1,

    // Overflow store, of whose result only the level and flags are read
    output logic        ctx_move_ovf_valid,
    output ovf_op_t     ctx_move_ovf_op,
    input  logic        move_ctx_ovf_ready,
    input  logic        move_ctx_ovf_result_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  ovf_result_t move_ctx_ovf_result,
    /* verilator lint_on UNUSEDSIGNAL */

    // Restore write through store slot B
    output logic   ctx_move_write_valid,
    output level_t ctx_move_write_level,
    input  logic   move_ctx_write_ready,

    // Summary bits of reassigned words
    output logic       ctx_move_clear_valid,
    output leaf_bits_t ctx_move_clear_mask,
    input  logic       move_ctx_clear_ready,

    // Anchor switch, with the lost-level flag of the slide
    output logic ctx_move_switch_valid,
    output key_t ctx_move_switch_key,
    output logic ctx_move_switch_lost,
    input  logic move_ctx_switch_ready,
    output logic ctx_move_done
);

  localparam key_t WindowLast = key_t'(WindowKeys - 1);
  localparam key_t WindowSpan = key_t'(WindowKeys);

  localparam int unsigned BatchLevels = 4;

  function automatic logic key_lt(input key_t a, input key_t b);
    return $signed(a) < $signed(b);
  endfunction

  typedef enum logic [3:0] {
    EngIdle,
    EngWait,
    EngFind,
    EngFindWait,
    EngSpill,
    EngInsert,
    EngInsertWait,
    EngEvict,
    EngEvictWait,
    EngClear,
    EngFinish,
    EngRestore,
    EngSwitch
  } engine_state_e;

  typedef logic [2:0] batch_count_t;

  engine_state_e                   state_q;
  book_side_t                      eng_side_q;
  logic                            eng_moved_q;
  logic                            eng_better_q;
  logic                            eng_lost_q;
  key_t                            eng_old_q;
  key_t                            eng_new_q;
  leaf_bits_t                      eng_mask_q;
  key_t                            eng_cursor_q;
  logic                            eng_first_q;
  logic                            eng_exhausted_q;
  logic          [      OvfIdxW:0] eng_kept_q;
  level_t                          eng_level_q;

  // Spill batch from one search
  batch_count_t                    batch_num_q;
  key_t          [BatchLevels-1:0] batch_keys_q;
  level_t        [BatchLevels-1:0] batch_level_q;
  batch_count_t                    read_index_q;
  batch_count_t                    return_index_q;
  batch_count_t                    insert_index_q;
  batch_count_t                    inserts_open_q;

  // Restore queue
  batch_count_t                    takes_open_q;
  logic                            takes_done_q;
  level_t        [BatchLevels-1:0] restore_level_q;
  logic          [            1:0] restore_head_q;
  logic          [            1:0] restore_tail_q;
  batch_count_t                    restore_count_q;

  // ---------------------------------------------------------------------------
  // Plan
  // ---------------------------------------------------------------------------
  // The target the trigger decided is planned once no change of the side
  // placed without that target has a store or overflow write left and no
  // held write of the side can still land. A side that lost its anchor
  // meanwhile is left alone.
  key_t                            plan_distance;
  logic                            plan_move;
  logic                            plan_better;
  logic                            plan_every;
  key_t                            plan_target;
  logic                            plan_now;

  always_comb begin
    plan_target = move_ctx_plan_key;
    plan_distance = plan_target - move_ctx_anchor_key;
    plan_better = key_lt(plan_target, move_ctx_anchor_key);
    plan_move = move_ctx_anchor_valid && !move_ctx_plan_void &&
        (plan_target != move_ctx_anchor_key);
    plan_every = plan_better ? !key_lt(-WindowSpan, plan_distance) :
        !key_lt(plan_distance, WindowSpan);
  end

  assign ctx_move_kill_valid = (state_q == EngWait) && !move_ctx_book_storing &&
                               !move_ctx_drain_recent;
  assign plan_now = ctx_move_kill_valid && move_ctx_kill_ready;

  // ---------------------------------------------------------------------------
  // Port requests
  // ---------------------------------------------------------------------------
  logic read_issue;
  logic spill_want;
  logic spill_issue;
  logic spill_result;
  logic spill_done;
  logic spill_last;
  logic spill_end;
  logic inserts_back;
  logic spill_serial;
  logic take_want;
  logic take_issue;
  logic take_result;
  logic take_level;
  logic write_issue;
  logic restore_done;
  logic find_issue;
  logic clear_issue;
  logic switch_issue;

  assign ctx_move_find_valid = (state_q == EngFind) && !move_ctx_phase_odd;
  assign find_issue = ctx_move_find_valid && move_ctx_find_ready;

  assign ctx_move_read_valid = (state_q == EngSpill) && (read_index_q != batch_num_q);
  assign read_issue = ctx_move_read_valid && move_ctx_read_ready;

  assign spill_want   = (state_q == EngSpill) && (insert_index_q != return_index_q) &&
                        move_ctx_ovf_room;
  assign spill_issue = spill_want && move_ctx_ovf_ready;
  assign spill_result = move_ctx_ovf_result_valid && (inserts_open_q != '0);
  assign spill_done = insert_index_q == batch_num_q;
  // The batch ends with the last insert, so the next search or the clear
  // follows at once
  assign spill_last = spill_issue && ((insert_index_q + 3'd1) == batch_num_q);
  assign spill_end = (state_q == EngSpill) && (spill_done || spill_last);
  // The last open insert may return in this cycle
  assign inserts_back = (inserts_open_q == '0) || ((inserts_open_q == 3'd1) && spill_result);
  // Out of room, the next level goes alone once the open inserts are back
  assign spill_serial = (state_q == EngSpill) && !move_ctx_ovf_room && (inserts_open_q == '0) &&
                        (insert_index_q != return_index_q);

  assign take_want    = (state_q == EngRestore) && !takes_done_q &&
                        ((takes_open_q + restore_count_q) < batch_count_t'(BatchLevels));
  assign take_issue = take_want && move_ctx_ovf_ready;
  assign take_result = move_ctx_ovf_result_valid && (takes_open_q != '0);
  assign take_level = take_result && (move_ctx_ovf_result.num_levels != '0);
  assign ctx_move_write_valid = restore_count_q != '0;
  assign write_issue = ctx_move_write_valid && move_ctx_write_ready;
  assign restore_done = takes_done_q && (takes_open_q == '0) && (restore_count_q == '0);

  assign ctx_move_ovf_valid = spill_want || take_want || (state_q == EngInsert) ||
                              (state_q == EngEvict);

  assign ctx_move_clear_valid = (state_q == EngClear) && eng_moved_q;
  assign clear_issue = (state_q == EngClear) && (!eng_moved_q || move_ctx_clear_ready);

  assign ctx_move_switch_valid = (state_q == EngSwitch) && eng_moved_q;
  assign switch_issue = (state_q == EngSwitch) && (!eng_moved_q || move_ctx_switch_ready);

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q         <= EngIdle;
      eng_side_q      <= '0;
      eng_moved_q     <= 1'b0;
      eng_lost_q      <= 1'b0;
      eng_kept_q      <= '0;
      batch_num_q     <= '0;
      read_index_q    <= '0;
      return_index_q  <= '0;
      insert_index_q  <= '0;
      inserts_open_q  <= '0;
      takes_open_q    <= '0;
      takes_done_q    <= 1'b0;
      restore_head_q  <= '0;
      restore_tail_q  <= '0;
      restore_count_q <= '0;
    end else begin
      // Batch reads and spill inserts
      if (read_issue) read_index_q <= read_index_q + 3'd1;
      if (move_ctx_read_valid_r1) return_index_q <= return_index_q + 3'd1;
      if (spill_issue) insert_index_q <= insert_index_q + 3'd1;
      if (spill_issue || spill_result) begin
        inserts_open_q <= inserts_open_q + 3'(spill_issue) - 3'(spill_result);
      end
      if (spill_result) begin
        if (move_ctx_ovf_result.full) begin
          eng_lost_q <= 1'b1;
        end else begin
          eng_kept_q <= eng_kept_q + 1'b1;
        end
      end

      // Restore takes and writes
      if (take_issue || take_result) begin
        takes_open_q <= takes_open_q + 3'(take_issue) - 3'(take_result);
      end
      if (take_result && (!take_level || move_ctx_ovf_result.exhausted)) takes_done_q <= 1'b1;
      if (take_level) restore_tail_q <= restore_tail_q + 2'd1;
      if (write_issue) restore_head_q <= restore_head_q + 2'd1;
      if (take_level || write_issue) begin
        restore_count_q <= restore_count_q + 3'(take_level) - 3'(write_issue);
      end

      case (state_q)
        EngIdle: begin
          eng_moved_q <= 1'b0;
          eng_lost_q  <= 1'b0;
          eng_kept_q  <= '0;
          if (move_ctx_start) begin
            eng_side_q <= move_ctx_start_side;
            state_q    <= EngWait;
          end
        end

        // Events of the book already started finish their store and
        // overflow writes, while other books go on
        EngWait: begin
          if (plan_now) begin
            eng_moved_q  <= plan_move;
            takes_done_q <= 1'b0;
            if (!plan_move) begin
              state_q <= EngSwitch;
            end else begin
              state_q <= plan_better ? EngFind : EngClear;
            end
          end
        end

        // Spill: list the leaving levels against the old anchor
        EngFind: begin
          if (find_issue) state_q <= EngFindWait;
        end

        EngFindWait: begin
          if (move_ctx_found_valid) begin
            batch_num_q    <= move_ctx_found_num;
            read_index_q   <= '0;
            return_index_q <= '0;
            insert_index_q <= '0;
            state_q        <= (move_ctx_found_num == '0) ? EngClear : EngSpill;
          end
        end

        // Reads and inserts of the batch overlap, shallowest first
        EngSpill: begin
          if (spill_serial) begin
            state_q <= EngInsert;
          end else if (spill_end) begin
            state_q <= eng_exhausted_q ? EngClear : EngFind;
          end
        end

        EngInsert: begin
          if (move_ctx_ovf_ready) state_q <= EngInsertWait;
        end

        // When the store fills, the shallowest level spilled by this slide
        // is evicted to keep the deepest ones
        EngInsertWait: begin
          if (move_ctx_ovf_result_valid) begin
            if (!move_ctx_ovf_result.full) begin
              eng_kept_q     <= eng_kept_q + 1'b1;
              insert_index_q <= insert_index_q + 3'd1;
              state_q        <= EngSpill;
            end else if (eng_kept_q != '0) begin
              eng_lost_q <= 1'b1;
              state_q    <= EngEvict;
            end else begin
              eng_lost_q     <= 1'b1;
              insert_index_q <= insert_index_q + 3'd1;
              state_q        <= EngSpill;
            end
          end
        end

        EngEvict: begin
          if (move_ctx_ovf_ready) state_q <= EngEvictWait;
        end

        EngEvictWait: begin
          if (move_ctx_ovf_result_valid) begin
            eng_kept_q <= eng_kept_q - 1'b1;
            state_q    <= EngInsert;
          end
        end

        // Spilled words are emptied after the spill, reused words before
        // the restore
        EngClear: begin
          if (clear_issue) state_q <= eng_better_q ? EngFinish : EngRestore;
        end

        EngFinish: begin
          if (inserts_back) state_q <= EngSwitch;
        end

        EngRestore: begin
          if (restore_done) state_q <= EngSwitch;
        end

        EngSwitch: begin
          if (switch_issue) state_q <= EngIdle;
        end

        default: state_q <= EngIdle;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Datapath
  // ---------------------------------------------------------------------------
  logic [1:0] last_index;

  assign last_index = 2'(batch_num_q - 3'd1);

  always_ff @(posedge clk) begin
    if (plan_now) begin
      eng_better_q <= plan_better;
      eng_old_q <= move_ctx_anchor_key;
      eng_new_q <= plan_target;
      eng_cursor_q <= plan_every ? move_ctx_anchor_key : plan_target + WindowLast;
      eng_first_q <= plan_every;
      eng_mask_q <= plan_better ? word_range(
          plan_target[SlotW-1:LeafBitW], move_ctx_anchor_key[SlotW-1:LeafBitW], plan_every
      ) : word_range(
          move_ctx_anchor_key[SlotW-1:LeafBitW], plan_target[SlotW-1:LeafBitW], plan_every
      );
    end else if (spill_end) begin
      eng_cursor_q <= batch_keys_q[last_index];
      eng_first_q  <= 1'b0;
    end

    if ((state_q == EngFindWait) && move_ctx_found_valid) begin
      eng_exhausted_q <= move_ctx_found_exhausted;
      batch_keys_q    <= move_ctx_found_keys;
    end

    if (move_ctx_read_valid_r1) begin
      batch_level_q[return_index_q[1:0]] <= '{
          key: batch_keys_q[return_index_q[1:0]],
          qty: move_ctx_read_qty_r1,
          count: move_ctx_read_count_r1
      };
    end

    if (spill_serial) eng_level_q <= batch_level_q[insert_index_q[1:0]];

    if (take_level) restore_level_q[restore_tail_q] <= move_ctx_ovf_result.level0;
  end

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------
  assign ctx_move_busy        = state_q != EngIdle;
  assign ctx_move_moving      = (state_q != EngIdle) && (state_q != EngWait);
  assign ctx_move_side        = eng_side_q;

  assign ctx_move_find_key    = eng_cursor_q;
  assign ctx_move_find_anchor = eng_old_q;
  assign ctx_move_find_first  = eng_first_q;

  assign ctx_move_read_key    = batch_keys_q[read_index_q[1:0]];

  always_comb begin
    ctx_move_ovf_op = '0;
    ctx_move_ovf_op.book_side = eng_side_q;
    ctx_move_ovf_op.kind = OvfTake;
    if (state_q == EngSpill) begin
      ctx_move_ovf_op.kind  = OvfInsert;
      ctx_move_ovf_op.key   = batch_level_q[insert_index_q[1:0]].key;
      ctx_move_ovf_op.qty   = batch_level_q[insert_index_q[1:0]].qty;
      ctx_move_ovf_op.count = batch_level_q[insert_index_q[1:0]].count;
    end else if (state_q == EngInsert) begin
      ctx_move_ovf_op.kind  = OvfInsert;
      ctx_move_ovf_op.key   = eng_level_q.key;
      ctx_move_ovf_op.qty   = eng_level_q.qty;
      ctx_move_ovf_op.count = eng_level_q.count;
    end else if (state_q == EngEvict) begin
      ctx_move_ovf_op.key   = eng_new_q + WindowLast;
      ctx_move_ovf_op.limit = eng_old_q + WindowSpan;
    end else begin
      ctx_move_ovf_op.key   = eng_old_q + WindowLast;
      ctx_move_ovf_op.limit = eng_new_q + WindowSpan;
    end
  end

  assign ctx_move_write_level = restore_level_q[restore_head_q];
  assign ctx_move_clear_mask  = eng_mask_q;
  assign ctx_move_switch_key  = eng_new_q;
  assign ctx_move_switch_lost = eng_lost_q;
  assign ctx_move_done        = switch_issue;

endmodule
