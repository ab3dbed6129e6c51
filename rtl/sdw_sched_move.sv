// =============================================================================
// sdw_sched_move.sv : slide engine for slides that move levels
// =============================================================================

module sdw_sched_move
  import sdw_pkg::*;
#(
    parameter int unsigned NumMovers = 4,
    parameter int unsigned MoverW    = 2
) (
    input logic clk,
    input logic rst_n,
    input logic sched_move_phase_odd,

    // Start, S+5 of the trigger
    input  logic       sched_move_start_valid,
    input  book_side_t sched_move_start_side,
    input  key_t       sched_move_start_anchor,
    input  key_t       sched_move_start_target,
    input  logic       sched_move_start_write_valid,
    input  key_t       sched_move_start_write_key,
    input  qty_t       sched_move_start_write_qty,
    input  count_t     sched_move_start_write_count,
    output logic       move_sched_start_ready,

    // Anchor switch and lost levels
    output logic       move_sched_done_valid,
    output book_side_t move_sched_done_side,
    output key_t       move_sched_done_key,
    output logic       move_sched_lost_valid,
    output book_t      move_sched_lost_book,

    // Sides owned, refill kill and find-next hold
    output logic       [NumBookSides-1:0] move_sched_side_busy,
    output logic                          move_sched_kill_valid,
    output book_side_t                    move_sched_kill_side,
    output logic                          move_sched_find_hold,

    // Summary bitmap and leaf words
    input  summary_t   [NumBookSides-1:0] deep_move_summary,
    output logic                          move_deep_leaf_valid,
    output book_side_t                    move_deep_leaf_side,
    output leaf_word_t [             1:0] move_deep_leaf_word,
    input  leaf_bits_t [             1:0] deep_move_leaf_bits_r1,

    // Level read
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

    // Level store write through slot B
    output logic       move_sched_write_valid,
    output book_side_t move_sched_write_side,
    output key_t       move_sched_write_key,
    output qty_t       move_sched_write_qty,
    output count_t     move_sched_write_count,
    input  logic       sched_move_write_ready,

    // Summary clear
    output logic       move_deep_clear_valid,
    output book_side_t move_deep_clear_side,
    output summary_t   move_deep_clear_mask
);

  // The round robin wraps by overflow of the context index
  if (NumMovers != (1 << MoverW)) begin : g_movers_check
    $error("NumMovers must be 2 to the power MoverW");
  end

  typedef logic [NumMovers-1:0] mover_mask_t;
  typedef logic [MoverW-1:0] mover_t;

  // Next requester after the last grant, one-hot
  function automatic mover_mask_t round_robin(input mover_mask_t request, input mover_t last);
    mover_mask_t grant;
    mover_t      index;
    grant = '0;
    for (int i = NumMovers; i >= 1; i--) begin
      index = last + mover_t'(i);
      if (request[index]) grant = mover_mask_t'(1) << index;
    end
    return grant;
  endfunction

  function automatic mover_mask_t lowest(input mover_mask_t request);
    return request & ~(request - mover_mask_t'(1));
  endfunction

  function automatic mover_t encode(input mover_mask_t grant);
    encode = '0;
    for (int c = 0; c < NumMovers; c++) begin
      if (grant[c]) encode = mover_t'(c);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Contexts
  // ---------------------------------------------------------------------------
  mover_mask_t                      ctx_start;
  mover_mask_t                      ctx_busy;
  book_side_t  [NumMovers-1:0]      ctx_side;
  key_t        [NumMovers-1:0]      ctx_target;
  mover_mask_t                      ctx_leaf_valid;
  leaf_word_t  [NumMovers-1:0][1:0] ctx_leaf_word;
  mover_mask_t                      ctx_leaf_grant;
  mover_mask_t                      ctx_leaf_return;
  mover_mask_t                      ctx_read_valid;
  key_t        [NumMovers-1:0]      ctx_read_key;
  mover_mask_t                      ctx_read_grant;
  mover_mask_t                      ctx_read_return;
  mover_mask_t                      ctx_ovf_valid;
  ovf_op_t     [NumMovers-1:0]      ctx_ovf_op;
  mover_mask_t                      ctx_ovf_grant;
  mover_mask_t                      ctx_ovf_return;
  mover_mask_t                      ctx_write_valid;
  level_t      [NumMovers-1:0]      ctx_write_level;
  mover_mask_t                      ctx_write_grant;
  mover_mask_t                      ctx_clear_valid;
  summary_t    [NumMovers-1:0]      ctx_clear_mask;
  mover_mask_t                      ctx_clear_grant;
  mover_mask_t                      ctx_done_valid;
  mover_mask_t                      ctx_done_grant;

  level_t                           start_write_level;

  assign start_write_level = '{
          key: sched_move_start_write_key,
          qty: sched_move_start_write_qty,
          count: sched_move_start_write_count
      };

  for (genvar c = 0; c < NumMovers; c++) begin : g_ctx
    sdw_sched_move_ctx u_ctx (
        .clk                       (clk),
        .rst_n                     (rst_n),
        .move_ctx_start            (ctx_start[c]),
        .move_ctx_start_side       (sched_move_start_side),
        .move_ctx_start_anchor     (sched_move_start_anchor),
        .move_ctx_start_target     (sched_move_start_target),
        .move_ctx_start_write_valid(sched_move_start_write_valid),
        .move_ctx_start_write_level(start_write_level),
        .move_ctx_start_summary    (deep_move_summary[sched_move_start_side]),
        .move_ctx_summary          (deep_move_summary[ctx_side[c]]),
        .ctx_move_busy             (ctx_busy[c]),
        .ctx_move_side             (ctx_side[c]),
        .ctx_move_target           (ctx_target[c]),
        .ctx_move_leaf_valid       (ctx_leaf_valid[c]),
        .ctx_move_leaf_word        (ctx_leaf_word[c]),
        .move_ctx_leaf_grant       (ctx_leaf_grant[c]),
        .move_ctx_leaf_return      (ctx_leaf_return[c]),
        .move_ctx_leaf_bits        (deep_move_leaf_bits_r1),
        .ctx_move_read_valid       (ctx_read_valid[c]),
        .ctx_move_read_key         (ctx_read_key[c]),
        .move_ctx_read_grant       (ctx_read_grant[c]),
        .move_ctx_read_return      (ctx_read_return[c]),
        .move_ctx_read_qty         (sched_move_read_qty_r1),
        .move_ctx_read_count       (sched_move_read_count_r1),
        .ctx_move_ovf_valid        (ctx_ovf_valid[c]),
        .ctx_move_ovf_op           (ctx_ovf_op[c]),
        .move_ctx_ovf_grant        (ctx_ovf_grant[c]),
        .move_ctx_ovf_return       (ctx_ovf_return[c]),
        .move_ctx_ovf_result       (sched_move_ovf_result),
        .ctx_move_write_valid      (ctx_write_valid[c]),
        .ctx_move_write_level      (ctx_write_level[c]),
        .move_ctx_write_grant      (ctx_write_grant[c]),
        .ctx_move_clear_valid      (ctx_clear_valid[c]),
        .ctx_move_clear_mask       (ctx_clear_mask[c]),
        .move_ctx_clear_grant      (ctx_clear_grant[c]),
        .ctx_move_done_valid       (ctx_done_valid[c]),
        .move_ctx_done_grant       (ctx_done_grant[c])
    );
  end

  // ---------------------------------------------------------------------------
  // Start and sides owned
  // ---------------------------------------------------------------------------
  assign move_sched_start_ready = ctx_busy != '1;
  assign ctx_start = sched_move_start_valid ? lowest(~ctx_busy) : '0;
  assign move_sched_kill_valid = sched_move_start_valid;
  assign move_sched_kill_side = sched_move_start_side;

  always_comb begin
    move_sched_side_busy = '0;
    for (int c = 0; c < NumMovers; c++) begin
      if (ctx_busy[c]) move_sched_side_busy[ctx_side[c]] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Leaf words
  // ---------------------------------------------------------------------------
  // A leaf read is chosen in an even cycle and made in the odd cycle after,
  // when find-next has no read because it was held off in the even cycle.
  mover_t           leaf_last_q;
  logic             leaf_read_q;
  mover_t           leaf_mover_q;
  book_side_t       leaf_side_q;
  leaf_word_t [1:0] leaf_word_q;
  logic             leaf_return_q;
  mover_t           leaf_mover_r1;
  mover_t           leaf_mover;

  assign ctx_leaf_grant = sched_move_phase_odd ? '0 : round_robin(ctx_leaf_valid, leaf_last_q);
  assign leaf_mover = encode(ctx_leaf_grant);
  assign move_sched_find_hold = ctx_leaf_grant != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      leaf_last_q   <= '0;
      leaf_read_q   <= 1'b0;
      leaf_return_q <= 1'b0;
    end else begin
      if (move_sched_find_hold) leaf_last_q <= leaf_mover;
      leaf_read_q   <= move_sched_find_hold;
      leaf_return_q <= leaf_read_q;
    end
  end

  always_ff @(posedge clk) begin
    if (move_sched_find_hold) begin
      leaf_mover_q <= leaf_mover;
      leaf_side_q  <= ctx_side[leaf_mover];
      leaf_word_q  <= ctx_leaf_word[leaf_mover];
    end
    if (leaf_read_q) leaf_mover_r1 <= leaf_mover_q;
  end

  assign move_deep_leaf_valid = leaf_read_q;
  assign move_deep_leaf_side = leaf_side_q;
  assign move_deep_leaf_word = leaf_word_q;
  assign ctx_leaf_return = leaf_return_q ? mover_mask_t'(1) << leaf_mover_r1 : '0;

  // ---------------------------------------------------------------------------
  // Level read
  // ---------------------------------------------------------------------------
  mover_t      read_last_q;
  mover_t      read_mover_r1;
  mover_mask_t read_choice;
  mover_t      read_mover;
  logic        read_issue;

  assign read_choice = round_robin(ctx_read_valid, read_last_q);
  assign read_mover = encode(read_choice);
  assign move_sched_read_valid = (ctx_read_valid != '0) && !sched_move_read_yield;
  assign move_sched_read_side = ctx_side[read_mover];
  assign move_sched_read_key = ctx_read_key[read_mover];
  assign read_issue = move_sched_read_valid && sched_move_read_ready;
  assign ctx_read_grant = read_issue ? read_choice : '0;
  assign ctx_read_return = sched_move_read_valid_r1 ? mover_mask_t'(1) << read_mover_r1 : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_last_q <= '0;
    end else if (read_issue) begin
      read_last_q <= read_mover;
    end
  end

  always_ff @(posedge clk) begin
    if (read_issue) read_mover_r1 <= read_mover;
  end

  // ---------------------------------------------------------------------------
  // Overflow ops
  // ---------------------------------------------------------------------------
  // The op waits in a register, which keeps the context muxes off the path
  // into the store's compare stage. Its result returns two cycles after issue.
  logic              ovf_valid_q;
  ovf_op_t           ovf_op_q;
  mover_t            ovf_mover_q;
  mover_t            ovf_last_q;
  logic              ovf_issue;
  logic              ovf_load;
  mover_mask_t       ovf_choice;
  mover_t            ovf_mover;
  logic        [1:0] ovf_open_q;
  mover_t      [1:0] ovf_owner_q;

  assign ovf_issue = ovf_valid_q && sched_move_ovf_ready;
  assign ovf_load = !ovf_valid_q || ovf_issue;
  assign ovf_choice = round_robin(ctx_ovf_valid, ovf_last_q);
  assign ovf_mover = encode(ovf_choice);
  assign ctx_ovf_grant = ovf_load ? ovf_choice : '0;
  assign ctx_ovf_return = ovf_open_q[1] ? mover_mask_t'(1) << ovf_owner_q[1] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ovf_valid_q <= 1'b0;
      ovf_last_q  <= '0;
      ovf_open_q  <= '0;
    end else begin
      if (ovf_load) ovf_valid_q <= ctx_ovf_valid != '0;
      if (ctx_ovf_grant != '0) ovf_last_q <= ovf_mover;
      ovf_open_q <= {ovf_open_q[0], ovf_issue};
    end
  end

  always_ff @(posedge clk) begin
    if (ctx_ovf_grant != '0) begin
      ovf_op_q    <= ctx_ovf_op[ovf_mover];
      ovf_mover_q <= ovf_mover;
    end
    if (ovf_issue) ovf_owner_q[0] <= ovf_mover_q;
    if (ovf_open_q[0]) ovf_owner_q[1] <= ovf_owner_q[0];
  end

  assign move_sched_ovf_valid = ovf_valid_q;
  assign move_sched_ovf_op    = ovf_op_q;

  // A spilled level that found the store full is lost. Only the first loss
  // of a slide is reported, so that ERR_OVF_FULL counts once per slide.
  mover_mask_t lost_seen_q;
  logic        lost_first;

  assign lost_first = ovf_open_q[1] && sched_move_ovf_result_valid &&
                      (sched_move_ovf_result.kind == OvfInsert) &&
                      sched_move_ovf_result.full && !lost_seen_q[ovf_owner_q[1]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_seen_q <= '0;
    end else begin
      for (int c = 0; c < NumMovers; c++) begin
        if (ctx_start[c]) begin
          lost_seen_q[c] <= 1'b0;
        end else if (lost_first && (ovf_owner_q[1] == mover_t'(c))) begin
          lost_seen_q[c] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      move_sched_lost_valid <= 1'b0;
      move_sched_lost_book  <= '0;
    end else begin
      move_sched_lost_valid <= lost_first;
      move_sched_lost_book  <= sched_move_ovf_result.book_side[BookSideW-1:1];
    end
  end

  // ---------------------------------------------------------------------------
  // Level store write
  // ---------------------------------------------------------------------------
  mover_t      write_last_q;
  mover_mask_t write_choice;
  mover_t      write_mover;

  assign write_choice = round_robin(ctx_write_valid, write_last_q);
  assign write_mover = encode(write_choice);
  assign ctx_write_grant = sched_move_write_ready ? write_choice : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_last_q <= '0;
    end else if (ctx_write_grant != '0) begin
      write_last_q <= write_mover;
    end
  end

  assign move_sched_write_valid = ctx_write_valid != '0;
  assign move_sched_write_side  = ctx_side[write_mover];
  assign move_sched_write_key   = ctx_write_level[write_mover].key;
  assign move_sched_write_qty   = ctx_write_level[write_mover].qty;
  assign move_sched_write_count = ctx_write_level[write_mover].count;

  // ---------------------------------------------------------------------------
  // Summary clear and switch
  // ---------------------------------------------------------------------------
  // Each happens once per slide, so the lowest context goes first
  mover_t clear_mover;
  mover_t done_mover;

  assign ctx_clear_grant = lowest(ctx_clear_valid);
  assign clear_mover = encode(ctx_clear_grant);
  assign move_deep_clear_valid = ctx_clear_valid != '0;
  assign move_deep_clear_side = ctx_side[clear_mover];
  assign move_deep_clear_mask = ctx_clear_mask[clear_mover];

  assign ctx_done_grant = lowest(ctx_done_valid);
  assign done_mover = encode(ctx_done_grant);
  assign move_sched_done_valid = ctx_done_valid != '0;
  assign move_sched_done_side = ctx_side[done_mover];
  assign move_sched_done_key = ctx_target[done_mover];

endmodule
