// =============================================================================
// sdw_sched_placed.sv : events placed against a sliding side
// =============================================================================

module sdw_sched_placed
  import sdw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Event in S+3
    input logic  sched_placed_valid_s3,
    input logic  sched_placed_clear_s3,
    input book_t sched_placed_book_s3,
    input logic  sched_placed_side_s3,

    // Slides
    input logic                          slide_placed_slow_s6,
    input book_side_t                    slide_placed_side_s6,
    input logic       [NumBookSides-1:0] slide_placed_busy,
    input logic       [NumBookSides-1:0] move_placed_busy,
    input logic       [NumBookSides-1:0] move_placed_side_moving,
    input logic       [NumBookSides-1:0] defer_placed_side_busy,
    input logic       [NumBookSides-1:0] block_placed_risk_any,
    input logic                          block_placed_risk_held,

    output logic [NumBookSides-1:0] placed_sched_unplaced,
    output logic [NumBookSides-1:0] placed_sched_orphan
);

  // ---------------------------------------------------------------------------
  // Changes placed without the side's target
  // ---------------------------------------------------------------------------
  // Each event from S+3 to S+6 remembers whether its side was sliding when it
  // was placed. Handing the engine a target, or a new one, makes every event
  // of the side in those stages count as placed without it. A clear counts
  // for both sides of its book. A context plans only when its side has none.
  localparam int unsigned PlacedStages = 4;

  // Per stage, the sides of the book that the event touches without their
  // target: its own side for an event, both sides for a clear
  logic  [PlacedStages-1:0]      placed_valid;
  book_t [PlacedStages-1:0]      placed_book;
  logic  [PlacedStages-1:0][1:0] placed_touch;
  logic  [PlacedStages-1:0][1:0] placed_blind;
  logic  [PlacedStages-1:1]      placed_valid_q;
  book_t [PlacedStages-1:1]      placed_book_q;
  logic  [PlacedStages-1:1][1:0] placed_touch_q;
  logic  [PlacedStages-1:1][1:0] placed_blind_q;
  logic  [PlacedStages-1:0][1:0] placed_retarget;

  always_comb begin
    placed_valid[0] = sched_placed_valid_s3;
    placed_book[0]  = sched_placed_book_s3;
    for (int x = 0; x < 2; x++) begin
      placed_touch[0][x] = sched_placed_clear_s3 || (sched_placed_side_s3 == x[0]);
      placed_blind[0][x] = !move_placed_busy[book_side(sched_placed_book_s3, x[0])];
    end
    for (int k = 1; k < PlacedStages; k++) begin
      placed_valid[k] = placed_valid_q[k];
      placed_book[k]  = placed_book_q[k];
      placed_touch[k] = placed_touch_q[k];
      placed_blind[k] = placed_blind_q[k];
    end
    for (int k = 0; k < PlacedStages; k++) begin
      for (int x = 0; x < 2; x++) begin
        placed_retarget[k][x] = slide_placed_slow_s6 &&
            (slide_placed_side_s6 == book_side(placed_book[k], x[0]));
      end
    end

    // A target replaced in this cycle is not planned until the next, and no
    // side plans while it has deferred changes
    placed_sched_unplaced = (defer_placed_side_busy |
                             (block_placed_risk_held ? ~block_placed_risk_any : '0)) &
                            ~move_placed_side_moving;
    if (slide_placed_slow_s6) placed_sched_unplaced[slide_placed_side_s6] = 1'b1;
    for (int k = 0; k < PlacedStages; k++) begin
      for (int x = 0; x < 2; x++) begin
        if (placed_valid[k] && placed_touch[k][x] &&
            (placed_blind[k][x] || placed_retarget[k][x])) begin
          placed_sched_unplaced[book_side(placed_book[k], x[0])] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      placed_valid_q <= '0;
    end else begin
      placed_valid_q <= placed_valid[PlacedStages-2:0];
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 1; k < PlacedStages; k++) begin
      placed_book_q[k]  <= placed_book[k-1];
      placed_touch_q[k] <= placed_touch[k-1];
      placed_blind_q[k] <= placed_blind[k-1] | placed_retarget[k-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Slides cancelled by a clear
  // ---------------------------------------------------------------------------
  // From the S+4 of a clear until its side is free, the engine's writes,
  // summary clears, overflow changes, switch and lost levels for a side of
  // the book are dropped.
  logic [NumBookSides-1:0] orphan_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      orphan_q <= '0;
    end else begin
      for (int s = 0; s < NumBookSides; s++) begin
        if (sched_placed_valid_s3 && sched_placed_clear_s3 &&
            (sched_placed_book_s3 == book_t'(s >> 1)) &&
            (slide_placed_busy[s] || move_placed_busy[s])) begin
          orphan_q[s] <= 1'b1;
        end else if (!slide_placed_busy[s] && !move_placed_busy[s]) begin
          orphan_q[s] <= 1'b0;
        end
      end
    end
  end

  assign placed_sched_orphan = orphan_q;

endmodule
