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
    // The start key itself is searched too
    input logic                  sched_find_first_f0,

    input summary_t   [NumBookSides-1:0] deep_find_summary,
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
  // Bits whose index has bit b set, for the one-hot to binary encodes
  function automatic summary_t [LeafWordW-1:0] word_masks();
    summary_t   [LeafWordW-1:0] masks;
    leaf_word_t                 index;
    for (int i = 0; i < LeafWords; i++) begin
      index = leaf_word_t'(i);
      for (int b = 0; b < LeafWordW; b++) begin
        masks[b][i] = index[b];
      end
    end
    return masks;
  endfunction

  function automatic leaf_bits_t [LeafBitW-1:0] bit_masks();
    leaf_bits_t [LeafBitW-1:0] masks;
    leaf_bit_t                 index;
    for (int i = 0; i < LeafBits; i++) begin
      index = leaf_bit_t'(i);
      for (int b = 0; b < LeafBitW; b++) begin
        masks[b][i] = index[b];
      end
    end
    return masks;
  endfunction

  localparam summary_t [LeafWordW-1:0] WordMask = word_masks();
  localparam leaf_bits_t [LeafBitW-1:0] BitMask = bit_masks();

  // Index of the lowest set bit. The bit is isolated by a two's complement
  // and then encoded, which keeps the depth to the log of the word width.
  function automatic leaf_word_t first_word(input summary_t bits);
    summary_t lowest;
    first_word = '0;
    lowest = bits & (~bits + summary_t'(1));
    if (bits != '0) begin
      for (int b = 0; b < LeafWordW; b++) begin
        first_word[b] = |(lowest & WordMask[b]);
      end
    end
  endfunction

  // Whether a word has two or more bits set, reduced as a tree of pairs
  function automatic logic several_bits(input summary_t bits);
    summary_t any;
    summary_t several;
    summary_t any_next;
    summary_t several_next;
    any     = bits;
    several = '0;
    for (int l = 0; l < LeafWordW; l++) begin
      any_next     = '0;
      several_next = '0;
      for (int i = 0; i < (LeafWords >> (l + 1)); i++) begin
        any_next[i]     = any[2*i] | any[2*i+1];
        several_next[i] = several[2*i] | several[2*i+1] | (any[2*i] & any[2*i+1]);
      end
      any     = any_next;
      several = several_next;
    end
    return several[0];
  endfunction

  // ---------------------------------------------------------------------------
  // F0 summary scan
  // ---------------------------------------------------------------------------
  leaf_word_t anchor_word_f0;
  offset_t    offset_f0;
  logic       below_f0;
  logic       outside_f0;
  logic       first_f0;
  slot_t      inside_rel_f0;
  slot_t      start_rel_f0;
  summary_t   summary_f0;
  summary_t   rel_summary_f0;
  summary_t   after_inside_f0;
  summary_t   after_below_f0;
  leaf_word_t next_inside_f0;
  leaf_word_t next_below_f0;
  logic       several_inside_f0;
  logic       several_below_f0;
  logic       next_valid_f0;
  leaf_word_t next_rel_f0;
  logic       beyond_f0;

  // A start key better than the window searches the whole window, and one at
  // or past its last key finds nothing. A slide can leave a refill's search
  // key past the window end.
  assign anchor_word_f0 = sched_find_anchor_f0[SlotW-1:LeafBitW];
  assign offset_f0 = key_offset(sched_find_key_f0, sched_find_anchor_f0);
  assign below_f0 = offset_f0[OffsetW-1];
  assign outside_f0 = !below_f0 && (offset_f0[OffsetW-2:SlotW] != '0);
  assign first_f0 = sched_find_first_f0 || below_f0;
  assign inside_rel_f0 = sched_find_key_f0[SlotW-1:0] - sched_find_anchor_f0[SlotW-1:0];
  assign start_rel_f0 = below_f0 ? '0 : inside_rel_f0;
  assign summary_f0 = deep_find_summary[sched_find_side_f0];

  // Scan the summary for a start inside the window and for one below it, and
  // let the full-width compare pick the result at the F1 register. The
  // 34-bit subtraction then runs beside the scan instead of ahead of it.
  always_comb begin
    for (int j = 0; j < LeafWords; j++) begin
      rel_summary_f0[j] = summary_f0[leaf_word_t'(j)+anchor_word_f0];
      after_inside_f0[j] = rel_summary_f0[j] && (leaf_word_t'(j) > inside_rel_f0[SlotW-1:LeafBitW]);
      after_below_f0[j] = rel_summary_f0[j] && (j != 0);
    end
    next_inside_f0    = first_word(after_inside_f0);
    next_below_f0     = first_word(after_below_f0);
    several_inside_f0 = several_bits(after_inside_f0);
    several_below_f0  = several_bits(after_below_f0);
  end

  assign next_valid_f0 = !outside_f0 && (below_f0 ? |after_below_f0 : |after_inside_f0);
  assign next_rel_f0 = below_f0 ? next_below_f0 : next_inside_f0;
  assign beyond_f0 = !outside_f0 && (below_f0 ? several_below_f0 : several_inside_f0);

  logic                  valid_f1;
  logic       [TagW-1:0] tag_f1;
  book_side_t            side_f1;
  key_t                  anchor_f1;
  slot_t                 start_rel_f1;
  logic                  next_valid_f1;
  leaf_word_t            next_rel_f1;
  logic                  beyond_f1;
  logic                  first_f1;
  logic                  outside_f1;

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
      next_valid_f1 <= next_valid_f0;
      next_rel_f1   <= next_rel_f0;
      beyond_f1     <= beyond_f0;
      first_f1      <= first_f0;
      outside_f1    <= outside_f0;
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
  assign write_hit_f1    = deep_find_write_valid && deep_find_write_nonzero && !outside_f1 &&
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
  summary_t   summary_f1;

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
  logic                  first_f2;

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
      gate0_f2     <= summary_f1[start_word_f1] && !outside_f1;
      gate1_f2     <= read_valid_f1 && summary_f1[read_word_f1];
      beyond_f2    <= read_beyond_f1;
      first_f2     <= first_f1;
    end
  end

  // ---------------------------------------------------------------------------
  // F2 priority encode
  // ---------------------------------------------------------------------------
  localparam int unsigned PrefixLevels = $clog2(LeafBits);

  // Saturating count of set bits, bit m set when the count exceeds m
  typedef logic [FindKeys-1:0] count_t;

  typedef struct packed {
    count_t                    num;
    logic                      more;
    leaf_bit_t  [FindKeys-1:0] bits;
  } word_hits_t;

  function automatic count_t count_sum(input count_t low, input count_t high);
    count_t sum;
    for (int m = 0; m < FindKeys; m++) begin
      sum[m] = low[m] | high[m];
      for (int a = 0; a < m; a++) begin
        sum[m] = sum[m] | (low[a] & high[m-1-a]);
      end
    end
    return sum;
  endfunction

  // First four set bits of a word, and whether any bit follows them. The
  // rank of every bit comes from a parallel prefix count, so the depth grows
  // with the log of the word width.
  function automatic word_hits_t first_bits(input leaf_bits_t word);
    word_hits_t                result;
    count_t     [LeafBits-1:0] prefix;
    count_t     [LeafBits-1:0] prefix_next;
    count_t     [LeafBits-1:0] below;
    leaf_bits_t [FindKeys-1:0] hit;
    leaf_bits_t                late;

    // Inclusive prefix counts
    for (int i = 0; i < LeafBits; i++) begin
      prefix[i] = count_t'(word[i]);
    end
    for (int l = 0; l < PrefixLevels; l++) begin
      prefix_next = prefix;
      for (int i = 1 << l; i < LeafBits; i++) begin
        prefix_next[i] = count_sum(prefix[i-(1<<l)], prefix[i]);
      end
      prefix = prefix_next;
    end

    // Rank of each set bit
    below[0] = '0;
    for (int i = 1; i < LeafBits; i++) begin
      below[i] = prefix[i-1];
    end
    for (int i = 0; i < LeafBits; i++) begin
      hit[0][i] = word[i] && !below[i][0];
      for (int k = 1; k < FindKeys; k++) begin
        hit[k][i] = word[i] && below[i][k-1] && !below[i][k];
      end
      late[i] = word[i] && below[i][FindKeys-1];
    end

    // Encode
    for (int k = 0; k < FindKeys; k++) begin
      for (int b = 0; b < LeafBitW; b++) begin
        result.bits[k][b] = |(hit[k] & BitMask[b]);
      end
    end
    result.num  = prefix[LeafBits-1];
    result.more = |late;
    return result;
  endfunction

  leaf_bits_t start_keep_f2;
  leaf_bits_t start_bits_f2;
  leaf_bits_t next_bits_f2;
  word_hits_t start_hits_f2;
  word_hits_t next_hits_f2;
  leaf_word_t start_word_rel_f2;

  assign start_word_rel_f2 = start_rel_f2[SlotW-1:LeafBitW];

  always_comb begin
    for (int i = 0; i < LeafBits; i++) begin
      start_keep_f2[i] = gate0_f2 && ((leaf_bit_t'(i) > start_rel_f2[LeafBitW-1:0]) ||
                                      (first_f2 && (leaf_bit_t'(i) == start_rel_f2[LeafBitW-1:0])));
    end
  end

  assign start_bits_f2 = leaf_find_data0_f2 & start_keep_f2;
  assign next_bits_f2  = leaf_find_data1_f2 & {LeafBits{gate1_f2}};
  assign start_hits_f2 = first_bits(start_bits_f2);
  assign next_hits_f2  = first_bits(next_bits_f2);

  logic                  valid_f3;
  logic       [TagW-1:0] tag_f3;
  key_t                  anchor_f3;
  leaf_word_t            start_word_rel_f3;
  leaf_word_t            read_rel_f3;
  word_hits_t            start_hits_f3;
  word_hits_t            next_hits_f3;
  logic                  beyond_f3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_f3 <= 1'b0;
    end else begin
      valid_f3 <= valid_f2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_f2) begin
      tag_f3            <= tag_f2;
      anchor_f3         <= anchor_f2;
      start_word_rel_f3 <= start_word_rel_f2;
      read_rel_f3       <= read_rel_f2;
      start_hits_f3     <= start_hits_f2;
      next_hits_f3      <= next_hits_f2;
      beyond_f3         <= beyond_f2;
    end
  end

  // ---------------------------------------------------------------------------
  // F3 merge and keys
  // ---------------------------------------------------------------------------
  // The two words are merged after the F2 register because the encode already
  // fills that cycle. The select only needs the hit counts of each word.
  count_t                start_num_f3;
  count_t                next_num_f3;
  count_t                total_num_f3;
  logic   [  FindKeys:0] start_exact_f3;
  logic                  overflow_f3;
  slot_t  [FindKeys-1:0] rel_f3;
  logic   [         2:0] num_f3;

  assign start_num_f3 = start_hits_f3.num;
  assign next_num_f3  = next_hits_f3.num;
  assign total_num_f3 = count_sum(start_num_f3, next_num_f3);

  always_comb begin
    // Start word count decoded to one-hot
    start_exact_f3[0] = !start_num_f3[0];
    for (int m = 1; m < FindKeys; m++) begin
      start_exact_f3[m] = start_num_f3[m-1] && !start_num_f3[m];
    end
    start_exact_f3[FindKeys] = start_num_f3[FindKeys-1];

    // Key list
    for (int k = 0; k < FindKeys; k++) begin
      rel_f3[k] = {SlotW{start_num_f3[k]}} & {start_word_rel_f3, start_hits_f3.bits[k]};
      for (int m = 0; m <= k; m++) begin
        rel_f3[k] = rel_f3[k] |
            ({SlotW{start_exact_f3[m] && next_num_f3[k-m]}} &
             {read_rel_f3, next_hits_f3.bits[k-m]});
      end
    end

    // Hits that do not fit in the list
    overflow_f3 = 1'b0;
    for (int a = 0; a < FindKeys; a++) begin
      overflow_f3 = overflow_f3 | (start_num_f3[a] & next_num_f3[FindKeys-1-a]);
    end

    num_f3 = '0;
    for (int m = 0; m < FindKeys; m++) begin
      if (total_num_f3[m]) num_f3 = 3'(m + 1);
    end
  end

  assign find_sched_valid_f3 = valid_f3;
  assign find_sched_tag_f3 = tag_f3;
  assign find_sched_num_f3 = num_f3;
  assign find_sched_exhausted_f3 = !(beyond_f3 || start_hits_f3.more || next_hits_f3.more ||
                                     overflow_f3);
  always_comb begin
    for (int k = 0; k < FindKeys; k++) begin
      find_sched_keys_f3[k] = anchor_f3 + key_t'(rel_f3[k]);
    end
  end

endmodule
