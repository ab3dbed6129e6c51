// =============================================================================
// sdw_sched_refill_ctx.sv : one refill context and its level slots
// =============================================================================

module sdw_sched_refill_ctx
  import sdw_pkg::*;
#(
    parameter int unsigned CtxW    = 3,
    parameter int unsigned Entries = 4
) (
    input logic clk,
    input logic rst_n,
    input logic refill_ctx_phase_odd,

    // Passes
    input logic                refill_ctx_live_valid,
    input book_side_t          refill_ctx_live_side,
    input level_change_t       refill_ctx_live_change0,
    input level_change_t       refill_ctx_live_change1,
    input logic          [1:0] refill_ctx_live_ovf,
    input logic                refill_ctx_last_valid,
    input book_side_t          refill_ctx_last_side,
    input level_change_t       refill_ctx_last_change0,
    input level_change_t       refill_ctx_last_change1,
    input logic          [1:0] refill_ctx_last_ovf,

    // New search
    input logic                  refill_ctx_issue,
    input book_side_t            refill_ctx_issue_side,
    input key_t                  refill_ctx_issue_search,
    input logic                  refill_ctx_issue_pred_valid,
    input logic       [CtxW-1:0] refill_ctx_issue_pred,
    input logic                  refill_ctx_issue_partner_valid,
    input logic       [CtxW-1:0] refill_ctx_issue_partner,
    input logic                  refill_ctx_issue_ovf,
    input logic                  refill_ctx_issue_bound_valid,
    input key_t                  refill_ctx_issue_bound,
    input logic                  refill_ctx_narrow,

    // Bitmap result
    input logic       refill_ctx_found_first,
    input logic       refill_ctx_found_second,
    input logic [2:0] refill_ctx_found_num,
    input logic       refill_ctx_found_exhausted,
    input key_t [3:0] refill_ctx_found_keys,
    input logic       refill_ctx_ovf_levels,

    // Overflow search
    input logic         refill_ctx_ovf_grant,
    input logic         refill_ctx_ovf_return,
    input logic   [1:0] refill_ctx_ovf_num,
    input logic         refill_ctx_ovf_exhausted,
    input level_t       refill_ctx_ovf_level0,
    input level_t       refill_ctx_ovf_level1,

    // Level reads
    input logic   refill_ctx_read_issue,
    input logic   refill_ctx_read_bank,
    input logic   refill_ctx_read_return,
    input qty_t   refill_ctx_read_qty,
    input count_t refill_ctx_read_count,

    // Retire
    input logic       refill_ctx_kill,
    input logic       refill_ctx_switch_clear,
    input logic       refill_ctx_pred_alive,
    input logic       refill_ctx_append,
    input logic [1:0] refill_ctx_append_taken,
    input logic       refill_ctx_append_accepted,

    // State
    output logic                        ctx_refill_active,
    output logic                        ctx_refill_searching,
    output logic                        ctx_refill_formed,
    output logic                        ctx_refill_ovf_wait,
    output logic                        ctx_refill_ovf_want,
    output logic                        ctx_refill_ovf_tail,
    output book_side_t                  ctx_refill_side,
    output key_t                        ctx_refill_search,
    output logic                        ctx_refill_pred_valid,
    output logic       [      CtxW-1:0] ctx_refill_pred,
    output logic                        ctx_refill_partner_valid,
    output logic       [      CtxW-1:0] ctx_refill_partner,
    output logic                        ctx_refill_exhausted,
    output key_t                        ctx_refill_end_key,
    output key_t                        ctx_refill_last_key,
    output logic                        ctx_refill_cap_valid,
    output logic       [           2:0] ctx_refill_entries,
    output logic       [           2:0] ctx_refill_covered,
    output logic       [           1:0] ctx_refill_ready,
    output logic       [           1:0] ctx_refill_known,
    output level_t                      ctx_refill_level0,
    output level_t                      ctx_refill_level1,
    output logic                        ctx_refill_unread_valid,
    output key_t                        ctx_refill_unread_key,
    output bank_mask_t                  ctx_refill_bank_unread_valid,
    output key_t       [LevelBanks-1:0] ctx_refill_bank_unread_key,
    output logic                        ctx_refill_bound_valid,
    output logic                        ctx_refill_bound_hit
);

  localparam int unsigned FoundW = 4;

  typedef logic [Entries-1:0] slot_mask_t;

  function automatic logic key_lt(input key_t a, input key_t b);
    return $signed(a) < $signed(b);
  endfunction

  function automatic count_t count_delta(input logic [1:0] dcount);
    return {{(CountW - 2) {dcount[1]}}, dcount};
  endfunction

  // ---------------------------------------------------------------------------
  // Context registers
  // ---------------------------------------------------------------------------
  logic                                  active_q;
  logic                                  searching_q;
  logic                                  formed_q;
  book_side_t                            side_q;
  key_t                                  search_q;
  logic                                  pred_valid_q;
  logic       [   CtxW-1:0]              pred_q;
  logic                                  partner_valid_q;
  logic       [   CtxW-1:0]              partner_q;
  logic                                  exhausted_q;
  key_t                                  end_key_q;
  logic                                  cap_valid_q;
  key_t                                  cap_key_q;
  logic                                  ovf_wait_q;
  logic                                  ovf_sent_q;
  logic                                  ovf_tail_q;
  logic                                  bound_valid_q;
  key_t                                  bound_q;
  logic                                  bound_hit_q;

  // Slots hold levels after the search key in no particular order. While a
  // read is out, a slot's quantity and count hold the changes it misses.
  slot_mask_t                            slot_valid_q;
  slot_mask_t                            slot_known_q;
  slot_mask_t                            slot_issued_q;
  slot_mask_t                            slot_ovf_q;
  key_t       [Entries-1:0]              slot_key_q;
  qty_t       [Entries-1:0]              slot_qty_q;
  count_t     [Entries-1:0]              slot_count_q;

  // ---------------------------------------------------------------------------
  // Slot order
  // ---------------------------------------------------------------------------
  logic       [Entries-1:0][Entries-1:0] slot_before;
  logic       [Entries-1:0][        1:0] slot_rank;
  slot_mask_t                            slot_first;
  slot_mask_t                            slot_second;
  slot_mask_t                            slot_last;
  logic       [        2:0]              slot_total;

  always_comb begin
    for (int s = 0; s < Entries; s++) begin
      for (int t = 0; t < Entries; t++) begin
        slot_before[s][t] = slot_valid_q[s] && (s != t) && key_lt(slot_key_q[s], slot_key_q[t]);
      end
    end
    slot_total = '0;
    for (int s = 0; s < Entries; s++) slot_total = slot_total + 3'(slot_valid_q[s]);
    for (int s = 0; s < Entries; s++) begin
      slot_rank[s] = '0;
      for (int t = 0; t < Entries; t++) slot_rank[s] = slot_rank[s] + 2'(slot_before[t][s]);
      slot_first[s]  = slot_valid_q[s] && (slot_rank[s] == 2'd0);
      slot_second[s] = slot_valid_q[s] && (slot_rank[s] == 2'd1);
      slot_last[s]   = slot_valid_q[s] && (3'(slot_rank[s]) == (slot_total - 3'd1));
    end
  end

  // Best slot of a subset
  function automatic slot_mask_t best_of(input slot_mask_t subset,
                                         input logic [Entries-1:0][Entries-1:0] earlier);
    slot_mask_t best;
    for (int s = 0; s < Entries; s++) begin
      best[s] = subset[s];
      for (int t = 0; t < Entries; t++) begin
        if (subset[t] && earlier[t][s]) best[s] = 1'b0;
      end
    end
    return best;
  endfunction

  function automatic key_t key_of(input slot_mask_t pick, input key_t [Entries-1:0] keys);
    key_t key;
    key = '0;
    for (int s = 0; s < Entries; s++) key = key | (keys[s] & {KeyW{pick[s]}});
    return key;
  endfunction

  // ---------------------------------------------------------------------------
  // Region
  // ---------------------------------------------------------------------------
  // A key belongs to the context when it lies after the search key, not past
  // the end of a formed window search and before the cap
  function automatic logic in_region(input key_t key, input key_t search, input logic formed,
                                     input logic exhausted, input key_t end_key,
                                     input logic cap_valid, input key_t cap_key);
    return key_lt(search, key) && !(formed && !exhausted && key_lt(end_key, key)) &&
        !(cap_valid && !key_lt(key, cap_key));
  endfunction

  // ---------------------------------------------------------------------------
  // Pass of this cycle
  // ---------------------------------------------------------------------------
  // Odd cycles carry the live pass. An even cycle applies the last pass to a
  // new search, which the bitmap read misses, and the overflow changes of the
  // last pass to an overflow result, which was taken before them.
  logic                pass_valid;
  level_change_t [1:0] pass_change;
  logic          [1:0] pass_use;
  logic          [1:0] last_hit_side;
  logic                merge;

  assign merge = refill_ctx_ovf_return && active_q && ovf_sent_q && !refill_ctx_phase_odd;

  always_comb begin
    pass_change[0] = refill_ctx_phase_odd ? refill_ctx_live_change0 : refill_ctx_last_change0;
    pass_change[1] = refill_ctx_phase_odd ? refill_ctx_live_change1 : refill_ctx_last_change1;
    pass_valid = refill_ctx_phase_odd ?
        (refill_ctx_live_valid && (refill_ctx_live_side == side_q)) :
        (refill_ctx_last_valid && (refill_ctx_last_side == side_q));
    for (int c = 0; c < 2; c++) begin
      if (refill_ctx_phase_odd) begin
        pass_use[c] = pass_valid && pass_change[c].valid && !(refill_ctx_live_ovf[c] && ovf_wait_q);
      end else begin
        pass_use[c] = pass_valid && pass_change[c].valid && refill_ctx_last_ovf[c] && merge;
      end
    end
    last_hit_side[0] = refill_ctx_last_valid && (refill_ctx_last_side == side_q) &&
                       refill_ctx_last_change0.valid;
    last_hit_side[1] = refill_ctx_last_valid && (refill_ctx_last_side == side_q) &&
                       refill_ctx_last_change1.valid;
  end

  // Changes of the pass at each slot. The two changes of a pass have
  // different keys, and every slot lies after the search key, so a key match
  // alone finds the one change of a slot.
  slot_mask_t               slot_hit;
  qty_t       [Entries-1:0] slot_dqty;
  count_t     [Entries-1:0] slot_dcount;
  qty_t       [Entries-1:0] slot_last_dqty;
  count_t     [Entries-1:0] slot_last_dcount;

  always_comb begin
    for (int s = 0; s < Entries; s++) begin
      slot_hit[s]         = 1'b0;
      slot_dqty[s]        = '0;
      slot_dcount[s]      = '0;
      slot_last_dqty[s]   = '0;
      slot_last_dcount[s] = '0;
      for (int c = 1; c >= 0; c--) begin
        if (pass_use[c] && slot_valid_q[s] && (pass_change[c].key == slot_key_q[s])) begin
          slot_hit[s]    = 1'b1;
          slot_dqty[s]   = pass_change[c].dqty[QtyW-1:0];
          slot_dcount[s] = count_delta(pass_change[c].dcount);
        end
      end
      if (last_hit_side[0] && (refill_ctx_last_change0.key == slot_key_q[s])) begin
        slot_last_dqty[s]   = refill_ctx_last_change0.dqty[QtyW-1:0];
        slot_last_dcount[s] = count_delta(refill_ctx_last_change0.dcount);
      end else if (last_hit_side[1] && (refill_ctx_last_change1.key == slot_key_q[s])) begin
        slot_last_dqty[s]   = refill_ctx_last_change1.dqty[QtyW-1:0];
        slot_last_dcount[s] = count_delta(refill_ctx_last_change1.dcount);
      end
    end
  end

  // A new level of the pass in the region that no slot holds. At most one
  // change of a pass creates a level.
  logic          create_valid;
  // The valid bit is taken from the pass, not from this copy
  /* verilator lint_off UNUSEDSIGNAL */
  level_change_t create_change;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          create_ovf;

  always_comb begin
    create_valid  = 1'b0;
    create_change = pass_change[0];
    create_ovf    = refill_ctx_phase_odd ? refill_ctx_live_ovf[0] : refill_ctx_last_ovf[0];
    for (int c = 1; c >= 0; c--) begin
      if (pass_use[c] && (pass_change[c].dcount == 2'b01)) begin
        create_valid  = 1'b1;
        create_change = pass_change[c];
        create_ovf    = refill_ctx_phase_odd ? refill_ctx_live_ovf[c] : refill_ctx_last_ovf[c];
      end
    end
    for (int s = 0; s < Entries; s++) begin
      if (slot_valid_q[s] && (slot_key_q[s] == create_change.key)) create_valid = 1'b0;
    end
    if (!in_region(
            create_change.key, search_q, formed_q, exhausted_q, end_key_q, cap_valid_q, cap_key_q
        )) begin
      create_valid = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Reads
  // ---------------------------------------------------------------------------
  slot_mask_t                  slot_unread;
  slot_mask_t                  unread_best;
  slot_mask_t [LevelBanks-1:0] bank_unread_best;
  slot_mask_t [LevelBanks-1:0] slot_in_bank;
  slot_mask_t                  read_pick;
  slot_mask_t                  read_out_q;
  slot_mask_t                  read_back;

  always_comb begin
    for (int s = 0; s < Entries; s++) begin
      slot_unread[s] = slot_valid_q[s] && !slot_known_q[s] && !slot_issued_q[s];
    end
    unread_best = best_of(slot_unread, slot_before);
    for (int bank = 0; bank < LevelBanks; bank++) begin
      for (int s = 0; s < Entries; s++) begin
        slot_in_bank[bank][s] = slot_unread[s] && (slot_key_q[s][0] == bank[0]);
      end
      bank_unread_best[bank] = best_of(slot_in_bank[bank], slot_before);
    end
  end

  always_comb begin
    read_pick = refill_ctx_read_issue ? bank_unread_best[refill_ctx_read_bank] : '0;
    for (int s = 0; s < Entries; s++) begin
      read_back[s] = refill_ctx_read_return && read_out_q[s] && slot_valid_q[s] &&
                     slot_issued_q[s] && !slot_known_q[s];
    end
  end

  // ---------------------------------------------------------------------------
  // Bitmap result
  // ---------------------------------------------------------------------------
  // The first context of a pair takes found levels 0 and 1 and its partner
  // levels 2 and 3, while a context without a partner takes all four. Of the
  // levels created while the search was in flight, the best one or two are
  // kept and the context is capped at the next, so that a stream of new
  // levels past the horizon cannot stop the refill.
  logic                    form;
  logic                    form_second;
  logic                    form_empty;
  logic       [       2:0] form_first;
  logic       [       2:0] form_limit;
  logic       [       2:0] form_count;
  key_t                    form_search;
  logic                    form_exhausted;
  key_t                    form_end_key;
  logic                    form_bound_cut;
  logic       [       2:0] bound_kept;
  slot_mask_t              slot_found;
  logic                    form_cap_valid;
  key_t                    form_cap_key;
  key_t       [FoundW-1:0] form_keys;
  logic       [FoundW-1:0] form_take;
  slot_mask_t              keep_candidate;
  slot_mask_t              keep_best;
  slot_mask_t              keep_next;
  logic                    keep_valid;
  key_t                    keep_key;
  qty_t                    keep_qty;
  count_t                  keep_count;
  logic                    keep_next_valid;
  key_t                    keep_next_key;
  qty_t                    keep_next_qty;
  count_t                  keep_next_count;
  logic                    keep_next_ovf;
  slot_mask_t              keep_third;
  logic                    keep_pair;
  logic                    pair_cap_valid;
  key_t                    pair_cap_key;
  logic       [FoundW-1:0] pair_take;
  logic       [       2:0] pair_count;
  logic       [       2:0] keep_slot;
  logic                    keep_fits;
  logic                    keep_cap_valid;
  key_t                    keep_cap_key;

  assign form_second = refill_ctx_found_second;
  assign form = (refill_ctx_found_first || refill_ctx_found_second) && active_q;
  assign form_empty = refill_ctx_found_second && (refill_ctx_found_num <= 3'd2);

  always_comb begin
    form_first = form_second ? 3'd2 : 3'd0;
    form_limit = (form_second || partner_valid_q) ? 3'd2 : 3'd4;
    form_count = '0;
    if (refill_ctx_found_num > form_first) form_count = refill_ctx_found_num - form_first;
    if (form_count > form_limit) form_count = form_limit;
    for (int f = 0; f < FoundW; f++) form_keys[f] = refill_ctx_found_keys[2'(f+int'(form_first))];
    form_search = form_second ? refill_ctx_found_keys[1] : search_q;
    form_exhausted = refill_ctx_found_exhausted &&
                     (refill_ctx_found_num <= (form_first + form_limit));
    form_end_key = (form_count != '0) ? form_keys[2'(form_count-3'd1)] : form_search;
    form_cap_valid = cap_valid_q;
    form_cap_key = cap_key_q;

    // A bounded search that reaches its bound stops there and knows every
    // level up to the bound
    form_bound_cut = 1'b0;
    bound_kept = '0;
    for (int f = 0; f < FoundW; f++) begin
      if ((3'(f) < form_count) && !key_lt(bound_q, form_keys[f])) bound_kept = 3'(f + 1);
    end
    if (bound_valid_q) begin
      if ((bound_kept != form_count) || form_exhausted) begin
        form_bound_cut = 1'b1;
        form_count     = bound_kept;
        form_exhausted = 1'b0;
        form_end_key   = bound_q;
        if (!form_cap_valid || key_lt(bound_q + key_t'(1), form_cap_key)) begin
          form_cap_valid = 1'b1;
          form_cap_key   = bound_q + key_t'(1);
        end
      end
    end

    // Levels created while searching
    for (int s = 0; s < Entries; s++) begin
      slot_found[s] = 1'b0;
      for (int f = 0; f < FoundW; f++) begin
        if ((3'(f) < form_count) && (form_keys[f] == slot_key_q[s])) slot_found[s] = 1'b1;
      end
      keep_candidate[s] = slot_valid_q[s] && slot_known_q[s] && (slot_count_q[s] != '0) &&
                          !slot_found[s] &&
                          !(slot_ovf_q[s] && form_exhausted && refill_ctx_ovf_levels) &&
                          in_region(slot_key_q[s], form_search, 1'b1, form_exhausted, form_end_key,
                                    form_cap_valid, form_cap_key);
    end
    keep_best  = best_of(keep_candidate, slot_before);
    keep_next  = best_of(keep_candidate & ~keep_best, slot_before);
    keep_valid = |keep_best;
    keep_key   = key_of(keep_best, slot_key_q);
    keep_qty   = '0;
    keep_count = '0;
    for (int s = 0; s < Entries; s++) begin
      keep_qty   = keep_qty | (slot_qty_q[s] & {QtyW{keep_best[s]}});
      keep_count = keep_count | (slot_count_q[s] & {CountW{keep_best[s]}});
    end
    keep_next_valid = |keep_next;
    keep_next_key   = key_of(keep_next, slot_key_q);
    keep_next_qty   = '0;
    keep_next_count = '0;
    keep_next_ovf   = |(keep_next & slot_ovf_q);
    for (int s = 0; s < Entries; s++) begin
      keep_next_qty   = keep_next_qty | (slot_qty_q[s] & {QtyW{keep_next[s]}});
      keep_next_count = keep_next_count | (slot_count_q[s] & {CountW{keep_next[s]}});
    end
    keep_third = best_of(keep_candidate & ~keep_best & ~keep_next, slot_before);

    // Two created levels are kept when they fit beside the found ones, and
    // the context is then capped at the third
    pair_cap_valid = form_cap_valid;
    pair_cap_key = form_cap_key;
    if ((keep_third != '0) && (!pair_cap_valid || key_lt(
            key_of(keep_third, slot_key_q), pair_cap_key
        ))) begin
      pair_cap_valid = 1'b1;
      pair_cap_key   = key_of(keep_third, slot_key_q);
    end
    pair_count = '0;
    for (int f = 0; f < FoundW; f++) begin
      pair_take[f] = (3'(f) < form_count) &&
          !(pair_cap_valid && !key_lt(form_keys[f], pair_cap_key));
      pair_count = pair_count + 3'(pair_take[f]);
    end
    keep_pair = keep_next_valid && ((pair_count + 3'd2) <= 3'(Entries));

    if (keep_next_valid && !keep_pair && (!form_cap_valid || key_lt(
            keep_next_key, form_cap_key
        ))) begin
      form_cap_valid = 1'b1;
      form_cap_key   = keep_next_key;
    end

    // Found levels before the cap
    for (int f = 0; f < FoundW; f++) begin
      form_take[f] = (3'(f) < form_count) &&
          !(form_cap_valid && !key_lt(form_keys[f], form_cap_key));
    end
    keep_slot = '0;
    for (int f = 0; f < FoundW; f++) keep_slot = keep_slot + 3'(form_take[f]);

    // The kept level takes the next slot, or the deepest found level's
    keep_fits      = keep_valid;
    keep_cap_valid = 1'b0;
    keep_cap_key   = keep_key;
    if (keep_pair) begin
      form_take      = pair_take;
      keep_slot      = pair_count;
      form_cap_valid = pair_cap_valid;
      form_cap_key   = pair_cap_key;
    end else if (keep_valid && (keep_slot == 3'(Entries))) begin
      if (key_lt(keep_key, form_keys[Entries-1])) begin
        keep_slot      = 3'(Entries - 1);
        keep_cap_valid = 1'b1;
        keep_cap_key   = form_keys[Entries-1];
      end else begin
        keep_fits      = 1'b0;
        keep_cap_valid = 1'b1;
      end
    end
    if (keep_cap_valid && (!form_cap_valid || key_lt(keep_cap_key, form_cap_key))) begin
      form_cap_valid = 1'b1;
      form_cap_key   = keep_cap_key;
    end
  end

  // ---------------------------------------------------------------------------
  // Overflow result
  // ---------------------------------------------------------------------------
  // Overflow levels lie past every window level of the context. The last
  // pass's overflow changes are added to them, and a level that pass created
  // caps the context instead of taking a slot.
  level_t     [1:0] merge_level;
  logic       [1:0] merge_take;
  qty_t       [1:0] merge_qty;
  count_t     [1:0] merge_count;
  logic             merge_exhausted;
  logic             merge_cap_valid;
  key_t             merge_cap_key;
  slot_mask_t [1:0] merge_slot;
  slot_mask_t       merge_free;

  always_comb begin
    merge_level[0]  = refill_ctx_ovf_level0;
    merge_level[1]  = refill_ctx_ovf_level1;
    merge_exhausted = refill_ctx_ovf_exhausted || (refill_ctx_ovf_num != 2'd2);
    merge_cap_valid = cap_valid_q;
    merge_cap_key   = cap_key_q;
    for (int f = 0; f < 2; f++) begin
      qty_t   dqty;
      count_t dcount;
      dqty   = '0;
      dcount = '0;
      for (int c = 1; c >= 0; c--) begin
        if (pass_use[c] && (pass_change[c].key == merge_level[f].key)) begin
          dqty   = pass_change[c].dqty[QtyW-1:0];
          dcount = count_delta(pass_change[c].dcount);
        end
      end
      merge_qty[f]   = merge_level[f].qty + dqty;
      merge_count[f] = merge_level[f].count + dcount;
    end
    if (merge && pass_use[0] && (pass_change[0].dcount == 2'b01) &&
        (pass_change[0].key != merge_level[0].key) && (pass_change[0].key != merge_level[1].key) &&
        key_lt(
            search_q, pass_change[0].key
        ) && (!merge_cap_valid || key_lt(
            pass_change[0].key, merge_cap_key
        ))) begin
      merge_cap_valid = 1'b1;
      merge_cap_key   = pass_change[0].key;
    end
    if (merge && pass_use[1] && (pass_change[1].dcount == 2'b01) &&
        (pass_change[1].key != merge_level[0].key) && (pass_change[1].key != merge_level[1].key) &&
        key_lt(
            search_q, pass_change[1].key
        ) && (!merge_cap_valid || key_lt(
            pass_change[1].key, merge_cap_key
        ))) begin
      merge_cap_valid = 1'b1;
      merge_cap_key   = pass_change[1].key;
    end

    // Free slots in order, and a level that finds none caps the context
    merge_slot = '0;
    for (int f = 0; f < 2; f++) begin
      merge_take[f] = merge && (2'(f) < refill_ctx_ovf_num) && (merge_count[f] != '0) &&
          key_lt(search_q, merge_level[f].key) &&
          !(merge_cap_valid && !key_lt(merge_level[f].key, merge_cap_key));
    end
    merge_free = ~slot_valid_q;
    for (int f = 0; f < 2; f++) begin
      if (merge_take[f]) begin
        merge_slot[f] = merge_free & ~(merge_free - slot_mask_t'(1));
        merge_free    = merge_free & ~merge_slot[f];
        if (merge_slot[f] == '0) begin
          merge_take[f] = 1'b0;
          if (!merge_cap_valid || key_lt(merge_level[f].key, merge_cap_key)) begin
            merge_cap_valid = 1'b1;
            merge_cap_key   = merge_level[f].key;
          end
        end
      end
    end
    for (int f = 1; f >= 0; f--) begin
      if (merge_cap_valid && !key_lt(merge_level[f].key, merge_cap_key)) begin
        merge_take[f] = 1'b0;
        merge_slot[f] = '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // New level from the pass
  // ---------------------------------------------------------------------------
  // A full context keeps its best levels and is capped at the first level it
  // cannot hold
  slot_mask_t create_slot;
  slot_mask_t create_free;
  logic       create_cap_valid;
  key_t       create_cap_key;
  key_t       deepest_key;

  assign deepest_key = key_of(slot_last, slot_key_q);

  assign create_free = ~slot_valid_q;

  always_comb begin
    create_slot      = '0;
    create_cap_valid = 1'b0;
    create_cap_key   = create_change.key;
    if (create_valid && !merge) begin
      if (create_free != '0) begin
        create_slot = create_free & ~(create_free - slot_mask_t'(1));
      end else if (key_lt(create_change.key, deepest_key)) begin
        create_slot      = slot_last;
        create_cap_valid = 1'b1;
        create_cap_key   = deepest_key;
      end else begin
        create_cap_valid = 1'b1;
      end
    end
    if (create_cap_valid && cap_valid_q && !key_lt(create_cap_key, cap_key_q)) begin
      create_cap_valid = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Issue
  // ---------------------------------------------------------------------------
  // The pass just before the search is already past the bitmap read, so a
  // level it created is held from the start
  logic          issue_create;
  /* verilator lint_off UNUSEDSIGNAL */
  level_change_t issue_change;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          issue_change_ovf;

  always_comb begin
    issue_create     = 1'b0;
    issue_change     = refill_ctx_last_change0;
    issue_change_ovf = refill_ctx_last_ovf[0];
    if (refill_ctx_last_valid && (refill_ctx_last_side == refill_ctx_issue_side)) begin
      if (refill_ctx_last_change1.valid && (refill_ctx_last_change1.dcount == 2'b01) &&
          !(refill_ctx_last_ovf[1] && refill_ctx_issue_ovf) &&
          key_lt(
              refill_ctx_issue_search, refill_ctx_last_change1.key
          )) begin
        issue_create     = 1'b1;
        issue_change     = refill_ctx_last_change1;
        issue_change_ovf = refill_ctx_last_ovf[1];
      end
      if (refill_ctx_last_change0.valid && (refill_ctx_last_change0.dcount == 2'b01) &&
          !(refill_ctx_last_ovf[0] && refill_ctx_issue_ovf) &&
          key_lt(
              refill_ctx_issue_search, refill_ctx_last_change0.key
          )) begin
        issue_create     = 1'b1;
        issue_change     = refill_ctx_last_change0;
        issue_change_ovf = refill_ctx_last_ovf[0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Append
  // ---------------------------------------------------------------------------
  slot_mask_t append_clear;
  key_t       append_search;
  logic       append_left;

  always_comb begin
    append_clear  = '0;
    append_search = search_q;
    if (refill_ctx_append && (refill_ctx_append_taken != '0)) begin
      append_clear  = slot_first;
      append_search = key_of(slot_first, slot_key_q);
      if (refill_ctx_append_taken == 2'd2) begin
        append_clear  = slot_first | slot_second;
        append_search = key_of(slot_second, slot_key_q);
      end
    end
    append_left = (slot_valid_q & ~append_clear) != '0;
  end

  // ---------------------------------------------------------------------------
  // Slot registers
  // ---------------------------------------------------------------------------
  slot_mask_t               slot_gone;
  slot_mask_t               slot_valid_next;
  slot_mask_t               slot_load;
  slot_mask_t               slot_value_en;
  qty_t       [Entries-1:0] slot_qty_next;
  count_t     [Entries-1:0] slot_count_next;

  // Values of the slots that keep their level
  always_comb begin
    for (int s = 0; s < Entries; s++) begin
      slot_value_en[s]   = 1'b0;
      slot_qty_next[s]   = slot_qty_q[s] + slot_dqty[s];
      slot_count_next[s] = slot_count_q[s] + slot_dcount[s];
      if (read_back[s]) begin
        slot_value_en[s]   = 1'b1;
        slot_qty_next[s]   = refill_ctx_read_qty + slot_qty_q[s] + slot_dqty[s];
        slot_count_next[s] = refill_ctx_read_count + slot_count_q[s] + slot_dcount[s];
      end else if (read_pick[s]) begin
        slot_value_en[s]   = 1'b1;
        slot_qty_next[s]   = slot_last_dqty[s] + slot_dqty[s];
        slot_count_next[s] = slot_last_dcount[s] + slot_dcount[s];
      end else if (slot_hit[s] && (slot_known_q[s] || slot_issued_q[s])) begin
        slot_value_en[s] = 1'b1;
      end
      slot_gone[s] = append_clear[s] ||
                     ((read_back[s] || (slot_known_q[s] && slot_hit[s])) &&
                      (slot_count_next[s] == '0));
    end
  end

  always_comb begin
    for (int s = 0; s < Entries; s++) begin
      slot_load[s] = refill_ctx_issue || form || merge_slot[0][s] || merge_slot[1][s] ||
                     create_slot[s];
      if (refill_ctx_issue) begin
        slot_valid_next[s] = (s == 0) && issue_create;
      end else if (form) begin
        slot_valid_next[s] = ((s < FoundW) && form_take[s]) ||
                             (keep_fits && (keep_slot == 3'(s))) ||
                             (keep_pair && ((keep_slot + 3'd1) == 3'(s)));
      end else if (merge_slot[0][s] || merge_slot[1][s] || create_slot[s]) begin
        slot_valid_next[s] = 1'b1;
      end else begin
        slot_valid_next[s] = slot_valid_q[s] && !slot_gone[s];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= '0;
    end else begin
      slot_valid_q <= slot_valid_next;
    end
  end

  // A read returns one cycle after its issue. The slot that issued it is
  // marked, so the return needs no key compare, and a reload of the slot in
  // the issue cycle drops the mark.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_out_q <= '0;
    end else begin
      read_out_q <= read_pick & ~slot_load;
    end
  end

  for (genvar s = 0; s < Entries; s++) begin : g_slot
    logic form_kept;
    logic form_kept_next;

    assign form_kept      = keep_fits && (keep_slot == 3'(s));
    assign form_kept_next = keep_pair && ((keep_slot + 3'd1) == 3'(s));

    always_ff @(posedge clk) begin
      if (slot_load[s]) begin
        if (refill_ctx_issue) begin
          slot_key_q[s]    <= issue_change.key;
          slot_known_q[s]  <= 1'b1;
          slot_issued_q[s] <= 1'b0;
          slot_ovf_q[s]    <= issue_change_ovf;
          slot_qty_q[s]    <= issue_change.dqty[QtyW-1:0];
          slot_count_q[s]  <= count_delta(issue_change.dcount);
        end else if (form) begin
          slot_key_q[s]    <= form_kept_next ? keep_next_key :
                              form_kept ? keep_key : form_keys[s%FoundW];
          slot_known_q[s] <= form_kept || form_kept_next;
          slot_issued_q[s] <= 1'b0;
          slot_ovf_q[s]    <= form_kept_next ? keep_next_ovf :
                              (form_kept && |(keep_best & slot_ovf_q));
          slot_qty_q[s] <= form_kept_next ? keep_next_qty : keep_qty;
          slot_count_q[s] <= form_kept_next ? keep_next_count : keep_count;
        end else if (merge_slot[0][s] || merge_slot[1][s]) begin
          slot_key_q[s]    <= merge_slot[0][s] ? merge_level[0].key : merge_level[1].key;
          slot_known_q[s]  <= 1'b1;
          slot_issued_q[s] <= 1'b0;
          slot_ovf_q[s]    <= 1'b1;
          slot_qty_q[s]    <= merge_slot[0][s] ? merge_qty[0] : merge_qty[1];
          slot_count_q[s]  <= merge_slot[0][s] ? merge_count[0] : merge_count[1];
        end else begin
          slot_key_q[s]    <= create_change.key;
          slot_known_q[s]  <= 1'b1;
          slot_issued_q[s] <= 1'b0;
          slot_ovf_q[s]    <= create_ovf;
          slot_qty_q[s]    <= create_change.dqty[QtyW-1:0];
          slot_count_q[s]  <= count_delta(create_change.dcount);
        end
      end else begin
        if (read_back[s]) slot_known_q[s] <= 1'b1;
        if (read_pick[s]) slot_issued_q[s] <= 1'b1;
        if (slot_value_en[s]) begin
          slot_qty_q[s]   <= slot_qty_next[s];
          slot_count_q[s] <= slot_count_next[s];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Context registers
  // ---------------------------------------------------------------------------
  logic active_clear;
  logic cap_set;
  key_t cap_set_key;

  assign active_clear = refill_ctx_kill || (form && form_empty) ||
                        refill_ctx_switch_clear ||
                        (refill_ctx_append && (!refill_ctx_append_accepted || !append_left));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q    <= 1'b0;
      searching_q <= 1'b0;
    end else begin
      if (refill_ctx_issue) begin
        active_q    <= 1'b1;
        searching_q <= !refill_ctx_issue_ovf;
      end else begin
        if (active_clear) active_q <= 1'b0;
        if (refill_ctx_found_first || refill_ctx_found_second) searching_q <= 1'b0;
      end
    end
  end

  // Search and chain
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      partner_valid_q <= 1'b0;
      bound_valid_q   <= 1'b0;
    end else if (refill_ctx_issue) begin
      partner_valid_q <= refill_ctx_issue_partner_valid;
      bound_valid_q   <= refill_ctx_issue_bound_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (refill_ctx_issue) begin
      side_q    <= refill_ctx_issue_side;
      pred_q    <= refill_ctx_issue_pred;
      partner_q <= refill_ctx_issue_partner;
      bound_q   <= refill_ctx_issue_bound;
    end
  end

  always_ff @(posedge clk) begin
    if (refill_ctx_issue) begin
      search_q <= refill_ctx_issue_search;
    end else if (form && form_second && !form_empty) begin
      search_q <= form_search;
    end else if (refill_ctx_append && (refill_ctx_append_taken != '0)) begin
      search_q <= append_search;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pred_valid_q <= 1'b0;
    end else begin
      if (refill_ctx_issue) begin
        pred_valid_q <= refill_ctx_issue_pred_valid;
      end else if (!active_q || !refill_ctx_pred_alive) begin
        pred_valid_q <= 1'b0;
      end
    end
  end

  // Window search result
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      formed_q <= 1'b0;
      exhausted_q <= 1'b0;
      ovf_wait_q <= 1'b0;
    end else begin
      if (refill_ctx_issue) begin
        formed_q    <= refill_ctx_issue_ovf;
        exhausted_q <= refill_ctx_issue_ovf;
        ovf_wait_q  <= refill_ctx_issue_ovf;
      end else if (form && !form_empty) begin
        formed_q    <= 1'b1;
        exhausted_q <= form_exhausted;
        ovf_wait_q  <= form_exhausted && refill_ctx_ovf_levels;
      end else if (merge) begin
        exhausted_q <= merge_exhausted;
        ovf_wait_q  <= 1'b0;
      end else if (refill_ctx_narrow) begin
        exhausted_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (form && !form_empty) begin
      end_key_q <= form_end_key;
    end else if (merge) begin
      end_key_q <= refill_ctx_ovf_level1.key;
    end else if (refill_ctx_narrow) begin
      end_key_q <= ctx_refill_last_key;
    end
  end

  // Overflow search
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ovf_sent_q <= 1'b0;
    end else begin
      if (refill_ctx_issue) begin
        ovf_sent_q <= refill_ctx_ovf_grant;
      end else if (merge) begin
        ovf_sent_q <= 1'b0;
      end else if (refill_ctx_ovf_grant) begin
        ovf_sent_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ovf_tail_q <= 1'b0;
    end else begin
      if (refill_ctx_issue) begin
        ovf_tail_q <= 1'b0;
      end else if (merge) begin
        ovf_tail_q <= (refill_ctx_ovf_num == 2'd2) && !refill_ctx_ovf_exhausted;
      end
    end
  end

  // Cap
  always_comb begin
    cap_set     = 1'b0;
    cap_set_key = create_cap_key;
    if (form && !form_empty) begin
      cap_set     = form_cap_valid;
      cap_set_key = form_cap_key;
    end else if (merge) begin
      cap_set     = merge_cap_valid;
      cap_set_key = merge_cap_key;
    end else if (create_cap_valid) begin
      cap_set = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_valid_q <= 1'b0;
    end else begin
      if (refill_ctx_issue || refill_ctx_narrow) begin
        cap_valid_q <= 1'b0;
      end else if (cap_set) begin
        cap_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cap_set && !refill_ctx_issue) cap_key_q <= cap_set_key;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bound_hit_q <= 1'b0;
    end else begin
      if (refill_ctx_issue || refill_ctx_narrow) begin
        bound_hit_q <= 1'b0;
      end else if (form && !form_empty && form_bound_cut) begin
        bound_hit_q <= form_cap_valid && (form_cap_key == bound_q + key_t'(1));
      end else if (cap_set && (!cap_valid_q || key_lt(cap_set_key, cap_key_q))) begin
        bound_hit_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // State view
  // ---------------------------------------------------------------------------
  always_comb begin
    ctx_refill_active = active_q;
    ctx_refill_searching = searching_q;
    ctx_refill_formed = formed_q;
    ctx_refill_ovf_wait = ovf_wait_q;
    ctx_refill_ovf_want = active_q && ovf_wait_q && !ovf_sent_q;
    ctx_refill_ovf_tail = ovf_tail_q;
    ctx_refill_side = side_q;
    ctx_refill_search = search_q;
    ctx_refill_pred_valid = pred_valid_q;
    ctx_refill_pred = pred_q;
    ctx_refill_partner_valid = partner_valid_q;
    ctx_refill_partner = partner_q;
    ctx_refill_exhausted = exhausted_q;
    ctx_refill_end_key = end_key_q;
    ctx_refill_last_key = (slot_valid_q != '0) ? deepest_key : search_q;
    ctx_refill_cap_valid = cap_valid_q;
    ctx_refill_bound_valid = bound_valid_q;
    ctx_refill_bound_hit = bound_hit_q;
    ctx_refill_entries = slot_total;
    ctx_refill_covered = '0;
    for (int s = 0; s < Entries; s++) begin
      ctx_refill_covered = ctx_refill_covered +
                           3'(slot_valid_q[s] && (slot_known_q[s] || slot_issued_q[s]));
    end
    ctx_refill_ready[0]          = (slot_first == '0) ||
                                   ((slot_first & (slot_known_q | slot_issued_q)) != '0);
    ctx_refill_ready[1]          = (slot_second == '0) ||
                                   ((slot_second & (slot_known_q | slot_issued_q)) != '0);
    ctx_refill_known[0] = (slot_first & slot_known_q) != '0;
    ctx_refill_known[1] = (slot_second & slot_known_q) != '0;
    ctx_refill_level0 = '0;
    ctx_refill_level1 = '0;
    for (int s = 0; s < Entries; s++) begin
      if (slot_first[s])
        ctx_refill_level0 = '{key: slot_key_q[s], qty: slot_qty_q[s], count: slot_count_q[s]};
      if (slot_second[s])
        ctx_refill_level1 = '{key: slot_key_q[s], qty: slot_qty_q[s], count: slot_count_q[s]};
    end
    ctx_refill_unread_valid = active_q && formed_q && (unread_best != '0);
    ctx_refill_unread_key   = key_of(unread_best, slot_key_q);
    for (int bank = 0; bank < LevelBanks; bank++) begin
      ctx_refill_bank_unread_valid[bank] = active_q && formed_q && (bank_unread_best[bank] != '0);
      ctx_refill_bank_unread_key[bank]   = key_of(bank_unread_best[bank], slot_key_q);
    end
  end

endmodule
