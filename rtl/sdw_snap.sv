// =============================================================================
// sdw_snap.sv : snapshot walk of one book without holding it
// =============================================================================

module sdw_snap
  import sdw_pkg::*;
#(
    parameter int unsigned QueueDepth   = 4,
    parameter int unsigned SettleCycles = 4,
    parameter int unsigned StarveCycles = 16,
    parameter int unsigned CaptureKeys  = 4,
    parameter int unsigned FlightW      = 5
) (
    input logic clk,
    input logic rst_n,

    // Register block
    input  logic  regs_snap_start,
    input  book_t regs_snap_book,
    output logic  snap_regs_busy,
    output logic  snap_regs_done,

    // Event starts, and event records queued by egress
    input logic        egress_snap_start_valid,
    input book_t       egress_snap_start_book,
    input logic        egress_snap_record_valid,
    input book_t       egress_snap_record_book,
    input logic        egress_snap_record_side,
    input logic        egress_snap_record_clear,
    input logic  [1:0] egress_snap_change_valid,
    input key_t  [1:0] egress_snap_change_key,

    // Walk records
    output logic             snap_egress_valid,
    output logic [BeatW-1:0] snap_egress_beat,
    output logic             snap_egress_urgent,
    input  logic             egress_snap_stalled,
    input  logic             egress_snap_take,

    // Slides, held writes and anchors
    input logic [NumBookSides-1:0] sched_snap_side_busy,
    input logic [NumBookSides-1:0] sched_snap_anchor_valid,
    input key_t [NumBookSides-1:0] sched_snap_anchor_key,

    // Find-next
    output logic             snap_sched_find_valid,
    output book_side_t       snap_sched_find_side,
    output key_t             snap_sched_find_key,
    input  logic             sched_snap_find_ready,
    input  logic             sched_snap_find_valid_f3,
    input  logic       [2:0] sched_snap_find_num_f3,
    input  logic             sched_snap_find_exhausted_f3,
    input  key_t       [3:0] sched_snap_find_keys_f3,

    // Level read
    output logic       snap_sched_read_valid,
    output book_side_t snap_sched_read_side,
    output key_t       snap_sched_read_key,
    input  logic       sched_snap_read_ready,
    input  logic       sched_snap_read_valid_r1,
    input  qty_t       sched_snap_read_qty_r1,
    input  count_t     sched_snap_read_count_r1,

    // Overflow find
    output logic        snap_sched_ovf_valid,
    output book_side_t  snap_sched_ovf_side,
    output key_t        snap_sched_ovf_key,
    input  logic        sched_snap_ovf_ready,
    input  logic        sched_snap_ovf_valid,
    // Only the count, the end flag and the levels of a find are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  ovf_result_t sched_snap_ovf_result
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned FindKeys = 4;
  localparam int unsigned FindIdxW = 3;
  localparam int unsigned TimerW = $clog2(SettleCycles + 1);
  localparam int unsigned CaptureW = $clog2(CaptureKeys + 1);

  typedef logic [TimerW-1:0] timer_t;
  typedef logic [CaptureW-1:0] capture_t;
  typedef logic [FlightW-1:0] flight_t;

  typedef enum logic [3:0] {
    WalkIdle     = 4'd0,
    WalkBegin    = 4'd1,
    WalkSettle   = 4'd2,
    WalkWait     = 4'd3,
    WalkRoute    = 4'd4,
    WalkFind     = 4'd5,
    WalkFindWait = 4'd6,
    WalkRead     = 4'd7,
    WalkOvf      = 4'd8,
    WalkOvfWait  = 4'd9,
    WalkOvfPush  = 4'd10,
    WalkEnd      = 4'd11,
    WalkFinish   = 4'd12
  } walk_state_e;

  // ---------------------------------------------------------------------------
  // Walk registers
  // ---------------------------------------------------------------------------
  walk_state_e                    state_q;
  walk_state_e                    state_d;
  book_t                          book_q;
  logic                           side_q;
  logic                           cursor_valid_q;
  key_t                           cursor_key_q;
  logic                           anchor_valid_q;
  key_t                           anchor_key_q;
  logic        [NumBookSides-1:0] busy_q;
  logic                           disturbed_q;
  key_t                           search_key_q;
  timer_t                         timer_q;
  logic                           ended_q;
  logic                           begin_sent_q;

  logic        [    FindIdxW-1:0] found_num_q;
  logic                           found_exhausted_q;
  key_t        [    FindKeys-1:0] found_keys_q;
  logic        [    FindKeys-1:0] found_dropped_q;
  logic        [    FindIdxW-1:0] found_next_q;

  logic        [             1:0] ovf_num_q;
  logic                           ovf_exhausted_q;
  level_t      [             1:0] ovf_levels_q;
  logic        [             1:0] ovf_dropped_q;
  logic        [             1:0] ovf_next_q;
  flight_t                        ovf_wait_q;

  key_t        [ CaptureKeys-1:0] capture_keys_q;
  capture_t                       capture_count_q;
  logic                           capture_overrun_q;

  // ---------------------------------------------------------------------------
  // Queue results
  // ---------------------------------------------------------------------------
  logic                           queue_room;
  logic                           begin_taken;
  logic                           end_taken;
  logic                           book_record;
  logic                           clear_seen;
  logic        [             1:0] change_hit;
  flight_t                        flight_now;

  function automatic flight_t wait_next(input flight_t count, input logic record);
    return (record && (count != '0)) ? count - flight_t'(1) : count;
  endfunction

  function automatic logic snooped(input logic [1:0] hit, input key_t [1:0] hit_key,
                                   input key_t key);
    return (hit[0] && (hit_key[0] == key)) || (hit[1] && (hit_key[1] == key));
  endfunction

  // ---------------------------------------------------------------------------
  // Side state
  // ---------------------------------------------------------------------------
  book_side_t walk_side;
  logic       walk_busy;
  logic       stop;

  assign walk_side = book_side(book_q, side_q);
  assign walk_busy = busy_q[walk_side];
  assign stop      = ended_q || disturbed_q || walk_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q         <= '0;
      anchor_valid_q <= 1'b0;
      anchor_key_q   <= '0;
    end else begin
      busy_q         <= sched_snap_side_busy;
      anchor_valid_q <= sched_snap_anchor_valid[walk_side];
      anchor_key_q   <= sched_snap_anchor_key[walk_side];
    end
  end

  // A slide, a held write or an anchor change seen at any point of a step
  // voids the step's unread results. Levels may have changed stores, and a
  // new anchor can put another level in the slot of a key found earlier.
  logic anchor_moved;

  assign anchor_moved = (sched_snap_anchor_valid[walk_side] != anchor_valid_q) ||
                        (anchor_valid_q && (sched_snap_anchor_key[walk_side] != anchor_key_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disturbed_q <= 1'b0;
    end else if ((state_q == WalkIdle) || (state_q == WalkWait)) begin
      disturbed_q <= 1'b0;
    end else if (walk_busy || anchor_moved) begin
      disturbed_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Route decision
  // ---------------------------------------------------------------------------
  // The window search starts strictly after the anchor. The anchor key holds
  // a level only between the event that makes it the touch and that event's
  // slide, which the walk waits out.
  localparam offset_t LastOffset = offset_t'(WindowKeys) - offset_t'(1);

  offset_t cursor_offset;
  logic    cursor_behind;
  logic    cursor_beyond;

  assign cursor_offset = key_offset(cursor_key_q, anchor_key_q);
  assign cursor_behind = !cursor_valid_q || cursor_offset[OffsetW-1];
  assign cursor_beyond = !cursor_offset[OffsetW-1] && (cursor_offset >= LastOffset);

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------
  logic   read_candidate;
  key_t   read_key;
  logic   read_ahead;
  logic   read_skip;
  logic   read_issue;
  logic   ovf_issue;
  logic   ovf_candidate;
  logic   ovf_step;
  level_t ovf_level;

  assign read_candidate        = (state_q == WalkRead) && !stop && (found_next_q < found_num_q);
  assign read_key              = found_keys_q[found_next_q[1:0]];
  assign read_ahead            = !cursor_valid_q || ($signed(read_key) > $signed(cursor_key_q));
  assign read_skip             = read_candidate && !read_ahead;

  assign snap_sched_find_valid = (state_q == WalkFind) && !stop;
  assign snap_sched_find_side  = walk_side;
  assign snap_sched_find_key   = search_key_q;

  assign snap_sched_read_valid = read_candidate && read_ahead && queue_room;
  assign snap_sched_read_side  = walk_side;
  assign snap_sched_read_key   = read_key;
  assign read_issue            = snap_sched_read_valid && sched_snap_read_ready;

  assign snap_sched_ovf_valid  = (state_q == WalkOvf) && !stop;
  assign snap_sched_ovf_side   = walk_side;
  assign snap_sched_ovf_key    = search_key_q;
  assign ovf_issue             = snap_sched_ovf_valid && sched_snap_ovf_ready;

  assign ovf_candidate         = (state_q == WalkOvfPush) && !stop && (ovf_next_q < ovf_num_q);
  assign ovf_level             = ovf_levels_q[ovf_next_q[0]];
  assign ovf_step              = ovf_candidate && queue_room;

  // ---------------------------------------------------------------------------
  // Overflow capture
  // ---------------------------------------------------------------------------
  // An overflow find returns levels as they stood when it was issued. Keys
  // changed from that cycle until the result arrives are kept here, and a
  // result that outruns the capture is thrown away and searched again.
  logic                       capture_active;
  key_t     [CaptureKeys-1:0] capture_keys_d;
  capture_t                   capture_count_d;
  logic                       capture_overrun_d;
  logic     [            1:0] ovf_captured;

  assign capture_active = ovf_issue || (state_q == WalkOvfWait);

  always_comb begin
    capture_keys_d    = capture_keys_q;
    capture_count_d   = ovf_issue ? '0 : capture_count_q;
    capture_overrun_d = ovf_issue ? 1'b0 : capture_overrun_q;
    if (capture_active) begin
      for (int c = 0; c < 2; c++) begin
        if (change_hit[c]) begin
          if (capture_count_d == capture_t'(CaptureKeys)) begin
            capture_overrun_d = 1'b1;
          end else begin
            capture_keys_d[capture_count_d] = egress_snap_change_key[c];
            capture_count_d = capture_count_d + capture_t'(1);
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_count_q   <= '0;
      capture_overrun_q <= 1'b0;
    end else if (capture_active) begin
      capture_count_q   <= capture_count_d;
      capture_overrun_q <= capture_overrun_d;
    end
  end

  always_ff @(posedge clk) begin
    if (capture_active) capture_keys_q <= capture_keys_d;
  end

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      key_t   level_key;
      count_t level_count;
      level_key = (i == 0) ? sched_snap_ovf_result.level0.key : sched_snap_ovf_result.level1.key;
      level_count = (i == 0) ? sched_snap_ovf_result.level0.count :
                               sched_snap_ovf_result.level1.count;
      ovf_captured[i] = (level_count == '0);
      for (int k = 0; k < CaptureKeys; k++) begin
        if ((capture_t'(k) < capture_count_d) && (capture_keys_d[k] == level_key)) begin
          ovf_captured[i] = 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Record queue
  // ---------------------------------------------------------------------------
  logic start_walk;
  logic end_push;

  assign start_walk = (state_q == WalkIdle) && regs_snap_start;
  assign end_push   = (state_q == WalkEnd) && queue_room;

  sdw_snap_queue #(
      .QueueDepth  (QueueDepth),
      .StarveCycles(StarveCycles),
      .FlightW     (FlightW)
  ) u_queue (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .egress_queue_start_valid (egress_snap_start_valid),
      .egress_queue_start_book  (egress_snap_start_book),
      .egress_queue_record_valid(egress_snap_record_valid),
      .egress_queue_record_book (egress_snap_record_book),
      .egress_queue_record_side (egress_snap_record_side),
      .egress_queue_record_clear(egress_snap_record_clear),
      .egress_queue_change_valid(egress_snap_change_valid),
      .egress_queue_change_key  (egress_snap_change_key),
      .walk_queue_active        (state_q != WalkIdle),
      .walk_queue_begin_sent    (begin_sent_q),
      .walk_queue_book          (book_q),
      .walk_queue_side          (side_q),
      .walk_queue_start         (start_walk),
      .walk_queue_end           (end_push),
      .walk_queue_read          (read_issue),
      .walk_queue_read_key      (read_key),
      .walk_queue_read_dropped  (found_dropped_q[found_next_q[1:0]]),
      .walk_queue_ovf           (ovf_step),
      .walk_queue_ovf_level     (ovf_level),
      .walk_queue_ovf_dropped   (ovf_dropped_q[ovf_next_q[0]]),
      .walk_queue_ovf_wait      (ovf_wait_q),
      .queue_walk_room          (queue_room),
      .queue_walk_begin_taken   (begin_taken),
      .queue_walk_end_taken     (end_taken),
      .queue_walk_book_record   (book_record),
      .queue_walk_clear         (clear_seen),
      .queue_walk_change_hit    (change_hit),
      .queue_walk_flight        (flight_now),
      .sched_queue_read_valid_r1(sched_snap_read_valid_r1),
      .sched_queue_read_qty_r1  (sched_snap_read_qty_r1),
      .sched_queue_read_count_r1(sched_snap_read_count_r1),
      .queue_egress_valid       (snap_egress_valid),
      .queue_egress_beat        (snap_egress_beat),
      .queue_egress_urgent      (snap_egress_urgent),
      .egress_queue_stalled     (egress_snap_stalled),
      .egress_queue_take        (egress_snap_take)
  );

  // ---------------------------------------------------------------------------
  // Walk control
  // ---------------------------------------------------------------------------
  logic side_last;
  logic route_empty;

  assign side_last   = (side_q == SideAsk);
  assign route_empty = (state_q == WalkRoute) && !stop && !anchor_valid_q;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      WalkIdle: begin
        if (regs_snap_start) state_d = WalkBegin;
      end
      WalkBegin: begin
        if (begin_taken) state_d = WalkSettle;
      end
      WalkSettle: begin
        if (timer_q == '0) state_d = WalkWait;
      end
      WalkWait: begin
        if (ended_q) begin
          state_d = WalkEnd;
        end else if (!walk_busy) begin
          state_d = WalkRoute;
        end
      end
      WalkRoute: begin
        if (stop) begin
          state_d = WalkWait;
        end else if (!anchor_valid_q) begin
          state_d = side_last ? WalkEnd : WalkWait;
        end else if (!cursor_behind && cursor_beyond) begin
          state_d = WalkOvf;
        end else begin
          state_d = WalkFind;
        end
      end
      WalkFind: begin
        if (stop) begin
          state_d = WalkWait;
        end else if (sched_snap_find_ready) begin
          state_d = WalkFindWait;
        end
      end
      WalkFindWait: begin
        if (sched_snap_find_valid_f3) state_d = stop ? WalkWait : WalkRead;
      end
      WalkRead: begin
        if (stop) begin
          state_d = WalkWait;
        end else if (!read_candidate) begin
          state_d = (found_exhausted_q || (found_num_q == '0)) ? WalkOvf : WalkRoute;
        end
      end
      WalkOvf: begin
        if (stop) begin
          state_d = WalkWait;
        end else if (sched_snap_ovf_ready) begin
          state_d = WalkOvfWait;
        end
      end
      WalkOvfWait: begin
        if (sched_snap_ovf_valid) begin
          state_d = (stop || capture_overrun_d) ? WalkWait : WalkOvfPush;
        end
      end
      WalkOvfPush: begin
        if (stop) begin
          state_d = WalkWait;
        end else if (!ovf_candidate) begin
          if ((ovf_num_q == 2'd2) && !ovf_exhausted_q) begin
            state_d = WalkOvf;
          end else begin
            state_d = side_last ? WalkEnd : WalkWait;
          end
        end
      end
      WalkEnd: begin
        if (end_push) state_d = WalkFinish;
      end
      WalkFinish: begin
        if (end_taken) state_d = WalkIdle;
      end
      default: state_d = WalkIdle;
    endcase
  end

  // A finished bid side hands over to the ask side with a fresh cursor
  logic next_side;

  assign next_side = !side_last && (state_d == WalkWait) &&
                     (route_empty || ((state_q == WalkOvfPush) && !stop && !ovf_candidate));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= WalkIdle;
    end else if (state_d != state_q) begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      book_q <= '0;
    end else if (start_walk) begin
      book_q <= regs_snap_book;
    end
  end

  // Side and cursor
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_q         <= SideBid;
      cursor_valid_q <= 1'b0;
      cursor_key_q   <= '0;
    end else begin
      if (start_walk || next_side) begin
        side_q         <= start_walk ? SideBid : SideAsk;
        cursor_valid_q <= 1'b0;
      end else if (read_issue) begin
        cursor_valid_q <= 1'b1;
        cursor_key_q   <= read_key;
      end else if (ovf_step) begin
        cursor_valid_q <= 1'b1;
        cursor_key_q   <= ovf_level.key;
      end
    end
  end

  // Search key
  logic search_load;
  key_t search_next;

  always_comb begin
    search_load = 1'b0;
    search_next = cursor_key_q;
    if ((state_q == WalkRoute) && (state_d == WalkFind)) begin
      search_load = 1'b1;
      search_next = cursor_behind ? anchor_key_q : cursor_key_q;
    end else if ((state_q != WalkOvf) && (state_d == WalkOvf)) begin
      search_load = 1'b1;
      search_next = cursor_valid_q ? cursor_key_q : anchor_key_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_key_q <= '0;
    end else if (search_load) begin
      search_key_q <= search_next;
    end
  end

  // Settle timer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timer_q <= '0;
    end else if ((state_q == WalkBegin) && begin_taken) begin
      timer_q <= timer_t'(SettleCycles - 1);
    end else if ((state_q == WalkSettle) && (timer_q != '0)) begin
      timer_q <= timer_q - timer_t'(1);
    end
  end

  // End of the walk by a clear
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ended_q      <= 1'b0;
      begin_sent_q <= 1'b0;
    end else begin
      if (start_walk || clear_seen) begin
        ended_q <= clear_seen;
      end
      if (start_walk || begin_taken) begin
        begin_sent_q <= begin_taken;
      end
    end
  end

  // Find result
  logic found_load;

  assign found_load = (state_q == WalkFindWait) && sched_snap_find_valid_f3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      found_num_q       <= '0;
      found_exhausted_q <= 1'b0;
      found_next_q      <= '0;
      found_dropped_q   <= '0;
    end else begin
      if (found_load) begin
        found_num_q       <= sched_snap_find_num_f3;
        found_exhausted_q <= sched_snap_find_exhausted_f3;
        found_next_q      <= '0;
      end else if (read_issue || read_skip) begin
        found_next_q <= found_next_q + FindIdxW'(1);
      end
      for (int i = 0; i < FindKeys; i++) begin
        if (found_load) begin
          found_dropped_q[i] <=
              snooped(change_hit, egress_snap_change_key, sched_snap_find_keys_f3[i]);
        end else if (snooped(change_hit, egress_snap_change_key, found_keys_q[i])) begin
          found_dropped_q[i] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (found_load) found_keys_q <= sched_snap_find_keys_f3;
  end

  // Overflow result
  logic ovf_load;

  assign ovf_load = (state_q == WalkOvfWait) && sched_snap_ovf_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ovf_num_q       <= '0;
      ovf_exhausted_q <= 1'b0;
      ovf_next_q      <= '0;
      ovf_dropped_q   <= '0;
    end else begin
      if (ovf_load) begin
        ovf_num_q       <= sched_snap_ovf_result.num_levels;
        ovf_exhausted_q <= sched_snap_ovf_result.exhausted;
        ovf_next_q      <= '0;
      end else if (ovf_step) begin
        ovf_next_q <= ovf_next_q + 2'd1;
      end
      for (int i = 0; i < 2; i++) begin
        if (ovf_load) begin
          ovf_dropped_q[i] <= ovf_captured[i];
        end else if (snooped(change_hit, egress_snap_change_key, ovf_levels_q[i].key)) begin
          ovf_dropped_q[i] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ovf_load) begin
      ovf_levels_q <= {sched_snap_ovf_result.level1, sched_snap_ovf_result.level0};
    end
  end

  // Events in flight when the overflow find was issued
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ovf_wait_q <= '0;
    end else if (ovf_issue) begin
      ovf_wait_q <= flight_now;
    end else begin
      ovf_wait_q <= wait_next(ovf_wait_q, book_record);
    end
  end

  // ---------------------------------------------------------------------------
  // Done and busy
  // ---------------------------------------------------------------------------
  assign snap_regs_busy = (state_q != WalkIdle);
  assign snap_regs_done = (state_q == WalkFinish) && end_taken;

endmodule
