// =============================================================================
// sdw_sched.sv : level pipeline control, store locations and anchors
// =============================================================================

module sdw_sched
  import sdw_pkg::*;
  import sdw_sched_pkg::*;
#(
    parameter int unsigned NumContexts = 8,
    parameter int unsigned CtxW        = $clog2(NumContexts),
    parameter int unsigned FindTagW    = CtxW + 1
) (
    input logic clk,
    input logic rst_n,

    // Ingress and order table
    input logic         ingress_sched_start_s0,
    input book_t        ingress_sched_book_s0,
    input logic         ordtab_sched_sel_valid_s2,
    input book_t        ordtab_sched_sel_book_s2,
    input logic         ordtab_sched_valid_s3,
    input level_event_t ordtab_sched_event_s3,

    // Ladder
    output logic                              sched_ladder_sel_valid_s2,
    output book_t                             sched_ladder_sel_book_s2,
    output logic                              sched_ladder_op_valid_s3,
    output ladder_op_t                        sched_ladder_op_s3,
    output logic                              sched_ladder_commit_s3,
    input  ladder_result_t                    ladder_sched_result_s4,
    input  ladder_status_t [NumBookSides-1:0] ladder_sched_status,

    // Level store, slot A
    output logic          sched_deep_a_valid_s4,
    output logic          sched_deep_a_clear_s4,
    output book_side_t    sched_deep_a_side_s4,
    output level_change_t sched_deep_a_change_s4,
    output logic          sched_deep_a_store_s4,
    output qty_t          sched_deep_a_qty_s4,
    output count_t        sched_deep_a_count_s4,
    input  qty_t          deep_sched_a_qty_s5,
    input  count_t        deep_sched_a_count_s5,
    input  logic          deep_sched_a_wrap_s5,

    // Level store, slot B
    output logic          sched_deep_b_valid_s4,
    output book_side_t    sched_deep_b_side_s4,
    output level_change_t sched_deep_b_change_s4,
    output logic          sched_deep_b_store_s4,
    output qty_t          sched_deep_b_qty_s4,
    output count_t        sched_deep_b_count_s4,
    input  qty_t          deep_sched_b_qty_s6,
    input  count_t        deep_sched_b_count_s6,
    input  logic          deep_sched_b_wrap_s6,

    // Summary bitmap and leaf words
    input  summary_t   [NumBookSides-1:0] deep_sched_summary,
    output logic                          sched_deep_clear_valid,
    output book_side_t                    sched_deep_clear_side,
    output summary_t                      sched_deep_clear_mask,
    output logic                          sched_deep_leaf_valid,
    output book_side_t                    sched_deep_leaf_side,
    output leaf_word_t [             1:0] sched_deep_leaf_word,
    input  leaf_bits_t [             1:0] deep_sched_leaf_bits_r1,

    // Find-next
    output logic                      sched_deep_find_valid_f0,
    output logic       [FindTagW-1:0] sched_deep_find_tag_f0,
    output book_side_t                sched_deep_find_side_f0,
    output key_t                      sched_deep_find_key_f0,
    output key_t                      sched_deep_find_anchor_f0,
    output logic                      sched_deep_find_first_f0,
    input  logic                      deep_sched_find_valid_f3,
    input  logic       [FindTagW-1:0] deep_sched_find_tag_f3,
    input  logic       [         2:0] deep_sched_find_num_f3,
    input  logic                      deep_sched_find_exhausted_f3,
    input  key_t       [         3:0] deep_sched_find_keys_f3,

    // Level read
    output logic       sched_deep_read_valid,
    output book_side_t sched_deep_read_side,
    output key_t       sched_deep_read_key,
    output logic       sched_deep_read_forward,
    input  logic       deep_sched_read_grant,
    input  bank_mask_t deep_sched_read_bank_busy,
    input  logic       deep_sched_read_valid_r1,
    input  book_side_t deep_sched_read_side_r1,
    input  qty_t       deep_sched_read_qty_r1,
    input  count_t     deep_sched_read_count_r1,

    // Overflow store
    output logic                    sched_ovf_op_valid,
    output ovf_op_t                 sched_ovf_op,
    input  ovf_result_t             ovf_sched_result,
    input  logic                    ovf_sched_early_error,
    // The occupancy is read by the register block only
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [OvfIdxW:0] ovf_sched_occupancy,
    /* verilator lint_on UNUSEDSIGNAL */

    // Egress, ingress and registers
    output logic                           sched_egress_valid_s6,
    output event_done_t                    sched_egress_done_s6,
    output logic                           sched_egress_wait_push,
    output logic                           sched_egress_wait_pop,
    input  logic                           egress_sched_replay_room,
    output stale_req_t                     sched_ingress_stale,
    output logic                           sched_regs_refill,
    output logic        [       OvfIdxW:0] sched_regs_ovf_high_water,
    output logic                           sched_regs_slide,
    output book_side_t                     sched_regs_slide_side,
    output logic                           sched_regs_ovf_lost,
    output logic        [NumBookSides-1:0] sched_snap_side_busy,
    output logic        [    NumBooks-1:0] sched_ingress_block,

    // Snapshot walk, served in slots nothing else takes
    input  logic                           snap_sched_find_valid,
    input  book_side_t                     snap_sched_find_side,
    input  key_t                           snap_sched_find_key,
    output logic                           sched_snap_find_ready,
    output logic                           sched_snap_find_valid_f3,
    output logic        [             2:0] sched_snap_find_num_f3,
    output logic                           sched_snap_find_exhausted_f3,
    output key_t        [             3:0] sched_snap_find_keys_f3,
    input  logic                           snap_sched_read_valid,
    input  book_side_t                     snap_sched_read_side,
    input  key_t                           snap_sched_read_key,
    output logic                           sched_snap_read_ready,
    output logic                           sched_snap_read_valid_r1,
    output qty_t                           sched_snap_read_qty_r1,
    output count_t                         sched_snap_read_count_r1,
    input  logic                           snap_sched_ovf_valid,
    input  book_side_t                     snap_sched_ovf_side,
    input  key_t                           snap_sched_ovf_key,
    output logic                           sched_snap_ovf_ready,
    output logic                           sched_snap_ovf_valid,
    output ovf_result_t                    sched_snap_ovf_result,
    output logic        [NumBookSides-1:0] sched_snap_anchor_valid,
    output key_t        [NumBookSides-1:0] sched_snap_anchor_key
);

  // ---------------------------------------------------------------------------
  // Phase
  // ---------------------------------------------------------------------------
  logic phase_odd_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_odd_q <= 1'b0;
    end else begin
      phase_odd_q <= !phase_odd_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Shared state
  // ---------------------------------------------------------------------------
  logic         [NumBookSides-1:0]            anchor_valid_q;
  key_t         [NumBookSides-1:0]            anchor_key_q;
  key_t         [NumBookSides-1:0]            guard_low_q;
  key_t         [NumBookSides-1:0]            guard_high_q;
  level_total_t [NumBookSides-1:0]            total_q;
  logic         [NumBookSides-1:0]            ovf_nonempty;
  logic         [NumBookSides-1:0]            ovf_best_valid;
  key_t         [NumBookSides-1:0]            ovf_best_bound;
  logic         [NumBookSides-1:0][OvfIdxW:0] ovf_levels_packed;
  ovf_owner_e                                 owner_s2;
  logic                                       release_s5;
  book_side_t                                 release_side_s5;

  logic                                       switch_valid;
  book_side_t                                 switch_side;
  key_t                                       switch_key;
  key_t                                       switch_low;
  key_t                                       switch_high;
  logic         [    NumBooks-1:0]            book_stop;
  logic         [NumBookSides-1:0]            side_pending;
  logic         [NumBookSides-1:0]            side_moving;
  key_t         [NumBookSides-1:0]            slide_target;

  // Refill engine ops
  logic                                       refill_sel_valid;
  book_t                                      refill_sel_book;
  logic                                       refill_op_valid;
  ladder_op_t                                 refill_op;

  // Slide engine
  logic                                       move_start_ready;
  logic                                       move_done_valid;
  book_side_t                                 move_done_side;
  key_t                                       move_done_key;
  logic                                       move_lost_valid;
  book_t                                      move_lost_book;
  // The engine's own busy flags are covered by the running flags
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [NumBookSides-1:0]            move_side_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                       move_kill_valid;
  book_side_t                                 move_kill_side;
  // The engine reads both leaf copies in the next cycle, so no find-next
  // starts while this is high
  logic                                       refill_pause;

  // ---------------------------------------------------------------------------
  // Event history from the start
  // ---------------------------------------------------------------------------
  logic         [             2:0]            start_history_q;
  book_t        [             2:0]            start_book_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_history_q <= '0;
    end else begin
      start_history_q <= {start_history_q[1:0], ingress_sched_start_s0};
    end
  end

  always_ff @(posedge clk) begin
    if (ingress_sched_start_s0) start_book_q[0] <= ingress_sched_book_s0;
    for (int k = 1; k < 3; k++) begin
      if (start_history_q[k-1]) start_book_q[k] <= start_book_q[k-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Wait buffer
  // ---------------------------------------------------------------------------
  localparam int unsigned WaitDepth = 32;
  localparam int unsigned WaitFreeW = $clog2(WaitDepth) + 1;
  // Events that can still reach S+3 once the block is read, see the block
  localparam int unsigned WaitMargin = 4;

  logic                         wait_push_valid;
  level_event_t                 wait_push_event;
  logic                         wait_push_front;
  logic                         wait_head_valid;
  book_t                        wait_head_book;
  level_event_t                 wait_head_event;
  logic                         wait_pop;
  logic         [ NumBooks-1:0] wait_waiting;
  logic         [WaitFreeW-1:0] wait_free;

  sdw_sched_wait #(
      .Depth(WaitDepth)
  ) u_wait (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .sched_wait_push_valid  (wait_push_valid),
      .sched_wait_push_event  (wait_push_event),
      .sched_wait_push_front  (wait_push_front),
      .sched_wait_book_ready  (~book_stop),
      .sched_wait_prefer_valid(start_history_q[0]),
      .sched_wait_prefer_book (start_book_q[0]),
      .wait_sched_head_valid  (wait_head_valid),
      .wait_sched_head_book   (wait_head_book),
      .wait_sched_head_event  (wait_head_event),
      .sched_wait_pop         (wait_pop),
      .wait_sched_book_waiting(wait_waiting),
      .wait_sched_free        (wait_free)
  );

  // ---------------------------------------------------------------------------
  // Start slot held for the refill
  // ---------------------------------------------------------------------------
  // A held start slot carries no event from S+3 on, so neither a new start in
  // its even cycle nor a replay taken two cycles later may fill it
  logic       refill_hold_start;
  logic [1:0] hold_even_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_even_q <= '0;
    end else begin
      hold_even_q <= {hold_even_q[0], refill_hold_start && !phase_odd_q};
    end
  end

  // ---------------------------------------------------------------------------
  // Appends that may set the top
  // ---------------------------------------------------------------------------
  // An append into an empty ladder sets the top, and its slide may switch the
  // anchor after the event of its book in S+2 was placed. That event is
  // pushed into the wait buffer in S+3 and placed again when it replays, and
  // no head of the book is taken in the append's cycle.
  book_side_t append_side;
  logic       append_top;
  logic       append_stop_q;
  book_t      append_book_q;

  assign append_side = book_side(refill_op.book, refill_op.side);
  assign append_top = !phase_odd_q && refill_op_valid && (refill_op.kind == LadAppend) &&
                      (ladder_sched_status[append_side].count == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      append_stop_q <= 1'b0;
    end else begin
      append_stop_q <= append_top && ordtab_sched_sel_valid_s2 &&
                       (ordtab_sched_sel_book_s2 == refill_op.book);
    end
  end

  always_ff @(posedge clk) begin
    if (append_top) append_book_q <= refill_op.book;
  end


  // ---------------------------------------------------------------------------
  // Replay, S+2
  // ---------------------------------------------------------------------------
  // A ready book's oldest event passes in an odd ladder cycle that no started
  // event takes, or in the cycle of a started event of its own book, which
  // then waits behind it. In that second case a pass of the book in S+4 could
  // stop the book again, and the replay and the started event would then
  // both need the buffer's one push, so the head is left for later. A book
  // whose ladder runs low is held at ingress, and its waiting events are held
  // the same way, because a slide's end can release a run of them faster than
  // the refill appends.
  logic         valid_s4;
  logic         commit_s4;
  event_t       ev_s4;
  logic         replay_valid_q;
  level_event_t replay_event_q;
  logic         replay_slot;
  logic         sel_valid_s2;
  book_t        sel_book_s2;

  logic [NumBooks-1:0] low_q;

  assign replay_slot = !ordtab_sched_sel_valid_s2 ||
                       ((ordtab_sched_sel_book_s2 == wait_head_book) &&
                        !(valid_s4 && commit_s4 && (ev_s4.book == wait_head_book))) &&
                       !(append_top && (refill_op.book == wait_head_book));
  assign wait_pop = !phase_odd_q && wait_head_valid && !book_stop[wait_head_book] && replay_slot &&
                    !low_q[wait_head_book] && !hold_even_q[1] && egress_sched_replay_room;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_valid_q <= 1'b0;
    end else begin
      replay_valid_q <= wait_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (wait_pop) replay_event_q <= wait_head_event;
  end

  assign sel_valid_s2 = ordtab_sched_sel_valid_s2 || wait_pop;
  assign sel_book_s2  = ordtab_sched_sel_valid_s2 ? ordtab_sched_sel_book_s2 : wait_head_book;

  // ---------------------------------------------------------------------------
  // Stop, S+3
  // ---------------------------------------------------------------------------
  // A replay that meets a new stop of its book goes back to the front. A
  // started event of a stopped book, or of a book with waiting events or a
  // replay in this cycle, joins the back.
  logic         new_stop_s3;
  logic         replay_stop_s3;
  logic         event_pass_s3;
  level_event_t event_s3;
  logic         valid_s5;
  logic         ovf_b_s5;
  event_done_t  done_s5;

  assign new_stop_s3 = ordtab_sched_valid_s3 &&
                       (replay_valid_q || book_stop[ordtab_sched_event_s3.ev.book] ||
                        wait_waiting[ordtab_sched_event_s3.ev.book] ||
                        (append_stop_q && (append_book_q == ordtab_sched_event_s3.ev.book)));
  assign replay_stop_s3 = replay_valid_q && book_stop[replay_event_q.ev.book];
  assign event_pass_s3 = (replay_valid_q && !replay_stop_s3) ||
                         (ordtab_sched_valid_s3 && !new_stop_s3);
  assign event_s3 = replay_valid_q ? replay_event_q : ordtab_sched_event_s3;

  assign wait_push_valid = new_stop_s3 || replay_stop_s3;

  // A waiting event gives its record beats back and takes them again when
  // it is replayed
  assign sched_egress_wait_push = wait_push_valid;
  assign sched_egress_wait_pop  = wait_pop;
  assign wait_push_front = replay_stop_s3;
  assign wait_push_event = replay_stop_s3 ? replay_event_q : ordtab_sched_event_s3;

  // ---------------------------------------------------------------------------
  // Refill engine
  // ---------------------------------------------------------------------------
  logic                          event_commit_s3;
  logic                          event_clear_s3;
  book_side_t                    event_side_s3;
  logic                          ovf_pick0_s3;
  logic                          ovf_pick1_s3;
  logic                          refill_find_valid;
  logic       [        CtxW-1:0] refill_find_tag;
  book_side_t                    refill_find_side;
  key_t                          refill_find_key;
  key_t                          refill_find_anchor;
  logic                          refill_read_valid;
  book_side_t                    refill_read_side;
  key_t                          refill_read_key;
  logic                          refill_read_forward;
  logic                          refill_read_urgent;
  logic                          slide_read_valid;
  logic                          slide_read_r1;
  logic                          snap_read_r1;
  logic                          refill_found_valid;
  // The engine makes no find-next request
  /* verilator lint_off UNUSEDSIGNAL */
  logic                          slide_found_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          refill_ovf_valid;
  book_side_t                    refill_ovf_side;
  key_t                          refill_ovf_key;
  logic                          refill_ovf_urgent;
  logic                          refill_ovf_grant;
  logic                          ovf0_s3;
  logic                          ovf1_s3;
  logic       [NumBookSides-1:0] side_settling;
  logic       [NumBookSides-1:0] done_last_q;

  // A side searches again only once the anchor register holds the engine's
  // switch, which it takes at the end of the engine's last cycle
  always_comb begin
    side_settling = done_last_q;
    if (move_done_valid) side_settling[move_done_side] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_last_q <= '0;
    end else begin
      done_last_q <= '0;
      if (move_done_valid) done_last_q[move_done_side] <= 1'b1;
    end
  end

  // The refill is told of one anchor switch per cycle. A fast switch and an
  // engine's switch can meet, and the later one is told from a mask.
  logic       [NumBookSides-1:0] tell_wait_q;
  logic                          tell_valid;
  book_side_t                    tell_side;
  logic                          tell_wait_found;
  book_side_t                    tell_wait_side;

  always_comb begin
    tell_wait_found = 1'b0;
    tell_wait_side  = '0;
    for (int s = NumBookSides - 1; s >= 0; s--) begin
      if (tell_wait_q[s]) begin
        tell_wait_found = 1'b1;
        tell_wait_side  = book_side_t'(s);
      end
    end
    tell_valid = move_done_valid || switch_valid || tell_wait_found;
    tell_side  = move_done_valid ? move_done_side : (switch_valid ? switch_side : tell_wait_side);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tell_wait_q <= '0;
    end else begin
      for (int s = 0; s < NumBookSides; s++) begin
        if (tell_valid && (tell_side == book_side_t'(s))) tell_wait_q[s] <= 1'b0;
        if (switch_valid && move_done_valid && (switch_side == book_side_t'(s))) begin
          tell_wait_q[s] <= 1'b1;
        end
      end
    end
  end

  sdw_sched_refill #(
      .NumContexts(NumContexts),
      .CtxW       (CtxW)
  ) u_refill (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .sched_refill_phase_odd       (phase_odd_q),
      .sched_refill_event_valid_s3  (event_pass_s3 && !event_clear_s3),
      .sched_refill_event_commit_s3 (event_commit_s3),
      .sched_refill_event_side_s3   (event_side_s3),
      .sched_refill_change0_s3      (event_s3.change0),
      .sched_refill_change1_s3      (event_s3.change1),
      .sched_refill_ovf_s3          ({ovf_pick1_s3, ovf_pick0_s3}),
      .sched_refill_clear_valid_s3  (event_pass_s3 && event_clear_s3),
      .sched_refill_clear_book_s3   (event_s3.ev.book),
      .sched_refill_pause           (refill_pause),
      .sched_refill_side_block      (side_settling),
      .sched_refill_side_sliding    (side_pending | side_moving),
      .sched_refill_plan_key        (slide_target),
      .sched_refill_kill_valid      (move_kill_valid),
      .sched_refill_kill_side       (move_kill_side),
      .sched_refill_ovf_levels      (ovf_nonempty),
      .sched_refill_switch_valid    (tell_valid),
      .sched_refill_switch_side     (tell_side),
      .ladder_refill_status         (ladder_sched_status),
      .sched_refill_anchor_key      (anchor_key_q),
      .refill_deep_find_valid_f0    (refill_find_valid),
      .refill_deep_find_tag_f0      (refill_find_tag),
      .refill_deep_find_side_f0     (refill_find_side),
      .refill_deep_find_key_f0      (refill_find_key),
      .refill_deep_find_anchor_f0   (refill_find_anchor),
      .deep_refill_find_valid_f3    (refill_found_valid),
      .deep_refill_find_tag_f3      (deep_sched_find_tag_f3[CtxW-1:0]),
      .deep_refill_find_num_f3      (deep_sched_find_num_f3),
      .deep_refill_find_exhausted_f3(deep_sched_find_exhausted_f3),
      .deep_refill_find_keys_f3     (deep_sched_find_keys_f3),
      .refill_ovf_find_valid        (refill_ovf_valid),
      .refill_ovf_find_side         (refill_ovf_side),
      .refill_ovf_find_key          (refill_ovf_key),
      .refill_ovf_find_urgent       (refill_ovf_urgent),
      .sched_refill_ovf_grant       (refill_ovf_grant),
      .sched_refill_ovf_valid       (ovf_sched_result.valid && (owner_s2 == OwnRefill)),
      .sched_refill_ovf_num         (ovf_sched_result.num_levels),
      .sched_refill_ovf_exhausted   (ovf_sched_result.exhausted),
      .sched_refill_ovf_level0      (ovf_sched_result.level0),
      .sched_refill_ovf_level1      (ovf_sched_result.level1),
      .refill_deep_read_valid       (refill_read_valid),
      .refill_deep_read_side        (refill_read_side),
      .refill_deep_read_key         (refill_read_key),
      .refill_deep_read_forward     (refill_read_forward),
      .refill_deep_read_urgent      (refill_read_urgent),
      .deep_refill_read_grant       (deep_sched_read_grant && !slide_read_valid),
      .deep_refill_read_bank_busy   (deep_sched_read_bank_busy),
      .deep_refill_read_valid_r1    (deep_sched_read_valid_r1 && !slide_read_r1 && !snap_read_r1),
      .deep_refill_read_side_r1     (deep_sched_read_side_r1),
      .deep_refill_read_qty_r1      (deep_sched_read_qty_r1),
      .deep_refill_read_count_r1    (deep_sched_read_count_r1),
      .refill_sched_sel_valid       (refill_sel_valid),
      .refill_sched_sel_book        (refill_sel_book),
      .refill_sched_op_valid        (refill_op_valid),
      .refill_sched_op              (refill_op),
      .refill_regs_search           (sched_regs_refill),
      .refill_sched_hold_start      (refill_hold_start)
  );

  // ---------------------------------------------------------------------------
  // Ladder select
  // ---------------------------------------------------------------------------
  assign sched_ladder_sel_valid_s2 = phase_odd_q ? refill_sel_valid : sel_valid_s2;
  assign sched_ladder_sel_book_s2  = phase_odd_q ? refill_sel_book : sel_book_s2;

  // ---------------------------------------------------------------------------
  // Store location, S+3
  // ---------------------------------------------------------------------------
  event_t                    ev_s3;
  logic                      stale_book_s3;
  logic                      anchor_valid_s3;
  key_t                      anchor_s3;
  store_loc_e                loc0_s3;
  store_loc_e                loc1_s3;
  logic                      wrap_next_s3;
  logic       [NumBooks-1:0] stale_q;
  epoch_t     [NumBooks-1:0] book_epoch_q;

  assign ev_s3 = event_s3.ev;
  assign event_clear_s3 = ev_s3.event_type == EvClear;
  assign event_side_s3 = book_side(ev_s3.book, event_s3.side);
  // An error found in S+5 of the previous event of the book drops this event
  // in the same cycle, because the flag is only set at the end of it.
  assign stale_book_s3 = stale_q[ev_s3.book] || wrap_next_s3;

  sdw_sched_locate u_locate (
      .sched_locate_anchor_valid_s3(anchor_valid_s3),
      .sched_locate_anchor_s3      (anchor_s3),
      .sched_locate_key_s3         ({event_s3.change1.key, event_s3.change0.key}),
      .locate_sched_loc0_s3        (loc0_s3),
      .locate_sched_loc1_s3        (loc1_s3)
  );

  assign event_commit_s3 = event_clear_s3 || (!ev_s3.drop && !stale_book_s3);

  // ---------------------------------------------------------------------------
  // Ladder pass
  // ---------------------------------------------------------------------------
  always_comb begin
    sched_ladder_op_valid_s3 = 1'b0;
    sched_ladder_op_s3       = refill_op;
    sched_ladder_commit_s3   = 1'b1;
    if (phase_odd_q) begin
      sched_ladder_op_valid_s3   = event_pass_s3;
      sched_ladder_op_s3         = '0;
      sched_ladder_op_s3.kind    = event_clear_s3 ? LadClear : LadEvent;
      sched_ladder_op_s3.book    = ev_s3.book;
      sched_ladder_op_s3.side    = event_s3.side;
      sched_ladder_op_s3.change0 = event_s3.change0;
      sched_ladder_op_s3.change1 = event_s3.change1;
      sched_ladder_commit_s3     = event_commit_s3;
    end else begin
      sched_ladder_op_valid_s3 = refill_op_valid;
    end
  end

  // ---------------------------------------------------------------------------
  // Overflow changes of the event, S+3 and S+4
  // ---------------------------------------------------------------------------
  // The first change deeper than the window goes out in S+3, so its result
  // is back in S+5 with the slot A read. Only a modify with both changes
  // there needs the S+4 slot, and its record takes the late path.
  logic          ovf_event_s3;
  logic          ovf_clear_s3;
  logic          ovf_first1_s3;
  level_change_t ovf_change_s3;

  // A drop by a wrap found in S+5 settles late in the cycle, so it only
  // gates the overflow request and never picks the port's owner or fields
  assign ovf_pick0_s3 = event_pass_s3 && !event_clear_s3 &&
                        event_s3.change0.valid && (loc0_s3 == LocOvf);
  assign ovf_pick1_s3 = event_pass_s3 && !event_clear_s3 &&
                        event_s3.change1.valid && (loc1_s3 == LocOvf);
  assign ovf0_s3 = ovf_pick0_s3 && event_commit_s3;
  assign ovf1_s3 = ovf_pick1_s3 && event_commit_s3;
  assign ovf_event_s3 = ovf_pick0_s3 || ovf_pick1_s3;
  assign ovf_clear_s3 = event_pass_s3 && event_clear_s3;
  assign ovf_first1_s3 = !ovf0_s3;
  assign ovf_change_s3 = ovf_pick0_s3 ? event_s3.change0 : event_s3.change1;

  // ---------------------------------------------------------------------------
  // Event record, S+3 to S+4
  // ---------------------------------------------------------------------------
  // An event that an earlier unit dropped is still one of a stale book, so
  // its own error gives way as well
  event_t        ev_next_s3;
  logic          side_s4;
  logic          clear_s4;
  level_change_t change0_s4;
  level_change_t change1_s4;
  store_loc_e    loc0_s4;
  store_loc_e    loc1_s4;
  logic          ovf_a_s4;
  logic          ovf_b_s4;
  logic          ovf_first1_s4;

  always_comb begin
    ev_next_s3 = ev_s3;
    if (!event_clear_s3 && stale_book_s3) begin
      ev_next_s3.drop  = 1'b1;
      ev_next_s3.stale = 1'b1;
      ev_next_s3.error = ErrNone;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
    end else begin
      valid_s4 <= event_pass_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (event_pass_s3) begin
      ev_s4 <= ev_next_s3;
      side_s4 <= event_s3.side;
      commit_s4 <= event_commit_s3;
      clear_s4 <= event_clear_s3;
      change0_s4 <= event_s3.change0;
      change1_s4 <= event_s3.change1;
      change0_s4.valid <= event_s3.change0.valid && event_commit_s3 && !event_clear_s3;
      change1_s4.valid <= event_s3.change1.valid && event_commit_s3 && !event_clear_s3;
      loc0_s4 <= loc0_s3;
      loc1_s4 <= loc1_s3;
      ovf_a_s4 <= ovf0_s3 || ovf1_s3;
      ovf_b_s4 <= ovf0_s3 && ovf1_s3;
      ovf_first1_s4 <= ovf_first1_s3;
    end
  end

  // ---------------------------------------------------------------------------
  // Store slots, S+4
  // ---------------------------------------------------------------------------
  ladder_result_t result_s4;
  logic           deep0_s4;
  logic           deep1_s4;
  logic           store0_s4;
  logic           store1_s4;
  logic           swap_s4;
  book_side_t     side_bs_s4;
  logic           wrap_ladder_s4;
  logic           event_b_s4;

  assign result_s4 = ladder_sched_result_s4;
  assign side_bs_s4 = book_side(ev_s4.book, side_s4);
  assign deep0_s4 = change0_s4.valid && (loc0_s4 == LocDeep);
  assign deep1_s4 = change1_s4.valid && (loc1_s4 == LocDeep);
  assign store0_s4 = deep0_s4 && !result_s4.change0.in_ladder;
  assign store1_s4 = deep1_s4 && !result_s4.change1.in_ladder;

  // A change that needs a store read takes slot A, so its value is ready for
  // the record in S+5. When both do, the insertion of the modify goes first:
  // it is the only one that can wrap, and a wrap seen in S+5 still drops the
  // next event of the book.
  assign swap_s4 = deep1_s4 && (store1_s4 || !deep0_s4);
  assign wrap_ladder_s4 = (change0_s4.valid && result_s4.change0.in_ladder &&
                           result_s4.change0.qty_wrap) ||
                          (change1_s4.valid && result_s4.change1.in_ladder &&
                           result_s4.change1.qty_wrap);
  assign event_b_s4 = valid_s4 && !clear_s4 && (swap_s4 ? deep0_s4 : deep1_s4);

  logic       move_write_valid;
  book_side_t move_write_side;
  key_t       move_write_key;
  qty_t       move_write_qty;
  count_t     move_write_count;
  logic       move_write_take;

  sdw_sched_slots u_slots (
      .sched_slots_phase_odd  (phase_odd_q),
      .sched_slots_valid_s4   (valid_s4),
      .sched_slots_clear_s4   (clear_s4),
      .sched_slots_side_s4    (side_bs_s4),
      .sched_slots_change0_s4 (change0_s4),
      .sched_slots_change1_s4 (change1_s4),
      .ladder_slots_change0_s4(result_s4.change0),
      .ladder_slots_change1_s4(result_s4.change1),
      .sched_slots_swap_s4    (swap_s4),
      .sched_slots_deep0_s4   (deep0_s4),
      .sched_slots_deep1_s4   (deep1_s4),
      .sched_slots_store0_s4  (store0_s4),
      .sched_slots_store1_s4  (store1_s4),
      .sched_slots_event_b_s4 (event_b_s4),
      .move_slots_write_valid (move_write_valid),
      .move_slots_write_side  (move_write_side),
      .move_slots_write_key   (move_write_key),
      .move_slots_write_qty   (move_write_qty),
      .move_slots_write_count (move_write_count),
      .slots_move_write_take  (move_write_take),
      .sched_deep_a_valid_s4  (sched_deep_a_valid_s4),
      .sched_deep_a_clear_s4  (sched_deep_a_clear_s4),
      .sched_deep_a_side_s4   (sched_deep_a_side_s4),
      .sched_deep_a_change_s4 (sched_deep_a_change_s4),
      .sched_deep_a_store_s4  (sched_deep_a_store_s4),
      .sched_deep_a_qty_s4    (sched_deep_a_qty_s4),
      .sched_deep_a_count_s4  (sched_deep_a_count_s4),
      .sched_deep_b_valid_s4  (sched_deep_b_valid_s4),
      .sched_deep_b_side_s4   (sched_deep_b_side_s4),
      .sched_deep_b_change_s4 (sched_deep_b_change_s4),
      .sched_deep_b_store_s4  (sched_deep_b_store_s4),
      .sched_deep_b_qty_s4    (sched_deep_b_qty_s4),
      .sched_deep_b_count_s4  (sched_deep_b_count_s4)
  );

  // ---------------------------------------------------------------------------
  // Event record, S+4 to S+5
  // ---------------------------------------------------------------------------
  event_done_t       done_next_s4;
  logic              swap_s5;
  logic              store_a_s5;
  logic              store_b_s5;
  logic              commit_s5;
  logic              clear_s5;
  book_side_t        side_bs_s5;
  logic        [1:0] dcount0_s5;
  logic        [1:0] dcount1_s5;
  logic              in0_s5;
  logic              in1_s5;
  logic              ovf_a_s5;
  logic              ovf_first1_s5;
  logic        [1:0] create_s5;
  key_t        [1:0] create_key_s5;
  logic        [1:0] create_s6;
  key_t        [1:0] create_key_s6;
  book_side_t        create_side_s6;

  always_comb begin
    done_next_s4 = '0;
    done_next_s4.ev = ev_s4;
    done_next_s4.side = side_s4;
    done_next_s4.bid_top = result_s4.bid_top;
    done_next_s4.ask_top = result_s4.ask_top;
    done_next_s4.change0 = '{
        valid: change0_s4.valid,
        key: change0_s4.key,
        qty: result_s4.change0.qty,
        count: result_s4.change0.count
    };
    done_next_s4.change1 = '{
        valid: change1_s4.valid,
        key: change1_s4.key,
        qty: result_s4.change1.qty,
        count: result_s4.change1.count
    };
    if (wrap_ladder_s4) begin
      done_next_s4.ev.stale = 1'b1;
      done_next_s4.ev.error = ErrQtyOvf;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s5 <= 1'b0;
    end else begin
      valid_s5 <= valid_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s4) begin
      done_s5       <= done_next_s4;
      swap_s5       <= swap_s4;
      store_a_s5    <= sched_deep_a_valid_s4 && !clear_s4 && sched_deep_a_store_s4;
      store_b_s5    <= event_b_s4 && sched_deep_b_store_s4;
      commit_s5     <= commit_s4;
      clear_s5      <= clear_s4;
      side_bs_s5    <= side_bs_s4;
      dcount0_s5    <= change0_s4.dcount;
      dcount1_s5    <= change1_s4.dcount;
      in0_s5        <= result_s4.change0.in_ladder;
      in1_s5        <= result_s4.change1.in_ladder;
      ovf_a_s5      <= ovf_a_s4;
      ovf_b_s5      <= ovf_b_s4;
      ovf_first1_s5 <= ovf_first1_s4;
      create_key_s5 <= {change1_s4.key, change0_s4.key};
    end
    if (valid_s5) begin
      create_key_s6  <= create_key_s5;
      create_side_s6 <= side_bs_s5;
    end
  end

  // Level store changes that may create a level, kept for the slide decision
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      create_s5 <= '0;
      create_s6 <= '0;
    end else begin
      create_s5 <= {
        valid_s4 && deep1_s4 && (change1_s4.dcount == 2'b01),
        valid_s4 && deep0_s4 && (change0_s4.dcount == 2'b01)
      };
      create_s6 <= valid_s5 ? create_s5 : 2'b00;
    end
  end

  // ---------------------------------------------------------------------------
  // Overflow port
  // ---------------------------------------------------------------------------
  logic        move_ovf_valid;
  ovf_op_t     move_ovf_op;
  logic        move_ovf_ready;
  ovf_result_t ovf_result;

  sdw_sched_overflow u_overflow (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .sched_overflow_event_s3  (ovf_event_s3),
      .sched_overflow_commit_s3 (event_commit_s3),
      .sched_overflow_clear_s3  (ovf_clear_s3),
      .sched_overflow_side_s3   (event_side_s3),
      .sched_overflow_change_s3 (ovf_change_s3),
      .sched_overflow_second_s4 (valid_s4 && ovf_b_s4),
      .sched_overflow_side_s4   (side_bs_s4),
      .sched_overflow_change_s4 (change1_s4),
      .move_overflow_valid      (move_ovf_valid),
      .move_overflow_op         (move_ovf_op),
      .overflow_move_ready      (move_ovf_ready),
      .refill_overflow_valid    (refill_ovf_valid),
      .refill_overflow_side     (refill_ovf_side),
      .refill_overflow_key      (refill_ovf_key),
      .refill_overflow_urgent   (refill_ovf_urgent),
      .overflow_refill_grant    (refill_ovf_grant),
      .snap_sched_ovf_valid     (snap_sched_ovf_valid),
      .snap_sched_ovf_side      (snap_sched_ovf_side),
      .snap_sched_ovf_key       (snap_sched_ovf_key),
      .sched_snap_ovf_ready     (sched_snap_ovf_ready),
      .sched_snap_ovf_valid     (sched_snap_ovf_valid),
      .sched_snap_ovf_result    (sched_snap_ovf_result),
      .sched_ovf_op_valid       (sched_ovf_op_valid),
      .sched_ovf_op             (sched_ovf_op),
      .ovf_sched_result         (ovf_sched_result),
      .overflow_sched_owner_s2  (owner_s2),
      .overflow_sched_levels    (ovf_levels_packed),
      .overflow_sched_nonempty  (ovf_nonempty),
      .overflow_sched_best_valid(ovf_best_valid),
      .overflow_sched_best_bound(ovf_best_bound)
  );

  assign ovf_result = ovf_sched_result;

  // ---------------------------------------------------------------------------
  // Store results, S+5 and S+6
  // ---------------------------------------------------------------------------
  event_done_t       done_fill_s5;
  logic              wrap_a_s5;
  logic              ovf_here_s5;
  logic              ovf_err_s5;
  logic              valid_s6;
  book_t             book_s6;
  epoch_t            epoch_s6;
  logic              swap_s6;
  logic              store_b_s6;
  logic              in1_s6;
  logic        [1:0] dcount0_s6;
  logic        [1:0] dcount1_s6;
  book_side_t        side_bs_s6;
  event_done_t       done_fill_s6;
  logic              wrap_b_s6;
  logic              ovf_here_s6;
  logic              ovf_err_s6;
  logic              late_s5;

  sdw_sched_result u_result (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .sched_result_valid_s5     (valid_s5),
      .sched_result_done_s5      (done_s5),
      .sched_result_swap_s5      (swap_s5),
      .sched_result_store_a_s5   (store_a_s5),
      .sched_result_store_b_s5   (store_b_s5),
      .sched_result_ovf_a_s5     (ovf_a_s5),
      .sched_result_ovf_b_s5     (ovf_b_s5),
      .sched_result_ovf_first1_s5(ovf_first1_s5),
      .sched_result_in0_s5       (in0_s5),
      .sched_result_in1_s5       (in1_s5),
      .sched_result_dcount0_s5   (dcount0_s5),
      .sched_result_dcount1_s5   (dcount1_s5),
      .sched_result_side_s5      (side_bs_s5),
      .overflow_result_owner_s2  (owner_s2),
      .ovf_sched_result          (ovf_result),
      .deep_sched_a_qty_s5       (deep_sched_a_qty_s5),
      .deep_sched_a_count_s5     (deep_sched_a_count_s5),
      .deep_sched_a_wrap_s5      (deep_sched_a_wrap_s5),
      .deep_sched_b_qty_s6       (deep_sched_b_qty_s6),
      .deep_sched_b_count_s6     (deep_sched_b_count_s6),
      .deep_sched_b_wrap_s6      (deep_sched_b_wrap_s6),
      .result_sched_wrap_a_s5    (wrap_a_s5),
      .result_sched_ovf_here_s5  (ovf_here_s5),
      .result_sched_ovf_err_s5   (ovf_err_s5),
      .result_sched_late_s5      (late_s5),
      .result_sched_fill_s5      (done_fill_s5),
      .result_sched_valid_s6     (valid_s6),
      .result_sched_swap_s6      (swap_s6),
      .result_sched_store_b_s6   (store_b_s6),
      .result_sched_in1_s6       (in1_s6),
      .result_sched_dcount0_s6   (dcount0_s6),
      .result_sched_dcount1_s6   (dcount1_s6),
      .result_sched_side_s6      (side_bs_s6),
      .result_sched_wrap_b_s6    (wrap_b_s6),
      .result_sched_ovf_here_s6  (ovf_here_s6),
      .result_sched_ovf_err_s6   (ovf_err_s6),
      .result_sched_fill_s6      (done_fill_s6),
      .result_sched_book_s6      (book_s6),
      .result_sched_epoch_s6     (epoch_s6)
  );

  // The second overflow change of a modify returns in S+6, so its error is
  // taken from the store's early flag
  assign wrap_next_s3 = valid_s5 && (wrap_a_s5 || ovf_err_s5 || (ovf_b_s5 && ovf_sched_early_error)) &&
                        (done_s5.ev.book == ev_s3.book) &&
                        (done_s5.ev.epoch == book_epoch_q[ev_s3.book]);

  // ---------------------------------------------------------------------------
  // Record output
  // ---------------------------------------------------------------------------
  // A record is complete in S+5, or in S+6 when it waits for slot B or the
  // second overflow change. Starts are two cycles apart, so the two never
  // meet, and the record is registered once more on its way to egress.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_egress_valid_s6 <= 1'b0;
    end else begin
      sched_egress_valid_s6 <= valid_s6 || (valid_s5 && !late_s5);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s6 || (valid_s5 && !late_s5)) begin
      sched_egress_done_s6 <= valid_s6 ? done_fill_s6 : done_fill_s5;
    end
  end

  // ---------------------------------------------------------------------------
  // Overflow high water over event records
  // ---------------------------------------------------------------------------
  // The side counts are taken in the cycle the record is queued. Both
  // overflow changes of the event have returned by then, and no engine op of
  // its slide, which starts no earlier than S+5 and returns no earlier than
  // S+7, has.
  logic record_clear;

  assign record_clear = sched_egress_done_s6.ev.event_type == EvClear;

  sdw_sched_ovf_level u_ovf_level (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .sched_ovf_level_record_valid(sched_egress_valid_s6),
      .sched_ovf_level_record_book (sched_egress_done_s6.ev.book),
      .sched_ovf_level_record_clear(record_clear),
      .sched_ovf_level_side_levels (ovf_levels_packed),
      .ovf_level_regs_high_water   (sched_regs_ovf_high_water)
  );

  // ---------------------------------------------------------------------------
  // Level totals
  // ---------------------------------------------------------------------------
  sdw_sched_total u_total (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .sched_total_valid_s4       (valid_s4),
      .sched_total_commit_s4      (commit_s4),
      .sched_total_clear_s4       (clear_s4),
      .sched_total_side_s4        (side_bs_s4),
      .sched_total_change_valid_s4({change1_s4.valid, change0_s4.valid}),
      .ladder_total_change0_s4    (result_s4.change0),
      .ladder_total_change1_s4    (result_s4.change1),
      .sched_total_valid_s5       (valid_s5),
      .sched_total_store_a_s5     (store_a_s5),
      .sched_total_swap_s5        (swap_s5),
      .sched_total_dcount0_s5     (dcount0_s5),
      .sched_total_dcount1_s5     (dcount1_s5),
      .deep_total_a_count_s5      (deep_sched_a_count_s5),
      .sched_total_ovf_here_s5    (ovf_here_s5),
      .sched_total_ovf_first1_s5  (ovf_first1_s5),
      .sched_total_in0_s5         (in0_s5),
      .sched_total_in1_s5         (in1_s5),
      .sched_total_side_s5        (side_bs_s5),
      .sched_total_commit_s5      (commit_s5),
      .sched_total_clear_s5       (clear_s5),
      .sched_total_late_s5        (late_s5),
      .sched_total_valid_s6       (valid_s6),
      .sched_total_store_b_s6     (store_b_s6),
      .sched_total_swap_s6        (swap_s6),
      .sched_total_dcount0_s6     (dcount0_s6),
      .sched_total_dcount1_s6     (dcount1_s6),
      .deep_total_b_count_s6      (deep_sched_b_count_s6),
      .sched_total_ovf_here_s6    (ovf_here_s6),
      .sched_total_in1_s6         (in1_s6),
      .sched_total_side_s6        (side_bs_s6),
      .ovf_total_result           (ovf_result),
      .sched_total_anchor_valid   (anchor_valid_q),
      .total_sched_levels         (total_q),
      .total_sched_release_s5     (release_s5),
      .total_sched_release_side_s5(release_side_s5)
  );

  // ---------------------------------------------------------------------------
  // Stale flags and requests
  // ---------------------------------------------------------------------------
  // Errors are raised from S+4 to S+6, and by a slide that lost a level. A
  // slide's book is stopped, so a clear behind its trigger has not passed
  // and the scheduler's epoch of the book is still the trigger's.
  logic                raise_ladder_s4;
  logic                raise_a_s5;
  logic                raise_b_s6;
  logic [NumBooks-1:0] lost_books;

  assign raise_ladder_s4 = valid_s4 && wrap_ladder_s4;
  assign raise_a_s5      = valid_s5 && (wrap_a_s5 || ovf_err_s5);
  assign raise_b_s6      = wrap_b_s6 || ovf_err_s6;

  always_comb begin
    lost_books = '0;
    if (move_lost_valid) lost_books[move_lost_book] = 1'b1;
  end

  // The slide raises ERR_OVF_FULL itself, because its trigger's record has left
  assign sched_regs_ovf_lost = move_lost_valid;

  sdw_sched_stale u_stale (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .sched_stale_raise_s4   (raise_ladder_s4),
      .sched_stale_book_s4    (ev_s4.book),
      .sched_stale_epoch_s4   (ev_s4.epoch),
      .sched_stale_raise_s5   (raise_a_s5),
      .sched_stale_book_s5    (done_s5.ev.book),
      .sched_stale_epoch_s5   (done_s5.ev.epoch),
      .sched_stale_raise_s6   (raise_b_s6),
      .sched_stale_book_s6    (book_s6),
      .sched_stale_epoch_s6   (epoch_s6),
      .sched_stale_lost_books (lost_books),
      .sched_stale_clear_valid(event_pass_s3 && event_clear_s3),
      .sched_stale_clear_book (ev_s3.book),
      .sched_stale_clear_epoch(ev_s3.epoch),
      .stale_sched_flags      (stale_q),
      .stale_sched_epoch      (book_epoch_q),
      .sched_ingress_stale    (sched_ingress_stale)
  );

  // ---------------------------------------------------------------------------
  // Slide decision
  // ---------------------------------------------------------------------------
  localparam int unsigned NumFlight = 6;

  logic       [NumFlight-1:0] flight_valid;
  book_side_t [NumFlight-1:0] flight_side;
  key_t       [NumFlight-1:0] flight_key;

  assign flight_valid = {
    create_s6,
    valid_s5 ? create_s5 : 2'b00,
    valid_s4 && deep1_s4 && (change1_s4.dcount == 2'b01),
    valid_s4 && deep0_s4 && (change0_s4.dcount == 2'b01)
  };
  assign flight_side = {
    create_side_s6, create_side_s6, side_bs_s5, side_bs_s5, side_bs_s4, side_bs_s4
  };
  assign flight_key = {create_key_s6, create_key_s5, change1_s4.key, change0_s4.key};

  logic       move_start_valid;
  book_side_t move_start_side;
  key_t       move_start_anchor;
  key_t       move_start_target;
  logic       move_start_write_valid;
  key_t       move_start_write_key;
  qty_t       move_start_write_qty;
  count_t     move_start_write_count;

  sdw_sched_slide #(
      .NumFlight(NumFlight)
  ) u_slide (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .ladder_slide_result_s4      (result_s4),
      .sched_slide_event_valid_s4  (valid_s4 && commit_s4 && !clear_s4),
      .sched_slide_change0_s4      (change0_s4),
      .sched_slide_change1_s4      (change1_s4),
      .sched_slide_loc0_s4         (loc0_s4),
      .sched_slide_loc1_s4         (loc1_s4),
      .sched_slide_flight_valid    (flight_valid),
      .sched_slide_flight_side     (flight_side),
      .sched_slide_flight_key      (flight_key),
      .anchor_slide_valid          (anchor_valid_q),
      .anchor_slide_key            (anchor_key_q),
      .anchor_slide_guard_low      (guard_low_q),
      .anchor_slide_guard_high     (guard_high_q),
      .deep_slide_summary          (deep_sched_summary),
      .overflow_slide_best_valid   (ovf_best_valid),
      .overflow_slide_best_bound   (ovf_best_bound),
      .slide_sched_switch_valid    (switch_valid),
      .slide_sched_switch_side     (switch_side),
      .slide_sched_switch_key      (switch_key),
      .slide_sched_switch_low      (switch_low),
      .slide_sched_switch_high     (switch_high),
      .sched_move_start_valid      (move_start_valid),
      .sched_move_start_side       (move_start_side),
      .sched_move_start_anchor     (move_start_anchor),
      .sched_move_start_target     (move_start_target),
      .sched_move_start_write_valid(move_start_write_valid),
      .sched_move_start_write_key  (move_start_write_key),
      .sched_move_start_write_qty  (move_start_write_qty),
      .sched_move_start_write_count(move_start_write_count),
      .move_sched_start_ready      (move_start_ready),
      .move_sched_done_valid       (move_done_valid),
      .move_sched_done_side        (move_done_side),
      .slide_sched_book_stop       (book_stop),
      .slide_sched_side_pending    (side_pending),
      .slide_sched_side_running    (side_moving),
      .slide_sched_target          (slide_target),
      .slide_regs_slide            (sched_regs_slide),
      .slide_regs_slide_side       (sched_regs_slide_side)
  );

  // ---------------------------------------------------------------------------
  // Slide engine
  // ---------------------------------------------------------------------------
  book_side_t slide_read_side;
  key_t       slide_read_key;

  sdw_sched_move u_move (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .sched_move_phase_odd        (phase_odd_q),
      .sched_move_start_valid      (move_start_valid),
      .sched_move_start_side       (move_start_side),
      .sched_move_start_anchor     (move_start_anchor),
      .sched_move_start_target     (move_start_target),
      .sched_move_start_write_valid(move_start_write_valid),
      .sched_move_start_write_key  (move_start_write_key),
      .sched_move_start_write_qty  (move_start_write_qty),
      .sched_move_start_write_count(move_start_write_count),
      .move_sched_start_ready      (move_start_ready),
      .move_sched_done_valid       (move_done_valid),
      .move_sched_done_side        (move_done_side),
      .move_sched_done_key         (move_done_key),
      .move_sched_lost_valid       (move_lost_valid),
      .move_sched_lost_book        (move_lost_book),
      .move_sched_side_busy        (move_side_busy),
      .move_sched_kill_valid       (move_kill_valid),
      .move_sched_kill_side        (move_kill_side),
      .move_sched_find_hold        (refill_pause),
      .deep_move_summary           (deep_sched_summary),
      .move_deep_leaf_valid        (sched_deep_leaf_valid),
      .move_deep_leaf_side         (sched_deep_leaf_side),
      .move_deep_leaf_word         (sched_deep_leaf_word),
      .deep_move_leaf_bits_r1      (deep_sched_leaf_bits_r1),
      .move_sched_read_valid       (slide_read_valid),
      .move_sched_read_side        (slide_read_side),
      .move_sched_read_key         (slide_read_key),
      .sched_move_read_ready       (deep_sched_read_grant),
      .sched_move_read_yield       (refill_read_urgent),
      .sched_move_read_valid_r1    (slide_read_r1 && deep_sched_read_valid_r1),
      .sched_move_read_qty_r1      (deep_sched_read_qty_r1),
      .sched_move_read_count_r1    (deep_sched_read_count_r1),
      .move_sched_ovf_valid        (move_ovf_valid),
      .move_sched_ovf_op           (move_ovf_op),
      .sched_move_ovf_ready        (move_ovf_ready),
      .sched_move_ovf_result_valid (ovf_result.valid && (owner_s2 == OwnSlide)),
      .sched_move_ovf_result       (ovf_result),
      .move_sched_write_valid      (move_write_valid),
      .move_sched_write_side       (move_write_side),
      .move_sched_write_key        (move_write_key),
      .move_sched_write_qty        (move_write_qty),
      .move_sched_write_count      (move_write_count),
      .sched_move_write_ready      (move_write_take),
      .move_deep_clear_valid       (sched_deep_clear_valid),
      .move_deep_clear_side        (sched_deep_clear_side),
      .move_deep_clear_mask        (sched_deep_clear_mask)
  );

  // Events between S+3 and S+6, read by the overflow checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [3:0] pass_history;
  /* verilator lint_on UNUSEDSIGNAL */

  assign pass_history = {replay_valid_q || ordtab_sched_valid_s3, valid_s4, valid_s5, valid_s6};

  // Snapshot steps of a side wait while its slide is pending or running
  assign sched_snap_side_busy = side_pending | side_moving;
  assign sched_snap_anchor_valid = anchor_valid_q;
  assign sched_snap_anchor_key = anchor_key_q;

  // ---------------------------------------------------------------------------
  // Ingress blocks
  // ---------------------------------------------------------------------------
  // Every book is blocked while the wait buffer could be filled by events
  // already on their way to S+3: the block is read a cycle late, and at most
  // three pushes follow before it takes effect. A book is also blocked while
  // its ladder runs low and its side holds more levels, so that the events in
  // flight still find a level once the refill has caught up.
  localparam int unsigned LadderLow = 4;

  logic                    wait_block;
  logic [NumBookSides-1:0] side_low;
  logic [    NumBooks-1:0] ladder_low;

  assign wait_block = wait_free <= WaitFreeW'(WaitMargin);

  always_comb begin
    for (int s = 0; s < NumBookSides; s++) begin
      side_low[s] = !ladder_sched_status[s].horizon_inf &&
                    (ladder_sched_status[s].count < ladder_count_t'(LadderLow)) &&
                    (total_q[s] > level_total_t'(ladder_sched_status[s].count));
    end
    for (int b = 0; b < NumBooks; b++) begin
      ladder_low[b] = side_low[book_side(book_t'(b), SideBid)] ||
          side_low[book_side(book_t'(b), SideAsk)];
    end
  end

  logic [NumBooks-1:0] block_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_q   <= '0;
      block_q <= '0;
    end else begin
      low_q   <= ladder_low;
      block_q <= ladder_low | {NumBooks{wait_block}};
    end
  end

  // The refill's hold is registered in its unit and covers the start cycle
  assign sched_ingress_block = block_q | {NumBooks{refill_hold_start}};

  // ---------------------------------------------------------------------------
  // Find-next and level read ports
  // ---------------------------------------------------------------------------
  localparam int unsigned MoverW = 2;

  sdw_sched_search #(
      .CtxW    (CtxW),
      .FindTagW(FindTagW),
      .MoverW  (MoverW)
  ) u_search (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .sched_search_phase_odd      (phase_odd_q),
      .refill_search_find_valid    (refill_find_valid),
      .refill_search_find_tag      (refill_find_tag),
      .refill_search_find_side     (refill_find_side),
      .refill_search_find_key      (refill_find_key),
      .refill_search_find_anchor   (refill_find_anchor),
      .move_search_find_valid      (1'b0),
      .move_search_find_mover      ('0),
      .move_search_find_side       ('0),
      .move_search_find_key        ('0),
      .move_search_find_anchor     ('0),
      .move_search_find_first      (1'b0),
      .snap_sched_find_valid       (snap_sched_find_valid && !refill_pause),
      .snap_sched_find_side        (snap_sched_find_side),
      .snap_sched_find_key         (snap_sched_find_key),
      .sched_snap_find_ready       (sched_snap_find_ready),
      .anchor_search_key           (anchor_key_q),
      .sched_deep_find_valid_f0    (sched_deep_find_valid_f0),
      .sched_deep_find_tag_f0      (sched_deep_find_tag_f0),
      .sched_deep_find_side_f0     (sched_deep_find_side_f0),
      .sched_deep_find_key_f0      (sched_deep_find_key_f0),
      .sched_deep_find_anchor_f0   (sched_deep_find_anchor_f0),
      .sched_deep_find_first_f0    (sched_deep_find_first_f0),
      .deep_sched_find_valid_f3    (deep_sched_find_valid_f3),
      .deep_sched_find_tag_f3      (deep_sched_find_tag_f3),
      .deep_sched_find_num_f3      (deep_sched_find_num_f3),
      .deep_sched_find_exhausted_f3(deep_sched_find_exhausted_f3),
      .deep_sched_find_keys_f3     (deep_sched_find_keys_f3),
      .search_refill_found_valid   (refill_found_valid),
      .search_move_found_valid     (slide_found_valid),
      .sched_snap_find_valid_f3    (sched_snap_find_valid_f3),
      .sched_snap_find_num_f3      (sched_snap_find_num_f3),
      .sched_snap_find_exhausted_f3(sched_snap_find_exhausted_f3),
      .sched_snap_find_keys_f3     (sched_snap_find_keys_f3),
      .refill_search_read_valid    (refill_read_valid),
      .refill_search_read_side     (refill_read_side),
      .refill_search_read_key      (refill_read_key),
      .refill_search_read_forward  (refill_read_forward),
      .move_search_read_valid      (slide_read_valid),
      .move_search_read_side       (slide_read_side),
      .move_search_read_key        (slide_read_key),
      .snap_sched_read_valid       (snap_sched_read_valid),
      .snap_sched_read_side        (snap_sched_read_side),
      .snap_sched_read_key         (snap_sched_read_key),
      .sched_snap_read_ready       (sched_snap_read_ready),
      .sched_deep_read_valid       (sched_deep_read_valid),
      .sched_deep_read_side        (sched_deep_read_side),
      .sched_deep_read_key         (sched_deep_read_key),
      .sched_deep_read_forward     (sched_deep_read_forward),
      .deep_sched_read_grant       (deep_sched_read_grant),
      .deep_sched_read_valid_r1    (deep_sched_read_valid_r1),
      .deep_sched_read_qty_r1      (deep_sched_read_qty_r1),
      .deep_sched_read_count_r1    (deep_sched_read_count_r1),
      .search_move_read_r1         (slide_read_r1),
      .search_snap_read_r1         (snap_read_r1),
      .sched_snap_read_valid_r1    (sched_snap_read_valid_r1),
      .sched_snap_read_qty_r1      (sched_snap_read_qty_r1),
      .sched_snap_read_count_r1    (sched_snap_read_count_r1)
  );

  // ---------------------------------------------------------------------------
  // Anchors
  // ---------------------------------------------------------------------------
  sdw_sched_anchor u_anchor (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .sched_anchor_sel_valid_s2   (sel_valid_s2),
      .sched_anchor_sel_book_s2    (sel_book_s2),
      .sched_anchor_sel_side_s3    (event_s3.side),
      .sched_anchor_side_s3        (event_side_s3),
      .anchor_sched_valid_s3       (anchor_valid_s3),
      .anchor_sched_key_s3         (anchor_s3),
      .sched_anchor_valid_s4       (valid_s4),
      .sched_anchor_commit_s4      (commit_s4),
      .sched_anchor_clear_s4       (clear_s4),
      .sched_anchor_side_s4        (side_bs_s4),
      .sched_anchor_change_s4      ({change1_s4, change0_s4}),
      .ladder_anchor_result_s4     (result_s4),
      .sched_anchor_release_s5     (release_s5),
      .sched_anchor_release_side_s5(release_side_s5),
      .slide_anchor_switch_valid   (switch_valid),
      .slide_anchor_switch_side    (switch_side),
      .slide_anchor_switch_key     (switch_key),
      .slide_anchor_switch_low     (switch_low),
      .slide_anchor_switch_high    (switch_high),
      .move_anchor_done_valid      (move_done_valid),
      .move_anchor_done_side       (move_done_side),
      .move_anchor_done_key        (move_done_key),
      .anchor_sched_valid          (anchor_valid_q),
      .anchor_sched_key            (anchor_key_q),
      .anchor_sched_guard_low      (guard_low_q),
      .anchor_sched_guard_high     (guard_high_q)
  );

endmodule
