// =============================================================================
// sdw_sched_wait.sv : waiting events of stopped books
// =============================================================================

module sdw_sched_wait
  import sdw_pkg::*;
#(
    parameter int unsigned Depth = 32,

    localparam int unsigned IndexW = $clog2(Depth)
) (
    input logic clk,
    input logic rst_n,

    input logic         sched_wait_push_valid,
    input level_event_t sched_wait_push_event,
    input logic         sched_wait_push_front,

    input logic  [NumBooks-1:0] sched_wait_book_ready,
    input logic                 sched_wait_prefer_valid,
    input book_t                sched_wait_prefer_book,

    output logic         wait_sched_head_valid,
    output book_t        wait_sched_head_book,
    output level_event_t wait_sched_head_event,
    input  logic         sched_wait_pop,

    output logic [NumBooks-1:0] wait_sched_book_waiting,
    output logic [    IndexW:0] wait_sched_free
);

  typedef logic [IndexW-1:0] index_t;
  typedef logic [IndexW:0] fill_t;

  // ---------------------------------------------------------------------------
  // Entries, links and free entries
  // ---------------------------------------------------------------------------
  level_event_t [   Depth-1:0] entry_q;
  index_t       [   Depth-1:0] link_q;
  logic         [   Depth-1:0] free_q;
  fill_t                       free_count_q;

  index_t       [NumBooks-1:0] book_first_q;
  index_t       [NumBooks-1:0] book_last_q;
  fill_t        [NumBooks-1:0] book_count_q;

  logic                        head_valid_q;
  book_t                       head_book_q;
  index_t                      head_index_q;
  level_event_t                head_event_q;
  book_t                       rotate_q;

  book_t                       push_book;
  logic                        push_tail;
  logic                        push_front;
  index_t                      alloc_index;

  assign push_book  = sched_wait_push_event.ev.book;
  assign push_tail  = sched_wait_push_valid && !sched_wait_push_front;
  assign push_front = sched_wait_push_valid && sched_wait_push_front;

  // Lowest free entry
  always_comb begin
    alloc_index = '0;
    for (int e = Depth - 1; e >= 0; e--) begin
      if (free_q[e]) begin
        alloc_index = index_t'(e);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Book lists after this cycle's pop
  // ---------------------------------------------------------------------------
  logic   [NumBooks-1:0] book_push;
  logic   [NumBooks-1:0] book_pop;
  logic   [NumBooks-1:0] book_left;
  index_t [NumBooks-1:0] book_first;
  index_t                head_link;

  assign head_link = link_q[head_index_q];

  always_comb begin
    for (int b = 0; b < NumBooks; b++) begin
      book_push[b] = sched_wait_push_valid && (push_book == book_t'(b));
      book_pop[b] = sched_wait_pop && (head_book_q == book_t'(b));
      book_first[b] = book_pop[b] ? head_link : book_first_q[b];
      book_left[b]  = (book_count_q[b] > fill_t'(1)) ||
                      ((book_count_q[b] == fill_t'(1)) && !book_pop[b]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      book_first_q <= '0;
      book_last_q  <= '0;
      book_count_q <= '0;
    end else begin
      for (int b = 0; b < NumBooks; b++) begin
        if (book_push[b] && (sched_wait_push_front || !book_left[b])) begin
          book_first_q[b] <= alloc_index;
        end else if (book_pop[b]) begin
          book_first_q[b] <= book_first[b];
        end

        if (book_push[b] && (!sched_wait_push_front || !book_left[b])) begin
          book_last_q[b] <= alloc_index;
        end

        if (book_push[b] != book_pop[b]) begin
          book_count_q[b] <= book_push[b] ? book_count_q[b] + fill_t'(1) :
                                            book_count_q[b] - fill_t'(1);
        end
      end
    end
  end

  // The tail link is written only while the book keeps an entry. The last
  // entry of an empty book may already belong to another book's list.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_q <= '0;
    end else if (push_front) begin
      link_q[alloc_index] <= book_first[push_book];
    end else if (push_tail && book_left[push_book]) begin
      link_q[book_last_q[push_book]] <= alloc_index;
    end
  end

  always_ff @(posedge clk) begin
    if (sched_wait_push_valid) begin
      entry_q[alloc_index] <= sched_wait_push_event;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q       <= '1;
      free_count_q <= fill_t'(Depth);
    end else begin
      if (sched_wait_push_valid) begin
        free_q[alloc_index] <= 1'b0;
      end
      if (sched_wait_pop) begin
        free_q[head_index_q] <= 1'b1;
      end
      if (sched_wait_push_valid != sched_wait_pop) begin
        free_count_q <= sched_wait_push_valid ? free_count_q - fill_t'(1) :
                                                free_count_q + fill_t'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Head selection
  // ---------------------------------------------------------------------------
  // A book is offered only when its first entry was already here at the
  // start of the cycle. A front push therefore hides its book for one cycle,
  // so an older head that a front push has just overtaken is never taken.
  logic  [NumBooks-1:0] book_offer;
  logic  [NumBooks-1:0] upper_offer;
  logic                 prefer_offer;
  book_t                rotate_start;
  book_t                rotate_book;
  book_t                select_book;
  logic                 head_valid;

  always_comb begin
    for (int b = 0; b < NumBooks; b++) begin
      book_offer[b]  = sched_wait_book_ready[b] && book_left[b] &&
                       !(book_push[b] && sched_wait_push_front);
      upper_offer[b] = book_offer[b] && (book_t'(b) >= rotate_start);
    end
  end

  function automatic book_t lowest_book(input logic [NumBooks-1:0] books);
    lowest_book = '0;
    for (int b = NumBooks - 1; b >= 0; b--) begin
      if (books[b]) begin
        lowest_book = book_t'(b);
      end
    end
  endfunction

  // Turns start after the book popped last
  assign rotate_start = sched_wait_pop ? head_book_q + book_t'(1) : rotate_q;

  assign prefer_offer = sched_wait_prefer_valid && book_offer[sched_wait_prefer_book];
  assign rotate_book  = (upper_offer != '0) ? lowest_book(upper_offer) : lowest_book(book_offer);
  assign select_book  = prefer_offer ? sched_wait_prefer_book : rotate_book;
  assign head_valid   = book_offer != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
      head_book_q  <= '0;
      head_index_q <= '0;
      rotate_q     <= '0;
    end else begin
      head_valid_q <= head_valid;
      if (head_valid) begin
        head_book_q  <= select_book;
        head_index_q <= book_first[select_book];
      end
      rotate_q <= rotate_start;
    end
  end

  always_ff @(posedge clk) begin
    if (head_valid) begin
      head_event_q <= entry_q[book_first[select_book]];
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign wait_sched_head_valid = head_valid_q;
  assign wait_sched_head_book  = head_book_q;
  assign wait_sched_head_event = head_event_q;

  always_comb begin
    for (int b = 0; b < NumBooks; b++) begin
      wait_sched_book_waiting[b] = book_count_q[b] != '0;
    end
  end

  assign wait_sched_free = free_count_q;

endmodule
