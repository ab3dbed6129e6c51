// =============================================================================
// tests_recovery.svh : refill time, recovery, reset and snapshot tests
// =============================================================================

  // ---------------------------------------------------------------------------
  // Model imports and profiles
  // ---------------------------------------------------------------------------
  import "DPI-C" function int sdw_model_level_count(input int book, input int side);
  import "DPI-C" function void sdw_gen_set_rate_hint(input int books_mask);
  import "DPI-C" function void sdw_consumer_reset();
  import "DPI-C" function int sdw_consumer_apply(input bit [BeatW-1:0] beat);
  import "DPI-C" function int sdw_consumer_equals_model(input int book);

  import "DPI-C" function void sdw_model_set_sliding(input int on);

  localparam int GenOvfFill    = 8;
  localparam int GenRecovery   = 9;
  localparam int GenManyClears = 10;

  // ---------------------------------------------------------------------------
  // Ladder fill monitor
  // ---------------------------------------------------------------------------
  // Every event pass of the ladder is matched, in book order, to the model's
  // level counts after that event. A side whose visible ladder holds fewer
  // levels than min(32, model levels) is in deficit until it holds them.
  localparam int FillRemove    = 0;
  localparam int FillMove      = 1;
  localparam int FillOther     = 2;
  localparam int FillKinds     = 3;
  localparam int FillLimit     = 8;

  localparam logic [ApbAddrW-1:0] RegSnapCtrl     = 12'h020;
  localparam logic [ApbAddrW-1:0] RegSnapStatus   = 12'h024;
  localparam logic [ApbAddrW-1:0] RegScrubStatus  = 12'h030;
  localparam logic [ApbAddrW-1:0] RegCntSnapshot  = 12'h094;

  typedef struct {
    int levels[2];
    bit clear;
    bit stale;
    int kind;
    int side;
    longint index;
  } fill_event_t;

  typedef struct {
    int     need;
    longint start;
    int     kind;
    longint index;
  } fill_wait_t;

  fill_event_t  fill_pending[NumBooks][$];
  fill_wait_t   fill_waits[NumBookSides][$];
  int           fill_levels[NumBookSides];
  bit           fill_frozen[NumBooks];
  int           fill_max[FillKinds];
  longint       fill_deficits[FillKinds];
  longint       fill_events[FillKinds];
  longint       fill_passes;
  longint       fill_unmatched;
  longint       fill_status_faults;
  longint       fill_empty_below;
  longint       fill_clear_races;
  longint       fill_uncommitted;
  ladder_status_t [NumBookSides-1:0] fill_status_q;
  bit           fill_enable = 1'b1;

  // Orders as the model applied them, to tell a price-changing modify
  int           order_price[NumBooks][longint unsigned];
  int unsigned  order_qty[NumBooks][longint unsigned];
  bit [SeqW-1:0] last_seq[NumBooks];
  bit           seq_seen[NumBooks];

  function automatic void fill_reset();
    for (int b = 0; b < NumBooks; b++) begin
      fill_pending[b].delete();
      fill_frozen[b] = 1'b0;
      order_price[b].delete();
      order_qty[b].delete();
      seq_seen[b] = 1'b0;
    end
    for (int bs = 0; bs < NumBookSides; bs++) begin
      fill_waits[bs].delete();
      fill_levels[bs] = 0;
    end
  endfunction

  function automatic string fill_kind_name(int kind);
    case (kind)
      FillRemove: return "delete/execute";
      FillMove:   return "price-changing modify";
      default:    return "other";
    endcase
  endfunction

  // Called by the input monitor after the model has applied the beat
  function automatic void recovery_accept(bit [BeatW-1:0] beat);
    in_beat_t          ev = in_beat_t'(beat);
    int                book = int'(ev.book[3:0]);
    int                kind = FillOther;
    bit [BeatW-1:0]    beat0;
    bit                rejected;
    longint unsigned   id = ev.order_id;
    fill_event_t       entry;

    beat0    = scoreboard.pending[book][$].beat0;
    rejected = beat0[13];
    if (ev.event_type[2:0] != EvClear) begin
      last_seq[book] = ev.seq_num;
      seq_seen[book] = 1'b1;
    end

    if (ev.event_type[2:0] == EvClear) begin
      order_price[book].delete();
      order_qty[book].delete();
      seq_seen[book] = 1'b0;
    end else if (!rejected) begin
      case (ev.event_type[2:0])
        EvAdd: begin
          order_price[book][id] = ev.price;
          order_qty[book][id]   = ev.quantity;
        end
        EvModify: begin
          if (order_price[book].exists(id) && order_price[book][id] != ev.price) kind = FillMove;
          order_price[book][id] = ev.price;
          order_qty[book][id]   = ev.quantity;
        end
        EvDelete: begin
          kind = FillRemove;
          order_price[book].delete(id);
          order_qty[book].delete(id);
        end
        EvExecute: begin
          kind = FillRemove;
          if (order_qty[book].exists(id) && ev.quantity < order_qty[book][id]) begin
            order_qty[book][id] -= ev.quantity;
          end else begin
            order_price[book].delete(id);
            order_qty[book].delete(id);
          end
        end
        default: ;
      endcase
    end

    entry.levels[0] = sdw_model_record_levels(0);
    entry.levels[1] = sdw_model_record_levels(1);
    entry.clear     = ev.event_type[2:0] == EvClear;
    entry.stale     = beat0[11];
    entry.kind      = rejected ? FillOther : kind;
    entry.side      = int'(beat0[6]);
    entry.index     = events_accepted;
    fill_pending[book].push_back(entry);
    fill_events[entry.kind]++;
  endfunction

  function automatic void fill_close(int bs, int index, longint now);
    fill_wait_t wait_entry = fill_waits[bs][index];
    int         cycles = int'(now - wait_entry.start);
    if (cycles > fill_max[wait_entry.kind]) fill_max[wait_entry.kind] = cycles;
    if (wait_entry.kind == FillRemove && cycles > FillLimit && fill_enable)
      fail_figure($sformatf("event=%0d book=%0d side=%0d %s left %0d visible levels, refilled after %0d cycles (limit %0d)",
                            wait_entry.index, bs / 2, bs % 2, fill_kind_name(wait_entry.kind),
                            wait_entry.need - 1, cycles, FillLimit));
    fill_waits[bs].delete(index);
  endfunction

  // run.sh defines SDW_UNIT_PROBE only when the units keep their own nets.
  // Without it the monitor is off and the refill figure reads -1.
