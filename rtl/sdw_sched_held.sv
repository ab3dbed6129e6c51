// =============================================================================
// sdw_sched_held.sv : held writes for keys better than the window
// =============================================================================

module sdw_sched_held
  import sdw_pkg::*;
  import sdw_sched_pkg::*;
#(
    parameter int unsigned Entries = 16,

    localparam int unsigned EntryW = $clog2(Entries)
) (
    input logic clk,
    input logic rst_n,

    // Absolute level writes of changes better than the window, S+4
    input logic [1:0] sched_held_write_valid,
    input book_side_t sched_held_write_side,
    input key_t [1:0] sched_held_write_key,
    input qty_t [1:0] sched_held_write_qty,
    input count_t [1:0] sched_held_write_count,

    // Direct store writes that supersede a held write, S+4
    input logic [1:0] sched_held_direct_valid,
    input key_t [1:0] sched_held_direct_key,

    // Changes of the event in S+3 that find a held write
    input  logic       [1:0] sched_held_probe_valid,
    input  book_side_t       sched_held_probe_side,
    input  key_t       [1:0] sched_held_probe_key,
    output logic       [1:0] held_sched_probe_hit,

    // Level of the deferred queue's head, which waits for a held write of
    // its key
    input  book_side_t sched_held_query_side,
    input  key_t       sched_held_query_key,
    output logic       held_sched_query_hit,

    // Clear of a book
    input logic  sched_held_clear_valid,
    input book_t sched_held_clear_book,

    // Anchors, and sides whose anchor changed in the last two cycles
    input logic [NumBookSides-1:0] sched_held_anchor_valid,
    input key_t [NumBookSides-1:0] sched_held_anchor_key,
    input logic [NumBookSides-1:0] sched_held_anchor_moved,
    input logic [NumBookSides-1:0] sched_held_side_enable,

    // Drain into the level store
    output logic       held_sched_drain_valid,
    output book_side_t held_sched_drain_side,
    output key_t       held_sched_drain_key,
    output qty_t       held_sched_drain_qty,
    output count_t     held_sched_drain_count,
    input  logic       sched_held_drain_take,

    // Drain into the overflow store
    output logic       held_sched_spill_valid,
    output book_side_t held_sched_spill_side,
    output key_t       held_sched_spill_key,
    output qty_t       held_sched_spill_qty,
    output count_t     held_sched_spill_count,
    input  logic       sched_held_spill_take,

    output logic [NumBookSides-1:0] held_sched_side_busy,
    output logic [NumBookSides-1:0] held_sched_side_stored,
    output logic [      EntryW:0] held_sched_free,
    output logic [NumBookSides-1:0] held_slide_ovf_pending
);

  typedef struct packed {
    book_side_t side;
    key_t       key;
    qty_t       qty;
    count_t     count;
  } held_entry_t;

  logic        [Entries-1:0]              entry_valid_q;
  held_entry_t [Entries-1:0]              entry_q;
  logic        [Entries-1:0]              drainable_q;
  logic        [Entries-1:0]              spillable_q;
  logic        [Entries-1:0]              droppable_q;

  // ---------------------------------------------------------------------------
  // Key matches
  // ---------------------------------------------------------------------------
  logic        [        1:0][Entries-1:0] write_hit;
  logic        [        1:0][Entries-1:0] direct_hit;
  logic        [Entries-1:0]              clear_hit;
  logic        [        1:0][Entries-1:0] probe_hit;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      for (int w = 0; w < 2; w++) begin
        write_hit[w][e]  = entry_valid_q[e] && sched_held_write_valid[w] &&
                           (entry_q[e].side == sched_held_write_side) &&
                           (entry_q[e].key == sched_held_write_key[w]);
        direct_hit[w][e] = entry_valid_q[e] && sched_held_direct_valid[w] &&
                           (entry_q[e].side == sched_held_write_side) &&
                           (entry_q[e].key == sched_held_direct_key[w]);
      end
      clear_hit[e] = entry_valid_q[e] && sched_held_clear_valid &&
                     (entry_q[e].side[BookSideW-1:1] == sched_held_clear_book);
      for (int p = 0; p < 2; p++) begin
        probe_hit[p][e] = entry_valid_q[e] && sched_held_probe_valid[p] &&
                          (entry_q[e].side == sched_held_probe_side) &&
                          (entry_q[e].key == sched_held_probe_key[p]);
      end
    end
    for (int p = 0; p < 2; p++) held_sched_probe_hit[p] = |probe_hit[p];
    held_sched_query_hit = 1'b0;
    for (int e = 0; e < Entries; e++) begin
      if (entry_valid_q[e] && (entry_q[e].side == sched_held_query_side) &&
          (entry_q[e].key == sched_held_query_key)) begin
        held_sched_query_hit = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Drain select
  // ---------------------------------------------------------------------------
  // An entry touched by the event in S+3 or S+4 waits, so its drain never
  // lands after a newer write of the same level.
  logic [Entries-1:0] entry_enabled;
  logic [Entries-1:0] entry_quiet;
  logic [Entries-1:0] drain_ready;
  logic               drain_found;
  logic [ EntryW-1:0] drain_index;
  logic [Entries-1:0] spill_ready;
  logic               spill_found;
  logic [ EntryW-1:0] spill_index;

  always_comb begin
    drain_found = 1'b0;
    drain_index = '0;
    spill_found = 1'b0;
    spill_index = '0;
    for (int e = Entries - 1; e >= 0; e--) begin
      entry_enabled[e] = sched_held_side_enable[entry_q[e].side];
      entry_quiet[e] = entry_valid_q[e] && entry_enabled[e] &&
                       !sched_held_anchor_moved[entry_q[e].side] &&
                       !write_hit[0][e] && !write_hit[1][e] &&
                       !direct_hit[0][e] && !direct_hit[1][e] && !clear_hit[e] &&
                       !probe_hit[0][e] && !probe_hit[1][e];
      drain_ready[e] = entry_quiet[e] && drainable_q[e];
      spill_ready[e] = entry_quiet[e] && spillable_q[e];
      if (drain_ready[e]) begin
        drain_found = 1'b1;
        drain_index = EntryW'(e);
      end
      if (spill_ready[e]) begin
        spill_found = 1'b1;
        spill_index = EntryW'(e);
      end
    end
  end

  assign held_sched_spill_valid = spill_found;
  assign held_sched_spill_side  = entry_q[spill_index].side;
  assign held_sched_spill_key   = entry_q[spill_index].key;
  assign held_sched_spill_qty   = entry_q[spill_index].qty;
  assign held_sched_spill_count = entry_q[spill_index].count;

  assign held_sched_drain_valid = drain_found;
  assign held_sched_drain_side  = entry_q[drain_index].side;
  assign held_sched_drain_key   = entry_q[drain_index].key;
  assign held_sched_drain_qty   = entry_q[drain_index].qty;
  assign held_sched_drain_count = entry_q[drain_index].count;

  // ---------------------------------------------------------------------------
  // Allocation
  // ---------------------------------------------------------------------------
  logic [1:0]             new_needed;
  logic [1:0]             new_found;
  logic [1:0][EntryW-1:0] new_index;

  always_comb begin
    for (int w = 0; w < 2; w++) begin
      new_needed[w] = sched_held_write_valid[w] && !(|write_hit[w]);
      new_found[w]  = 1'b0;
      new_index[w]  = '0;
    end
    for (int e = Entries - 1; e >= 0; e--) begin
      if (!entry_valid_q[e]) begin
        new_found[0] = 1'b1;
        new_index[0] = EntryW'(e);
      end
    end
    for (int e = Entries - 1; e >= 0; e--) begin
      if (!entry_valid_q[e] && (EntryW'(e) != new_index[0] || !new_needed[0])) begin
        new_found[1] = 1'b1;
        new_index[1] = EntryW'(e);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Entry update
  // ---------------------------------------------------------------------------
  logic        [Entries-1:0] valid_next;
  logic        [Entries-1:0] load;
  held_entry_t [Entries-1:0] load_data;

  always_comb begin
    valid_next = entry_valid_q;
    load       = '0;
    load_data  = entry_q;
    for (int e = 0; e < Entries; e++) begin
      if (direct_hit[0][e] || direct_hit[1][e] || clear_hit[e] ||
          (droppable_q[e] && !write_hit[0][e] && !write_hit[1][e])) begin
        valid_next[e] = 1'b0;
      end
      if (sched_held_drain_take && drain_found && (drain_index == EntryW'(e))) begin
        valid_next[e] = 1'b0;
      end
      if (sched_held_spill_take && spill_found && (spill_index == EntryW'(e))) begin
        valid_next[e] = 1'b0;
      end
      for (int w = 0; w < 2; w++) begin
        if (write_hit[w][e] || (new_needed[w] && new_found[w] && (new_index[w] == EntryW'(e)))) begin
          valid_next[e] = 1'b1;
          load[e] = 1'b1;
          load_data[e] = '{
              side: sched_held_write_side,
              key: sched_held_write_key[w],
              qty: sched_held_write_qty[w],
              count: sched_held_write_count[w]
          };
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q <= '0;
      drainable_q   <= '0;
      spillable_q   <= '0;
      droppable_q   <= '0;
    end else begin
      entry_valid_q <= valid_next;
      for (int e = 0; e < Entries; e++) begin
        drainable_q[e] <= (locate(
            sched_held_anchor_valid[load_data[e].side],
            load_data[e].key,
            sched_held_anchor_key[load_data[e].side]
        ) == LocDeep) && sched_held_anchor_valid[load_data[e].side];
        // A second slide can leave the key deeper than the window
        spillable_q[e] <= (locate(
            sched_held_anchor_valid[load_data[e].side],
            load_data[e].key,
            sched_held_anchor_key[load_data[e].side]
        ) == LocOvf) && (load_data[e].count != '0);
        droppable_q[e] <= (load_data[e].count == '0) && !sched_held_anchor_moved[load_data[e].side] &&
                          (!sched_held_anchor_valid[load_data[e].side] ||
                           (locate(
            1'b1, load_data[e].key, sched_held_anchor_key[load_data[e].side]
        ) != LocDeep));
      end
    end
  end

  // Payload is guarded by the valid bits
  always_ff @(posedge clk) begin
    for (int e = 0; e < Entries; e++) begin
      if (load[e]) begin
        entry_q[e] <= load_data[e];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Busy sides and free entries
  // ---------------------------------------------------------------------------
  always_comb begin
    held_sched_side_busy   = '0;
    held_sched_side_stored = '0;
    held_sched_free        = '0;
    for (int e = 0; e < Entries; e++) begin
      if (entry_valid_q[e]) held_sched_side_busy[entry_q[e].side] = 1'b1;
      if (entry_valid_q[e] && (drainable_q[e] || spillable_q[e])) begin
        held_sched_side_stored[entry_q[e].side] = 1'b1;
      end
      held_sched_free = held_sched_free + (EntryW + 1)'(!valid_next[e]);
    end
  end

  // ---------------------------------------------------------------------------
  // Overflow inserts in flight
  // ---------------------------------------------------------------------------
  // An entry sent to the overflow store has landed there once its result
  // returns, two cycles after the take.
  logic       [1:0] spill_history_q;
  book_side_t [1:0] spill_side_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spill_history_q <= '0;
    end else begin
      spill_history_q <= {spill_history_q[0], sched_held_spill_take && spill_found};
    end
  end

  always_ff @(posedge clk) begin
    spill_side_q[0] <= held_sched_spill_side;
    spill_side_q[1] <= spill_side_q[0];
  end

  always_comb begin
    held_slide_ovf_pending = '0;
    if (spill_found) held_slide_ovf_pending[held_sched_spill_side] = 1'b1;
    for (int k = 0; k < 2; k++) begin
      if (spill_history_q[k]) held_slide_ovf_pending[spill_side_q[k]] = 1'b1;
    end
  end

endmodule
