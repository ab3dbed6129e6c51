// =============================================================================
// sdw_ingress.sv : event intake, sequence, stale and epoch checks
// =============================================================================

module sdw_ingress
  import sdw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic             s_axis_tvalid,
    output logic             s_axis_tready,
    input  logic [BeatW-1:0] s_axis_tdata,

    input  logic ordtab_ingress_init_done,
    input  logic egress_ingress_room,
    output logic ingress_egress_start,

    output logic                  ingress_ordtab_valid_s0,
    output event_t                ingress_ordtab_event_s0,
    output epoch_t [NumBooks-1:0] ingress_epochs,

    input stale_req_t ordtab_ingress_stale,
    input stale_req_t sched_ingress_stale,

    input logic [NumBooks-1:0] ordtab_ingress_clear_block,
    input logic [NumBooks-1:0] sched_ingress_block,

    output logic [NumBooks-1:0] ingress_regs_stale,
    output logic                ingress_regs_accept,
    output logic                ingress_regs_clear_wait
);

  localparam int unsigned InputEntries = 2;
  localparam int unsigned HoldEntries = 8;
  localparam int unsigned HoldIndexW = $clog2(HoldEntries);

  typedef logic [1:0] input_count_t;

  // Beat fields kept while waiting, reserved bits left out
  typedef struct packed {
    stamp_t      timestamp;
    seq_t        seq_num;
    qty_t        quantity;
    price_t      price;
    order_id_t   order_id;
    logic        side;
    book_t       book;
    event_type_e event_type;
  } held_beat_t;

  localparam int unsigned HeldBeatW = $bits(held_beat_t);

  // Reserved bits of the beat are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic held_beat_t capture(input in_beat_t beat);
    held_beat_t held;
    held.timestamp  = beat.timestamp;
    held.seq_num    = beat.seq_num;
    held.quantity   = beat.quantity;
    held.price      = beat.price;
    held.order_id   = beat.order_id;
    held.side       = beat.side[0];
    held.book       = beat.book[BookW-1:0];
    held.event_type = event_type_e'(beat.event_type[2:0]);
    return held;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Phase
  // ---------------------------------------------------------------------------
  // Low in even cycles, the only cycles in which an event starts
  logic phase_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= 1'b0;
    end else begin
      phase_q <= !phase_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Input queue
  // ---------------------------------------------------------------------------
  // Accepted beats wait here in arrival order. The head leaves when it starts
  // or when it moves to the hold buffer.
  input_count_t input_count_q;
  held_beat_t   input_head_q;
  held_beat_t   input_skid_q;
  held_beat_t   beat_in;
  logic         ready_q;

  logic         accept;
  logic         clear_wait;
  logic         start;
  logic         start_from_input;
  logic         input_move;
  logic         input_pop;
  input_count_t input_count_after_pop;
  input_count_t input_count_next;
  logic         ready_next;
  logic         input_head_load;
  logic         input_skid_load;
  logic         choose_input;
  logic         release_next;
  logic         release_q;

  assign beat_in               = capture(in_beat_t'(s_axis_tdata));
  assign accept                = s_axis_tvalid && ready_q;

  assign input_pop             = start_from_input || input_move;
  assign input_count_after_pop = input_count_q - input_count_t'(input_pop);
  assign input_count_next      = input_count_after_pop + input_count_t'(accept);

  // Ready is raised only when a beat taken next cycle can start within two
  // cycles. Before an odd cycle the queue must be empty and the slot must not
  // be kept for a held beat. Before an even cycle one beat may wait, but only
  // the beat chosen in this cycle, because a beat that lost its choice to a
  // block would start ahead of the new one two cycles late. Room is sampled
  // one cycle early, and a beat that loses its start to a late drop in room
  // or a late block waits in the skid entry.
  always_comb begin
    if (phase_q) begin
      ready_next = !release_next && ((input_count_next == '0) ||
                                     ((input_count_next == input_count_t'(1)) && choose_input));
    end else begin
      ready_next = (input_count_next == '0) && !release_q;
    end
    ready_next = ready_next && ordtab_ingress_init_done && egress_ingress_room && !clear_wait;
  end

  assign input_head_load = (input_pop && (input_count_q == input_count_t'(InputEntries))) ||
                           (accept && (input_count_after_pop == '0));
  assign input_skid_load = accept && (input_count_after_pop == input_count_t'(1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      input_count_q <= '0;
      ready_q       <= 1'b0;
    end else begin
      input_count_q <= input_count_next;
      ready_q       <= ready_next;
    end
  end

  // Beat data
  always_ff @(posedge clk) begin
    if (input_head_load) begin
      input_head_q <= (input_count_q == input_count_t'(InputEntries)) ? input_skid_q : beat_in;
    end
    if (input_skid_load) begin
      input_skid_q <= beat_in;
    end
  end

  assign s_axis_tready           = ready_q;
  assign ingress_regs_accept     = accept;
  assign ingress_regs_clear_wait = clear_wait;

  // ---------------------------------------------------------------------------
  // Hold buffer
  // ---------------------------------------------------------------------------
  // Once a beat of a book is held, every later beat of that book is held
  // behind it, so a book's beats start in arrival order.
  logic                        hold_push;
  logic                        hold_pop;
  logic                        hold_full;
  logic       [  NumBooks-1:0] hold_book_held;
  logic                        hold_pick_valid;
  logic       [HoldIndexW-1:0] hold_pick_index;
  logic       [ HeldBeatW-1:0] hold_pick_data;
  logic                        input_head_bound;
  logic                        start_valid_q;
  logic                        start_from_hold_q;
  logic       [HoldIndexW-1:0] start_index_q;
  held_beat_t                  start_beat_q;

  // A block of every book holds a start slot, not a book, so the head then
  // stays in the queue and starts first once the slot has passed
  logic                        slot_block;
  logic       [  NumBooks-1:0] book_block;

  assign slot_block = &sched_ingress_block;
  assign book_block = slot_block ? '0 : sched_ingress_block;
  assign input_head_bound = (input_count_q != '0) &&
      (book_block[input_head_q.book] || hold_book_held[input_head_q.book]);
  assign input_move = input_head_bound && !hold_full && !start_from_input;
  assign hold_push = input_move;

  sdw_ingress_hold #(
      .Entries(HoldEntries),
      .DataW  (HeldBeatW)
  ) u_hold (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .sched_ingress_block    (sched_ingress_block),
      .ingress_hold_push      (hold_push),
      .ingress_hold_push_book (input_head_q.book),
      .ingress_hold_push_data (input_head_q),
      .ingress_hold_pop       (hold_pop),
      .ingress_hold_pop_index (start_index_q),
      .hold_ingress_full      (hold_full),
      .hold_ingress_book_held (hold_book_held),
      .hold_ingress_pick_valid(hold_pick_valid),
      .hold_ingress_pick_index(hold_pick_index),
      .hold_ingress_pick_data (hold_pick_data)
  );

  // ---------------------------------------------------------------------------
  // Start register
  // ---------------------------------------------------------------------------
  // The next beat to start is chosen in the odd cycle before its start and
  // registered, so the choice stays out of the decode path. It is a copy, and
  // the beat leaves the hold buffer or the input queue only when it starts.
  // The input candidate is the beat at the queue head after this cycle.
  held_beat_t input_pick_beat;
  logic       input_pick_valid;
  logic       head_startable;
  logic       skid_startable;
  logic       bus_startable;
  logic       pick_load;

  // A candidate behind a moving head must not share its book
  assign head_startable = !sched_ingress_block[input_head_q.book] &&
      !hold_book_held[input_head_q.book];
  assign skid_startable = !sched_ingress_block[input_skid_q.book] &&
      !hold_book_held[input_skid_q.book] && (input_skid_q.book != input_head_q.book);
  assign bus_startable = !sched_ingress_block[beat_in.book] && !hold_book_held[beat_in.book] &&
      !(input_move && (beat_in.book == input_head_q.book));

  always_comb begin
    input_pick_beat  = beat_in;
    input_pick_valid = 1'b0;
    if (input_count_q != '0 && !input_pop) begin
      input_pick_beat  = input_head_q;
      input_pick_valid = head_startable;
    end else if (input_count_q == input_count_t'(InputEntries)) begin
      input_pick_beat  = input_skid_q;
      input_pick_valid = skid_startable;
    end else if (accept) begin
      input_pick_valid = bus_startable;
    end
  end

  // Held or input first
  // An accepted beat must start within two cycles, so the input candidate
  // goes first. A startable held beat then keeps the next slot, and ready
  // stays low for the two cycles before it so that no beat is accepted for
  // that slot. The held beat also goes first when the input has no candidate.
  logic choose_hold;

  assign choose_hold  = hold_pick_valid && (release_q || !input_pick_valid);
  assign choose_input = input_pick_valid && !choose_hold;
  assign release_next = choose_input && hold_pick_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_q <= 1'b0;
    end else if (phase_q) begin
      release_q <= release_next;
    end
  end

  assign pick_load = phase_q || start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_valid_q     <= 1'b0;
      start_from_hold_q <= 1'b0;
      start_index_q     <= '0;
    end else if (pick_load) begin
      start_valid_q     <= phase_q && (choose_hold || choose_input);
      start_from_hold_q <= choose_hold;
      start_index_q     <= hold_pick_index;
    end
  end

  always_ff @(posedge clk) begin
    if (phase_q) begin
      start_beat_q <= choose_hold ? held_beat_t'(hold_pick_data) : input_pick_beat;
    end
  end

  // A clear that would reissue an epoch still in the order table waits in
  // the start register, and every beat waits with it, until a scrub pass
  // completes.
  assign clear_wait = start_valid_q && (start_beat_q.event_type == EvClear) &&
      ordtab_ingress_clear_block[start_beat_q.book];

  // The block is checked again in the start cycle, because it may rise after
  // the choice.
  assign start = start_valid_q && !phase_q && egress_ingress_room && ordtab_ingress_init_done &&
      !clear_wait && !sched_ingress_block[start_beat_q.book];
  assign start_from_input = start && !start_from_hold_q;
  assign hold_pop = start && start_from_hold_q;

  // ---------------------------------------------------------------------------
  // Per-book state
  // ---------------------------------------------------------------------------
  logic   [NumBooks-1:0] stale_q;
  logic   [NumBooks-1:0] armed_q;
  seq_t   [NumBooks-1:0] expected_q;
  epoch_t [NumBooks-1:0] epoch_q;

  // A request names its book and epoch. It marks the book when the epoch is
  // current, and a clear in the same cycle wins over it.
  function automatic logic stale_match(input stale_req_t request, input book_t book,
                                       input epoch_t epoch);
    return request.valid && (request.book == book) && (request.epoch == epoch);
  endfunction

  logic [NumBooks-1:0] stale_request;

  always_comb begin
    for (int book = 0; book < NumBooks; book++) begin
      stale_request[book] = stale_match(ordtab_ingress_stale, book_t'(book), epoch_q[book]) ||
          stale_match(sched_ingress_stale, book_t'(book), epoch_q[book]);
    end
  end

  // ---------------------------------------------------------------------------
  // Checks in cycle S
  // ---------------------------------------------------------------------------
  book_t       beat_book;
  event_type_e beat_type;
  logic        is_clear;
  logic        type_known;
  logic        stale_held;
  logic        stale_now_ordtab;
  logic        stale_now_sched;
  logic        stale_now;
  logic        book_stale;
  logic        seq_gap;
  epoch_t      book_epoch;
  epoch_t      event_epoch;
  seq_t        seq_following;
  logic        drop_held;
  error_e      error_held;
  event_t      event_s0;

  assign beat_book = start_beat_q.book;
  assign beat_type = start_beat_q.event_type;
  assign is_clear = (beat_type == EvClear);
  assign type_known = (beat_type inside {EvAdd, EvModify, EvDelete, EvExecute, EvClear});
  assign book_epoch = epoch_q[beat_book];
  assign event_epoch = is_clear ? book_epoch + epoch_t'(1) : book_epoch;
  assign seq_following = start_beat_q.seq_num + seq_t'(1);
  assign seq_gap = armed_q[beat_book] && (start_beat_q.seq_num != expected_q[beat_book]);

  // A request arriving in cycle S already counts for the event in S. The
  // request ports are compared against the started book alone and joined
  // last, to keep the port-to-port path short.
  assign stale_held = stale_q[beat_book];
  assign stale_now_ordtab = stale_match(ordtab_ingress_stale, beat_book, book_epoch);
  assign stale_now_sched = stale_match(sched_ingress_stale, beat_book, book_epoch);
  assign stale_now = stale_now_ordtab || stale_now_sched;
  assign book_stale = stale_held || stale_now;

  // Stale book, then sequence, then type
  always_comb begin
    drop_held  = 1'b0;
    error_held = ErrNone;
    if (!is_clear) begin
      if (stale_held) begin
        drop_held = 1'b1;
      end else if (seq_gap) begin
        drop_held  = 1'b1;
        error_held = ErrSeqGap;
      end else if (!type_known) begin
        drop_held  = 1'b1;
        error_held = ErrType;
      end
    end
  end

  always_comb begin
    event_s0            = '0;
    event_s0.event_type = beat_type;
    event_s0.type_valid = type_known;
    event_s0.book       = beat_book;
    event_s0.side       = start_beat_q.side;
    event_s0.order_id   = start_beat_q.order_id;
    event_s0.price      = start_beat_q.price;
    event_s0.qty        = start_beat_q.quantity;
    event_s0.seq_num    = start_beat_q.seq_num;
    event_s0.timestamp  = start_beat_q.timestamp;
    event_s0.epoch      = event_epoch;
    event_s0.drop       = drop_held || (!is_clear && stale_now);
    event_s0.stale      = !is_clear && (stale_held || seq_gap || stale_now);
    event_s0.error      = stale_now ? ErrNone : error_held;
  end

  assign ingress_egress_start    = start;
  assign ingress_ordtab_valid_s0 = start;
  assign ingress_ordtab_event_s0 = event_s0;

  // ---------------------------------------------------------------------------
  // Book state update
  // ---------------------------------------------------------------------------
  logic sequence_pass;

  assign sequence_pass = !is_clear && !book_stale && !seq_gap;

  for (genvar book = 0; book < NumBooks; book++) begin : g_book
    logic hit;
    logic clear_hit;
    logic gap_hit;
    logic pass_hit;

    assign hit       = start && (beat_book == book_t'(book));
    assign clear_hit = hit && is_clear;
    assign gap_hit   = hit && !is_clear && !book_stale && seq_gap;
    assign pass_hit  = hit && sequence_pass;

    // A request carrying the old epoch loses to a clear in the same cycle
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stale_q[book] <= 1'b0;
      end else if (clear_hit) begin
        stale_q[book] <= 1'b0;
      end else if (stale_request[book] || gap_hit) begin
        stale_q[book] <= 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        armed_q[book] <= 1'b0;
      end else if (clear_hit) begin
        armed_q[book] <= 1'b0;
      end else if (pass_hit) begin
        armed_q[book] <= 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        expected_q[book] <= '0;
      end else if (pass_hit) begin
        expected_q[book] <= seq_following;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        epoch_q[book] <= '0;
      end else if (clear_hit) begin
        epoch_q[book] <= event_epoch;
      end
    end
  end

  assign ingress_epochs     = epoch_q;
  assign ingress_regs_stale = stale_q;

endmodule
