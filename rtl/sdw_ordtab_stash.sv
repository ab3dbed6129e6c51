// =============================================================================
// sdw_ordtab_stash.sv : order table overflow stash in flops
// =============================================================================

module sdw_ordtab_stash
  import sdw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input epoch_t [NumBooks-1:0] ingress_ordtab_epochs,
    input logic   [NumBooks-1:0] ordtab_stash_stale_books,

    // Lookup, compared in S+1 and returned in S+2
    input  logic                      lookup_valid_s1,
    input  book_t                     lookup_book_s1,
    input  epoch_t                    lookup_epoch_s1,
    input  order_id_t                 lookup_order_id_s1,
    output logic                      stash_hit_s2,
    output logic      [StashIdxW-1:0] stash_hit_index_s2,
    output ord_way_t                  stash_hit_entry_s2,
    output logic                      stash_free_any_s2,
    output logic      [StashIdxW-1:0] stash_free_index_s2,

    // Update at the end of S+2
    input logic                     update_valid_s2,
    input logic     [StashIdxW-1:0] update_index_s2,
    input ord_way_t                 update_entry_s2,
    input logic                     clear_valid_s2,
    input book_t                    clear_book_s2,

    output logic [StashIdxW:0] ordtab_regs_stash_count,
    output logic [StashIdxW:0] ordtab_regs_stash_high
);

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------
  logic     [StashEntries-1:0] entry_valid_q;
  ord_way_t [StashEntries-1:0] entry_data_q;
  ord_way_t [StashEntries-1:0] entry_q;
  logic     [StashEntries-1:0] entry_live;

  always_comb begin
    for (int i = 0; i < StashEntries; i++) begin
      entry_q[i] = entry_data_q[i];
      entry_q[i].valid = entry_valid_q[i];
      entry_live[i]    = entry_valid_q[i]
          && (entry_q[i].epoch == ingress_ordtab_epochs[entry_q[i].book])
          && !ordtab_stash_stale_books[entry_q[i].book];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q <= '0;
    end else begin
      for (int i = 0; i < StashEntries; i++) begin
        if (update_valid_s2 && (update_index_s2 == StashIdxW'(i))) begin
          entry_valid_q[i] <= update_entry_s2.valid;
        end else if (clear_valid_s2 && (entry_q[i].book == clear_book_s2)) begin
          entry_valid_q[i] <= 1'b0;
        end
      end
    end
  end

  // Payload has no reset because the valid bit guards it
  always_ff @(posedge clk) begin
    for (int i = 0; i < StashEntries; i++) begin
      if (update_valid_s2 && (update_index_s2 == StashIdxW'(i))) begin
        entry_data_q[i] <= update_entry_s2;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lookup compare
  // ---------------------------------------------------------------------------
  logic     [StashEntries-1:0] hit_mask_s1;
  logic                        free_any_s1;
  logic     [   StashIdxW-1:0] free_index_s1;
  logic     [   StashIdxW-1:0] hit_index_s1;
  ord_way_t                    hit_entry_s1;

  always_comb begin
    for (int i = 0; i < StashEntries; i++) begin
      hit_mask_s1[i] = entry_q[i].valid
          && (entry_q[i].book == lookup_book_s1)
          && (entry_q[i].epoch == lookup_epoch_s1)
          && (entry_q[i].order_id == lookup_order_id_s1);
    end
  end

  // An order ID is live at most once, so the hit mask is one-hot or zero
  always_comb begin
    hit_index_s1 = '0;
    hit_entry_s1 = '0;
    for (int i = 0; i < StashEntries; i++) begin
      if (hit_mask_s1[i]) begin
        hit_index_s1 = StashIdxW'(i);
        hit_entry_s1 = hit_entry_s1 | entry_q[i];
      end
    end
  end

  always_comb begin
    free_any_s1   = 1'b0;
    free_index_s1 = '0;
    for (int i = StashEntries - 1; i >= 0; i--) begin
      if (!entry_live[i]) begin
        free_any_s1   = 1'b1;
        free_index_s1 = StashIdxW'(i);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // S+2 registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stash_hit_s2 <= 1'b0;
    end else if (lookup_valid_s1) begin
      stash_hit_s2 <= |hit_mask_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_valid_s1) begin
      stash_hit_index_s2  <= hit_index_s1;
      stash_hit_entry_s2  <= hit_entry_s1;
      stash_free_any_s2   <= free_any_s1;
      stash_free_index_s2 <= free_index_s1;
    end
  end

  // ---------------------------------------------------------------------------
  // Live count and high water
  // ---------------------------------------------------------------------------
  logic [StashIdxW:0] live_count;

  always_comb begin
    live_count = '0;
    for (int i = 0; i < StashEntries; i++) begin
      live_count = live_count + (StashIdxW + 1)'(entry_live[i]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ordtab_regs_stash_count <= '0;
    end else if (live_count != ordtab_regs_stash_count) begin
      ordtab_regs_stash_count <= live_count;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ordtab_regs_stash_high <= '0;
    end else if (live_count > ordtab_regs_stash_high) begin
      ordtab_regs_stash_high <= live_count;
    end
  end

endmodule
