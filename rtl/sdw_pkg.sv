// =============================================================================
// sdw_pkg.sv : shared widths, encodings and records
// =============================================================================

package sdw_pkg;

  // Shared sizes and widths are declared for every unit, so a build of one
  // unit leaves some unused
  /* verilator lint_off UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
`ifdef SDW_REDUCED
  // Reduced size
  localparam int unsigned NumBooks       = 2;
  localparam int unsigned LadderVisible  = 8;
  localparam int unsigned WindowKeys     = 1024;
  localparam int unsigned OrdSetsPerHalf = 512;
  localparam int unsigned StashEntries   = 4;
  localparam int unsigned OvfEntries     = 32;
`else
  localparam int unsigned NumBooks       = 16;
  localparam int unsigned LadderVisible  = 32;
  localparam int unsigned WindowKeys     = 4096;
  localparam int unsigned OrdSetsPerHalf = 8192;
  localparam int unsigned StashEntries   = 16;
  localparam int unsigned OvfEntries     = 256;
`endif

  localparam int unsigned BookW          = $clog2(NumBooks);
  localparam int unsigned NumBookSides   = 2 * NumBooks;
  localparam int unsigned BookSideW      = BookW + 1;

  localparam int unsigned LadderReserve  = 2;
  localparam int unsigned LadderDepth    = LadderVisible + LadderReserve;
  localparam int unsigned LadderCountW   = $clog2(LadderDepth + 1);

  localparam int unsigned SlotW          = $clog2(WindowKeys);
  localparam int unsigned LeafBits       = 64;
  localparam int unsigned LeafBitW       = $clog2(LeafBits);
  localparam int unsigned LeafWords      = WindowKeys / LeafBits;
  localparam int unsigned LeafWordW      = SlotW - LeafBitW;
  localparam int unsigned LevelBanks     = 2;
  localparam int unsigned GuardLow       = 256;
  localparam int unsigned GuardHigh      = 511;
  localparam int unsigned AnchorOffset   = 320;
  localparam int unsigned AnchorStep     = 64;

  localparam int unsigned OrdSetW        = $clog2(OrdSetsPerHalf);
  localparam int unsigned OrdWays        = 4;
  localparam int unsigned OrdWayW        = $clog2(OrdWays);
  localparam int unsigned StashIdxW      = $clog2(StashEntries);

  // ---------------------------------------------------------------------------
  // Field widths
  // ---------------------------------------------------------------------------
  localparam int unsigned PriceW     = 32;
  localparam int unsigned KeyW       = 33;
  // Keys run from -2^31 to 2^31 and anchors from -2^31 - 320 to 2^31 - 320,
  // so a key less an anchor reaches 2^32 + 320 and needs one bit more than a key
  localparam int unsigned OffsetW    = KeyW + 1;
  localparam int unsigned QtyW       = 32;
  localparam int unsigned DeltaQtyW  = 33;
  localparam int unsigned CountW     = 16;
  localparam int unsigned SeqW       = 32;
  localparam int unsigned StampW     = 64;
  localparam int unsigned OrderIdW   = 64;
  localparam int unsigned EpochW     = 4;
  localparam int unsigned BookFieldW = 4;
  localparam int unsigned BeatW      = 256;

  localparam int unsigned ApbAddrW   = 12;
  localparam int unsigned ApbDataW   = 32;

  typedef logic [BookW-1:0]      book_t;
  typedef logic [BookFieldW-1:0] book_field_t;
  typedef logic [BookSideW-1:0]  book_side_t;
  typedef logic [PriceW-1:0]     price_t;
  typedef logic [KeyW-1:0]       key_t;
  typedef logic [OffsetW-1:0]    offset_t;
  typedef logic [QtyW-1:0]       qty_t;
  typedef logic [DeltaQtyW-1:0]  delta_qty_t;
  typedef logic [CountW-1:0]     count_t;
  typedef logic [SeqW-1:0]       seq_t;
  typedef logic [StampW-1:0]     stamp_t;
  typedef logic [OrderIdW-1:0]   order_id_t;
  typedef logic [EpochW-1:0]     epoch_t;
  typedef logic [SlotW-1:0]      slot_t;
  typedef logic [LeafWordW-1:0]  leaf_word_t;
  typedef logic [LeafBitW-1:0]   leaf_bit_t;
  typedef logic [LeafBits-1:0]   leaf_bits_t;
  typedef logic [LeafWords-1:0]  summary_t;
  typedef logic [OrdSetW-1:0]    ord_set_t;
  typedef logic [LadderCountW-1:0] ladder_count_t;
  typedef logic [LevelBanks-1:0] bank_mask_t;

  // ---------------------------------------------------------------------------
  // Encodings
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    EvNone    = 3'd0,
    EvAdd     = 3'd1,
    EvModify  = 3'd2,
    EvDelete  = 3'd3,
    EvExecute = 3'd4,
    EvClear   = 3'd5,
    EvRsvd6   = 3'd6,
    EvRsvd7   = 3'd7
  } event_type_e;

  typedef enum logic {
    SideBid = 1'b0,
    SideAsk = 1'b1
  } side_e;

  typedef enum logic [2:0] {
    RecNone      = 3'd0,
    RecTop       = 3'd1,
    RecDelta     = 3'd2,
    RecSnapBegin = 3'd3,
    RecSnapLevel = 3'd4,
    RecSnapEnd   = 3'd5
  } record_kind_e;

  // Error classes, also the bit positions of ERR_STATUS
  typedef enum logic [3:0] {
    ErrNone      = 4'd0,
    ErrSeqGap    = 4'd1,
    ErrType      = 4'd2,
    ErrDupAdd    = 4'd3,
    ErrUnknown   = 4'd4,
    ErrZeroQty   = 4'd5,
    ErrOverExec  = 4'd6,
    ErrStashFull = 4'd7,
    ErrOvfFull   = 4'd8,
    ErrQtyOvf    = 4'd9,
    ErrWindow    = 4'd10,
    ErrSnapBusy  = 4'd11
  } error_e;

  localparam int unsigned NumErrors = 12;

  // ---------------------------------------------------------------------------
  // Input beat
  // ---------------------------------------------------------------------------
  typedef struct packed {
    stamp_t      timestamp;   // [255:192]
    seq_t        seq_num;    // [191:160]
    qty_t        quantity;    // [159:128]
    price_t      price;       // [127:96]
    order_id_t   order_id;    // [95:32]
    logic [7:0]  reserved;    // [31:24]
    logic [7:0]  side;        // [23:16], bit 16 used
    logic [7:0]  book;        // [15:8], bits 11:8 used
    logic [7:0]  event_type;  // [7:0], bits 2:0 used
  } in_beat_t;

  // ---------------------------------------------------------------------------
  // Output beats
  // ---------------------------------------------------------------------------
  typedef struct packed {
    qty_t          ask_qty;       // [255:224]
    price_t        ask_price;     // [223:192]
    qty_t          bid_qty;       // [191:160]
    price_t        bid_price;     // [159:128]
    stamp_t        timestamp;     // [127:64]
    seq_t          seq_num;      // [63:32]
    count_t        best_count;    // [31:16]
    logic          ask_valid;     // [15]
    logic          bid_valid;     // [14]
    logic          rejected;      // [13]
    logic          crossed;       // [12]
    logic          stale;         // [11]
    book_field_t   book;          // [10:7]
    logic          side;          // [6]
    event_type_e   event_type;    // [5:3]
    record_kind_e  kind;          // [2:0]
  } top_record_t;

  typedef struct packed {
    logic [15:0]  reserved;
    count_t       count;
    qty_t         qty;
    price_t       price;
  } delta_level_t;

  typedef struct packed {
    delta_level_t  level1;        // [255:160]
    delta_level_t  level0;        // [159:64]
    seq_t          seq_num;      // [63:32]
    logic [21:0]   reserved;      // [31:10]
    book_field_t   book;          // [9:6]
    logic          side;          // [5]
    logic [1:0]    num_levels;    // [4:3]
    record_kind_e  kind;          // [2:0]
  } delta_record_t;

  typedef struct packed {
    logic [143:0]  reserved;      // [255:112]
    logic [15:0]   index;         // [111:96]
    qty_t          qty;           // [95:64]
    price_t        price;         // [63:32]
    count_t        count;         // [31:16]
    logic [4:0]    reserved_low;  // [15:11]
    book_field_t   book;          // [10:7]
    logic          side;          // [6]
    logic [2:0]    reserved_kind; // [5:3]
    record_kind_e  kind;          // [2:0]
  } snap_level_record_t;

  typedef struct packed {
    logic [127:0]  reserved;      // [255:128]
    logic [15:0]   ask_levels;    // [127:112]
    logic [15:0]   bid_levels;    // [111:96]
    logic [31:0]   reserved_mid;  // [95:64]
    seq_t          seq_num;      // [63:32]
    logic [20:0]   reserved_low;  // [31:11]
    book_field_t   book;          // [10:7]
    logic [3:0]    reserved_kind; // [6:3]
    record_kind_e  kind;          // [2:0]
  } snap_mark_record_t;

  // ---------------------------------------------------------------------------
  // Order table way
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic       valid;
    epoch_t     epoch;
    book_t      book;
    logic       side;
    order_id_t  order_id;
    price_t     price;
    qty_t       qty;
  } ord_way_t;

  localparam int unsigned OrdWayBits = $bits(ord_way_t);

  typedef ord_way_t [OrdWays-1:0] ord_set_data_t;

  localparam int unsigned OrdSetBits = $bits(ord_set_data_t);

  // ---------------------------------------------------------------------------
  // Event as it travels the pipeline
  // ---------------------------------------------------------------------------
  typedef struct packed {
    event_type_e  event_type;
    logic         type_valid;
    book_t        book;
    logic         side;
    order_id_t    order_id;
    price_t       price;
    qty_t         qty;
    seq_t         seq_num;
    stamp_t       timestamp;
    epoch_t       epoch;
    logic         drop;       // not applied; record only
    logic         stale;      // book stale after this event
    error_e       error;      // error raised by this event
  } event_t;

  // One level change: signed quantity and count deltas at one key
  typedef struct packed {
    logic        valid;
    key_t        key;
    delta_qty_t  dqty;
    logic [1:0]  dcount;      // +1, 0 or -1, two's complement
  } level_change_t;

  // Resolved event from the order table to the level pipeline
  typedef struct packed {
    event_t         ev;
    logic           side;     // side of the order (from the table for non-adds)
    level_change_t  change0;  // removal part of a modify, or the only change
    level_change_t  change1;  // insertion part of a price-changing modify
  } level_event_t;

  // ---------------------------------------------------------------------------
  // Ladder
  // ---------------------------------------------------------------------------
  typedef struct packed {
    key_t    key;
    qty_t    qty;
    count_t  count;
  } level_t;

  localparam int unsigned LevelBits = $bits(level_t);

  // Top of one side as seen by the record
  typedef struct packed {
    logic    valid;
    level_t  level;
  } side_top_t;

  typedef enum logic [1:0] {
    LadNone   = 2'd0,
    LadEvent  = 2'd1,
    LadAppend = 2'd2,
    LadClear  = 2'd3
  } ladder_op_kind_e;

  // Result of one change in the ladder pass
  typedef struct packed {
    logic    valid;
    logic    in_ladder;  // applied to the ladder; store write needs no read
    logic    created;
    logic    emptied;
    logic    qty_wrap;   // quantity passed 2^32 - 1
    qty_t    qty;        // level after the change, when in_ladder
    count_t  count;
  } ladder_change_result_t;


  // Refill result carried by an append pass
  typedef struct packed {
    key_t        search_key;  // horizon the search started from
    logic [1:0]  num_levels;  // 0 to 2 levels found after search_key
    logic        exhausted;   // no further level after the found ones
    level_t      level0;
    level_t      level1;
  } ladder_append_t;

  typedef struct packed {
    ladder_op_kind_e  kind;
    book_t            book;
    logic             side;
    level_change_t    change0;
    level_change_t    change1;
    ladder_append_t   append;
  } ladder_op_t;

  // Per book-side state exported to the refill engine
  typedef struct packed {
    ladder_count_t  count;        // valid entries, 0 to LadderDepth
    logic           horizon_inf;  // ladder holds every level of the side
    key_t           horizon;      // every level at or better than this is held
  } ladder_status_t;

  typedef struct packed {
    logic                   valid;
    ladder_op_kind_e        kind;
    book_t                  book;
    logic                   side;
    logic                   committed;
    logic                   append_accepted;
    ladder_change_result_t  change0;
    ladder_change_result_t  change1;
    side_top_t              bid_top;
    side_top_t              ask_top;
    ladder_status_t         status;   // of book/side after the pass
  } ladder_result_t;

  // ---------------------------------------------------------------------------
  // Completed event, level pipeline to egress
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic    valid;
    key_t    key;
    qty_t    qty;     // after the event
    count_t  count;   // after the event, 0 when the level is gone
  } level_report_t;

  typedef struct packed {
    event_t         ev;
    logic           side;     // event side
    side_top_t      bid_top;
    side_top_t      ask_top;
    level_report_t  change0;
    level_report_t  change1;
  } event_done_t;

  // Stale request back to ingress, ignored unless the epoch is current
  typedef struct packed {
    logic    valid;
    book_t   book;
    epoch_t  epoch;
  } stale_req_t;

  // Per-record report to the register block
  typedef struct packed {
    logic         valid;
    event_type_e  event_type;
    logic         applied;
    error_e       error;
  } record_report_t;


  // ---------------------------------------------------------------------------
  // Overflow store
  // ---------------------------------------------------------------------------
  localparam int unsigned OvfIdxW     = $clog2(OvfEntries);
  localparam int unsigned OvfLatency  = 2;

  typedef enum logic [2:0] {
    OvfNone   = 3'd0,
    OvfUpdate = 3'd1,   // apply a change, creating or removing the level
    OvfInsert = 3'd2,   // spill a whole level that is not present
    OvfFind   = 3'd3,   // first two levels after a key
    OvfTake   = 3'd4,   // first level after a key, removed
    OvfClear  = 3'd5    // every level of one book
  } ovf_op_kind_e;

  typedef struct packed {
    ovf_op_kind_e   kind;
    book_side_t     book_side;
    key_t           key;        // change key, spill key, or search start (exclusive)
    key_t           limit;      // Find and Take return only keys below this
    delta_qty_t     dqty;
    logic [1:0]     dcount;
    qty_t           qty;        // spilled level
    count_t         count;
  } ovf_op_t;

  typedef struct packed {
    logic        valid;
    ovf_op_kind_e kind;
    book_side_t  book_side;
    logic        found;       // Update: level existed. Find/Take: at least one level
    logic        created;
    logic        emptied;
    logic        qty_wrap;
    logic        full;        // Update or Insert needed a free entry and none was left
    logic [1:0]  num_levels;  // Find: 0 to 2, Take: 0 or 1
    logic        exhausted;   // Find/Take: no level of the side after those returned, below limit
    level_t      level0;      // Update: level after the change. Find/Take: first level
    level_t      level1;      // Find: second level
  } ovf_result_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic key_t price_to_key(input logic side, input price_t price);
    key_t wide;
    wide = {price[PriceW-1], price};
    return side ? wide : (~wide + key_t'(1));
  endfunction

  // The top key bit is implied by the side, so it is not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic price_t key_to_price(input logic side, input key_t key);
    return side ? key[PriceW-1:0] : (~key[PriceW-1:0] + price_t'(1));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic offset_t key_offset(input key_t key, input key_t base);
    return {key[KeyW-1], key} - {base[KeyW-1], base};
  endfunction

  function automatic book_side_t book_side(input book_t book, input logic side);
    return {book, side};
  endfunction

  // Order table candidate sets, one per half
  function automatic ord_set_t fold_id(input order_id_t id);
    ord_set_t folded;
    folded = '0;
    for (int unsigned lsb = 0; lsb < OrderIdW; lsb += OrdSetW) begin
      folded ^= ord_set_t'(id >> lsb);
    end
    return folded;
  endfunction

  function automatic ord_set_t ord_hash0(input book_t book, input order_id_t id);
    return fold_id(id) ^ {book, {(OrdSetW - BookW) {1'b0}}};
  endfunction

  function automatic ord_set_t ord_hash1(input book_t book, input order_id_t id);
    order_id_t mixed;
    book_t     reversed;
    mixed    = id ^ {id[40:0], 23'd0} ^ {17'd0, id[63:17]};
    reversed = {<<{book}};
    return fold_id(mixed) ^ {reversed, {(OrdSetW - BookW) {1'b0}}} ^ ord_set_t'(13'h1a5b);
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
