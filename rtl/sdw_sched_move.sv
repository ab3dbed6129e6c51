// =============================================================================
// sdw_sched_move.sv : move engine for slides that move levels
// =============================================================================

module sdw_sched_move
  import sdw_pkg::*;
  import sdw_sched_pkg::*;
#(
    parameter int unsigned NumMovers = 4,
    parameter int unsigned MoverW    = 2
) (
    input logic clk,
    input logic rst_n,
    input logic sched_move_phase_odd,

    // Slow decision and fast switch of the trigger, S+6, and decided targets
    input logic                          slide_move_slow_s6,
    input book_side_t                    slide_move_side_s6,
    input logic                          slide_move_fast_s6,
    input key_t       [NumBookSides-1:0] slide_move_plan_key,
    input logic       [NumBookSides-1:0] slide_move_plan_void,

    // Side and book state
    input logic [NumBookSides-1:0] sched_move_anchor_valid,
    input key_t [NumBookSides-1:0] sched_move_anchor_key,
    input logic [NumBookSides-1:0] sched_move_side_unplaced,
    input logic [NumBookSides-1:0] sched_move_drain_recent,
    input logic [       OvfIdxW:0] sched_move_ovf_occupancy,

    // Sides pending or moving, and the engine switch
    output logic       [NumBookSides-1:0] move_slide_pending,
    output logic       [NumBookSides-1:0] move_slide_busy,
    output logic                          move_slide_switch_valid,
    output book_side_t                    move_slide_switch_side,
    output key_t                          move_slide_switch_key,

    // Flow
    output logic                          move_sched_refill_pause,
    output logic       [NumBookSides-1:0] move_sched_side_moving,
    output logic                          move_sched_kill_valid,
    output book_side_t                    move_sched_kill_side,

    // Find-next, tagged with the context
    output logic                    move_sched_find_valid,
    output logic       [MoverW-1:0] move_sched_find_mover,
    output book_side_t              move_sched_find_side,
    output key_t                    move_sched_find_key,
    output key_t                    move_sched_find_anchor,
    output logic                    move_sched_find_first,
    input  logic                    sched_move_find_valid,
    input  logic       [MoverW-1:0] sched_move_find_mover,
    input  logic       [       2:0] sched_move_find_num,
    input  logic                    sched_move_find_exhausted,
    input  key_t       [       3:0] sched_move_find_keys,

    // Level read, which gives way to the next refill read of a short side
    output logic       move_sched_read_valid,
    output book_side_t move_sched_read_side,
    output key_t       move_sched_read_key,
    input  logic       sched_move_read_ready,
    input  logic       sched_move_read_yield,
    input  logic       sched_move_read_valid_r1,
    input  qty_t       sched_move_read_qty_r1,
    input  count_t     sched_move_read_count_r1,

    // Overflow store
    output logic        move_sched_ovf_valid,
    output ovf_op_t     move_sched_ovf_op,
    input  logic        sched_move_ovf_ready,
    input  logic        sched_move_ovf_result_valid,
    input  ovf_result_t sched_move_ovf_result,

    // Restore write through store slot B
    output logic       move_sched_write_valid,
    output book_side_t move_sched_write_side,
    output key_t       move_sched_write_key,
    output qty_t       move_sched_write_qty,
    output count_t     move_sched_write_count,
    input  logic       sched_move_write_ready,

    // Summary bits of reassigned words
    output logic       move_deep_clear_valid,
    output book_side_t move_deep_clear_side,
    output leaf_bits_t move_deep_clear_mask,

    // Lost levels
    output logic  move_sched_lost_valid,
    output book_t move_sched_lost_book
);

  // Overlapped spill inserts of every context run only while the store keeps
  // this many entries free, which covers the inserts in flight, the occupancy
  // lag and the events of other books. Below that each context inserts one
  // level at a time and evicts when the store is full.
  localparam int unsigned SpillMargin = 8 * NumMovers;

  // ---------------------------------------------------------------------------
  // Contexts
  // ---------------------------------------------------------------------------
  logic       [NumMovers-1:0] ctx_start;
  logic       [NumMovers-1:0] ctx_busy;
  logic       [NumMovers-1:0] ctx_moving;
  book_side_t [NumMovers-1:0] ctx_side;
  logic       [NumMovers-1:0] ctx_kill_valid;
  logic       [NumMovers-1:0] ctx_kill_ready;
  logic       [NumMovers-1:0] ctx_find_valid;
  key_t       [NumMovers-1:0] ctx_find_key;
  key_t       [NumMovers-1:0] ctx_find_anchor;
  logic       [NumMovers-1:0] ctx_find_first;
  logic       [NumMovers-1:0] ctx_find_ready;
  logic       [NumMovers-1:0] ctx_found_valid;
  logic       [NumMovers-1:0] ctx_read_valid;
  key_t       [NumMovers-1:0] ctx_read_key;
  logic       [NumMovers-1:0] ctx_read_ready;
  logic       [NumMovers-1:0] ctx_read_valid_r1;
  logic       [NumMovers-1:0] ctx_ovf_valid;
  ovf_op_t    [NumMovers-1:0] ctx_ovf_op;
  logic       [NumMovers-1:0] ctx_ovf_ready;
  logic       [NumMovers-1:0] ctx_ovf_result_valid;
  logic       [NumMovers-1:0] ctx_write_valid;
  level_t     [NumMovers-1:0] ctx_write_level;
  logic       [NumMovers-1:0] ctx_write_ready;
  logic       [NumMovers-1:0] ctx_clear_valid;
  leaf_bits_t [NumMovers-1:0] ctx_clear_mask;
  logic       [NumMovers-1:0] ctx_clear_ready;
  logic       [NumMovers-1:0] ctx_switch_valid;
  key_t       [NumMovers-1:0] ctx_switch_key;
  logic       [NumMovers-1:0] ctx_switch_lost;
  logic       [NumMovers-1:0] ctx_switch_ready;
  logic       [NumMovers-1:0] ctx_done;
  logic                       ovf_room_q;

  // Side handed to an idle context, chosen below
  book_side_t                 start_side;

  for (genvar c = 0; c < NumMovers; c++) begin : g_ctx
    sdw_sched_move_ctx u_ctx (
        .clk                      (clk),
        .rst_n                    (rst_n),
        .move_ctx_phase_odd       (sched_move_phase_odd),
        .move_ctx_start           (ctx_start[c]),
        .move_ctx_start_side      (start_side),
        .ctx_move_busy            (ctx_busy[c]),
        .ctx_move_moving          (ctx_moving[c]),
        .ctx_move_side            (ctx_side[c]),
        .move_ctx_plan_key        (slide_move_plan_key[ctx_side[c]]),
        .move_ctx_plan_void       (slide_move_plan_void[ctx_side[c]]),
        .move_ctx_anchor_valid    (sched_move_anchor_valid[ctx_side[c]]),
        .move_ctx_anchor_key      (sched_move_anchor_key[ctx_side[c]]),
        .move_ctx_book_storing    (sched_move_side_unplaced[ctx_side[c]]),
        .move_ctx_drain_recent    (sched_move_drain_recent[ctx_side[c]]),
        .move_ctx_ovf_room        (ovf_room_q),
        .ctx_move_kill_valid      (ctx_kill_valid[c]),
        .move_ctx_kill_ready      (ctx_kill_ready[c]),
        .ctx_move_find_valid      (ctx_find_valid[c]),
        .ctx_move_find_key        (ctx_find_key[c]),
        .ctx_move_find_anchor     (ctx_find_anchor[c]),
        .ctx_move_find_first      (ctx_find_first[c]),
        .move_ctx_find_ready      (ctx_find_ready[c]),
        .move_ctx_found_valid     (ctx_found_valid[c]),
        .move_ctx_found_num       (sched_move_find_num),
        .move_ctx_found_exhausted (sched_move_find_exhausted),
        .move_ctx_found_keys      (sched_move_find_keys),
        .ctx_move_read_valid      (ctx_read_valid[c]),
        .ctx_move_read_key        (ctx_read_key[c]),
        .move_ctx_read_ready      (ctx_read_ready[c]),
        .move_ctx_read_valid_r1   (ctx_read_valid_r1[c]),
        .move_ctx_read_qty_r1     (sched_move_read_qty_r1),
        .move_ctx_read_count_r1   (sched_move_read_count_r1),
        .ctx_move_ovf_valid       (ctx_ovf_valid[c]),
        .ctx_move_ovf_op          (ctx_ovf_op[c]),
        .move_ctx_ovf_ready       (ctx_ovf_ready[c]),
        .move_ctx_ovf_result_valid(ctx_ovf_result_valid[c]),
        .move_ctx_ovf_result      (sched_move_ovf_result),
        .ctx_move_write_valid     (ctx_write_valid[c]),
        .ctx_move_write_level     (ctx_write_level[c]),
        .move_ctx_write_ready     (ctx_write_ready[c]),
        .ctx_move_clear_valid     (ctx_clear_valid[c]),
        .ctx_move_clear_mask      (ctx_clear_mask[c]),
        .move_ctx_clear_ready     (ctx_clear_ready[c]),
        .ctx_move_switch_valid    (ctx_switch_valid[c]),
        .ctx_move_switch_key      (ctx_switch_key[c]),
        .ctx_move_switch_lost     (ctx_switch_lost[c]),
        .move_ctx_switch_ready    (ctx_switch_ready[c]),
        .ctx_move_done            (ctx_done[c])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ovf_room_q <= 1'b0;
    end else begin
      ovf_room_q <= sched_move_ovf_occupancy < (OvfIdxW + 1)'(OvfEntries - SpillMargin);
    end
  end

  // ---------------------------------------------------------------------------
  // Pending sides and their contexts
  // ---------------------------------------------------------------------------
  // A side waits in pending_q from the slow decision to its switch. A side
  // that no context holds goes to the lowest idle context, one per cycle, and
  // a side handed over in the cycle of its decision skips the queue.
  logic       [NumBookSides-1:0] pending_q;
  logic       [NumBookSides-1:0] held_side;
  logic       [NumBookSides-1:0] waiting;
  logic       [NumBookSides-1:0] finished;
  logic                          start_found;
  logic                          idle_found;
  logic       [      MoverW-1:0] idle_mover;

  always_comb begin
    held_side = '0;
    finished  = '0;
    for (int c = 0; c < NumMovers; c++) begin
      if (ctx_busy[c]) held_side[ctx_side[c]] = 1'b1;
      if (ctx_done[c]) finished[ctx_side[c]] = 1'b1;
    end
    waiting = pending_q & ~held_side;
    if (slide_move_slow_s6 && !held_side[slide_move_side_s6]) waiting[slide_move_side_s6] = 1'b1;

    start_found = 1'b0;
    start_side  = '0;
    for (int s = NumBookSides - 1; s >= 0; s--) begin
      if (waiting[s]) begin
        start_found = 1'b1;
        start_side  = book_side_t'(s);
      end
    end

    idle_found = 1'b0;
    idle_mover = '0;
    for (int c = NumMovers - 1; c >= 0; c--) begin
      if (!ctx_busy[c]) begin
        idle_found = 1'b1;
        idle_mover = MoverW'(c);
      end
    end

    ctx_start = '0;
    if (start_found && idle_found) ctx_start[idle_mover] = 1'b1;
  end

  // A decision that comes in the cycle its side finishes stays pending
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else if (slide_move_slow_s6 || (|finished)) begin
      pending_q <= pending_q & ~finished;
      if (slide_move_slow_s6) pending_q[slide_move_side_s6] <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Port arbitration
  // ---------------------------------------------------------------------------
  // Every shared port goes to the lowest context that asks. The fast path
  // takes the switch port ahead of every context.
  function automatic logic [NumMovers-1:0] first_of(input logic [NumMovers-1:0] request);
    return request & ~(request - NumMovers'(1));
  endfunction

  logic [NumMovers-1:0] kill_request;
  logic [NumMovers-1:0] kill_grant;
  logic [NumMovers-1:0] find_grant;
  logic [NumMovers-1:0] read_grant;
  logic [NumMovers-1:0] ovf_grant;
  logic [NumMovers-1:0] write_grant;
  logic [NumMovers-1:0] clear_grant;
  logic [NumMovers-1:0] switch_grant;

  // A context does not plan in the cycle its side is requested, because the
  // plan it would take is replaced at the end of that cycle
  always_comb begin
    for (int c = 0; c < NumMovers; c++) begin
      kill_request[c] = ctx_kill_valid[c] &&
          !(slide_move_slow_s6 && (ctx_side[c] == slide_move_side_s6));
    end
  end

  assign kill_grant   = first_of(kill_request);
  assign find_grant   = first_of(ctx_find_valid);
  assign read_grant   = first_of(ctx_read_valid);
  assign ovf_grant    = first_of(ctx_ovf_valid);
  assign write_grant  = first_of(ctx_write_valid);
  assign clear_grant  = first_of(ctx_clear_valid);
  assign switch_grant = slide_move_fast_s6 ? '0 : first_of(ctx_switch_valid);

  logic ovf_load;

  assign ctx_kill_ready   = kill_grant;
  assign ctx_find_ready   = find_grant;
  assign ctx_read_ready   = (sched_move_read_ready && !sched_move_read_yield) ? read_grant : '0;
  assign ctx_ovf_ready    = ovf_load ? ovf_grant : '0;
  assign ctx_write_ready  = sched_move_write_ready ? write_grant : '0;
  assign ctx_clear_ready  = clear_grant;
  assign ctx_switch_ready = switch_grant;

  // Results return in issue order, so the context of each is carried along
  logic [MoverW-1:0] read_mover;
  logic [MoverW-1:0] read_mover_r1;
  logic [MoverW-1:0] ovf_mover;
  logic [MoverW-1:0] ovf_mover_s1;
  logic [MoverW-1:0] ovf_mover_s2;
  logic [MoverW-1:0] write_mover;
  logic [MoverW-1:0] clear_mover;
  logic [MoverW-1:0] switch_mover;
  logic [MoverW-1:0] kill_mover;
  logic [MoverW-1:0] find_mover;
  logic              ovf_issue;
  logic              ovf_issue_s1;

  always_comb begin
    read_mover   = '0;
    ovf_mover    = '0;
    write_mover  = '0;
    clear_mover  = '0;
    switch_mover = '0;
    kill_mover   = '0;
    find_mover   = '0;
    for (int c = 0; c < NumMovers; c++) begin
      if (read_grant[c]) read_mover = MoverW'(c);
      if (ovf_grant[c]) ovf_mover = MoverW'(c);
      if (write_grant[c]) write_mover = MoverW'(c);
      if (clear_grant[c]) clear_mover = MoverW'(c);
      if (switch_grant[c]) switch_mover = MoverW'(c);
      if (kill_grant[c]) kill_mover = MoverW'(c);
      if (find_grant[c]) find_mover = MoverW'(c);
    end
  end

  // The overflow op waits in a register, which keeps the context muxes off
  // the path into the store's compare stage
  logic                 ovf_request_q;
  ovf_op_t              ovf_op_q;
  logic    [MoverW-1:0] ovf_mover_q;

  assign ovf_issue = ovf_request_q && sched_move_ovf_ready;
  assign ovf_load  = !ovf_request_q || ovf_issue;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ovf_request_q <= 1'b0;
    end else if (ovf_load) begin
      ovf_request_q <= |ctx_ovf_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (ovf_load && (|ctx_ovf_valid)) begin
      ovf_op_q    <= ctx_ovf_op[ovf_mover];
      ovf_mover_q <= ovf_mover;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ovf_issue_s1 <= 1'b0;
    end else begin
      ovf_issue_s1 <= ovf_issue;
    end
  end

  always_ff @(posedge clk) begin
    if (move_sched_read_valid && sched_move_read_ready) read_mover_r1 <= read_mover;
    if (ovf_issue) ovf_mover_s1 <= ovf_mover_q;
    if (ovf_issue_s1) ovf_mover_s2 <= ovf_mover_s1;
  end

  always_comb begin
    for (int c = 0; c < NumMovers; c++) begin
      ctx_found_valid[c] = sched_move_find_valid && (sched_move_find_mover == MoverW'(c));
      ctx_read_valid_r1[c] = sched_move_read_valid_r1 && (read_mover_r1 == MoverW'(c));
      ctx_ovf_result_valid[c] = sched_move_ovf_result_valid && (ovf_mover_s2 == MoverW'(c));
    end
  end

  // ---------------------------------------------------------------------------
  // Shared ports
  // ---------------------------------------------------------------------------
  // Refills of other sides keep running. Only the sliding sides stop
  // searching from the plan to the switch, and any search waits for a cycle
  // in which the engine searches.
  assign move_sched_refill_pause = |ctx_find_valid;

  assign move_sched_kill_valid   = |kill_request;
  assign move_sched_kill_side    = ctx_side[kill_mover];

  assign move_sched_find_valid   = |ctx_find_valid;
  assign move_sched_find_mover   = find_mover;
  assign move_sched_find_side    = ctx_side[find_mover];
  assign move_sched_find_key     = ctx_find_key[find_mover];
  assign move_sched_find_anchor  = ctx_find_anchor[find_mover];
  assign move_sched_find_first   = ctx_find_first[find_mover];

  assign move_sched_read_valid   = (|ctx_read_valid) && !sched_move_read_yield;
  assign move_sched_read_side    = ctx_side[read_mover];
  assign move_sched_read_key     = ctx_read_key[read_mover];

  assign move_sched_ovf_valid    = ovf_request_q;
  assign move_sched_ovf_op       = ovf_op_q;

  assign move_sched_write_valid  = |ctx_write_valid;
  assign move_sched_write_side   = ctx_side[write_mover];
  assign move_sched_write_key    = ctx_write_level[write_mover].key;
  assign move_sched_write_qty    = ctx_write_level[write_mover].qty;
  assign move_sched_write_count  = ctx_write_level[write_mover].count;

  assign move_deep_clear_valid   = |ctx_clear_valid;
  assign move_deep_clear_side    = ctx_side[clear_mover];
  assign move_deep_clear_mask    = ctx_clear_mask[clear_mover];

  // ---------------------------------------------------------------------------
  // Anchor switch and lost levels
  // ---------------------------------------------------------------------------
  assign move_slide_switch_valid = |switch_grant;
  assign move_slide_switch_side  = ctx_side[switch_mover];
  assign move_slide_switch_key   = ctx_switch_key[switch_mover];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      move_sched_lost_valid <= 1'b0;
      move_sched_lost_book  <= '0;
    end else begin
      move_sched_lost_valid <= (|switch_grant) && ctx_switch_lost[switch_mover];
      move_sched_lost_book  <= ctx_side[switch_mover][BookSideW-1:1];
    end
  end

  // ---------------------------------------------------------------------------
  // Sides moving
  // ---------------------------------------------------------------------------
  always_comb begin
    move_sched_side_moving = '0;
    move_slide_busy        = pending_q;
    for (int c = 0; c < NumMovers; c++) begin
      if (ctx_moving[c]) move_sched_side_moving[ctx_side[c]] = 1'b1;
      if (ctx_busy[c]) move_slide_busy[ctx_side[c]] = 1'b1;
    end
  end

  assign move_slide_pending = pending_q;

endmodule
