// =============================================================================
// sdw_ingress_sva.sv : ingress handshake and start checker
// =============================================================================

// The checker samples rst_n as data, while the design uses it as an
// asynchronous reset.
/* verilator lint_off SYNCASYNCNET */
module sdw_ingress_sva
  import sdw_pkg::*;
#(
    parameter int unsigned HoldEntries = 8
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          s_axis_tvalid,
    input logic                          s_axis_tready,
    input logic        [      BeatW-1:0] s_axis_tdata,
    input logic                          ordtab_ingress_init_done,
    input logic                          egress_ingress_room,
    input logic                          ingress_egress_start,
    input logic                          ingress_ordtab_valid_s0,
    input event_t                        ingress_ordtab_event_s0,
    input logic                          phase_q,
    input logic        [            1:0] input_count_q,
    input logic                          input_pop,
    input logic                          start_valid_q,
    input logic                          start_from_hold_q,
    input event_type_e                   start_type,
    input book_t                         start_book,
    input logic        [   NumBooks-1:0] ordtab_ingress_clear_block,
    input logic        [   NumBooks-1:0] sched_ingress_block,
    input logic                          ingress_regs_clear_wait,
    input logic        [HoldEntries-1:0] hold_valid,
    input logic        [   NumBooks-1:0] hold_book_held,
    input logic                          hold_push,
    input logic                          hold_pop
);

  localparam int unsigned StartDeadline = 2;
  localparam int unsigned InputEntries = 2;
  localparam int unsigned BookDepth = 16;
  localparam int unsigned BookDepthW = $clog2(BookDepth);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // Input stream
  // ---------------------------------------------------------------------------
  a_tvalid_held :
  assert property (s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid);

  a_tdata_held :
  assert property (s_axis_tvalid && !s_axis_tready |=> $stable(s_axis_tdata));

  a_ready_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> !s_axis_tready);

  a_ready_init :
  assert property (s_axis_tready |-> ordtab_ingress_init_done);

  // ---------------------------------------------------------------------------
  // Starts
  // ---------------------------------------------------------------------------
  a_phase_toggle :
  assert property (1'b1 |=> phase_q != $past(phase_q));

  a_start_even :
  assert property (ingress_egress_start |-> !phase_q);

  a_start_spaced :
  assert property (ingress_egress_start |=> !ingress_egress_start);

  a_start_both :
  assert property (ingress_egress_start == ingress_ordtab_valid_s0);

  a_start_room :
  assert property (ingress_egress_start |-> egress_ingress_room && ordtab_ingress_init_done);

  a_start_valid :
  assert property (ingress_egress_start |-> start_valid_q);

  a_start_unblocked :
  assert property (ingress_egress_start |-> !sched_ingress_block[ingress_ordtab_event_s0.book]);

  // ---------------------------------------------------------------------------
  // Clear wait
  // ---------------------------------------------------------------------------
  a_wait_def :
  assert property (ingress_regs_clear_wait == (start_valid_q && (start_type == EvClear)
      && ordtab_ingress_clear_block[start_book]));

  a_wait_no_start :
  assert property (ingress_regs_clear_wait |-> !ingress_egress_start);

  a_wait_not_ready :
  assert property (ingress_regs_clear_wait |=> !s_axis_tready);

  // ---------------------------------------------------------------------------
  // Buffer bounds
  // ---------------------------------------------------------------------------
  a_input_range :
  assert property (input_count_q <= 2'(InputEntries));

  a_input_full :
  assert property (input_count_q == 2'(InputEntries) |-> !s_axis_tready);

  // Entries stay packed from index 0
  a_hold_packed :
  assert property ((hold_valid & (hold_valid + 1'b1)) == '0);

  a_hold_no_overflow :
  assert property (hold_push |-> !hold_valid[HoldEntries-1] || hold_pop);

  a_hold_pop_valid :
  assert property (hold_pop |-> hold_valid != '0);

  // ---------------------------------------------------------------------------
  // Per-book order, no beat lost or duplicated
  // ---------------------------------------------------------------------------
  // Every accepted beat joins its book's queue as a fingerprint. A start must
  // take the oldest beat of its book, and the beats waiting in the block must
  // equal the beats queued here.
  typedef logic [63:0] print_t;

  function automatic print_t beat_print(input order_id_t order_id, input seq_t seq_num,
                                        input stamp_t timestamp, input qty_t quantity,
                                        input price_t price);
    return order_id ^ {seq_num, quantity} ^ {timestamp[31:0], timestamp[63:32]} ^ {32'd0, price};
  endfunction

  in_beat_t                  beat_in;
  print_t                    accept_print;
  print_t                    start_print;
  print_t   [ BookDepth-1:0] book_prints_q[NumBooks];
  logic     [BookDepthW-1:0] book_head_q  [NumBooks];
  logic     [  BookDepthW:0] book_count_q [NumBooks];
  logic     [           4:0] pending_q;
  book_t                     accept_book;

  assign beat_in = in_beat_t'(s_axis_tdata);
  assign accept_book = beat_in.book[BookW-1:0];
  assign accept_print = beat_print(
      beat_in.order_id, beat_in.seq_num, beat_in.timestamp, beat_in.quantity, beat_in.price
  );
  assign start_print = beat_print(
      ingress_ordtab_event_s0.order_id,
      ingress_ordtab_event_s0.seq_num,
      ingress_ordtab_event_s0.timestamp,
      ingress_ordtab_event_s0.qty,
      ingress_ordtab_event_s0.price
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
      for (int book = 0; book < NumBooks; book++) begin
        book_head_q[book]  <= '0;
        book_count_q[book] <= '0;
      end
    end else begin
      pending_q <= pending_q + 5'(s_axis_tvalid && s_axis_tready) - 5'(ingress_egress_start);
      for (int book = 0; book < NumBooks; book++) begin
        logic pushed;
        logic popped;
        pushed = s_axis_tvalid && s_axis_tready && (accept_book == book_t'(book));
        popped = ingress_egress_start && (ingress_ordtab_event_s0.book == book_t'(book));
        if (pushed) begin
          book_prints_q[book][book_head_q[book]+BookDepthW'(book_count_q[book])] <= accept_print;
        end
        if (popped) begin
          book_head_q[book] <= book_head_q[book] + 1'b1;
        end
        book_count_q[book] <= book_count_q[book] + (BookDepthW + 1)'(pushed) -
            (BookDepthW + 1)'(popped);
      end
    end
  end

  a_start_queued :
  assert property (ingress_egress_start |-> book_count_q[ingress_ordtab_event_s0.book] != '0);

  a_start_in_order :
  assert property (ingress_egress_start |->
      start_print == book_prints_q[ingress_ordtab_event_s0.book][book_head_q[ingress_ordtab_event_s0.book]]);

  a_pending_bound :
  assert property (pending_q <= 5'(InputEntries + HoldEntries));

  a_nothing_lost :
  assert property (pending_q == 5'(input_count_q) + 5'($countones(hold_valid)));

  // ---------------------------------------------------------------------------
  // Start deadline
  // ---------------------------------------------------------------------------
  // Each beat of the input queue carries its book, its age and an excuse. A
  // beat is excused when its own book is blocked or held in an odd cycle, in
  // which the start is chosen, or when a start of an input beat is refused in
  // its even cycle, which delays every queued beat and a beat accepted in that
  // cycle. A beat without an excuse must leave the queue within two cycles of
  // its acceptance, and a beat leaves it other than by starting only to enter
  // the hold buffer.
  typedef struct packed {
    book_t      book;
    logic [2:0] age;
    logic       excused;
  } wait_t;

  wait_t [InputEntries-1:0] wait_q;
  logic  [             1:0] count_q;
  logic                     accept;
  logic                     refused;
  logic  [    NumBooks-1:0] book_refused;

  assign accept = s_axis_tvalid && s_axis_tready;
  assign refused = !phase_q && (
      ((count_q != '0) && !(egress_ingress_room && ordtab_ingress_init_done &&
                            !ingress_regs_clear_wait)) ||
      (start_valid_q && !start_from_hold_q && !ingress_egress_start));
  assign book_refused = phase_q ? (sched_ingress_block | hold_book_held) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q  <= '0;
      count_q <= '0;
    end else begin
      wait_t [InputEntries-1:0] wait_next;
      logic  [             1:0] count_next;

      wait_next  = wait_q;
      count_next = count_q;

      // Ageing
      for (int entry = 0; entry < InputEntries; entry++) begin
        if (wait_next[entry].age != '1) begin
          wait_next[entry].age = wait_next[entry].age + 3'd1;
        end
        wait_next[entry].excused = wait_next[entry].excused || refused ||
            book_refused[wait_next[entry].book];
      end

      // Start or move takes the head
      if (input_pop && (count_next != '0)) begin
        wait_next[0] = wait_next[1];
        wait_next[1] = '0;
        count_next   = count_next - 2'd1;
      end

      // Accept joins the tail
      if (accept && (count_next < 2'(InputEntries))) begin
        wait_next[count_next[0]].book    = accept_book;
        wait_next[count_next[0]].age     = 3'd1;
        wait_next[count_next[0]].excused = refused || book_refused[accept_book];
        count_next                       = count_next + 2'd1;
      end

      wait_q  <= wait_next;
      count_q <= count_next;
    end
  end

  a_count_match :
  assert property (count_q == input_count_q);

  for (genvar entry = 0; entry < InputEntries; entry++) begin : g_deadline
    a_deadline :
    assert property ((count_q > 2'(entry)) |->
        wait_q[entry].excused || (wait_q[entry].age <= 3'(StartDeadline)));
  end

  // A block of every book holds a slot, so it moves no beat
  a_move_held :
  assert property (hold_push |-> hold_book_held[wait_q[0].book] ||
      (sched_ingress_block[wait_q[0].book] && !(&sched_ingress_block)));

endmodule
/* verilator lint_on SYNCASYNCNET */

bind sdw_ingress sdw_ingress_sva #(
    .HoldEntries(HoldEntries)
) u_sdw_ingress_sva (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .s_axis_tvalid             (s_axis_tvalid),
    .s_axis_tready             (s_axis_tready),
    .s_axis_tdata              (s_axis_tdata),
    .ordtab_ingress_init_done  (ordtab_ingress_init_done),
    .egress_ingress_room       (egress_ingress_room),
    .ingress_egress_start      (ingress_egress_start),
    .ingress_ordtab_valid_s0   (ingress_ordtab_valid_s0),
    .ingress_ordtab_event_s0   (ingress_ordtab_event_s0),
    .phase_q                   (phase_q),
    .input_count_q             (input_count_q),
    .input_pop                 (input_pop),
    .start_valid_q             (start_valid_q),
    .start_from_hold_q         (start_from_hold_q),
    .start_type                (start_beat_q.event_type),
    .start_book                (start_beat_q.book),
    .ordtab_ingress_clear_block(ordtab_ingress_clear_block),
    .sched_ingress_block       (sched_ingress_block),
    .ingress_regs_clear_wait   (ingress_regs_clear_wait),
    .hold_valid                (u_hold.valid_q),
    .hold_book_held            (hold_book_held),
    .hold_push                 (hold_push),
    .hold_pop                  (hold_pop)
);
