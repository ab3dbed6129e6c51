// =============================================================================
// sdw_sched_park.sv : event records parked behind a sliding book
// =============================================================================

module sdw_sched_park
  import sdw_pkg::*;
#(
    parameter int unsigned Depth = 8
) (
    input logic clk,
    input logic rst_n,

    input logic                       sched_park_valid,
    input event_done_t                sched_park_done,
    input logic                       sched_park_force,
    input logic        [NumBooks-1:0] sched_park_hold,
    input logic                       sched_park_lost_valid,
    input book_t                      sched_park_lost_book,

    output logic                       park_egress_valid,
    output event_done_t                park_egress_done,
    output logic        [NumBooks-1:0] park_sched_book_parked
);

  localparam int unsigned PtrW = $clog2(Depth);

  typedef logic [PtrW:0] fill_t;

  // ---------------------------------------------------------------------------
  // Queue
  // ---------------------------------------------------------------------------
  event_done_t [   Depth-1:0] entry_q;
  logic        [    PtrW-1:0] head_q;
  logic        [    PtrW-1:0] tail_q;
  fill_t                      fill_q;
  fill_t       [NumBooks-1:0] book_fill_q;
  logic        [NumBooks-1:0] lost_q;

  event_done_t                head;
  book_t                      in_book;
  logic                       direct;
  logic                       push;
  logic                       pop;

  assign head = entry_q[head_q];
  assign in_book = sched_park_done.ev.book;

  // A record leaves at once unless it is parked or its book already has a
  // record waiting, so the records of one book keep their order
  assign direct  = sched_park_valid && !sched_park_force && (book_fill_q[in_book] == '0) &&
                   !lost_q[in_book];
  assign push = sched_park_valid && !direct;
  assign pop = (fill_q != '0) && !sched_park_hold[head.ev.book] && !direct;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q      <= '0;
      tail_q      <= '0;
      fill_q      <= '0;
      book_fill_q <= '0;
    end else begin
      if (push) tail_q <= tail_q + 1'b1;
      if (pop) head_q <= head_q + 1'b1;
      fill_q <= fill_q + fill_t'(push) - fill_t'(pop);
      for (int b = 0; b < NumBooks; b++) begin
        book_fill_q[b] <= book_fill_q[b] + fill_t'(push && (in_book == book_t'(b))) -
                          fill_t'(pop && (head.ev.book == book_t'(b)));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push) entry_q[tail_q] <= sched_park_done;
  end

  // ---------------------------------------------------------------------------
  // Level lost by a spill
  // ---------------------------------------------------------------------------
  // The first record of the book after the slide carries the error
  event_done_t head_patched;
  logic        patch;

  assign patch = pop && lost_q[head.ev.book];

  always_comb begin
    head_patched = head;
    if (patch) begin
      head_patched.ev.stale = 1'b1;
      if (head.ev.error == ErrNone) head_patched.ev.error = ErrOvfFull;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_q <= '0;
    end else begin
      for (int b = 0; b < NumBooks; b++) begin
        if (patch && (head.ev.book == book_t'(b))) lost_q[b] <= 1'b0;
        if (sched_park_lost_valid && (sched_park_lost_book == book_t'(b))) lost_q[b] <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output register
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_egress_valid <= 1'b0;
    end else begin
      park_egress_valid <= direct || pop;
    end
  end

  always_ff @(posedge clk) begin
    if (direct) begin
      park_egress_done <= sched_park_done;
    end else if (pop) begin
      park_egress_done <= head_patched;
    end
  end

  always_comb begin
    for (int b = 0; b < NumBooks; b++) begin
      park_sched_book_parked[b] = (book_fill_q[b] != '0) || lost_q[b];
    end
  end

endmodule
