// =============================================================================
// sdw_sched_block.sv : ingress blocks per book
// =============================================================================

module sdw_sched_block
  import sdw_pkg::*;
  import sdw_sched_pkg::*;
#(
    parameter int unsigned HeldFreeW = 5,
    parameter int unsigned ParkIdxW  = 4
) (
    input logic clk,
    input logic rst_n,

    // Ladder pass, S+4
    // Only the tops and the pass fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input ladder_result_t ladder_block_result_s4,
    /* verilator lint_on UNUSEDSIGNAL */

    // Clear in S+3
    input logic  sched_block_clear_s3,
    input book_t sched_block_clear_book_s3,

    // Slides
    input logic [NumBookSides-1:0] slide_block_plan_void,
    input key_t [NumBookSides-1:0] slide_block_plan_key,
    input logic [NumBookSides-1:0] move_block_busy,
    input logic [NumBookSides-1:0] move_block_side_moving,
    input logic [NumBookSides-1:0] sched_block_sliding,
    input logic [NumBookSides-1:0] sched_block_orphan,
    input logic [NumBookSides-1:0] anchor_block_release_wait,
    input logic [NumBookSides-1:0] anchor_block_valid,
    input key_t [NumBookSides-1:0] anchor_block_key,

    // Level counts
    input logic           [       OvfIdxW:0]            ovf_block_occupancy,
    input logic           [NumBookSides-1:0][OvfIdxW:0] overflow_block_levels,
    input level_total_t   [NumBookSides-1:0]            total_block_levels,
    input ladder_status_t [NumBookSides-1:0]            ladder_block_status,

    // Buffers
    input logic [HeldFreeW-1:0] held_block_free,
    input logic [   ParkIdxW:0] defer_block_free,
    input logic [   ParkIdxW:0] park_block_free,
    input logic [ NumBooks-1:0] defer_block_book_busy,
    input logic [ NumBooks-1:0] defer_block_book_wait,
    input logic [ NumBooks-1:0] park_block_book_parked,

    output logic [NumBookSides-1:0] block_sched_risk_any,
    output logic                    block_sched_risk_held,
    output logic [    NumBooks-1:0] sched_ingress_block
);

  // A book waits while it has a deferred change, a parked record or a slide
  // cancelled by its clear. Every book waits while a buffer that the events
  // already started could fill has fewer free entries than they can take:
  // three events reach S+4 (S+5 or S+6 for a record) before the block takes
  // effect, each with at most two changes.
  localparam int unsigned StartedChanges = 6;

  logic [NumBooks-1:0] book_orphan;
  logic                credit_block;

  logic [NumBooks-1:0] book_release_wait;
  logic [NumBooks-1:0] book_orphan_now;
  logic [NumBooks-1:0] book_moving_shared;
  logic                moving_shared;

  // ---------------------------------------------------------------------------
  // Sides that may need the held-back slot
  // ---------------------------------------------------------------------------
  // The slide unit keeps one held-back slide for all sides, and only a side
  // whose context moves can need it. A pass of a moving side whose top leaves
  // the guard band of the plan is taken to need it until the context ends.
  // Meanwhile, and while two or more sides move, the books of the other
  // moving sides start nothing and no other context plans, so that a second
  // side does not decide a further slide. Events already started can still
  // do so.
  localparam key_t GuardLowKey = key_t'(GuardLow);
  localparam key_t GuardHighKey = key_t'(GuardHigh);

  side_top_t                     risk_top;
  book_side_t                    risk_side;
  key_t                          risk_distance;
  logic                          risk_now;
  logic       [NumBookSides-1:0] risk_q;
  logic       [NumBookSides-1:0] risk_any;
  logic                          risk_held;

  always_comb begin
    risk_top = ladder_block_result_s4.side ? ladder_block_result_s4.ask_top :
                                             ladder_block_result_s4.bid_top;
    risk_side = book_side(ladder_block_result_s4.book, ladder_block_result_s4.side);
    risk_distance = risk_top.level.key - slide_block_plan_key[risk_side];
    risk_now = ladder_block_result_s4.valid && ladder_block_result_s4.committed &&
               ((ladder_block_result_s4.kind == LadEvent) ||
                (ladder_block_result_s4.kind == LadAppend)) &&
               move_block_side_moving[risk_side] && risk_top.valid &&
               (($signed(risk_distance) < $signed(GuardLowKey)) ||
        ($signed(risk_distance) > $signed(GuardHighKey)));
    risk_any = risk_q;
    if (risk_now) risk_any[risk_side] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      risk_q <= '0;
    end else begin
      risk_q <= risk_any & move_block_side_moving;
    end
  end

  assign risk_held = risk_any != '0;
  assign moving_shared = ((move_block_side_moving & (move_block_side_moving - 1'b1)) != '0) ||
                         risk_held;
  assign block_sched_risk_any = risk_any;
  assign block_sched_risk_held = risk_held;

  always_comb begin
    for (int b = 0; b < NumBooks; b++) begin
      book_moving_shared[b] = moving_shared &&
          ((move_block_side_moving[book_side(book_t'(b), SideBid)] &&
            !risk_any[book_side(book_t'(b), SideBid)]) ||
           (move_block_side_moving[book_side(book_t'(b), SideAsk)] &&
            !risk_any[book_side(book_t'(b), SideAsk)]));
    end
  end

  // ---------------------------------------------------------------------------
  // Cleared and emptied books
  // ---------------------------------------------------------------------------
  always_comb begin
    book_orphan_now = '0;
    if (sched_block_clear_s3 && (sched_block_sliding[book_side(
            sched_block_clear_book_s3, SideBid
        )] || sched_block_sliding[book_side(
            sched_block_clear_book_s3, SideAsk
        )])) begin
      book_orphan_now[sched_block_clear_book_s3] = 1'b1;
    end
    for (int b = 0; b < NumBooks; b++) begin
      book_orphan[b] = sched_block_orphan[book_side(book_t'(b), SideBid)] ||
          sched_block_orphan[book_side(book_t'(b), SideAsk)];
      book_release_wait[b] = anchor_block_release_wait[book_side(book_t'(b), SideBid)] ||
          anchor_block_release_wait[book_side(book_t'(b), SideAsk)];
    end
  end

  // ---------------------------------------------------------------------------
  // Spill into a full overflow store
  // ---------------------------------------------------------------------------
  // While a better slide of a side could fill the overflow store with its
  // spill, its book starts nothing, so the book's own creations find the
  // store full no earlier than in acceptance order.
  typedef logic [TotalW+1:0] ovf_bound_t;

  logic [NumBookSides-1:0] spill_risk;
  logic [    NumBooks-1:0] book_spill_risk;

  always_comb begin
    for (int s = 0; s < NumBookSides; s++) begin
      spill_risk[s] = move_block_busy[s] && !slide_block_plan_void[s] && anchor_block_valid[s] &&
                      ($signed(slide_block_plan_key[s]) < $signed(anchor_block_key[s])) &&
          ((ovf_bound_t'(ovf_block_occupancy) + ovf_bound_t'(total_block_levels[s]) - ovf_bound_t
            '(overflow_block_levels[s]) + ovf_bound_t'(StartedChanges)) > ovf_bound_t'(OvfEntries));
    end
    for (int b = 0; b < NumBooks; b++) begin
      book_spill_risk[b] = spill_risk[book_side(book_t'(b), SideBid)] ||
          spill_risk[book_side(book_t'(b), SideAsk)];
    end
  end

  // ---------------------------------------------------------------------------
  // Ladder running low
  // ---------------------------------------------------------------------------
  // A book whose ladder runs low while its side holds more levels starts no
  // event until the refill catches up, so that the events already in flight
  // still find a level. A slide stops the refill of its side, and a drain
  // through levels that come back from the overflow store can outrun it.
  localparam int unsigned LadderLow = 4;

  logic [NumBookSides-1:0] side_low;
  logic [    NumBooks-1:0] ladder_low;

  always_comb begin
    for (int s = 0; s < NumBookSides; s++) begin
      side_low[s] = !ladder_block_status[s].horizon_inf &&
                    (ladder_block_status[s].count < ladder_count_t'(LadderLow)) &&
                    (total_block_levels[s] > level_total_t'(ladder_block_status[s].count));
    end
    for (int b = 0; b < NumBooks; b++) begin
      ladder_low[b] = side_low[book_side(book_t'(b), SideBid)] ||
          side_low[book_side(book_t'(b), SideAsk)];
    end
  end

  // ---------------------------------------------------------------------------
  // Block register
  // ---------------------------------------------------------------------------
  assign credit_block = (held_block_free < HeldFreeW'(StartedChanges)) ||
                        (defer_block_free < (ParkIdxW + 1)'(StartedChanges)) ||
                        (park_block_free < (ParkIdxW + 1)'(StartedChanges));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_ingress_block <= '0;
    end else begin
      sched_ingress_block <= ladder_low | defer_block_book_busy | park_block_book_parked |
                             book_orphan | book_orphan_now | book_release_wait |
                             book_spill_risk | defer_block_book_wait | book_moving_shared |
                             {NumBooks{credit_block}};
    end
  end

endmodule
