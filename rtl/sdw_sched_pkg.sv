// =============================================================================
// sdw_sched_pkg.sv : scheduler store locations and slide helpers
// =============================================================================

package sdw_sched_pkg;
  import sdw_pkg::*;

  /* verilator lint_off UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Store location of one change
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    LocDeep   = 2'd0,
    LocOvf    = 2'd1,
    LocBetter = 2'd2
  } store_loc_e;

  // ---------------------------------------------------------------------------
  // Overflow port owners
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    OwnNone   = 3'd0,
    OwnEvent0 = 3'd1,  // first overflow change of an event, issued in S+3
    OwnEvent1 = 3'd2,  // second overflow change, issued in S+4
    OwnClear  = 3'd3,
    OwnSlide  = 3'd4,
    OwnSnap   = 3'd5,
    OwnRefill = 3'd6
  } ovf_owner_e;

  // ---------------------------------------------------------------------------
  // Window offsets
  // ---------------------------------------------------------------------------
  localparam int unsigned TotalW = 14;

  typedef logic [TotalW-1:0] level_total_t;

  // Only the sign and the bits above the slot decide the location
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic store_loc_e locate(input logic anchor_valid, input key_t key,
                                        input key_t anchor);
    offset_t offset;
    offset = key_offset(key, anchor);
    if (!anchor_valid) return LocDeep;
    if (offset[OffsetW-1]) return LocBetter;
    if (offset[OffsetW-2:SlotW] != '0) return LocOvf;
    return LocDeep;
  endfunction

  // New anchor for a touch: floor64(T) - 320
  function automatic key_t anchor_for(input key_t touch);
    return {touch[KeyW-1:LeafBitW], LeafBitW'(0)} - key_t'(AnchorOffset);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Leaf words in the circular range [low, high), or every word
  function automatic summary_t word_range(input leaf_word_t low, input leaf_word_t high,
                                          input logic every);
    summary_t mask;
    for (int w = 0; w < LeafWords; w++) begin
      if (low <= high) begin
        mask[w] = (leaf_word_t'(w) >= low) && (leaf_word_t'(w) < high);
      end else begin
        mask[w] = (leaf_word_t'(w) >= low) || (leaf_word_t'(w) < high);
      end
    end
    return every ? '1 : mask;
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
