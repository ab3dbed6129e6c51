// =============================================================================
// sdw_sched_ovf_level_sva.sv : overflow high water checker
// =============================================================================

// The checker samples rst_n as data, while the design uses it as an
// asynchronous reset.
/* verilator lint_off SYNCASYNCNET */
module sdw_sched_ovf_level_sva
  import sdw_pkg::*;
#(
    parameter int unsigned LevelW = OvfIdxW + 1,
    parameter int unsigned SumW   = LevelW + BookW
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic [NumBooks-1:0][LevelW-1:0] book_count_q,
    input logic [    SumW-1:0]             total_q,
    input logic [  LevelW-1:0]             ovf_level_regs_high_water
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic [SumW-1:0] listed;

  always_comb begin
    listed = '0;
    for (int b = 0; b < NumBooks; b++) begin
      listed += SumW'(book_count_q[b]);
    end
  end

  total_is_sum_of_books :
  assert property (total_q == listed);

  for (genvar b = 0; b < NumBooks; b++) begin : g_book
    book_count_within_store :
    assert property (book_count_q[b] <= LevelW'(OvfEntries));
  end

  high_water_never_falls :
  assert property (1'b1 |=> ovf_level_regs_high_water >= $past(ovf_level_regs_high_water));

  high_water_covers_total :
  assert property (SumW'(ovf_level_regs_high_water) >= ((total_q > SumW'({LevelW{1'b1}})) ? SumW'({LevelW{1'b1}}) : total_q));

endmodule
/* verilator lint_on SYNCASYNCNET */

bind sdw_sched_ovf_level sdw_sched_ovf_level_sva u_sdw_sched_ovf_level_sva (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .book_count_q             (book_count_q),
    .total_q                  (total_q),
    .ovf_level_regs_high_water(ovf_level_regs_high_water)
);
