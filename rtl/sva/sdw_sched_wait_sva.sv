// =============================================================================
// sdw_sched_wait_sva.sv : wait buffer checker
// =============================================================================

// The checker samples rst_n as data, while the design uses it as an
// asynchronous reset.
/* verilator lint_off SYNCASYNCNET */
module sdw_sched_wait_sva
  import sdw_pkg::*;
#(
    parameter int unsigned Depth = 32,

    localparam int unsigned IndexW = $clog2(Depth)
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    sched_wait_push_valid,
    input logic                                    sched_wait_push_front,
    input book_t                                   push_book,
    input logic         [  IndexW-1:0]             alloc_index,
    input logic                                    sched_wait_pop,
    input logic                                    head_valid_q,
    input book_t                                   head_book_q,
    input logic         [  IndexW-1:0]             head_index_q,
    input level_event_t                            head_event_q,
    input level_event_t [   Depth-1:0]             entry_q,
    input logic         [   Depth-1:0]             free_q,
    input logic         [    IndexW:0]             free_count_q,
    input logic         [NumBooks-1:0][IndexW-1:0] book_first_q,
    input logic         [NumBooks-1:0][  IndexW:0] book_count_q
);

  localparam int unsigned TicketW = IndexW + 2;

  typedef logic [TicketW-1:0] ticket_t;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // Use
  // ---------------------------------------------------------------------------
  no_push_when_full :
  assert property (sched_wait_push_valid |-> (free_count_q != '0));

  no_pop_without_head :
  assert property (sched_wait_pop |-> head_valid_q);

  // A front push goes ahead of the head being popped, so both in one cycle
  // would reverse the book's order.
  no_front_push_with_pop_of_book :
  assert property (!(sched_wait_push_valid && sched_wait_push_front && sched_wait_pop &&
                     (push_book == head_book_q)));

  // ---------------------------------------------------------------------------
  // Offered head
  // ---------------------------------------------------------------------------
  head_is_first_of_book :
  assert property (head_valid_q |->
                   ((book_count_q[head_book_q] != '0) &&
                    (book_first_q[head_book_q] == head_index_q) &&
                    !free_q[head_index_q]));

  head_event_matches_entry :
  assert property (head_valid_q |-> (head_event_q == entry_q[head_index_q]));

  head_book_matches_event :
  assert property (head_valid_q |-> (head_event_q.ev.book == head_book_q));

  // ---------------------------------------------------------------------------
  // Free count
  // ---------------------------------------------------------------------------
  logic [IndexW+NumBooks:0] listed;

  always_comb begin
    listed = '0;
    for (int b = 0; b < NumBooks; b++) begin
      listed += (IndexW + NumBooks + 1)'(book_count_q[b]);
    end
  end

  free_count_matches_free_entries :
  assert property (32'(free_count_q) == $countones(free_q));

  free_and_listed_fill_buffer :
  assert property (32'(listed) + 32'(free_count_q) == Depth);

  alloc_index_is_free :
  assert property (sched_wait_push_valid |-> free_q[alloc_index]);

  // ---------------------------------------------------------------------------
  // Per-book order
  // ---------------------------------------------------------------------------
  // Every entry carries a ticket of its book. Tail pushes take rising
  // tickets, a front push takes the one before the next expected pop, and
  // each pop must return exactly the expected ticket.
  ticket_t [   Depth-1:0] entry_ticket_q;
  ticket_t [NumBooks-1:0] push_ticket_q;
  ticket_t [NumBooks-1:0] pop_ticket_q;
  logic                   popped_in_order;

  assign popped_in_order = entry_ticket_q[head_index_q] == pop_ticket_q[head_book_q];

  pop_in_book_order :
  assert property (sched_wait_pop |-> popped_in_order);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_ticket_q <= '0;
      pop_ticket_q  <= '0;
    end else begin
      if (sched_wait_push_valid && !sched_wait_push_front) begin
        push_ticket_q[push_book] <= push_ticket_q[push_book] + ticket_t'(1);
      end
      if (sched_wait_push_valid && sched_wait_push_front) begin
        pop_ticket_q[push_book] <= pop_ticket_q[push_book] - ticket_t'(1);
      end
      if (sched_wait_pop) begin
        pop_ticket_q[head_book_q] <= pop_ticket_q[head_book_q] + ticket_t'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sched_wait_push_valid) begin
      entry_ticket_q[alloc_index] <= sched_wait_push_front ?
                                     pop_ticket_q[push_book] - ticket_t'(1) :
                                     push_ticket_q[push_book];
    end
  end

endmodule
/* verilator lint_on SYNCASYNCNET */

bind sdw_sched_wait sdw_sched_wait_sva #(
    .Depth(Depth)
) u_sdw_sched_wait_sva (
    .clk                  (clk),
    .rst_n                (rst_n),
    .sched_wait_push_valid(sched_wait_push_valid),
    .sched_wait_push_front(sched_wait_push_front),
    .push_book            (push_book),
    .alloc_index          (alloc_index),
    .sched_wait_pop       (sched_wait_pop),
    .head_valid_q         (head_valid_q),
    .head_book_q          (head_book_q),
    .head_index_q         (head_index_q),
    .head_event_q         (head_event_q),
    .entry_q              (entry_q),
    .free_q               (free_q),
    .free_count_q         (free_count_q),
    .book_first_q         (book_first_q),
    .book_count_q         (book_count_q)
);