`ifdef SDW_UNIT_PROBE
  localparam bit FillProbe = 1'b1;

  always @(posedge clk) begin
    ladder_result_t                    result;
    ladder_status_t [NumBookSides-1:0] status;
    fill_event_t                       entry;
    int                                bs;
    int                                visible;
    int                                target;

    if (!rst_n) begin
      fill_reset();
      fill_status_q = '0;
    end else begin
      result = dut.ladder_sched_result_s4;
      status = dut.ladder_sched_status;

      // Event and clear passes in book order
      if (result.valid && (result.kind == LadEvent || result.kind == LadClear)) begin
        fill_passes++;
        fill_uncommitted += !result.committed;
        if (fill_pending[result.book].size() == 0) begin
          fill_unmatched++;
          if (fill_unmatched <= CaseReportLimit)
            fail($sformatf("ladder pass of book %0d at cycle %0d with no event outstanding",
                           result.book, cycle));
        end else begin
          entry = fill_pending[result.book].pop_front();
          if (entry.clear != (result.kind == LadClear)) begin
            fill_unmatched++;
            if (fill_unmatched <= CaseReportLimit)
              fail($sformatf("ladder pass kind %0d of book %0d at cycle %0d does not match event %0d",
                             result.kind, result.book, cycle, entry.index));
          end
          if (entry.clear) begin
            fill_frozen[result.book] = 1'b0;
            for (int side = 0; side < 2; side++)
              if (fill_status_q[2*result.book+side].count < LadderDepth && !fill_status_q[2*result.book+side].horizon_inf)
                fill_clear_races++;
          end
          if (entry.stale) begin
            fill_frozen[result.book] = 1'b1;
            fill_waits[2*result.book].delete();
            fill_waits[2*result.book+1].delete();
          end
          for (int side = 0; side < 2; side++) begin
            bs = 2 * int'(result.book) + side;
            fill_levels[bs] = entry.levels[side];
            target = entry.levels[side] < 32 ? entry.levels[side] : 32;
            foreach (fill_waits[bs][i]) if (fill_waits[bs][i].need > target) fill_waits[bs][i].need = target;
            visible = status[bs].count < 32 ? int'(status[bs].count) : 32;
            if (!fill_frozen[result.book] && side == entry.side && visible < target) begin
              fill_waits[bs].push_back('{need: target, start: cycle, kind: entry.kind, index: entry.index});
              fill_deficits[entry.kind]++;
            end
          end
        end
      end

      for (int side_index = 0; side_index < NumBookSides; side_index++) begin
        if (fill_frozen[side_index / 2]) continue;
        visible = status[side_index].count < 32 ? int'(status[side_index].count) : 32;
        for (int i = fill_waits[side_index].size() - 1; i >= 0; i--)
          if (visible >= fill_waits[side_index][i].need) fill_close(side_index, i, cycle);

        if (status[side_index].count == 0 && !status[side_index].horizon_inf && fill_levels[side_index] > 0)
          fill_empty_below++;

        // Held levels against the model as of the last pass of the book
        if (int'(status[side_index].count) > fill_levels[side_index] ||
            (status[side_index].horizon_inf && int'(status[side_index].count) != fill_levels[side_index] &&
             fill_levels[side_index] <= int'(LadderDepth))) begin
          fill_status_faults++;
          if (fill_status_faults <= CaseReportLimit)
            fail($sformatf("book=%0d side=%0d ladder holds %0d levels (horizon_inf=%0d) at cycle %0d, model has %0d",
                           side_index / 2, side_index % 2, status[side_index].count,
                           status[side_index].horizon_inf, cycle, fill_levels[side_index]));
        end
      end
      fill_status_q = status;
    end
  end
`else
  localparam bit FillProbe = 1'b0;
