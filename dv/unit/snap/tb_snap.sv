// =============================================================================
// tb_snap.sv : snapshot walk and egress unit testbench
// =============================================================================

module tb_snap;
  import sdw_pkg::*;

  localparam longint Window = longint'(WindowKeys);
  localparam int unsigned EventLatency = 6;
  localparam int unsigned WalkTimeout = 200000;
  localparam longint KeyBias = 64'sh0001_0000_0000_0000;

  typedef longint longint_queue_t[$];

  // ---------------------------------------------------------------------------
  // Clock and reset
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #1 clk = !clk;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  logic                              sched_egress_valid_s6;
  event_done_t                       sched_egress_done_s6;
  logic                              start_wanted;
  logic                              ingress_egress_start;
  logic                              egress_ingress_room;
  logic                              m_axis_tvalid;
  logic                              m_axis_tready;
  logic           [       BeatW-1:0] m_axis_tdata;
  logic                              m_axis_tlast;
  record_report_t                    egress_regs_report;
  logic                              snap_start;
  book_t                             snap_book;
  logic                              snap_busy;
  logic                              snap_done;
  logic           [NumBookSides-1:0] side_busy;
  logic           [NumBookSides-1:0] anchor_valid;
  key_t           [NumBookSides-1:0] anchor_key;
  logic                              find_valid;
  book_side_t                        find_side;
  key_t                              find_key;
  logic                              find_ready;
  logic                              found_valid;
  logic           [             2:0] found_num;
  logic                              found_exhausted;
  key_t           [             3:0] found_keys;
  logic                              read_valid;
  book_side_t                        read_side;
  key_t                              read_key;
  logic                              read_ready;
  logic                              read_back_valid;
  qty_t                              read_back_qty;
  count_t                            read_back_count;
  logic                              ovf_valid;
  book_side_t                        ovf_side;
  key_t                              ovf_key;
  logic                              ovf_ready;
  logic                              ovf_back_valid;
  ovf_result_t                       ovf_back;

  assign ingress_egress_start = start_wanted && egress_ingress_room;

  sdw_egress dut (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .sched_egress_valid_s6       (sched_egress_valid_s6),
      .sched_egress_done_s6        (sched_egress_done_s6),
      .ingress_egress_start        (ingress_egress_start),
      .ingress_egress_book         (start_book),
      .egress_ingress_room         (egress_ingress_room),
      .sched_egress_wait_push      (1'b0),
      .sched_egress_wait_pop       (1'b0),
      .egress_sched_replay_room    (),
      .m_axis_tvalid               (m_axis_tvalid),
      .m_axis_tready               (m_axis_tready),
      .m_axis_tdata                (m_axis_tdata),
      .m_axis_tlast                (m_axis_tlast),
      .egress_regs_report          (egress_regs_report),
      .regs_egress_snap_start      (snap_start),
      .regs_egress_snap_book       (snap_book),
      .egress_regs_snap_busy       (snap_busy),
      .egress_regs_snap_done       (snap_done),
      .sched_snap_side_busy        (side_busy),
      .sched_snap_anchor_valid     (anchor_valid),
      .sched_snap_anchor_key       (anchor_key),
      .snap_sched_find_valid       (find_valid),
      .snap_sched_find_side        (find_side),
      .snap_sched_find_key         (find_key),
      .sched_snap_find_ready       (find_ready),
      .sched_snap_find_valid_f3    (found_valid),
      .sched_snap_find_num_f3      (found_num),
      .sched_snap_find_exhausted_f3(found_exhausted),
      .sched_snap_find_keys_f3     (found_keys),
      .snap_sched_read_valid       (read_valid),
      .snap_sched_read_side        (read_side),
      .snap_sched_read_key         (read_key),
      .sched_snap_read_ready       (read_ready),
      .sched_snap_read_valid_r1    (read_back_valid),
      .sched_snap_read_qty_r1      (read_back_qty),
      .sched_snap_read_count_r1    (read_back_count),
      .snap_sched_ovf_valid        (ovf_valid),
      .snap_sched_ovf_side         (ovf_side),
      .snap_sched_ovf_key          (ovf_key),
      .sched_snap_ovf_ready        (ovf_ready),
      .sched_snap_ovf_valid        (ovf_back_valid),
      .sched_snap_ovf_result       (ovf_back)
  );

  // ---------------------------------------------------------------------------
  // Book store model
  // ---------------------------------------------------------------------------
  // One map per book side, keyed by the 33-bit key. An entry with count 0 is
  // a ghost: find-next reports it and a level read returns count 0.
  typedef struct {
    longint unsigned qty;
    int unsigned     count;
  } level_s;

  level_s store        [NumBookSides] [longint];
  level_s truth        [NumBookSides] [longint];
  bit     side_anchored[NumBookSides];
  longint side_anchor  [NumBookSides];
  int     slide_wait   [    NumBooks];
  int     held_wait    [NumBookSides];
  longint book_base    [    NumBooks];

  function automatic longint key_long(key_t key);
    return {{(64 - KeyW) {key[KeyW-1]}}, key};
  endfunction

  function automatic longint floor64(longint key);
    return key - (((key % 64) + 64) % 64);
  endfunction

  function automatic int real_levels(int bs);
    int n = 0;
    foreach (store[bs][k]) if (store[bs][k].count != 0) n++;
    return n;
  endfunction

  // Keys are sorted with a bias that makes them all positive, because the
  // simulator's queue sort does not order negative values correctly
  function automatic longint_queue_t sorted_keys(longint_queue_t keys);
    longint_queue_t biased;
    foreach (keys[i]) biased.push_back(keys[i] + KeyBias);
    biased.sort();
    foreach (biased[i]) biased[i] -= KeyBias;
    return biased;
  endfunction

  // Map iteration order is not relied on, because the simulator may order
  // negative keys after positive ones
  function automatic longint min_key(int bs);
    longint lowest = 0;
    bit     found = 0;
    foreach (store[bs][k]) begin
      if (!found || k < lowest) lowest = k;
      found = 1;
    end
    return lowest;
  endfunction

  function automatic void release_if_empty(int bs);
    if (real_levels(bs) == 0) begin
      store[bs].delete();
      side_anchored[bs] = 0;
    end
  endfunction

  function automatic longint new_key(int bs);
    longint key;
    if (!side_anchored[bs]) begin
      key = book_base[bs/2] + longint'($urandom_range(2000)) - 1000;
      side_anchored[bs] = 1;
      side_anchor[bs] = floor64(key) - longint'(AnchorOffset);
      return key;
    end
    do begin
      key = side_anchor[bs] + 1 + longint'($urandom_range(5800));
    end while (store[bs].exists(
        key
    ) && store[bs][key].count != 0);
    return key;
  endfunction

  function automatic void populate();
    for (int bs = 0; bs < NumBookSides; bs++) begin
      int n;
      store[bs].delete();
      side_anchored[bs] = 0;
      if ($urandom_range(99) < 12) continue;
      n = $urandom_range(3) == 0 ? $urandom_range(6) : $urandom_range(260);
      for (int i = 0; i < n; i++) begin
        longint key = new_key(bs);
        store[bs][key] = '{qty: 64'($urandom_range(100000, 1)), count: $urandom_range(40, 1)};
      end
      // Ghosts inside the window only
      for (int i = 0; i < n / 40; i++) begin
        longint key = side_anchor[bs] + 1 + longint'($urandom_range(4094));
        if (!store[bs].exists(key)) store[bs][key] = '{qty: 64'($urandom), count: 0};
      end
      release_if_empty(bs);
    end
    sync_truth();
  endfunction

  function automatic void sync_truth();
    for (int bs = 0; bs < NumBookSides; bs++) begin
      truth[bs].delete();
      foreach (store[bs][k]) if (store[bs][k].count != 0) truth[bs][k] = store[bs][k];
    end
  endfunction

  // Anchors seen by the walk. The model changes them at the rising edge, so
  // they are driven at the falling edge to keep the design's flops out of
  // the race.
  always @(negedge clk) begin
    for (int bs = 0; bs < NumBookSides; bs++) begin
      anchor_valid[bs] = side_anchored[bs];
      anchor_key[bs]   = key_t'(side_anchor[bs]);
    end
  end

  // ---------------------------------------------------------------------------
  // Event traffic
  // ---------------------------------------------------------------------------
  // An event writes the store 0 to 2 cycles before its record leaves the
  // scheduler model, so a read can see an event whose record is still to
  // come. A parked record leaves up to 12 cycles later still.
  typedef struct {
    bit          clear;
    bit          change;
    int          side;
    longint      key;
    level_s      level;
    int unsigned seq;
    int          beats;
    longint      out_due;
  } effect_s;

  typedef struct {
    int          book;
    longint      write_due;
    longint      due;
    bit          written;
    event_done_t done;
    effect_s     fx;
  } flight_s;

  flight_s     flights           [           $];
  effect_s     effects           [    NumBooks] [$];
  int unsigned book_seq          [    NumBooks];
  int          busy_age          [NumBookSides];
  bit          reported          [NumBookSides] [longint];
  longint      cycle;
  int          phase_even;

  // Traffic knobs, set per phase
  int          event_percent;
  int          walk_book_percent;
  int          clear_permille;
  int          slide_percent;
  int          single_percent;
  int          ready_percent;
  int          ovf_ready_percent;
  int          held_percent;
  int          aim_percent;
  int          park_percent;

  int          seed;
  bit          debug;
  int          walk_book;
  bit          walk_active;
  int          tready_percent;
  int          start_book;

  function automatic event_done_t emit(int book, output effect_s fx);
    event_done_t done;
    int          side;
    int          bs;
    done = '0;
    fx   = '{clear: 0, change: 0, side: 0, key: 0, level: '{0, 0}, seq: 0, beats: 1, out_due: -1};
    book_seq[book]++;
    done.ev.book = book_t'(book);
    done.ev.seq_num = book_seq[book];
    done.ev.type_valid = 1'b1;
    fx.seq = book_seq[book];

    if ($urandom_range(999) < clear_permille) begin
      done.ev.event_type = EvClear;
      fx.clear = 1;
      if (debug) $display("DEBUG %0d clear book %0d", cycle, book);
      for (int s = 0; s < 2; s++) begin
        store[2*book+s].delete();
        side_anchored[2*book+s] = 0;
      end
      return done;
    end

    if ($urandom_range(99) < single_percent) begin
      done.ev.event_type = EvDelete;
      done.ev.drop = 1'b1;
      return done;
    end

    side = $urandom_range(1);
    if (aimed(book)) side = int'(dut.u_snap.side_q);
    bs = 2 * book + side;
    done.side = side[0];
    fx.change = 1;
    fx.side = side;
    fx.beats = 2;
    if (aimed(book) && aim_key(bs, fx.key)) begin
      // Aimed at the level being read, or just ahead of the walk's cursor
      if (store[bs].exists(fx.key) && store[bs][fx.key].count != 0) begin
        if ($urandom_range(1) == 0) begin
          fx.level = '{qty: 0, count: 0};
          done.ev.event_type = EvDelete;
        end else begin
          fx.level = '{qty: 64'($urandom_range(100000, 1)), count: $urandom_range(40, 1)};
          done.ev.event_type = EvModify;
        end
      end else begin
        fx.level = '{qty: 64'($urandom_range(100000, 1)), count: $urandom_range(40, 1)};
        done.ev.event_type = EvAdd;
      end
      aimed_events++;
    end else if (side_anchored[bs] && real_levels(bs) != 0 && $urandom_range(1) == 0) begin
      longint keys[$];
      foreach (store[bs][k]) if (store[bs][k].count != 0) keys.push_back(k);
      fx.key = keys[$urandom_range(keys.size()-1)];
      if ($urandom_range(2) == 0) begin
        fx.level = '{qty: 0, count: 0};
        done.ev.event_type = EvDelete;
      end else begin
        fx.level = '{qty: 64'($urandom_range(100000, 1)), count: $urandom_range(40, 1)};
        done.ev.event_type = EvModify;
      end
    end else begin
      fx.key = new_key(bs);
      fx.level = '{qty: 64'($urandom_range(100000, 1)), count: $urandom_range(40, 1)};
      done.ev.event_type = EvAdd;
    end

    if (debug && book == walk_book) begin
      $display("DEBUG %0d event side %0d key %0d count %0d", cycle, bs, fx.key, fx.level.count);
    end
    if (fx.level.count == 0) store[bs].delete(fx.key);
    else store[bs][fx.key] = fx.level;
    release_if_empty(bs);

    done.change0.valid = 1'b1;
    done.change0.key   = key_t'(fx.key);
    done.change0.qty   = qty_t'(fx.level.qty);
    done.change0.count = count_t'(fx.level.count);

    if ($urandom_range(99) < slide_percent) slide_wait[book] = $urandom_range(24, 2);
    if ($urandom_range(99) < held_percent) held_wait[bs] = $urandom_range(8, 2);
    return done;
  endfunction

  // Events of the walked book aimed at the walk's current position
  int aimed_events;

  function automatic bit aimed(int book);
    return walk_active && (book == walk_book) && dut.u_snap.snap_regs_busy &&
        ($urandom_range(99) < aim_percent);
  endfunction

  function automatic bit aim_key(int bs, output longint key);
    key = 0;
    if (!side_anchored[bs] || (bs % 2) != int'(dut.u_snap.side_q)) return 0;
    if (dut.snap_sched_read_valid && $urandom_range(1) == 0) begin
      key = key_long(dut.snap_sched_read_key);
    end else if (dut.u_snap.cursor_valid_q) begin
      key = key_long(dut.u_snap.cursor_key_q) + longint'($urandom_range(3, 1));
    end else begin
      return 0;
    end
    return key > side_anchor[bs];
  endfunction

  // A slide moves the anchor of each side of the book to any step below its
  // best key, which moves levels between the window and overflow
  function automatic void finish_slide(int book);
    for (int s = 0; s < 2; s++) begin
      int bs = 2 * book + s;
      if (side_anchored[bs]) begin
        side_anchor[bs] = floor64(min_key(bs)) - 64 * longint'($urandom_range(70, 1));
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Scheduler client models
  // ---------------------------------------------------------------------------
  typedef struct {
    longint     due;
    logic [2:0] num;
    logic       exhausted;
    key_t [3:0] keys;
  } find_back_s;

  typedef struct {
    longint due;
    qty_t   qty;
    count_t count;
  } read_back_s;

  typedef struct {
    longint      due;
    ovf_result_t result;
  } ovf_back_s;

  find_back_s find_queue  [$];
  read_back_s read_queue  [$];
  ovf_back_s  ovf_queue   [$];

  int         errors;
  int         walk_errors;
  int         ghost_reads;
  int         ovf_levels;
  int         find_count;

  function automatic void fail(string text);
    $display("ERROR cycle %0d: %s", cycle, text);
    errors++;
    walk_errors++;
  endfunction

  // A request may meet a slide or held write only in the first cycle the
  // busy flag is high, because the walk sees the flag through a flop
  function automatic void check_request(string what, book_side_t side);
    int book = int'(side) / 2;
    if (!walk_active || book != walk_book) begin
      fail($sformatf("%s of book side %0d outside the walk of book %0d", what, side, walk_book));
    end
    if (busy_age[side] >= 2) begin
      fail($sformatf(
           "%s of book side %0d %0d cycles into a slide or held write", what, side, busy_age[side]
           ));
    end
  endfunction

  function automatic find_back_s answer_find(book_side_t side, key_t key);
    find_back_s back;
    longint anchor = side_anchor[side];
    longint start = (key_long(key) - anchor) & (Window - 1);
    longint hits[$];
    back = '{due: 0, num: '0, exhausted: 1'b1, keys: '0};
    foreach (store[side][k]) begin
      if (k >= anchor && k < anchor + Window && (k - anchor) > start) hits.push_back(k);
    end
    hits = sorted_keys(hits);
    for (int i = 0; i < hits.size() && i < 4; i++) begin
      back.keys[i] = key_t'(hits[i]);
      reported[side][hits[i]] = 1;
    end
    back.num = (hits.size() > 4) ? 3'd4 : 3'(hits.size());
    back.exhausted = hits.size() <= 4;
    return back;
  endfunction

  function automatic read_back_s answer_read(book_side_t side, key_t key);
    read_back_s back;
    longint     k = key_long(key);
    longint     anchor = side_anchor[side];
    back = '{due: 0, qty: '0, count: '0};
    if (!reported[side].exists(k)) begin
      fail($sformatf("level read of key %0d that find-next never reported", k));
    end else if (!store[side].exists(k)) begin
      // A level removed since its find reads as count 0
      ghost_reads++;
    end else if (k < anchor || k >= anchor + Window) begin
      fail($sformatf("level read of key %0d outside the window at %0d", k, anchor));
    end else begin
      back.qty   = qty_t'(store[side][k].qty);
      back.count = count_t'(store[side][k].count);
      if (store[side][k].count == 0) ghost_reads++;
    end
    return back;
  endfunction

  function automatic ovf_back_s answer_ovf(book_side_t side, key_t key);
    ovf_back_s back;
    longint    after = key_long(key);
    longint    limit = side_anchor[side] + Window;
    longint    hits[$];
    back = '{due: 0, result: '0};
    foreach (store[side][k]) begin
      if (k >= limit && k > after && store[side][k].count != 0) hits.push_back(k);
    end
    hits = sorted_keys(hits);
    back.result.valid = 1'b1;
    back.result.kind = OvfFind;
    back.result.book_side = side;
    back.result.found = hits.size() != 0;
    back.result.num_levels = (hits.size() > 2) ? 2'd2 : 2'(hits.size());
    back.result.exhausted = hits.size() <= 2;
    if (hits.size() > 0) begin
      back.result.level0 = '{
          key: key_t'(hits[0]),
          qty: qty_t'(store[side][hits[0]].qty),
          count: count_t'(store[side][hits[0]].count)
      };
    end
    if (hits.size() > 1) begin
      back.result.level1 = '{
          key: key_t'(hits[1]),
          qty: qty_t'(store[side][hits[1]].qty),
          count: count_t'(store[side][hits[1]].count)
      };
    end
    return back;
  endfunction

  // ---------------------------------------------------------------------------
  // Stream checker
  // ---------------------------------------------------------------------------
  // The consumer starts empty at SNAP_BEGIN and applies every later record of
  // the walked book. At SNAP_END it must hold the book as the stream stands.
  level_s      consumer        [       2] [longint];
  level_s      begin_book      [       2] [longint];
  bit          changed         [       2] [longint];
  int          sent            [       2] [longint];
  int unsigned last_seq        [NumBooks];
  bit          in_walk;
  bit          begin_seen;
  bit          clear_in_walk;
  int          walk_levels     [       2];
  longint      walk_last       [       2];
  bit          walk_last_valid [       2];
  bit          mid_record;
  effect_s     current;
  int          current_book;
  int          walks_passed;
  int          walks_failed;
  int          walks_cleared;
  int          level_records;
  int          delayed_records;
  int          urgent_cycles;
  longint      last_urgent;
  longint      reference_next;
  bit          check_latency;
  int          events_started;

  function automatic longint beat_key(int side, logic [31:0] price);
    return key_long(price_to_key(side[0], price));
  endfunction

  function automatic void apply_truth(int book, effect_s fx);
    if (fx.clear) begin
      truth[2*book].delete();
      truth[2*book+1].delete();
    end else if (fx.change) begin
      if (fx.level.count == 0) truth[2*book+fx.side].delete(fx.key);
      else truth[2*book+fx.side][fx.key] = fx.level;
    end
  endfunction

  function automatic void consume(int side, longint key, longint unsigned qty, int unsigned count);
    if (count == 0) consumer[side].delete(key);
    else consumer[side][key] = '{qty: qty, count: count};
  endfunction

  function automatic void end_walk(logic [BeatW-1:0] beat);
    snap_mark_record_t mark = snap_mark_record_t'(beat);
    bit                good = 1;
    int                errors_before = walk_errors;
    if (int'(mark.bid_levels) != walk_levels[0] || int'(mark.ask_levels) != walk_levels[1]) begin
      fail($sformatf(
           "SNAP_END counts %0d/%0d, sent %0d/%0d",
           mark.bid_levels,
           mark.ask_levels,
           walk_levels[0],
           walk_levels[1]
           ));
    end
    if (mark.seq_num != last_seq[walk_book]) begin
      fail($sformatf("SNAP_END sequence %0d, expected %0d", mark.seq_num, last_seq[walk_book]));
    end
    for (int s = 0; s < 2; s++) begin
      int bs = 2 * walk_book + s;
      foreach (truth[bs][k]) begin
        if (!consumer[s].exists(k) || consumer[s][k] != truth[bs][k]) begin
          if (good) begin
            fail($sformatf(
                 "book %0d side %0d key %0d missing or wrong after SNAP_END", walk_book, s, k));
          end
          good = 0;
        end
      end
      foreach (consumer[s][k]) begin
        if (!truth[bs].exists(k)) begin
          if (good)
            fail($sformatf("book %0d side %0d key %0d held after SNAP_END but gone", walk_book, s, k
                 ));
          good = 0;
        end
      end
      if (!clear_in_walk) begin
        foreach (begin_book[s][k]) begin
          if (!changed[s].exists(k) && (!sent[s].exists(k) || sent[s][k] != 1)) begin
            fail($sformatf(
                 "unchanged level side %0d key %0d sent %0d times",
                 s,
                 k,
                 sent[s].exists(
                     k
                 ) ? sent[s][k] : 0
                 ));
          end
        end
      end
    end
    if (walk_errors == errors_before) walks_passed++;
    else walks_failed++;
    if (clear_in_walk) walks_cleared++;
    in_walk = 0;
  endfunction

  function automatic void take_beat(logic [BeatW-1:0] beat, logic last);
    record_kind_e kind = record_kind_e'(beat[2:0]);
    if (mid_record) begin
      delta_record_t delta = delta_record_t'(beat);
      if (kind != RecDelta || !last) fail("second beat is not a closing level delta");
      if (in_walk && current_book == walk_book) begin
        if (delta.num_levels != 2'd1) fail("delta with two levels from a one-level event");
        consume(delta.side, beat_key(delta.side, delta.level0.price), delta.level0.qty,
                delta.level0.count);
        changed[delta.side][beat_key(delta.side, delta.level0.price)] = 1;
      end
      if (current.change && beat_key(delta.side, delta.level0.price) != current.key) begin
        fail("delta beat names another level than its event");
      end
      mid_record = 0;
      return;
    end

    unique case (kind)
      RecTop: begin
        top_record_t top = top_record_t'(beat);
        current_book = int'(top.book);
        if (effects[current_book].size() == 0) begin
          fail($sformatf("event record of book %0d with no event", current_book));
          return;
        end
        current = effects[current_book].pop_front();
        if (top.seq_num != current.seq) begin
          fail($sformatf(
               "book %0d record sequence %0d, expected %0d", current_book, top.seq_num, current.seq
               ));
        end
        if ((current.beats == 1) != last) fail("event record length differs from its event");
        apply_truth(current_book, current);
        last_seq[current_book] = top.seq_num;
        if (in_walk && current_book == walk_book && current.clear) begin
          consumer[0].delete();
          consumer[1].delete();
          clear_in_walk = 1;
        end
        mid_record = !last;
        if (current.out_due >= 0 && cycle != current.out_due) begin
          if (cycle - last_urgent > 40) begin
            fail($sformatf(
                 "event record out at cycle %0d, %0d without the walk", cycle, current.out_due));
          end
          delayed_records++;
        end
      end
      RecSnapBegin: begin
        snap_mark_record_t mark = snap_mark_record_t'(beat);
        if (!last) fail("SNAP_BEGIN without TLAST");
        if (!walk_active || in_walk || begin_seen || int'(mark.book) != walk_book) begin
          fail($sformatf("unexpected SNAP_BEGIN of book %0d", mark.book));
        end
        if (mark.seq_num != last_seq[walk_book]) begin
          fail($sformatf("SNAP_BEGIN sequence %0d, expected %0d", mark.seq_num, last_seq[walk_book]
               ));
        end
        in_walk = 1;
        begin_seen = 1;
        if (debug) $display("DEBUG %0d SNAP_BEGIN book %0d", cycle, walk_book);
        clear_in_walk = 0;
        for (int s = 0; s < 2; s++) begin
          consumer[s].delete();
          changed[s].delete();
          sent[s].delete();
          begin_book[s] = truth[2*walk_book+s];
          walk_levels[s] = 0;
          walk_last_valid[s] = 0;
        end
      end
      RecSnapLevel: begin
        snap_level_record_t level = snap_level_record_t'(beat);
        longint             key = beat_key(level.side, level.price);
        int                 bs = 2 * walk_book + level.side;
        level_records++;
        if (!last) fail("SNAP_LEVEL without TLAST");
        if (!in_walk || int'(level.book) != walk_book) begin
          fail("SNAP_LEVEL outside a walk");
          return;
        end
        if (clear_in_walk) fail("SNAP_LEVEL after a clear of the walked book");
        if (int'(level.index) != walk_levels[level.side]) begin
          fail($sformatf("SNAP_LEVEL index %0d, expected %0d", level.index, walk_levels[level.side]
               ));
        end
        if (walk_last_valid[level.side] && key <= walk_last[level.side]) begin
          fail($sformatf("SNAP_LEVEL key %0d not above %0d", key, walk_last[level.side]));
        end
        if (level.side == SideBid && walk_levels[1] != 0) fail("bid level after ask levels");
        if (!truth[bs].exists(key)) begin
          fail($sformatf("SNAP_LEVEL side %0d key %0d does not exist here", level.side, key));
        end else if (truth[bs][key].qty != longint'(level.qty) ||
                     truth[bs][key].count != int'(level.count)) begin
          fail($sformatf(
               "SNAP_LEVEL side %0d key %0d is %0d/%0d, expected %0d/%0d",
               level.side,
               key,
               level.qty,
               level.count,
               truth[bs][key].qty,
               truth[bs][key].count
               ));
        end
        consume(level.side, key, longint'(level.qty), int'(level.count));
        sent[level.side][key] = sent[level.side].exists(key) ? sent[level.side][key] + 1 : 1;
        walk_levels[level.side]++;
        walk_last[level.side] = key;
        walk_last_valid[level.side] = 1;
      end
      RecSnapEnd: begin
        if (!last) fail("SNAP_END without TLAST");
        if (!in_walk || int'(beat[10:7]) != walk_book) fail("SNAP_END outside a walk");
        else end_walk(beat);
      end
      default: fail($sformatf("beat of kind %0d", kind));
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle model
  // ---------------------------------------------------------------------------
  int     done_pulses;
  longint walk_cycles_total;
  longint walk_cycles_most;
  int     walks_timed;
  int     walk_starts;
  int     walks_aborted;
  bit     walk_done_seen;
  longint walk_started_at;

  function automatic void summary(int seed);
    $display(
        "snap: %0d levels sent, %0d from overflow, %0d ghost reads, %0d finds, %0d walks cut by a clear",
        level_records, ovf_levels, ghost_reads, find_count, walks_cleared);
    if (errors != 0 && walks_failed == 0) walks_failed = 1;
    $display("snap: %0d events aimed at the walk, walks took %0d cycles on average, %0d at most",
             aimed_events, walks_timed != 0 ? walk_cycles_total / walks_timed : 0,
             walk_cycles_most);
    $display("snap: seed %0d: %0d passed, %0d failed", seed, walks_passed, walks_failed);
  endfunction


  always @(posedge clk) begin
    cycle++;

    if (!rst_n) begin
      if (walk_active && !walk_done_seen) walks_aborted++;
      flights.delete();
      find_queue.delete();
      read_queue.delete();
      ovf_queue.delete();
      for (int b = 0; b < NumBooks; b++) begin
        effects[b].delete();
        last_seq[b] = 0;
      end
      sync_truth();
      in_walk = 0;
      mid_record = 0;
      walk_active = 0;
      start_wanted <= 1'b0;
      sched_egress_valid_s6 <= 1'b0;
      find_ready <= 1'b0;
      read_ready <= 1'b0;
      ovf_ready <= 1'b0;
      found_valid <= 1'b0;
      read_back_valid <= 1'b0;
      ovf_back_valid <= 1'b0;
      m_axis_tready <= 1'b0;
      side_busy <= '0;
      for (int bs = 0; bs < NumBookSides; bs++) busy_age[bs] = 0;
    end else begin
      // Output beats
      if (m_axis_tvalid && m_axis_tready) take_beat(m_axis_tdata, m_axis_tlast);
      for (int bs = 0; bs < NumBookSides; bs++) busy_age[bs] = side_busy[bs] ? busy_age[bs] + 1 : 0;
      if (dut.snap_urgent) begin
        last_urgent = cycle;
        urgent_cycles++;
      end

      // Walk start and done
      if (snap_start && !walk_active && !snap_busy) begin
        walk_active = 1;
        begin_seen = 0;
        walk_started_at = cycle;
        walk_done_seen = 0;
        walk_starts++;
        reported[2*walk_book].delete();
        reported[2*walk_book+1].delete();
      end
      if (snap_done) begin
        if (!walk_active) fail("done pulse with no walk");
        done_pulses++;
        walk_done_seen = 1;
        walks_timed++;
        walk_cycles_total += cycle - walk_started_at;
        if (cycle - walk_started_at > walk_cycles_most) walk_cycles_most = cycle - walk_started_at;
      end
      if (walk_active && !in_walk && begin_seen && !snap_busy) walk_active = 0;
      if (walk_active && cycle - walk_started_at > WalkTimeout) begin
        fail($sformatf("walk of book %0d did not finish", walk_book));
        summary(seed);
        $finish;
      end

      // Event started in the last cycle
      if (ingress_egress_start) begin
        automatic flight_s flight;
        flight.book = start_book;
        flight.due = cycle + EventLatency - 1 + $urandom_range(1);
        flight.write_due = flight.due - $urandom_range(2);
        if ($urandom_range(99) < park_percent) flight.due += $urandom_range(12, 1);
        flight.written = 0;
        flights.push_back(flight);
        events_started++;
      end

      // Store requests taken in the last cycle
      if (find_valid && find_ready) begin
        find_back_s back;
        check_request("find-next", find_side);
        back = answer_find(find_side, find_key);
        if (debug) begin
          $display("DEBUG %0d find side %0d after %0d anchor %0d: %0d keys %0d exhausted", cycle,
                   find_side, $signed(find_key), side_anchor[find_side], back.num, back.exhausted);
          for (int i = 0; i < 4; i++) $display("DEBUG   key %0d", key_long(back.keys[i]));
        end
        back.due = cycle + 2 + $urandom_range(2);
        find_queue.push_back(back);
        find_count++;
      end
      if (read_valid && read_ready) begin
        read_back_s back;
        check_request("level read", read_side);
        back = answer_read(read_side, read_key);
        if (debug) $display("DEBUG %0d read side %0d key %0d", cycle, read_side, $signed(read_key));
        back.due = cycle + $urandom_range(2);
        if (read_queue.size() != 0 && read_queue[$].due > back.due) back.due = read_queue[$].due;
        read_queue.push_back(back);
      end
      if (ovf_valid && ovf_ready) begin
        ovf_back_s back;
        check_request("overflow find", ovf_side);
        back = answer_ovf(ovf_side, ovf_key);
        if (debug)
          $display(
              "DEBUG %0d ovf side %0d after %0d anchor %0d: %0d levels %0d exhausted",
              cycle,
              ovf_side,
              $signed(
                  ovf_key
              ),
              side_anchor[ovf_side],
              back.result.num_levels,
              back.result.exhausted
          );
        if (debug) begin
          $display("DEBUG   levels %0d %0d", key_long(back.result.level0.key), key_long(
                   back.result.level1.key));
        end
        back.due = cycle + 1 + $urandom_range(3);
        ovf_levels += back.result.num_levels;
        ovf_queue.push_back(back);
      end

      // Responses
      found_valid <= 1'b0;
      if (find_queue.size() != 0 && find_queue[0].due <= cycle) begin
        automatic find_back_s back = find_queue.pop_front();
        found_valid <= 1'b1;
        found_num <= back.num;
        found_exhausted <= back.exhausted;
        found_keys <= back.keys;
      end
      read_back_valid <= 1'b0;
      if (read_queue.size() != 0 && read_queue[0].due <= cycle) begin
        automatic read_back_s back = read_queue.pop_front();
        read_back_valid <= 1'b1;
        read_back_qty   <= back.qty;
        read_back_count <= back.count;
      end
      ovf_back_valid <= 1'b0;
      if (ovf_queue.size() != 0 && ovf_queue[0].due <= cycle) begin
        automatic ovf_back_s back = ovf_queue.pop_front();
        ovf_back_valid <= 1'b1;
        ovf_back <= back.result;
      end
      find_ready <= ($urandom_range(99) < ready_percent);
      read_ready <= ($urandom_range(99) < ready_percent);
      ovf_ready  <= ($urandom_range(99) < ovf_ready_percent);

      // Store writes in order of start, then the record of the oldest event
      foreach (flights[i]) begin
        if (flights[i].written) continue;
        if (flights[i].write_due > cycle) break;
        flights[i].done = emit(flights[i].book, flights[i].fx);
        flights[i].written = 1;
      end
      sched_egress_valid_s6 <= 1'b0;
      if (flights.size() != 0 && flights[0].written && flights[0].due <= cycle) begin
        automatic flight_s flight = flights.pop_front();
        sched_egress_valid_s6 <= 1'b1;
        sched_egress_done_s6  <= flight.done;
        // With m_axis_tready high, beat 0 leaves two cycles after its record
        // unless earlier event beats are ahead of it
        if (check_latency) begin
          if (reference_next < cycle + 2) reference_next = cycle + 2;
          flight.fx.out_due = reference_next;
          reference_next += flight.fx.beats;
        end
        effects[flight.book].push_back(flight.fx);
      end

      // Slides
      for (int b = 0; b < NumBooks; b++) begin
        if (slide_wait[b] != 0) begin
          slide_wait[b]--;
          if (slide_wait[b] == 0) finish_slide(b);
        end
      end

      // A side is busy while its book slides or it has a held write
      for (int bs = 0; bs < NumBookSides; bs++) begin
        if (held_wait[bs] != 0) held_wait[bs]--;
        side_busy[bs] <= (slide_wait[bs/2] != 0) || (held_wait[bs] != 0);
      end

      // Next start, on even cycles only
      phase_even = !phase_even;
      start_wanted <= 1'b0;
      if (phase_even && $urandom_range(99) < event_percent) begin
        automatic
        int
        book = (walk_active && $urandom_range(
            99
        ) < walk_book_percent) ? walk_book : $urandom_range(
            NumBooks - 1
        );
        start_wanted <= 1'b1;
        start_book   <= book;
      end
      m_axis_tready <= ($urandom_range(99) < tready_percent);
    end
  end

  // ---------------------------------------------------------------------------
  // Walk requests
  // ---------------------------------------------------------------------------
  task automatic request_walk(int book);
    @(negedge clk);
    snap_book  = book_t'(book);
    snap_start = 1'b1;
    @(negedge clk);
    snap_start = 1'b0;
  endtask

  task automatic run_walks(int count, string name);
    int passed_before = walks_passed;
    int failed_before = walks_failed;
    for (int i = 0; i < count; i++) begin
      int book;
      do begin
        @(posedge clk);
      end while (snap_busy || walk_active || in_walk);
      repeat ($urandom_range(30)) @(posedge clk);
      book = $urandom_range(NumBooks - 1);
      walk_book = book;
      request_walk(book);
      // A second start while busy must be ignored
      if ($urandom_range(3) == 0) begin
        repeat ($urandom_range(20, 2)) @(posedge clk);
        @(negedge clk);
        if (snap_busy) begin
          snap_book  = book_t'((book + 1) % NumBooks);
          snap_start = 1'b1;
          @(negedge clk);
          snap_start = 1'b0;
          snap_book  = book_t'(book);
        end
      end
    end
    do begin
      @(posedge clk);
    end while (snap_busy || walk_active || in_walk);
    $display("%s: %0d walks passed, %0d failed", name, walks_passed - passed_before,
             walks_failed - failed_before);
  endtask

  // The reference assumes an empty output queue, so the input pauses until
  // the queue has drained
  task automatic start_latency_check();
    int rate = event_percent;
    event_percent = 0;
    repeat (40) @(posedge clk);
    reference_next = 0;
    check_latency  = 1;
    event_percent  = rate;
  endtask

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------
  // Reset is asserted before the first edge, so the random initial state
  // never reaches the checkers
  initial begin
    #0.4;
    rst_n = 1'b0;
  end

  initial begin
    snap_start = 1'b0;
    snap_book  = '0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    debug = $test$plusargs("debug");
    $display("snap: seed %0d", seed);
    errors = 0;
    walks_aborted = 0;
    aimed_events = 0;
    walk_cycles_total = 0;
    walk_cycles_most = 0;
    walks_timed = 0;
    cycle = 0;
    phase_even = 0;
    last_urgent = -1000;
    for (int b = 0; b < NumBooks; b++) begin
      book_base[b]  = longint'($urandom_range(4000000)) - 2000000;
      book_seq[b]   = $urandom;
      slide_wait[b] = 0;
    end
    for (int bs = 0; bs < NumBookSides; bs++) held_wait[bs] = 0;
    event_percent = 0;
    walk_book_percent = 0;
    clear_permille = 0;
    slide_percent = 0;
    single_percent = 50;
    ready_percent = 100;
    ovf_ready_percent = 100;
    tready_percent = 100;
    held_percent = 0;
    aim_percent = 0;
    park_percent = 0;
    check_latency = 0;
    populate();

    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // Quiet book, every port ready
    run_walks(6, "quiet");

    // Quiet book, random delays on every store port
    ready_percent = 40;
    ovf_ready_percent = 30;
    tready_percent = 60;
    run_walks(6, "delays");

    // Live traffic with clears and slides
    event_percent = 60;
    walk_book_percent = 50;
    clear_permille = 6;
    slide_percent = 10;
    held_percent = 5;
    aim_percent = 30;
    park_percent = 5;
    tready_percent = 85;
    run_walks(30, "traffic");
    park_percent = 0;

    // Full event rate with m_axis_tready high: no event record may be delayed
    event_percent = 100;
    walk_book_percent = 30;
    clear_permille = 2;
    tready_percent = 100;
    ready_percent = 70;
    start_latency_check();
    run_walks(20, "full_rate");
    check_latency = 0;
    repeat (60) @(posedge clk);
    $display("full_rate: %0d event records delayed behind a starved walk, %0d urgent cycles",
             delayed_records, urgent_cycles);

    // Every event on the walked book at the full rate, many aimed at the
    // walk's position, with slides, held writes and slow store ports
    walk_book_percent = 100;
    clear_permille = 1;
    slide_percent = 4;
    held_percent = 4;
    aim_percent = 40;
    park_percent = 5;
    ready_percent = 50;
    ovf_ready_percent = 40;
    start_latency_check();
    run_walks(20, "walked_rate");
    check_latency = 0;
    repeat (60) @(posedge clk);
    $display("walked_rate: %0d event records delayed behind a starved walk, %0d urgent cycles",
             delayed_records, urgent_cycles);
    walk_book_percent = 30;
    slide_percent = 10;
    held_percent = 5;
    aim_percent = 30;
    park_percent = 0;
    ready_percent = 70;
    ovf_ready_percent = 100;

    // Heavy output backpressure starves the walk
    tready_percent = 30;
    single_percent = 10;
    run_walks(10, "backpressure");

    // Reset in the middle of a walk, then a start in the first cycle after it
    tready_percent = 90;
    single_percent = 50;
    for (int r = 0; r < 3; r++) begin
      walk_book = $urandom_range(NumBooks - 1);
      request_walk(walk_book);
      repeat ($urandom_range(400, 20)) @(posedge clk);
      @(negedge clk);
      rst_n = 1'b0;
      repeat (3) @(negedge clk);
      walk_book  = $urandom_range(NumBooks - 1);
      snap_book  = book_t'(walk_book);
      snap_start = 1'b1;
      rst_n      = 1'b1;
      @(negedge clk);
      snap_start = 1'b0;
      do begin
        @(posedge clk);
      end while (snap_busy || walk_active || in_walk);
    end
    run_walks(4, "after_reset");

    // Drain
    event_percent = 0;
    repeat (200) @(posedge clk);

    if (done_pulses + walks_aborted != walk_starts) begin
      fail($sformatf(
           "%0d done pulses and %0d resets for %0d walks", done_pulses, walks_aborted, walk_starts
           ));
    end
    summary(seed);
    $finish;
  end

endmodule
