// =============================================================================
// sdw_sched_defer.sv : store changes deferred behind a slide
// =============================================================================

module sdw_sched_defer
  import sdw_pkg::*;
  import sdw_sched_pkg::*;
#(
    parameter int unsigned Entries  = 16,
    parameter int unsigned ParkIdxW = 4,

    localparam int unsigned IndexW = $clog2(Entries)
) (
    input logic clk,
    input logic rst_n,

    // Deferred changes of the event in S+4, change 0 first
    input logic          [1:0] sched_defer_push_valid,
    input logic          [1:0] sched_defer_push_patch,
    input book_side_t          sched_defer_push_side,
    input level_change_t [1:0] sched_defer_push_change,

    // Changes of the event in S+3 whose key is already deferred
    input  book_side_t       sched_defer_probe_side,
    input  key_t       [1:0] sched_defer_probe_key,
    output logic       [1:0] defer_sched_probe_hit,

    // Park entry of a record with unfinished changes, in the cycle it parks
    input logic                sched_defer_park_valid,
    input logic [ParkIdxW-1:0] sched_defer_park_index,

    // Clear of a book
    input logic  sched_defer_clear_valid,
    input book_t sched_defer_clear_book,

    // Sides that may apply their changes, their anchors, and a held write of
    // the head's key still waiting
    input logic [NumBookSides-1:0] sched_defer_side_free,
    output book_side_t              defer_sched_head_side,
    output key_t                    defer_sched_head_key,
    input  logic                    sched_defer_head_held,
    input logic [NumBookSides-1:0] sched_defer_anchor_valid,
    input key_t [NumBookSides-1:0] sched_defer_anchor_key,

    // Level store through slot B, result two cycles after the take
    output logic          defer_sched_store_valid,
    output book_side_t    defer_sched_store_side,
    output level_change_t defer_sched_store_change,
    input  logic          sched_defer_store_take,
    input  qty_t          sched_defer_store_qty_s6,
    input  count_t        sched_defer_store_count_s6,
    input  logic          sched_defer_store_wrap_s6,

    // Overflow store, of whose result only the level and flags are read
    output logic        defer_sched_ovf_valid,
    output ovf_op_t     defer_sched_ovf_op,
    input  logic        sched_defer_ovf_take,
    input  logic        sched_defer_ovf_result_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  ovf_result_t sched_defer_ovf_result,
    /* verilator lint_on UNUSEDSIGNAL */

    // Result of a change with a parked record
    output logic                defer_park_patch_valid,
    output logic [ParkIdxW-1:0] defer_park_patch_index,
    output logic                defer_park_patch_change,
    output qty_t                defer_park_patch_qty,
    output count_t              defer_park_patch_count,
    output logic                defer_park_patch_wrap,
    output logic                defer_park_patch_full,

    // Level count change of a change below the ladder
    output logic             defer_sched_total_valid,
    output book_side_t       defer_sched_total_side,
    output logic signed [2:0] defer_sched_total_delta,

    // Level lost by a change with no parked record
    output logic  defer_sched_lost_valid,
    output book_t defer_sched_lost_book,

    // Sides with a deferred change, books with an unfinished record, and
    // free entries after this cycle
    output logic [NumBookSides-1:0] defer_sched_side_busy,
    output logic [    NumBooks-1:0] defer_sched_book_busy,
    output logic [        IndexW:0] defer_sched_free
);

  typedef struct packed {
    logic                patch;
    logic                change;
    logic [ParkIdxW-1:0] park_index;
    book_side_t          side;
    level_change_t       delta;
  } defer_entry_t;

  typedef logic [IndexW:0] fill_t;

  defer_entry_t [Entries-1:0] entry_q;
  logic         [Entries-1:0] live_q;
  logic         [Entries-1:0] indexed_q;
  logic         [ IndexW-1:0] head_q;
  logic         [ IndexW-1:0] tail_q;
  fill_t                      fill_q;

  // ---------------------------------------------------------------------------
  // Occupied entries
  // ---------------------------------------------------------------------------
  logic         [Entries-1:0] occupied;
  logic         [ IndexW-1:0] offset [Entries];

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      offset[e]   = IndexW'(e) - head_q;
      occupied[e] = {1'b0, offset[e]} < fill_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Probe and busy sides
  // ---------------------------------------------------------------------------
  always_comb begin
    defer_sched_probe_hit = '0;
    defer_sched_side_busy = '0;
    defer_sched_book_busy = '0;
    for (int e = 0; e < Entries; e++) begin
      if (occupied[e] && live_q[e]) begin
        defer_sched_side_busy[entry_q[e].side] = 1'b1;
        if (entry_q[e].patch) defer_sched_book_busy[entry_q[e].side[BookSideW-1:1]] = 1'b1;
        for (int p = 0; p < 2; p++) begin
          if ((entry_q[e].side == sched_defer_probe_side) &&
              (entry_q[e].delta.key == sched_defer_probe_key[p])) begin
            defer_sched_probe_hit[p] = 1'b1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Head
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    DefIdle,
    DefStore,
    DefOvf
  } defer_state_e;

  defer_state_e      state_q;
  logic        [1:0] store_age_q;
  defer_entry_t      head;
  logic              head_present;
  logic              head_ready;
  store_loc_e        head_loc;
  logic              head_skip;
  logic              store_back;
  logic              ovf_back;
  logic              head_none;
  logic              pop;

  assign head         = entry_q[head_q];
  assign head_present = fill_q != '0;
  assign head_loc     = locate(
      sched_defer_anchor_valid[head.side], head.delta.key, sched_defer_anchor_key[head.side]
  );
  // A record must be parked before its result can patch it
  assign head_ready   = head_present && live_q[head_q] && (!head.patch || indexed_q[head_q]) &&
                        sched_defer_side_free[head.side] && !sched_defer_head_held;
  assign defer_sched_head_side = head.side;
  assign defer_sched_head_key  = head.delta.key;
  assign head_skip    = (state_q == DefIdle) && head_present && !live_q[head_q];

  assign defer_sched_store_valid  = (state_q == DefIdle) && head_ready && (head_loc == LocDeep);
  assign defer_sched_store_side   = head.side;
  assign defer_sched_store_change = head.delta;

  always_comb begin
    defer_sched_ovf_op           = '0;
    defer_sched_ovf_op.kind      = OvfUpdate;
    defer_sched_ovf_op.book_side = head.side;
    defer_sched_ovf_op.key       = head.delta.key;
    defer_sched_ovf_op.dqty      = head.delta.dqty;
    defer_sched_ovf_op.dcount    = head.delta.dcount;
  end

  assign defer_sched_ovf_valid = (state_q == DefIdle) && head_ready && (head_loc == LocOvf);

  // The slot B result is ready two cycles after the take
  assign store_back = (state_q == DefStore) && (store_age_q == 2'd1);
  assign ovf_back   = (state_q == DefOvf) && sched_defer_ovf_result_valid;
  // A key better than the window of a free side holds no level in either
  // store, because a live level there would be the touch and its slide would
  // still be pending. A slide that reused its word has emptied it, so the
  // change is dropped.
  assign head_none  = (state_q == DefIdle) && head_ready && (head_loc == LocHeld);
  assign pop        = head_skip || head_none || store_back || ovf_back;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= DefIdle;
      store_age_q <= '0;
    end else begin
      case (state_q)
        DefIdle: begin
          store_age_q <= '0;
          if (defer_sched_store_valid && sched_defer_store_take) begin
            state_q <= DefStore;
          end else if (defer_sched_ovf_valid && sched_defer_ovf_take) begin
            state_q <= DefOvf;
          end
        end

        DefStore: begin
          store_age_q <= store_age_q + 2'd1;
          if (store_back) state_q <= DefIdle;
        end

        DefOvf: begin
          if (ovf_back) state_q <= DefIdle;
        end

        default: state_q <= DefIdle;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  // A head dropped by a clear while its change is out keeps its slot until
  // the result returns, and the result is then discarded.
  logic   result_valid;
  logic   result_live;
  qty_t   result_qty;
  count_t result_count;
  logic   result_wrap;
  logic   result_full;
  logic   signed [2:0] result_delta;

  always_comb begin
    result_valid = store_back || ovf_back || head_none;
    result_live  = result_valid && live_q[head_q];
    result_delta = '0;
    if (head_none) begin
      result_qty   = '0;
      result_count = '0;
      result_wrap  = 1'b0;
      result_full  = 1'b0;
    end else if (store_back) begin
      result_qty   = sched_defer_store_qty_s6;
      result_count = sched_defer_store_count_s6;
      result_wrap  = sched_defer_store_wrap_s6;
      result_full  = 1'b0;
      if ((head.delta.dcount == 2'b01) && (sched_defer_store_count_s6 == count_t'(1))) begin
        result_delta = 3'sd1;
      end else if ((head.delta.dcount == 2'b11) && (sched_defer_store_count_s6 == '0)) begin
        result_delta = -3'sd1;
      end
    end else begin
      result_qty   = sched_defer_ovf_result.level0.qty;
      result_count = sched_defer_ovf_result.level0.count;
      result_wrap  = sched_defer_ovf_result.qty_wrap;
      result_full  = sched_defer_ovf_result.full;
      result_delta = $signed({2'b00, sched_defer_ovf_result.created}) -
                     $signed({2'b00, sched_defer_ovf_result.emptied});
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      defer_park_patch_valid  <= 1'b0;
      defer_sched_total_valid <= 1'b0;
      defer_sched_lost_valid  <= 1'b0;
    end else begin
      defer_park_patch_valid  <= result_live && head.patch;
      defer_sched_total_valid <= result_live && head.patch;
      defer_sched_lost_valid  <= result_live && !head.patch && result_full;
    end
  end

  always_ff @(posedge clk) begin
    if (result_valid) begin
      defer_park_patch_index  <= head.park_index;
      defer_park_patch_change <= head.change;
      defer_park_patch_qty    <= result_qty;
      defer_park_patch_count  <= result_count;
      defer_park_patch_wrap   <= result_wrap;
      defer_park_patch_full   <= result_full;
      defer_sched_total_side  <= head.side;
      defer_sched_total_delta <= result_delta;
      defer_sched_lost_book   <= head.side[BookSideW-1:1];
    end
  end

  // ---------------------------------------------------------------------------
  // Queue
  // ---------------------------------------------------------------------------
  logic  [1:0] push_now;
  fill_t       push_count;
  fill_t       fill_next;

  always_comb begin
    push_now   = sched_defer_push_valid;
    push_count = fill_t'(push_now[0]) + fill_t'(push_now[1]);
    fill_next  = fill_q + push_count - fill_t'(pop);
  end

  assign defer_sched_free = fill_t'(Entries) - fill_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
      tail_q <= '0;
      fill_q <= '0;
    end else begin
      if (pop) head_q <= head_q + 1'b1;
      tail_q <= tail_q + IndexW'(push_count);
      fill_q <= fill_next;
    end
  end

  // Entries are written at the tail, marked with their park entry once the
  // record parks, and dropped by a clear of their book
  logic [Entries-1:0] index_now;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      index_now[e] = occupied[e] && entry_q[e].patch && !indexed_q[e] && sched_defer_park_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q    <= '0;
      indexed_q <= '0;
    end else begin
      for (int e = 0; e < Entries; e++) begin
        if (index_now[e]) indexed_q[e] <= 1'b1;
        if (occupied[e] && sched_defer_clear_valid &&
            (entry_q[e].side[BookSideW-1:1] == sched_defer_clear_book)) begin
          live_q[e] <= 1'b0;
        end
      end
      if (push_now[0]) begin
        live_q[tail_q]    <= 1'b1;
        indexed_q[tail_q] <= 1'b0;
      end
      if (push_now[1]) begin
        live_q[tail_q+IndexW'(push_now[0])]    <= 1'b1;
        indexed_q[tail_q+IndexW'(push_now[0])] <= 1'b0;
      end
    end
  end

  // Payload is guarded by the fill count
  always_ff @(posedge clk) begin
    for (int e = 0; e < Entries; e++) begin
      if (index_now[e]) entry_q[e].park_index <= sched_defer_park_index;
    end
    if (push_now[0]) begin
      entry_q[tail_q] <= '{
          patch: sched_defer_push_patch[0],
          change: 1'b0,
          park_index: '0,
          side: sched_defer_push_side,
          delta: sched_defer_push_change[0]
      };
    end
    if (push_now[1]) begin
      entry_q[tail_q+IndexW'(push_now[0])] <= '{
          patch: sched_defer_push_patch[1],
          change: 1'b1,
          park_index: '0,
          side: sched_defer_push_side,
          delta: sched_defer_push_change[1]
      };
    end
  end

endmodule
