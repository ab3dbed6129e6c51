// =============================================================================
// sdw_sched_park.sv : event records parked behind a sliding book
// =============================================================================

module sdw_sched_park
  import sdw_pkg::*;
#(
    parameter int unsigned Depth = 16,

    localparam int unsigned PtrW = $clog2(Depth)
) (
    input logic clk,
    input logic rst_n,

    input logic                       sched_park_valid,
    input event_done_t                sched_park_done,
    input logic                       sched_park_force,
    input logic        [         1:0] sched_park_wait,
    input logic        [NumBooks-1:0] sched_park_hold,
    input logic        [NumBooks-1:0] sched_park_lost_books,

    // Results of deferred changes, and books whose waits a clear cancels
    input logic            sched_park_patch_valid,
    input logic [PtrW-1:0] sched_park_patch_index,
    input logic            sched_park_patch_change,
    input qty_t            sched_park_patch_qty,
    input count_t          sched_park_patch_count,
    input logic            sched_park_patch_wrap,
    input logic            sched_park_patch_full,
    input logic            sched_park_release_valid,
    input book_t           sched_park_release_book,

    output logic                       park_egress_valid,
    output event_done_t                park_egress_done,
    output logic        [NumBooks-1:0] park_sched_book_parked,
    output logic        [    PtrW-1:0] park_sched_tail,
    output logic        [        PtrW:0] park_sched_free
);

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
  logic        [   Depth-1:0][1:0] wait_q;

  event_done_t                head;
  book_t                      in_book;
  logic                       direct;
  logic                       push;
  logic                       pop;
  logic                       in_clear;
  logic                       head_clear;

  assign head = entry_q[head_q];
  assign in_book = sched_park_done.ev.book;
  assign in_clear = sched_park_done.ev.event_type == EvClear;
  assign head_clear = head.ev.event_type == EvClear;

  // A record leaves at once unless it is parked or its book already has a
  // record waiting, so the records of one book keep their order
  assign direct  = sched_park_valid && !sched_park_force && (book_fill_q[in_book] == '0) &&
                   (!lost_q[in_book] || in_clear);
  assign push = sched_park_valid && !direct;
  assign pop = (fill_q != '0) && !sched_park_hold[head.ev.book] && (wait_q[head_q] == '0) &&
               !direct;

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

  assign park_sched_tail = tail_q;
  assign park_sched_free = fill_t'(Depth) - (fill_q + fill_t'(push));

  // ---------------------------------------------------------------------------
  // Unfinished changes
  // ---------------------------------------------------------------------------
  // A record parked with a deferred change leaves only once the change's
  // result has been written into it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else begin
      for (int e = 0; e < Depth; e++) begin
        if (sched_park_patch_valid && (sched_park_patch_index == PtrW'(e))) begin
          wait_q[e][sched_park_patch_change] <= 1'b0;
        end
        if (sched_park_release_valid && (entry_q[e].ev.book == sched_park_release_book)) begin
          wait_q[e] <= '0;
        end
      end
      if (push) begin
        wait_q[tail_q] <= (sched_park_release_valid && (in_book == sched_park_release_book)) ?
                          2'b00 : sched_park_wait;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      entry_q[tail_q] <= sched_park_done;
    end
    if (sched_park_patch_valid) begin
      if (sched_park_patch_change) begin
        entry_q[sched_park_patch_index].change1.qty   <= sched_park_patch_qty;
        entry_q[sched_park_patch_index].change1.count <= sched_park_patch_count;
      end else begin
        entry_q[sched_park_patch_index].change0.qty   <= sched_park_patch_qty;
        entry_q[sched_park_patch_index].change0.count <= sched_park_patch_count;
      end
      if (sched_park_patch_wrap) begin
        entry_q[sched_park_patch_index].ev.stale <= 1'b1;
        entry_q[sched_park_patch_index].ev.error <= ErrQtyOvf;
      end else if (sched_park_patch_full) begin
        entry_q[sched_park_patch_index].ev.stale <= 1'b1;
        if (entry_q[sched_park_patch_index].ev.error == ErrNone) begin
          entry_q[sched_park_patch_index].ev.error <= ErrOvfFull;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Level lost by a spill
  // ---------------------------------------------------------------------------
  // The first record of the book after the slide carries the error. A clear
  // record never does, and it forgets the mark of its book, because the lost
  // level belongs to the epoch that the clear ends.
  event_done_t head_patched;
  logic        patch;
  logic        forget;
  book_t       forget_book;

  assign patch = pop && lost_q[head.ev.book] && !head_clear;
  assign forget = (direct && in_clear) || (pop && head_clear);
  assign forget_book = direct ? in_book : head.ev.book;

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
        if (forget && (forget_book == book_t'(b))) lost_q[b] <= 1'b0;
        if (sched_park_lost_books[b]) lost_q[b] <= 1'b1;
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
      park_sched_book_parked[b] = book_fill_q[b] != '0;
    end
  end

endmodule
