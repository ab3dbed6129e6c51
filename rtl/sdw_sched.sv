// =============================================================================
// sdw_sched.sv : level pipeline control, anchors and window check
// =============================================================================

module sdw_sched
  import sdw_pkg::*;
#(
    parameter int unsigned NumContexts = 8,
    parameter int unsigned CtxW        = $clog2(NumContexts)
) (
    input logic clk,
    input logic rst_n,

    // Order table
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

    // Find-next
    output logic                  sched_deep_find_valid_f0,
    output logic       [CtxW-1:0] sched_deep_find_tag_f0,
    output book_side_t            sched_deep_find_side_f0,
    output key_t                  sched_deep_find_key_f0,
    output key_t                  sched_deep_find_anchor_f0,
    input  logic                  deep_sched_find_valid_f3,
    input  logic       [CtxW-1:0] deep_sched_find_tag_f3,
    input  logic       [     2:0] deep_sched_find_num_f3,
    input  logic                  deep_sched_find_exhausted_f3,
    input  key_t       [     3:0] deep_sched_find_keys_f3,

    // Refill level read
    output logic       sched_deep_read_valid,
    output book_side_t sched_deep_read_side,
    output key_t       sched_deep_read_key,
    output logic       sched_deep_read_forward,
    input  logic       deep_sched_read_grant,
    input  logic       deep_sched_read_valid_r1,
    input  book_side_t deep_sched_read_side_r1,
    input  key_t       deep_sched_read_key_r1,
    input  qty_t       deep_sched_read_qty_r1,
    input  count_t     deep_sched_read_count_r1,

    // Egress, ingress and registers
    output logic        sched_egress_valid_s6,
    output event_done_t sched_egress_done_s6,
    output stale_req_t  sched_ingress_stale,
    output logic        sched_regs_refill
);

  localparam key_t AnchorBack = key_t'(AnchorOffset);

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
  logic                          refill_release_valid;
  book_side_t                    refill_release_side;
  logic       [NumBookSides-1:0] anchor_valid_q;
  key_t       [NumBookSides-1:0] anchor_key_q;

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
      .sched_refill_clear_valid_s3  (event_pass_s3 && event_clear_s3),
      .sched_refill_clear_book_s3   (ordtab_sched_event_s3.ev.book),
      .ladder_refill_status         (ladder_sched_status),
      .sched_refill_anchor_key      (anchor_key_q),
      .refill_deep_find_valid_f0    (sched_deep_find_valid_f0),
      .refill_deep_find_tag_f0      (sched_deep_find_tag_f0),
      .refill_deep_find_side_f0     (sched_deep_find_side_f0),
      .refill_deep_find_key_f0      (sched_deep_find_key_f0),
      .refill_deep_find_anchor_f0   (sched_deep_find_anchor_f0),
      .deep_refill_find_valid_f3    (deep_sched_find_valid_f3),
      .deep_refill_find_tag_f3      (deep_sched_find_tag_f3),
      .deep_refill_find_num_f3      (deep_sched_find_num_f3),
      .deep_refill_find_exhausted_f3(deep_sched_find_exhausted_f3),
      .deep_refill_find_keys_f3     (deep_sched_find_keys_f3),
      .refill_deep_read_valid       (sched_deep_read_valid),
      .refill_deep_read_side        (sched_deep_read_side),
      .refill_deep_read_key         (sched_deep_read_key),
      .refill_deep_read_forward     (sched_deep_read_forward),
      .deep_refill_read_grant       (deep_sched_read_grant),
      .deep_refill_read_valid_r1    (deep_sched_read_valid_r1),
      .deep_refill_read_side_r1     (deep_sched_read_side_r1),
      .deep_refill_read_key_r1      (deep_sched_read_key_r1),
      .deep_refill_read_qty_r1      (deep_sched_read_qty_r1),
      .deep_refill_read_count_r1    (deep_sched_read_count_r1),
      .refill_sched_sel_valid       (refill_sel_valid),
      .refill_sched_sel_book        (refill_sel_book),
      .refill_sched_op_valid        (refill_op_valid),
      .refill_sched_op              (refill_op),
      .refill_sched_release_valid   (refill_release_valid),
      .refill_sched_release_side    (refill_release_side),
      .refill_regs_search           (sched_regs_refill)
  );

  // ---------------------------------------------------------------------------
  // Ladder select
  // ---------------------------------------------------------------------------
  assign sched_ladder_sel_valid_s2 = phase_odd_q ? refill_sel_valid : ordtab_sched_sel_valid_s2;
  assign sched_ladder_sel_book_s2  = phase_odd_q ? refill_sel_book : ordtab_sched_sel_book_s2;

  // ---------------------------------------------------------------------------
  // Window check
  // ---------------------------------------------------------------------------
  event_t ev_s3;
  logic   stale_book_s3;
  logic   anchor_valid_s3;
  key_t   anchor_s3;
  logic   inside0_s3;
  logic   inside1_s3;
  logic   window_fail_s3;
  logic   wrap_next_s3;
  logic   sel_anchor_valid_q[       2];
  key_t   sel_anchor_key_q  [       2];
  logic   stale_q           [NumBooks];
  epoch_t book_epoch_q      [NumBooks];

  // Only the bits above the slot decide the window test
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic in_window(input logic valid, input key_t key, input key_t anchor);
    key_t offset;
    offset = key - anchor;
    return !valid || (offset[KeyW-1:SlotW] == '0);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign ev_s3 = ordtab_sched_event_s3.ev;
  assign event_pass_s3 = ordtab_sched_valid_s3;
  assign event_clear_s3 = ev_s3.event_type == EvClear;
  assign event_side_s3 = book_side(ev_s3.book, ordtab_sched_event_s3.side);
  // A wrap found in S+5 of the previous event of the book drops this event in
  // the same cycle, because the flag is only set at the end of it.
  assign stale_book_s3 = stale_q[ev_s3.book] || wrap_next_s3;

  // The append in the previous cycle may empty the side, which the anchor
  // flops only show a cycle later.
  assign anchor_valid_s3 = sel_anchor_valid_q[ordtab_sched_event_s3.side] &&
                           !(refill_release_valid && (refill_release_side == event_side_s3));
  assign anchor_s3 = sel_anchor_key_q[ordtab_sched_event_s3.side];
  assign inside0_s3 = !anchor_valid_s3 || in_window(
      ordtab_sched_event_s3.change0.valid, ordtab_sched_event_s3.change0.key, anchor_s3
  );
  assign inside1_s3 = !anchor_valid_s3 || in_window(
      ordtab_sched_event_s3.change1.valid, ordtab_sched_event_s3.change1.key, anchor_s3
  );
  assign window_fail_s3  = !event_clear_s3 && !ev_s3.drop && !stale_book_s3 &&
                           !(inside0_s3 && inside1_s3);
  assign event_commit_s3 = event_clear_s3 || (!ev_s3.drop && !stale_book_s3 && !window_fail_s3);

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

  always_comb begin
    ev_next_s3 = ev_s3;
    if (!event_clear_s3 && !ev_s3.drop) begin
      if (stale_book_s3) begin
        ev_next_s3.drop  = 1'b1;
        ev_next_s3.stale = 1'b1;
        ev_next_s3.error = ErrNone;
      end else if (window_fail_s3) begin
        ev_next_s3.drop  = 1'b1;
        ev_next_s3.stale = 1'b1;
        ev_next_s3.error = ErrWindow;
      end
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
    end
  end

  // ---------------------------------------------------------------------------
  // Store slots, S+4
  // ---------------------------------------------------------------------------
  // The append result is of no use to the event path
  /* verilator lint_off UNUSEDSIGNAL */
  ladder_result_t result_s4;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           store0_s4;
  logic           store1_s4;
  logic           swap_s4;
  book_side_t     side_bs_s4;
  logic           wrap_ladder_s4;

  assign result_s4 = ladder_sched_result_s4;
  assign side_bs_s4 = book_side(ev_s4.book, side_s4);
  assign store0_s4 = change0_s4.valid && !result_s4.change0.in_ladder;
  assign store1_s4 = change1_s4.valid && !result_s4.change1.in_ladder;

  // A change that needs a store read takes slot A, so its value is ready for
  // the record in S+5. When both do, the insertion of the modify goes first:
  // it is the only one that can wrap, and a wrap seen in S+5 still drops the
  // next event of the book.
  assign swap_s4 = change1_s4.valid && store1_s4;
  assign wrap_ladder_s4 = (change0_s4.valid && result_s4.change0.in_ladder &&
                           result_s4.change0.qty_wrap) ||
                          (change1_s4.valid && result_s4.change1.in_ladder &&
                           result_s4.change1.qty_wrap);

  always_comb begin
    sched_deep_a_valid_s4  = valid_s4 && (clear_s4 || (swap_s4 ? change1_s4.valid :
                                                                 change0_s4.valid));
    sched_deep_a_clear_s4 = clear_s4;
    sched_deep_a_side_s4 = side_bs_s4;
    sched_deep_a_change_s4 = swap_s4 ? change1_s4 : change0_s4;
    sched_deep_a_store_s4 = swap_s4 ? store1_s4 : store0_s4;
    sched_deep_a_qty_s4 = swap_s4 ? result_s4.change1.qty : result_s4.change0.qty;
    sched_deep_a_count_s4 = swap_s4 ? result_s4.change1.count : result_s4.change0.count;

    sched_deep_b_valid_s4  = valid_s4 && !clear_s4 && (swap_s4 ? change0_s4.valid :
                                                                 change1_s4.valid);
    sched_deep_b_side_s4 = side_bs_s4;
    sched_deep_b_change_s4 = swap_s4 ? change0_s4 : change1_s4;
    sched_deep_b_store_s4 = swap_s4 ? store0_s4 : store1_s4;
    sched_deep_b_qty_s4 = swap_s4 ? result_s4.change0.qty : result_s4.change1.qty;
    sched_deep_b_count_s4 = swap_s4 ? result_s4.change0.count : result_s4.change1.count;
  end

  // ---------------------------------------------------------------------------
  // Event record, S+4 to S+5
  // ---------------------------------------------------------------------------
  event_done_t done_next_s4;
  logic        valid_s5;
  event_done_t done_s5;
  logic        swap_s5;
  logic        store_a_s5;
  logic        store_b_s5;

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
      done_s5    <= done_next_s4;
      swap_s5    <= swap_s4;
      store_a_s5 <= sched_deep_a_valid_s4 && !clear_s4 && sched_deep_a_store_s4;
      store_b_s5 <= sched_deep_b_valid_s4 && sched_deep_b_store_s4;
    end
  end

  // ---------------------------------------------------------------------------
  // Store results, S+5 and S+6
  // ---------------------------------------------------------------------------
  event_done_t done_fill_s5;
  logic        wrap_a_s5;
  logic        valid_s6;
  event_done_t done_s6;
  logic        swap_s6;
  event_done_t done_fill_s6;
  logic        wrap_b_s6;
  logic        late_s5;

  assign wrap_a_s5 = store_a_s5 && deep_sched_a_wrap_s5;
  assign wrap_next_s3 = valid_s5 && wrap_a_s5 && (done_s5.ev.book == ev_s3.book) &&
                        (done_s5.ev.epoch == book_epoch_q[ev_s3.book]);
  assign late_s5 = store_a_s5 && store_b_s5;

  always_comb begin
    done_fill_s5 = done_s5;
    if (store_a_s5) begin
      if (swap_s5) begin
        done_fill_s5.change1.qty   = deep_sched_a_qty_s5;
        done_fill_s5.change1.count = deep_sched_a_count_s5;
      end else begin
        done_fill_s5.change0.qty   = deep_sched_a_qty_s5;
        done_fill_s5.change0.count = deep_sched_a_count_s5;
      end
    end
    if (wrap_a_s5) begin
      done_fill_s5.ev.stale = 1'b1;
      done_fill_s5.ev.error = ErrQtyOvf;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s6 <= 1'b0;
    end else begin
      valid_s6 <= valid_s5 && late_s5;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s5 && late_s5) begin
      done_s6 <= done_fill_s5;
      swap_s6 <= swap_s5;
    end
  end

  assign wrap_b_s6 = valid_s6 && deep_sched_b_wrap_s6;

  always_comb begin
    done_fill_s6 = done_s6;
    if (swap_s6) begin
      done_fill_s6.change0.qty   = deep_sched_b_qty_s6;
      done_fill_s6.change0.count = deep_sched_b_count_s6;
    end else begin
      done_fill_s6.change1.qty   = deep_sched_b_qty_s6;
      done_fill_s6.change1.count = deep_sched_b_count_s6;
    end
    if (wrap_b_s6) begin
      done_fill_s6.ev.stale = 1'b1;
      done_fill_s6.ev.error = ErrQtyOvf;
    end
  end

  // ---------------------------------------------------------------------------
  // Done bundle
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_egress_valid_s6 <= 1'b0;
    end else begin
      sched_egress_valid_s6 <= valid_s6 || (valid_s5 && !late_s5);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s6) begin
      sched_egress_done_s6 <= done_fill_s6;
    end else if (valid_s5 && !late_s5) begin
      sched_egress_done_s6 <= done_fill_s5;
    end
  end

  // ---------------------------------------------------------------------------
  // Stale flags and requests
  // ---------------------------------------------------------------------------
  // Errors are raised from S+3 to S+6. One found after a clear of the book
  // belongs to the old epoch and leaves the flag alone.
  logic   raise_window_s3;
  logic   raise_ladder_s4;
  logic   raise_a_s5;
  logic   raise_b_s6;
  logic   pending_q       [NumBooks];
  epoch_t pending_epoch_q [NumBooks];

  assign raise_window_s3 = event_pass_s3 && window_fail_s3;
  assign raise_ladder_s4 = valid_s4 && wrap_ladder_s4;
  assign raise_a_s5      = valid_s5 && wrap_a_s5;
  assign raise_b_s6      = wrap_b_s6;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < NumBooks; b++) begin
        stale_q[b]      <= 1'b0;
        book_epoch_q[b] <= '0;
      end
    end else begin
      for (int b = 0; b < NumBooks; b++) begin
        if (raise_ladder_s4 && (ev_s4.book == book_t'(b)) && (ev_s4.epoch == book_epoch_q[b])) begin
          stale_q[b] <= 1'b1;
        end
        if (raise_a_s5 && (done_s5.ev.book == book_t'(b)) &&
            (done_s5.ev.epoch == book_epoch_q[b])) begin
          stale_q[b] <= 1'b1;
        end
        if (raise_b_s6 && (done_s6.ev.book == book_t'(b)) &&
            (done_s6.ev.epoch == book_epoch_q[b])) begin
          stale_q[b] <= 1'b1;
        end
        if (raise_window_s3 && (ev_s3.book == book_t'(b))) begin
          stale_q[b] <= 1'b1;
        end
        if (event_pass_s3 && event_clear_s3 && (ev_s3.book == book_t'(b))) begin
          stale_q[b]      <= 1'b0;
          book_epoch_q[b] <= ev_s3.epoch;
        end
      end
    end
  end

  // One request per cycle, lowest book first, and requests of one book merge
  logic  request_found;
  book_t request_book;

  always_comb begin
    request_found = 1'b0;
    request_book  = '0;
    for (int b = NumBooks - 1; b >= 0; b--) begin
      if (pending_q[b]) begin
        request_found = 1'b1;
        request_book  = book_t'(b);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < NumBooks; b++) begin
        pending_q[b]       <= 1'b0;
        pending_epoch_q[b] <= '0;
      end
      sched_ingress_stale <= '0;
    end else begin
      sched_ingress_stale <= '{
          valid: request_found,
          book: request_book,
          epoch: pending_epoch_q[request_book]
      };
      for (int b = 0; b < NumBooks; b++) begin
        if (request_found && (request_book == book_t'(b))) begin
          pending_q[b] <= 1'b0;
        end
        if (raise_window_s3 && (ev_s3.book == book_t'(b))) begin
          pending_q[b]       <= 1'b1;
          pending_epoch_q[b] <= ev_s3.epoch;
        end else if (raise_ladder_s4 && (ev_s4.book == book_t'(b))) begin
          pending_q[b]       <= 1'b1;
          pending_epoch_q[b] <= ev_s4.epoch;
        end else if (raise_a_s5 && (done_s5.ev.book == book_t'(b))) begin
          pending_q[b]       <= 1'b1;
          pending_epoch_q[b] <= done_s5.ev.epoch;
        end else if (raise_b_s6 && (done_s6.ev.book == book_t'(b))) begin
          pending_q[b]       <= 1'b1;
          pending_epoch_q[b] <= done_s6.ev.epoch;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Anchors
  // ---------------------------------------------------------------------------
  logic anchor_set_s4;
  // The anchor is a multiple of 64, so the low key bits are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  key_t anchor_first_s4;
  /* verilator lint_on UNUSEDSIGNAL */
  key_t anchor_new_s4;

  assign anchor_set_s4   = valid_s4 && commit_s4 && !clear_s4 && !anchor_valid_q[side_bs_s4] &&
                           ((change0_s4.valid && result_s4.change0.created) ||
                            (change1_s4.valid && result_s4.change1.created));
  assign anchor_first_s4 = (change0_s4.valid && result_s4.change0.created) ? change0_s4.key :
                                                                             change1_s4.key;
  assign anchor_new_s4 = {anchor_first_s4[KeyW-1:LeafBitW], LeafBitW'(0)} - AnchorBack;

  logic [NumBookSides-1:0] anchor_valid_d;
  key_t [NumBookSides-1:0] anchor_key_d;

  always_comb begin
    anchor_valid_d = anchor_valid_q;
    anchor_key_d   = anchor_key_q;
    if (anchor_set_s4) begin
      anchor_valid_d[side_bs_s4] = 1'b1;
      anchor_key_d[side_bs_s4]   = anchor_new_s4;
    end
    if (result_s4.valid) begin
      if (result_s4.kind == LadClear) begin
        anchor_valid_d[book_side(result_s4.book, SideBid)] = 1'b0;
        anchor_valid_d[book_side(result_s4.book, SideAsk)] = 1'b0;
      end else if (result_s4.committed && (result_s4.status.count == '0) &&
                   result_s4.status.horizon_inf) begin
        anchor_valid_d[book_side(result_s4.book, result_s4.side)] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      anchor_valid_q <= '0;
    end else begin
      anchor_valid_q <= anchor_valid_d;
    end
  end

  // The anchor key means nothing while its valid bit is clear
  always_ff @(posedge clk) begin
    anchor_key_q <= anchor_key_d;
  end

  // Both anchors of the selected book are taken in S+2, so the window check
  // in S+3 starts from flops
  always_ff @(posedge clk) begin
    if (ordtab_sched_sel_valid_s2) begin
      for (int s = 0; s < 2; s++) begin
        sel_anchor_valid_q[s] <= anchor_valid_d[book_side(ordtab_sched_sel_book_s2, s[0])];
        sel_anchor_key_q[s]   <= anchor_key_d[book_side(ordtab_sched_sel_book_s2, s[0])];
      end
    end
  end

endmodule
