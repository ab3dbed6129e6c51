// =============================================================================
// sdw_ingress_hold.sv : hold buffer for beats of blocked books
// =============================================================================

module sdw_ingress_hold
  import sdw_pkg::*;
#(
    parameter int unsigned Entries = 8,
    parameter int unsigned DataW   = 232,

    localparam int unsigned IndexW = $clog2(Entries)
) (
    input logic clk,
    input logic rst_n,

    input logic [NumBooks-1:0] sched_ingress_block,

    input logic              ingress_hold_push,
    input book_t             ingress_hold_push_book,
    input logic  [DataW-1:0] ingress_hold_push_data,

    input logic              ingress_hold_pop,
    input logic [IndexW-1:0] ingress_hold_pop_index,

    output logic                hold_ingress_full,
    output logic [NumBooks-1:0] hold_ingress_book_held,

    output logic              hold_ingress_pick_valid,
    output logic [IndexW-1:0] hold_ingress_pick_index,
    output logic [ DataW-1:0] hold_ingress_pick_data
);

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------
  // Entries are kept packed from index 0 in arrival order. A pop closes the
  // gap by moving every later entry down by one, and a push fills the first
  // free entry after that.
  logic  [Entries-1:0]            valid_q;
  book_t                          book_q        [Entries];
  logic  [Entries-1:0][DataW-1:0] data_q;

  logic  [Entries-1:0]            valid_shifted;
  logic  [Entries-1:0]            shift;
  logic  [Entries-1:0]            push_here;
  logic  [Entries-1:0]            valid_next;

  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      shift[entry] = ingress_hold_pop && (IndexW'(entry) >= ingress_hold_pop_index);
      if (shift[entry]) begin
        valid_shifted[entry] = (entry < Entries - 1) ? valid_q[(entry+1)%Entries] : 1'b0;
      end else begin
        valid_shifted[entry] = valid_q[entry];
      end
    end

    for (int entry = 0; entry < Entries; entry++) begin
      push_here[entry] = ingress_hold_push && !valid_shifted[entry] &&
          ((entry == 0) || valid_shifted[(entry+Entries-1)%Entries]);
    end

    valid_next = valid_shifted | push_here;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (ingress_hold_push || ingress_hold_pop) begin
      valid_q <= valid_next;
    end
  end

  // Beat data, no reset
  for (genvar entry = 0; entry < Entries; entry++) begin : g_entry
    localparam int unsigned Above = (entry + 1) % Entries;

    always_ff @(posedge clk) begin
      if (push_here[entry]) begin
        book_q[entry] <= ingress_hold_push_book;
        data_q[entry] <= ingress_hold_push_data;
      end else if (shift[entry]) begin
        book_q[entry] <= book_q[Above];
        data_q[entry] <= data_q[Above];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Books held
  // ---------------------------------------------------------------------------
  always_comb begin
    hold_ingress_book_held = '0;
    for (int entry = 0; entry < Entries; entry++) begin
      if (valid_q[entry]) begin
        hold_ingress_book_held[book_q[entry]] = 1'b1;
      end
    end
  end

  assign hold_ingress_full = valid_q[Entries-1];

  // ---------------------------------------------------------------------------
  // Oldest startable entry
  // ---------------------------------------------------------------------------
  // Entries of one book share their block bit, so the lowest eligible index
  // is always the oldest beat of its book.
  logic [Entries-1:0] eligible;

  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      eligible[entry] = valid_q[entry] && !sched_ingress_block[book_q[entry]];
    end
  end

  // One-hot select keeps the data mux to an AND-OR tree
  logic [Entries-1:0] pick_onehot;

  assign pick_onehot = eligible & (~eligible + Entries'(1));

  always_comb begin
    hold_ingress_pick_valid = |eligible;
    hold_ingress_pick_index = '0;
    hold_ingress_pick_data  = '0;
    for (int entry = 0; entry < Entries; entry++) begin
      if (pick_onehot[entry]) begin
        hold_ingress_pick_index = hold_ingress_pick_index | IndexW'(entry);
        hold_ingress_pick_data  = hold_ingress_pick_data | data_q[entry];
      end
    end
  end

endmodule
