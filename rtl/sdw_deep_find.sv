// =============================================================================
// sdw_deep_find.sv : find-next over the occupancy bitmap
// =============================================================================

module sdw_deep_find
  import sdw_pkg::*;
#(
    parameter int unsigned TagW = 3
) (
    input logic clk,
    input logic rst_n,

    input logic                  sched_find_valid_f0,
    input logic       [TagW-1:0] sched_find_tag_f0,
    input book_side_t            sched_find_side_f0,
    // Only the slot bits of the start key are needed
    /* verilator lint_off UNUSEDSIGNAL */
    input key_t                  sched_find_key_f0,
    /* verilator lint_on UNUSEDSIGNAL */
    input key_t                  sched_find_anchor_f0,

    input leaf_bits_t [NumBookSides-1:0] deep_find_summary,
    input logic                          deep_find_write_valid,
    input book_side_t                    deep_find_write_side,
    input leaf_word_t                    deep_find_write_word,
    input logic                          deep_find_write_nonzero,

    output logic                                 find_leaf_read_f1,
    output logic       [BookSideW+LeafWordW-1:0] find_leaf_addr0_f1,
    output logic       [BookSideW+LeafWordW-1:0] find_leaf_addr1_f1,
    input  leaf_bits_t                           leaf_find_data0_f2,
    input  leaf_bits_t                           leaf_find_data1_f2,

    output logic            find_sched_valid_f3,
    output logic [TagW-1:0] find_sched_tag_f3,
    output logic [     2:0] find_sched_num_f3,
    output logic            find_sched_exhausted_f3,
    output key_t [     3:0] find_sched_keys_f3
);

  localparam int unsigned FindKeys = 4;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic leaf_word_t first_word(input leaf_bits_t bits);
    first_word = '0;
    for (int i = LeafBits - 1; i >= 0; i--) begin
      if (bits[i]) first_word = leaf_word_t'(i);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // F0 summary scan
  // ---------------------------------------------------------------------------
  leaf_word_t anchor_word_f0;
  slot_t      start_rel_f0;
  leaf_bits_t summary_f0;
  leaf_bits_t rel_summary_f0;
  leaf_bits_t after_f0;
  leaf_bits_t after_rest_f0;
  leaf_word_t next_rel_f0;

  assign anchor_word_f0 = sched_find_anchor_f0[SlotW-1:LeafBitW];
  assign start_rel_f0   = sched_find_key_f0[SlotW-1:0] - sched_find_anchor_f0[SlotW-1:0];
  assign summary_f0     = deep_find_summary[sched_find_side_f0];

  always_comb begin
    for (int j = 0; j < LeafBits; j++) begin
      rel_summary_f0[j] = summary_f0[leaf_word_t'(j)+anchor_word_f0];
      after_f0[j]       = rel_summary_f0[j] && (leaf_word_t'(j) > start_rel_f0[SlotW-1:LeafBitW]);
    end
    next_rel_f0   = first_word(after_f0);
    after_rest_f0 = after_f0 & ~(leaf_bits_t'(1) << next_rel_f0);
  end

  logic                  valid_f1;
  logic       [TagW-1:0] tag_f1;
  book_side_t            side_f1;
  key_t                  anchor_f1;
  slot_t                 start_rel_f1;
  logic                  next_valid_f1;
  leaf_word_t            next_rel_f1;
  logic                  beyond_f1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_f1 <= 1'b0;
    end else begin
      valid_f1 <= sched_find_valid_f0;
    end
  end

  always_ff @(posedge clk) begin
    if (sched_find_valid_f0) begin
      tag_f1        <= sched_find_tag_f0;
      side_f1       <= sched_find_side_f0;
      anchor_f1     <= sched_find_anchor_f0;
      start_rel_f1  <= start_rel_f0;
      next_valid_f1 <= |after_f0;
      next_rel_f1   <= next_rel_f0;
      beyond_f1     <= |after_rest_f0;
    end
  end

  // ---------------------------------------------------------------------------
  // F1 leaf reads
  // ---------------------------------------------------------------------------
  // The summary scan missed the write of the scan cycle. A word that this
  // write made non-empty replaces or follows the second word so no level
  // between the two words is skipped.
  leaf_word_t write_rel_f1;
  logic       write_hit_f1;
  logic       write_before_f1;
  logic       write_after_f1;
  leaf_word_t read_rel_f1;
  logic       read_valid_f1;
  logic       read_beyond_f1;
  leaf_word_t anchor_word_f1;

  assign anchor_word_f1 = anchor_f1[SlotW-1:LeafBitW];
  assign write_rel_f1 = deep_find_write_word - anchor_word_f1;
  assign write_hit_f1    = deep_find_write_valid && deep_find_write_nonzero &&
                           (deep_find_write_side == side_f1) &&
                           (write_rel_f1 > start_rel_f1[SlotW-1:LeafBitW]);
  assign write_before_f1 = write_hit_f1 && (!next_valid_f1 || (write_rel_f1 < next_rel_f1));
  assign write_after_f1 = write_hit_f1 && next_valid_f1 && (write_rel_f1 > next_rel_f1);

  always_comb begin
    read_rel_f1    = next_rel_f1;
    read_valid_f1  = next_valid_f1;
    read_beyond_f1 = beyond_f1 || write_after_f1;
    if (write_before_f1) begin
      read_rel_f1    = write_rel_f1;
      read_valid_f1  = 1'b1;
      read_beyond_f1 = beyond_f1 || next_valid_f1;
    end
  end

  leaf_word_t start_word_f1;
  leaf_word_t read_word_f1;
  leaf_bits_t summary_f1;

  assign start_word_f1      = start_rel_f1[SlotW-1:LeafBitW] + anchor_word_f1;
  assign read_word_f1       = read_rel_f1 + anchor_word_f1;
  assign summary_f1         = deep_find_summary[side_f1];
  assign find_leaf_read_f1  = valid_f1;
  assign find_leaf_addr0_f1 = {side_f1, start_word_f1};
  assign find_leaf_addr1_f1 = {side_f1, read_word_f1};

  logic                  valid_f2;
  logic       [TagW-1:0] tag_f2;
  key_t                  anchor_f2;
  slot_t                 start_rel_f2;
  leaf_word_t            read_rel_f2;
  logic                  gate0_f2;
  logic                  gate1_f2;
  logic                  beyond_f2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_f2 <= 1'b0;
    end else begin
      valid_f2 <= valid_f1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_f1) begin
      tag_f2       <= tag_f1;
      anchor_f2    <= anchor_f1;
      start_rel_f2 <= start_rel_f1;
      read_rel_f2  <= read_rel_f1;
      gate0_f2     <= summary_f1[start_word_f1];
      gate1_f2     <= read_valid_f1 && summary_f1[read_word_f1];
      beyond_f2    <= read_beyond_f1;
    end
  end

  // ---------------------------------------------------------------------------
  // F2 priority encode
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [2:0]                num;
    logic                      more;
    leaf_word_t [FindKeys-1:0] bits;
  } word_hits_t;

  // First four set bits of a word, and whether any bit follows them
  function automatic word_hits_t first_bits(input leaf_bits_t word);
    word_hits_t result;
    leaf_bits_t rest;
    result = '0;
    rest   = word;
    for (int k = 0; k < FindKeys; k++) begin
      if (|rest) begin
        result.bits[k] = first_word(rest);
        result.num     = result.num + 3'd1;
        rest           = rest & ~(leaf_bits_t'(1) << result.bits[k]);
      end
    end
    result.more = |rest;
    return result;
  endfunction

  leaf_bits_t                start_bits_f2;
  leaf_bits_t                next_bits_f2;
  word_hits_t                start_hits_f2;
  word_hits_t                next_hits_f2;
  slot_t      [FindKeys-1:0] rel_f2;
  logic       [         2:0] num_f2;
  logic                      more_f2;
  leaf_word_t                start_word_rel_f2;

  assign start_word_rel_f2 = start_rel_f2[SlotW-1:LeafBitW];

  always_comb begin
    start_bits_f2 = gate0_f2 ? leaf_find_data0_f2 : '0;
    for (int i = 0; i < LeafBits; i++) begin
      if (leaf_word_t'(i) <= start_rel_f2[LeafBitW-1:0]) start_bits_f2[i] = 1'b0;
    end
    next_bits_f2 = gate1_f2 ? leaf_find_data1_f2 : '0;
    start_hits_f2 = first_bits(start_bits_f2);
    next_hits_f2 = first_bits(next_bits_f2);

    rel_f2 = '0;
    num_f2 = '0;
    more_f2 = beyond_f2 || start_hits_f2.more || next_hits_f2.more;
    for (int k = 0; k < FindKeys; k++) begin
      if (3'(k) < start_hits_f2.num) begin
        rel_f2[num_f2] = {start_word_rel_f2, start_hits_f2.bits[k]};
        num_f2         = num_f2 + 3'd1;
      end
    end
    for (int k = 0; k < FindKeys; k++) begin
      if (3'(k) < next_hits_f2.num) begin
        if (num_f2 < 3'(FindKeys)) begin
          rel_f2[num_f2] = {read_rel_f2, next_hits_f2.bits[k]};
          num_f2         = num_f2 + 3'd1;
        end else begin
          more_f2 = 1'b1;
        end
      end
    end
  end

  logic                 valid_f3;
  logic  [    TagW-1:0] tag_f3;
  key_t                 anchor_f3;
  slot_t [FindKeys-1:0] rel_f3;
  logic  [         2:0] num_f3;
  logic                 more_f3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_f3 <= 1'b0;
    end else begin
      valid_f3 <= valid_f2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_f2) begin
      tag_f3    <= tag_f2;
      anchor_f3 <= anchor_f2;
      rel_f3    <= rel_f2;
      num_f3    <= num_f2;
      more_f3   <= more_f2;
    end
  end

  // ---------------------------------------------------------------------------
  // F3 keys
  // ---------------------------------------------------------------------------
  assign find_sched_valid_f3     = valid_f3;
  assign find_sched_tag_f3       = tag_f3;
  assign find_sched_num_f3       = num_f3;
  assign find_sched_exhausted_f3 = !more_f3;
  always_comb begin
    for (int k = 0; k < FindKeys; k++) begin
      find_sched_keys_f3[k] = anchor_f3 + key_t'(rel_f3[k]);
    end
  end

endmodule
