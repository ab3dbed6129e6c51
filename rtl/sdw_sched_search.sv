// =============================================================================
// sdw_sched_search.sv : find-next and level read port sharing
// =============================================================================

module sdw_sched_search
  import sdw_pkg::*;
#(
    parameter int unsigned CtxW     = 3,
    parameter int unsigned FindTagW = CtxW + 1,
    parameter int unsigned MoverW   = 2
) (
    input logic clk,
    input logic rst_n,
    input logic sched_search_phase_odd,

    // Find-next requests
    input  logic                          refill_search_find_valid,
    input  logic       [        CtxW-1:0] refill_search_find_tag,
    input  book_side_t                    refill_search_find_side,
    input  key_t                          refill_search_find_key,
    input  key_t                          refill_search_find_anchor,
    input  logic                          move_search_find_valid,
    input  logic       [      MoverW-1:0] move_search_find_mover,
    input  book_side_t                    move_search_find_side,
    input  key_t                          move_search_find_key,
    input  key_t                          move_search_find_anchor,
    input  logic                          move_search_find_first,
    input  logic                          snap_sched_find_valid,
    input  book_side_t                    snap_sched_find_side,
    input  key_t                          snap_sched_find_key,
    output logic                          sched_snap_find_ready,
    input  key_t       [NumBookSides-1:0] anchor_search_key,

    // Find-next port
    output logic                      sched_deep_find_valid_f0,
    output logic       [FindTagW-1:0] sched_deep_find_tag_f0,
    output book_side_t                sched_deep_find_side_f0,
    output key_t                      sched_deep_find_key_f0,
    output key_t                      sched_deep_find_anchor_f0,
    output logic                      sched_deep_find_first_f0,
    input  logic                      deep_sched_find_valid_f3,
    // Only the top and lowest tag bits tell the owner
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic       [FindTagW-1:0] deep_sched_find_tag_f3,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [         2:0] deep_sched_find_num_f3,
    input  logic                      deep_sched_find_exhausted_f3,
    input  key_t       [         3:0] deep_sched_find_keys_f3,

    // Find-next results
    output logic       search_refill_found_valid,
    output logic       search_move_found_valid,
    output logic       sched_snap_find_valid_f3,
    output logic [2:0] sched_snap_find_num_f3,
    output logic       sched_snap_find_exhausted_f3,
    output key_t [3:0] sched_snap_find_keys_f3,

    // Level read requests
    input  logic       refill_search_read_valid,
    input  book_side_t refill_search_read_side,
    input  key_t       refill_search_read_key,
    input  logic       refill_search_read_forward,
    input  logic       move_search_read_valid,
    input  book_side_t move_search_read_side,
    input  key_t       move_search_read_key,
    input  logic       snap_sched_read_valid,
    input  book_side_t snap_sched_read_side,
    input  key_t       snap_sched_read_key,
    output logic       sched_snap_read_ready,

    // Level read port
    output logic       sched_deep_read_valid,
    output book_side_t sched_deep_read_side,
    output key_t       sched_deep_read_key,
    output logic       sched_deep_read_forward,
    input  logic       deep_sched_read_grant,
    input  logic       deep_sched_read_valid_r1,
    input  qty_t       deep_sched_read_qty_r1,
    input  count_t     deep_sched_read_count_r1,

    // Level read results
    output logic   search_move_read_r1,
    output logic   search_snap_read_r1,
    output logic   sched_snap_read_valid_r1,
    output qty_t   sched_snap_read_qty_r1,
    output count_t sched_snap_read_count_r1
);

  // ---------------------------------------------------------------------------
  // Result owners
  // ---------------------------------------------------------------------------
  // The tag's top bit marks a search of the slide engine or the snapshot
  // walk, told apart by the lowest bit. The bits between carry the slide
  // context.
  assign search_refill_found_valid = deep_sched_find_valid_f3 &&
                                     !deep_sched_find_tag_f3[FindTagW-1];
  assign search_move_found_valid = deep_sched_find_valid_f3 &&
                                   deep_sched_find_tag_f3[FindTagW-1] &&
                                   !deep_sched_find_tag_f3[0];
  assign sched_snap_find_valid_f3 = deep_sched_find_valid_f3 &&
                                    deep_sched_find_tag_f3[FindTagW-1] &&
                                    deep_sched_find_tag_f3[0];
  assign sched_snap_find_num_f3 = deep_sched_find_num_f3;
  assign sched_snap_find_exhausted_f3 = deep_sched_find_exhausted_f3;
  assign sched_snap_find_keys_f3 = deep_sched_find_keys_f3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_move_read_r1 <= 1'b0;
      search_snap_read_r1 <= 1'b0;
    end else begin
      search_move_read_r1 <= move_search_read_valid;
      search_snap_read_r1 <= sched_snap_read_ready;
    end
  end

  // ---------------------------------------------------------------------------
  // Port sharing
  // ---------------------------------------------------------------------------
  // A walk search uses an even cycle that no refill or slide search takes,
  // and a walk read a cycle the store, the slide and the refills leave
  assign sched_snap_find_ready = snap_sched_find_valid && !sched_search_phase_odd &&
                                 !refill_search_find_valid && !move_search_find_valid;
  assign sched_snap_read_ready = snap_sched_read_valid && deep_sched_read_grant &&
                                 !move_search_read_valid && !refill_search_read_valid;
  assign sched_snap_read_valid_r1 = search_snap_read_r1 && deep_sched_read_valid_r1;
  assign sched_snap_read_qty_r1 = deep_sched_read_qty_r1;
  assign sched_snap_read_count_r1 = deep_sched_read_count_r1;

  always_comb begin
    sched_deep_find_valid_f0 = refill_search_find_valid || move_search_find_valid ||
                               sched_snap_find_ready;
    sched_deep_find_tag_f0 = {1'b0, refill_search_find_tag};
    sched_deep_find_side_f0 = refill_search_find_side;
    sched_deep_find_key_f0 = refill_search_find_key;
    sched_deep_find_anchor_f0 = refill_search_find_anchor;
    sched_deep_find_first_f0 = 1'b0;
    if (move_search_find_valid) begin
      sched_deep_find_tag_f0    = {1'b1, (CtxW - 1)'(move_search_find_mover), 1'b0};
      sched_deep_find_side_f0   = move_search_find_side;
      sched_deep_find_key_f0    = move_search_find_key;
      sched_deep_find_anchor_f0 = move_search_find_anchor;
      sched_deep_find_first_f0  = move_search_find_first;
    end else if (!refill_search_find_valid) begin
      sched_deep_find_tag_f0    = {1'b1, {(CtxW - 1) {1'b0}}, 1'b1};
      sched_deep_find_side_f0   = snap_sched_find_side;
      sched_deep_find_key_f0    = snap_sched_find_key;
      sched_deep_find_anchor_f0 = anchor_search_key[snap_sched_find_side];
    end

    sched_deep_read_valid = refill_search_read_valid || move_search_read_valid ||
                            snap_sched_read_valid;
    sched_deep_read_side = move_search_read_valid ? move_search_read_side : refill_search_read_side;
    sched_deep_read_key = move_search_read_valid ? move_search_read_key : refill_search_read_key;
    sched_deep_read_forward = move_search_read_valid || refill_search_read_forward;
    if (!move_search_read_valid && !refill_search_read_valid) begin
      sched_deep_read_side    = snap_sched_read_side;
      sched_deep_read_key     = snap_sched_read_key;
      sched_deep_read_forward = 1'b1;
    end
  end

endmodule
