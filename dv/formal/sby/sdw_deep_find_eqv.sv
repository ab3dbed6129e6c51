// =============================================================================
// sdw_deep_find_eqv.sv : find-next with a free leaf memory
// =============================================================================

module sdw_deep_find_eqv
  import sdw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic             sched_find_valid_f0,
    input logic       [2:0] sched_find_tag_f0,
    input book_side_t       sched_find_side_f0,
    input key_t             sched_find_key_f0,
    input key_t             sched_find_anchor_f0,
    input logic             sched_find_first_f0,

    input leaf_bits_t [NumBookSides-1:0] deep_find_summary,
    input logic                          deep_find_write_valid,
    input book_side_t                    deep_find_write_side,
    input leaf_word_t                    deep_find_write_word,
    input logic                          deep_find_write_nonzero,

    input logic [BookSideW+LeafWordW-1:0] probe_addr0,
    input leaf_bits_t probe_hit0,
    input leaf_bits_t probe_miss0,
    input logic [BookSideW+LeafWordW-1:0] probe_addr1,
    input leaf_bits_t probe_hit1,
    input leaf_bits_t probe_miss1,

    output logic       find_sched_valid_f3,
    output logic [2:0] find_sched_tag_f3,
    output logic [2:0] find_sched_num_f3,
    output logic       find_sched_exhausted_f3,
    output key_t [3:0] find_sched_keys_f3
);

  localparam int unsigned LeafAddrW = BookSideW + LeafWordW;

  typedef logic [LeafAddrW-1:0] leaf_addr_t;

  logic             found_valid_f3;
  logic       [2:0] found_tag_f3;
  logic       [2:0] found_num_f3;
  logic             found_exhausted_f3;
  key_t       [3:0] found_keys_f3;

  logic             leaf_read_f1;
  leaf_addr_t       leaf_addr0_f1;
  leaf_addr_t       leaf_addr1_f1;
  leaf_bits_t       leaf_data0_f2;
  leaf_bits_t       leaf_data1_f2;

  // ---------------------------------------------------------------------------
  // Leaf memory
  // ---------------------------------------------------------------------------
  // A read returns one free word at the probe address and another anywhere
  // else. Two designs that read different addresses can therefore see any
  // pair of words, and two that read the same address see the same word.
  always_ff @(posedge clk) begin
    if (leaf_read_f1) begin
      leaf_data0_f2 <= (leaf_addr0_f1 == probe_addr0) ? probe_hit0 : probe_miss0;
      leaf_data1_f2 <= (leaf_addr1_f1 == probe_addr1) ? probe_hit1 : probe_miss1;
    end
  end

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------
  sdw_deep_find #(
      .TagW(3)
  ) u_find (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .sched_find_valid_f0    (sched_find_valid_f0),
      .sched_find_tag_f0      (sched_find_tag_f0),
      .sched_find_side_f0     (sched_find_side_f0),
      .sched_find_key_f0      (sched_find_key_f0),
      .sched_find_anchor_f0   (sched_find_anchor_f0),
      .sched_find_first_f0    (sched_find_first_f0),
      .deep_find_summary      (deep_find_summary),
      .deep_find_write_valid  (deep_find_write_valid),
      .deep_find_write_side   (deep_find_write_side),
      .deep_find_write_word   (deep_find_write_word),
      .deep_find_write_nonzero(deep_find_write_nonzero),
      .find_leaf_read_f1      (leaf_read_f1),
      .find_leaf_addr0_f1     (leaf_addr0_f1),
      .find_leaf_addr1_f1     (leaf_addr1_f1),
      .leaf_find_data0_f2     (leaf_data0_f2),
      .leaf_find_data1_f2     (leaf_data1_f2),
      .find_sched_valid_f3    (found_valid_f3),
      .find_sched_tag_f3      (found_tag_f3),
      .find_sched_num_f3      (found_num_f3),
      .find_sched_exhausted_f3(found_exhausted_f3),
      .find_sched_keys_f3     (found_keys_f3)
  );

  // ---------------------------------------------------------------------------
  // Compared outputs
  // ---------------------------------------------------------------------------
  // The scheduler takes a result only with its valid
  assign find_sched_valid_f3     = found_valid_f3;
  assign find_sched_tag_f3       = find_sched_valid_f3 ? found_tag_f3 : '0;
  assign find_sched_num_f3       = find_sched_valid_f3 ? found_num_f3 : '0;
  assign find_sched_exhausted_f3 = find_sched_valid_f3 && found_exhausted_f3;
  assign find_sched_keys_f3      = find_sched_valid_f3 ? found_keys_f3 : '0;

endmodule
