// =============================================================================
// sdw_sched_refill.sv : ladder refill contexts and append passes
// =============================================================================

module sdw_sched_refill
  import sdw_pkg::*;
#(
    parameter int unsigned NumContexts  = 8,
    parameter int unsigned CtxW         = $clog2(NumContexts),
    parameter int unsigned Entries      = 4,
    parameter int unsigned MaxPerSide   = 4,
    parameter int unsigned OvfPatience  = 4,
    parameter int unsigned ReadPatience = 4
) (
    input logic clk,
    input logic rst_n,
    input logic sched_refill_phase_odd,

    // Event pass, S+3
    input logic                sched_refill_event_valid_s3,
    input logic                sched_refill_event_commit_s3,
    input book_side_t          sched_refill_event_side_s3,
    input level_change_t       sched_refill_change0_s3,
    input level_change_t       sched_refill_change1_s3,
    input logic          [1:0] sched_refill_ovf_s3,
    input logic                sched_refill_clear_valid_s3,
    input book_t               sched_refill_clear_book_s3,

    // Slides and the overflow store
    input logic                          sched_refill_pause,
    input logic       [NumBookSides-1:0] sched_refill_side_block,
    input logic       [NumBookSides-1:0] sched_refill_side_sliding,
    input key_t       [NumBookSides-1:0] sched_refill_plan_key,
    input logic                          sched_refill_kill_valid,
    input book_side_t                    sched_refill_kill_side,
    input logic       [NumBookSides-1:0] sched_refill_ovf_levels,
    input logic                          sched_refill_switch_valid,
    input book_side_t                    sched_refill_switch_side,

    input ladder_status_t [NumBookSides-1:0] ladder_refill_status,
    input key_t           [NumBookSides-1:0] sched_refill_anchor_key,

    // Find-next
    output logic                  refill_deep_find_valid_f0,
    output logic       [CtxW-1:0] refill_deep_find_tag_f0,
    output book_side_t            refill_deep_find_side_f0,
    output key_t                  refill_deep_find_key_f0,
    output key_t                  refill_deep_find_anchor_f0,
    input  logic                  deep_refill_find_valid_f3,
    input  logic       [CtxW-1:0] deep_refill_find_tag_f3,
    input  logic       [     2:0] deep_refill_find_num_f3,
    input  logic                  deep_refill_find_exhausted_f3,
    input  key_t       [     3:0] deep_refill_find_keys_f3,

    // Overflow search, in cycles that events and slides leave
    output logic             refill_ovf_find_valid,
    output book_side_t       refill_ovf_find_side,
    output key_t             refill_ovf_find_key,
    output logic             refill_ovf_find_urgent,
    input  logic             sched_refill_ovf_grant,
    input  logic             sched_refill_ovf_valid,
    input  logic       [1:0] sched_refill_ovf_num,
    input  logic             sched_refill_ovf_exhausted,
    input  level_t           sched_refill_ovf_level0,
    input  level_t           sched_refill_ovf_level1,

    // Level read
    output logic       refill_deep_read_valid,
    output book_side_t refill_deep_read_side,
    output key_t       refill_deep_read_key,
    output logic       refill_deep_read_forward,
    output logic       refill_deep_read_urgent,
    input  logic       deep_refill_read_grant,
    input  bank_mask_t deep_refill_read_bank_busy,
    input  logic       deep_refill_read_valid_r1,
    input  book_side_t deep_refill_read_side_r1,
    input  qty_t       deep_refill_read_qty_r1,
    input  count_t     deep_refill_read_count_r1,

    // Append pass
    output logic       refill_sched_sel_valid,
    output book_t      refill_sched_sel_book,
    output logic       refill_sched_op_valid,
    output ladder_op_t refill_sched_op,
    output logic       refill_regs_search,

    // Backpressure
    output logic refill_sched_hold_start
);

  // ---------------------------------------------------------------------------
  // Contexts
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic          valid;
    book_side_t    side;
    level_change_t change0;
    level_change_t change1;
    logic [1:0]    ovf;
  } pass_t;

  pass_t                                  live_pass;
  pass_t                                  last_pass_q;

  logic       [NumContexts-1:0]           ctx_active;
  logic       [NumContexts-1:0]           ctx_searching;
  logic       [NumContexts-1:0]           ctx_formed;
  logic       [NumContexts-1:0]           ctx_ovf_wait;
  logic       [NumContexts-1:0]           ctx_ovf_want;
  logic       [NumContexts-1:0]           ctx_ovf_tail;
  logic       [NumContexts-1:0]           ctx_ovf_grant;
  logic       [NumContexts-1:0]           ctx_ovf_return;
  book_side_t [NumContexts-1:0]           ctx_side;
  key_t       [NumContexts-1:0]           ctx_search;
  logic       [NumContexts-1:0]           ctx_pred_valid;
  logic       [NumContexts-1:0][CtxW-1:0] ctx_pred;
  logic       [NumContexts-1:0]           ctx_partner_valid;
  logic       [NumContexts-1:0][CtxW-1:0] ctx_partner;
  logic       [NumContexts-1:0]           ctx_exhausted;
  key_t       [NumContexts-1:0]           ctx_end_key;
  key_t       [NumContexts-1:0]           ctx_last_key;
  logic       [NumContexts-1:0]           ctx_cap_valid;
  logic       [NumContexts-1:0][     2:0] ctx_entries;
  logic       [NumContexts-1:0][     2:0] ctx_covered;
  logic       [NumContexts-1:0][     1:0] ctx_ready;
  logic       [NumContexts-1:0][     1:0] ctx_known;
  level_t     [NumContexts-1:0]           ctx_level0;
  level_t     [NumContexts-1:0]           ctx_level1;
  logic       [NumContexts-1:0]           ctx_unread_valid;
  key_t       [NumContexts-1:0]           ctx_unread_key;
  logic       [NumContexts-1:0]           ctx_bound_hit;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [NumContexts-1:0]           ctx_bound_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  logic       [NumContexts-1:0]           ctx_issue;
  logic       [NumContexts-1:0]           ctx_found_first;
  logic       [NumContexts-1:0]           ctx_found_second;
  logic       [NumContexts-1:0]           ctx_read_issue;
  logic       [NumContexts-1:0]           ctx_read_return;
  logic       [NumContexts-1:0]           ctx_kill;
  logic       [NumContexts-1:0]           ctx_append;
  logic       [NumContexts-1:0]           ctx_narrow;

  logic                                   issue_pred_valid;
  logic       [       CtxW-1:0]           issue_pred;
  key_t                                   issue_search;
  logic                                   pair_wanted;
  logic                                   issue_ovf;

  // ---------------------------------------------------------------------------
  // Live event and last pass
  // ---------------------------------------------------------------------------
  // The commit of a pass depends on a wrap flag that leaves the level store
  // late in the cycle, so contexts take every pass at once and the commit is
  // registered. A pass that did not commit but carried a level change kills
  // the contexts of its side in the next cycle and holds back their append.
  // A pass without a change touched no context, and its side may come from
  // the beat's unused side bit, so it kills nothing.
  assign live_pass = '{
          valid: sched_refill_event_valid_s3,
          side: sched_refill_event_side_s3,
          change0: sched_refill_change0_s3,
          change1: sched_refill_change1_s3,
          ovf: sched_refill_ovf_s3
      };

  logic  last_commit_q;
  pass_t last_seen_q;
  logic  dropped;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_seen_q   <= '0;
      last_commit_q <= 1'b0;
    end else if (sched_refill_phase_odd) begin
      last_seen_q   <= live_pass;
      last_commit_q <= sched_refill_event_commit_s3;
    end
  end

  always_comb begin
    last_pass_q       = last_seen_q;
    last_pass_q.valid = last_seen_q.valid && last_commit_q;
  end

  assign dropped = !sched_refill_phase_odd && last_seen_q.valid && !last_commit_q &&
                   (last_seen_q.change0.valid || last_seen_q.change1.valid);

  // ---------------------------------------------------------------------------
  // Find response
  // ---------------------------------------------------------------------------
  logic            found_valid_q;
  logic [CtxW-1:0] found_tag_q;
  logic [     2:0] found_num_q;
  logic            found_exhausted_q;
  key_t [     3:0] found_keys_q;

  // The owners of a result are decoded as it arrives. The partner of a
  // searching context cannot change before its result.
  logic [NumContexts-1:0] found_first_q;
  logic [NumContexts-1:0] found_second_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      found_valid_q  <= 1'b0;
      found_first_q  <= '0;
      found_second_q <= '0;
    end else begin
      found_valid_q <= deep_refill_find_valid_f3;
      for (int i = 0; i < NumContexts; i++) begin
        found_first_q[i] <= deep_refill_find_valid_f3 && (deep_refill_find_tag_f3 == CtxW'(i));
        found_second_q[i] <= deep_refill_find_valid_f3 &&
                             ctx_partner_valid[deep_refill_find_tag_f3] &&
                             (ctx_partner[deep_refill_find_tag_f3] == CtxW'(i));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (deep_refill_find_valid_f3) begin
      found_tag_q       <= deep_refill_find_tag_f3;
      found_num_q       <= deep_refill_find_num_f3;
      found_exhausted_q <= deep_refill_find_exhausted_f3;
      found_keys_q      <= deep_refill_find_keys_f3;
    end
  end

  // ---------------------------------------------------------------------------
  // Context lookups
  // ---------------------------------------------------------------------------
  logic       [NumContexts-1:0] pred_alive;
  logic       [NumContexts-1:0] has_successor;
  logic       [NumContexts-1:0] head_dead;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [NumContexts-1:0] head_flags;
  book_side_t [NumContexts-1:0] side_flags;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int i = 0; i < NumContexts; i++) begin
      pred_alive[i]    = ctx_pred_valid[i] && ctx_active[ctx_pred[i]];
      has_successor[i] = 1'b0;
      for (int j = 0; j < NumContexts; j++) begin
        if (ctx_active[j] && ctx_pred_valid[j] && (ctx_pred[j] == CtxW'(i))) begin
          has_successor[i] = 1'b1;
        end
      end
      head_flags[i] = !pred_alive[i];
      side_flags[i] = ctx_side[i];
      head_dead[i]  = ctx_active[i] && !pred_alive[i] &&
                      (ladder_refill_status[ctx_side[i]].horizon_inf ||
                       (ladder_refill_status[ctx_side[i]].horizon != ctx_search[i]));
    end
  end

  // ---------------------------------------------------------------------------
  // Level read issue
  // ---------------------------------------------------------------------------
  bank_mask_t [NumContexts-1:0]                 ctx_bank_unread_valid;
  key_t       [NumContexts-1:0][LevelBanks-1:0] ctx_bank_unread_key;

  logic                                         read_found;
  logic       [       CtxW-1:0]                 read_ctx;
  logic                                         read_issue;
  // A context index, not a state machine, and the FSM pass of synthesis
  // never finishes on it
  (* fsm_encoding = "none" *)
  logic       [       CtxW-1:0]                 read_ctx_q;
  bank_mask_t                                   bank_read_found;
  logic       [ LevelBanks-1:0][      CtxW-1:0] bank_read_ctx;
  logic                                         first_bank;
  logic                                         use_other;
  logic       [       CtxW-1:0]                 read_pick_ctx;
  logic                                         read_pick_bank;

  // Reads on demand
  // A context of a short side reads a level while the side lacks more levels
  // than the context and its predecessor hold or have asked for, and reads up
  // to two levels further ahead in cycles that no such read wants. A full side
  // reads nothing, because its reads would take store cycles that a stream of
  // removals on one bank needs, and they are lost when its context is evicted.
  localparam int unsigned NeedW = LadderCountW + 1;
  localparam int unsigned ReadAhead = 2;

  logic [NumContexts-1:0] read_needed;
  logic [NumContexts-1:0] read_ahead;
  logic                   read_found_needed;

  always_comb begin
    for (int i = 0; i < NumContexts; i++) begin
      logic [NeedW-1:0] room;
      logic [NeedW-1:0] held;
      room = NeedW'(LadderDepth) - NeedW'(ladder_refill_status[ctx_side[i]].count);
      held = NeedW'(ctx_covered[i]);
      if (pred_alive[i]) begin
        held = held + (pred_alive[ctx_pred[i]] ? NeedW'(LadderDepth) :
                                                 NeedW'(ctx_entries[ctx_pred[i]]));
      end
      // A head always reads its first level, which its append waits for
      read_needed[i] = (room != '0) &&
                       ((held < room) || (!pred_alive[i] && !ctx_ready[i][0]));
      read_ahead[i] = (room != '0) && (held < room + NeedW'(ReadAhead));
    end
  end

  // Needed reads go first and heads first among them, so the next append is
  // never stuck behind a refill fetched ahead. Contexts of one rank take
  // turns, so that low contexts cannot starve a short side.
  logic [CtxW-1:0] read_turn_q;

  always_comb begin
    read_found        = 1'b0;
    read_found_needed = 1'b0;
    read_ctx          = '0;
    bank_read_found   = '0;
    bank_read_ctx     = '0;
    for (int pass = 3; pass >= 0; pass--) begin
      for (int k = NumContexts - 1; k >= 0; k--) begin
        logic [CtxW-1:0] i;
        i = CtxW'(k) + read_turn_q;
        if (((pass >= 2) ? read_ahead[i] : read_needed[i]) &&
            ((pass % 2 == 0) ? !pred_alive[i] : 1'b1)) begin
          if (ctx_unread_valid[i]) begin
            read_found        = 1'b1;
            read_found_needed = read_found_needed || (pass < 2);
            read_ctx          = i;
          end
          for (int bank = 0; bank < LevelBanks; bank++) begin
            if (ctx_bank_unread_valid[i][bank]) begin
              bank_read_found[bank] = 1'b1;
              bank_read_ctx[bank]   = i;
            end
          end
        end
      end
    end
  end

  // A read whose store bank an event read takes in this cycle gives way to
  // the best unread level of the other bank
  assign first_bank = ctx_unread_key[read_ctx][0];
  assign use_other = deep_refill_read_bank_busy[first_bank] && bank_read_found[!first_bank];
  assign read_pick_bank = use_other ? !first_bank : first_bank;
  assign read_pick_ctx = use_other ? bank_read_ctx[!first_bank] : read_ctx;

  // A read ahead is asked for only when its bank is free, so it never
  // raises a hold or counts toward the wait bound
  assign refill_deep_read_valid = read_found &&
                                  (read_found_needed || use_other ||
                                   !deep_refill_read_bank_busy[first_bank]);
  assign refill_deep_read_side = ctx_side[read_pick_ctx];
  assign refill_deep_read_key = ctx_bank_unread_key[read_pick_ctx][read_pick_bank];
  // An even-cycle read takes the write of its own cycle and an odd-cycle read
  // does not, so the value always stands between two whole events.
  assign refill_deep_read_forward = !sched_refill_phase_odd;
  assign read_issue = refill_deep_read_valid && deep_refill_read_grant;

  always_ff @(posedge clk) begin
    if (read_issue) begin
      read_ctx_q <= read_pick_ctx;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_turn_q <= '0;
    end else if (read_issue) begin
      read_turn_q <= read_pick_ctx + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Append select, odd cycle before the pass
  // ---------------------------------------------------------------------------
  logic [NumContexts-1:0] ready;
  logic                   append_found;
  logic [       CtxW-1:0] append_ctx;
  logic                   append_pending_q;
  logic [       CtxW-1:0] append_ctx_q;

  // Contexts take turns, as for reads
  logic [CtxW-1:0] append_turn_q;

  always_comb begin
    append_found = 1'b0;
    append_ctx   = '0;
    for (int i = 0; i < NumContexts; i++) begin
      // A refill that is ready waits for room, so it can follow a delete at once.
      // Its first level is enough, because a second level still being read
      // would hold the append back by a whole frame.
      ready[i] = ctx_active[i] && ctx_formed[i] && !ctx_ovf_wait[i] && !pred_alive[i] &&
                 !head_dead[i] &&
                 ctx_ready[i][0] &&
                 ((ladder_refill_status[ctx_side[i]].count < ladder_count_t'(LadderDepth)) ||
                  (ctx_entries[i] == '0));
    end
    // A side whose reserve is empty goes first
    for (int pass = 1; pass >= 0; pass--) begin
      for (int k = NumContexts - 1; k >= 0; k--) begin
        logic [CtxW-1:0] i;
        i = CtxW'(k) + append_turn_q;
        if (ready[i] && ((pass == 1) ||
                         (ladder_refill_status[ctx_side[i]].count <
                          ladder_count_t'(LadderDepth - 1)))) begin
          append_found = 1'b1;
          append_ctx   = i;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      append_turn_q <= '0;
    end else if (refill_sched_sel_valid) begin
      append_turn_q <= append_ctx + 1'b1;
    end
  end

  assign refill_sched_sel_valid = sched_refill_phase_odd && append_found;
  assign refill_sched_sel_book  = ctx_side[append_ctx][BookSideW-1:1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      append_pending_q <= 1'b0;
    end else begin
      append_pending_q <= refill_sched_sel_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (refill_sched_sel_valid) begin
      append_ctx_q <= append_ctx;
    end
  end

  // ---------------------------------------------------------------------------
  // Append pass, even cycle
  // ---------------------------------------------------------------------------
  logic           [1:0] append_num;
  logic                 append_exhausted;
  ladder_status_t       append_status;
  book_side_t           append_side;
  key_t                 append_search;

  always_comb begin
    append_side   = ctx_side[append_ctx_q];
    append_search = ctx_search[append_ctx_q];
    append_status = ladder_refill_status[append_side];
    append_num    = 2'd0;
    if (ctx_known[append_ctx_q][0]) begin
      append_num = ctx_known[append_ctx_q][1] ? 2'd2 : 2'd1;
    end
    append_exhausted = ctx_exhausted[append_ctx_q] && !ctx_cap_valid[append_ctx_q] &&
                       (ctx_entries[append_ctx_q] == 3'(append_num));

    refill_sched_op_valid = append_pending_q && ctx_active[append_ctx_q] &&
                            !(dropped && (last_seen_q.side == append_side));
    refill_sched_op = '0;
    refill_sched_op.kind = LadAppend;
    refill_sched_op.book = append_side[BookSideW-1:1];
    refill_sched_op.side = append_side[0];
    refill_sched_op.append.search_key = append_search;
    refill_sched_op.append.num_levels = append_num;
    refill_sched_op.append.exhausted = append_exhausted;
    refill_sched_op.append.level0 = ctx_level0[append_ctx_q];
    refill_sched_op.append.level1 = ctx_level1[append_ctx_q];
  end

  // The ladder takes no more levels than it has room for. A context keeps the
  // levels it could not hand over and goes on from the last one taken.
  logic                append_accepted;
  logic          [1:0] append_taken;
  ladder_count_t       append_room;

  always_comb begin
    append_accepted = !append_status.horizon_inf && (append_status.horizon == append_search);
    append_room     = ladder_count_t'(LadderDepth) - append_status.count;
    append_taken    = '0;
    if (append_accepted) begin
      append_taken = (ladder_count_t'(append_num) < append_room) ? append_num : append_room[1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Sliding sides
  // ---------------------------------------------------------------------------
  // A side handed to the move engine searches only the keys that its anchor
  // and its plan both place in the window, whose words the engine never
  // moves. The bound is registered, so a side waits one cycle after the
  // hand-over, and no search of a side starts in a cycle that kills its
  // refills. Every context alive once the engine has planned was therefore
  // bounded by the final plan.
  localparam key_t WindowLast = key_t'(WindowKeys - 1);

  logic [NumBookSides-1:0] bound_valid_q;
  key_t [NumBookSides-1:0] bound_low_q;
  key_t [NumBookSides-1:0] bound_high_q;
  logic [NumBookSides-1:0] dry_q;
  key_t [NumBookSides-1:0] dry_from_q;
  logic [NumBookSides-1:0] side_bounded;
  logic [NumBookSides-1:0] dry_set;
  logic [NumBookSides-1:0] dry_clear;

  function automatic logic key_lt(input key_t a, input key_t b);
    return $signed(a) < $signed(b);
  endfunction

  function automatic logic key_gt(input key_t a, input key_t b);
    return $signed(a) > $signed(b);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bound_valid_q <= '0;
    end else begin
      bound_valid_q <= sched_refill_side_sliding;
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < NumBookSides; s++) begin
      if (sched_refill_side_sliding[s]) begin
        if (key_lt(sched_refill_plan_key[s], sched_refill_anchor_key[s])) begin
          bound_low_q[s]  <= sched_refill_anchor_key[s];
          bound_high_q[s] <= sched_refill_plan_key[s] + WindowLast;
        end else begin
          bound_low_q[s]  <= sched_refill_plan_key[s];
          bound_high_q[s] <= sched_refill_anchor_key[s] + WindowLast;
        end
      end
    end
  end

  // A bounded context that ends with no level shows that the side has none
  // left below its bound, so the side searches again only from a shallower
  // key or once an event creates a level past that point. Appends run in
  // even cycles and event passes in odd ones, so the two never meet.
  always_comb begin
    for (int s = 0; s < NumBookSides; s++) begin
      dry_set[s] = refill_sched_op_valid && (append_side == book_side_t'(s)) &&
                   ctx_bound_hit[append_ctx_q] && (ctx_entries[append_ctx_q] == '0);
      dry_clear[s] = !sched_refill_side_sliding[s] ||
                     (live_pass.valid && (live_pass.side == book_side_t'(s)) &&
                      ((live_pass.change0.valid && (live_pass.change0.dcount == 2'b01) &&
                        key_gt(live_pass.change0.key, dry_from_q[s])) ||
          (live_pass.change1.valid && (live_pass.change1.dcount == 2'b01) &&
           key_gt(live_pass.change1.key, dry_from_q[s]))));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dry_q <= '0;
    end else begin
      for (int s = 0; s < NumBookSides; s++) begin
        if (dry_clear[s]) begin
          dry_q[s] <= 1'b0;
        end else if (dry_set[s]) begin
          dry_q[s] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < NumBookSides; s++) begin
      if (dry_set[s]) dry_from_q[s] <= append_search;
    end
  end

  // ---------------------------------------------------------------------------
  // Search issue, even cycles
  // ---------------------------------------------------------------------------
  logic       [NumBookSides-1:0] side_busy;
  logic       [NumBookSides-1:0] side_need;
  logic       [NumBookSides-1:0] side_chain;
  logic       [NumBookSides-1:0] side_short;
  logic       [NumBookSides-1:0] chain_early;
  logic       [NumBookSides-1:0] chain_capped;
  logic       [NumBookSides-1:0] chain_ovf_early;
  logic       [        CtxW-1:0] tail_ctx         [NumBookSides];
  logic       [          CtxW:0] side_active      [NumBookSides];
  key_t                          chain_key        [NumBookSides];
  key_t                          side_key         [NumBookSides];
  logic       [NumBookSides-1:0] side_killed;
  logic       [          CtxW:0] free_count;
  logic                          free_found;
  logic       [        CtxW-1:0] free_ctx;
  logic                          pair_found;
  logic       [        CtxW-1:0] pair_ctx;
  logic                          issue_found;
  logic                          issue_wanted;
  book_side_t                    issue_side;
  logic                          issue;
  book_side_t                    rotate_q;
  logic                          found_pair;
  logic       [        CtxW-1:0] found_last;
  key_t                          found_chain;
  logic                          ovf_return_valid;
  logic       [        CtxW-1:0] ovf_return_ctx;

  always_comb begin
    for (int s = 0; s < NumBookSides; s++) begin
      side_active[s] = '0;
      tail_ctx[s]    = '0;
      for (int i = 0; i < NumContexts; i++) begin
        if (ctx_active[i] && (ctx_side[i] == book_side_t'(s))) begin
          side_active[s] = side_active[s] + 1'b1;
          if (!has_successor[i]) tail_ctx[s] = CtxW'(i);
        end
      end
    end

    free_found = 1'b0;
    free_ctx   = '0;
    free_count = '0;
    for (int i = NumContexts - 1; i >= 0; i--) begin
      if (!ctx_active[i] && !ctx_searching[i]) begin
        free_found = 1'b1;
        free_ctx   = CtxW'(i);
        free_count = free_count + 1'b1;
      end
    end
    pair_found = 1'b0;
    pair_ctx   = '0;
    for (int i = 0; i < NumContexts; i++) begin
      if (!ctx_active[i] && !ctx_searching[i] && (CtxW'(i) != free_ctx)) begin
        pair_found = 1'b1;
        pair_ctx   = CtxW'(i);
      end
    end

    // A search may follow the tail as soon as the tail's bitmap result is in,
    // one cycle before the tail is formed, to keep one search every 4 cycles.
    found_pair  = ctx_partner_valid[found_tag_q] && (found_num_q > 3'd2);
    found_last  = found_pair ? ctx_partner[found_tag_q] : found_tag_q;
    found_chain = found_keys_q[found_num_q-3'd1];
    for (int s = 0; s < NumBookSides; s++) begin
      side_short[s] = ladder_refill_status[s].count < ladder_count_t'(LadderDepth);
      chain_early[s] = found_valid_q && (found_last == tail_ctx[s]) &&
                       ctx_active[found_tag_q] && (ctx_side[found_tag_q] == book_side_t'(s)) &&
                       (found_num_q != '0) && !found_exhausted_q && !ctx_cap_valid[tail_ctx[s]];
      // A capped tail holds every level up to its last one, so a search can
      // follow from there while the tail drains. Only a short side does this,
      // so that full sides keep the spare contexts. Overflow tails are left
      // out because their successor would skip the window.
      chain_capped[s] = ctx_formed[tail_ctx[s]] && !ctx_ovf_wait[tail_ctx[s]] &&
                        !ctx_ovf_tail[tail_ctx[s]] && ctx_cap_valid[tail_ctx[s]] &&
                        (ctx_entries[tail_ctx[s]] != '0) && !sched_refill_ovf_levels[s] &&
                        side_short[s];
      // An overflow result that leaves more levels starts the next overflow
      // search of its side in the cycle it returns. Only an even-cycle result
      // of an empty tail qualifies, so the merge cannot overrun the tail.
      chain_ovf_early[s] = !sched_refill_phase_odd && ovf_return_valid &&
                           (ovf_return_ctx == tail_ctx[s]) && ctx_active[ovf_return_ctx] &&
                           (ctx_side[ovf_return_ctx] == book_side_t'(s)) &&
                           (ctx_entries[ovf_return_ctx] == '0) &&
                           !ctx_cap_valid[ovf_return_ctx] &&
                           (sched_refill_ovf_num == 2'd2) && !sched_refill_ovf_exhausted;
      chain_key[s] = chain_early[s]     ? found_chain :
                     chain_ovf_early[s] ? sched_refill_ovf_level1.key :
                     chain_capped[s]    ? ctx_last_key[tail_ctx[s]] : ctx_end_key[tail_ctx[s]];
      side_chain[s]  = (side_active[s] != '0) && (side_active[s] < (CtxW + 1)'(MaxPerSide)) &&
                       (chain_early[s] || chain_ovf_early[s] || chain_capped[s] ||
                        (ctx_formed[tail_ctx[s]] && !ctx_ovf_wait[tail_ctx[s]] &&
                         !ctx_exhausted[tail_ctx[s]] &&
                         !ctx_cap_valid[tail_ctx[s]] &&
                         key_gt(ctx_end_key[tail_ctx[s]], ctx_search[tail_ctx[s]])));
      side_key[s] = (side_active[s] != '0) ? chain_key[s] : ladder_refill_status[s].horizon;
    end
  end

  // Kept apart from the chain terms above, which the overflow request reads,
  // because the move engine's kill depends on the overflow port
  always_comb begin
    for (int s = 0; s < NumBookSides; s++) begin
      side_killed[s] = sched_refill_kill_valid && (sched_refill_kill_side == book_side_t'(s));
      side_bounded[s] = bound_valid_q[s] && !side_killed[s] &&
          !key_lt(side_key[s], bound_low_q[s]) && key_lt(side_key[s], bound_high_q[s]) &&
          !(dry_q[s] && !key_lt(side_key[s], dry_from_q[s])) &&
          !((side_active[s] != '0) && (ctx_ovf_tail[tail_ctx[s]] || chain_ovf_early[s]));
      side_need[s]   = !ladder_refill_status[s].horizon_inf && !sched_refill_side_block[s] &&
                       (!sched_refill_side_sliding[s] || side_bounded[s]) &&
                       ((side_active[s] == '0) || side_chain[s]);
      side_busy[s] = !side_need[s];
    end

    // Short sides first, and a full side fetches ahead only while contexts are spare
    issue_found  = 1'b0;
    issue_wanted = 1'b0;
    issue_side   = '0;
    if (free_count >= 3) begin
      for (int k = NumBookSides - 1; k >= 0; k--) begin
        if (!side_busy[book_side_t'(k)+rotate_q]) begin
          issue_found = 1'b1;
          issue_side  = book_side_t'(k) + rotate_q;
        end
      end
    end
    for (int k = NumBookSides - 1; k >= 0; k--) begin
      if (!side_busy[book_side_t'(k)+rotate_q] && side_short[book_side_t'(k)+rotate_q]) begin
        issue_found  = 1'b1;
        issue_wanted = 1'b1;
        issue_side   = book_side_t'(k) + rotate_q;
      end
    end
  end

  assign issue = !sched_refill_phase_odd && issue_found && free_found && !sched_refill_pause;
  assign issue_pred_valid = side_active[issue_side] != '0;
  assign issue_pred = tail_ctx[issue_side];
  assign issue_search = side_key[issue_side];
  assign issue_ovf = issue_pred_valid && (ctx_ovf_tail[issue_pred] || chain_ovf_early[issue_side]);
  assign pair_wanted      = pair_found && !issue_ovf &&
                            ((side_active[issue_side] + (CtxW + 1)'(2)) <= (CtxW + 1)'(MaxPerSide));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rotate_q <= '0;
    end else if (issue) begin
      rotate_q <= issue_side + book_side_t'(1);
    end
  end

  assign refill_deep_find_valid_f0  = issue && !issue_ovf;
  assign refill_deep_find_tag_f0    = free_ctx;
  assign refill_deep_find_side_f0   = issue_side;
  assign refill_deep_find_key_f0    = issue_search;
  assign refill_deep_find_anchor_f0 = sched_refill_anchor_key[issue_side];
  assign refill_regs_search         = issue;

  // A short side that finds no free context evicts the last refill held by a
  // full side, because held refills would otherwise keep the pool forever.
  logic            evict;
  logic [CtxW-1:0] evict_ctx;
  logic            evict_found;

  always_comb begin
    evict_found = 1'b0;
    evict_ctx   = '0;
    for (int i = NumContexts - 1; i >= 0; i--) begin
      if (ctx_active[i] && !ctx_searching[i] && !has_successor[i] && !side_short[ctx_side[i]]) begin
        evict_found = 1'b1;
        evict_ctx   = CtxW'(i);
      end
    end
  end

  assign evict = !sched_refill_phase_odd && !free_found && evict_found && issue_wanted &&
                 !sched_refill_pause;

  // ---------------------------------------------------------------------------
  // Overflow search
  // ---------------------------------------------------------------------------
  // Searches of different contexts overlap. A result returns two cycles
  // after its grant and belongs to the context granted, unless that context
  // was killed or reissued in between.
  localparam int unsigned OvfAgeW = $clog2(OvfPatience + 1);

  logic                             ovf_found;
  logic [       CtxW-1:0]           ovf_ctx;
  logic [            1:0]           ovf_flight_valid_q;
  logic [            1:0][CtxW-1:0] ovf_flight_ctx_q;
  logic [NumContexts-1:0]           ctx_restart;
  logic [    OvfAgeW-1:0]           ovf_age_q;

  always_comb begin
    ovf_found = 1'b0;
    ovf_ctx   = '0;
    for (int i = NumContexts - 1; i >= 0; i--) begin
      if (ctx_ovf_want[i]) begin
        ovf_found = 1'b1;
        ovf_ctx   = CtxW'(i);
      end
    end
  end

  // Searches start in even cycles only, so that every result lands in an
  // even cycle, when no live pass meets the merge
  // An overflow result that starts the next search of its side asks for
  // that search in the same cycle when no other context waits, so that one
  // side takes two overflow levels every 2 cycles. The request is made from
  // the result alone, because the issue logic depends on the move engine's
  // kill, which depends on the overflow port. It counts only when the issue
  // really takes that side, and is otherwise dropped.
  logic                  ovf_direct;
  logic                  ovf_direct_taken;
  book_side_t            ovf_direct_side;
  logic       [CtxW-1:0] ovf_pick;

  assign ovf_direct = (chain_ovf_early != '0) && !ovf_found && free_found;
  assign ovf_direct_side = ctx_side[ovf_return_ctx];
  assign ovf_direct_taken = ovf_direct && issue && issue_ovf && (issue_side == ovf_direct_side);
  assign ovf_pick = ovf_found ? ovf_ctx : free_ctx;

  assign refill_ovf_find_valid = (ovf_found && !sched_refill_phase_odd) || ovf_direct;
  assign refill_ovf_find_side = ovf_found ? ctx_side[ovf_ctx] : ovf_direct_side;
  assign refill_ovf_find_key = ovf_found ? ctx_search[ovf_ctx] : sched_refill_ovf_level1.key;
  assign refill_ovf_find_urgent = ovf_found && (ovf_age_q == OvfAgeW'(OvfPatience));

  assign ovf_return_valid = sched_refill_ovf_valid && ovf_flight_valid_q[1];
  assign ovf_return_ctx = ovf_flight_ctx_q[1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ovf_flight_valid_q <= '0;
    end else begin
      ovf_flight_valid_q[0] <= sched_refill_ovf_grant &&
                               (ovf_found ? !ctx_restart[ovf_pick] : ovf_direct_taken);
      ovf_flight_valid_q[1] <= ovf_flight_valid_q[0] && !ctx_restart[ovf_flight_ctx_q[0]];
    end
  end

  always_ff @(posedge clk) begin
    ovf_flight_ctx_q[0] <= ovf_pick;
    ovf_flight_ctx_q[1] <= ovf_flight_ctx_q[0];
  end

  // Wait of the refill's overflow request, which gains the port ahead of the
  // move engine and held writes once it reaches the patience limit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ovf_age_q <= '0;
    end else if (!ovf_found || sched_refill_ovf_grant) begin
      ovf_age_q <= '0;
    end else if (ovf_age_q != OvfAgeW'(OvfPatience)) begin
      ovf_age_q <= ovf_age_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Bounded waits
  // ---------------------------------------------------------------------------
  // Events that read a bank in every cycle, or take every even cycle of the
  // overflow port, would hold a refill off for as long as they last. A read
  // or overflow search refused for its patience holds one event start, which
  // frees both banks in S+4 and S+5 of that start and the overflow port in
  // its S+3 and S+4. The hold lasts two cycles so that it covers exactly one
  // even start cycle, and it is raised again only after a further patience.
  localparam int unsigned ReadWaitW = $clog2(ReadPatience + 1);
  localparam int unsigned HoldGap = 8;
  localparam int unsigned HoldGapW = $clog2(HoldGap + 1);

  logic [ReadWaitW-1:0] read_wait_q;
  logic                 read_refused;
  logic                 ovf_refused;
  logic [ HoldGapW-1:0] hold_gap_q;
  logic [          1:0] hold_q;
  logic                 hold_raise;

  assign read_refused = refill_deep_read_valid && !deep_refill_read_grant;
  assign ovf_refused  = refill_ovf_find_valid && !sched_refill_ovf_grant &&
                        (ovf_age_q == OvfAgeW'(OvfPatience));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_wait_q <= '0;
    end else if (!read_refused) begin
      read_wait_q <= '0;
    end else if (read_wait_q != ReadWaitW'(ReadPatience)) begin
      read_wait_q <= read_wait_q + 1'b1;
    end
  end

  assign hold_raise = (hold_gap_q == '0) &&
                      ((read_refused && (read_wait_q == ReadWaitW'(ReadPatience))) || ovf_refused);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q     <= '0;
      hold_gap_q <= '0;
    end else begin
      hold_q <= {hold_q[0], hold_raise};
      if (hold_raise) begin
        hold_gap_q <= HoldGapW'(HoldGap);
      end else if (hold_gap_q != '0) begin
        hold_gap_q <= hold_gap_q - 1'b1;
      end
    end
  end

  assign refill_sched_hold_start = |hold_q;

  // The next append of a side down to its visible levels, and a read past its
  // patience, go ahead of the move engine, which reads in every cycle it is
  // granted during a spill
  assign refill_deep_read_urgent = refill_deep_read_valid &&
      ((!pred_alive[read_pick_ctx] &&
        (ladder_refill_status[ctx_side[read_pick_ctx]].count < ladder_count_t'(LadderDepth - 1))) ||
       (read_wait_q == ReadWaitW'(ReadPatience)));

  // ---------------------------------------------------------------------------
  // Context controls
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int i = 0; i < NumContexts; i++) begin
      ctx_issue[i] = issue && (((free_ctx == CtxW'(i))) || (pair_wanted && (pair_ctx == CtxW'(i))));
      ctx_found_first[i] = found_first_q[i];
      ctx_found_second[i] = found_second_q[i];
      ctx_read_issue[i] = read_issue && (read_pick_ctx == CtxW'(i));
      ctx_read_return[i]  = deep_refill_read_valid_r1 && (read_ctx_q == CtxW'(i)) &&
                            (deep_refill_read_side_r1 == ctx_side[i]);
      ctx_kill[i]         = head_dead[i] || (evict && (evict_ctx == CtxW'(i))) ||
                            (dropped && (ctx_side[i] == last_seen_q.side)) ||
                            (sched_refill_clear_valid_s3 &&
                             (ctx_side[i][BookSideW-1:1] == sched_refill_clear_book_s3)) ||
                            (sched_refill_kill_valid && (ctx_side[i] == sched_refill_kill_side));
      ctx_append[i] = refill_sched_op_valid && (append_ctx_q == CtxW'(i));
      ctx_ovf_grant[i] = sched_refill_ovf_grant && (ovf_pick == CtxW'(i)) &&
                         (ovf_found || ovf_direct_taken);
      ctx_ovf_return[i] = ovf_return_valid && (ovf_return_ctx == CtxW'(i));
      ctx_restart[i] = ctx_issue[i] || ctx_kill[i];
      ctx_narrow[i] = issue && issue_pred_valid && (issue_pred == CtxW'(i)) &&
                      chain_capped[issue_side];
    end
  end

  // Anchor switch
  // A switch clears the contexts that wait on the overflow store or end on an
  // overflow level, and in the same cycle every context chained behind one of
  // them. A context left behind a cleared one would count as a second head of
  // its side until its own kill in the next cycle.
  logic [NumContexts-1:0] switch_hit;
  logic [NumContexts-1:0] switch_clear;
  logic [NumContexts-1:0] switch_behind;

  always_comb begin
    for (int i = 0; i < NumContexts; i++) begin
      switch_hit[i] = sched_refill_switch_valid && (ctx_side[i] == sched_refill_switch_side);
    end
    switch_clear = switch_hit & (ctx_ovf_wait | ctx_ovf_tail);
    for (int depth = 1; depth < MaxPerSide; depth++) begin
      switch_behind = '0;
      for (int i = 0; i < NumContexts; i++) begin
        switch_behind[i] = switch_hit[i] && pred_alive[i] && switch_clear[ctx_pred[i]];
      end
      switch_clear = switch_clear | switch_behind;
    end
  end

  for (genvar i = 0; i < NumContexts; i++) begin : g_ctx
    logic partner_of_issue;

    // The second context of a pair follows the first one of the same search
    assign partner_of_issue = pair_wanted && (pair_ctx == CtxW'(i));

    sdw_sched_refill_ctx #(
        .CtxW   (CtxW),
        .Entries(Entries)
    ) u_ctx (
        .clk(clk),
        .rst_n(rst_n),
        .refill_ctx_phase_odd(sched_refill_phase_odd),
        .refill_ctx_live_valid(live_pass.valid),
        .refill_ctx_live_side(live_pass.side),
        .refill_ctx_live_change0(live_pass.change0),
        .refill_ctx_live_change1(live_pass.change1),
        .refill_ctx_live_ovf(live_pass.ovf),
        .refill_ctx_last_valid(last_pass_q.valid),
        .refill_ctx_last_side(last_pass_q.side),
        .refill_ctx_last_change0(last_pass_q.change0),
        .refill_ctx_last_change1(last_pass_q.change1),
        .refill_ctx_last_ovf(last_pass_q.ovf),
        .refill_ctx_issue(ctx_issue[i]),
        .refill_ctx_issue_side(issue_side),
        .refill_ctx_issue_search(issue_search),
        .refill_ctx_issue_pred_valid(partner_of_issue || issue_pred_valid),
        .refill_ctx_issue_pred(partner_of_issue ? free_ctx : issue_pred),
        .refill_ctx_issue_partner_valid(!partner_of_issue && pair_wanted),
        .refill_ctx_issue_partner(pair_ctx),
        .refill_ctx_issue_ovf(issue_ovf),
        .refill_ctx_issue_bound_valid(sched_refill_side_sliding[issue_side]),
        .refill_ctx_issue_bound(bound_high_q[issue_side]),
        .refill_ctx_narrow(ctx_narrow[i]),
        .refill_ctx_found_first(ctx_found_first[i]),
        .refill_ctx_found_second(ctx_found_second[i]),
        .refill_ctx_found_num(found_num_q),
        .refill_ctx_found_exhausted(found_exhausted_q),
        .refill_ctx_found_keys(found_keys_q),
        .refill_ctx_ovf_levels(sched_refill_ovf_levels[ctx_side[i]]),
        .refill_ctx_ovf_grant(ctx_ovf_grant[i]),
        .refill_ctx_ovf_return(ctx_ovf_return[i]),
        .refill_ctx_ovf_num(sched_refill_ovf_num),
        .refill_ctx_ovf_exhausted(sched_refill_ovf_exhausted),
        .refill_ctx_ovf_level0(sched_refill_ovf_level0),
        .refill_ctx_ovf_level1(sched_refill_ovf_level1),
        .refill_ctx_read_issue(ctx_read_issue[i]),
        .refill_ctx_read_bank(read_pick_bank),
        .refill_ctx_read_return(ctx_read_return[i]),
        .refill_ctx_read_qty(deep_refill_read_qty_r1),
        .refill_ctx_read_count(deep_refill_read_count_r1),
        .refill_ctx_kill(ctx_kill[i]),
        .refill_ctx_switch_clear(switch_clear[i]),
        .refill_ctx_pred_alive(pred_alive[i]),
        .refill_ctx_append(ctx_append[i]),
        .refill_ctx_append_taken(append_taken),
        .refill_ctx_append_accepted(append_accepted),
        .ctx_refill_active(ctx_active[i]),
        .ctx_refill_searching(ctx_searching[i]),
        .ctx_refill_formed(ctx_formed[i]),
        .ctx_refill_ovf_wait(ctx_ovf_wait[i]),
        .ctx_refill_ovf_want(ctx_ovf_want[i]),
        .ctx_refill_ovf_tail(ctx_ovf_tail[i]),
        .ctx_refill_side(ctx_side[i]),
        .ctx_refill_search(ctx_search[i]),
        .ctx_refill_pred_valid(ctx_pred_valid[i]),
        .ctx_refill_pred(ctx_pred[i]),
        .ctx_refill_partner_valid(ctx_partner_valid[i]),
        .ctx_refill_partner(ctx_partner[i]),
        .ctx_refill_exhausted(ctx_exhausted[i]),
        .ctx_refill_end_key(ctx_end_key[i]),
        .ctx_refill_last_key(ctx_last_key[i]),
        .ctx_refill_cap_valid(ctx_cap_valid[i]),
        .ctx_refill_entries(ctx_entries[i]),
        .ctx_refill_covered(ctx_covered[i]),
        .ctx_refill_ready(ctx_ready[i]),
        .ctx_refill_known(ctx_known[i]),
        .ctx_refill_level0(ctx_level0[i]),
        .ctx_refill_level1(ctx_level1[i]),
        .ctx_refill_unread_valid(ctx_unread_valid[i]),
        .ctx_refill_unread_key(ctx_unread_key[i]),
        .ctx_refill_bank_unread_valid(ctx_bank_unread_valid[i]),
        .ctx_refill_bank_unread_key(ctx_bank_unread_key[i]),
        .ctx_refill_bound_valid(ctx_bound_valid[i]),
        .ctx_refill_bound_hit(ctx_bound_hit[i])
    );
  end

endmodule
