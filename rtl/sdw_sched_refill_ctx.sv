// =============================================================================
// sdw_sched_refill_ctx.sv : one refill context and its level list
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
    input key_t   refill_ctx_read_key,
    input qty_t   refill_ctx_read_qty,
    input count_t refill_ctx_read_count,

    // Retire
    input logic       refill_ctx_kill,
    input logic       refill_ctx_switch,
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

  localparam int unsigned EntryW = $clog2(Entries);

  // ---------------------------------------------------------------------------
  // Context state
  // ---------------------------------------------------------------------------
  // An entry is a level after the search key. Found levels wait for their
  // stored value, while levels created after the bitmap read are known at once.
  typedef struct packed {
    logic   valid;
    key_t   key;
    logic   ovf;
    logic   known;
    logic   issued;
    qty_t   qty;
    count_t count;
    qty_t   acc_qty;
    count_t acc_count;
    qty_t   last_qty;
    count_t last_count;
  } entry_t;

  typedef entry_t [Entries-1:0] entry_list_t;

  typedef struct packed {
    logic            active;
    logic            searching;
    logic            formed;
    book_side_t      side;
    key_t            search;
    logic            pred_valid;
    logic [CtxW-1:0] pred;
    logic            partner_valid;
    logic [CtxW-1:0] partner;
    logic            exhausted;
    key_t            end_key;
    logic            cap_valid;
    key_t            cap_key;
    logic            ovf_wait;
    logic            ovf_sent;
    logic            ovf_tail;
    logic            bound_valid;
    key_t            bound;
    logic            bound_hit;
    entry_list_t     entries;
  } context_t;

  typedef struct packed {
    logic          valid;
    book_side_t    side;
    level_change_t change0;
    level_change_t change1;
    logic [1:0]    ovf;
  } pass_t;

  context_t ctx_q;
  context_t ctx_data_q;
  context_t ctx_next;
  logic     active_q;
  logic     searching_q;
  pass_t    live_pass;
  pass_t    last_pass;

  assign live_pass = '{
          valid: refill_ctx_live_valid,
          side: refill_ctx_live_side,
          change0: refill_ctx_live_change0,
          change1: refill_ctx_live_change1,
          ovf: refill_ctx_live_ovf
      };
  assign last_pass = '{
          valid: refill_ctx_last_valid,
          side: refill_ctx_last_side,
          change0: refill_ctx_last_change0,
          change1: refill_ctx_last_change1,
          ovf: refill_ctx_last_ovf
      };

  always_comb begin
    ctx_q           = ctx_data_q;
    ctx_q.active    = active_q;
    ctx_q.searching = searching_q;
  end

  // ---------------------------------------------------------------------------
  // List helpers
  // ---------------------------------------------------------------------------
  // The helpers take whole contexts and entries and read only some fields
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic key_gt(input key_t a, input key_t b);
    return $signed(a) > $signed(b);
  endfunction

  function automatic count_t count_delta(input logic [1:0] dcount);
    return {{(CountW - 2) {dcount[1]}}, dcount};
  endfunction

  function automatic logic in_region(input context_t ctx, input key_t key);
    logic in_range;
    in_range = key_gt(key, ctx.search);
    if (ctx.formed && !ctx.exhausted && key_gt(key, ctx.end_key)) in_range = 1'b0;
    if (ctx.cap_valid && !key_gt(ctx.cap_key, key)) in_range = 1'b0;
    return in_range;
  endfunction

  function automatic context_t lower_cap(input context_t ctx, input key_t key);
    context_t result;
    result = ctx;
    if (!ctx.cap_valid || key_gt(ctx.cap_key, key)) begin
      result.cap_valid = 1'b1;
      result.cap_key   = key;
      result.bound_hit = 1'b0;
    end
    return result;
  endfunction

  function automatic context_t insert_entry(input context_t ctx, input entry_t entry);
    context_t result;
    int       position;
    result   = ctx;
    position = 0;
    for (int i = 0; i < Entries; i++) begin
      if (ctx.entries[i].valid && key_gt(entry.key, ctx.entries[i].key)) position++;
    end
    if (position == Entries) begin
      result = lower_cap(ctx, entry.key);
    end else begin
      if (ctx.entries[Entries-1].valid) begin
        result = lower_cap(ctx, ctx.entries[Entries-1].key);
      end
      for (int i = Entries - 1; i > 0; i--) begin
        if (i > position) result.entries[i] = ctx.entries[i-1];
      end
      result.entries[position] = entry;
    end
    return result;
  endfunction

  function automatic context_t remove_entry(input context_t ctx, input int index);
    context_t result;
    result = ctx;
    for (int i = 0; i < Entries; i++) begin
      if (i >= index) begin
        result.entries[i] = (i == Entries - 1) ? '0 : ctx.entries[i+1];
      end
    end
    return result;
  endfunction

  // One level change of an event that passed while the context was live
  // A change sent to the overflow store before the overflow search is part of
  // the search result, so a context waiting for that search leaves it alone.
  function automatic context_t apply_change(input context_t ctx, input level_change_t change,
                                            input logic ovf);
    context_t result;
    entry_t   entry;
    logic     hit;
    int       index;
    result = ctx;
    hit    = 1'b0;
    index  = 0;
    if (change.valid && key_gt(change.key, ctx.search) && !(ovf && ctx.ovf_wait)) begin
      for (int i = 0; i < Entries; i++) begin
        if (ctx.entries[i].valid && (ctx.entries[i].key == change.key)) begin
          hit   = 1'b1;
          index = i;
        end
      end
      if (hit) begin
        entry = ctx.entries[index];
        if (entry.known) begin
          entry.qty   = entry.qty + change.dqty[QtyW-1:0];
          entry.count = entry.count + count_delta(change.dcount);
        end else if (entry.issued) begin
          entry.acc_qty   = entry.acc_qty + change.dqty[QtyW-1:0];
          entry.acc_count = entry.acc_count + count_delta(change.dcount);
        end
        result.entries[index] = entry;
        if (entry.known && (entry.count == '0)) begin
          result = remove_entry(result, index);
        end
      end else if (in_region(
              ctx, change.key
          ) && (change.dcount != 2'b00) && (!ctx.formed || (change.dcount == 2'b01))) begin
        entry       = '0;
        entry.valid = 1'b1;
        entry.key   = change.key;
        entry.ovf   = ovf;
        entry.known = 1'b1;
        entry.qty   = change.dqty[QtyW-1:0];
        entry.count = count_delta(change.dcount);
        result      = insert_entry(ctx, entry);
      end
    end
    return result;
  endfunction

  function automatic context_t apply_pass(input context_t ctx, input pass_t pass);
    context_t result;
    result = ctx;
    if (pass.valid && (pass.side == ctx.side)) begin
      result = apply_change(result, pass.change0, pass.ovf[0]);
      result = apply_change(result, pass.change1, pass.ovf[1]);
    end
    return result;
  endfunction

  // Overflow changes of the pass between the overflow search and its result
  function automatic context_t apply_ovf_pass(input context_t ctx, input pass_t pass);
    context_t result;
    result = ctx;
    if (pass.valid && (pass.side == ctx.side)) begin
      if (pass.ovf[0]) result = apply_change(result, pass.change0, 1'b1);
      if (pass.ovf[1]) result = apply_change(result, pass.change1, 1'b1);
    end
    return result;
  endfunction

  // Change of one pass at one key, for the read-time correction
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic entry_t pass_delta(input entry_t entry, input pass_t pass,
                                        input book_side_t side);
    entry_t result;
    result            = entry;
    result.last_qty   = '0;
    result.last_count = '0;
    if (pass.valid && (pass.side == side)) begin
      if (pass.change0.valid && (pass.change0.key == entry.key)) begin
        result.last_qty   = pass.change0.dqty[QtyW-1:0];
        result.last_count = count_delta(pass.change0.dcount);
      end else if (pass.change1.valid && (pass.change1.key == entry.key)) begin
        result.last_qty   = pass.change1.dqty[QtyW-1:0];
        result.last_count = count_delta(pass.change1.dcount);
      end
    end
    return result;
  endfunction

  // Key among the found levels a context takes
  function automatic logic found_in(input key_t key, input int unsigned first,
                                    input int unsigned count);
    logic hit;
    hit = 1'b0;
    for (int f = 0; f < 4; f++) begin
      if ((count > f) && (key == refill_ctx_found_keys[2'(first+f)])) hit = 1'b1;
    end
    return hit;
  endfunction

  // A search returns up to four levels. A pair of contexts splits them, the
  // first taking levels 0 and 1 and its partner levels 2 and 3 after level 1,
  // while a context without a partner takes all four.
  // Levels created after the bitmap read are kept, while changes to the found
  // levels are dropped because the level read or the last-pass term holds them.
  function automatic context_t form_context(input context_t ctx, input logic second);
    context_t    result;
    context_t    formed;
    entry_t      entry;
    int unsigned first;
    int unsigned limit;
    int unsigned count;
    int unsigned kept;
    first = second ? 2 : 0;
    limit = (second || ctx.partner_valid) ? 2 : 4;
    count = 0;
    if (int'(refill_ctx_found_num) > int'(first)) begin
      count = int'(refill_ctx_found_num) - first;
      if (count > limit) count = limit;
    end
    formed = ctx;
    formed.formed = 1'b1;
    formed.search = second ? refill_ctx_found_keys[1] : ctx.search;
    formed.exhausted = refill_ctx_found_exhausted &&
                       (int'(refill_ctx_found_num) <= int'(first + limit));
    formed.end_key = (count != 0) ? refill_ctx_found_keys[first+count-1] : formed.search;
    // A bounded search that reaches its bound, or the end of the window,
    // stops at the bound and is neither exhausted nor continued into the
    // overflow store. No level lies between its last found key and the
    // bound, so the region keeps that whole range, and bound_hit records
    // that the context knows every level up to the bound.
    if (ctx.bound_valid) begin
      kept = 0;
      for (int f = 0; f < 4; f++) begin
        if ((count > f) && !key_gt(refill_ctx_found_keys[2'(first+f)], ctx.bound)) begin
          kept = f + 1;
        end
      end
      if ((kept != count) || formed.exhausted) begin
        count            = kept;
        formed.exhausted = 1'b0;
        formed.end_key   = ctx.bound;
        formed           = lower_cap(formed, ctx.bound + key_t'(1));
        formed.bound_hit = !ctx.cap_valid || key_gt(ctx.cap_key, ctx.bound);
      end
    end
    formed.ovf_wait = formed.exhausted && refill_ctx_ovf_levels;
    formed.entries = '0;
    result = formed;
    for (int i = 0; i < Entries; i++) begin
      entry = ctx.entries[i];
      if (entry.valid && entry.known && (entry.count != '0) && !(entry.ovf && formed.ovf_wait) &&
          !found_in(entry.key, first, count) && in_region(
              formed, entry.key
          )) begin
        result = insert_entry(result, entry);
      end
    end
    for (int f = 0; f < 4; f++) begin
      entry       = '0;
      entry.valid = 1'b1;
      entry.key   = refill_ctx_found_keys[2'(first+f)];
      entry       = pass_delta(entry, last_pass, ctx.side);
      if ((count > f) && in_region(result, entry.key)) begin
        result = insert_entry(result, entry);
      end
    end
    return result;
  endfunction

  // The overflow search continues an exhausted window search. Its levels lie
  // beyond every level of the window, and the pass between the search and
  // its result is applied here when it is the last pass.
  function automatic context_t merge_overflow(input context_t ctx, input logic last_between);
    context_t result;
    entry_t   entry;
    result           = ctx;
    result.ovf_wait  = 1'b0;
    result.ovf_sent  = 1'b0;
    result.ovf_tail  = (refill_ctx_ovf_num == 2'd2) && !refill_ctx_ovf_exhausted;
    result.exhausted = refill_ctx_ovf_exhausted || (refill_ctx_ovf_num != 2'd2);
    result.end_key   = refill_ctx_ovf_level1.key;
    for (int f = 0; f < 2; f++) begin
      entry       = '0;
      entry.valid = 1'b1;
      entry.ovf   = 1'b1;
      entry.known = 1'b1;
      entry.key   = (f == 0) ? refill_ctx_ovf_level0.key : refill_ctx_ovf_level1.key;
      entry.qty   = (f == 0) ? refill_ctx_ovf_level0.qty : refill_ctx_ovf_level1.qty;
      entry.count = (f == 0) ? refill_ctx_ovf_level0.count : refill_ctx_ovf_level1.count;
      if ((int'(refill_ctx_ovf_num) > f) && in_region(result, entry.key)) begin
        result = insert_entry(result, entry);
      end
    end
    if (last_between) result = apply_ovf_pass(result, last_pass);
    return result;
  endfunction

  function automatic context_t advance_context(input context_t ctx, input int unsigned taken,
                                               input logic accepted);
    context_t result;
    result = ctx;
    if (taken != 0) begin
      result.search = ctx.entries[taken-1].key;
      for (int k = 0; k < 2; k++) begin
        if (k < int'(taken)) result = remove_entry(result, 0);
      end
    end
    if (!accepted || !result.entries[0].valid) result.active = 1'b0;
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Read selection
  // ---------------------------------------------------------------------------
  logic                              unread_found;
  logic [    EntryW-1:0]             unread_entry;
  logic [LevelBanks-1:0]             bank_found;
  logic [LevelBanks-1:0][EntryW-1:0] bank_entry;
  logic [    EntryW-1:0]             issue_entry;

  // The first unread level of each store bank, so a read can take the bank
  // that the event path leaves
  always_comb begin
    unread_found = 1'b0;
    unread_entry = '0;
    bank_found   = '0;
    bank_entry   = '0;
    for (int e = Entries - 1; e >= 0; e--) begin
      if (ctx_q.entries[e].valid && !ctx_q.entries[e].known && !ctx_q.entries[e].issued) begin
        unread_found = 1'b1;
        unread_entry = EntryW'(e);
        bank_found[ctx_q.entries[e].key[0]] = 1'b1;
        bank_entry[ctx_q.entries[e].key[0]] = EntryW'(e);
      end
    end
    issue_entry = bank_entry[refill_ctx_read_bank];
  end

  key_t last_key;

  always_comb begin
    last_key = ctx_q.search;
    for (int e = 0; e < Entries; e++) begin
      if (ctx_q.entries[e].valid) last_key = ctx_q.entries[e].key;
    end
  end

  // ---------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------
  context_t issue_ctx;

  always_comb begin
    issue_ctx               = '0;
    issue_ctx.active        = 1'b1;
    issue_ctx.searching     = 1'b1;
    issue_ctx.side          = refill_ctx_issue_side;
    issue_ctx.search        = refill_ctx_issue_search;
    issue_ctx.pred_valid    = refill_ctx_issue_pred_valid;
    issue_ctx.pred          = refill_ctx_issue_pred;
    issue_ctx.partner_valid = refill_ctx_issue_partner_valid;
    issue_ctx.partner       = refill_ctx_issue_partner;
    issue_ctx.bound_valid   = refill_ctx_issue_bound_valid;
    issue_ctx.bound         = refill_ctx_issue_bound;
    // A search that follows an overflow level skips the window
    if (refill_ctx_issue_ovf) begin
      issue_ctx.searching = 1'b0;
      issue_ctx.formed    = 1'b1;
      issue_ctx.exhausted = 1'b1;
      issue_ctx.ovf_wait  = 1'b1;
    end
    // The pass just before the search is already past the bitmap read
    issue_ctx = apply_pass(issue_ctx, last_pass);
  end

  always_comb begin
    ctx_next = ctx_q;

    // Read issue
    if (refill_ctx_read_issue) begin
      ctx_next.entries[issue_entry].issued    = 1'b1;
      ctx_next.entries[issue_entry].acc_qty   = ctx_q.entries[issue_entry].last_qty;
      ctx_next.entries[issue_entry].acc_count = ctx_q.entries[issue_entry].last_count;
    end

    // Read return
    if (refill_ctx_read_return) begin
      for (int e = 0; e < Entries; e++) begin
        if (ctx_next.entries[e].valid && ctx_next.entries[e].issued &&
            !ctx_next.entries[e].known && (ctx_next.entries[e].key == refill_ctx_read_key)) begin
          ctx_next.entries[e].known = 1'b1;
          ctx_next.entries[e].qty   = refill_ctx_read_qty + ctx_next.entries[e].acc_qty;
          ctx_next.entries[e].count = refill_ctx_read_count + ctx_next.entries[e].acc_count;
        end
      end
      for (int e = Entries - 1; e >= 0; e--) begin
        if (ctx_next.entries[e].valid && ctx_next.entries[e].known &&
            (ctx_next.entries[e].count == '0)) begin
          ctx_next = remove_entry(ctx_next, e);
        end
      end
    end

    // Bitmap result
    if (refill_ctx_found_first) begin
      ctx_next.searching = 1'b0;
      if (ctx_q.active) ctx_next = form_context(ctx_next, 1'b0);
    end
    if (refill_ctx_found_second) begin
      ctx_next.searching = 1'b0;
      if (refill_ctx_found_num <= 3'd2) begin
        ctx_next.active = 1'b0;
      end else if (ctx_q.active) begin
        ctx_next = form_context(ctx_next, 1'b1);
      end
    end

    // Overflow search
    if (refill_ctx_ovf_grant) ctx_next.ovf_sent = 1'b1;
    if (refill_ctx_ovf_return && ctx_q.active && ctx_q.ovf_sent) begin
      ctx_next = merge_overflow(ctx_next, !refill_ctx_phase_odd);
    end

    // Live event
    if (refill_ctx_phase_odd && ctx_q.active) begin
      for (int e = 0; e < Entries; e++) begin
        ctx_next.entries[e] = pass_delta(ctx_next.entries[e], live_pass, ctx_q.side);
      end
      ctx_next = apply_pass(ctx_next, live_pass);
    end

    // Retire and kill
    if (refill_ctx_kill) ctx_next.active = 1'b0;
    if (refill_ctx_switch && (ctx_q.ovf_wait || ctx_q.ovf_tail)) ctx_next.active = 1'b0;
    if (refill_ctx_append) begin
      ctx_next =
          advance_context(ctx_next, int'(refill_ctx_append_taken), refill_ctx_append_accepted);
    end

    // A capped context hands every key after its last level to a new search
    if (refill_ctx_narrow) begin
      ctx_next.exhausted = 1'b0;
      ctx_next.cap_valid = 1'b0;
      ctx_next.bound_hit = 1'b0;
      ctx_next.end_key   = last_key;
    end
    if (!ctx_q.pred_valid || !ctx_q.active || !refill_ctx_pred_alive) begin
      ctx_next.pred_valid = 1'b0;
    end

    // New search
    if (refill_ctx_issue) ctx_next = issue_ctx;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q    <= 1'b0;
      searching_q <= 1'b0;
    end else begin
      active_q    <= ctx_next.active;
      searching_q <= ctx_next.searching;
    end
  end

  // Context data is only read while the context is active or searching
  always_ff @(posedge clk) begin
    ctx_data_q <= ctx_next;
  end

  // ---------------------------------------------------------------------------
  // State view
  // ---------------------------------------------------------------------------
  always_comb begin
    ctx_refill_active        = ctx_q.active;
    ctx_refill_searching     = ctx_q.searching;
    ctx_refill_formed        = ctx_q.formed;
    ctx_refill_ovf_wait      = ctx_q.ovf_wait;
    ctx_refill_ovf_want      = ctx_q.active && ctx_q.ovf_wait && !ctx_q.ovf_sent;
    ctx_refill_ovf_tail      = ctx_q.ovf_tail;
    ctx_refill_side          = ctx_q.side;
    ctx_refill_search        = ctx_q.search;
    ctx_refill_pred_valid    = ctx_q.pred_valid;
    ctx_refill_pred          = ctx_q.pred;
    ctx_refill_partner_valid = ctx_q.partner_valid;
    ctx_refill_partner       = ctx_q.partner;
    ctx_refill_exhausted     = ctx_q.exhausted;
    ctx_refill_end_key       = ctx_q.end_key;
    ctx_refill_last_key      = last_key;
    ctx_refill_cap_valid     = ctx_q.cap_valid;
    ctx_refill_bound_valid   = ctx_q.bound_valid;
    ctx_refill_bound_hit     = ctx_q.bound_hit;
    ctx_refill_entries       = '0;
    for (int e = 0; e < Entries; e++) begin
      if (ctx_q.entries[e].valid) ctx_refill_entries = ctx_refill_entries + 3'd1;
    end
    for (int e = 0; e < 2; e++) begin
      ctx_refill_ready[e] = !ctx_q.entries[e].valid || ctx_q.entries[e].known ||
                            ctx_q.entries[e].issued;
      ctx_refill_known[e] = ctx_q.entries[e].valid && ctx_q.entries[e].known;
    end
    ctx_refill_level0 = '{
        key: ctx_q.entries[0].key,
        qty: ctx_q.entries[0].qty,
        count: ctx_q.entries[0].count
    };
    ctx_refill_level1 = '{
        key: ctx_q.entries[1].key,
        qty: ctx_q.entries[1].qty,
        count: ctx_q.entries[1].count
    };
    ctx_refill_unread_valid = ctx_q.active && ctx_q.formed && unread_found;
    ctx_refill_unread_key = ctx_q.entries[unread_entry].key;
    for (int bank = 0; bank < LevelBanks; bank++) begin
      ctx_refill_bank_unread_valid[bank] = ctx_q.active && ctx_q.formed && bank_found[bank];
      ctx_refill_bank_unread_key[bank]   = ctx_q.entries[bank_entry[bank]].key;
    end
  end

endmodule
