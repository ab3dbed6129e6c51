// =============================================================================
// sdw_fifo_sva.sv : FIFO checker
// =============================================================================

// The checker samples rst_n as data, while the design uses it as an
// asynchronous reset.
/* verilator lint_off SYNCASYNCNET */
module sdw_fifo_sva #(
  parameter  int unsigned WIDTH  = 8,
  parameter  int unsigned DEPTH  = 4,
  localparam int unsigned LevelW = $clog2(DEPTH + 1)
) (
  input logic              clk,
  input logic              rst_n,
  input logic              push,
  input logic              pop,
  input logic [WIDTH-1:0]  pop_data,
  input logic              empty,
  input logic              full,
  input logic [LevelW-1:0] level
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // Use
  // ---------------------------------------------------------------------------
  a_no_push_full :
  assert property (push |-> !full);

  a_no_pop_empty :
  assert property (pop |-> !empty);

  // ---------------------------------------------------------------------------
  // Level and flags
  // ---------------------------------------------------------------------------
  a_level_range :
  assert property (32'(level) <= DEPTH);

  a_empty_flag :
  assert property (empty == (level == '0));

  a_full_flag :
  assert property (full == (level == LevelW'(DEPTH)));

  // Level follows the accepted pushes and pops
  logic [LevelW-1:0] level_next;

  assign level_next = level + LevelW'(push && !full) - LevelW'(pop && !empty);

  a_level_step :
  assert property (1'b1 |=> level == $past(level_next));

  // Head entry holds until popped
  a_head_stable :
  assert property (!empty && !pop |=> $stable(pop_data));

  // Reset empties the FIFO
  a_reset_empty :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> empty);

endmodule
/* verilator lint_on SYNCASYNCNET */

bind sdw_fifo sdw_fifo_sva #(
  .WIDTH(WIDTH),
  .DEPTH(DEPTH)
) u_sdw_fifo_sva (
  .clk     (clk),
  .rst_n   (rst_n),
  .push    (push),
  .pop     (pop),
  .pop_data(pop_data),
  .empty   (empty),
  .full    (full),
  .level   (level)
);
