// =============================================================================
// sdw_sched_ovf_level.sv : overflow high water over event records
// =============================================================================

module sdw_sched_ovf_level
  import sdw_pkg::*;
#(
    localparam int unsigned LevelW = OvfIdxW + 1,
    localparam int unsigned SumW   = LevelW + BookW
) (
    input logic clk,
    input logic rst_n,

    input logic                                 sched_ovf_level_record_valid,
    input book_t                                sched_ovf_level_record_book,
    input logic                                 sched_ovf_level_record_clear,
    input logic  [NumBookSides-1:0][LevelW-1:0] sched_ovf_level_side_levels,

    output logic [LevelW-1:0] ovf_level_regs_high_water
);

  typedef logic [LevelW-1:0] level_t;
  typedef logic [SumW-1:0] sum_t;

  // ---------------------------------------------------------------------------
  // Logical count per book
  // ---------------------------------------------------------------------------
  // The record's counts, the sum and the high water all change at the edge
  // that ends the cycle in which the record is queued.
  level_t [NumBooks-1:0] book_count_q;
  sum_t                  total_q;
  sum_t                  total_next;
  level_t                total_clipped;
  level_t                bid_levels;
  level_t                ask_levels;
  level_t                record_count;

  assign bid_levels = sched_ovf_level_side_levels[{sched_ovf_level_record_book, SideBid}];
  assign ask_levels = sched_ovf_level_side_levels[{sched_ovf_level_record_book, SideAsk}];

  // Both sides of a book never hold more than the whole store
  assign record_count = sched_ovf_level_record_clear ? '0 : bid_levels + ask_levels;
  assign total_next = total_q - sum_t'(book_count_q[sched_ovf_level_record_book]) + sum_t'(record_count);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      book_count_q <= '0;
      total_q      <= '0;
    end else if (sched_ovf_level_record_valid) begin
      book_count_q[sched_ovf_level_record_book] <= record_count;
      total_q <= total_next;
    end
  end

  // ---------------------------------------------------------------------------
  // High water
  // ---------------------------------------------------------------------------
  // Counts of different books are taken at different records, so their sum
  // can pass the store size. The register field saturates instead of wrapping.
  assign total_clipped = (total_next > sum_t'({LevelW{1'b1}})) ? '1 : level_t'(total_next);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ovf_level_regs_high_water <= '0;
    end else if (sched_ovf_level_record_valid && (total_clipped > ovf_level_regs_high_water)) begin
      ovf_level_regs_high_water <= total_clipped;
    end
  end

endmodule
