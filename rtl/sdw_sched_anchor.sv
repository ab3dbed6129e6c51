// =============================================================================
// sdw_sched_anchor.sv : window anchors and their release
// =============================================================================

module sdw_sched_anchor
  import sdw_pkg::*;
  import sdw_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Book selected in S+2 and the event side in S+3
    input  logic       ordtab_anchor_sel_valid_s2,
    input  book_t      ordtab_anchor_sel_book_s2,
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
    input logic       sched_anchor_empty_s5,
    input book_side_t sched_anchor_side_s5,

    // Slides
    input logic                          slide_anchor_switch_valid,
    input book_side_t                    slide_anchor_switch_side,
    input key_t                          slide_anchor_switch_key,
    input logic       [NumBookSides-1:0] sched_anchor_orphan,
    input logic       [NumBookSides-1:0] sched_anchor_sliding,

    // Side state for a late release
    input logic           [NumBookSides-1:0] defer_anchor_side_busy,
    input logic           [NumBookSides-1:0] held_anchor_side_busy,
    input level_total_t   [NumBookSides-1:0] total_anchor_levels,
    input ladder_status_t [NumBookSides-1:0] ladder_anchor_status,

    output logic [NumBookSides-1:0] anchor_sched_valid,
    output key_t [NumBookSides-1:0] anchor_sched_key,
    output logic [NumBookSides-1:0] anchor_sched_moved,
    output logic [NumBookSides-1:0] anchor_sched_release_wait
);

  logic [NumBookSides-1:0] anchor_valid_q;
  key_t [NumBookSides-1:0] anchor_key_q;
  logic [NumBookSides-1:0] anchor_valid_d;
  key_t [NumBookSides-1:0] anchor_key_d;
  logic [NumBookSides-1:0] anchor_moved_q;
  logic [NumBookSides-1:0] release_wait_q;
  logic [NumBookSides-1:0] release_late;
  logic [NumBookSides-1:0] side_kept;
  logic                    release_now_s5;
  logic                    sel_anchor_valid_q[2];
  key_t                    sel_anchor_key_q  [2];

  // ---------------------------------------------------------------------------
  // Sides that keep an emptied anchor
  // ---------------------------------------------------------------------------
  // A side that empties while it slides or has held or deferred changes
  // keeps its anchor, because those changes are located against it when they
  // land. Released early, deletes of spilled levels would go to the level
  // store and leave their copies in the overflow store.
  assign side_kept      = sched_anchor_sliding | defer_anchor_side_busy | held_anchor_side_busy;
  assign release_now_s5 = sched_anchor_release_s5 && !side_kept[sched_anchor_release_side_s5];

  // ---------------------------------------------------------------------------
  // Anchor in S+3
  // ---------------------------------------------------------------------------
  // The anchor flops were taken in S+2. A switch in this cycle and the
  // release by the previous event of the side in its S+5 are taken here.
  always_comb begin
    anchor_sched_valid_s3 = sel_anchor_valid_q[sched_anchor_sel_side_s3];
    anchor_sched_key_s3   = sel_anchor_key_q[sched_anchor_sel_side_s3];
    if (slide_anchor_switch_valid && (slide_anchor_switch_side == sched_anchor_side_s3) &&
        !sched_anchor_orphan[slide_anchor_switch_side]) begin
      anchor_sched_valid_s3 = 1'b1;
      anchor_sched_key_s3   = slide_anchor_switch_key;
    end
    if ((release_now_s5 && (sched_anchor_release_side_s5 == sched_anchor_side_s3)) ||
        release_late[sched_anchor_side_s3]) begin
      anchor_sched_valid_s3 = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Next anchors
  // ---------------------------------------------------------------------------
  logic       anchor_set_s4;
  key_t       anchor_first_s4;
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

  always_comb begin
    anchor_valid_d = anchor_valid_q;
    anchor_key_d   = anchor_key_q;
    if (anchor_set_s4) begin
      anchor_valid_d[sched_anchor_side_s4] = 1'b1;
      anchor_key_d[sched_anchor_side_s4]   = anchor_for(anchor_first_s4);
    end
    if (slide_anchor_switch_valid && !sched_anchor_orphan[slide_anchor_switch_side]) begin
      anchor_key_d[slide_anchor_switch_side] = slide_anchor_switch_key;
    end
    if (release_now_s5) begin
      anchor_valid_d[sched_anchor_release_side_s5] = 1'b0;
    end
    anchor_valid_d = anchor_valid_d & ~release_late;
    if (ladder_anchor_result_s4.valid) begin
      if (ladder_anchor_result_s4.kind == LadClear) begin
        anchor_valid_d[book_side(ladder_anchor_result_s4.book, SideBid)] = 1'b0;
        anchor_valid_d[book_side(ladder_anchor_result_s4.book, SideAsk)] = 1'b0;
      end else if (ladder_empty_s4 && !side_kept[ladder_side_s4]) begin
        anchor_valid_d[ladder_side_s4] = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Late release
  // ---------------------------------------------------------------------------
  // A kept side is released once it is free, if it is still empty then
  always_comb begin
    for (int s = 0; s < NumBookSides; s++) begin
      release_late[s] = release_wait_q[s] && !sched_anchor_sliding[s] &&
                        !defer_anchor_side_busy[s] && !held_anchor_side_busy[s] &&
                        (total_anchor_levels[s] == '0) &&
                        (ladder_anchor_status[s].count == '0) &&
                        ladder_anchor_status[s].horizon_inf;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_wait_q <= '0;
    end else begin
      for (int s = 0; s < NumBookSides; s++) begin
        if ((sched_anchor_empty_s5 && side_kept[s] &&
             (sched_anchor_side_s5 == book_side_t'(s))) ||
            (ladder_empty_s4 && side_kept[s] &&
             (ladder_side_s4 == book_side_t'(s)))) begin
          release_wait_q[s] <= 1'b1;
        end else if (!sched_anchor_sliding[s] && !defer_anchor_side_busy[s] &&
                     !held_anchor_side_busy[s]) begin
          release_wait_q[s] <= 1'b0;
        end
        if (sched_anchor_valid_s4 && sched_anchor_clear_s4 &&
            (sched_anchor_side_s4[BookSideW-1:1] == book_t'(s >> 1))) begin
          release_wait_q[s] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Anchor registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      anchor_valid_q <= '0;
      anchor_moved_q <= '0;
    end else begin
      anchor_valid_q <= anchor_valid_d;
      for (int s = 0; s < NumBookSides; s++) begin
        anchor_moved_q[s] <= (anchor_valid_d[s] != anchor_valid_q[s]) ||
                             (anchor_key_d[s] != anchor_key_q[s]);
      end
    end
  end

  // The anchor key means nothing while its valid bit is clear
  always_ff @(posedge clk) begin
    for (int s = 0; s < NumBookSides; s++) begin
      if ((anchor_set_s4 && (sched_anchor_side_s4 == book_side_t'(s))) ||
          (slide_anchor_switch_valid && (slide_anchor_switch_side == book_side_t'(s)))) begin
        anchor_key_q[s] <= anchor_key_d[s];
      end
    end
  end

  // Both anchors of the selected book are taken in S+2, so the location test
  // in S+3 starts from flops
  always_ff @(posedge clk) begin
    if (ordtab_anchor_sel_valid_s2) begin
      for (int s = 0; s < 2; s++) begin
        sel_anchor_valid_q[s] <= anchor_valid_d[book_side(ordtab_anchor_sel_book_s2, s[0])];
        sel_anchor_key_q[s]   <= anchor_key_d[book_side(ordtab_anchor_sel_book_s2, s[0])];
      end
    end
  end

  assign anchor_sched_valid        = anchor_valid_q;
  assign anchor_sched_key          = anchor_key_q;
  assign anchor_sched_moved        = anchor_moved_q;
  assign anchor_sched_release_wait = release_wait_q;

endmodule
