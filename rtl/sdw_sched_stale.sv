// =============================================================================
// sdw_sched_stale.sv : stale books and their requests to ingress
// =============================================================================

module sdw_sched_stale
  import sdw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Errors of the event path, S+4 to S+6
    input logic   sched_stale_raise_s4,
    input book_t  sched_stale_book_s4,
    input epoch_t sched_stale_epoch_s4,
    input logic   sched_stale_raise_s5,
    input book_t  sched_stale_book_s5,
    input epoch_t sched_stale_epoch_s5,
    input logic   sched_stale_raise_s6,
    input book_t  sched_stale_book_s6,
    input epoch_t sched_stale_epoch_s6,

    // Levels lost by a slide, under the epoch the scheduler holds
    input logic [NumBooks-1:0] sched_stale_lost_books,

    // Clear in S+3
    input logic   sched_stale_clear_valid,
    input book_t  sched_stale_clear_book,
    input epoch_t sched_stale_clear_epoch,

    output logic       [NumBooks-1:0] stale_sched_flags,
    output epoch_t     [NumBooks-1:0] stale_sched_epoch,
    output stale_req_t                sched_ingress_stale
);

  logic   stale_q        [NumBooks];
  epoch_t book_epoch_q   [NumBooks];
  logic   pending_q      [NumBooks];
  epoch_t pending_epoch_q[NumBooks];

  // ---------------------------------------------------------------------------
  // Stale flags
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < NumBooks; b++) begin
        stale_q[b]      <= 1'b0;
        book_epoch_q[b] <= '0;
      end
    end else begin
      for (int b = 0; b < NumBooks; b++) begin
        if (sched_stale_raise_s4 && (sched_stale_book_s4 == book_t'(b)) &&
            (sched_stale_epoch_s4 == book_epoch_q[b])) begin
          stale_q[b] <= 1'b1;
        end
        if (sched_stale_raise_s5 && (sched_stale_book_s5 == book_t'(b)) &&
            (sched_stale_epoch_s5 == book_epoch_q[b])) begin
          stale_q[b] <= 1'b1;
        end
        if (sched_stale_raise_s6 && (sched_stale_book_s6 == book_t'(b)) &&
            (sched_stale_epoch_s6 == book_epoch_q[b])) begin
          stale_q[b] <= 1'b1;
        end
        if (sched_stale_lost_books[b]) begin
          stale_q[b] <= 1'b1;
        end
        if (sched_stale_clear_valid && (sched_stale_clear_book == book_t'(b))) begin
          stale_q[b]      <= 1'b0;
          book_epoch_q[b] <= sched_stale_clear_epoch;
        end
      end
    end
  end

  always_comb begin
    for (int b = 0; b < NumBooks; b++) begin
      stale_sched_flags[b] = stale_q[b];
      stale_sched_epoch[b] = book_epoch_q[b];
    end
  end

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------
  // One request per cycle, lowest book first, and requests of one book merge
  logic  request_found;
  book_t request_book;

  always_comb begin
    request_found = 1'b0;
    request_book  = '0;
    for (int b = NumBooks - 1; b >= 0; b--) begin
      if (pending_q[b]) begin
        request_found = 1'b1;
        request_book  = book_t'(b);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < NumBooks; b++) begin
        pending_q[b]       <= 1'b0;
        pending_epoch_q[b] <= '0;
      end
      sched_ingress_stale <= '0;
    end else begin
      sched_ingress_stale <= '{
          valid: request_found,
          book: request_book,
          epoch: pending_epoch_q[request_book]
      };
      for (int b = 0; b < NumBooks; b++) begin
        if (request_found && (request_book == book_t'(b))) begin
          pending_q[b] <= 1'b0;
        end
        if (sched_stale_raise_s4 && (sched_stale_book_s4 == book_t'(b))) begin
          pending_q[b]       <= 1'b1;
          pending_epoch_q[b] <= sched_stale_epoch_s4;
        end else if (sched_stale_raise_s5 && (sched_stale_book_s5 == book_t'(b))) begin
          pending_q[b]       <= 1'b1;
          pending_epoch_q[b] <= sched_stale_epoch_s5;
        end else if (sched_stale_raise_s6 && (sched_stale_book_s6 == book_t'(b))) begin
          pending_q[b]       <= 1'b1;
          pending_epoch_q[b] <= sched_stale_epoch_s6;
        end else if (sched_stale_lost_books[b]) begin
          pending_q[b]       <= 1'b1;
          pending_epoch_q[b] <= book_epoch_q[b];
        end
      end
    end
  end

endmodule
