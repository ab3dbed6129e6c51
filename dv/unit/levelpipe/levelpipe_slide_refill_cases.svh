// =============================================================================
// levelpipe_slide_refill_cases.svh : refills and anchors of a sliding side
// =============================================================================

// ---------------------------------------------------------------------------
// Activity of the side under test
// ---------------------------------------------------------------------------
int     slide_case_side = -1;
int     slide_case_deletes;
int     slide_case_appends;
int     slide_case_passes;
int     slide_pulses [NumBookSides];

always @(posedge clk) begin
  if (!rst_n) begin
    foreach (slide_pulses[s]) slide_pulses[s] = 0;
  end else begin
    if (sched_regs_slide) slide_pulses[sched_regs_slide_side]++;
    if (slide_case_side >= 0) begin
      if (ordtab_sched_valid_s3 === 1'b1 &&
          ordtab_sched_event_s3.ev.event_type == EvDelete &&
          book_side(ordtab_sched_event_s3.ev.book, ordtab_sched_event_s3.side) ==
          book_side_t'(slide_case_side) &&
          u_sched.side_moving[slide_case_side]) begin
        slide_case_deletes++;
      end
      if (u_sched.phase_odd_q && sched_ladder_op_valid_s3 &&
          sched_ladder_op_s3.kind != LadAppend &&
          int'(sched_ladder_op_s3.book) == slide_case_side / 2 &&
          u_sched.side_moving[slide_case_side]) begin
        slide_case_passes++;
      end
      if (ladder_sched_result_s4.valid && ladder_sched_result_s4.kind == LadAppend &&
          ladder_sched_result_s4.append_accepted &&
          book_side(ladder_sched_result_s4.book, ladder_sched_result_s4.side) ==
          book_side_t'(slide_case_side) &&
          u_sched.side_moving[slide_case_side]) begin
        slide_case_appends++;
      end
    end
  end
end