`endif

  function automatic int fill_remove_max();
    return FillProbe ? fill_max[FillRemove] : -1;
  endfunction

  function automatic void fill_report();
    longint now = cycle;
    if (!FillProbe) begin
      $display("INFO refill: ladder fill monitor off, the design keeps no ladder nets");
      return;
    end
    for (int bs = 0; bs < NumBookSides; bs++)
      for (int i = fill_waits[bs].size() - 1; i >= 0; i--) fill_close(bs, i, now);
    for (int kind = 0; kind < FillKinds; kind++)
      $display("INFO refill: %-22s %0d events, %0d left a visible deficit, max %0d cycles to refill%s",
               fill_kind_name(kind), fill_events[kind], fill_deficits[kind], fill_max[kind],
               kind == FillRemove ? $sformatf(" (limit %0d)", FillLimit) : "");
    $display("INFO refill: %0d ladder passes matched, %0d unmatched, %0d not committed, %0d status faults, %0d side-cycles with an empty ladder above levels",
             fill_passes, fill_unmatched, fill_uncommitted, fill_status_faults, fill_empty_below);
  endfunction

  // ---------------------------------------------------------------------------
  // Interleaved source: generator with timed directed beats
  // ---------------------------------------------------------------------------
  // A directed beat is released once the given number of beats has been
  // fetched. The generator is kept off the directed books by its book mask.
  typedef struct {
    longint         release_at;
    bit [BeatW-1:0] beat;
  } timed_beat_t;

  timed_beat_t timed_beats[$];

  function automatic void timed_from_directed(longint release_at);
    while (directed.beats.size() > 0) timed_beats.push_back('{release_at, directed.beats.pop_front()});
  endfunction

  function automatic bit interleave_fetch(output bit [BeatW-1:0] beat);
    bit directed_due;
    if (!drive_enable) return 1'b0;
    directed_due = timed_beats.size() > 0 && timed_beats[0].release_at <= events_fetched;
    if (directed_due && (draw(2) == 0 || events_fetched >= event_budget)) begin
      beat = timed_beats.pop_front().beat;
    end else if (events_fetched < event_budget) begin
      sdw_gen_next(beat);
    end else if (timed_beats.size() > 0) begin
      beat = timed_beats.pop_front().beat;
    end else begin
      return 1'b0;
    end
    events_fetched++;
    return 1'b1;
  endfunction

  function automatic bit interleave_empty();
    return events_fetched >= event_budget && timed_beats.size() == 0;
  endfunction

  task automatic wait_interleave_drained();
    while (!(interleave_empty() && !offer_active && scoreboard.outstanding() == 0)) @(posedge clk);
    repeat (64) @(posedge clk);
  endtask

  // Reset and restart with the generator kept to a mask of books
  task automatic restart_masked(int profile, int unsigned profile_seed, longint budget, int mask);
    drive_enable = 1'b0;
    assert_reset();
    sdw_model_reset();
    sdw_consumer_reset();
    scoreboard.flush();
    timed_beats.delete();
    start_traffic(SourceGenerator, profile, profile_seed, budget);
    sdw_gen_set_rate_hint(mask);
    release_reset(16);
    bring_up();
  endtask

  // Directed sequence numbers continue from the last accepted event
  function automatic void directed_follow_stream();
    for (int b = 0; b < NumBooks; b++)
      if (seq_seen[b]) directed.next_seq[b] = last_seq[b] + 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Full-depth readback
  // ---------------------------------------------------------------------------
  // Every live order is deleted, books interleaved. Each record names the
  // level it changes, so every level of every book is compared with the model.
  task automatic readback_books();
    longint unsigned ids[NumBooks][$];
    int              left;
    directed_follow_stream();
    left = 0;
    for (int b = 0; b < NumBooks; b++) begin
      foreach (order_price[b][id]) ids[b].push_back(id);
      left += ids[b].size();
    end
    $display("INFO readback: deleting %0d live orders", left);
    while (left > 0) begin
      for (int b = 0; b < NumBooks; b++) begin
        if (ids[b].size() == 0) continue;
        directed.delete_order(b, ids[b].pop_front());
        left--;
      end
    end
    start_traffic(SourceDirected, 0, 0, 0);
    wait_drained();
    for (int b = 0; b < NumBooks; b++)
      if (sdw_model_stale(b) == 0 && (sdw_model_level_count(b, 0) != 0 || sdw_model_level_count(b, 1) != 0))
        fail($sformatf("readback left book %0d with %0d/%0d levels in the model", b,
                       sdw_model_level_count(b, 0), sdw_model_level_count(b, 1)));
  endtask

  // ---------------------------------------------------------------------------
  // Directed recovery cases
  // ---------------------------------------------------------------------------
  // Colliding IDs on one pair of sets, 25 of which exhaust sets and stash
  function automatic void colliding_ids(int book, int count, int serial, ref bit [OrderIdW-1:0] ids[$]);
    bit [OrderIdW-1:0] null_space[$];
    bit [OrderIdW-1:0] base = order_id(book, serial);
    bit [OrderIdW-1:0] id;
    hash_null_space(null_space);
    ids.delete();
    for (int i = 0; i < count; i++) begin
      id = base;
      for (int j = 0; j < 6; j++) if (i[j]) id ^= null_space[j];
      ids.push_back(id);
    end
  endfunction

  // A ladder of lone-order levels on one side
  function automatic void build_side(int book, int side, int levels, int serial, int step);
    int p = base_price(book);
    for (int i = 0; i < levels; i++)
      directed.add(book, side, order_id(book, serial + i), side != 0 ? p + 1 + step * i : p - 1 - step * i,
                   10 + i);
  endfunction

  // The refill a delete starts meets a clear of the same book
  function automatic void clear_race_case(int book, int side, int gap, int variant);
    int p = base_price(book);
    build_side(book, side, 40, 1000, 3);
    build_side(book, 1 - side, 3, 1100, 2);
    case (variant)
      0: directed.delete_order(book, order_id(book, 1000));
      1: directed.execute(book, order_id(book, 1000), 10);
      2: directed.modify(book, order_id(book, 1000), side != 0 ? p + 1 + 3 * 39 + 50 : p - 1 - 3 * 39 - 50, 10);
      default: begin
        directed.delete_order(book, order_id(book, 1000));
        directed.delete_order(book, order_id(book, 1001));
        directed.delete_order(book, order_id(book, 1002));
      end
    endcase
    for (int i = 0; i < gap; i++) directed.modify(book, order_id(book, 1100 + i), side != 0 ? p - 1 - 2 * i : p + 1 + 2 * i, 20 + i);
    directed.clear(book);
    directed.add(book, side, order_id(book, 1000), side != 0 ? p + 200 : p - 200, 5);
    directed.add(book, side, order_id(book, 1041), side != 0 ? p + 201 : p - 201, 6);
    directed.delete_order(book, order_id(book, 1000));
    directed.add(book, 1 - side, order_id(book, 1042), side != 0 ? p - 300 : p + 300, 7);
    directed.clear(book);
  endfunction

  // A side drained as fast as the input allows, then an add far from its old
  // window. Mode 1 deletes the two deepest levels first. Mode 2 first moves 30
  // best orders below the rest, which leaves the ladder short, then deletes
  // the side best first.
  function automatic void anchor_release_case(int book, int side, int gap, int mode);
    int p = base_price(book);
    int sign = side != 0 ? 1 : -1;
    build_side(book, side, 36, 2000, 2);
    build_side(book, 1 - side, 2, 2100, 1);
    case (mode)
      1: begin
        directed.delete_order(book, order_id(book, 2035));
        directed.delete_order(book, order_id(book, 2034));
        for (int i = 0; i < 34; i++) directed.delete_order(book, order_id(book, 2000 + i));
      end
      2: begin
        for (int i = 0; i < 30; i++) directed.modify(book, order_id(book, 2000 + i), p + sign * (100 + 2 * i), 10 + i);
        for (int i = 30; i < 36; i++) directed.delete_order(book, order_id(book, 2000 + i));
        for (int i = 0; i < 30; i++) directed.delete_order(book, order_id(book, 2000 + i));
      end
      default: for (int i = 0; i < 36; i++) directed.delete_order(book, order_id(book, 2000 + i));
    endcase
    for (int i = 0; i < gap; i++) directed.modify(book, order_id(book, 2100 + i % 2), side != 0 ? p - 1 - i % 2 : p + 1 + i % 2, 30 + i);
    directed.add(book, side, order_id(book, 2200), side != 0 ? p + 5000 : p - 5000, 3);
    directed.add(book, side, order_id(book, 2201), side != 0 ? p + 5001 : p - 5001, 4);
    directed.delete_order(book, order_id(book, 2200));
    directed.delete_order(book, order_id(book, 2201));
    directed.clear(book);
  endfunction

  // ---------------------------------------------------------------------------
  // Clear wait
  // ---------------------------------------------------------------------------
  longint clear_wait_low_cycles = 0;
  longint clear_wait_longest = 0;
  longint clear_wait_run = 0;

  always @(posedge clk) begin
    if (rst_n && s_axis_tvalid && !s_axis_tready && first_accept_cycle >= 0) begin
      clear_wait_run++;
      clear_wait_low_cycles++;
      if (clear_wait_run > clear_wait_longest) clear_wait_longest = clear_wait_run;
    end else begin
      clear_wait_run = 0;
    end
  end

  // Book 3 reaches its sixteenth clear within one scrubber pass, with an
  // order of every epoch left in the table, and must wait for the scrubber
  task automatic clear_wait_test();
    logic [ApbDataW-1:0] data;
    bit                  error;
    bit [OrderIdW-1:0]   first_ids[$];
    longint              wait_start;
    longint              clear_index;
    int                  polls_high = 0;
    int unsigned         passes_before;
    int unsigned         passes_after;
    int                  book = 3;
    int                  p = base_price(book);

    colliding_ids(book, 6, 3000, first_ids);
    for (int i = 0; i < 6; i++) directed.add(book, i % 2, first_ids[i], i % 2 != 0 ? p + 1 + i : p - 1 - i, 5 + i);
    directed.add(7, 1, order_id(7, 1), base_price(7) + 3, 9);
    for (int c = 1; c <= 15; c++) begin
      directed.clear(book);
      directed.add(book, 1, order_id(book, 3100 + c), p + 2 + c, c);
      directed.add(book, 0, first_ids[c % 6] ^ 64'(c << 40), p - 2 - c, c);
      directed.add(7, 0, order_id(7, 100 + c), base_price(7) - c, c);
    end
    restart(SourceDirected, 0, 0, 0);
    wait_drained();
    apb_read(RegScrubStatus, data, error);
    passes_before = data[15:0];
    if (sdw_model_epoch(book) != 15) fail($sformatf("book %0d at epoch %0d before the wait", book, sdw_model_epoch(book)));

    // The waiting clear, events of other books and of the book behind it
    check_stalls             = 1'b0;
    scoreboard.check_latency = 1'b0;
    directed.clear(book);
    clear_index = events_accepted;
    directed.add(book, 1, first_ids[0], p + 1, 77);
    directed.add(7, 1, order_id(7, 500), base_price(7) + 40, 3);
    for (int i = 0; i < 6; i++) directed.add(9, i % 2, order_id(9, 500 + i), base_price(9) + (i % 2 != 0 ? 5 + i : -5 - i), 2);
    start_traffic(SourceDirected, 0, 0, 0);
    while (events_accepted == clear_index) @(posedge clk);
    wait_start = cycle;
    repeat (40) @(posedge clk);
    if (events_accepted - clear_index - 1 > 1)
      fail($sformatf("%0d beats accepted behind the waiting clear", events_accepted - clear_index - 1));
    while (scoreboard.pending[book].size() > 0 && cycle - wait_start < 3 * 16387) begin
      apb_read(RegStatus, data, error);
      if (data[2] && scoreboard.pending[book].size() > 0) polls_high++;
      repeat (200) @(posedge clk);
    end
    wait_drained();
    apb_read(RegStatus, data, error);
    if (data[2]) fail("STATUS.CLEAR_WAIT still high after the clear finished");
    apb_read(RegScrubStatus, data, error);
    passes_after = data[15:0];
    $display("INFO clear_wait: wait of about %0d cycles, tready low for %0d cycles (longest run %0d), CLEAR_WAIT read high %0d times, scrubber passes %0d to %0d",
             cycle - wait_start, clear_wait_low_cycles, clear_wait_longest, polls_high, passes_before, passes_after);
    if (polls_high == 0) fail("STATUS.CLEAR_WAIT never read 1 while the clear waited");
    if (clear_wait_longest < 1000) fail($sformatf("s_axis_tready low for only %0d cycles in a row during the wait",
                                                  clear_wait_longest));
    if (passes_after == passes_before) fail("no scrubber pass completed during the wait");
    if (cycle - wait_start > 2 * 16387 + 400) fail($sformatf("clear waited %0d cycles", cycle - wait_start));

    // Orders of the epoch now in use again must not come back
    check_stalls             = 1'b1;
    scoreboard.check_latency = 1'b1;
    directed_follow_stream();
    for (int i = 1; i < 6; i++) directed.add(book, i % 2, first_ids[i], i % 2 != 0 ? p + 11 + i : p - 11 - i, 20 + i);
    for (int i = 0; i < 6; i++) directed.modify(book, first_ids[i], i % 2 != 0 ? p + 30 + i : p - 30 - i, 3);
    directed.delete_order(book, first_ids[2]);
    directed.add(book, 0, first_ids[2], p - 2, 2);
    start_traffic(SourceDirected, 0, 0, 0);
    wait_drained();
    if (sdw_model_stale(book) != 0) fail("book turned stale after the wrapped clear");
    readback_books();
    check_registers_against_model();
  endtask

  // ---------------------------------------------------------------------------
  // Recovery under full-rate traffic
  // ---------------------------------------------------------------------------
  // Books 0 to 13 run the recovery flow. Book 14 exhausts the stash with
  // colliding IDs and book 15 takes a sequence gap, each recovered by a clear
  // and a replay of its orders while the other books keep flowing.
  task automatic stash_recovery_test(longint budget);
    bit [OrderIdW-1:0] ids[$];
    int                p14 = base_price(14);
    int                p15 = base_price(15);
    logic [15:0]       stale_seen;

    interleave_on = 1'b1;
    restart_masked(GenRecovery, seed, budget, 16'h3FFF);
    colliding_ids(14, 26, 7000, ids);

    // Book 15 builds a book and takes a gap
    for (int i = 0; i < 40; i++) directed.add(15, i % 2, order_id(15, 100 + i), i % 2 != 0 ? p15 + 1 + i : p15 - 1 - i, 3 + i);
    directed.skip_sequence(15, 2);
    directed.add(15, 0, order_id(15, 199), p15 - 3, 4);
    timed_from_directed(budget / 10);

    // Book 14 fills its sets and the stash
    for (int i = 0; i < 40; i++) directed.add(14, i % 2, order_id(14, 100 + i), i % 2 != 0 ? p14 + 1 + i : p14 - 1 - i, 3 + i);
    for (int i = 0; i < 25; i++) directed.add(14, i % 2, ids[i], i % 2 != 0 ? p14 + 50 + i : p14 - 50 - i, 1 + i);
    directed.add(14, 0, order_id(14, 199), p14 - 2, 4);
    timed_from_directed(budget / 5);

    // Both recovered: clear, replay of the book as it stood, resume
    directed.clear(15);
    for (int i = 0; i < 40; i++) directed.add(15, i % 2, order_id(15, 100 + i), i % 2 != 0 ? p15 + 1 + i : p15 - 1 - i, 3 + i);
    for (int i = 0; i < 20; i++) directed.execute(15, order_id(15, 100 + 2 * i), 1);
    timed_from_directed(budget / 2);
    directed.clear(14);
    for (int i = 0; i < 40; i++) directed.add(14, i % 2, order_id(14, 100 + i), i % 2 != 0 ? p14 + 1 + i : p14 - 1 - i, 3 + i);
    for (int i = 0; i < 20; i++) directed.add(14, i % 2, ids[i], i % 2 != 0 ? p14 + 50 + i : p14 - 50 - i, 1 + i);
    for (int i = 0; i < 10; i++) directed.delete_order(14, ids[i]);
    timed_from_directed(budget / 2 + 2000);

    // Stale marks of the injected books while the flow runs
    stale_seen = '0;
    while (!(interleave_empty() && !offer_active && scoreboard.outstanding() == 0)) begin
      @(posedge clk);
      if (sdw_model_stale(14) != 0) stale_seen[14] = 1'b1;
      if (sdw_model_stale(15) != 0) stale_seen[15] = 1'b1;
    end
    repeat (64) @(posedge clk);
    interleave_on = 1'b0;
    $display("INFO stash_recovery: ERR_STASH_FULL %0d, ERR_SEQ_GAP %0d, stale now 0x%04h",
             sdw_model_err_count(ErrStashFull), sdw_model_err_count(ErrSeqGap), model_stale_bits());
    if (sdw_model_err_count(ErrStashFull) == 0 || !stale_seen[14]) fail("the stash was never exhausted by book 14");
    if (!stale_seen[15]) fail("book 15 never took its gap");
    if (sdw_model_stale(14) != 0 || sdw_model_stale(15) != 0) fail("book 14 or 15 still stale after recovery");
    check_registers_against_model();
    readback_books();
    check_registers_against_model();
  endtask

  // The model's recovery flow on every book, then a full readback
  task automatic recovery_test(longint budget);
    restart(SourceGenerator, GenRecovery, seed, budget);
    wait_drained();
    $display("INFO recovery: gaps %0d, clears %0d, stale now 0x%04h", sdw_model_err_count(ErrSeqGap),
             sdw_model_counter('h058), model_stale_bits());
    if (sdw_model_counter('h058) < 20) fail("fewer than 20 clears in the recovery flow");
    check_registers_against_model();
    readback_books();
    check_registers_against_model();
  endtask

  // ---------------------------------------------------------------------------
  // Clear against its own book's refill, and anchor release
  // ---------------------------------------------------------------------------
  task automatic clear_race_test();
    for (int variant = 0; variant < 4; variant++)
      for (int gap = 0; gap < 3; gap++)
        for (int side = 0; side < 2; side++) clear_race_case(4 * side + gap, side, gap, variant);
    restart(SourceDirected, 0, 0, 0);
    wait_drained();
    $display("INFO clear_race: %0d clears met a side with a refill due", fill_clear_races);
    if (fill_clear_races < 6) fail("fewer than 6 clears met a side with a refill due");
    if (model_stale_bits() != 0) fail($sformatf("clear race cases left stale books 0x%04h", model_stale_bits()));
    check_registers_against_model();
    readback_books();
  endtask

  task automatic anchor_release_test();
    for (int mode = 0; mode < 3; mode++)
      for (int gap = 0; gap < 4; gap++)
        for (int side = 0; side < 2; side++) anchor_release_case((8 * mode + 2 * gap + side) % NumBooks, side, gap, mode);
    restart(SourceDirected, 0, 0, 0);
    wait_drained();
    $display("INFO anchor_release: stale 0x%04h, ERR_WINDOW %0d, %0d cycles with an empty ladder above levels",
             model_stale_bits(), sdw_model_err_count(ErrWindow), fill_empty_below);
    if (model_stale_bits() != 0 || sdw_model_err_count(ErrWindow) != 0)
      fail("the anchor release cases raised errors in the model");
    check_registers_against_model();
  endtask

  // ---------------------------------------------------------------------------
  // Reset at the edges
  // ---------------------------------------------------------------------------
  // Reset value of every mapped register, read from the first cycle after
  // release while the order table is still initializing
  task automatic check_all_reset_values();
    logic [ApbDataW-1:0] data;
    logic [ApbDataW-1:0] expected;
    bit                  error;
    for (int offset = 0; offset <= 'h094; offset += 4) begin
      if (offset == 'h03C || offset == 'h060) continue;
      apb_read(ApbAddrW'(offset), data, error);
      case (offset)
        'h000:   expected = IdValue;
        'h004:   expected = VersionValue;
        default: expected = '0;
      endcase
      if (error || data !== expected)
        fail($sformatf("after reset %s (0x%03h) reads 0x%08h pslverr=%0d, expected 0x%08h", register_name(offset),
                       offset, data, error, expected));
    end
    if (irq !== 1'b0) fail("irq high after reset");
  endtask

  // An APB write in the first cycle after release, then every reset value
  task automatic first_cycle_access();
    logic [ApbDataW-1:0] data;
    bit                  error;
    apb_write(RegIrqEnable, 32'h0001_0002);
    if (cycle - release_cycle > 3) fail($sformatf("first APB write took until cycle %0d after release", cycle - release_cycle));
    apb_read(RegIrqEnable, data, error);
    if (error || data !== 32'h0001_0002) fail($sformatf("IRQ_ENABLE written in the first cycle reads 0x%08h", data));
    apb_read(RegIrqStatus, data, error);
    if (error || data !== '0) fail($sformatf("IRQ_STATUS after reset reads 0x%08h", data));
    apb_write(RegIrqEnable, '0);
    check_all_reset_values();
  endtask

  // Reset with the output stalled, an APB write in its access phase and a
  // beat offered throughout
  task automatic reset_mid_access();
    check_stalls = 1'b0;
    scoreboard.check_latency = 1'b0;
    sink_hold = 1'b1;
    repeat (400) @(posedge clk);
    $display("INFO reset_edges: %0d records held when the output stalled, tready=%0d", scoreboard.outstanding(),
             s_axis_tready);
    if (s_axis_tready) fail("s_axis_tready still high with the output stalled for 400 cycles");

    #0.1;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = RegIrqEnable;
    pwdata  = 32'h0001_0FFE;
    pstrb   = 4'hF;
    @(posedge clk);
    #0.1;
    penable = 1'b1;
    drive_enable   = 1'b0;
    offer_in_reset = 1'b1;
    assert_reset();
    @(posedge clk);
    #0.1;
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    sink_hold = 1'b0;
    repeat (8) @(posedge clk);
    offer_in_reset = 1'b0;
    check_stalls = 1'b1;
    scoreboard.check_latency = 1'b1;
  endtask

  task automatic reset_edges_test();
    logic [ApbDataW-1:0] data;
    bit                  error;

    // Mid-traffic, output stalled, APB write cut by the reset
    restart(SourceGenerator, GenMixed, seed, 30_000);
    while (events_accepted < 8_000) @(posedge clk);
    reset_mid_access();
    sdw_model_reset();
    scoreboard.flush();
    start_traffic(SourceGenerator, GenMixed, seed + 1, 20_000);
    release_reset(4);
    first_cycle_access();
    bring_up();
    wait_drained();
    check_registers_against_model();

    // Reset again during initialization
    drive_enable = 1'b0;
    assert_reset();
    sdw_model_reset();
    scoreboard.flush();
    start_traffic(SourceGenerator, GenMixed, seed + 2, 10_000);
    release_reset(16);
    repeat (3000) @(posedge clk);
    apb_read(RegStatus, data, error);
    if (data[0]) fail("INIT_DONE high 3,000 cycles after release");
    drive_enable = 1'b0;
    assert_reset();
    sdw_model_reset();
    scoreboard.flush();
    start_traffic(SourceGenerator, GenMixed, seed + 3, 10_000);
    release_reset(2);
    first_cycle_access();
    bring_up();
    wait_drained();
    check_registers_against_model();

    // Reset while a clear waits for the scrubber
    directed_follow_stream();
    for (int c = 0; c < 16; c++) begin
      directed.clear(3);
      directed.add(3, 1, order_id(3, 9000 + c), base_price(3) + c, 1 + c);
    end
    for (int i = 0; i < 20; i++) directed.add(5, i % 2, order_id(5, 9100 + i), base_price(5) + (i % 2 != 0 ? 900 + i : -900 - i), 1);
    check_stalls = 1'b0;
    scoreboard.check_latency = 1'b0;
    start_traffic(SourceDirected, 0, 0, 0);
    repeat (600) @(posedge clk);
    apb_read(RegStatus, data, error);
    $display("INFO reset_edges: STATUS 0x%08h with the sixteenth clear of book 3 issued", data);
    if (!data[2]) fail("the sixteenth clear of book 3 did not wait");
    drive_enable = 1'b0;
    directed.beats.delete();
    assert_reset();
    sdw_model_reset();
    scoreboard.flush();
    start_traffic(SourceGenerator, GenMixed, seed + 4, 20_000);
    check_stalls = 1'b1;
    scoreboard.check_latency = 1'b1;
    release_reset(3);
    first_cycle_access();
    bring_up();
    wait_drained();
    apb_read(RegStatus, data, error);
    if (data[2]) fail("STATUS.CLEAR_WAIT high after the reset");
    check_registers_against_model();
  endtask

  // ---------------------------------------------------------------------------
  // Snapshots
  // ---------------------------------------------------------------------------
  bit          consumer_on = 1'b0;
  int          snap_ends[NumBooks];
  int          snap_total_ends = 0;
  int          snap_levels[NumBooks][2];
  int          snap_consumer_faults = 0;
  bit          reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n && !reset_seen) sdw_consumer_reset();
    reset_seen = !rst_n;
  end

  // Every output record in snapshot tests goes to the consumer book. Returns 1
  // for a snapshot record, which has no event to match.
  function automatic bit recovery_output(bit [BeatW-1:0] beats[$]);
    int code;
    int book;
    int kind = int'(beats[0][2:0]);
    if (consumer_on) begin
      foreach (beats[i]) begin
        code = sdw_consumer_apply(beats[i]);
        if (code != 0) begin
          snap_consumer_faults++;
          if (snap_consumer_faults <= CaseReportLimit)
            fail($sformatf("consumer rejects beat (code %0d) at cycle %0d: %h", code, cycle, beats[i]));
        end
      end
    end
    if (kind < RecSnapBegin || kind > RecSnapEnd) return 1'b0;
    book = int'(beats[0][10:7]);
    if (!consumer_on) fail($sformatf("snapshot record kind %0d of book %0d with no snapshot requested", kind, book));
    if (kind == RecSnapEnd) begin
      snap_levels[book][0] = int'(beats[0][111:96]);
      snap_levels[book][1] = int'(beats[0][127:112]);
      snap_ends[book]++;
      snap_total_ends++;
    end
    last_progress_cycle = cycle;
    return 1'b1;
  endfunction

  // One walk through APB, checked against the model once the stream is quiet
  task automatic snapshot_book(int book, bit quiet);
    logic [ApbDataW-1:0] data;
    bit                  error;
    int                  ends = snap_ends[book];
    longint              start = cycle;
    int                  levels = sdw_model_level_count(book, 0) + sdw_model_level_count(book, 1);

    apb_write(RegSnapCtrl, ApbDataW'(book) | 32'h100);
    apb_read(RegSnapStatus, data, error);
    if (levels > 8 && (!data[0] || data[7:4] != 4'(book)))
      fail($sformatf("SNAP_STATUS 0x%08h right after the start of book %0d", data, book));
    while (snap_ends[book] == ends && cycle - start < 20 * levels + 2000) @(posedge clk);
    if (snap_ends[book] == ends) begin
      fail($sformatf("no SNAP_END for book %0d within %0d cycles of its start", book, cycle - start));
      return;
    end
    apb_read(RegSnapStatus, data, error);
    if (data[0] || data[7:4] != 4'(book))
      fail($sformatf("SNAP_STATUS 0x%08h after SNAP_END of book %0d", data, book));
    if (!quiet) return;
    repeat (16) @(posedge clk);
    if (sdw_consumer_equals_model(book) == 0)
      fail($sformatf("consumer book %0d differs from the model after its snapshot (%0d bid and %0d ask levels sent, model %0d/%0d)",
                     book, snap_levels[book][0], snap_levels[book][1], sdw_model_level_count(book, 0),
                     sdw_model_level_count(book, 1)));
    if (snap_levels[book][0] != sdw_model_level_count(book, 0) || snap_levels[book][1] != sdw_model_level_count(book, 1))
      fail($sformatf("SNAP_END of book %0d counts %0d/%0d levels, model %0d/%0d", book, snap_levels[book][0],
                     snap_levels[book][1], sdw_model_level_count(book, 0), sdw_model_level_count(book, 1)));
  endtask

  task automatic snapshot_all(string phase);
    int first_end = snap_total_ends;
    for (int b = 0; b < NumBooks; b++) snapshot_book(b, 1'b1);
    $display("INFO snapshot: %s, %0d walks ended", phase, snap_total_ends - first_end);
  endtask

  // CNT_SNAPSHOT, then counters cleared so the model's registers apply
  task automatic check_snapshot_count();
    expect_register("CNT_SNAPSHOT", RegCntSnapshot, snap_total_ends);
    apb_write(RegCounterClear, 32'h1);
    sdw_model_counter_clear();
    snap_total_ends = 0;
    check_registers_against_model();
  endtask

  // More generator events after a quiet spell, which the watchdog must not
  // count as a stall
  task automatic resume_traffic(longint more);
    last_progress_cycle = cycle;
    event_budget += more;
  endtask

  task automatic snapshot_test();
    logic [ApbDataW-1:0] data;
    bit                  error;
    int                  ends;
    int                  drain_book = int'(seed & 15);
    int                  drain_side = int'((seed >> 4) & 1);
    int                  levels;
    int                  most_levels = 0;

    consumer_on = 1'b1;

    // Mixed flow, quiet walks, then walks under live traffic
    restart(SourceGenerator, GenMixed, seed, 20_000);
    wait_drained();
    snapshot_all("after 20,000 mixed events");
    resume_traffic(20_000);
    for (int b = 0; b < 4; b++) snapshot_book(b, 1'b0);
    wait_drained();
    snapshot_all("after 20,000 more mixed events, 4 walked under traffic");
    check_snapshot_count();

    // A start while a walk runs is refused
    ends = snap_total_ends;
    apb_write(RegSnapCtrl, 32'h100 | 32'(drain_book));
    apb_write(RegSnapCtrl, 32'h100 | 32'((drain_book + 1) % NumBooks));
    apb_read(RegErrStatus, data, error);
    if (!data[ErrSnapBusy]) fail($sformatf("ERR_STATUS 0x%08h after a start while busy", data));
    repeat (4000) @(posedge clk);
    if (snap_total_ends != ends + 1) fail($sformatf("%0d walks ended after a start while busy", snap_total_ends - ends));
    expect_register("CNT_ERR[11]", RegCntErrBase + 4 * ErrSnapBusy, 1);
    apb_write(RegErrStatus, 32'(1) << ErrSnapBusy);
    check_snapshot_count();

    // The drain flow, walked after every 250 events
    restart(SourceGenerator, GenDrain, seed, 250);
    for (int chunk = 0; chunk < 16; chunk++) begin
      wait_drained();
      levels = sdw_model_level_count(drain_book, drain_side);
      if (levels > most_levels) most_levels = levels;
      $display("INFO snapshot: drain chunk %0d, book %0d side %0d holds %0d levels", chunk, drain_book, drain_side,
               levels);
      snapshot_book(drain_book, 1'b1);
      resume_traffic(250);
    end
    wait_drained();
    if (most_levels < 450) fail($sformatf("the drain side held at most %0d levels at a walk", most_levels));
    snapshot_all("after the drain flow");
    check_snapshot_count();
    consumer_on = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Sliding and overflow cases
  // ---------------------------------------------------------------------------
  // These need anchor sliding and the connected overflow store. The model is
  // switched to sliding only while every book is empty.
  function automatic void sliding_on(bit on);
    sdw_model_reset();
    sdw_model_set_sliding(int'(on));
  endfunction

  // One side holds levels near its touch and 20 levels more than a window
  // deeper. Deleting the near ones leaves the window empty, so the side must
  // slide to its first overflow level.
  function automatic void window_empty_case(int book, int side);
    int p = base_price(book);
    for (int i = 0; i < 6; i++)
      directed.add(book, side, order_id(book, 3000 + i), side != 0 ? p + 1 + i : p - 1 - i, 5 + i);
    for (int i = 0; i < 20; i++)
      directed.add(book, side, order_id(book, 3100 + i), side != 0 ? p + 4600 + 7 * i : p - 4600 - 7 * i, 2 + i);
    directed.add(book, 1 - side, order_id(book, 3200), side != 0 ? p - 3 : p + 3, 9);
    for (int i = 0; i < 6; i++) directed.delete_order(book, order_id(book, 3000 + i));
    directed.add(book, side, order_id(book, 3300), side != 0 ? p + 4610 : p - 4610, 4);
    for (int i = 0; i < 20; i += 3) directed.delete_order(book, order_id(book, 3100 + i));
  endfunction

  // An add 1,500 ticks better than the touch starts a better-price slide that
  // spills levels, and the book's clear follows after 0 to 2 events
  function automatic void clear_slide_case(int book, int side, int gap);
    int p = base_price(book);
    for (int i = 0; i < 40; i++)
      directed.add(book, side, order_id(book, 3400 + i), side != 0 ? p + 1 + 90 * i : p - 1 - 90 * i, 3 + i);
    directed.add(book, side, order_id(book, 3500), side != 0 ? p - 1500 : p + 1500, 7);
    for (int i = 0; i < gap; i++) directed.modify(book, order_id(book, 3400 + i), side != 0 ? p + 1 + 90 * i : p - 1 - 90 * i, 8);
    directed.clear(book);
    directed.add(book, side, order_id(book, 3501), side != 0 ? p + 3 : p - 3, 2);
    directed.add(book, 1 - side, order_id(book, 3502), side != 0 ? p - 3 : p + 3, 2);
    directed.add(book, side, order_id(book, 3503), side != 0 ? p + 4700 : p - 4700, 2);
  endfunction

  task automatic sliding_cases_test();
    sliding_on(1'b1);
    for (int side = 0; side < 2; side++) window_empty_case(side, side);
    for (int gap = 0; gap < 3; gap++)
      for (int side = 0; side < 2; side++) clear_slide_case(2 + 2 * gap + side, side, gap);
    restart(SourceDirected, 0, 0, 0);
    wait_drained();
    $display("INFO sliding_cases: stale 0x%04h, slides %0d", model_stale_bits(), sdw_model_counter('h090));
    if (model_stale_bits() != 0) fail("the sliding cases left stale books in the model");
    check_registers_against_model();
    readback_books();
    sliding_on(1'b0);
  endtask

  // The overflow fill flow: one book at a time fills the shared store under
  // mixed traffic on every book, then is cleared
  task automatic ovf_recovery_test(longint budget);
    sliding_on(1'b1);
    restart(SourceGenerator, GenOvfFill, seed, budget);
    wait_drained();
    $display("INFO ovf_recovery: ERR_OVF_FULL %0d, stale 0x%04h", sdw_model_err_count(ErrOvfFull), model_stale_bits());
    if (sdw_model_err_count(ErrOvfFull) == 0) fail("the overflow store never filled");
    check_registers_against_model();
    readback_books();
    sliding_on(1'b0);
  endtask

  // Forty clears and replays of one book under traffic. Its clears can wait
  // for the scrubber, which holds the input, so stalls and latency are only
  // reported.
  task automatic many_clears_test(longint budget);
    check_stalls = 1'b0;
    scoreboard.check_latency = 1'b0;
    run_generated(GenManyClears, budget);
    $display("INFO many_clears: %0d clears, input held off for %0d cycles (longest run %0d), max latency %0d",
             sdw_model_counter('h058), clear_wait_low_cycles, clear_wait_longest, scoreboard.max_latency);
    if (sdw_model_counter('h058) < 40) fail("fewer than 40 clears");
    readback_books();
    check_registers_against_model();
  endtask

  // ---------------------------------------------------------------------------
  // Counter edges
  // ---------------------------------------------------------------------------
  localparam int CounterEdgesStatus = 0;
  localparam int CounterEdgesCount  = 1;
  localparam int CounterEdgesClear  = 2;

  bit     counter_edges_on = 1'b0;
  longint counter_edges_accepts[$];
  longint counter_edges_access = -1;
  longint counter_edges_base = -1;
  longint counter_edges_snap_end = -1;
  bit     counter_edges_first_beat = 1'b1;
  int     counter_edges_beats = 0;

  // Acceptance, access phase and SNAP_END cycles as seen at the ports
  always @(posedge clk) begin
    if (!rst_n) begin
      counter_edges_accepts.delete();
      counter_edges_first_beat = 1'b1;
    end else if (counter_edges_on) begin
      if (s_axis_tvalid && s_axis_tready) counter_edges_accepts.push_back(cycle);
      if (psel && penable && pready) counter_edges_access = cycle;
      if (m_axis_tvalid && m_axis_tready) begin
        if (counter_edges_first_beat && m_axis_tdata[2:0] == RecSnapEnd) counter_edges_snap_end = cycle;
        counter_edges_first_beat = m_axis_tlast;
      end
    end
  end

  // Beats accepted after cycle `from` and before cycle `to`
  function automatic int counter_edges_between(longint from, longint to);
    int count = 0;
    foreach (counter_edges_accepts[i])
      if (counter_edges_accepts[i] > from && counter_edges_accepts[i] < to) count++;
    return count;
  endfunction

  // One order of book 1, added and deleted in turn
  function automatic void counter_edges_beat();
    if (counter_edges_beats % 2 == 0) directed.add(1, 0, order_id(1, 6700), base_price(1) - 5, 10);
    else directed.delete_order(1, order_id(1, 6700));
    counter_edges_beats++;
  endfunction

  task automatic counter_edges_clear();
    apb_write(RegCounterClear, 32'h1);
    sdw_model_counter_clear();
    counter_edges_base = counter_edges_access;
  endtask

  // One beat in a quiet block and one read or clear, planned with its access
  // phase `offset` cycles after the beat is accepted
  task automatic counter_edges_meet(int offset, bit clear, ref int hits[int]);
    logic [ApbDataW-1:0] data;
    bit                  error;
    longint              access;
    longint              accept;
    int                  low;
    int                  high;
    string               label;

    wait_drained();
    @(posedge clk);
    #0.1;
    fork
      begin
        repeat (2) @(posedge clk);
        #0.05;
        counter_edges_beat();
      end
      begin
        repeat (2 + offset) @(posedge clk);
        if (clear) counter_edges_clear();
        else apb_read(RegCntEvents, data, error);
        access = counter_edges_access;
      end
    join
    wait_drained();
    accept = counter_edges_accepts[$];
    hits[int'(access - accept)]++;
    label = $sformatf("access phase %0d cycles after the acceptance at cycle %0d", access - accept, accept);
    if (clear) label = {"after a COUNTER_CLEAR with its ", label};
    else label = {"with its ", label};

    if (clear) begin
      apb_read(RegCntEvents, data, error);
      access = counter_edges_access;
    end
    low  = counter_edges_between(counter_edges_base, access);
    high = counter_edges_between(counter_edges_base, access + 1);
    if (error || data < low || data > high)
      fail($sformatf("CNT_EVENTS reads %0d (pslverr=%0d) %s, expected %0d to %0d", data, error, label, low, high));
  endtask

  // Quiet CNT_EVENTS against the model and the beats since the last clear
  task automatic counter_edges_against_model(string step);
    logic [ApbDataW-1:0] data;
    bit                  error;
    int                  accepted;
    wait_drained();
    apb_read(RegCntEvents, data, error);
    accepted = counter_edges_between(counter_edges_base, counter_edges_access);
    if (error || data != sdw_model_counter(int'(RegCntEvents)) || data != accepted)
      fail($sformatf("CNT_EVENTS reads %0d after the %s, model %0d, accepted since the last clear %0d", data, step,
                     sdw_model_counter(int'(RegCntEvents)), accepted));
  endtask

  // A walk of the empty book 0 with one access `delay` cycles after the start
  // write. Returns the access phase relative to the cycle SNAP_END leaves.
  task automatic counter_edges_walk(int delay, int action, output logic [ApbDataW-1:0] data,
                                    output int offset);
    bit     error;
    longint start;
    longint access;

    wait_drained();
    if (action != CounterEdgesClear) counter_edges_clear();
    counter_edges_snap_end = -1;
    apb_write(RegSnapCtrl, 32'h100);
    start = cycle;
    repeat (delay) @(posedge clk);
    if (action == CounterEdgesClear) counter_edges_clear();
    else apb_read(action == CounterEdgesStatus ? RegSnapStatus : RegCntSnapshot, data, error);
    access = counter_edges_access;
    while (counter_edges_snap_end < 0 && cycle - start < 2000) @(posedge clk);
    if (counter_edges_snap_end < 0) fail("no SNAP_END within 2,000 cycles of a walk of the empty book 0");
    offset = int'(access - counter_edges_snap_end);
    if (action == CounterEdgesClear) begin
      repeat (8) @(posedge clk);
      apb_read(RegCntSnapshot, data, error);
    end
    if (error) fail($sformatf("walk access %0d cycles from SNAP_END output returned pslverr", offset));
  endtask

  task automatic counter_edges_test();
    logic [ApbDataW-1:0] data;
    int                  read_hits[int];
    int                  clear_hits[int];
    int                  busy_at[int];
    int                  count_at[int];
    int                  first;
    int                  offset;
    int                  last_busy;
    int                  walks = 0;
    int                  clear_at_last_busy = 0;

    consumer_on      = 1'b1;
    counter_edges_on = 1'b1;
    counter_edges_beat();
    restart(SourceDirected, 0, 0, 0);
    counter_edges_base = -1;

    // Reads and clears around one acceptance
    for (int planned = -2; planned <= 5; planned++) counter_edges_meet(planned, 1'b0, read_hits);
    counter_edges_against_model("read sweep");
    for (int planned = 3; planned >= -2; planned--) counter_edges_meet(planned, 1'b1, clear_hits);
    counter_edges_against_model("clear sweep");
    for (int reach = -1; reach <= 1; reach++)
      if (!read_hits.exists(reach) || !clear_hits.exists(reach))
        fail($sformatf("no CNT_EVENTS read or clear with its access phase %0d cycles after an acceptance", reach));

    // SNAP_STATUS and CNT_SNAPSHOT around the end of a walk, one read a walk
    counter_edges_walk(0, CounterEdgesStatus, data, first);
    busy_at[first] = data[0];
    for (int planned = -8; planned <= 3; planned++) begin
      if (planned - first < 0) continue;
      for (int action = CounterEdgesStatus; action <= CounterEdgesCount; action++) begin
        counter_edges_walk(planned - first, action, data, offset);
        walks++;
        if (action == CounterEdgesStatus) busy_at[offset] = data[0];
        else count_at[offset] = int'(data);
      end
    end

    last_busy = first;
    foreach (busy_at[cycles]) if (busy_at[cycles] != 0 && cycles > last_busy) last_busy = cycles;
    if (busy_at[first] == 0 || !busy_at.exists(last_busy + 1) || !count_at.exists(last_busy + 1))
      fail($sformatf("walk sweep missed the last busy or the first idle cycle (last busy read %0d cycles from SNAP_END output)",
                     last_busy));
    foreach (busy_at[cycles])
      if (busy_at[cycles] != (cycles <= last_busy))
        fail($sformatf("SNAP_STATUS.BUSY reads %0d %0d cycles from SNAP_END output, last read high at %0d",
                       busy_at[cycles], cycles, last_busy));
    foreach (count_at[cycles]) begin
      if (count_at[cycles] > 1 || (busy_at.exists(cycles) && (count_at[cycles] == 1) != (busy_at[cycles] == 0)))
        fail($sformatf("CNT_SNAPSHOT reads %0d with its access phase %0d cycles from SNAP_END output, where SNAP_STATUS.BUSY reads %0d",
                       count_at[cycles], cycles, busy_at.exists(cycles) ? busy_at[cycles] : -1));
    end

    // COUNTER_CLEAR around the cycle SNAP_END is queued, the last busy cycle
    for (int planned = last_busy - 2; planned <= last_busy + 2; planned++) begin
      if (planned - first < 0) continue;
      counter_edges_walk(planned - first, CounterEdgesClear, data, offset);
      walks++;
      if (offset == last_busy) clear_at_last_busy++;
      if (data != ApbDataW'(offset < last_busy))
        fail($sformatf("CNT_SNAPSHOT reads %0d after a COUNTER_CLEAR with its access phase %0d cycles from SNAP_END output, SNAP_END queued at %0d, expected %0d",
                       data, offset, last_busy, offset < last_busy));
    end
    if (clear_at_last_busy == 0) fail("no COUNTER_CLEAR in the cycle SNAP_END was queued");

    // Every register against the model once quiet
    wait_drained();
    counter_edges_clear();
    check_registers_against_model();

    $display("INFO counter_edges: %0d beats, reads at %0d and clears at %0d offsets from acceptance, %0d walks, BUSY last high %0d cycles from SNAP_END output",
             counter_edges_beats, read_hits.num(), clear_hits.num(), walks + 1, last_busy);
    counter_edges_on = 1'b0;
    consumer_on      = 1'b0;
  endtask
