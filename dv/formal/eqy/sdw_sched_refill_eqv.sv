// =============================================================================
// sdw_sched_refill_eqv.sv : refill engine with outputs masked by valid
// =============================================================================

module sdw_sched_refill_eqv
  import sdw_pkg::*;
#(
    parameter int unsigned NumContexts = 8,
    parameter int unsigned CtxW        = $clog2(NumContexts)
) (
    input logic clk,
    input logic rst_n,
    input logic sched_refill_phase_odd,

    input logic          sched_refill_event_valid_s3,
    input logic          sched_refill_event_commit_s3,
    input book_side_t    sched_refill_event_side_s3,
    input level_change_t sched_refill_change0_s3,
    input level_change_t sched_refill_change1_s3,
    input logic          sched_refill_clear_valid_s3,
    input book_t         sched_refill_clear_book_s3,

    input logic                    sched_refill_pause,
    input logic [NumBookSides-1:0] sched_refill_side_block,
    input logic                    sched_refill_kill_valid,
    input book_side_t              sched_refill_kill_side,
    input logic [NumBookSides-1:0] sched_refill_ovf_levels,

    input ladder_status_t [NumBookSides-1:0] ladder_refill_status,
    input key_t           [NumBookSides-1:0] sched_refill_anchor_key,

    output logic                  refill_deep_find_valid_f0,
    output logic       [CtxW-1:0] refill_deep_find_tag_f0,
    output book_side_t            refill_deep_find_side_f0,
    output key_t                  refill_deep_find_key_f0,
    output key_t                  refill_deep_find_anchor_f0,
    input  logic                  deep_refill_find_valid_f3,
    input  logic       [CtxW-1:0] deep_refill_find_tag_f3,
    input  logic       [     2:0] deep_refill_find_num_f3,
    input  logic                  deep_refill_find_exhausted_f3,
    input  key_t       [     3:0] deep_refill_find_keys_f3,

    output logic       refill_deep_read_valid,
    output book_side_t refill_deep_read_side,
    output key_t       refill_deep_read_key,
    output logic       refill_deep_read_forward,
    input  logic       deep_refill_read_grant,
    input  logic       deep_refill_read_valid_r1,
    input  book_side_t deep_refill_read_side_r1,
    input  key_t       deep_refill_read_key_r1,
    input  qty_t       deep_refill_read_qty_r1,
    input  count_t     deep_refill_read_count_r1,

    output logic       refill_sched_sel_valid,
    output book_t      refill_sched_sel_book,
    output logic       refill_sched_op_valid,
    output ladder_op_t refill_sched_op,
    output logic       refill_regs_search
);

  logic                  unit_find_valid;
  logic       [CtxW-1:0] unit_find_tag;
  book_side_t            unit_find_side;
  key_t                  unit_find_key;
  key_t                  unit_find_anchor;
  logic                  unit_read_valid;
  book_side_t            unit_read_side;
  key_t                  unit_read_key;
  logic                  unit_read_forward;
  logic                  unit_sel_valid;
  book_t                 unit_sel_book;
  logic                  unit_op_valid;
  ladder_op_t            unit_op;
  logic                  unit_search;
  logic                  reset_seen;

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------
  sdw_sched_refill #(
      .NumContexts(NumContexts),
      .CtxW       (CtxW)
  ) u_refill (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .sched_refill_phase_odd       (sched_refill_phase_odd),
      .sched_refill_event_valid_s3  (sched_refill_event_valid_s3),
      .sched_refill_event_commit_s3 (sched_refill_event_commit_s3),
      .sched_refill_event_side_s3   (sched_refill_event_side_s3),
      .sched_refill_change0_s3      (sched_refill_change0_s3),
      .sched_refill_change1_s3      (sched_refill_change1_s3),
      .sched_refill_clear_valid_s3  (sched_refill_clear_valid_s3),
      .sched_refill_clear_book_s3   (sched_refill_clear_book_s3),
      .sched_refill_pause           (sched_refill_pause),
      .sched_refill_side_block      (sched_refill_side_block),
      .sched_refill_kill_valid      (sched_refill_kill_valid),
      .sched_refill_kill_side       (sched_refill_kill_side),
      .sched_refill_ovf_levels      (sched_refill_ovf_levels),
      .ladder_refill_status         (ladder_refill_status),
      .sched_refill_anchor_key      (sched_refill_anchor_key),
      .refill_deep_find_valid_f0    (unit_find_valid),
      .refill_deep_find_tag_f0      (unit_find_tag),
      .refill_deep_find_side_f0     (unit_find_side),
      .refill_deep_find_key_f0      (unit_find_key),
      .refill_deep_find_anchor_f0   (unit_find_anchor),
      .deep_refill_find_valid_f3    (deep_refill_find_valid_f3),
      .deep_refill_find_tag_f3      (deep_refill_find_tag_f3),
      .deep_refill_find_num_f3      (deep_refill_find_num_f3),
      .deep_refill_find_exhausted_f3(deep_refill_find_exhausted_f3),
      .deep_refill_find_keys_f3     (deep_refill_find_keys_f3),
      .refill_deep_read_valid       (unit_read_valid),
      .refill_deep_read_side        (unit_read_side),
      .refill_deep_read_key         (unit_read_key),
      .refill_deep_read_forward     (unit_read_forward),
      .deep_refill_read_grant       (deep_refill_read_grant),
      .deep_refill_read_valid_r1    (deep_refill_read_valid_r1),
      .deep_refill_read_side_r1     (deep_refill_read_side_r1),
      .deep_refill_read_key_r1      (deep_refill_read_key_r1),
      .deep_refill_read_qty_r1      (deep_refill_read_qty_r1),
      .deep_refill_read_count_r1    (deep_refill_read_count_r1),
      .refill_sched_sel_valid       (unit_sel_valid),
      .refill_sched_sel_book        (unit_sel_book),
      .refill_sched_op_valid        (unit_op_valid),
      .refill_sched_op              (unit_op),
      .refill_regs_search           (unit_search)
  );

  // ---------------------------------------------------------------------------
  // Compared outputs
  // ---------------------------------------------------------------------------
  // Each payload is compared only with its valid, as the scheduler and the
  // deep store take it, and nothing before the first reset, because the two
  // designs start from unrelated register values.
  initial reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  always_comb begin
    refill_deep_find_valid_f0  = reset_seen && unit_find_valid;
    refill_deep_find_tag_f0    = refill_deep_find_valid_f0 ? unit_find_tag : '0;
    refill_deep_find_side_f0   = refill_deep_find_valid_f0 ? unit_find_side : '0;
    refill_deep_find_key_f0    = refill_deep_find_valid_f0 ? unit_find_key : '0;
    refill_deep_find_anchor_f0 = refill_deep_find_valid_f0 ? unit_find_anchor : '0;
    refill_deep_read_valid     = reset_seen && unit_read_valid;
    refill_deep_read_side      = refill_deep_read_valid ? unit_read_side : '0;
    refill_deep_read_key       = refill_deep_read_valid ? unit_read_key : '0;
    refill_deep_read_forward   = refill_deep_read_valid && unit_read_forward;
    refill_sched_sel_valid     = reset_seen && unit_sel_valid;
    refill_sched_sel_book      = refill_sched_sel_valid ? unit_sel_book : '0;
    refill_sched_op_valid      = reset_seen && unit_op_valid;
    refill_sched_op            = refill_sched_op_valid ? unit_op : '0;
    refill_regs_search         = reset_seen && unit_search;
  end

endmodule
