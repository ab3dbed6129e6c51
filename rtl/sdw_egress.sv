// =============================================================================
// sdw_egress.sv : record build, snapshot walk and output queue
// =============================================================================

module sdw_egress
  import sdw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic        sched_egress_valid_s6,
    input event_done_t sched_egress_done_s6,

    input  logic  ingress_egress_start,
    input  book_t ingress_egress_book,
    output logic  egress_ingress_room,

    // Record beats of events waiting behind a slide
    input  logic sched_egress_wait_push,
    input  logic sched_egress_wait_pop,
    output logic egress_sched_replay_room,

    output logic             m_axis_tvalid,
    input  logic             m_axis_tready,
    output logic [BeatW-1:0] m_axis_tdata,
    output logic             m_axis_tlast,

    output record_report_t egress_regs_report,

    // Snapshot requests
    input  logic  regs_egress_snap_start,
    input  book_t regs_egress_snap_book,
    output logic  egress_regs_snap_busy,
    output logic  egress_regs_snap_done,

    // Snapshot access to the book
    input logic [NumBookSides-1:0] sched_snap_side_busy,
    input logic [NumBookSides-1:0] sched_snap_anchor_valid,
    input key_t [NumBookSides-1:0] sched_snap_anchor_key,

    output logic             snap_sched_find_valid,
    output book_side_t       snap_sched_find_side,
    output key_t             snap_sched_find_key,
    input  logic             sched_snap_find_ready,
    input  logic             sched_snap_find_valid_f3,
    input  logic       [2:0] sched_snap_find_num_f3,
    input  logic             sched_snap_find_exhausted_f3,
    input  key_t       [3:0] sched_snap_find_keys_f3,

    output logic       snap_sched_read_valid,
    output book_side_t snap_sched_read_side,
    output key_t       snap_sched_read_key,
    input  logic       sched_snap_read_ready,
    input  logic       sched_snap_read_valid_r1,
    input  qty_t       sched_snap_read_qty_r1,
    input  count_t     sched_snap_read_count_r1,

    output logic        snap_sched_ovf_valid,
    output book_side_t  snap_sched_ovf_side,
    output key_t        snap_sched_ovf_key,
    input  logic        sched_snap_ovf_ready,
    input  logic        sched_snap_ovf_valid,
    input  ovf_result_t sched_snap_ovf_result
);

  localparam int unsigned QueueBeats = 32;
  localparam int unsigned NumBanks = 2;
  localparam int unsigned BankDepth = QueueBeats / NumBanks;
  localparam int unsigned BankLevelW = $clog2(BankDepth + 1);
  localparam int unsigned CreditW = $clog2(QueueBeats + 1);
  localparam int unsigned EntryW = BeatW + 1;
  localparam int unsigned RecordBeats = 2;

  typedef logic [CreditW-1:0] credit_t;
  typedef logic [EntryW-1:0] entry_t;

  // ---------------------------------------------------------------------------
  // Event and tops
  // ---------------------------------------------------------------------------
  // The record publishes only part of the event
  /* verilator lint_off UNUSEDSIGNAL */
  event_t    ev;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      event_side;
  logic      is_clear;
  side_top_t bid_top;
  side_top_t ask_top;
  side_top_t side_top;

  assign ev         = sched_egress_done_s6.ev;
  assign event_side = sched_egress_done_s6.side;
  assign is_clear   = (ev.event_type == EvClear);

  always_comb begin
    bid_top = sched_egress_done_s6.bid_top;
    ask_top = sched_egress_done_s6.ask_top;
    if (is_clear) begin
      bid_top.valid = 1'b0;
      ask_top.valid = 1'b0;
    end
  end

  assign side_top = event_side ? ask_top : bid_top;

  // Crossed book
  // The keys are added instead of comparing the two prices, which keeps one
  // adder on the path. Bid key plus ask key is ask price minus bid price, and
  // the book is crossed when that is 0 or below.
  logic [KeyW:0] key_sum;
  logic          crossed;

  assign key_sum = {bid_top.level.key[KeyW-1], bid_top.level.key} +
                   {ask_top.level.key[KeyW-1], ask_top.level.key};
  assign crossed = bid_top.valid && ask_top.valid && (key_sum[KeyW] || (key_sum == '0));

  // ---------------------------------------------------------------------------
  // Top-of-book beat
  // ---------------------------------------------------------------------------
  top_record_t top_beat;

  always_comb begin
    top_beat            = '0;
    top_beat.kind       = RecTop;
    top_beat.event_type = ev.event_type;
    top_beat.side       = event_side;
    top_beat.book       = book_field_t'(ev.book);
    top_beat.stale      = ev.stale;
    top_beat.crossed    = crossed;
    top_beat.rejected   = ev.drop;
    top_beat.bid_valid  = bid_top.valid;
    top_beat.ask_valid  = ask_top.valid;
    top_beat.seq_num    = ev.seq_num;
    top_beat.timestamp  = ev.timestamp;

    if (side_top.valid) begin
      top_beat.best_count = side_top.level.count;
    end
    if (bid_top.valid) begin
      top_beat.bid_price = key_to_price(SideBid, bid_top.level.key);
      top_beat.bid_qty   = bid_top.level.qty;
    end
    if (ask_top.valid) begin
      top_beat.ask_price = key_to_price(SideAsk, ask_top.level.key);
      top_beat.ask_qty   = ask_top.level.qty;
    end
  end

  // ---------------------------------------------------------------------------
  // Level-delta beat
  // ---------------------------------------------------------------------------
  level_report_t change0;
  level_report_t change1;
  logic          applied;
  logic          keep0;
  logic          keep1;
  logic          has_delta;
  delta_record_t delta_beat;

  assign change0 = sched_egress_done_s6.change0;
  assign change1 = sched_egress_done_s6.change1;
  assign applied = !ev.drop && !is_clear;

  // The level at the event side's top is carried by beat 0
  assign keep0 = applied && change0.valid &&
                 !(side_top.valid && (change0.key == side_top.level.key));
  assign keep1 = applied && change1.valid &&
                 !(side_top.valid && (change1.key == side_top.level.key));
  assign has_delta = keep0 || keep1;

  function automatic delta_level_t delta_level(input logic side, input key_t key, input qty_t qty,
                                               input count_t count);
    delta_level_t level;
    level       = '0;
    level.price = key_to_price(side, key);
    level.qty   = qty;
    level.count = count;
    return level;
  endfunction

  always_comb begin
    delta_beat            = '0;
    delta_beat.kind       = RecDelta;
    delta_beat.num_levels = (keep0 && keep1) ? 2'd2 : 2'd1;
    delta_beat.side       = event_side;
    delta_beat.book       = book_field_t'(ev.book);
    delta_beat.seq_num    = ev.seq_num;
    if (keep0) begin
      delta_beat.level0 = delta_level(event_side, change0.key, change0.qty, change0.count);
    end else begin
      delta_beat.level0 = delta_level(event_side, change1.key, change1.qty, change1.count);
    end
    if (keep0 && keep1) begin
      delta_beat.level1 = delta_level(event_side, change1.key, change1.qty, change1.count);
    end
  end

  // ---------------------------------------------------------------------------
  // Last sequence per book
  // ---------------------------------------------------------------------------
  seq_t [NumBooks-1:0] last_seq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_seq_q <= '0;
    end else if (sched_egress_valid_s6) begin
      last_seq_q[ev.book] <= ev.seq_num;
    end
  end

  // ---------------------------------------------------------------------------
  // Snapshot walk
  // ---------------------------------------------------------------------------
  logic                           snap_valid;
  logic              [ BeatW-1:0] snap_beat;
  logic                           snap_urgent;
  logic                           snap_push;
  logic              [EntryW-1:0] snap_entry;
  logic                           snap_hold;
  snap_mark_record_t              snap_mark;

  logic              [       1:0] snap_change_valid;
  key_t              [       1:0] snap_change_key;

  assign snap_change_valid = {applied && change1.valid, applied && change0.valid};
  assign snap_change_key   = {change1.key, change0.key};

  sdw_snap u_snap (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .regs_snap_start             (regs_egress_snap_start),
      .regs_snap_book              (regs_egress_snap_book),
      .snap_regs_busy              (egress_regs_snap_busy),
      .snap_regs_done              (egress_regs_snap_done),
      .egress_snap_start_valid     (ingress_egress_start),
      .egress_snap_start_book      (ingress_egress_book),
      .egress_snap_record_valid    (sched_egress_valid_s6),
      .egress_snap_record_book     (ev.book),
      .egress_snap_record_side     (event_side),
      .egress_snap_record_clear    (is_clear),
      .egress_snap_change_valid    (snap_change_valid),
      .egress_snap_change_key      (snap_change_key),
      .snap_egress_valid           (snap_valid),
      .snap_egress_beat            (snap_beat),
      .snap_egress_urgent          (snap_urgent),
      .egress_snap_stalled         (m_axis_tvalid && !m_axis_tready),
      .egress_snap_take            (snap_push),
      .sched_snap_side_busy        (sched_snap_side_busy),
      .sched_snap_anchor_valid     (sched_snap_anchor_valid),
      .sched_snap_anchor_key       (sched_snap_anchor_key),
      .snap_sched_find_valid       (snap_sched_find_valid),
      .snap_sched_find_side        (snap_sched_find_side),
      .snap_sched_find_key         (snap_sched_find_key),
      .sched_snap_find_ready       (sched_snap_find_ready),
      .sched_snap_find_valid_f3    (sched_snap_find_valid_f3),
      .sched_snap_find_num_f3      (sched_snap_find_num_f3),
      .sched_snap_find_exhausted_f3(sched_snap_find_exhausted_f3),
      .sched_snap_find_keys_f3     (sched_snap_find_keys_f3),
      .snap_sched_read_valid       (snap_sched_read_valid),
      .snap_sched_read_side        (snap_sched_read_side),
      .snap_sched_read_key         (snap_sched_read_key),
      .sched_snap_read_ready       (sched_snap_read_ready),
      .sched_snap_read_valid_r1    (sched_snap_read_valid_r1),
      .sched_snap_read_qty_r1      (sched_snap_read_qty_r1),
      .sched_snap_read_count_r1    (sched_snap_read_count_r1),
      .snap_sched_ovf_valid        (snap_sched_ovf_valid),
      .snap_sched_ovf_side         (snap_sched_ovf_side),
      .snap_sched_ovf_key          (snap_sched_ovf_key),
      .sched_snap_ovf_ready        (sched_snap_ovf_ready),
      .sched_snap_ovf_valid        (sched_snap_ovf_valid),
      .sched_snap_ovf_result       (sched_snap_ovf_result)
  );

  // Begin and end records carry the book's last event sequence
  always_comb begin
    snap_mark = snap_mark_record_t'(snap_beat);
    if ((snap_mark.kind == RecSnapBegin) || (snap_mark.kind == RecSnapEnd)) begin
      snap_mark.seq_num = last_seq_q[book_t'(snap_mark.book)];
    end
  end

  assign snap_entry = {1'b1, snap_mark};
  assign snap_hold  = snap_valid && snap_urgent;

  // ---------------------------------------------------------------------------
  // Output queue
  // ---------------------------------------------------------------------------
  // Beats alternate between two banks in stream order, so both beats of a
  // record are queued in the cycle they are built. The banks are show-ahead
  // flops, so a record queued at the end of S+6 drives m_axis in S+7.
  logic                                  write_bank_q;
  logic                                  read_bank_q;
  logic                                  beat_out;
  entry_t                                top_entry;
  entry_t                                delta_entry;
  logic   [NumBanks-1:0]                 bank_push;
  logic   [NumBanks-1:0]                 bank_pop;
  logic   [NumBanks-1:0]                 bank_empty;
  entry_t [NumBanks-1:0]                 bank_push_data;
  entry_t [NumBanks-1:0]                 bank_pop_data;

  // Full flags and levels are read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic   [NumBanks-1:0]                 bank_full;
  logic   [NumBanks-1:0][BankLevelW-1:0] bank_level;
  /* verilator lint_on UNUSEDSIGNAL */

  // A walk record takes the place of beat 0 in a cycle with no event record
  assign top_entry   = snap_push ? snap_entry : {!has_delta, top_beat};
  assign delta_entry = {1'b1, delta_beat};
  assign beat_out    = m_axis_tvalid && m_axis_tready;

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    assign bank_push[bank] = (sched_egress_valid_s6 && ((write_bank_q == bank[0]) || has_delta)) ||
                             (snap_push && (write_bank_q == bank[0]));
    assign bank_push_data[bank] = (write_bank_q == bank[0]) ? top_entry : delta_entry;
    assign bank_pop[bank] = beat_out && (read_bank_q == bank[0]);

    sdw_fifo #(
        .WIDTH(EntryW),
        .DEPTH(BankDepth)
    ) u_bank (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (bank_push[bank]),
        .push_data(bank_push_data[bank]),
        .pop      (bank_pop[bank]),
        .pop_data (bank_pop_data[bank]),
        .empty    (bank_empty[bank]),
        .full     (bank_full[bank]),
        .level    (bank_level[bank])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_bank_q <= 1'b0;
      read_bank_q  <= 1'b0;
    end else begin
      if ((sched_egress_valid_s6 && !has_delta) || snap_push) begin
        write_bank_q <= !write_bank_q;
      end
      if (beat_out) begin
        read_bank_q <= !read_bank_q;
      end
    end
  end

  assign m_axis_tvalid = !bank_empty[read_bank_q];
  // The bank storage is not reset, so the last flag is held low without a beat
  assign m_axis_tlast  = m_axis_tvalid && bank_pop_data[read_bank_q][BeatW];
  assign m_axis_tdata  = bank_pop_data[read_bank_q][BeatW-1:0];

  // ---------------------------------------------------------------------------
  // Credits
  // ---------------------------------------------------------------------------
  // An event that waits behind a slide of its book gives its beats back and
  // takes them again when it is replayed, so waiting events never hold the
  // room that new starts need.
  credit_t free_q;
  credit_t free_next;
  logic    room_q;
  logic    replay_room_q;
  logic    one_beat_queued;

  assign one_beat_queued = sched_egress_valid_s6 && !has_delta;

  always_comb begin
    free_next = free_q;
    if (ingress_egress_start) begin
      free_next = free_next - credit_t'(RecordBeats);
    end
    if (sched_egress_wait_push) begin
      free_next = free_next + credit_t'(RecordBeats);
    end
    if (sched_egress_wait_pop) begin
      free_next = free_next - credit_t'(RecordBeats);
    end
    free_next = free_next + credit_t'(one_beat_queued) + credit_t'(beat_out) - credit_t'(snap_push);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q        <= credit_t'(QueueBeats);
      room_q        <= 1'b0;
      replay_room_q <= 1'b0;
    end else begin
      free_q        <= free_next;
      room_q        <= (free_next >= credit_t'(RecordBeats) + credit_t'(snap_hold));
      replay_room_q <= (free_next >= credit_t'(2 * RecordBeats) + credit_t'(snap_hold));
    end
  end

  // A replay may take its beats in the same cycle as a start, so its room
  // keeps the beats of one start back
  assign egress_ingress_room      = room_q;
  assign egress_sched_replay_room = replay_room_q;

  // ---------------------------------------------------------------------------
  // Walk record slot
  // ---------------------------------------------------------------------------
  // A walk record takes a cycle with no event record. Normally it waits until
  // the queue holds at most one beat and leaves room for an event start and a
  // replay in the same cycle, so with m_axis_tready high it never delays an
  // event record. A record that has waited too long takes any beat left free
  // by the start and replay of its cycle, and from the next cycle on the room
  // offered to both keeps one beat back for it.
  logic    queue_short;
  logic    snap_normal;
  logic    snap_forced;
  credit_t event_taken;

  assign event_taken = (ingress_egress_start ? credit_t'(RecordBeats) : credit_t'(0)) +
                       (sched_egress_wait_pop ? credit_t'(RecordBeats) : credit_t'(0));
  assign queue_short = |bank_empty;
  assign snap_normal = queue_short && (free_q >= credit_t'(2 * RecordBeats + 1));
  assign snap_forced = snap_urgent && (free_q > event_taken);
  assign snap_push = snap_valid && !sched_egress_valid_s6 && (snap_normal || snap_forced);

  // ---------------------------------------------------------------------------
  // Register report
  // ---------------------------------------------------------------------------
  always_comb begin
    egress_regs_report            = '0;
    egress_regs_report.valid      = sched_egress_valid_s6;
    egress_regs_report.event_type = ev.event_type;
    egress_regs_report.applied    = !ev.drop;
    egress_regs_report.error      = ev.error;
  end

endmodule