// ---------------------------------------------------------------------------
// Deletes of ladder levels during a long spill
// ---------------------------------------------------------------------------
// Eighty levels 4 keys apart near the touch and 100 levels 7 keys apart at
// the deep end of the window. An add 1,500 keys better than the touch starts
// a better slide that spills the deep levels, and 30 deletes of ladder levels
// follow at the full rate. The deletes wait while the engine moves the
// levels and apply after the slide, so the ladder is refilled from the part
// of the window that both anchors share once they replay.
task automatic slide_refill_spill(int book, int side);
  longint base;
  int     bs;
  bs   = 2 * book + side;
  gen_clear(book);
  wait_settled(20);
  base = 200000 + 64 * longint'($urandom_range(200));
  for (int i = 0; i < 80; i++) gen_add(book, side, base + longint'(i * 4), 10 + i);
  for (int j = 0; j < 100; j++) gen_add(book, side, base + 3000 + longint'(j * 7), 5 + j % 9);
  wait_settled(40);

  slide_case_side    = bs;
  slide_case_deletes = 0;
  slide_case_appends = 0;
  slide_case_passes  = 0;
  gen_add(book, side, base - 1500, 7);
  watch_start(bs);
  for (int i = 0; i < 30; i++) begin
    wait_for_room();
    note_ladder_take_at_pass(bs);
    gen_delete(book, side, base + longint'(i * 4), 0);
  end
  wait_settled(80);
  watch_report("slide refill spill");
  slide_case_side = -1;
  $display("slide refill spill: %0d deletes and %0d appends while the side moved",
           slide_case_deletes, slide_case_appends);
  flow_expect(slide_case_deletes >= 10,
              $sformatf("only %0d deletes met the spill", slide_case_deletes));
  flow_expect(slide_case_passes == 0,
              $sformatf("%0d events of the book passed while the side moved", slide_case_passes));
  check_ladder(bs, "slide refill spill");
  flow_drain(book, side, 240);
  check_ladder(bs, "slide refill spill drained");
endtask

// ---------------------------------------------------------------------------
// Deletes of ladder levels during a restore
// ---------------------------------------------------------------------------
// A hundred levels 5 keys apart from the touch and 40 overflow levels just
// past the window. Deleting the best 39 levels moves the touch past the
// guard band, and the worse slide restores the overflow levels while 17 more
// deletes follow. Their refills come from the levels near the touch.
task automatic slide_refill_restore(int book, int side);
  longint base;
  longint key;
  int     bs;
  bs   = 2 * book + side;
  gen_clear(book);
  wait_settled(20);
  base = -64 * (4600 + longint'($urandom_range(200)));
  for (int i = 0; i < 100; i++) gen_add(book, side, base + longint'(i * 5), 4 + i);
  for (int j = 0; j < 40; j++) gen_add(book, side, base + 3780 + longint'(j * 4), 30 + j);
  wait_settled(40);

  slide_case_side    = bs;
  slide_case_deletes = 0;
  slide_case_appends = 0;
  slide_case_passes  = 0;
  watch_start(bs);
  for (int i = 0; i < 56; i++) begin
    void'(best_key(bs, key));
    wait_for_room();
    note_ladder_take_at_pass(bs);
    gen_delete(book, side, key, 0);
  end
  wait_settled(80);
  watch_report("slide refill restore");
  slide_case_side = -1;
  $display("slide refill restore: %0d deletes and %0d appends while the side moved",
           slide_case_deletes, slide_case_appends);
  flow_expect(slide_case_deletes >= 5,
              $sformatf("only %0d deletes met the restore", slide_case_deletes));
  flow_expect(slide_case_passes == 0,
              $sformatf("%0d events of the book passed while the side moved", slide_case_passes));
  flow_expect(slide_case_appends > 0, "no append of the side while it moved");
  check_ladder(bs, "slide refill restore");
  flow_drain(book, side, 100);
  check_ladder(bs, "slide refill restore drained");
endtask

// ---------------------------------------------------------------------------
// Side emptied during its slide
// ---------------------------------------------------------------------------
// The side loses its last level while its worse slide restores a + 4150,
// and the adds right behind it are started before the book is held. The
// first of them must set the anchor a side with no anchor would take, and
// only the first slide counts.
task automatic slide_refill_release(int book, int side);
  longint a;
  int     bs;
  int     pulses_before;
  bs = 2 * book + side;
  gen_clear(book);
  wait_settled(20);
  a = 64 * (7800 + longint'($urandom_range(200)));
  gen_add(book, side, a + 340, 5);
  gen_add(book, side, a + 300, 6);
  gen_delete(book, side, a + 340, 0);
  wait_settled(20);
  flow_expect(model.anchor[bs] == a, "release case does not start from anchor a");
  pulses_before = slide_pulses[bs];
  gen_add(book, side, a + 4150, 10);
  gen_delete(book, side, a + 300, 0);
  gen_delete(book, side, a + 4150, 0);
  gen_add(book, side, a + 4000, 3);
  gen_add(book, side, a + 4200, 4);
  wait_settled(40);
  flow_expect(slide_pulses[bs] - pulses_before == 1,
              $sformatf("%0d slides counted for one anchor move and one anchor set",
                        slide_pulses[bs] - pulses_before));
  flow_expect(u_sched.anchor_valid_q[bs] && (u_sched.anchor_key_q[bs] == key_t'(model.anchor[bs])),
              $sformatf("anchor %0d after the side was emptied during its slide, model %0d",
                        $signed(u_sched.anchor_key_q[bs]), model.anchor[bs]));
  check_ladder(bs, "slide refill release");
  flow_drain(book, side, 10);
  check_ladder(bs, "slide refill release drained");
endtask

// ---------------------------------------------------------------------------
// Anchor switch over a refill chain that reaches the overflow store
// ---------------------------------------------------------------------------
// A full side prefetches its refills and holds them. Past its 32 ladder
// levels lie a few window levels and a few overflow levels, so the chain
// runs from window contexts into overflow contexts. Deleting the touch then
// slides the anchor with nothing to move. The switch clears every context
// that waits on the overflow store or ends on an overflow level, and the
// contexts chained behind them. Counted are switches that met a cleared
// context with a live successor of neither kind beside a head that stays.
longint switch_chain_cuts;
longint switch_chain_any;

always @(posedge clk) begin
  if (rst_n && u_sched.u_refill.sched_refill_switch_valid) begin
    bit cut;
    bit kept_head;
    cut       = 0;
    kept_head = 0;
    for (int i = 0; i < u_sched.u_refill.NumContexts; i++) begin
      if (u_sched.u_refill.ctx_active[i] &&
          (u_sched.u_refill.ctx_side[i] == u_sched.u_refill.sched_refill_switch_side)) begin
        switch_chain_any++;
        if (!u_sched.u_refill.pred_alive[i] && !u_sched.u_refill.ctx_ovf_wait[i] &&
            !u_sched.u_refill.ctx_ovf_tail[i])
          kept_head = 1;
        if (u_sched.u_refill.pred_alive[i] && !u_sched.u_refill.ctx_ovf_wait[i] &&
            !u_sched.u_refill.ctx_ovf_tail[i] &&
            (u_sched.u_refill.ctx_ovf_wait[u_sched.u_refill.ctx_pred[i]] ||
             u_sched.u_refill.ctx_ovf_tail[u_sched.u_refill.ctx_pred[i]]))
          cut = 1;
      end
    end
    if (cut && kept_head) switch_chain_cuts++;
    if (trace_on) begin
      for (int i = 0; i < u_sched.u_refill.NumContexts; i++) begin
        if (u_sched.u_refill.ctx_active[i] &&
            (u_sched.u_refill.ctx_side[i] == u_sched.u_refill.sched_refill_switch_side))
          $display("T%0d switch ctx %0d pred %0d/%0d alive %0d wait %0d tail %0d exh %0d entries %0d",
                   cycle, i, u_sched.u_refill.ctx_pred_valid[i], u_sched.u_refill.ctx_pred[i],
                   u_sched.u_refill.pred_alive[i], u_sched.u_refill.ctx_ovf_wait[i],
                   u_sched.u_refill.ctx_ovf_tail[i], u_sched.u_refill.ctx_exhausted[i],
                   u_sched.u_refill.ctx_entries[i]);
      end
    end
  end
end

task automatic slide_refill_switch_chain(int book, int side, int window_levels, int ovf_levels,
                                         int gap);
  longint a;
  longint key;
  int     bs;
  bs = 2 * book + side;
  gen_clear(book);
  wait_settled(20);
  a = 64 * (3000 + longint'($urandom_range(200)));
  gen_add(book, side, a + 340, 5);
  for (int i = 0; i < 31; i++) gen_add(book, side, a + 600 + longint'(i * 40), 10 + i);
  for (int i = 0; i < window_levels; i++) gen_add(book, side, a + 3000 + longint'(i * 4), 50 + i);
  for (int i = 0; i < ovf_levels; i++) gen_add(book, side, a + 6000 + longint'(i * 100), 70 + i);
  wait_settled(80);

  // Ladder levels taken out one at a time, so that the refills that replace
  // them run ahead into the levels past the ladder
  for (int i = 0; i < gap; i++) begin
    gen_delete(book, side, a + 1000 + longint'(i * 40), 0);
    wait_settled(40);
  end

  // Worse slide to a + 256, which leaves every overflow level outside
  if (trace_on) $display("T%0d switch chain case: %0d window levels, %0d overflow levels, gap %0d", cycle,
                         window_levels, ovf_levels, gap);
  gen_delete(book, side, a + 340, 0);
  wait_settled(40);
  flow_expect(u_sched.anchor_valid_q[bs] && (longint'($signed(u_sched.anchor_key_q[bs])) == a + 256),
              $sformatf("anchor %0d after the delete, expected a + 256",
                        longint'($signed(u_sched.anchor_key_q[bs])) - a));
  check_ladder(bs, "switch chain");

  // Best first, each delete gap cycles after the one before is taken
  while (best_key(bs, key)) begin
    gen_delete(book, side, key, 0);
    wait_for_room();
    repeat (gap) @(posedge clk);
  end
  wait_settled(40);
  check_ladder(bs, "switch chain drained");
endtask

task automatic slide_refill_switch_cases();
  switch_chain_cuts = 0;
  switch_chain_any  = 0;
  for (int window_levels = 0; window_levels < 10; window_levels++) begin
    for (int ovf_levels = 1; ovf_levels < 6; ovf_levels++) begin
      for (int gap = 0; gap < 4; gap++) begin
        slide_refill_switch_chain(11, (window_levels + ovf_levels + gap) % 2, window_levels,
                                  ovf_levels, gap);
      end
    end
  end
  $display("slide: switch chain cases, %0d contexts met by a switch, %0d switches cutting a chain beside a head",
           switch_chain_any, switch_chain_cuts);
  flow_expect(switch_chain_cuts != 0, "no switch cut a refill chain beside a head that stays");
endtask

task automatic slide_refill_cases();
  slide_refill_spill(7, 0);
  slide_refill_restore(8, 1);
  slide_refill_release(9, 1);
  slide_refill_release(10, 0);
  slide_refill_switch_cases();
endtask
