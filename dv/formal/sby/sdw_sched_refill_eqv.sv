// =============================================================================
// sdw_sched_refill_eqv.sv : refill engine with outputs masked by valid
// =============================================================================

module sdw_sched_refill_eqv
  import sdw_pkg::*;
#(
    parameter int unsigned NumContexts = 8,
    parameter int unsigned CtxW        = $clog2(NumContexts),
    parameter int unsigned Entries     = 4,
    parameter int unsigned MaxPerSide  = 4
) (
    input logic clk,
    input logic rst_n,
    input logic sched_refill_phase_odd,

    // Event pass
    input logic                sched_refill_event_valid_s3,
    input logic                sched_refill_event_commit_s3,
    input book_side_t          sched_refill_event_side_s3,
    input level_change_t       sched_refill_change0_s3,
    input level_change_t       sched_refill_change1_s3,
    input logic          [1:0] sched_refill_ovf_s3,
    input logic                sched_refill_clear_valid_s3,
    input book_t               sched_refill_clear_book_s3,

    // Slides and the overflow store
    input logic                          sched_refill_pause,
    input logic       [NumBookSides-1:0] sched_refill_side_block,
    input logic       [NumBookSides-1:0] sched_refill_side_sliding,
    input key_t       [NumBookSides-1:0] sched_refill_plan_key,
    input logic                          sched_refill_kill_valid,
    input book_side_t                    sched_refill_kill_side,
    input logic       [NumBookSides-1:0] sched_refill_ovf_levels,
    input logic                          sched_refill_switch_valid,
    input book_side_t                    sched_refill_switch_side,

    input ladder_status_t [NumBookSides-1:0] ladder_refill_status,
    input key_t           [NumBookSides-1:0] sched_refill_anchor_key,

    // Find-next results, answered by the environment below
    input logic [2:0] any_find_num,
    input logic       deep_refill_find_exhausted_f3,
    input key_t [3:0] deep_refill_find_keys_f3,

    // Overflow search results
    input logic         sched_refill_ovf_grant,
    input logic         any_ovf_valid,
    input logic   [1:0] sched_refill_ovf_num,
    input logic         sched_refill_ovf_exhausted,
    input level_t       sched_refill_ovf_level0,
    input level_t       sched_refill_ovf_level1,

    // Level read results
    input logic       deep_refill_read_grant,
    input bank_mask_t deep_refill_read_bank_busy,
    input qty_t       deep_refill_read_qty_r1,
    input count_t     deep_refill_read_count_r1,

    // Compared outputs
    output logic                  cmp_find_valid,
    output logic       [CtxW-1:0] cmp_find_tag,
    output book_side_t            cmp_find_side,
    output key_t                  cmp_find_key,
    output key_t                  cmp_find_anchor,
    output logic                  cmp_ovf_find_valid,
    output book_side_t            cmp_ovf_find_side,
    output key_t                  cmp_ovf_find_key,
    output logic                  cmp_ovf_find_urgent,
    output logic                  cmp_read_valid,
    output book_side_t            cmp_read_side,
    output key_t                  cmp_read_key,
    output logic                  cmp_read_forward,
    output logic                  cmp_read_urgent,
    output logic                  cmp_sel_valid,
    output book_t                 cmp_sel_book,
    output logic                  cmp_op_valid,
    output ladder_op_t            cmp_op,
    output logic                  cmp_search,
    output logic                  cmp_hold_start
);

  // ---------------------------------------------------------------------------
  // Unit outputs
  // ---------------------------------------------------------------------------
  logic                  refill_deep_find_valid_f0;
  logic       [CtxW-1:0] refill_deep_find_tag_f0;
  book_side_t            refill_deep_find_side_f0;
  key_t                  refill_deep_find_key_f0;
  key_t                  refill_deep_find_anchor_f0;
  logic                  refill_ovf_find_valid;
  book_side_t            refill_ovf_find_side;
  key_t                  refill_ovf_find_key;
  logic                  refill_ovf_find_urgent;
  logic                  refill_deep_read_valid;
  book_side_t            refill_deep_read_side;
  key_t                  refill_deep_read_key;
  logic                  refill_deep_read_forward;
  logic                  refill_deep_read_urgent;
  logic                  refill_sched_sel_valid;
  book_t                 refill_sched_sel_book;
  logic                  refill_sched_op_valid;
  ladder_op_t            refill_sched_op;
  logic                  refill_regs_search;
  logic                  refill_sched_hold_start;
  logic                  reset_seen = 1'b0;

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // Results come back only for the unit's own requests. A find-next result
  // follows its request by 3 cycles with its tag and at most 4 keys, a level
  // read answers a granted read in the next cycle with its side and key, and
  // an overflow result comes in any cycle while a granted search is open.
  localparam int unsigned FindLatency = 3;

  logic       [FindLatency-1:0] find_valid_q;
  logic       [       CtxW-1:0] find_tag_q                [FindLatency];
  logic                         deep_refill_find_valid_f3;
  logic       [       CtxW-1:0] deep_refill_find_tag_f3;
  logic       [            2:0] deep_refill_find_num_f3;
  logic                         deep_refill_read_valid_r1;
  book_side_t                   deep_refill_read_side_r1;
  key_t                         deep_refill_read_key_r1;
  logic                         ovf_open_q;
  logic                         sched_refill_ovf_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      find_valid_q              <= '0;
      deep_refill_read_valid_r1 <= 1'b0;
      ovf_open_q                <= 1'b0;
    end else begin
      find_valid_q              <= {find_valid_q[FindLatency-2:0], refill_deep_find_valid_f0};
      deep_refill_read_valid_r1 <= refill_deep_read_valid && deep_refill_read_grant;
      if (refill_ovf_find_valid && sched_refill_ovf_grant) ovf_open_q <= 1'b1;
      else if (sched_refill_ovf_valid) ovf_open_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    find_tag_q[0] <= refill_deep_find_tag_f0;
    for (int i = 1; i < FindLatency; i++) find_tag_q[i] <= find_tag_q[i-1];
    deep_refill_read_side_r1 <= refill_deep_read_side;
    deep_refill_read_key_r1  <= refill_deep_read_key;
  end

  assign deep_refill_find_valid_f3 = find_valid_q[FindLatency-1];
  assign deep_refill_find_tag_f3   = find_tag_q[FindLatency-1];
  assign deep_refill_find_num_f3   = (any_find_num > 3'd4) ? 3'd4 : any_find_num;
  assign sched_refill_ovf_valid    = ovf_open_q && any_ovf_valid;

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------
  // The ports are connected by their own names, so a port added to or renamed
  // in the unit needs only its declaration above or in the port list, and a
  // port left out stops the elaboration.
  sdw_sched_refill #(
      .NumContexts(NumContexts),
      .CtxW       (CtxW),
      .Entries    (Entries),
      .MaxPerSide (MaxPerSide)
  ) u_refill (
      .*
  );

  // ---------------------------------------------------------------------------
  // Compared outputs
  // ---------------------------------------------------------------------------
  // Each payload is compared only with its valid, as the scheduler, the deep
  // store and the overflow store take it, and nothing before the first reset,
  // because the two designs start from unrelated register values. The
  // proof takes the declared value of reset_seen as its initial state.
  always_ff @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  always_comb begin
    cmp_find_valid      = reset_seen && refill_deep_find_valid_f0;
    cmp_find_tag        = cmp_find_valid ? refill_deep_find_tag_f0 : '0;
    cmp_find_side       = cmp_find_valid ? refill_deep_find_side_f0 : '0;
    cmp_find_key        = cmp_find_valid ? refill_deep_find_key_f0 : '0;
    cmp_find_anchor     = cmp_find_valid ? refill_deep_find_anchor_f0 : '0;
    cmp_ovf_find_valid  = reset_seen && refill_ovf_find_valid;
    cmp_ovf_find_side   = cmp_ovf_find_valid ? refill_ovf_find_side : '0;
    cmp_ovf_find_key    = cmp_ovf_find_valid ? refill_ovf_find_key : '0;
    cmp_ovf_find_urgent = cmp_ovf_find_valid && refill_ovf_find_urgent;
    cmp_read_valid      = reset_seen && refill_deep_read_valid;
    cmp_read_side       = cmp_read_valid ? refill_deep_read_side : '0;
    cmp_read_key        = cmp_read_valid ? refill_deep_read_key : '0;
    cmp_read_forward    = cmp_read_valid && refill_deep_read_forward;
    cmp_read_urgent     = cmp_read_valid && refill_deep_read_urgent;
    cmp_sel_valid       = reset_seen && refill_sched_sel_valid;
    cmp_sel_book        = cmp_sel_valid ? refill_sched_sel_book : '0;
    cmp_op_valid        = reset_seen && refill_sched_op_valid;
    cmp_op              = cmp_op_valid ? refill_sched_op : '0;
    cmp_search          = reset_seen && refill_regs_search;
    cmp_hold_start      = reset_seen && refill_sched_hold_start;
  end

endmodule
