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

    output logic [NumBooks-1:0] ingress_regs_stale,
    output logic                ingress_regs_accept,
    output logic                ingress_regs_clear_wait
);

  localparam int unsigned HoldEntries = 2;

  typedef logic [1:0] held_count_t;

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
  // Holding register and skid entry
  // ---------------------------------------------------------------------------
  held_count_t held_q;
  held_beat_t  head_q;
  held_beat_t  skid_q;
  held_beat_t  beat_in;
  logic        ready_q;
  logic        accept_q;

  logic        accept;
  logic        clear_wait;
  logic        start;
  held_count_t held_after_start;
  held_count_t held_next;
  logic        ready_next;
  logic        head_load;
  logic        skid_load;

  assign beat_in = capture(in_beat_t'(s_axis_tdata));
  assign accept = s_axis_tvalid && ready_q;

  // A clear that would reissue an epoch still in the order table waits at the
  // head, with every beat behind it, until a scrub pass completes.
  assign clear_wait = (held_q != '0) && (head_q.event_type == EvClear)
      && ordtab_ingress_clear_block[head_q.book];

  assign start = (held_q != '0) && !phase_q && egress_ingress_room && ordtab_ingress_init_done
      && !clear_wait;
  assign held_after_start = held_q - held_count_t'(start);
  assign held_next = held_after_start + held_count_t'(accept);

  // Ready is raised only when a beat taken next cycle can start within two
  // cycles. Before an odd cycle the buffer must be empty. Before an even cycle
  // one beat may be held, because it starts in that cycle. Room is sampled one
  // cycle early, and a beat that loses its start to a late drop in room waits
  // in the skid entry.
  always_comb begin
    if (phase_q) begin
      ready_next = (held_next <= held_count_t'(1));
    end else begin
      ready_next = (held_next == '0);
    end
    ready_next = ready_next && ordtab_ingress_init_done && egress_ingress_room && !clear_wait;
  end

  assign head_load = (start && (held_q == held_count_t'(HoldEntries))) ||
                     (accept && (held_after_start == '0));
  assign skid_load = accept && (held_after_start == held_count_t'(1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q   <= '0;
      ready_q  <= 1'b0;
      accept_q <= 1'b0;
    end else begin
      held_q   <= held_next;
      ready_q  <= ready_next;
      accept_q <= accept;
    end
  end

  // Beat data
  always_ff @(posedge clk) begin
    if (head_load) begin
      head_q <= (held_q == held_count_t'(HoldEntries)) ? skid_q : beat_in;
    end
    if (skid_load) begin
      skid_q <= beat_in;
    end
  end

  assign s_axis_tready           = ready_q;
  assign ingress_regs_accept     = accept_q;
  assign ingress_regs_clear_wait = clear_wait;

  // ---------------------------------------------------------------------------
  // Per-book state
  // ---------------------------------------------------------------------------
  logic   [NumBooks-1:0] stale_q;
  logic   [NumBooks-1:0] armed_q;
  seq_t   [NumBooks-1:0] expected_q;
  epoch_t [NumBooks-1:0] epoch_q;

  // Stale requests
  logic   [NumBooks-1:0] stale_request;

  always_comb begin
    for (int book = 0; book < NumBooks; book++) begin
      stale_request[book] =
          (ordtab_ingress_stale.valid && (ordtab_ingress_stale.book == book_t'(book)) &&
           (ordtab_ingress_stale.epoch == epoch_q[book])) ||
          (sched_ingress_stale.valid && (sched_ingress_stale.book == book_t'(book)) &&
           (sched_ingress_stale.epoch == epoch_q[book]));
    end
  end

  // ---------------------------------------------------------------------------
  // Checks in cycle S
  // ---------------------------------------------------------------------------
  book_t       beat_book;
  event_type_e beat_type;
  logic        is_clear;
  logic        type_known;
  logic        book_stale;
  logic        seq_gap;
  epoch_t      book_epoch;
  epoch_t      event_epoch;
  seq_t        seq_following;
  event_t      event_s0;

  assign beat_book     = head_q.book;
  assign beat_type     = head_q.event_type;
  assign is_clear      = (beat_type == EvClear);
  assign type_known    = (beat_type inside {EvAdd, EvModify, EvDelete, EvExecute, EvClear});
  assign book_epoch    = epoch_q[beat_book];
  assign event_epoch   = is_clear ? book_epoch + epoch_t'(1) : book_epoch;
  assign seq_following = head_q.seq_num + seq_t'(1);

  // A request arriving in cycle S already counts for the event in S
  assign book_stale    = stale_q[beat_book] || stale_request[beat_book];
  assign seq_gap       = armed_q[beat_book] && (head_q.seq_num != expected_q[beat_book]);

  always_comb begin
    event_s0            = '0;
    event_s0.event_type = beat_type;
    event_s0.type_valid = type_known;
    event_s0.book       = beat_book;
    event_s0.side       = head_q.side;
    event_s0.order_id   = head_q.order_id;
    event_s0.price      = head_q.price;
    event_s0.qty        = head_q.quantity;
    event_s0.seq_num    = head_q.seq_num;
    event_s0.timestamp  = head_q.timestamp;
    event_s0.epoch      = event_epoch;
    event_s0.error      = ErrNone;

    // Clear, stale book, sequence, type
    if (!is_clear) begin
      if (book_stale) begin
        event_s0.drop  = 1'b1;
        event_s0.stale = 1'b1;
      end else if (seq_gap) begin
        event_s0.drop  = 1'b1;
        event_s0.stale = 1'b1;
        event_s0.error = ErrSeqGap;
      end else if (!type_known) begin
        event_s0.drop  = 1'b1;
        event_s0.error = ErrType;
      end
    end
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
