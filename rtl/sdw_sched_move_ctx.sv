// =============================================================================
// sdw_sched_move_ctx.sv : one context of the slide engine
// =============================================================================

module sdw_sched_move_ctx
  import sdw_pkg::*;
  import sdw_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Start
    input  logic       move_ctx_start,
    input  book_side_t move_ctx_start_side,
    input  key_t       move_ctx_start_anchor,
    input  key_t       move_ctx_start_target,
    input  logic       move_ctx_start_write_valid,
    input  level_t     move_ctx_start_write_level,
    input  summary_t   move_ctx_start_summary,
    input  summary_t   move_ctx_summary,
    output logic       ctx_move_busy,
    output book_side_t ctx_move_side,
    output key_t       ctx_move_target,

    // Leaf words
    output logic             ctx_move_leaf_valid,
    output leaf_word_t [1:0] ctx_move_leaf_word,
    input  logic             move_ctx_leaf_grant,
    input  logic             move_ctx_leaf_return,
    input  leaf_bits_t [1:0] move_ctx_leaf_bits,

    // Level read
    output logic   ctx_move_read_valid,
    output key_t   ctx_move_read_key,
    input  logic   move_ctx_read_grant,
    input  logic   move_ctx_read_return,
    input  qty_t   move_ctx_read_qty,
    input  count_t move_ctx_read_count,

    // Overflow store, of whose result only the level and flags are read
    output logic        ctx_move_ovf_valid,
    output ovf_op_t     ctx_move_ovf_op,
    input  logic        move_ctx_ovf_grant,
    input  logic        move_ctx_ovf_return,
    /* verilator lint_off UNUSEDSIGNAL */
    input  ovf_result_t move_ctx_ovf_result,
    /* verilator lint_on UNUSEDSIGNAL */

    // Level store write through slot B
    output logic   ctx_move_write_valid,
    output level_t ctx_move_write_level,
    input  logic   move_ctx_write_grant,

    // Summary clear
    output logic       ctx_move_clear_valid,
    output summary_t   ctx_move_clear_mask,
    input  logic       move_ctx_clear_grant,

    // Anchor switch
    output logic ctx_move_done_valid,
    input  logic move_ctx_done_grant
);

  localparam int unsigned QueueWords = 4;
  localparam int unsigned LevelSlots = 4;
  localparam int unsigned WordKeyW = KeyW - LeafBitW;
  localparam key_t WindowLast = key_t'(WindowKeys - 1);
  localparam key_t WindowSpan = key_t'(WindowKeys);

  typedef logic [WordKeyW-1:0] word_key_t;
  typedef logic [1:0] slot_index_t;
  typedef logic [2:0] slot_count_t;

  typedef struct packed {
    word_key_t  key;
    leaf_bits_t bits;
  } queued_word_t;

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

  // Index of the highest set bit, the deepest word or key. The bit is
  // isolated by an OR from the top down, in log depth.
  function automatic leaf_word_t highest_word(input summary_t words);
    summary_t   above;
    summary_t   top;
    leaf_word_t index;
    above = words;
    for (int span = 1; span < LeafWords; span = span * 2) begin
      above = above | (above >> span);
    end
    top = words & ~(above >> 1);
    for (int b = 0; b < LeafWordW; b++) begin
      index[b] = |(top & WordMask[b]);
    end
    return index;
  endfunction

  function automatic leaf_bit_t highest_bit(input leaf_bits_t bits);
    leaf_bits_t above;
    leaf_bits_t top;
    leaf_bit_t  index;
    above = bits;
    for (int span = 1; span < LeafBits; span = span * 2) begin
      above = above | (above >> span);
    end
    top = bits & ~(above >> 1);
    for (int b = 0; b < LeafBitW; b++) begin
      index[b] = |(top & BitMask[b]);
    end
    return index;
  endfunction

  // ---------------------------------------------------------------------------
  // Slide registers
  // ---------------------------------------------------------------------------
  logic                          busy_q;
  logic         [           1:0] fresh_q;
  logic                          better_q;
  logic                          every_q;
  leaf_word_t                    words_q;
  book_side_t                    side_q;
  key_t                          anchor_q;
  key_t                          target_q;
  logic                          cleared_q;
  logic                          takes_done_q;
  logic                          settle_q;
  logic                          write_pending_q;
  level_t                        write_level_q;

  // Spill words, positions counted in words from the old anchor
  summary_t                      word_mask_q;
  logic         [           1:0] leaf_open_q;
  leaf_word_t   [           1:0] leaf_pos_q;
  queued_word_t [QueueWords-1:0] queue_q;
  slot_index_t                   queue_head_q;
  slot_index_t                   queue_tail_q;
  slot_count_t                   queue_count_q;
  logic                          read_open_q;
  key_t                          read_key_q;

  // Levels between the level store and the overflow store
  level_t       [LevelSlots-1:0] slot_q;
  slot_index_t                   slot_head_q;
  slot_index_t                   slot_tail_q;
  slot_count_t                   slot_count_q;
  slot_count_t                   ops_open_q;

  // ---------------------------------------------------------------------------
  // Start
  // ---------------------------------------------------------------------------
  logic                          start_better;
  word_key_t                     start_distance;
  logic                          start_every;
  leaf_word_t                    start_words;
  leaf_word_t                    start_anchor_word;
  summary_t                      start_relative;
  summary_t                      start_leaving;

  always_comb begin
    start_better = $signed(move_ctx_start_target) < $signed(move_ctx_start_anchor);
    start_distance = start_better ?
        move_ctx_start_anchor[KeyW-1:LeafBitW] - move_ctx_start_target[KeyW-1:LeafBitW] :
        move_ctx_start_target[KeyW-1:LeafBitW] - move_ctx_start_anchor[KeyW-1:LeafBitW];
    start_every = start_distance[WordKeyW-1:LeafWordW] != '0;
    start_words = start_distance[LeafWordW-1:0];
    start_anchor_word = move_ctx_start_anchor[SlotW-1:LeafBitW];
    for (int p = 0; p < LeafWords; p++) begin
      start_relative[p] = move_ctx_start_summary[leaf_word_t'(p)+start_anchor_word];
      start_leaving[p]  = start_every || ((LeafWordW + 1)'(p) + (LeafWordW + 1)'(start_words) >=
                                          (LeafWordW + 1)'(LeafWords));
    end
  end

  // A write of the event before the trigger can still set a summary bit in
  // S+5, so the summary is taken again in S+6 and its new words join
  summary_t late_relative;
  summary_t late_leaving;

  always_comb begin
    for (int p = 0; p < LeafWords; p++) begin
      late_relative[p] = move_ctx_summary[leaf_word_t'(p)+anchor_q[SlotW-1:LeafBitW]];
      late_leaving[p]  = every_q || ((LeafWordW + 1)'(p) + (LeafWordW + 1)'(words_q) >=
                                     (LeafWordW + 1)'(LeafWords));
    end
  end

  // ---------------------------------------------------------------------------
  // Leaf words
  // ---------------------------------------------------------------------------
  summary_t         word_mask_next;
  leaf_word_t       deep_pos;
  leaf_word_t       next_pos;
  logic             pair_wanted;
  logic       [1:0] leaf_pushed;
  word_key_t        anchor_word_key;

  assign deep_pos = highest_word(word_mask_q);
  assign next_pos = highest_word(word_mask_q & ~(summary_t'(1) << deep_pos));
  assign pair_wanted = (word_mask_q & ~(summary_t'(1) << deep_pos)) != '0;
  assign anchor_word_key = anchor_q[KeyW-1:LeafBitW];

  always_comb begin
    word_mask_next = word_mask_q;
    if (fresh_q[0] && better_q) word_mask_next = word_mask_next | (late_relative & late_leaving);
    if (move_ctx_leaf_grant) begin
      word_mask_next = word_mask_next & ~(summary_t'(1) << deep_pos) &
                       ~(summary_t'(pair_wanted) << next_pos);
    end
  end

  assign ctx_move_leaf_valid = busy_q && (word_mask_q != '0) &&
                               ((queue_count_q + slot_count_t'(leaf_open_q[0]) +
                                 slot_count_t'(leaf_open_q[1])) <= 3'd2);
  assign ctx_move_leaf_word[0] = deep_pos + anchor_q[SlotW-1:LeafBitW];
  assign ctx_move_leaf_word[1] = (pair_wanted ? next_pos : deep_pos) + anchor_q[SlotW-1:LeafBitW];

  // Empty words are dropped at the return
  always_comb begin
    for (int w = 0; w < 2; w++) begin
      leaf_pushed[w] = move_ctx_leaf_return && leaf_open_q[w] && (move_ctx_leaf_bits[w] != '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Level reads
  // ---------------------------------------------------------------------------
  leaf_bit_t  head_bit;
  leaf_bits_t head_left;
  logic       head_pop;

  assign head_bit = highest_bit(queue_q[queue_head_q].bits);
  assign head_left = queue_q[queue_head_q].bits & ~(leaf_bits_t'(1) << head_bit);
  assign head_pop = move_ctx_read_grant && (head_left == '0);

  assign ctx_move_read_valid = busy_q && (queue_count_q != '0) &&
                               ((slot_count_q + slot_count_t'(read_open_q)) <
                                slot_count_t'(LevelSlots));
  assign ctx_move_read_key = {queue_q[queue_head_q].key, head_bit};

  // ---------------------------------------------------------------------------
  // Overflow ops
  // ---------------------------------------------------------------------------
  logic take_wanted;
  logic result_level;

  assign take_wanted = busy_q && !better_q && !takes_done_q &&
                       ((ops_open_q + slot_count_q) < slot_count_t'(LevelSlots));
  assign ctx_move_ovf_valid = busy_q && (better_q ? (slot_count_q != '0) : take_wanted);

  always_comb begin
    ctx_move_ovf_op = '0;
    ctx_move_ovf_op.book_side = side_q;
    if (better_q) begin
      ctx_move_ovf_op.kind  = OvfInsert;
      ctx_move_ovf_op.key   = slot_q[slot_head_q].key;
      ctx_move_ovf_op.qty   = slot_q[slot_head_q].qty;
      ctx_move_ovf_op.count = slot_q[slot_head_q].count;
    end else begin
      ctx_move_ovf_op.kind  = OvfTake;
      ctx_move_ovf_op.key   = anchor_q + WindowLast;
      ctx_move_ovf_op.limit = target_q + WindowSpan;
    end
  end

  assign result_level = move_ctx_ovf_return && !better_q && (move_ctx_ovf_result.num_levels != '0);

  // ---------------------------------------------------------------------------
  // Level store writes
  // ---------------------------------------------------------------------------
  // The trigger's own level shares its slot with a leaving level, so it is
  // written only once every level read of the spill has been issued.
  logic spill_read;
  logic restore_write;

  assign spill_read = (word_mask_q != '0) || (leaf_open_q != '0) || (queue_count_q != '0);
  assign restore_write = !better_q && (slot_count_q != '0);
  assign ctx_move_write_valid = busy_q && cleared_q &&
                                (restore_write || (write_pending_q && !spill_read));
  assign ctx_move_write_level = restore_write ? slot_q[slot_head_q] : write_level_q;

  // ---------------------------------------------------------------------------
  // Summary clear and switch
  // ---------------------------------------------------------------------------
  // The trigger's last store write can land as late as S+7, and a clear in
  // the cycle of a write to its word would leave the summary bit set
  assign ctx_move_clear_valid = busy_q && (fresh_q == '0) && !cleared_q;
  // Leaving words run from the target to the anchor, reused words the other
  // way
  leaf_word_t clear_low;
  leaf_word_t clear_high;

  assign clear_low = better_q ? target_q[SlotW-1:LeafBitW] : anchor_q[SlotW-1:LeafBitW];
  assign clear_high = better_q ? anchor_q[SlotW-1:LeafBitW] : target_q[SlotW-1:LeafBitW];
  assign ctx_move_clear_mask = word_range(clear_low, clear_high, every_q);

  assign ctx_move_done_valid = busy_q && cleared_q && !spill_read && !read_open_q &&
                               (slot_count_q == '0) && (ops_open_q == '0) &&
                               (better_q || takes_done_q) && !write_pending_q && !settle_q;

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  logic        slot_push;
  logic        slot_pop;
  logic        write_slot;
  slot_count_t queue_pushes;

  assign write_slot = move_ctx_write_grant && restore_write;
  assign slot_push = (move_ctx_read_return && better_q) || result_level;
  assign slot_pop = (move_ctx_ovf_grant && better_q) || write_slot;
  assign queue_pushes = slot_count_t'(leaf_pushed[0]) + slot_count_t'(leaf_pushed[1]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q          <= 1'b0;
      fresh_q         <= '0;
      better_q        <= 1'b0;
      every_q         <= 1'b0;
      words_q         <= '0;
      side_q          <= '0;
      cleared_q       <= 1'b0;
      takes_done_q    <= 1'b0;
      settle_q        <= 1'b0;
      write_pending_q <= 1'b0;
      word_mask_q     <= '0;
      leaf_open_q     <= '0;
      queue_head_q    <= '0;
      queue_tail_q    <= '0;
      queue_count_q   <= '0;
      read_open_q     <= 1'b0;
      slot_head_q     <= '0;
      slot_tail_q     <= '0;
      slot_count_q    <= '0;
      ops_open_q      <= '0;
    end else begin
      fresh_q     <= {fresh_q[0], move_ctx_start};
      settle_q    <= move_ctx_write_grant;
      read_open_q <= move_ctx_read_grant;

      // Start and switch
      if (move_ctx_start) begin
        busy_q          <= 1'b1;
        better_q        <= start_better;
        every_q         <= start_every;
        words_q         <= start_words;
        side_q          <= move_ctx_start_side;
        cleared_q       <= 1'b0;
        takes_done_q    <= 1'b0;
        write_pending_q <= move_ctx_start_write_valid;
        word_mask_q     <= start_better ? start_relative & start_leaving : '0;
      end else if (move_ctx_done_grant) begin
        busy_q <= 1'b0;
      end

      if (move_ctx_clear_grant) cleared_q <= 1'b1;
      if (move_ctx_write_grant && !restore_write) write_pending_q <= 1'b0;

      // Leaf reads
      if (!move_ctx_start) word_mask_q <= word_mask_next;
      if (move_ctx_leaf_grant) begin
        leaf_open_q <= {pair_wanted, 1'b1};
      end else if (move_ctx_leaf_return) begin
        leaf_open_q <= '0;
      end

      // Word queue
      if (head_pop) queue_head_q <= queue_head_q + 2'd1;
      queue_tail_q  <= queue_tail_q + queue_pushes[1:0];
      queue_count_q <= queue_count_q + queue_pushes - slot_count_t'(head_pop);

      // Level slots
      if (slot_push) slot_tail_q <= slot_tail_q + 2'd1;
      if (slot_pop) slot_head_q <= slot_head_q + 2'd1;
      slot_count_q <= slot_count_q + slot_count_t'(slot_push) - slot_count_t'(slot_pop);
      ops_open_q <= ops_open_q + slot_count_t'(move_ctx_ovf_grant) -
                    slot_count_t'(move_ctx_ovf_return);

      // Takes end at the first empty or last result
      if (move_ctx_ovf_return && !better_q &&
          ((move_ctx_ovf_result.num_levels == '0) || move_ctx_ovf_result.exhausted)) begin
        takes_done_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Datapath
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (move_ctx_start) begin
      anchor_q      <= move_ctx_start_anchor;
      target_q      <= move_ctx_start_target;
      write_level_q <= move_ctx_start_write_level;
    end

    if (move_ctx_leaf_grant) begin
      leaf_pos_q[0] <= deep_pos;
      leaf_pos_q[1] <= next_pos;
    end

    if (leaf_pushed[0]) begin
      queue_q[queue_tail_q] <= '{
          key: anchor_word_key + word_key_t'(leaf_pos_q[0]),
          bits: move_ctx_leaf_bits[0]
      };
    end
    if (leaf_pushed[1]) begin
      queue_q[queue_tail_q+slot_index_t'(leaf_pushed[0])] <= '{
          key: anchor_word_key + word_key_t'(leaf_pos_q[1]),
          bits: move_ctx_leaf_bits[1]
      };
    end
    if (move_ctx_read_grant && !head_pop) queue_q[queue_head_q].bits <= head_left;

    if (move_ctx_read_grant) read_key_q <= ctx_move_read_key;

    if (move_ctx_read_return && better_q) begin
      slot_q[slot_tail_q] <= '{
          key: read_key_q,
          qty: move_ctx_read_qty,
          count: move_ctx_read_count
      };
    end else if (result_level) begin
      slot_q[slot_tail_q] <= move_ctx_ovf_result.level0;
    end
  end

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  assign ctx_move_busy   = busy_q;
  assign ctx_move_side   = side_q;
  assign ctx_move_target = target_q;

endmodule
