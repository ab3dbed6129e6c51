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

    // Summary bitmap
    input  leaf_bits_t [NumBookSides-1:0] deep_sched_summary,
    output logic                          sched_deep_clear_valid,
    output book_side_t                    sched_deep_clear_side,
    output leaf_bits_t                    sched_deep_clear_mask,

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
    input  key_t       deep_sched_read_key_r1,
    input  qty_t       deep_sched_read_qty_r1,
    input  count_t     deep_sched_read_count_r1,

    // Overflow store
    output logic                    sched_ovf_op_valid,
    output ovf_op_t                 sched_ovf_op,
    input  ovf_result_t             ovf_sched_result,
    input  logic        [OvfIdxW:0] ovf_sched_occupancy,

    // Egress, ingress and registers
    output logic                           sched_egress_valid_s6,
    output event_done_t                    sched_egress_done_s6,
    output stale_req_t                     sched_ingress_stale,
    output logic                           sched_regs_refill,
    output logic                           sched_regs_slide,
    output book_side_t                     sched_regs_slide_side,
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
  logic         [NumBookSides-1:0]            anchor_moved_q;
  level_total_t [NumBookSides-1:0]            total_q;
  logic         [NumBookSides-1:0]            ovf_nonempty;

  logic                                       switch_valid;
  book_side_t                                 switch_side;
  ovf_owner_e                                 owner_s2;
  key_t                                       switch_key;
  logic                                       release_s5;
  book_side_t                                 release_side_s5;

  logic         [NumBookSides-1:0][OvfIdxW:0] ovf_levels_packed;

  // Slide state read before the slide unit and the move engine
  logic         [NumBookSides-1:0]            slide_busy;
  logic         [NumBookSides-1:0]            move_busy;
  key_t         [NumBookSides-1:0]            slide_plan_key;
  logic         [NumBookSides-1:0]            slide_plan_void;
  logic         [NumBookSides-1:0]            orphan_q;
  logic         [NumBookSides-1:0]            defer_side_busy;
  logic         [NumBookSides-1:0]            held_busy;
  logic         [NumBookSides-1:0]            held_stored;
  logic         [NumBookSides-1:0]            switch_now;
  logic                                       defer_ovf_take;
  logic         [NumBookSides-1:0]            side_sliding;
  logic         [NumBookSides-1:0]            release_wait_q;

  // ---------------------------------------------------------------------------
  // Refill engine
  // ---------------------------------------------------------------------------
  logic                          event_pass_s3;
  logic                          event_commit_s3;
  logic                          event_clear_s3;
  book_side_t                    event_side_s3;
  logic                          refill_sel_valid;
  book_t                         refill_sel_book;
  logic                          refill_op_valid;
  ladder_op_t                    refill_op;
  logic                          refill_pause;
  logic                          refill_hold_start;
  logic                          ovf_pick0_s3;
  logic                          ovf_pick1_s3;
  logic       [    NumBooks-1:0] block_books;
  logic       [NumBookSides-1:0] side_moving;
  logic       [NumBookSides-1:0] side_moving_q;
  logic                          refill_kill_valid;
  book_side_t                    refill_kill_side;
  logic                          kill_valid;
  book_side_t                    kill_side;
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
  logic                          slide_found_valid;
  logic                          refill_ovf_valid;
  book_side_t                    refill_ovf_side;
  key_t                          refill_ovf_key;
  logic                          refill_ovf_urgent;
  logic                          refill_ovf_grant;
  logic                          ovf0_s3;
  logic                          ovf1_s3;

  localparam int unsigned NumMovers = 4;
  localparam int unsigned MoverW = 2;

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
      .sched_refill_change0_s3      (ordtab_sched_event_s3.change0),
      .sched_refill_change1_s3      (ordtab_sched_event_s3.change1),
      .sched_refill_ovf_s3          ({ovf_pick1_s3, ovf_pick0_s3}),
      .sched_refill_clear_valid_s3  (event_pass_s3 && event_clear_s3),
      .sched_refill_clear_book_s3   (ordtab_sched_event_s3.ev.book),
      .sched_refill_pause           (refill_pause),
      .sched_refill_side_block      ((side_moving_q & ~side_moving) | defer_side_busy | held_stored),
      .sched_refill_side_sliding    (move_busy),
      .sched_refill_plan_key        (slide_plan_key),
      .sched_refill_kill_valid      (kill_valid),
      .sched_refill_kill_side       (kill_side),
      .sched_refill_ovf_levels      (ovf_nonempty),
      .sched_refill_switch_valid    (switch_valid),
      .sched_refill_switch_side     (switch_side),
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
      .deep_refill_read_key_r1      (deep_sched_read_key_r1),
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
  assign sched_ladder_sel_valid_s2 = phase_odd_q ? refill_sel_valid : ordtab_sched_sel_valid_s2;
  assign sched_ladder_sel_book_s2  = phase_odd_q ? refill_sel_book : ordtab_sched_sel_book_s2;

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

  assign ev_s3 = ordtab_sched_event_s3.ev;
  assign event_pass_s3 = ordtab_sched_valid_s3;
  assign event_clear_s3 = ev_s3.event_type == EvClear;
  assign event_side_s3 = book_side(ev_s3.book, ordtab_sched_event_s3.side);
  // An error found in S+5 of the previous event of the book drops this event
  // in the same cycle, because the flag is only set at the end of it.
  assign stale_book_s3 = stale_q[ev_s3.book] || wrap_next_s3;

  logic [1:0] moving_s3;
  logic [1:0] ovf_copy_s3;
  logic [1:0] defer_hit_s3;
  logic [1:0] held_probe_hit_s3;

  sdw_sched_locate u_locate (
      .sched_locate_anchor_valid_s3(anchor_valid_s3),
      .sched_locate_anchor_s3      (anchor_s3),
      .sched_locate_side_s3        (event_side_s3),
      .sched_locate_key_s3         ({ordtab_sched_event_s3.change1.key,
                                     ordtab_sched_event_s3.change0.key}),
      .defer_locate_hit_s3         (defer_hit_s3),
      .held_locate_hit_s3          (held_probe_hit_s3),
      .move_locate_busy            (move_busy),
      .slide_locate_plan_void      (slide_plan_void),
      .slide_locate_plan_key       (slide_plan_key),
      .sched_locate_orphan         (orphan_q),
      .locate_sched_loc0_s3        (loc0_s3),
      .locate_sched_loc1_s3        (loc1_s3),
      .locate_sched_moving_s3      (moving_s3),
      .locate_sched_ovf_copy_s3    (ovf_copy_s3)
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
      sched_ladder_op_s3.side    = ordtab_sched_event_s3.side;
      sched_ladder_op_s3.change0 = ordtab_sched_event_s3.change0;
      sched_ladder_op_s3.change1 = ordtab_sched_event_s3.change1;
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
                        ordtab_sched_event_s3.change0.valid && (loc0_s3 == LocOvf);
  assign ovf_pick1_s3 = event_pass_s3 && !event_clear_s3 &&
                        ordtab_sched_event_s3.change1.valid && (loc1_s3 == LocOvf);
  assign ovf0_s3 = ovf_pick0_s3 && event_commit_s3;
  assign ovf1_s3 = ovf_pick1_s3 && event_commit_s3;
  assign ovf_event_s3 = ovf_pick0_s3 || ovf_pick1_s3;
  assign ovf_clear_s3 = event_pass_s3 && event_clear_s3;
  assign ovf_first1_s3 = !ovf0_s3;
  assign ovf_change_s3 = ovf_pick0_s3 ? ordtab_sched_event_s3.change0 :
                                        ordtab_sched_event_s3.change1;

  // ---------------------------------------------------------------------------
  // Event record, S+3 to S+4
  // ---------------------------------------------------------------------------
  event_t        ev_next_s3;
  logic          valid_s4;
  event_t        ev_s4;
  logic          side_s4;
  logic          commit_s4;
  logic          clear_s4;
  level_change_t change0_s4;
  level_change_t change1_s4;
  store_loc_e    loc0_s4;
  store_loc_e    loc1_s4;
  logic          ovf_a_s4;
  logic          ovf_b_s4;
  logic          ovf_first1_s4;
  logic [1:0]    moving_s4;
  logic [1:0]    defer_hit_s4;
  logic [1:0]    ovf_copy_s4;
  logic [1:0]    held_hit_s4;

  always_comb begin
    ev_next_s3 = ev_s3;
    if (!event_clear_s3 && !ev_s3.drop && stale_book_s3) begin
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
      side_s4 <= ordtab_sched_event_s3.side;
      commit_s4 <= event_commit_s3;
      clear_s4 <= event_clear_s3;
      change0_s4 <= ordtab_sched_event_s3.change0;
      change1_s4 <= ordtab_sched_event_s3.change1;
      change0_s4.valid <= ordtab_sched_event_s3.change0.valid && event_commit_s3 && !event_clear_s3;
      change1_s4.valid <= ordtab_sched_event_s3.change1.valid && event_commit_s3 && !event_clear_s3;
      loc0_s4 <= loc0_s3;
      loc1_s4 <= loc1_s3;
      ovf_a_s4 <= ovf0_s3 || ovf1_s3;
      ovf_b_s4 <= ovf0_s3 && ovf1_s3;
      ovf_first1_s4 <= ovf_first1_s3;
      moving_s4 <= moving_s3;
      defer_hit_s4 <= defer_hit_s3;
      held_hit_s4 <= held_probe_hit_s3;
      ovf_copy_s4 <= ovf_copy_s3;
    end
  end

  // ---------------------------------------------------------------------------
  // Store slots, S+4
  // ---------------------------------------------------------------------------
  // The append result is of no use to the event path
  /* verilator lint_off UNUSEDSIGNAL */
  ladder_result_t result_s4;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           deep0_s4;
  logic           deep1_s4;
  logic           held0_s4;
  logic           held1_s4;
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
  // A moving change is deferred as a delta when the ladder did not apply it,
  // or when its key is in the overflow store under one anchor and in the
  // window under the other, where a copy of the level may sit that an
  // absolute write would duplicate. Otherwise it is held as an absolute
  // level. A key better than the window under either anchor has no stored
  // copy, and a delta of it applied before the move would find no store. A
  // deferred change below the ladder leaves its record unfinished.
  logic [1:0] defer_s4;
  logic [1:0] patch_s4;

  // A key with a held write has no stored copy, so a change of it that the
  // ladder applied joins the held write.
  function automatic logic defer_change(input logic defer_hit, input logic held_hit,
                                        input logic moving, input logic in_ladder,
                                        input logic ovf_copy);
    if (defer_hit) return 1'b1;
    if (!in_ladder) return moving || held_hit;
    return moving && ovf_copy && !held_hit;
  endfunction

  assign defer_s4[0] = valid_s4 && change0_s4.valid &&
                       defer_change(defer_hit_s4[0], held_hit_s4[0], moving_s4[0],
                                    result_s4.change0.in_ladder, ovf_copy_s4[0]);
  assign defer_s4[1] = valid_s4 && change1_s4.valid &&
                       defer_change(defer_hit_s4[1], held_hit_s4[1], moving_s4[1],
                                    result_s4.change1.in_ladder, ovf_copy_s4[1]);
  assign patch_s4[0] = defer_s4[0] && !result_s4.change0.in_ladder;
  assign patch_s4[1] = defer_s4[1] && !result_s4.change1.in_ladder;

  assign held0_s4 = change0_s4.valid && (loc0_s4 == LocHeld) && !defer_s4[0];
  assign held1_s4 = change1_s4.valid && (loc1_s4 == LocHeld) && !defer_s4[1];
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

  // Slot B in an even cycle that the event leaves takes a restore of a slide
  // or a held write. Neither needs a read.
  logic       slide_write_valid;
  book_side_t slide_write_side;
  key_t       slide_write_key;
  qty_t       slide_write_qty;
  count_t     slide_write_count;
  logic       slide_write_take;
  logic       drain_valid;
  book_side_t drain_side;
  key_t       drain_key;
  qty_t       drain_qty;
  count_t     drain_count;
  logic       drain_take;
  logic       spill_valid;
  book_side_t spill_side;
  key_t       spill_key;
  qty_t       spill_qty;
  count_t     spill_count;
  logic       spill_take;

  logic          defer_store_valid;
  book_side_t    defer_store_side;
  level_change_t defer_store_change;
  logic          defer_store_take;

  sdw_sched_slots u_slots (
      .sched_slots_phase_odd   (phase_odd_q),
      .sched_slots_valid_s4    (valid_s4),
      .sched_slots_clear_s4    (clear_s4),
      .sched_slots_side_s4     (side_bs_s4),
      .sched_slots_change0_s4  (change0_s4),
      .sched_slots_change1_s4  (change1_s4),
      .ladder_slots_change0_s4 (result_s4.change0),
      .ladder_slots_change1_s4 (result_s4.change1),
      .sched_slots_swap_s4     (swap_s4),
      .sched_slots_deep0_s4    (deep0_s4),
      .sched_slots_deep1_s4    (deep1_s4),
      .sched_slots_store0_s4   (store0_s4),
      .sched_slots_store1_s4   (store1_s4),
      .sched_slots_event_b_s4  (event_b_s4),
      .move_slots_write_valid  (slide_write_valid),
      .move_slots_write_side   (slide_write_side),
      .move_slots_write_key    (slide_write_key),
      .move_slots_write_qty    (slide_write_qty),
      .move_slots_write_count  (slide_write_count),
      .slots_move_write_take   (slide_write_take),
      .sched_slots_orphan      (orphan_q),
      .defer_slots_store_valid (defer_store_valid),
      .defer_slots_store_side  (defer_store_side),
      .defer_slots_store_change(defer_store_change),
      .slots_defer_store_take  (defer_store_take),
      .held_slots_drain_valid  (drain_valid),
      .held_slots_drain_side   (drain_side),
      .held_slots_drain_key    (drain_key),
      .held_slots_drain_qty    (drain_qty),
      .held_slots_drain_count  (drain_count),
      .slots_held_drain_take   (drain_take),
      .sched_deep_a_valid_s4   (sched_deep_a_valid_s4),
      .sched_deep_a_clear_s4   (sched_deep_a_clear_s4),
      .sched_deep_a_side_s4    (sched_deep_a_side_s4),
      .sched_deep_a_change_s4  (sched_deep_a_change_s4),
      .sched_deep_a_store_s4   (sched_deep_a_store_s4),
      .sched_deep_a_qty_s4     (sched_deep_a_qty_s4),
      .sched_deep_a_count_s4   (sched_deep_a_count_s4),
      .sched_deep_b_valid_s4   (sched_deep_b_valid_s4),
      .sched_deep_b_side_s4    (sched_deep_b_side_s4),
      .sched_deep_b_change_s4  (sched_deep_b_change_s4),
      .sched_deep_b_store_s4   (sched_deep_b_store_s4),
      .sched_deep_b_qty_s4     (sched_deep_b_qty_s4),
      .sched_deep_b_count_s4   (sched_deep_b_count_s4)
  );

  // ---------------------------------------------------------------------------
  // Held writes
  // ---------------------------------------------------------------------------
  localparam int unsigned HeldEntries = 16;
  localparam int unsigned HeldFreeW = $clog2(HeldEntries) + 1;

  logic [NumBookSides-1:0] drain_recent_q;
  logic [NumBookSides-1:0] drain_recent;
  logic [   HeldFreeW-1:0] held_free;
  // Held inserts in flight to the overflow store, for the worse fast path
  logic [NumBookSides-1:0] held_slide_ovf_pending;
  logic [NumBookSides-1:0] held_side_enable;
  book_side_t              defer_head_side;
  key_t                    defer_head_key;
  logic                    defer_head_held;

  sdw_sched_held #(
      .Entries(HeldEntries)
  ) u_held (
      .clk(clk),
      .rst_n(rst_n),
      .sched_held_write_valid({valid_s4 && held1_s4, valid_s4 && held0_s4}),
      .sched_held_write_side(side_bs_s4),
      .sched_held_write_key({change1_s4.key, change0_s4.key}),
      .sched_held_write_qty({result_s4.change1.qty, result_s4.change0.qty}),
      .sched_held_write_count({result_s4.change1.count, result_s4.change0.count}),
      .sched_held_direct_valid({valid_s4 && deep1_s4, valid_s4 && deep0_s4}),
      .sched_held_direct_key({change1_s4.key, change0_s4.key}),
      .sched_held_probe_valid({event_pass_s3 && ordtab_sched_event_s3.change1.valid,
                               event_pass_s3 && ordtab_sched_event_s3.change0.valid}),
      .sched_held_probe_side(event_side_s3),
      .sched_held_probe_key({ordtab_sched_event_s3.change1.key, ordtab_sched_event_s3.change0.key}),
      .held_sched_probe_hit(held_probe_hit_s3),
      .sched_held_query_side(defer_head_side),
      .sched_held_query_key(defer_head_key),
      .held_sched_query_hit(defer_head_held),
      .sched_held_clear_valid(valid_s4 && clear_s4),
      .sched_held_clear_book(ev_s4.book),
      .sched_held_anchor_valid(anchor_valid_q),
      .sched_held_anchor_key(anchor_key_q),
      .sched_held_anchor_moved(anchor_moved_q),
      .sched_held_side_enable(held_side_enable),
      .held_sched_drain_valid(drain_valid),
      .held_sched_drain_side(drain_side),
      .held_sched_drain_key(drain_key),
      .held_sched_drain_qty(drain_qty),
      .held_sched_drain_count(drain_count),
      .sched_held_drain_take(drain_take),
      .held_sched_spill_valid(spill_valid),
      .held_sched_spill_side(spill_side),
      .held_sched_spill_key(spill_key),
      .held_sched_spill_qty(spill_qty),
      .held_sched_spill_count(spill_count),
      .sched_held_spill_take(spill_take),
      .held_sched_side_busy(held_busy),
      .held_sched_side_stored(held_stored),
      .held_sched_free(held_free),
      .held_slide_ovf_pending(held_slide_ovf_pending)
  );

  // Held drains and overflow inserts and deferred changes issued in the last
  // two cycles may still be writing, so neither a fast slide nor a context
  // plan of their side goes ahead of them
  logic [NumBookSides-1:0] store_take;
  logic [NumBookSides-1:0] drain_last_q;

  always_comb begin
    store_take = '0;
    if (drain_take) store_take[drain_side] = 1'b1;
    if (spill_take) store_take[spill_side] = 1'b1;
    if (defer_store_take || defer_ovf_take) store_take[defer_head_side] = 1'b1;
    drain_recent = drain_recent_q | store_take;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_last_q   <= '0;
      drain_recent_q <= '0;
    end else begin
      drain_last_q   <= store_take;
      drain_recent_q <= drain_last_q | store_take;
    end
  end

  // ---------------------------------------------------------------------------
  // Event record, S+4 to S+5
  // ---------------------------------------------------------------------------
  event_done_t       done_next_s4;
  logic              valid_s5;
  event_done_t       done_s5;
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
  logic              ovf_b_s5;
  logic              ovf_first1_s5;
  logic        [1:0] patch_s5;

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
      patch_s5      <= patch_s4;
    end
  end

  // ---------------------------------------------------------------------------
  // Overflow port
  // ---------------------------------------------------------------------------
  logic        slide_ovf_valid;
  ovf_op_t     slide_ovf_op;
  logic        slide_ovf_ready;
  ovf_result_t ovf_result;
  logic        defer_ovf_valid;
  ovf_op_t     defer_ovf_op;

  sdw_sched_overflow u_overflow (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .sched_overflow_event_s3 (ovf_event_s3),
      .sched_overflow_commit_s3(event_commit_s3),
      .sched_overflow_clear_s3 (ovf_clear_s3),
      .sched_overflow_side_s3  (event_side_s3),
      .sched_overflow_change_s3(ovf_change_s3),
      .sched_overflow_second_s4(valid_s4 && ovf_b_s4),
      .sched_overflow_side_s4  (side_bs_s4),
      .sched_overflow_change_s4(change1_s4),
      .move_overflow_valid     (slide_ovf_valid),
      .move_overflow_op        (slide_ovf_op),
      .overflow_move_ready     (slide_ovf_ready),
      .sched_overflow_orphan   (orphan_q),
      .defer_overflow_valid    (defer_ovf_valid),
      .defer_overflow_op       (defer_ovf_op),
      .overflow_defer_take     (defer_ovf_take),
      .held_overflow_valid     (spill_valid),
      .held_overflow_side      (spill_side),
      .held_overflow_key       (spill_key),
      .held_overflow_qty       (spill_qty),
      .held_overflow_count     (spill_count),
      .overflow_held_take      (spill_take),
      .refill_overflow_valid   (refill_ovf_valid),
      .refill_overflow_side    (refill_ovf_side),
      .refill_overflow_key     (refill_ovf_key),
      .refill_overflow_urgent  (refill_ovf_urgent),
      .overflow_refill_grant   (refill_ovf_grant),
      .snap_sched_ovf_valid    (snap_sched_ovf_valid),
      .snap_sched_ovf_side     (snap_sched_ovf_side),
      .snap_sched_ovf_key      (snap_sched_ovf_key),
      .sched_snap_ovf_ready    (sched_snap_ovf_ready),
      .sched_snap_ovf_valid    (sched_snap_ovf_valid),
      .sched_snap_ovf_result   (sched_snap_ovf_result),
      .sched_ovf_op_valid      (sched_ovf_op_valid),
      .sched_ovf_op            (sched_ovf_op),
      .ovf_sched_result        (ovf_sched_result),
      .overflow_sched_owner_s2 (owner_s2),
      .overflow_sched_levels   (ovf_levels_packed),
      .overflow_sched_nonempty (ovf_nonempty)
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
  logic              park_s6;
  event_done_t       done_fill_s6;
  logic              wrap_b_s6;
  logic              ovf_here_s6;
  logic              ovf_err_s6;
  logic              late_s5;
  logic              park_s5;
  logic        [1:0] patch_s6;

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
      .slide_result_park_s5      (park_s5),
      .sched_result_patch_s5     (patch_s5),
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
      .result_sched_park_s6      (park_s6),
      .result_sched_patch_s6     (patch_s6),
      .result_sched_wrap_b_s6    (wrap_b_s6),
      .result_sched_ovf_here_s6  (ovf_here_s6),
      .result_sched_ovf_err_s6   (ovf_err_s6),
      .result_sched_fill_s6      (done_fill_s6),
      .result_sched_book_s6      (book_s6),
      .result_sched_epoch_s6     (epoch_s6)
  );

  assign wrap_next_s3 = valid_s5 && (wrap_a_s5 || ovf_err_s5) &&
                        (done_s5.ev.book == ev_s3.book) &&
                        (done_s5.ev.epoch == book_epoch_q[ev_s3.book]);

  // ---------------------------------------------------------------------------
  // Record output and parking
  // ---------------------------------------------------------------------------
  logic  [NumBooks-1:0] book_hold;
  logic  [NumBooks-1:0] book_parked;
  logic  [NumBooks-1:0] lost_books;
  logic  [NumBooks-1:0] held_lost_q;
  logic                 slide_lost_valid;
  book_t                slide_lost_book;
  logic                 defer_lost_valid;
  book_t                defer_lost_book;

  // A held write or a deferred change with no record that finds the overflow
  // store full is lost like a spilled level. Losses of one cycle are kept per
  // book, because a held insert and a deferred change can report in the same
  // cycle. A slide cancelled by a clear loses nothing.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_lost_q <= '0;
    end else begin
      held_lost_q <= '0;
      if (ovf_result.valid && (owner_s2 == OwnHeld) && ovf_result.full) begin
        held_lost_q[ovf_result.book_side[BookSideW-1:1]] <= 1'b1;
      end
      if (defer_lost_valid) held_lost_q[defer_lost_book] <= 1'b1;
    end
  end

  always_comb begin
    lost_books = held_lost_q;
    if (slide_lost_valid && !orphan_q[book_side(slide_lost_book, SideBid)] &&
        !orphan_q[book_side(slide_lost_book, SideAsk)]) begin
      lost_books[slide_lost_book] = 1'b1;
    end
  end
  localparam int unsigned ParkDepth = 16;
  localparam int unsigned ParkIdxW = $clog2(ParkDepth);

  logic                     park_valid;
  event_done_t              park_done;
  logic                     park_force;
  logic        [       1:0] park_wait;
  logic        [ParkIdxW-1:0] park_tail;
  logic        [  ParkIdxW:0] park_free;
  logic                     patch_valid;
  logic        [ParkIdxW-1:0] patch_index;
  logic                     patch_change;
  qty_t                     patch_qty;
  count_t                   patch_count;
  logic                     patch_wrap;
  logic                     patch_full;
  logic                     clear_release;
  book_t                    clear_release_book;

  assign park_valid = valid_s6 || (valid_s5 && !late_s5);
  assign park_done  = valid_s6 ? done_fill_s6 : done_fill_s5;
  assign park_wait  = valid_s6 ? patch_s6 : patch_s5;
  assign park_force = (valid_s6 ? park_s6 : park_s5) || (park_wait != '0);

  // A clear drops the deferred changes of its book, and records of earlier
  // events of the book waiting for them leave as they stand
  assign clear_release      = (event_pass_s3 && event_clear_s3) || (valid_s4 && clear_s4);
  assign clear_release_book = (event_pass_s3 && event_clear_s3) ? ev_s3.book : ev_s4.book;

  sdw_sched_park #(
      .Depth(ParkDepth)
  ) u_park (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .sched_park_valid        (park_valid),
      .sched_park_done         (park_done),
      .sched_park_force        (park_force),
      .sched_park_wait         (park_wait),
      .sched_park_hold         (book_hold),
      .sched_park_lost_books   (lost_books),
      .sched_park_patch_valid  (patch_valid),
      .sched_park_patch_index  (patch_index),
      .sched_park_patch_change (patch_change),
      .sched_park_patch_qty    (patch_qty),
      .sched_park_patch_count  (patch_count),
      .sched_park_patch_wrap   (patch_wrap),
      .sched_park_patch_full   (patch_full),
      .sched_park_release_valid(clear_release),
      .sched_park_release_book (clear_release_book),
      .park_egress_valid       (sched_egress_valid_s6),
      .park_egress_done        (sched_egress_done_s6),
      .park_sched_book_parked  (book_parked),
      .park_sched_tail         (park_tail),
      .park_sched_free         (park_free)
  );

  // ---------------------------------------------------------------------------
  // Level totals
  // ---------------------------------------------------------------------------
  logic              empty_s5;
  logic              defer_total_valid;
  book_side_t        defer_total_side;
  logic signed [2:0] defer_total_delta;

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
      .defer_total_valid          (defer_total_valid),
      .defer_total_side           (defer_total_side),
      .defer_total_delta          (defer_total_delta),
      .sched_total_anchor_valid   (anchor_valid_q),
      .sched_total_sliding        (side_sliding),
      .total_sched_levels         (total_q),
      .total_sched_empty_s5       (empty_s5),
      .total_sched_release_s5     (release_s5),
      .total_sched_release_side_s5(release_side_s5)
  );

  // ---------------------------------------------------------------------------
  // Stale flags and requests
  // ---------------------------------------------------------------------------
  // Errors are raised from S+4 to S+6, and by a slide that lost a level. One
  // found after a clear of the book belongs to the old epoch and leaves the
  // flag alone.
  logic  raise_ladder_s4;
  logic  raise_a_s5;
  logic  raise_b_s6;
  logic  raise_defer;
  book_t raise_defer_book;

  assign raise_ladder_s4 = valid_s4 && wrap_ladder_s4;
  assign raise_a_s5      = valid_s5 && (wrap_a_s5 || ovf_err_s5);
  assign raise_b_s6      = wrap_b_s6 || ovf_err_s6;
  // The book of a deferred change cannot be cleared until it is applied, so
  // its error belongs to the current epoch
  assign raise_defer      = patch_valid && (patch_wrap || patch_full);
  assign raise_defer_book = defer_total_side[BookSideW-1:1];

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
      .sched_stale_defer_valid(raise_defer),
      .sched_stale_defer_book (raise_defer_book),
      .sched_stale_clear_valid(event_pass_s3 && event_clear_s3),
      .sched_stale_clear_book (ev_s3.book),
      .sched_stale_clear_epoch(ev_s3.epoch),
      .stale_sched_flags      (stale_q),
      .stale_sched_epoch      (book_epoch_q),
      .sched_ingress_stale    (sched_ingress_stale)
  );

  // ---------------------------------------------------------------------------
  // Slides
  // ---------------------------------------------------------------------------
  logic       [             6:0] start_history_q;
  logic       [    NumBooks-1:0] book_storing;
  logic       [NumBookSides-1:0] side_unplaced;
  logic                          slide_find_valid;
  logic       [      MoverW-1:0] slide_find_mover;
  book_side_t                    slide_find_side;
  key_t                          slide_find_key;
  key_t                          slide_find_anchor;
  logic                          slide_find_first;
  book_side_t                    slide_read_side;
  key_t                          slide_read_key;
  logic                          slide_slow_s6;
  book_side_t                    slide_side_s6;
  logic                          slide_fast_s6;
  logic       [NumBookSides-1:0] move_pending;
  logic                          move_switch_valid;
  logic                          move_clear_valid;
  book_side_t                    move_switch_side;
  key_t                          move_switch_key;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_history_q <= '0;
    end else begin
      start_history_q <= {start_history_q[5:0], ingress_sched_start_s0};
    end
  end

  // A side whose slide a clear cancelled gives the slide unit no passes and
  // keeps its anchor there, so the cancelled plan stays what the engine runs
  // to and no event placed after the clear starts a slide against it
  ladder_result_t slide_result_s4;

  always_comb begin
    slide_result_s4 = result_s4;
    if ((result_s4.kind != LadClear) && orphan_q[book_side(result_s4.book, result_s4.side)]) begin
      slide_result_s4.valid = 1'b0;
    end
  end

  sdw_sched_slide u_slide (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .ladder_slide_result_s4    (slide_result_s4),
      .sched_slide_event_valid_s4(valid_s4 && commit_s4 && !clear_s4 && !orphan_q[side_bs_s4]),
      .sched_slide_event_side_s4 (side_bs_s4),
      .sched_slide_change0_s4    (change0_s4),
      .sched_slide_change1_s4    (change1_s4),
      .sched_slide_loc0_s4       (loc0_s4),
      .sched_slide_loc1_s4       (loc1_s4),
      .sched_slide_anchor_valid  (anchor_valid_q | orphan_q),
      .sched_slide_anchor_key    (anchor_key_q),
      .deep_slide_summary        (deep_sched_summary),
      .sched_slide_ovf_empty     (~ovf_nonempty),
      .sched_slide_ovf_occupancy (ovf_sched_occupancy),
      .sched_slide_ovf_levels    (ovf_levels_packed),
      .sched_slide_level_total   (total_q),
      .sched_slide_drain_recent  (drain_recent),
      .sched_slide_book_active   (book_storing),
      .held_slide_ovf_pending    (held_slide_ovf_pending),
      .slide_sched_park_s5       (park_s5),
      .slide_sched_book_hold     (book_hold),
      .slide_sched_switch_valid  (switch_valid),
      .slide_sched_switch_side   (switch_side),
      .slide_sched_switch_key    (switch_key),
      .slide_move_slow_s6        (slide_slow_s6),
      .slide_move_side_s6        (slide_side_s6),
      .slide_move_fast_s6        (slide_fast_s6),
      .slide_move_plan_key       (slide_plan_key),
      .slide_move_plan_void      (slide_plan_void),
      .move_slide_pending        (move_pending),
      .move_slide_busy           (move_busy),
      .move_slide_side_moving    (side_moving),
      .move_slide_switch_valid   (move_switch_valid),
      .move_slide_switch_side    (move_switch_side),
      .move_slide_switch_key     (move_switch_key),
      .slide_sched_side_busy     (slide_busy),
      .slide_regs_slide          (sched_regs_slide),
      .slide_regs_slide_side     (sched_regs_slide_side)
  );

  sdw_sched_move #(
      .NumMovers(NumMovers),
      .MoverW   (MoverW)
  ) u_move (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .sched_move_phase_odd       (phase_odd_q),
      .slide_move_slow_s6         (slide_slow_s6),
      .slide_move_side_s6         (slide_side_s6),
      .slide_move_fast_s6         (slide_fast_s6),
      .slide_move_plan_key        (slide_plan_key),
      .slide_move_plan_void       (slide_plan_void),
      .sched_move_anchor_valid    (anchor_valid_q),
      .sched_move_anchor_key      (anchor_key_q),
      .sched_move_side_unplaced   (side_unplaced),
      .sched_move_drain_recent    (drain_recent),
      .sched_move_ovf_occupancy   (ovf_sched_occupancy),
      .move_slide_pending         (move_pending),
      .move_slide_busy            (move_busy),
      .move_slide_switch_valid    (move_switch_valid),
      .move_slide_switch_side     (move_switch_side),
      .move_slide_switch_key      (move_switch_key),
      .move_sched_refill_pause    (refill_pause),
      .move_sched_side_moving     (side_moving),
      .move_sched_kill_valid      (refill_kill_valid),
      .move_sched_kill_side       (refill_kill_side),
      .move_sched_find_valid      (slide_find_valid),
      .move_sched_find_mover      (slide_find_mover),
      .move_sched_find_side       (slide_find_side),
      .move_sched_find_key        (slide_find_key),
      .move_sched_find_anchor     (slide_find_anchor),
      .move_sched_find_first      (slide_find_first),
      .sched_move_find_valid      (slide_found_valid),
      .sched_move_find_mover      (deep_sched_find_tag_f3[MoverW:1]),
      .sched_move_find_num        (deep_sched_find_num_f3),
      .sched_move_find_exhausted  (deep_sched_find_exhausted_f3),
      .sched_move_find_keys       (deep_sched_find_keys_f3),
      .move_sched_read_valid      (slide_read_valid),
      .move_sched_read_side       (slide_read_side),
      .move_sched_read_key        (slide_read_key),
      .sched_move_read_ready      (deep_sched_read_grant),
      .sched_move_read_yield      (refill_read_urgent),
      .sched_move_read_valid_r1   (slide_read_r1 && deep_sched_read_valid_r1),
      .sched_move_read_qty_r1     (deep_sched_read_qty_r1),
      .sched_move_read_count_r1   (deep_sched_read_count_r1),
      .move_sched_ovf_valid       (slide_ovf_valid),
      .move_sched_ovf_op          (slide_ovf_op),
      .sched_move_ovf_ready       (slide_ovf_ready),
      .sched_move_ovf_result_valid(ovf_result.valid && (owner_s2 == OwnSlide)),
      .sched_move_ovf_result      (ovf_result),
      .move_sched_write_valid     (slide_write_valid),
      .move_sched_write_side      (slide_write_side),
      .move_sched_write_key       (slide_write_key),
      .move_sched_write_qty       (slide_write_qty),
      .move_sched_write_count     (slide_write_count),
      .sched_move_write_ready     (slide_write_take),
      .move_deep_clear_valid      (move_clear_valid),
      .move_deep_clear_side       (sched_deep_clear_side),
      .move_deep_clear_mask       (sched_deep_clear_mask),
      .move_sched_lost_valid      (slide_lost_valid),
      .move_sched_lost_book       (slide_lost_book)
  );

  // A held or deferred change leaves the stores behind the ladder, so the
  // refills of its side in flight are killed, and new ones wait for the held
  // and deferred writes. The engine's kill goes first and a lagging one
  // waits a cycle in a register.
  logic       lag_now;
  logic       lag_q;
  book_side_t lag_side_q;

  assign lag_now = valid_s4 && ((held0_s4 || held1_s4) || (defer_s4 != '0));

  logic lag_wait;

  assign lag_wait = lag_now && (refill_kill_valid || lag_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lag_q      <= 1'b0;
      lag_side_q <= '0;
    end else begin
      lag_q <= lag_wait || (lag_q && refill_kill_valid);
      if (lag_wait) lag_side_q <= side_bs_s4;
    end
  end

  always_comb begin
    kill_valid = refill_kill_valid || lag_now || lag_q;
    kill_side  = refill_kill_side;
    if (!refill_kill_valid) kill_side = lag_q ? lag_side_q : side_bs_s4;
  end

  // Held writes of a side wait while a context moves its levels, and other
  // sides keep draining. Before the context plans they land against the old
  // anchor, which is safe because a live level that the plan would leave
  // better than the window is the touch and replaces the plan first. None is
  // taken in the cycle the side's anchor switches, because it was placed
  // against the anchor before the switch.
  assign held_side_enable = ~side_moving & ~switch_now;

  // The anchor register takes the engine's switch one cycle after the engine
  // ends, and a search against the old anchor would miss the levels that the
  // slide has just restored, so the side searches again one cycle later.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_moving_q <= '0;
    end else begin
      side_moving_q <= side_moving;
    end
  end
  // The engine's summary clears of a side whose book was cleared are dropped
  assign sched_deep_clear_valid = move_clear_valid && !orphan_q[sched_deep_clear_side];

  assign sched_snap_side_busy = slide_busy | held_busy | defer_side_busy;

  // ---------------------------------------------------------------------------
  // Ingress blocks
  // ---------------------------------------------------------------------------
  logic [    NumBooks-1:0] defer_book_busy;
  logic [      ParkIdxW:0] defer_free;
  logic [    NumBooks-1:0] book_defer_wait;
  logic [NumBookSides-1:0] risk_any;
  logic                    risk_held;

  sdw_sched_block #(
      .HeldFreeW(HeldFreeW),
      .ParkIdxW (ParkIdxW)
  ) u_block (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .ladder_block_result_s4   (result_s4),
      .sched_block_clear_s3     (event_pass_s3 && event_clear_s3),
      .sched_block_clear_book_s3(ev_s3.book),
      .slide_block_plan_void    (slide_plan_void),
      .slide_block_plan_key     (slide_plan_key),
      .move_block_busy          (move_busy),
      .move_block_side_moving   (side_moving),
      .sched_block_sliding      (side_sliding),
      .sched_block_orphan       (orphan_q),
      .anchor_block_release_wait(release_wait_q),
      .anchor_block_valid       (anchor_valid_q),
      .anchor_block_key         (anchor_key_q),
      .ovf_block_occupancy      (ovf_sched_occupancy),
      .overflow_block_levels    (ovf_levels_packed),
      .total_block_levels       (total_q),
      .ladder_block_status      (ladder_sched_status),
      .held_block_free          (held_free),
      .defer_block_free         (defer_free),
      .park_block_free          (park_free),
      .defer_block_book_busy    (defer_book_busy),
      .defer_block_book_wait    (book_defer_wait),
      .park_block_book_parked   (book_parked),
      .block_sched_risk_any     (risk_any),
      .block_sched_risk_held    (risk_held),
      .sched_ingress_block      (block_books)
  );

  assign sched_ingress_block = block_books | {NumBooks{refill_hold_start}};

  // ---------------------------------------------------------------------------
  // Events placed against a sliding side
  // ---------------------------------------------------------------------------
  sdw_sched_placed u_placed (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .sched_placed_valid_s3  (event_pass_s3),
      .sched_placed_clear_s3  (event_clear_s3),
      .sched_placed_book_s3   (ev_s3.book),
      .sched_placed_side_s3   (ordtab_sched_event_s3.side),
      .slide_placed_slow_s6   (slide_slow_s6),
      .slide_placed_side_s6   (slide_side_s6),
      .slide_placed_busy      (slide_busy),
      .move_placed_busy       (move_busy),
      .move_placed_side_moving(side_moving),
      .defer_placed_side_busy (defer_side_busy),
      .block_placed_risk_any  (risk_any),
      .block_placed_risk_held (risk_held),
      .placed_sched_unplaced  (side_unplaced),
      .placed_sched_orphan    (orphan_q)
  );

  // ---------------------------------------------------------------------------
  // Deferred changes
  // ---------------------------------------------------------------------------
  logic [NumBookSides-1:0] defer_side_free;

  // A side applies its deferred changes whenever no context moves its levels
  // and its anchor is settled, each after any held write of its key. A
  // context waiting to plan waits for them, so its engine moves the levels
  // with every earlier change applied.
  logic [NumBookSides-1:0] defer_wait;

  always_comb begin
    switch_now = '0;
    if (switch_valid) switch_now[switch_side] = 1'b1;
    defer_wait = move_busy & ~side_moving & defer_side_busy;
    for (int b = 0; b < NumBooks; b++) begin
      book_defer_wait[b] = defer_wait[book_side(book_t'(b), SideBid)] ||
                           defer_wait[book_side(book_t'(b), SideAsk)];
    end
  end

  assign defer_side_free = ~side_moving & ~side_moving_q & ~switch_now & ~anchor_moved_q &
                           ~orphan_q;

  sdw_sched_defer #(
      .Entries (16),
      .ParkIdxW(ParkIdxW)
  ) u_defer (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .sched_defer_push_valid      (defer_s4),
      .sched_defer_push_patch      (patch_s4),
      .sched_defer_push_side       (side_bs_s4),
      .sched_defer_push_change     ({change1_s4, change0_s4}),
      .sched_defer_probe_side      (event_side_s3),
      .sched_defer_probe_key       ({ordtab_sched_event_s3.change1.key,
                                      ordtab_sched_event_s3.change0.key}),
      .defer_sched_probe_hit       (defer_hit_s3),
      .sched_defer_park_valid      (park_valid && (park_wait != '0)),
      .sched_defer_park_index      (park_tail),
      .sched_defer_clear_valid     (event_pass_s3 && event_clear_s3),
      .sched_defer_clear_book      (ev_s3.book),
      .sched_defer_side_free       (defer_side_free),
      .defer_sched_head_side       (defer_head_side),
      .defer_sched_head_key        (defer_head_key),
      .sched_defer_head_held       (defer_head_held),
      .sched_defer_anchor_valid    (anchor_valid_q),
      .sched_defer_anchor_key      (anchor_key_q),
      .defer_sched_store_valid     (defer_store_valid),
      .defer_sched_store_side      (defer_store_side),
      .defer_sched_store_change    (defer_store_change),
      .sched_defer_store_take      (defer_store_take),
      .sched_defer_store_qty_s6    (deep_sched_b_qty_s6),
      .sched_defer_store_count_s6  (deep_sched_b_count_s6),
      .sched_defer_store_wrap_s6   (deep_sched_b_wrap_s6),
      .defer_sched_ovf_valid       (defer_ovf_valid),
      .defer_sched_ovf_op          (defer_ovf_op),
      .sched_defer_ovf_take        (defer_ovf_take),
      .sched_defer_ovf_result_valid(ovf_result.valid && (owner_s2 == OwnDefer)),
      .sched_defer_ovf_result      (ovf_result),
      .defer_park_patch_valid      (patch_valid),
      .defer_park_patch_index      (patch_index),
      .defer_park_patch_change     (patch_change),
      .defer_park_patch_qty        (patch_qty),
      .defer_park_patch_count      (patch_count),
      .defer_park_patch_wrap       (patch_wrap),
      .defer_park_patch_full       (patch_full),
      .defer_sched_total_valid     (defer_total_valid),
      .defer_sched_total_side      (defer_total_side),
      .defer_sched_total_delta     (defer_total_delta),
      .defer_sched_lost_valid      (defer_lost_valid),
      .defer_sched_lost_book       (defer_lost_book),
      .defer_sched_side_busy       (defer_side_busy),
      .defer_sched_book_busy       (defer_book_busy),
      .defer_sched_free            (defer_free)
  );

  assign sched_snap_anchor_valid = anchor_valid_q;
  assign sched_snap_anchor_key   = anchor_key_q;

  // Books with an event whose store or overflow write is still to land, from
  // S to S+6
  localparam int unsigned StoreHistory = 6;

  book_t [6:0] start_book_q;

  always_ff @(posedge clk) begin
    if (ingress_sched_start_s0) start_book_q[0] <= ingress_sched_book_s0;
    for (int k = 1; k < 7; k++) begin
      if (start_history_q[k-1]) start_book_q[k] <= start_book_q[k-1];
    end
  end

  always_comb begin
    for (int b = 0; b < NumBooks; b++) begin
      book_storing[b] = ingress_sched_start_s0 && (ingress_sched_book_s0 == book_t'(b));
      for (int k = 0; k < StoreHistory; k++) begin
        if (start_history_q[k] && (start_book_q[k] == book_t'(b))) book_storing[b] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Find-next and level read ports
  // ---------------------------------------------------------------------------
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
      .move_search_find_valid      (slide_find_valid),
      .move_search_find_mover      (slide_find_mover),
      .move_search_find_side       (slide_find_side),
      .move_search_find_key        (slide_find_key),
      .move_search_find_anchor     (slide_find_anchor),
      .move_search_find_first      (slide_find_first),
      .snap_sched_find_valid       (snap_sched_find_valid),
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
  assign side_sliding = slide_busy | move_busy;

  sdw_sched_anchor u_anchor (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .ordtab_anchor_sel_valid_s2  (ordtab_sched_sel_valid_s2),
      .ordtab_anchor_sel_book_s2   (ordtab_sched_sel_book_s2),
      .sched_anchor_sel_side_s3    (ordtab_sched_event_s3.side),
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
      .sched_anchor_empty_s5       (empty_s5),
      .sched_anchor_side_s5        (side_bs_s5),
      .slide_anchor_switch_valid   (switch_valid),
      .slide_anchor_switch_side    (switch_side),
      .slide_anchor_switch_key     (switch_key),
      .sched_anchor_orphan         (orphan_q),
      .sched_anchor_sliding        (side_sliding),
      .defer_anchor_side_busy      (defer_side_busy),
      .held_anchor_side_busy       (held_busy),
      .total_anchor_levels         (total_q),
      .ladder_anchor_status        (ladder_sched_status),
      .anchor_sched_valid          (anchor_valid_q),
      .anchor_sched_key            (anchor_key_q),
      .anchor_sched_moved          (anchor_moved_q),
      .anchor_sched_release_wait   (release_wait_q)
  );

endmodule
