// =============================================================================
// sdw_deep.sv : level store and occupancy bitmap
// =============================================================================

module sdw_deep
  import sdw_pkg::*;
#(
    parameter int unsigned TagW = 3
) (
    input logic clk,
    input logic rst_n,

    // Store slot A: read in S+4, written in S+5
    input  logic          sched_deep_a_valid_s4,
    input  logic          sched_deep_a_clear_s4,
    input  book_side_t    sched_deep_a_side_s4,
    input  level_change_t sched_deep_a_change_s4,
    input  logic          sched_deep_a_store_s4,
    input  qty_t          sched_deep_a_qty_s4,
    input  count_t        sched_deep_a_count_s4,
    output qty_t          deep_sched_a_qty_s5,
    output count_t        deep_sched_a_count_s5,
    output logic          deep_sched_a_wrap_s5,

    // Store slot B: read in S+5, written in S+6
    input  logic          sched_deep_b_valid_s4,
    input  book_side_t    sched_deep_b_side_s4,
    input  level_change_t sched_deep_b_change_s4,
    input  logic          sched_deep_b_store_s4,
    input  qty_t          sched_deep_b_qty_s4,
    input  count_t        sched_deep_b_count_s4,
    output qty_t          deep_sched_b_qty_s6,
    output count_t        deep_sched_b_count_s6,
    output logic          deep_sched_b_wrap_s6,

    // Summary bitmap
    output summary_t   [NumBookSides-1:0] deep_sched_summary,
    input  logic                          sched_deep_clear_valid,
    input  book_side_t                    sched_deep_clear_side,
    input  summary_t                      sched_deep_clear_mask,

    // Find-next
    input  logic                  sched_deep_find_valid_f0,
    input  logic       [TagW-1:0] sched_deep_find_tag_f0,
    input  book_side_t            sched_deep_find_side_f0,
    input  key_t                  sched_deep_find_key_f0,
    input  key_t                  sched_deep_find_anchor_f0,
    input  logic                  sched_deep_find_first_f0,
    output logic                  deep_sched_find_valid_f3,
    output logic       [TagW-1:0] deep_sched_find_tag_f3,
    output logic       [     2:0] deep_sched_find_num_f3,
    output logic                  deep_sched_find_exhausted_f3,
    output key_t       [     3:0] deep_sched_find_keys_f3,

    // Leaf words of the slide engine, two in an odd cycle
    input  logic             sched_deep_leaf_valid,
    input  book_side_t       sched_deep_leaf_side,
    input  leaf_word_t [1:0] sched_deep_leaf_word,
    output leaf_bits_t [1:0] deep_sched_leaf_bits_r1,

    // Refill level read
    input  logic       sched_deep_read_valid,
    input  book_side_t sched_deep_read_side,
    // Only the slot bits address the store
    /* verilator lint_off UNUSEDSIGNAL */
    input  key_t       sched_deep_read_key,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       sched_deep_read_forward,
    output logic       deep_sched_read_grant,
    output bank_mask_t deep_sched_read_bank_busy,
    output logic       deep_sched_read_valid_r1,
    output book_side_t deep_sched_read_side_r1,
    output qty_t       deep_sched_read_qty_r1,
    output count_t     deep_sched_read_count_r1
);

  localparam int unsigned LevelAddrW = BookSideW + SlotW;
  localparam int unsigned LeafAddrW = BookSideW + LeafWordW;
  localparam int unsigned StoreW = QtyW + CountW;

  typedef logic [LevelAddrW-1:0] level_addr_t;
  typedef logic [LeafAddrW-1:0] leaf_addr_t;

  typedef struct packed {
    qty_t   qty;
    count_t count;
  } store_level_t;

  // ---------------------------------------------------------------------------
  // Summary bitmap
  // ---------------------------------------------------------------------------
  summary_t [NumBookSides-1:0] summary_q;

  assign deep_sched_summary = summary_q;

  // ---------------------------------------------------------------------------
  // RAMs
  // ---------------------------------------------------------------------------
  // The level store is split into two banks by key bit 0, so a refill read of
  // the bank that an event read leaves goes ahead in the same cycle.
  localparam int unsigned BankAddrW = LevelAddrW - 1;

  typedef logic [BankAddrW-1:0] bank_addr_t;

  logic         [LevelBanks-1:0] bank_re;
  bank_addr_t   [LevelBanks-1:0] bank_raddr;
  store_level_t [LevelBanks-1:0] bank_rdata;
  logic         [LevelBanks-1:0] bank_we;
  bank_addr_t                    bank_waddr;

  logic                          level_we;
  level_addr_t                   level_waddr;
  store_level_t                  level_wdata;

  logic                          leaf0_re;
  leaf_addr_t                    leaf0_raddr;
  leaf_bits_t                    leaf0_rdata;
  logic                          leaf1_re;
  leaf_addr_t                    leaf1_raddr;
  leaf_bits_t                    leaf1_rdata;
  logic                          leaf_we;
  leaf_addr_t                    leaf_waddr;
  leaf_bits_t                    leaf_wdata;

  // Write registers
  leaf_addr_t                    ram_leaf_addr_q;
  leaf_bits_t                    ram_leaf_data_q;
  level_addr_t                   ram_level_addr_q;
  store_level_t                  ram_level_data_q;
  logic                          last_valid_q;
  leaf_addr_t                    last_leaf_addr_q;
  leaf_bits_t                    last_leaf_data_q;
  level_addr_t                   last_level_addr_q;
  store_level_t                  last_level_data_q;
  logic                          prior_valid_q;
  leaf_addr_t                    prior_leaf_addr_q;
  leaf_bits_t                    prior_leaf_data_q;
  level_addr_t                   prior_level_addr_q;
  store_level_t                  prior_level_data_q;

  assign bank_waddr = {ram_level_addr_q[LevelAddrW-1:SlotW], ram_level_addr_q[SlotW-1:1]};

  for (genvar bank = 0; bank < LevelBanks; bank++) begin : g_level
    assign bank_we[bank] = last_valid_q && (ram_level_addr_q[0] == bank[0]);

    sdw_ram_1r1w #(
        .DEPTH(NumBookSides * WindowKeys / LevelBanks),
        .WIDTH(StoreW)
    ) u_level (
        .clk  (clk),
        .re   (bank_re[bank]),
        .raddr(bank_raddr[bank]),
        .rdata(bank_rdata[bank]),
        .we   (bank_we[bank]),
        .waddr(bank_waddr),
        .wdata(ram_level_data_q)
    );
  end

  // Two replicas written together give two leaf reads per cycle
  sdw_ram_1r1w #(
      .DEPTH(NumBookSides * LeafWords),
      .WIDTH(LeafBits)
  ) u_leaf0 (
      .clk  (clk),
      .re   (leaf0_re),
      .raddr(leaf0_raddr),
      .rdata(leaf0_rdata),
      .we   (last_valid_q),
      .waddr(ram_leaf_addr_q),
      .wdata(ram_leaf_data_q)
  );

  sdw_ram_1r1w #(
      .DEPTH(NumBookSides * LeafWords),
      .WIDTH(LeafBits)
  ) u_leaf1 (
      .clk  (clk),
      .re   (leaf1_re),
      .raddr(leaf1_raddr),
      .rdata(leaf1_rdata),
      .we   (last_valid_q),
      .waddr(ram_leaf_addr_q),
      .wdata(ram_leaf_data_q)
  );

  // ---------------------------------------------------------------------------
  // Write registers and forwarding
  // ---------------------------------------------------------------------------
  // The RAMs are written from a register one cycle after the update, so the
  // update logic does not drive the 1,024 write pins of the level store. A
  // read therefore misses the last two writes, and both are forwarded from
  // the last and prior registers, the newer first.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid_q  <= 1'b0;
      prior_valid_q <= 1'b0;
    end else begin
      last_valid_q  <= level_we;
      prior_valid_q <= last_valid_q;
    end
  end

  // The RAM copy loads in every cycle, unlike the last write register, so
  // that synthesis does not merge the two and hang the forwarding logic on
  // the macro pins.
  always_ff @(posedge clk) begin
    ram_leaf_addr_q  <= leaf_waddr;
    ram_leaf_data_q  <= leaf_wdata;
    ram_level_addr_q <= level_waddr;
    ram_level_data_q <= level_wdata;
  end

  always_ff @(posedge clk) begin
    if (level_we) begin
      last_leaf_addr_q  <= leaf_waddr;
      last_leaf_data_q  <= leaf_wdata;
      last_level_addr_q <= level_waddr;
      last_level_data_q <= level_wdata;
    end
    if (last_valid_q) begin
      prior_leaf_addr_q  <= last_leaf_addr_q;
      prior_leaf_data_q  <= last_leaf_data_q;
      prior_level_addr_q <= last_level_addr_q;
      prior_level_data_q <= last_level_data_q;
    end
  end

  function automatic leaf_bits_t forward_leaf(input leaf_addr_t addr, input leaf_bits_t data,
                                              input logic last_valid, input leaf_addr_t last_addr,
                                              input leaf_bits_t last_data);
    return (last_valid && (last_addr == addr)) ? last_data : data;
  endfunction

  function automatic store_level_t forward_level(
      input level_addr_t addr, input store_level_t data, input logic last_valid,
      input level_addr_t last_addr, input store_level_t last_data);
    return (last_valid && (last_addr == addr)) ? last_data : data;
  endfunction

  // ---------------------------------------------------------------------------
  // Slot A request
  // ---------------------------------------------------------------------------
  logic          a_valid_s5;
  logic          a_clear_s5;
  book_side_t    a_side_s5;
  level_change_t a_change_s5;
  logic          a_store_s5;
  store_level_t  a_ladder_s5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid_s5 <= 1'b0;
    end else begin
      a_valid_s5 <= sched_deep_a_valid_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (sched_deep_a_valid_s4) begin
      a_clear_s5  <= sched_deep_a_clear_s4;
      a_side_s5   <= sched_deep_a_side_s4;
      a_change_s5 <= sched_deep_a_change_s4;
      a_store_s5  <= sched_deep_a_store_s4;
      a_ladder_s5 <= '{qty: sched_deep_a_qty_s4, count: sched_deep_a_count_s4};
    end
  end

  // ---------------------------------------------------------------------------
  // Slot B request
  // ---------------------------------------------------------------------------
  logic          b_valid_s5;
  book_side_t    b_side_s5;
  level_change_t b_change_s5;
  logic          b_store_s5;
  store_level_t  b_ladder_s5;
  leaf_addr_t    b_leaf_addr_s5;
  leaf_bits_t    b_leaf_s5;
  leaf_bits_t    b_leaf_s6;

  logic          b_valid_s6;
  book_side_t    b_side_s6;
  level_change_t b_change_s6;
  logic          b_store_s6;
  store_level_t  b_ladder_s6;

  assign b_leaf_addr_s5 = {b_side_s5, b_change_s5.key[SlotW-1:LeafBitW]};
  assign b_leaf_s5 = forward_leaf(
      b_leaf_addr_s5,
      forward_leaf(
          b_leaf_addr_s5, leaf1_rdata, prior_valid_q, prior_leaf_addr_q, prior_leaf_data_q
      ),
      last_valid_q,
      last_leaf_addr_q,
      last_leaf_data_q
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_s5 <= 1'b0;
      b_valid_s6 <= 1'b0;
    end else begin
      b_valid_s5 <= sched_deep_b_valid_s4;
      b_valid_s6 <= b_valid_s5;
    end
  end

  always_ff @(posedge clk) begin
    if (sched_deep_b_valid_s4) begin
      b_side_s5   <= sched_deep_b_side_s4;
      b_change_s5 <= sched_deep_b_change_s4;
      b_store_s5  <= sched_deep_b_store_s4;
      b_ladder_s5 <= '{qty: sched_deep_b_qty_s4, count: sched_deep_b_count_s4};
    end
    if (b_valid_s5) begin
      b_side_s6   <= b_side_s5;
      b_change_s6 <= b_change_s5;
      b_store_s6  <= b_store_s5;
      b_ladder_s6 <= b_ladder_s5;
      b_leaf_s6   <= b_leaf_s5;
    end
  end

  // ---------------------------------------------------------------------------
  // Find-next
  // ---------------------------------------------------------------------------
  logic       find_leaf_read_f1;
  leaf_addr_t find_leaf_addr0_f1;
  leaf_addr_t find_leaf_addr1_f1;
  leaf_addr_t find_leaf_addr0_f2;
  leaf_addr_t find_leaf_addr1_f2;
  leaf_bits_t find_leaf_data0_f2;
  leaf_bits_t find_leaf_data1_f2;

  // A search sees the writes made up to its scan cycle. The write of that
  // cycle reaches the RAMs only after the leaf read, so it is taken from the
  // prior write register.
  always_ff @(posedge clk) begin
    if (find_leaf_read_f1) begin
      find_leaf_addr0_f2 <= find_leaf_addr0_f1;
      find_leaf_addr1_f2 <= find_leaf_addr1_f1;
    end
  end

  assign find_leaf_data0_f2 = forward_leaf(
      find_leaf_addr0_f2, leaf0_rdata, prior_valid_q, prior_leaf_addr_q, prior_leaf_data_q
  );
  assign find_leaf_data1_f2 = forward_leaf(
      find_leaf_addr1_f2, leaf1_rdata, prior_valid_q, prior_leaf_addr_q, prior_leaf_data_q
  );

  sdw_deep_find #(
      .TagW(TagW)
  ) u_find (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .sched_find_valid_f0    (sched_deep_find_valid_f0),
      .sched_find_tag_f0      (sched_deep_find_tag_f0),
      .sched_find_side_f0     (sched_deep_find_side_f0),
      .sched_find_key_f0      (sched_deep_find_key_f0),
      .sched_find_anchor_f0   (sched_deep_find_anchor_f0),
      .sched_find_first_f0    (sched_deep_find_first_f0),
      .deep_find_summary      (summary_q),
      .deep_find_write_valid  (last_valid_q),
      .deep_find_write_side   (last_leaf_addr_q[LeafAddrW-1:LeafWordW]),
      .deep_find_write_word   (last_leaf_addr_q[LeafWordW-1:0]),
      .deep_find_write_nonzero(|last_leaf_data_q),
      .find_leaf_read_f1      (find_leaf_read_f1),
      .find_leaf_addr0_f1     (find_leaf_addr0_f1),
      .find_leaf_addr1_f1     (find_leaf_addr1_f1),
      .leaf_find_data0_f2     (find_leaf_data0_f2),
      .leaf_find_data1_f2     (find_leaf_data1_f2),
      .find_sched_valid_f3    (deep_sched_find_valid_f3),
      .find_sched_tag_f3      (deep_sched_find_tag_f3),
      .find_sched_num_f3      (deep_sched_find_num_f3),
      .find_sched_exhausted_f3(deep_sched_find_exhausted_f3),
      .find_sched_keys_f3     (deep_sched_find_keys_f3)
  );

  // ---------------------------------------------------------------------------
  // Read ports
  // ---------------------------------------------------------------------------
  // Slot reads come in even cycles and find-next and engine leaf reads in odd
  // cycles, so slot reads never meet the others on a leaf replica. The engine
  // holds find-next off in the cycle before its read, and it wins the mux.
  logic                        a_level_read_s4;
  logic                        b_level_read_s5;
  logic                        event_read;
  book_side_t                  event_read_side;
  slot_t                       event_read_slot;
  logic                        refill_read;
  logic       [LevelBanks-1:0] event_bank;

  assign a_level_read_s4 = sched_deep_a_valid_s4 && !sched_deep_a_clear_s4 && sched_deep_a_store_s4;
  assign b_level_read_s5 = b_valid_s5 && b_store_s5;
  assign event_read = a_level_read_s4 || b_level_read_s5;
  assign event_read_side = a_level_read_s4 ? sched_deep_a_side_s4 : b_side_s5;
  assign event_read_slot = a_level_read_s4 ? sched_deep_a_change_s4.key[SlotW-1:0] :
                                             b_change_s5.key[SlotW-1:0];

  always_comb begin
    for (int bank = 0; bank < LevelBanks; bank++) begin
      event_bank[bank] = event_read && (event_read_slot[0] == bank[0]);
    end
  end

  assign deep_sched_read_bank_busy = event_bank;
  assign deep_sched_read_grant = !event_bank[sched_deep_read_key[0]];
  assign refill_read = sched_deep_read_valid && deep_sched_read_grant;

  always_comb begin
    for (int bank = 0; bank < LevelBanks; bank++) begin
      bank_re[bank] = event_bank[bank] || (refill_read && (sched_deep_read_key[0] == bank[0]));
      bank_raddr[bank] = event_bank[bank] ? {event_read_side, event_read_slot[SlotW-1:1]} :
                                            {sched_deep_read_side, sched_deep_read_key[SlotW-1:1]};
    end

    leaf0_re = sched_deep_leaf_valid || find_leaf_read_f1 ||
               (sched_deep_a_valid_s4 && !sched_deep_a_clear_s4);
    leaf0_raddr = {sched_deep_a_side_s4, sched_deep_a_change_s4.key[SlotW-1:LeafBitW]};
    if (sched_deep_leaf_valid) begin
      leaf0_raddr = {sched_deep_leaf_side, sched_deep_leaf_word[0]};
    end else if (find_leaf_read_f1) begin
      leaf0_raddr = find_leaf_addr0_f1;
    end
    leaf1_re = sched_deep_leaf_valid || find_leaf_read_f1 || sched_deep_b_valid_s4;
    leaf1_raddr = {sched_deep_b_side_s4, sched_deep_b_change_s4.key[SlotW-1:LeafBitW]};
    if (sched_deep_leaf_valid) begin
      leaf1_raddr = {sched_deep_leaf_side, sched_deep_leaf_word[1]};
    end else if (find_leaf_read_f1) begin
      leaf1_raddr = find_leaf_addr1_f1;
    end
  end

  // ---------------------------------------------------------------------------
  // Engine leaf read return
  // ---------------------------------------------------------------------------
  // Both writes that the read missed are forwarded, so the words hold every
  // write up to the read cycle. The summary bit does not gate them, because
  // the engine clears it in the read cycle.
  leaf_addr_t [1:0] leaf_addr_r1;

  always_ff @(posedge clk) begin
    if (sched_deep_leaf_valid) begin
      leaf_addr_r1[0] <= {sched_deep_leaf_side, sched_deep_leaf_word[0]};
      leaf_addr_r1[1] <= {sched_deep_leaf_side, sched_deep_leaf_word[1]};
    end
  end

  assign deep_sched_leaf_bits_r1[0] = forward_leaf(
      leaf_addr_r1[0],
      forward_leaf(
          leaf_addr_r1[0], leaf0_rdata, prior_valid_q, prior_leaf_addr_q, prior_leaf_data_q
      ),
      last_valid_q,
      last_leaf_addr_q,
      last_leaf_data_q
  );
  assign deep_sched_leaf_bits_r1[1] = forward_leaf(
      leaf_addr_r1[1],
      forward_leaf(
          leaf_addr_r1[1], leaf1_rdata, prior_valid_q, prior_leaf_addr_q, prior_leaf_data_q
      ),
      last_valid_q,
      last_leaf_addr_q,
      last_leaf_data_q
  );

  // ---------------------------------------------------------------------------
  // Refill read return
  // ---------------------------------------------------------------------------
  logic         read_forward_r1;
  slot_t        read_slot_r1;
  level_addr_t  read_addr_r1;
  store_level_t read_stored_r1;
  store_level_t read_level_r1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deep_sched_read_valid_r1 <= 1'b0;
    end else begin
      deep_sched_read_valid_r1 <= refill_read;
    end
  end

  always_ff @(posedge clk) begin
    if (refill_read) begin
      deep_sched_read_side_r1 <= sched_deep_read_side;
      read_slot_r1            <= sched_deep_read_key[SlotW-1:0];
      read_forward_r1         <= sched_deep_read_forward;
    end
  end

  assign read_addr_r1 = {deep_sched_read_side_r1, read_slot_r1};

  // The write made before the read cycle is always taken, and the write of
  // the read cycle only when asked for
  assign read_stored_r1 = forward_level(
      read_addr_r1,
      bank_rdata[read_slot_r1[0]],
      prior_valid_q,
      prior_level_addr_q,
      prior_level_data_q
  );

  always_comb begin
    read_level_r1 = read_stored_r1;
    if (read_forward_r1) begin
      read_level_r1 = forward_level(read_addr_r1, read_stored_r1, last_valid_q, last_level_addr_q,
                                    last_level_data_q);
    end
  end

  assign deep_sched_read_qty_r1   = read_level_r1.qty;
  assign deep_sched_read_count_r1 = read_level_r1.count;

  // ---------------------------------------------------------------------------
  // Level update
  // ---------------------------------------------------------------------------
  typedef struct packed {
    leaf_bits_t   word;
    store_level_t level;
    logic         wrap;
  } update_t;

  // The change is valid whenever the slot is, so its valid bit is not read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic update_t level_update(input leaf_bits_t word_in, input logic gate,
                                           input store_level_t stored, input level_change_t change,
                                           input logic store_path, input store_level_t ladder);
    update_t               result;
    leaf_bits_t            word;
    store_level_t          old_level;
    logic         [QtyW:0] sum;
    leaf_bit_t             bit_index;

    bit_index = change.key[LeafBitW-1:0];
    word      = gate ? word_in : '0;
    old_level = word[bit_index] ? stored : '0;
    sum       = {1'b0, old_level.qty} + {1'b0, change.dqty[QtyW-1:0]};
    if (store_path) begin
      result.level.qty   = sum[QtyW-1:0];
      result.level.count = old_level.count + {{(CountW - 2) {change.dcount[1]}}, change.dcount};
      result.wrap        = !change.dqty[DeltaQtyW-1] && sum[QtyW];
    end else begin
      result.level = ladder;
      result.wrap  = 1'b0;
    end
    word[bit_index] = result.level.count != '0;
    result.word     = word;
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  leaf_addr_t   a_leaf_addr_s5;
  level_addr_t  a_level_addr_s5;
  leaf_bits_t   a_leaf_s5;
  store_level_t a_stored_s5;
  update_t      a_update_s5;
  leaf_addr_t   b_leaf_addr_s6;
  level_addr_t  b_level_addr_s6;
  store_level_t b_stored_s6;
  update_t      b_update_s6;
  logic         a_write_s5;

  assign a_leaf_addr_s5 = {a_side_s5, a_change_s5.key[SlotW-1:LeafBitW]};
  assign a_level_addr_s5 = {a_side_s5, a_change_s5.key[SlotW-1:0]};
  assign b_leaf_addr_s6 = {b_side_s6, b_change_s6.key[SlotW-1:LeafBitW]};
  assign b_level_addr_s6 = {b_side_s6, b_change_s6.key[SlotW-1:0]};
  assign a_write_s5 = a_valid_s5 && !a_clear_s5;

  // Stored values with both pending writes applied
  assign a_leaf_s5 = forward_leaf(
      a_leaf_addr_s5,
      forward_leaf(
          a_leaf_addr_s5, leaf0_rdata, prior_valid_q, prior_leaf_addr_q, prior_leaf_data_q
      ),
      last_valid_q,
      last_leaf_addr_q,
      last_leaf_data_q
  );
  assign a_stored_s5 = forward_level(
      a_level_addr_s5,
      forward_level(
          a_level_addr_s5,
          bank_rdata[a_change_s5.key[0]],
          prior_valid_q,
          prior_level_addr_q,
          prior_level_data_q
      ),
      last_valid_q,
      last_level_addr_q,
      last_level_data_q
  );
  assign b_stored_s6 = forward_level(
      b_level_addr_s6,
      forward_level(
          b_level_addr_s6,
          bank_rdata[b_change_s6.key[0]],
          prior_valid_q,
          prior_level_addr_q,
          prior_level_data_q
      ),
      last_valid_q,
      last_level_addr_q,
      last_level_data_q
  );

  assign a_update_s5 = level_update(
      a_leaf_s5,
      summary_q[a_side_s5][a_change_s5.key[SlotW-1:LeafBitW]],
      a_stored_s5,
      a_change_s5,
      a_store_s5,
      a_ladder_s5
  );

  // The slot B leaf word was read in S+4 and already holds the writes up to
  // S+4, so only the write of S+5 is forwarded here
  assign b_update_s6 = level_update(
      forward_leaf(
          b_leaf_addr_s6, b_leaf_s6, last_valid_q, last_leaf_addr_q, last_leaf_data_q
      ),
      summary_q[b_side_s6][b_change_s6.key[SlotW-1:LeafBitW]],
      b_stored_s6,
      b_change_s6,
      b_store_s6,
      b_ladder_s6
  );

  assign deep_sched_a_qty_s5 = a_update_s5.level.qty;
  assign deep_sched_a_count_s5 = a_update_s5.level.count;
  assign deep_sched_a_wrap_s5 = a_update_s5.wrap;
  assign deep_sched_b_qty_s6 = b_update_s6.level.qty;
  assign deep_sched_b_count_s6 = b_update_s6.level.count;
  assign deep_sched_b_wrap_s6 = b_update_s6.wrap;

  // ---------------------------------------------------------------------------
  // Write port
  // ---------------------------------------------------------------------------
  always_comb begin
    level_we    = a_write_s5 || b_valid_s6;
    level_waddr = b_valid_s6 ? b_level_addr_s6 : a_level_addr_s5;
    level_wdata = b_valid_s6 ? b_update_s6.level : a_update_s5.level;
    leaf_we     = level_we;
    leaf_waddr  = b_valid_s6 ? b_leaf_addr_s6 : a_leaf_addr_s5;
    leaf_wdata  = b_valid_s6 ? b_update_s6.word : a_update_s5.word;
  end

  // ---------------------------------------------------------------------------
  // Summary update
  // ---------------------------------------------------------------------------
  // A slide clears only words that no write in the same cycle touches
  summary_t [NumBookSides-1:0] summary_next;

  always_comb begin
    summary_next = summary_q;
    if (sched_deep_clear_valid) begin
      summary_next[sched_deep_clear_side] = summary_q[sched_deep_clear_side] &
                                            ~sched_deep_clear_mask;
    end
    if (leaf_we) begin
      summary_next[leaf_waddr[LeafAddrW-1:LeafWordW]][leaf_waddr[LeafWordW-1:0]] = |leaf_wdata;
    end
    if (a_valid_s5 && a_clear_s5) begin
      summary_next[{a_side_s5[BookSideW-1:1], SideBid}] = '0;
      summary_next[{a_side_s5[BookSideW-1:1], SideAsk}] = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      summary_q <= '0;
    end else begin
      summary_q <= summary_next;
    end
  end

endmodule
