// =============================================================================
// levelpipe_model.sv : level pipeline reference model
// =============================================================================

package levelpipe_model_pkg;
  import sdw_pkg::*;

  typedef struct {
    longint unsigned qty;
    int unsigned     count;
  } model_level_t;

  // Map keys are stored with the sign bit flipped, so the map walks them in
  // signed order whatever order the simulator gives its index type.
  typedef bit [63:0] key_index_t;

  function automatic key_index_t key_index(longint key);
    return key_index_t'(key) ^ 64'h8000_0000_0000_0000;
  endfunction

  function automatic longint index_key(key_index_t index);
    return longint'(index ^ 64'h8000_0000_0000_0000);
  endfunction

  class levelpipe_model;
    model_level_t levels    [NumBookSides][key_index_t];
    bit           has_anchor[NumBookSides];
    longint       anchor    [NumBookSides];
    bit           stale     [NumBooks];

    function void reset();
      for (int s = 0; s < NumBookSides; s++) begin
        levels[s].delete();
        has_anchor[s] = 0;
      end
      for (int b = 0; b < NumBooks; b++) stale[b] = 0;
    endfunction

    function int side_index(int book, int side);
      return book * 2 + side;
    endfunction

    static function longint key_value(key_t key);
      return longint'($signed(key));
    endfunction

    function int level_total(int bs);
      return levels[bs].num();
    endfunction

    function side_top_t top(int bs);
      side_top_t  result;
      key_index_t index;
      result = '0;
      if (levels[bs].first(index)) begin
        result.valid       = 1'b1;
        result.level.key   = key_t'(index_key(index));
        result.level.qty   = qty_t'(levels[bs][index].qty);
        result.level.count = count_t'(levels[bs][index].count);
      end
      return result;
    endfunction

    // The first n levels of a side in price order, wherever they are stored.
    // The ladder must hold exactly these once its refills have settled.
    function void best_levels(int bs, int n, ref level_t list[$]);
      key_index_t index;
      level_t     level;
      list.delete();
      if (levels[bs].first(index) == 0) return;
      do begin
        level.key   = key_t'(index_key(index));
        level.qty   = qty_t'(levels[bs][index].qty);
        level.count = count_t'(levels[bs][index].count);
        list.push_back(level);
      end while ((list.size() < n) && (levels[bs].next(index) != 0));
    endfunction

    // One event in acceptance order; returns the expected done bundle
    function event_done_t apply(level_event_t event_in);
      event_done_t  done;
      int           book;
      int           bs;
      level_change_t change [2];
      done         = '0;
      done.ev      = event_in.ev;
      done.side    = event_in.side;
      book         = int'(event_in.ev.book);
      bs           = side_index(book, int'(event_in.side));
      change[0]    = event_in.change0;
      change[1]    = event_in.change1;

      if (event_in.ev.event_type == EvClear) begin
        levels[2*book].delete();
        levels[2*book+1].delete();
        has_anchor[2*book]   = 0;
        has_anchor[2*book+1] = 0;
        stale[book]          = 0;
      end else if (event_in.ev.drop) begin
        // dropped upstream, passes as it is
      end else if (stale[book]) begin
        done.ev.drop  = 1'b1;
        done.ev.stale = 1'b1;
        done.ev.error = ErrNone;
      end else begin
        for (int c = 0; c < 2; c++) begin
          if (change[c].valid) begin
            longint          key;
            model_level_t    level;
            longint unsigned sum;
            longint          delta;
            int              count;
            key   = key_value(change[c].key);
            level = '{qty: 0, count: 0};
            if (levels[bs].exists(key_index(key))) level = levels[bs][key_index(key)];
            delta = longint'($signed(change[c].dqty));
            sum   = level.qty + longint'(delta);
            if (delta >= 0 && sum > 64'hFFFF_FFFF) begin
              done.ev.stale = 1'b1;
              done.ev.error = ErrQtyOvf;
              stale[book]   = 1;
            end
            count = int'(level.count) + ((change[c].dcount == 2'b01) ? 1 :
                                         (change[c].dcount == 2'b11) ? -1 : 0);
            level.qty   = sum & 64'hFFFF_FFFF;
            level.count = count;
            if (count == 0) begin
              levels[bs].delete(key_index(key));
            end else begin
              if (!levels[bs].exists(key_index(key)) && !has_anchor[bs]) begin
                has_anchor[bs] = 1;
                anchor[bs]     = ((key >>> LeafBitW) <<< LeafBitW) - AnchorOffset;
              end
              levels[bs][key_index(key)] = level;
            end
            if (c == 0) begin
              done.change0 = '{valid: 1'b1, key: change[c].key, qty: qty_t'(level.qty),
                               count: count_t'(count)};
            end else begin
              done.change1 = '{valid: 1'b1, key: change[c].key, qty: qty_t'(level.qty),
                               count: count_t'(count)};
            end
          end
        end
        if (levels[bs].num() == 0) has_anchor[bs] = 0;
      end

      done.bid_top = top(2*book);
      done.ask_top = top(2*book+1);
      return done;
    endfunction
  endclass

endpackage
