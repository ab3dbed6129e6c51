// =============================================================================
// sdw_sched_slide_sva.sv : slide decision, starts and guard band
// =============================================================================

module sdw_sched_slide_sva
  import sdw_pkg::*;
(
    // The checker reads only some fields of the shared records
    // verilator lint_off UNUSEDSIGNAL
    input logic                              clk,
    input logic                              rst_n,
    input ladder_result_t                    result_s4,
    input logic           [NumBookSides-1:0] pending_q,
    input logic           [NumBookSides-1:0] running_q,
    input logic           [NumBookSides-1:0] anchor_valid,
    input key_t           [NumBookSides-1:0] anchor_key,
    input key_t           [NumBookSides-1:0] guard_low,
    input key_t           [NumBookSides-1:0] guard_high,
    input logic                              switch_valid,
    input book_side_t                        switch_side,
    input logic                              start_valid,
    input book_side_t                        start_side,
    input logic                              start_ready,
    input logic                              done_valid,
    input book_side_t                        done_side
    // verilator lint_on UNUSEDSIGNAL
);

  // ---------------------------------------------------------------------------
  // Decisions and engine handshakes
  // ---------------------------------------------------------------------------
  switch_of_idle_side :
  assert property (@(posedge clk) disable iff (!rst_n)
    switch_valid |-> !pending_q[switch_side] && !running_q[switch_side]);

  start_only_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) start_valid |-> start_ready);

  start_of_pending_side :
  assert property (@(posedge clk) disable iff (!rst_n) start_valid |-> pending_q[start_side]);

  done_of_running_side :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> running_q[done_side]);

  pending_or_running :
  assert property (@(posedge clk) disable iff (!rst_n) (pending_q & running_q) == '0);

  // ---------------------------------------------------------------------------
  // No decided slide is lost
  // ---------------------------------------------------------------------------
  // The checker keeps the top of every side from the committed passes. Once
  // no slide of the side is pending, running or switching, the top must lie
  // in the guard band of the side's anchor, and the bounds must match it.
  side_top_t  [NumBookSides-1:0] top_q;
  logic       [NumBookSides-1:0] top_known_q;
  logic       [NumBookSides-1:0] side_ok;
  book_side_t                    pass_side;
  side_top_t                     pass_top;

  assign pass_side = book_side(result_s4.book, result_s4.side);
  assign pass_top  = result_s4.side ? result_s4.ask_top : result_s4.bid_top;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      top_known_q <= '0;
    end else if (result_s4.valid && result_s4.committed) begin
      if (result_s4.kind == LadClear) begin
        top_known_q[book_side(result_s4.book, SideBid)] <= 1'b0;
        top_known_q[book_side(result_s4.book, SideAsk)] <= 1'b0;
      end else if ((result_s4.kind == LadEvent) || (result_s4.kind == LadAppend)) begin
        top_known_q[pass_side] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (result_s4.valid && result_s4.committed &&
        ((result_s4.kind == LadEvent) || (result_s4.kind == LadAppend))) begin
      top_q[pass_side] <= pass_top;
    end
  end

  // The band ends fit a key where a key less an anchor may not, so the top is
  // compared with them directly
  key_t [NumBookSides-1:0] band_low;
  key_t [NumBookSides-1:0] band_high;

  always_comb begin
    for (int s = 0; s < NumBookSides; s++) begin
      band_low[s] = anchor_key[s] + key_t'(GuardLow);
      band_high[s] = anchor_key[s] + key_t'(GuardHigh);
      side_ok[s] = !top_known_q[s] || !top_q[s].valid || !anchor_valid[s] || pending_q[s] ||
                   running_q[s] || (switch_valid && (switch_side == book_side_t'(s))) ||
                   (($signed(top_q[s].level.key) >= $signed(band_low[s])) &&
          ($signed(top_q[s].level.key) <= $signed(band_high[s])) && (guard_low[s] == band_low[s]) &&
          (guard_high[s] == band_high[s]));
    end
  end

  top_in_guard_band :
  assert property (@(posedge clk) disable iff (!rst_n) &side_ok);

endmodule

bind sdw_sched_slide sdw_sched_slide_sva u_sdw_sched_slide_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .result_s4   (ladder_slide_result_s4),
    .pending_q   (pending_q),
    .running_q   (running_q),
    .anchor_valid(anchor_slide_valid),
    .anchor_key  (anchor_slide_key),
    .guard_low   (anchor_slide_guard_low),
    .guard_high  (anchor_slide_guard_high),
    .switch_valid(slide_sched_switch_valid),
    .switch_side (slide_sched_switch_side),
    .start_valid (sched_move_start_valid),
    .start_side  (sched_move_start_side),
    .start_ready (move_sched_start_ready),
    .done_valid  (move_sched_done_valid),
    .done_side   (move_sched_done_side)
);
