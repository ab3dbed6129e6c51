// =============================================================================
// sdw_ordtab.sv : order table, lookup and placement pipeline
// =============================================================================

module sdw_ordtab
  import sdw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                  ingress_ordtab_valid_s0,
    input event_t                ingress_ordtab_event_s0,
    input epoch_t [NumBooks-1:0] ingress_ordtab_epochs,
    input logic   [NumBooks-1:0] ingress_ordtab_stale_books,

    output logic       ordtab_ingress_init_done,
    output stale_req_t ordtab_ingress_stale,

    output logic         ordtab_sched_sel_valid_s2,
    output book_t        ordtab_sched_sel_book_s2,
    output logic         ordtab_sched_valid_s3,
    output level_event_t ordtab_sched_event_s3,

    output logic [NumBooks-1:0] ordtab_ingress_clear_block,

    output logic [StashIdxW:0] ordtab_regs_stash_count,
    output logic [StashIdxW:0] ordtab_regs_stash_high,
    output logic [       15:0] ordtab_regs_scrub_passes
);

  localparam int unsigned NumHalves = 2;
  localparam int unsigned NumCands = NumHalves * OrdWays + 1;
  localparam int unsigned StashCand = NumHalves * OrdWays;
  localparam int unsigned LiveCountW = OrdWayW + 1;

  localparam logic [1:0] CountUp = 2'b01;
  localparam logic [1:0] CountSame = 2'b00;
  localparam logic [1:0] CountDown = 2'b11;

  function automatic logic uses_table(input event_type_e event_type, input logic drop);
    return !drop && ((event_type == EvAdd) || (event_type == EvModify)
        || (event_type == EvDelete) || (event_type == EvExecute));
  endfunction

  // ---------------------------------------------------------------------------
  // Initialization
  // ---------------------------------------------------------------------------
  logic     init_done_q;
  ord_set_t init_set_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_set_q  <= '0;
      init_done_q <= 1'b0;
    end else if (!init_done_q) begin
      init_set_q <= init_set_q + ord_set_t'(1);
      if (init_set_q == ord_set_t'(OrdSetsPerHalf - 1)) begin
        init_done_q <= 1'b1;
      end
    end
  end

  assign ordtab_ingress_init_done = init_done_q;

  // ---------------------------------------------------------------------------
  // Stage S: candidate sets
  // ---------------------------------------------------------------------------
  ord_set_t [NumHalves-1:0] set_s0;

  assign set_s0[0] = ord_hash0(ingress_ordtab_event_s0.book, ingress_ordtab_event_s0.order_id);
  assign set_s0[1] = ord_hash1(ingress_ordtab_event_s0.book, ingress_ordtab_event_s0.order_id);

  logic                     valid_s1;
  event_t                   event_s1;
  ord_set_t [NumHalves-1:0] set_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else if (ingress_ordtab_valid_s0 || valid_s1) begin
      valid_s1 <= ingress_ordtab_valid_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (ingress_ordtab_valid_s0) begin
      event_s1 <= ingress_ordtab_event_s0;
      set_s1   <= set_s0;
    end
  end

  // ---------------------------------------------------------------------------
  // Write buffer
  // ---------------------------------------------------------------------------
  // A set write waits one cycle in the buffer so that it lands in the even
  // cycle, clear of the odd-cycle reads of the next event.
  logic          wbuf_valid_q;
  logic          wbuf_due_q;
  logic          wbuf_half_q;
  ord_set_t      wbuf_set_q;
  ord_set_data_t wbuf_data_q;

  logic          write_load_s2;
  logic          write_half_s2;
  ord_set_t      write_set_s2;
  ord_set_data_t write_data_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wbuf_valid_q <= 1'b0;
      wbuf_due_q   <= 1'b0;
    end else if (write_load_s2) begin
      wbuf_valid_q <= 1'b1;
      wbuf_due_q   <= 1'b0;
    end else if (wbuf_valid_q && wbuf_due_q) begin
      wbuf_valid_q <= 1'b0;
      wbuf_due_q   <= 1'b0;
    end else if (wbuf_valid_q) begin
      wbuf_due_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (write_load_s2) begin
      wbuf_half_q <= write_half_s2;
      wbuf_set_q  <= write_set_s2;
      wbuf_data_q <= write_data_s2;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage S+1: RAM access
  // ---------------------------------------------------------------------------
  logic                                          lookup_s1;
  logic          [NumHalves-1:0]                 event_read;
  logic          [NumHalves-1:0]                 event_write;
  logic          [NumHalves-1:0]                 event_busy;
  logic          [NumHalves-1:0]                 ram_read;
  logic          [NumHalves-1:0]                 ram_write;
  logic          [NumHalves-1:0]                 ram_en;
  ord_set_t      [NumHalves-1:0]                 ram_addr;
  logic          [NumHalves-1:0][OrdSetBits-1:0] ram_wdata;
  logic          [NumHalves-1:0][OrdSetBits-1:0] ram_rdata;

  logic          [NumHalves-1:0]                 scrub_read;
  logic          [NumHalves-1:0]                 scrub_write;
  ord_set_t      [NumHalves-1:0]                 scrub_set;
  ord_set_data_t [NumHalves-1:0]                 scrub_wdata;

  assign lookup_s1 = valid_s1 && uses_table(event_s1.event_type, event_s1.drop);

  // Events first, the scrubber in the cycles they leave
  always_comb begin
    for (int h = 0; h < NumHalves; h++) begin
      event_read[h]  = lookup_s1;
      event_write[h] = wbuf_valid_q && wbuf_due_q && (wbuf_half_q == 1'(h));
      event_busy[h]  = !init_done_q || event_read[h] || event_write[h];
      ram_read[h]    = event_read[h] || scrub_read[h];
      ram_write[h]   = !init_done_q || event_write[h] || scrub_write[h];
      ram_en[h]      = ram_read[h] || ram_write[h];
      if (!init_done_q) begin
        ram_addr[h] = init_set_q;
      end else if (event_write[h]) begin
        ram_addr[h] = wbuf_set_q;
      end else if (event_read[h]) begin
        ram_addr[h] = set_s1[h];
      end else begin
        ram_addr[h] = scrub_set[h];
      end
      if (!init_done_q) begin
        ram_wdata[h] = '0;
      end else if (event_write[h]) begin
        ram_wdata[h] = OrdSetBits'(wbuf_data_q);
      end else begin
        ram_wdata[h] = OrdSetBits'(scrub_wdata[h]);
      end
    end
  end

  for (genvar h = 0; h < NumHalves; h++) begin : g_half
    sdw_ram_1rw #(
        .DEPTH(OrdSetsPerHalf),
        .WIDTH(OrdSetBits)
    ) u_ram (
        .clk  (clk),
        .en   (ram_en[h]),
        .we   (ram_write[h]),
        .addr (ram_addr[h]),
        .wdata(ram_wdata[h]),
        .rdata(ram_rdata[h])
    );
  end

  // ---------------------------------------------------------------------------
  // Epoch scrubber
  // ---------------------------------------------------------------------------
  // Scrub writes are not forwarded. They clear only ways that are already
  // dead, and a dead way cannot come back to life while the pass that holds
  // the write is open, because the clear that would reissue its epoch waits
  // for that pass. A lookup that reads the set before or after the scrub write
  // therefore finds the same live ways.
  sdw_ordtab_scrub u_scrub (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .ordtab_scrub_init_done    (init_done_q),
      .ingress_ordtab_epochs     (ingress_ordtab_epochs),
      .ordtab_scrub_busy         (event_busy),
      .ordtab_scrub_event_write  (event_write),
      .ordtab_scrub_event_set    (wbuf_set_q),
      .ordtab_scrub_rdata        (ram_rdata),
      .scrub_ordtab_read         (scrub_read),
      .scrub_ordtab_write        (scrub_write),
      .scrub_ordtab_set          (scrub_set),
      .scrub_ordtab_wdata        (scrub_wdata),
      .ordtab_ingress_clear_block(ordtab_ingress_clear_block),
      .ordtab_regs_scrub_passes  (ordtab_regs_scrub_passes)
  );

  // Forward select for the buffered write, still pending in S+2
  logic [NumHalves-1:0] forward_s1;

  always_comb begin
    for (int h = 0; h < NumHalves; h++) begin
      forward_s1[h] = wbuf_valid_q && (wbuf_half_q == 1'(h)) && (wbuf_set_q == set_s1[h]);
    end
  end

  // ---------------------------------------------------------------------------
  // Stale books
  // ---------------------------------------------------------------------------
  // Ways and stash entries of a stale book count as free, like those of an
  // old epoch, so that late writes of a stale book cannot crowd other books.
  // Ways and stash take the flags of S+1 so that both see one view.
  logic [NumBooks-1:0] book_stale_q;
  logic [NumBooks-1:0] book_stale;
  logic [NumBooks-1:0] book_stale_s2;
  // The table's own flag of the event's book. Ingress hears of a table error
  // only after the next event has started, so that event may come here
  // dropped for its sequence or type and is turned into a stale drop.
  logic                own_stale_s2;

  assign book_stale = book_stale_q | ingress_ordtab_stale_books;

  // ---------------------------------------------------------------------------
  // Stage S+1: new-price keys and quantity terms
  // ---------------------------------------------------------------------------
  logic                       valid_s2;
  event_t                     event_s2;
  ord_set_t   [NumHalves-1:0] set_s2;
  logic       [NumHalves-1:0] forward_s2;
  key_t       [          1:0] new_key_s2;
  delta_qty_t                 new_qty_neg_s2;
  logic                       new_qty_zero_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else if (valid_s1 || valid_s2) begin
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      event_s2        <= event_s1;
      set_s2          <= set_s1;
      forward_s2      <= forward_s1;
      new_key_s2[0]   <= price_to_key(SideBid, event_s1.price);
      new_key_s2[1]   <= price_to_key(SideAsk, event_s1.price);
      new_qty_neg_s2  <= -delta_qty_t'(event_s1.qty);
      new_qty_zero_s2 <= (event_s1.qty == '0);
      book_stale_s2   <= book_stale;
      own_stale_s2    <= book_stale_q[event_s1.book];
    end
  end

  logic lookup_s2;

  assign lookup_s2 = valid_s2 && uses_table(event_s2.event_type, event_s2.drop);

  assign ordtab_sched_sel_valid_s2 = valid_s2;
  assign ordtab_sched_sel_book_s2 = event_s2.book;

  // ---------------------------------------------------------------------------
  // Stage S+1: stash compare
  // ---------------------------------------------------------------------------
  logic                     stash_hit_s2;
  logic     [StashIdxW-1:0] stash_hit_index_s2;
  ord_way_t                 stash_hit_entry_s2;
  logic                     stash_free_any_s2;
  logic     [StashIdxW-1:0] stash_free_index_s2;

  logic                     stash_update_s2;
  logic     [StashIdxW-1:0] stash_index_s2;
  ord_way_t                 stash_entry_s2;
  logic                     stash_clear_s2;

  sdw_ordtab_stash u_stash (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .ingress_ordtab_epochs   (ingress_ordtab_epochs),
      .ordtab_stash_stale_books(book_stale),
      .lookup_valid_s1         (lookup_s1),
      .lookup_book_s1          (event_s1.book),
      .lookup_epoch_s1         (event_s1.epoch),
      .lookup_order_id_s1      (event_s1.order_id),
      .stash_hit_s2            (stash_hit_s2),
      .stash_hit_index_s2      (stash_hit_index_s2),
      .stash_hit_entry_s2      (stash_hit_entry_s2),
      .stash_free_any_s2       (stash_free_any_s2),
      .stash_free_index_s2     (stash_free_index_s2),
      .update_valid_s2         (stash_update_s2),
      .update_index_s2         (stash_index_s2),
      .update_entry_s2         (stash_entry_s2),
      .clear_valid_s2          (stash_clear_s2),
      .clear_book_s2           (event_s2.book),
      .ordtab_regs_stash_count (ordtab_regs_stash_count),
      .ordtab_regs_stash_high  (ordtab_regs_stash_high)
  );

  // ---------------------------------------------------------------------------
  // Stage S+2: candidates
  // ---------------------------------------------------------------------------
  ord_set_data_t [NumHalves-1:0]              set_data_s2;
  logic          [NumHalves-1:0][OrdWays-1:0] way_live;
  ord_way_t      [ NumCands-1:0]              cand;
  logic          [ NumCands-1:0]              cand_match;
  key_t          [ NumCands-1:0]              cand_key;
  delta_qty_t    [ NumCands-1:0]              cand_qty_neg;
  delta_qty_t    [ NumCands-1:0]              cand_modify_delta;
  delta_qty_t    [ NumCands-1:0]              cand_remain;
  logic          [ NumCands-1:0]              cand_same_price;

  always_comb begin
    for (int h = 0; h < NumHalves; h++) begin
      set_data_s2[h] = forward_s2[h] ? wbuf_data_q : ord_set_data_t'(ram_rdata[h]);
      for (int w = 0; w < OrdWays; w++) begin
        cand[h*OrdWays+w] = set_data_s2[h][w];
        way_live[h][w] = set_data_s2[h][w].valid
            && (set_data_s2[h][w].epoch == ingress_ordtab_epochs[set_data_s2[h][w].book])
            && !book_stale_s2[set_data_s2[h][w].book];
      end
    end
    cand[StashCand] = stash_hit_entry_s2;
  end

  always_comb begin
    for (int c = 0; c < StashCand; c++) begin
      cand_match[c] = cand[c].valid
          && (cand[c].book == event_s2.book)
          && (cand[c].epoch == event_s2.epoch)
          && (cand[c].order_id == event_s2.order_id);
    end
    cand_match[StashCand] = stash_hit_s2;
  end

  // Arithmetic runs on every candidate in parallel with the match
  always_comb begin
    for (int c = 0; c < NumCands; c++) begin
      cand_key[c]          = price_to_key(cand[c].side, cand[c].price);
      cand_qty_neg[c]      = -delta_qty_t'(cand[c].qty);
      cand_modify_delta[c] = delta_qty_t'(event_s2.qty) - delta_qty_t'(cand[c].qty);
      cand_remain[c]       = delta_qty_t'(cand[c].qty) - delta_qty_t'(event_s2.qty);
      cand_same_price[c]   = (cand[c].price == event_s2.price);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage S+2: hit select
  // ---------------------------------------------------------------------------
  logic                     found;
  logic                     hit_in_stash;
  logic                     hit_half;
  logic       [OrdWayW-1:0] hit_way;
  ord_way_t                 hit_entry;
  key_t                     hit_key;
  delta_qty_t               hit_qty_neg;
  delta_qty_t               hit_modify_delta;
  delta_qty_t               hit_remain;
  logic                     hit_same_price;

  always_comb begin
    hit_half         = 1'b0;
    hit_way          = '0;
    hit_entry        = '0;
    hit_key          = '0;
    hit_qty_neg      = '0;
    hit_modify_delta = '0;
    hit_remain       = '0;
    hit_same_price   = 1'b0;
    for (int c = 0; c < NumCands; c++) begin
      if (cand_match[c]) begin
        hit_entry        = hit_entry | cand[c];
        hit_key          = hit_key | cand_key[c];
        hit_qty_neg      = hit_qty_neg | cand_qty_neg[c];
        hit_modify_delta = hit_modify_delta | cand_modify_delta[c];
        hit_remain       = hit_remain | cand_remain[c];
        hit_same_price   = hit_same_price | cand_same_price[c];
      end
    end
    for (int c = 0; c < StashCand; c++) begin
      if (cand_match[c]) begin
        hit_half = (c >= OrdWays);
        hit_way  = OrdWayW'(c);
      end
    end
  end

  assign found        = |cand_match;
  assign hit_in_stash = !(|cand_match[StashCand-1:0]);

  // ---------------------------------------------------------------------------
  // Stage S+2: placement
  // ---------------------------------------------------------------------------
  logic [NumHalves-1:0][LiveCountW-1:0] live_count;
  logic [NumHalves-1:0][   OrdWayW-1:0] free_way;
  logic                                 sets_full;
  logic                                 place_half;

  always_comb begin
    for (int h = 0; h < NumHalves; h++) begin
      live_count[h] = '0;
      free_way[h]   = '0;
      for (int w = 0; w < OrdWays; w++) begin
        live_count[h] = live_count[h] + LiveCountW'(way_live[h][w]);
      end
      for (int w = OrdWays - 1; w >= 0; w--) begin
        if (!way_live[h][w]) begin
          free_way[h] = OrdWayW'(w);
        end
      end
    end
  end

  assign sets_full  = (&way_live[0]) && (&way_live[1]);
  assign place_half = (live_count[1] < live_count[0]);

  // ---------------------------------------------------------------------------
  // Stage S+2: resolve
  // ---------------------------------------------------------------------------
  level_event_t                 result_s2;
  error_e                       error_s2;
  logic                         error_raise_s2;
  logic                         stale_clear_s2;
  logic                         table_write_s2;
  logic                         table_in_stash_s2;
  logic                         table_half_s2;
  logic         [  OrdWayW-1:0] table_way_s2;
  logic         [StashIdxW-1:0] table_stash_index_s2;
  ord_way_t                     table_entry_s2;
  ord_way_t                     add_entry;
  ord_way_t                     modify_entry;
  ord_way_t                     execute_entry;

  always_comb begin
    add_entry          = '0;
    add_entry.valid    = 1'b1;
    add_entry.epoch    = event_s2.epoch;
    add_entry.book     = event_s2.book;
    add_entry.side     = event_s2.side;
    add_entry.order_id = event_s2.order_id;
    add_entry.price    = event_s2.price;
    add_entry.qty      = event_s2.qty;

    modify_entry       = hit_entry;
    modify_entry.price = event_s2.price;
    modify_entry.qty   = event_s2.qty;

    execute_entry      = hit_entry;
    execute_entry.qty  = hit_remain[QtyW-1:0];
  end

  always_comb begin
    result_s2            = '0;
    result_s2.ev         = event_s2;
    result_s2.side       = event_s2.side;
    error_s2             = ErrNone;
    stale_clear_s2       = 1'b0;
    stash_clear_s2       = 1'b0;
    table_write_s2       = 1'b0;
    table_in_stash_s2    = hit_in_stash;
    table_half_s2        = hit_half;
    table_way_s2         = hit_way;
    table_stash_index_s2 = stash_hit_index_s2;
    table_entry_s2       = '0;

    if (valid_s2 && !event_s2.drop && (event_s2.event_type == EvClear)) begin
      stale_clear_s2 = 1'b1;
      stash_clear_s2 = 1'b1;
    end else if ((lookup_s2 && book_stale_s2[event_s2.book]) ||
                 (valid_s2 && event_s2.drop && (event_s2.event_type != EvClear) &&
                  own_stale_s2)) begin
      result_s2.ev.drop  = 1'b1;
      result_s2.ev.stale = 1'b1;
      result_s2.ev.error = ErrNone;
    end else if (lookup_s2) begin
      unique case (event_s2.event_type)

        // Add
        EvAdd: begin
          if (found) begin
            error_s2 = ErrDupAdd;
          end else if (new_qty_zero_s2) begin
            error_s2 = ErrZeroQty;
          end else if (sets_full && !stash_free_any_s2) begin
            error_s2 = ErrStashFull;
          end else begin
            result_s2.change0 = '{
                valid: 1'b1,
                key: new_key_s2[event_s2.side],
                dqty: delta_qty_t'(event_s2.qty),
                dcount: CountUp
            };
            table_write_s2 = 1'b1;
            table_in_stash_s2 = sets_full;
            table_half_s2 = place_half;
            table_way_s2 = free_way[place_half];
            table_stash_index_s2 = stash_free_index_s2;
            table_entry_s2 = add_entry;
          end
        end

        // Modify
        EvModify: begin
          if (!found) begin
            error_s2 = ErrUnknown;
          end else if (new_qty_zero_s2) begin
            error_s2       = ErrZeroQty;
            result_s2.side = hit_entry.side;
          end else begin
            result_s2.side = hit_entry.side;
            table_write_s2 = 1'b1;
            table_entry_s2 = modify_entry;
            if (hit_same_price) begin
              result_s2.change0 = '{
                  valid: 1'b1,
                  key: hit_key,
                  dqty: hit_modify_delta,
                  dcount: CountSame
              };
            end else begin
              result_s2.change0 = '{
                  valid: 1'b1,
                  key: hit_key,
                  dqty: hit_qty_neg,
                  dcount: CountDown
              };
              result_s2.change1 = '{
                  valid: 1'b1,
                  key: new_key_s2[hit_entry.side],
                  dqty: delta_qty_t'(event_s2.qty),
                  dcount: CountUp
              };
            end
          end
        end

        // Delete
        EvDelete: begin
          if (!found) begin
            error_s2 = ErrUnknown;
          end else begin
            result_s2.side    = hit_entry.side;
            result_s2.change0 = '{valid: 1'b1, key: hit_key, dqty: hit_qty_neg, dcount: CountDown};
            table_write_s2    = 1'b1;
          end
        end

        // Execute
        default: begin
          if (!found) begin
            error_s2 = ErrUnknown;
          end else if (new_qty_zero_s2) begin
            error_s2       = ErrZeroQty;
            result_s2.side = hit_entry.side;
          end else begin
            result_s2.side = hit_entry.side;
            table_write_s2 = 1'b1;
            if (!hit_remain[DeltaQtyW-1] && (hit_remain != '0)) begin
              result_s2.change0 = '{
                  valid: 1'b1,
                  key: hit_key,
                  dqty: new_qty_neg_s2,
                  dcount: CountSame
              };
              table_entry_s2 = execute_entry;
            end else begin
              result_s2.change0 = '{
                  valid: 1'b1,
                  key: hit_key,
                  dqty: hit_qty_neg,
                  dcount: CountDown
              };
              if (hit_remain[DeltaQtyW-1]) begin
                error_s2 = ErrOverExec;
              end
            end
          end
        end
      endcase
    end

    // Errors
    error_raise_s2 = (error_s2 != ErrNone);
    if (error_raise_s2) begin
      result_s2.ev.error = error_s2;
      result_s2.ev.stale = 1'b1;
      result_s2.ev.drop  = (error_s2 != ErrOverExec);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage S+2: table updates
  // ---------------------------------------------------------------------------
  always_comb begin
    stash_update_s2 = table_write_s2 && table_in_stash_s2;
    stash_index_s2  = table_stash_index_s2;
    stash_entry_s2  = table_entry_s2;

    write_load_s2   = table_write_s2 && !table_in_stash_s2;
    write_half_s2   = table_half_s2;
    write_set_s2    = set_s2[table_half_s2];

    // Ways of a dead epoch are cleared on every set write
    for (int w = 0; w < OrdWays; w++) begin
      if (table_way_s2 == OrdWayW'(w)) begin
        write_data_s2[w] = table_entry_s2;
      end else if (way_live[table_half_s2][w]) begin
        write_data_s2[w] = set_data_s2[table_half_s2][w];
      end else begin
        write_data_s2[w] = '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Per-book stale flags
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      book_stale_q <= '0;
    end else if (error_raise_s2) begin
      book_stale_q[event_s2.book] <= 1'b1;
    end else if (stale_clear_s2) begin
      book_stale_q[event_s2.book] <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage S+3 outputs
  // ---------------------------------------------------------------------------
  logic   stale_valid_q;
  book_t  stale_book_q;
  epoch_t stale_epoch_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ordtab_sched_valid_s3 <= 1'b0;
      stale_valid_q         <= 1'b0;
    end else begin
      if (valid_s2 || ordtab_sched_valid_s3) begin
        ordtab_sched_valid_s3 <= valid_s2;
      end
      if (error_raise_s2 || stale_valid_q) begin
        stale_valid_q <= error_raise_s2;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      ordtab_sched_event_s3 <= result_s2;
      stale_book_q          <= event_s2.book;
      stale_epoch_q         <= event_s2.epoch;
    end
  end

  assign ordtab_ingress_stale = '{
          valid: stale_valid_q,
          book: stale_book_q,
          epoch: stale_epoch_q
      };

endmodule
