// =============================================================================
// sdw_snap.sv : snapshot walk of one book in chunks
// =============================================================================

module sdw_snap
  import sdw_pkg::*;
#(
    parameter int unsigned ChunkLevels  = 8,
    parameter int unsigned RestCycles   = 16,
    parameter int unsigned SettleCycles = 4,
    parameter int unsigned StarveCycles = 16,
    parameter int unsigned RecordDepth  = 4
) (
    input logic clk,
    input logic rst_n,

    // Register block
    input  logic  regs_snap_start,
    input  book_t regs_snap_book,
    output logic  snap_regs_busy,
    output logic  snap_regs_done,

    // Egress
    input  logic              egress_snap_clear_valid,
    input  book_t             egress_snap_clear_book,
    output logic              snap_egress_valid,
    output logic  [BeatW-1:0] snap_egress_beat,
    output logic              snap_egress_urgent,
    input  logic              egress_snap_take,

    // Book quiescence and anchors
    output logic [    NumBooks-1:0] snap_sched_block,
    input  logic [    NumBooks-1:0] sched_snap_book_busy,
    input  logic [NumBookSides-1:0] sched_snap_anchor_valid,
    input  key_t [NumBookSides-1:0] sched_snap_anchor_key,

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
  localparam int unsigned BudgetW = $clog2(ChunkLevels + 1);
  localparam int unsigned TimerW = $clog2(RestCycles + SettleCycles + StarveCycles + 1);
  localparam int unsigned DepthW = $clog2(RecordDepth + 1);
  localparam int unsigned IndexW = 16;

  typedef logic [BudgetW-1:0] budget_t;
  typedef logic [TimerW-1:0] timer_t;
  typedef logic [DepthW-1:0] depth_t;
  typedef logic [IndexW-1:0] index_t;

  typedef enum logic [3:0] {
    WalkIdle     = 4'd0,
    WalkSettle   = 4'd1,
    WalkQuiet    = 4'd2,
    WalkPrepare  = 4'd3,
    WalkRoute    = 4'd4,
    WalkFind     = 4'd5,
    WalkFindWait = 4'd6,
    WalkRead     = 4'd7,
    WalkOvf      = 4'd8,
    WalkOvfWait  = 4'd9,
    WalkOvfPush  = 4'd10,
    WalkDrain    = 4'd11,
    WalkRest     = 4'd12,
    WalkEnd      = 4'd13,
    WalkFinish   = 4'd14
  } walk_state_e;

  // Queued record before formatting. An end record keeps its bid and ask
  // level counts in index and extra.
  typedef struct packed {
    record_kind_e kind;
    logic         side;
    price_t       price;
    qty_t         qty;
    count_t       count;
    index_t       index;
    index_t       extra;
  } snap_entry_t;

  localparam int unsigned EntryW = $bits(snap_entry_t);

  // ---------------------------------------------------------------------------
  // Walk registers
  // ---------------------------------------------------------------------------
  walk_state_e                state_q;
  walk_state_e                state_d;
  book_t                      book_q;
  logic                       side_q;
  logic                       cursor_valid_q;
  key_t                       cursor_key_q;
  logic                       anchor_valid_q;
  key_t                       anchor_key_q;
  key_t                       search_key_q;
  budget_t                    budget_q;
  timer_t                     timer_q;
  logic                       ended_q;
  logic                       begin_sent_q;
  index_t      [         1:0] level_count_q;
  logic        [NumBooks-1:0] block_q;
  logic                       done_q;

  logic        [FindIdxW-1:0] found_num_q;
  logic                       found_exhausted_q;
  key_t        [FindKeys-1:0] found_keys_q;
  logic        [FindIdxW-1:0] found_next_q;

  logic        [         1:0] ovf_num_q;
  logic                       ovf_exhausted_q;
  level_t      [         1:0] ovf_levels_q;
  logic        [         1:0] ovf_next_q;

  depth_t                     reads_pending_q;
  logic                       response_valid_q;
  qty_t                       response_qty_q;
  count_t                     response_count_q;

  // ---------------------------------------------------------------------------
  // Record and read-key queues
  // ---------------------------------------------------------------------------
  logic                       record_push;
  snap_entry_t                record_entry;
  snap_entry_t                record_head;
  logic                       record_empty;
  depth_t                     record_level;
  logic                       key_push;
  logic                       key_pop;
  key_t                       key_head;

  logic                       record_full;

  // The read-key queue never fills, because reads are reserved against the
  // record queue
  /* verilator lint_off UNUSEDSIGNAL */
  logic                       key_full;
  logic                       key_empty;
  depth_t                     key_level;
  /* verilator lint_on UNUSEDSIGNAL */

  sdw_fifo #(
      .WIDTH(EntryW),
      .DEPTH(RecordDepth)
  ) u_records (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (record_push),
      .push_data(record_entry),
      .pop      (egress_snap_take),
      .pop_data (record_head),
      .empty    (record_empty),
      .full     (record_full),
      .level    (record_level)
  );

  sdw_fifo #(
      .WIDTH(KeyW),
      .DEPTH(RecordDepth)
  ) u_read_keys (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (key_push),
      .push_data(snap_sched_read_key),
      .pop      (key_pop),
      .pop_data (key_head),
      .empty    (key_empty),
      .full     (key_full),
      .level    (key_level)
  );

  // ---------------------------------------------------------------------------
  // Route decision
  // ---------------------------------------------------------------------------
  // The window search starts strictly after the anchor. The anchor key itself
  // holds no level while the book is quiet, because the touch then lies in
  // the guard band.
  key_t cursor_offset;
  logic cursor_behind;
  logic cursor_beyond;

  assign cursor_offset = cursor_key_q - anchor_key_q;
  assign cursor_behind = !cursor_valid_q || cursor_offset[KeyW-1];
  assign cursor_beyond = !cursor_offset[KeyW-1] && (cursor_offset >= key_t'(WindowKeys - 1));

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------
  book_side_t walk_side;
  logic       read_wanted;
  logic       read_room;
  logic       read_issue;
  logic       ovf_room;

  assign walk_side = book_side(book_q, side_q);
  assign read_wanted = (state_q == WalkRead) && (found_next_q < found_num_q) && (budget_q != '0);
  assign read_room = (depth_t'(record_level) + reads_pending_q) < depth_t'(RecordDepth);
  assign ovf_room = (reads_pending_q == '0) && (record_level <= depth_t'(RecordDepth - 2));

  assign snap_sched_find_valid = (state_q == WalkFind);
  assign snap_sched_find_side = walk_side;
  assign snap_sched_find_key = search_key_q;

  assign snap_sched_read_valid = read_wanted && read_room;
  assign snap_sched_read_side = walk_side;
  assign snap_sched_read_key = found_keys_q[found_next_q[1:0]];
  assign read_issue = snap_sched_read_valid && sched_snap_read_ready;
  assign key_push = read_issue;

  assign snap_sched_ovf_valid = (state_q == WalkOvf) && ovf_room;
  assign snap_sched_ovf_side = walk_side;
  assign snap_sched_ovf_key = search_key_q;

  // ---------------------------------------------------------------------------
  // Read responses
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      response_valid_q <= 1'b0;
    end else begin
      response_valid_q <= sched_snap_read_valid_r1;
    end
  end

  always_ff @(posedge clk) begin
    if (sched_snap_read_valid_r1) begin
      response_qty_q   <= sched_snap_read_qty_r1;
      response_count_q <= sched_snap_read_count_r1;
    end
  end

  assign key_pop = response_valid_q;

  // ---------------------------------------------------------------------------
  // Record push
  // ---------------------------------------------------------------------------
  // A level read that returns count 0 found a level that emptied, and is
  // dropped without a record.
  logic   start_walk;
  logic   read_record;
  logic   ovf_record;
  logic   ovf_step;
  logic   end_record;
  level_t ovf_level;

  assign start_walk  = (state_q == WalkIdle) && regs_snap_start;
  assign read_record = response_valid_q && (response_count_q != '0);
  assign ovf_step    = (state_q == WalkOvfPush) && (ovf_next_q < ovf_num_q) && (budget_q != '0);
  assign ovf_level   = ovf_levels_q[ovf_next_q[0]];
  assign ovf_record  = ovf_step && (ovf_level.count != '0);
  assign end_record  = (state_q == WalkEnd) && (reads_pending_q == '0) && !record_full;

  always_comb begin
    record_push  = start_walk || read_record || ovf_record || end_record;
    record_entry = '0;
    if (start_walk) begin
      record_entry.kind = RecSnapBegin;
    end else if (end_record) begin
      record_entry.kind  = RecSnapEnd;
      record_entry.index = level_count_q[SideBid];
      record_entry.extra = level_count_q[SideAsk];
    end else begin
      record_entry.kind  = RecSnapLevel;
      record_entry.side  = side_q;
      record_entry.index = level_count_q[side_q];
      if (ovf_record) begin
        record_entry.price = key_to_price(side_q, ovf_level.key);
        record_entry.qty   = ovf_level.qty;
        record_entry.count = ovf_level.count;
      end else begin
        record_entry.price = key_to_price(side_q, key_head);
        record_entry.qty   = response_qty_q;
        record_entry.count = response_count_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Walk control
  // ---------------------------------------------------------------------------
  logic side_last;

  assign side_last = (side_q == SideAsk);

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      WalkIdle: begin
        if (regs_snap_start) state_d = WalkSettle;
      end
      WalkSettle: begin
        if (timer_q == '0) state_d = WalkQuiet;
      end
      WalkQuiet: begin
        if (!sched_snap_book_busy[book_q]) state_d = WalkPrepare;
      end
      WalkPrepare: begin
        state_d = WalkRoute;
      end
      WalkRoute: begin
        if (ended_q) begin
          state_d = WalkEnd;
        end else if (budget_q == '0) begin
          state_d = WalkDrain;
        end else if (!anchor_valid_q) begin
          state_d = side_last ? WalkEnd : WalkPrepare;
        end else if (!cursor_behind && cursor_beyond) begin
          state_d = WalkOvf;
        end else begin
          state_d = WalkFind;
        end
      end
      WalkFind: begin
        if (sched_snap_find_ready) state_d = WalkFindWait;
      end
      WalkFindWait: begin
        if (sched_snap_find_valid_f3) state_d = WalkRead;
      end
      WalkRead: begin
        if (!read_wanted) begin
          if (budget_q == '0) begin
            state_d = WalkDrain;
          end else if (found_exhausted_q || (found_num_q == '0)) begin
            state_d = WalkOvf;
          end else begin
            state_d = WalkFind;
          end
        end
      end
      WalkOvf: begin
        if (snap_sched_ovf_valid && sched_snap_ovf_ready) state_d = WalkOvfWait;
      end
      WalkOvfWait: begin
        if (sched_snap_ovf_valid) state_d = WalkOvfPush;
      end
      WalkOvfPush: begin
        if (!ovf_step) begin
          if (budget_q == '0) begin
            state_d = WalkDrain;
          end else if ((ovf_num_q == 2'd2) && !ovf_exhausted_q) begin
            state_d = WalkOvf;
          end else begin
            state_d = side_last ? WalkEnd : WalkPrepare;
          end
        end
      end
      WalkDrain: begin
        if ((reads_pending_q == '0) && record_empty) state_d = WalkRest;
      end
      WalkRest: begin
        if (timer_q == '0) state_d = ended_q ? WalkEnd : WalkSettle;
      end
      WalkEnd: begin
        if (end_record) state_d = WalkFinish;
      end
      WalkFinish: begin
        if (egress_snap_take && (record_level == depth_t'(1))) state_d = WalkIdle;
      end
      default: state_d = WalkIdle;
    endcase
  end

  // A side that is finished hands over to the ask side with a fresh cursor
  logic next_side;
  logic state_change;

  assign next_side = ((state_q == WalkRoute) && !ended_q && (budget_q != '0) && !anchor_valid_q &&
                      !side_last) ||
                     ((state_q == WalkOvfPush) && (state_d == WalkPrepare));
  assign state_change = (state_d != state_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= WalkIdle;
    end else if (state_change) begin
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
        cursor_key_q   <= found_keys_q[found_next_q[1:0]];
      end else if (ovf_step) begin
        cursor_valid_q <= 1'b1;
        cursor_key_q   <= ovf_level.key;
      end
    end
  end

  // Anchor of the side, taken once the book is quiet
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      anchor_valid_q <= 1'b0;
      anchor_key_q   <= '0;
    end else if (state_q == WalkPrepare) begin
      anchor_valid_q <= sched_snap_anchor_valid[walk_side];
      anchor_key_q   <= sched_snap_anchor_key[walk_side];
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
    end else if (((state_q == WalkRead) || (state_q == WalkOvfPush)) &&
                 ((state_d == WalkFind) || (state_d == WalkOvf))) begin
      search_load = 1'b1;
      search_next = cursor_valid_q ? cursor_key_q : anchor_key_q;
    end else if ((state_q == WalkRoute) && (state_d == WalkOvf)) begin
      search_load = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_key_q <= '0;
    end else if (search_load) begin
      search_key_q <= search_next;
    end
  end

  // Chunk budget
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      budget_q <= '0;
    end else if ((state_q == WalkQuiet) && (state_d == WalkPrepare)) begin
      budget_q <= budget_t'(ChunkLevels);
    end else if (read_issue || ovf_step) begin
      budget_q <= budget_q - budget_t'(1);
    end
  end

  // Settle and rest timers
  logic   timer_load;
  timer_t timer_next;

  always_comb begin
    timer_load = 1'b0;
    timer_next = timer_q - timer_t'(1);
    if ((state_d == WalkSettle) && state_change) begin
      timer_load = 1'b1;
      timer_next = timer_t'(SettleCycles - 1);
    end else if ((state_d == WalkRest) && state_change) begin
      timer_load = 1'b1;
      timer_next = timer_t'(RestCycles - 1);
    end else if (((state_q == WalkSettle) || (state_q == WalkRest)) && (timer_q != '0)) begin
      timer_load = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timer_q <= '0;
    end else if (timer_load) begin
      timer_q <= timer_next;
    end
  end

  // Book block, raised for each chunk
  logic block_raise;
  logic block_drop;

  assign block_raise = (state_d == WalkSettle) && state_change;
  assign block_drop  = ((state_d == WalkRest) && state_change) ||
                       ((state_q == WalkFinish) && (state_d == WalkIdle));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_q <= '0;
    end else if (block_raise || block_drop) begin
      block_q <= '0;
      if (block_raise) begin
        block_q[start_walk?regs_snap_book : book_q] <= 1'b1;
      end
    end
  end

  assign snap_sched_block = block_q;

  // A clear queued after SNAP_BEGIN ends the walk
  logic begin_taken;
  logic clear_seen;

  assign begin_taken = egress_snap_take && (record_head.kind == RecSnapBegin);
  assign clear_seen = egress_snap_clear_valid && (egress_snap_clear_book == book_q) &&
                      begin_sent_q && (state_q != WalkIdle);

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

  // Level counts per side
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_count_q <= '0;
    end else if (start_walk) begin
      level_count_q <= '0;
    end else if (read_record || ovf_record) begin
      level_count_q[side_q] <= level_count_q[side_q] + index_t'(1);
    end
  end

  // Find result
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      found_num_q       <= '0;
      found_exhausted_q <= 1'b0;
      found_next_q      <= '0;
    end else if ((state_q == WalkFindWait) && sched_snap_find_valid_f3) begin
      found_num_q       <= sched_snap_find_num_f3;
      found_exhausted_q <= sched_snap_find_exhausted_f3;
      found_next_q      <= '0;
    end else if (read_issue) begin
      found_next_q <= found_next_q + FindIdxW'(1);
    end
  end

  always_ff @(posedge clk) begin
    if ((state_q == WalkFindWait) && sched_snap_find_valid_f3) begin
      found_keys_q <= sched_snap_find_keys_f3;
    end
  end

  // Overflow result
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ovf_num_q       <= '0;
      ovf_exhausted_q <= 1'b0;
      ovf_next_q      <= '0;
    end else if ((state_q == WalkOvfWait) && sched_snap_ovf_valid) begin
      ovf_num_q       <= sched_snap_ovf_result.num_levels;
      ovf_exhausted_q <= sched_snap_ovf_result.exhausted;
      ovf_next_q      <= '0;
    end else if (ovf_step) begin
      ovf_next_q <= ovf_next_q + 2'd1;
    end
  end

  always_ff @(posedge clk) begin
    if ((state_q == WalkOvfWait) && sched_snap_ovf_valid) begin
      ovf_levels_q <= {sched_snap_ovf_result.level1, sched_snap_ovf_result.level0};
    end
  end

  // Reads in flight, from issue until the response is pushed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_pending_q <= '0;
    end else if (read_issue != key_pop) begin
      reads_pending_q <= read_issue ? reads_pending_q + depth_t'(1) : reads_pending_q - depth_t'(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Starvation
  // ---------------------------------------------------------------------------
  // Records of a chunk keep the book blocked until they are queued, and the
  // walk cannot finish before its end record is queued. After StarveCycles of
  // waiting a record may also take slots behind a busy queue.
  timer_t starve_q;
  logic   starving;
  logic   urgent_q;

  assign starving = (state_q != WalkIdle) && !record_empty;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      starve_q <= '0;
      urgent_q <= 1'b0;
    end else if (starving || (starve_q != '0) || urgent_q) begin
      starve_q <= (starving && !urgent_q) ? starve_q + timer_t'(1) : '0;
      urgent_q <= starving && (urgent_q || (starve_q == timer_t'(StarveCycles - 1)));
    end
  end

  assign snap_egress_urgent = urgent_q;

  // ---------------------------------------------------------------------------
  // Done and busy
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 1'b0;
    end else begin
      done_q <= (state_q == WalkFinish) && (state_d == WalkIdle);
    end
  end

  assign snap_regs_busy = (state_q != WalkIdle);
  assign snap_regs_done = done_q;

  // ---------------------------------------------------------------------------
  // Output beat
  // ---------------------------------------------------------------------------
  // The sequence of begin and end records is filled in by egress when the
  // record is queued.
  snap_level_record_t level_beat;
  snap_mark_record_t  mark_beat;

  always_comb begin
    level_beat       = '0;
    level_beat.kind  = RecSnapLevel;
    level_beat.side  = record_head.side;
    level_beat.book  = book_q;
    level_beat.count = record_head.count;
    level_beat.price = record_head.price;
    level_beat.qty   = record_head.qty;
    level_beat.index = record_head.index;

    mark_beat        = '0;
    mark_beat.kind   = record_head.kind;
    mark_beat.book   = book_q;
    if (record_head.kind == RecSnapEnd) begin
      mark_beat.bid_levels = record_head.index;
      mark_beat.ask_levels = record_head.extra;
    end
  end

  assign snap_egress_valid = !record_empty;
  assign snap_egress_beat  = (record_head.kind == RecSnapLevel) ? level_beat : mark_beat;

endmodule
