// =============================================================================
// sdw_sched_anchor.sv : window anchors and guard-band bounds
// =============================================================================

module sdw_sched_anchor
  import sdw_pkg::*;
  import sdw_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Book selected in S+2 and the event side in S+3
    input  logic       sched_anchor_sel_valid_s2,
    input  book_t      sched_anchor_sel_book_s2,
    input  logic       sched_anchor_sel_side_s3,
    input  book_side_t sched_anchor_side_s3,
    output logic       anchor_sched_valid_s3,
    output key_t       anchor_sched_key_s3,

    // Event and ladder pass, S+4
    input logic                 sched_anchor_valid_s4,
    input logic                 sched_anchor_commit_s4,
    input logic                 sched_anchor_clear_s4,
    input book_side_t           sched_anchor_side_s4,
    // Only the key and the valid bit of the changes are read
    /* verilator lint_off UNUSEDSIGNAL */
    input level_change_t  [1:0] sched_anchor_change_s4,
    input ladder_result_t       ladder_anchor_result_s4,
    /* verilator lint_on UNUSEDSIGNAL */

    // Release by the level count, S+5
    input logic       sched_anchor_release_s5,
    input book_side_t sched_anchor_release_side_s5,

    // Switch by a slide that moves nothing, registered in S+4
    input logic       slide_anchor_switch_valid,
    input book_side_t slide_anchor_switch_side,
    input key_t       slide_anchor_switch_key,
    input key_t       slide_anchor_switch_low,
    input key_t       slide_anchor_switch_high,

    // Switch at the end of a slide that moved levels
    input logic       move_anchor_done_valid,
    input book_side_t move_anchor_done_side,
    input key_t       move_anchor_done_key,

    output logic [NumBookSides-1:0] anchor_sched_valid,
    output key_t [NumBookSides-1:0] anchor_sched_key,
    output key_t [NumBookSides-1:0] anchor_sched_guard_low,
    output key_t [NumBookSides-1:0] anchor_sched_guard_high
);

  localparam key_t FirstLow = key_t'(GuardLow) - key_t'(AnchorOffset);
  localparam key_t FirstHigh = key_t'(GuardHigh) - key_t'(AnchorOffset);

  logic [NumBookSides-1:0] anchor_valid_q;
  key_t [NumBookSides-1:0] anchor_key_q;
  key_t [NumBookSides-1:0] guard_low_q;
  key_t [NumBookSides-1:0] guard_high_q;
  logic [NumBookSides-1:0] anchor_valid_d;
  key_t [NumBookSides-1:0] anchor_key_d;
  logic                    sel_anchor_valid_q[2];
  key_t                    sel_anchor_key_q  [2];

  // ---------------------------------------------------------------------------
  // Anchor in S+3
  // ---------------------------------------------------------------------------
  // The anchor flops were taken in S+2. A switch decided in the previous
  // cycle and a release by the previous event of the side in its S+5 are
  // applied here.
  always_comb begin
    anchor_sched_valid_s3 = sel_anchor_valid_q[sched_anchor_sel_side_s3];
    anchor_sched_key_s3   = sel_anchor_key_q[sched_anchor_sel_side_s3];
    if (slide_anchor_switch_valid && (slide_anchor_switch_side == sched_anchor_side_s3)) begin
      anchor_sched_key_s3 = slide_anchor_switch_key;
    end
    if (sched_anchor_release_s5 && (sched_anchor_release_side_s5 == sched_anchor_side_s3)) begin
      anchor_sched_valid_s3 = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Next anchors
  // ---------------------------------------------------------------------------
  logic       anchor_set_s4;
  key_t       anchor_first_s4;
  key_t       first_floor_s4;
  logic       ladder_empty_s4;
  book_side_t ladder_side_s4;

  assign ladder_empty_s4 = ladder_anchor_result_s4.valid &&
                           (ladder_anchor_result_s4.kind != LadClear) &&
                           ladder_anchor_result_s4.committed &&
                           (ladder_anchor_result_s4.status.count == '0) &&
                           ladder_anchor_result_s4.status.horizon_inf;
  assign ladder_side_s4 = book_side(ladder_anchor_result_s4.book, ladder_anchor_result_s4.side);

  assign anchor_set_s4   = sched_anchor_valid_s4 && sched_anchor_commit_s4 &&
                           !sched_anchor_clear_s4 && !anchor_valid_q[sched_anchor_side_s4] &&
                           ((sched_anchor_change_s4[0].valid &&
                             ladder_anchor_result_s4.change0.created) ||
                            (sched_anchor_change_s4[1].valid &&
                             ladder_anchor_result_s4.change1.created));
  assign anchor_first_s4 = (sched_anchor_change_s4[0].valid &&
                            ladder_anchor_result_s4.change0.created) ?
                           sched_anchor_change_s4[0].key : sched_anchor_change_s4[1].key;
  assign first_floor_s4 = {anchor_first_s4[KeyW-1:LeafBitW], LeafBitW'(0)};

  always_comb begin
    anchor_valid_d = anchor_valid_q;
    anchor_key_d   = anchor_key_q;
    if (anchor_set_s4) begin
      anchor_valid_d[sched_anchor_side_s4] = 1'b1;
      anchor_key_d[sched_anchor_side_s4]   = anchor_for(anchor_first_s4);
    end
    if (slide_anchor_switch_valid) begin
      anchor_key_d[slide_anchor_switch_side] = slide_anchor_switch_key;
    end
    if (move_anchor_done_valid) begin
      anchor_key_d[move_anchor_done_side] = move_anchor_done_key;
    end
    if (sched_anchor_release_s5) begin
      anchor_valid_d[sched_anchor_release_side_s5] = 1'b0;
    end
    if (ladder_anchor_result_s4.valid) begin
      if (ladder_anchor_result_s4.kind == LadClear) begin
        anchor_valid_d[book_side(ladder_anchor_result_s4.book, SideBid)] = 1'b0;
        anchor_valid_d[book_side(ladder_anchor_result_s4.book, SideAsk)] = 1'b0;
      end else if (ladder_empty_s4) begin
        anchor_valid_d[ladder_side_s4] = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Anchor registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      anchor_valid_q <= '0;
    end else begin
      anchor_valid_q <= anchor_valid_d;
    end
  end

  // The key and bounds mean nothing while the valid bit is clear
  always_ff @(posedge clk) begin
    for (int s = 0; s < NumBookSides; s++) begin
      if (anchor_set_s4 && (sched_anchor_side_s4 == book_side_t'(s))) begin
        anchor_key_q[s] <= anchor_key_d[s];
        guard_low_q[s]  <= first_floor_s4 + FirstLow;
        guard_high_q[s] <= first_floor_s4 + FirstHigh;
      end
      if (slide_anchor_switch_valid && (slide_anchor_switch_side == book_side_t'(s))) begin
        anchor_key_q[s] <= anchor_key_d[s];
        guard_low_q[s]  <= slide_anchor_switch_low;
        guard_high_q[s] <= slide_anchor_switch_high;
      end
      if (move_anchor_done_valid && (move_anchor_done_side == book_side_t'(s))) begin
        anchor_key_q[s] <= anchor_key_d[s];
        guard_low_q[s]  <= move_anchor_done_key + key_t'(GuardLow);
        guard_high_q[s] <= move_anchor_done_key + key_t'(GuardHigh);
      end
    end
  end

  // Both anchors of the selected book are taken in S+2, so the location test
  // in S+3 starts from flops
  always_ff @(posedge clk) begin
    if (sched_anchor_sel_valid_s2) begin
      for (int s = 0; s < 2; s++) begin
        sel_anchor_valid_q[s] <= anchor_valid_d[book_side(sched_anchor_sel_book_s2, s[0])];
        sel_anchor_key_q[s]   <= anchor_key_d[book_side(sched_anchor_sel_book_s2, s[0])];
      end
    end
  end

  assign anchor_sched_valid      = anchor_valid_q;
  assign anchor_sched_key        = anchor_key_q;
  assign anchor_sched_guard_low  = guard_low_q;
  assign anchor_sched_guard_high = guard_high_q;

endmodule
