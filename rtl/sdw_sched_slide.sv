// =============================================================================
// sdw_sched_slide.sv : slide decision, book stop and engine starts
// =============================================================================

module sdw_sched_slide
  import sdw_pkg::*;
  import sdw_sched_pkg::*;
#(
    parameter int unsigned NumFlight = 6
) (
    input logic clk,
    input logic rst_n,

    // Ladder pass and the trigger's changes, S+4. Only the tops, kind and
    // levels of the result and the keys and counts of the changes are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input ladder_result_t ladder_slide_result_s4,
    input logic           sched_slide_event_valid_s4,
    input level_change_t  sched_slide_change0_s4,
    input level_change_t  sched_slide_change1_s4,
    /* verilator lint_on UNUSEDSIGNAL */
    input store_loc_e     sched_slide_loc0_s4,
    input store_loc_e     sched_slide_loc1_s4,

    // Level store changes in flight that may create a level, S+4 to S+6
    input logic       [NumFlight-1:0] sched_slide_flight_valid,
    input book_side_t [NumFlight-1:0] sched_slide_flight_side,
    input key_t       [NumFlight-1:0] sched_slide_flight_key,

    // Side state
    input logic       [NumBookSides-1:0] anchor_slide_valid,
    input key_t       [NumBookSides-1:0] anchor_slide_key,
    input key_t       [NumBookSides-1:0] anchor_slide_guard_low,
    input key_t       [NumBookSides-1:0] anchor_slide_guard_high,
    input summary_t   [NumBookSides-1:0] deep_slide_summary,
    input logic       [NumBookSides-1:0] overflow_slide_best_valid,
    input key_t       [NumBookSides-1:0] overflow_slide_best_bound,

    // Switch of a slide that moves nothing, registered
    output logic       slide_sched_switch_valid,
    output book_side_t slide_sched_switch_side,
    output key_t       slide_sched_switch_key,
    output key_t       slide_sched_switch_low,
    output key_t       slide_sched_switch_high,

    // Engine start and end
    output logic       sched_move_start_valid,
    output book_side_t sched_move_start_side,
    output key_t       sched_move_start_anchor,
    output key_t       sched_move_start_target,
    output logic       sched_move_start_write_valid,
    output key_t       sched_move_start_write_key,
    output qty_t       sched_move_start_write_qty,
    output count_t     sched_move_start_write_count,
    input  logic       move_sched_start_ready,
    input  logic       move_sched_done_valid,
    input  book_side_t move_sched_done_side,

    // Stopped books and sliding sides
    output logic [    NumBooks-1:0] slide_sched_book_stop,
    output logic [NumBookSides-1:0] slide_sched_side_pending,
    output logic [NumBookSides-1:0] slide_sched_side_running,
    output key_t [NumBookSides-1:0] slide_sched_target,

    // Slide count
    output logic       slide_regs_slide,
    output book_side_t slide_regs_slide_side
);

  localparam key_t TargetOffset = key_t'(AnchorOffset);
  localparam key_t LowOffset = key_t'(AnchorOffset - GuardLow);
  localparam key_t HighOffset = key_t'(GuardHigh - AnchorOffset);
  localparam key_t ArriveOffset = key_t'(WindowKeys - 1 - AnchorOffset);

  function automatic logic key_lt(input key_t a, input key_t b);
    return $signed(a) < $signed(b);
  endfunction

  typedef struct packed {
    logic   valid;
    key_t   key;
    qty_t   qty;
    count_t count;
  } start_write_t;

  logic           [NumBookSides-1:0] pending_q;
  logic           [NumBookSides-1:0] running_q;
  key_t           [NumBookSides-1:0] target_q;
  start_write_t   [NumBookSides-1:0] write_q;

  // ---------------------------------------------------------------------------
  // Reference anchor, S+4
  // ---------------------------------------------------------------------------
  // A switch decided in the previous cycle reaches the anchor registers only
  // at the end of this one, so a pass of the same side takes it from here
  /* verilator lint_off UNUSEDSIGNAL */
  ladder_result_t                    result;
  /* verilator lint_on UNUSEDSIGNAL */
  book_side_t                        side;
  side_top_t                         top;
  logic                              anchored;
  key_t                              anchor;
  key_t                              guard_low;
  key_t                              guard_high;
  logic                              check;

  assign result = ladder_slide_result_s4;
  assign side = book_side(result.book, result.side);
  assign top = result.side ? result.ask_top : result.bid_top;

  always_comb begin
    anchored   = anchor_slide_valid[side];
    anchor     = anchor_slide_key[side];
    guard_low  = anchor_slide_guard_low[side];
    guard_high = anchor_slide_guard_high[side];
    if (slide_sched_switch_valid && (slide_sched_switch_side == side)) begin
      anchor     = slide_sched_switch_key;
      guard_low  = slide_sched_switch_low;
      guard_high = slide_sched_switch_high;
    end
  end

  // A side with a slide pending or running has its book stopped, so its top
  // cannot change until the slide ends
  assign check = result.valid && result.committed &&
                 ((result.kind == LadEvent) || (result.kind == LadAppend)) &&
                 anchored && top.valid && !pending_q[side] && !running_q[side];

  // ---------------------------------------------------------------------------
  // Decision, S+4
  // ---------------------------------------------------------------------------
  key_t       top_floor;
  key_t       target;
  logic       trigger;
  logic       better;
  summary_t   leaving;
  logic       leaving_busy;
  logic       flight_busy;
  logic       trigger_better;
  logic       trigger_ovf_create;
  logic       arrive_busy;
  logic       fast;
  logic       moving;

  assign top_floor = {top.level.key[KeyW-1:LeafBitW], LeafBitW'(0)};
  assign target = top_floor - TargetOffset;
  assign trigger = check && (key_lt(top.level.key, guard_low) || key_lt(guard_high, top.level.key));
  assign better = key_lt(top.level.key, guard_low);

  // A top at or deeper than the anchor leaves fewer than 64 words
  assign leaving = word_range(target[SlotW-1:LeafBitW], anchor[SlotW-1:LeafBitW], 1'b0);
  assign leaving_busy = |(deep_slide_summary[side] & leaving);

  always_comb begin
    flight_busy = 1'b0;
    for (int f = 0; f < NumFlight; f++) begin
      if (sched_slide_flight_valid[f] && (sched_slide_flight_side[f] == side) &&
          leaving[sched_slide_flight_key[f][SlotW-1:LeafBitW]]) begin
        flight_busy = 1'b1;
      end
    end
  end

  assign trigger_better = key_lt(
      top.level.key, anchor
  ) || (sched_slide_event_valid_s4 &&
        ((sched_slide_change0_s4.valid && (sched_slide_loc0_s4 == LocBetter)) ||
         (sched_slide_change1_s4.valid && (sched_slide_loc1_s4 == LocBetter))));
  assign trigger_ovf_create = sched_slide_event_valid_s4 &&
      ((sched_slide_change0_s4.valid && (sched_slide_change0_s4.dcount == 2'b01) &&
        (sched_slide_loc0_s4 == LocOvf)) ||
       (sched_slide_change1_s4.valid && (sched_slide_change1_s4.dcount == 2'b01) &&
        (sched_slide_loc1_s4 == LocOvf)));
  assign arrive_busy = overflow_slide_best_valid[side] && !key_lt(
      top_floor + ArriveOffset, overflow_slide_best_bound[side]
  );

  assign fast = better ? !(trigger_better || leaving_busy || flight_busy) :
                         !(arrive_busy || trigger_ovf_create);
  assign moving = trigger && !fast;

  // The trigger's level better than the old window, written by the engine
  start_write_t write;

  always_comb begin
    write = '0;
    if (sched_slide_event_valid_s4) begin
      if (sched_slide_change1_s4.valid && (sched_slide_loc1_s4 == LocBetter)) begin
        write = '{
            valid: 1'b1,
            key: sched_slide_change1_s4.key,
            qty: result.change1.qty,
            count: result.change1.count
        };
      end else if (sched_slide_change0_s4.valid && (sched_slide_loc0_s4 == LocBetter)) begin
        write = '{
            valid: 1'b1,
            key: sched_slide_change0_s4.key,
            qty: result.change0.qty,
            count: result.change0.count
        };
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Fast switch
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slide_sched_switch_valid <= 1'b0;
    end else begin
      slide_sched_switch_valid <= trigger && fast;
    end
  end

  always_ff @(posedge clk) begin
    if (trigger && fast) begin
      slide_sched_switch_side <= side;
      slide_sched_switch_key  <= target;
      slide_sched_switch_low  <= top_floor - LowOffset;
      slide_sched_switch_high <= top_floor + HighOffset;
    end
  end

  // ---------------------------------------------------------------------------
  // Engine starts
  // ---------------------------------------------------------------------------
  // Pending sides start lowest first whenever a context is free
  logic       start_found;
  book_side_t start_side;

  always_comb begin
    start_found = 1'b0;
    start_side  = '0;
    for (int s = NumBookSides - 1; s >= 0; s--) begin
      if (pending_q[s]) begin
        start_found = 1'b1;
        start_side  = book_side_t'(s);
      end
    end
  end

  assign sched_move_start_valid       = start_found && move_sched_start_ready;
  assign sched_move_start_side        = start_side;
  assign sched_move_start_anchor      = anchor_slide_key[start_side];
  assign sched_move_start_target      = target_q[start_side];
  assign sched_move_start_write_valid = write_q[start_side].valid;
  assign sched_move_start_write_key   = write_q[start_side].key;
  assign sched_move_start_write_qty   = write_q[start_side].qty;
  assign sched_move_start_write_count = write_q[start_side].count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
      running_q <= '0;
    end else begin
      for (int s = 0; s < NumBookSides; s++) begin
        if (moving && (side == book_side_t'(s))) begin
          pending_q[s] <= 1'b1;
        end else if (sched_move_start_valid && (start_side == book_side_t'(s))) begin
          pending_q[s] <= 1'b0;
        end
        if (sched_move_start_valid && (start_side == book_side_t'(s))) begin
          running_q[s] <= 1'b1;
        end else if (move_sched_done_valid && (move_sched_done_side == book_side_t'(s))) begin
          running_q[s] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (moving) begin
      target_q[side] <= target;
      write_q[side]  <= write;
    end
  end

  always_comb begin
    for (int b = 0; b < NumBooks; b++) begin
      slide_sched_book_stop[b] = pending_q[book_side(book_t'(b), SideBid)] ||
          pending_q[book_side(book_t'(b), SideAsk)] || running_q[book_side(book_t'(b), SideBid)] ||
          running_q[book_side(book_t'(b), SideAsk)];
    end
  end

  assign slide_sched_side_pending = pending_q;
  assign slide_sched_side_running = running_q;
  assign slide_sched_target       = target_q;

  // ---------------------------------------------------------------------------
  // Slide count
  // ---------------------------------------------------------------------------
  // A slide is counted at its anchor switch: a fast one in the cycle after
  // its decision, an engine run at its end. When both meet, the fast one
  // waits in a per-side mask for a cycle with no switch.
  logic       [NumBookSides-1:0] owed_q;
  logic                          owed_found;
  book_side_t                    owed_side;
  logic                          count_valid;
  book_side_t                    count_side;

  always_comb begin
    owed_found = 1'b0;
    owed_side  = '0;
    for (int s = NumBookSides - 1; s >= 0; s--) begin
      if (owed_q[s]) begin
        owed_found = 1'b1;
        owed_side  = book_side_t'(s);
      end
    end
    count_valid = move_sched_done_valid || slide_sched_switch_valid || owed_found;
    count_side  = move_sched_done_valid ? move_sched_done_side :
                  (slide_sched_switch_valid ? slide_sched_switch_side : owed_side);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else begin
      for (int s = 0; s < NumBookSides; s++) begin
        if (count_valid && (count_side == book_side_t'(s))) owed_q[s] <= 1'b0;
        if (move_sched_done_valid && slide_sched_switch_valid &&
            (slide_sched_switch_side == book_side_t'(s))) begin
          owed_q[s] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slide_regs_slide      <= 1'b0;
      slide_regs_slide_side <= '0;
    end else begin
      slide_regs_slide <= count_valid;
      if (count_valid) slide_regs_slide_side <= count_side;
    end
  end

endmodule
