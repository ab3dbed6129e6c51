// =============================================================================
// sdw_snap_queue.sv : pending walk records and their output beat
// =============================================================================

module sdw_snap_queue
  import sdw_pkg::*;
#(
    parameter int unsigned QueueDepth   = 4,
    parameter int unsigned StarveCycles = 16,
    parameter int unsigned FlightW      = 5
) (
    input logic clk,
    input logic rst_n,

    // Event starts, and event records queued by egress
    input logic        egress_queue_start_valid,
    input book_t       egress_queue_start_book,
    input logic        egress_queue_record_valid,
    input book_t       egress_queue_record_book,
    input logic        egress_queue_record_side,
    input logic        egress_queue_record_clear,
    input logic  [1:0] egress_queue_change_valid,
    input key_t  [1:0] egress_queue_change_key,

    // Walk state and record pushes
    input logic                 walk_queue_active,
    input logic                 walk_queue_begin_sent,
    input book_t                walk_queue_book,
    input logic                 walk_queue_side,
    input logic                 walk_queue_start,
    input logic                 walk_queue_end,
    input logic                 walk_queue_read,
    input key_t                 walk_queue_read_key,
    input logic                 walk_queue_read_dropped,
    input logic                 walk_queue_ovf,
    input level_t               walk_queue_ovf_level,
    input logic                 walk_queue_ovf_dropped,
    input logic   [FlightW-1:0] walk_queue_ovf_wait,

    // Queue state and snoop results
    output logic               queue_walk_room,
    output logic               queue_walk_begin_taken,
    output logic               queue_walk_end_taken,
    output logic               queue_walk_book_record,
    output logic               queue_walk_clear,
    output logic [        1:0] queue_walk_change_hit,
    output logic [FlightW-1:0] queue_walk_flight,

    // Level read responses
    input logic   sched_queue_read_valid_r1,
    input qty_t   sched_queue_read_qty_r1,
    input count_t sched_queue_read_count_r1,

    // Walk records
    output logic             queue_egress_valid,
    output logic [BeatW-1:0] queue_egress_beat,
    output logic             queue_egress_urgent,
    input  logic             egress_queue_stalled,
    input  logic             egress_queue_take
);

  localparam int unsigned EntryIdxW = (QueueDepth > 1) ? $clog2(QueueDepth) : 1;
  localparam int unsigned DepthW = $clog2(QueueDepth + 1);
  localparam int unsigned StarveW = $clog2(StarveCycles + 1);
  localparam int unsigned IndexW = 16;

  typedef logic [EntryIdxW-1:0] slot_t;
  typedef logic [DepthW-1:0] depth_t;
  typedef logic [StarveW-1:0] starve_t;
  typedef logic [IndexW-1:0] index_t;
  typedef logic [FlightW-1:0] flight_t;

  // Pending walk record. A level entry is allocated when its read is issued
  // and filled by the response. SNAP_END also waits for the events in flight
  // when it is queued, because the walk may have seen their store writes (a
  // clear, for one) and their records must come first.
  typedef struct packed {
    record_kind_e kind;
    logic         side;
    logic         filled;
    logic         dropped;
    flight_t      wait_records;
  } entry_ctrl_t;

  typedef struct packed {
    key_t   key;
    qty_t   qty;
    count_t count;
  } entry_data_t;

  // ---------------------------------------------------------------------------
  // Events in flight
  // ---------------------------------------------------------------------------
  // Each book counts its events from start to record. A walk record waits
  // until every event of its book that was in flight at the read has queued
  // its record, so that such an event either names the level before the walk
  // record leaves or left the level alone.
  flight_t [NumBooks-1:0] flight_q;
  logic                   book_record;
  flight_t                flight_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q <= '0;
    end else begin
      for (int b = 0; b < NumBooks; b++) begin
        if ((egress_queue_start_valid && (egress_queue_start_book == book_t'(b))) !=
            (egress_queue_record_valid && (egress_queue_record_book == book_t'(b)))) begin
          flight_q[b] <= (egress_queue_start_valid && (egress_queue_start_book == book_t'(b))) ?
                         flight_q[b] + flight_t'(1) : flight_q[b] - flight_t'(1);
        end
      end
    end
  end

  assign book_record = egress_queue_record_valid && (egress_queue_record_book == walk_queue_book);

  function automatic flight_t wait_next(input flight_t count, input logic record);
    return (record && (count != '0)) ? count - flight_t'(1) : count;
  endfunction

  assign flight_now             = wait_next(flight_q[walk_queue_book], book_record);

  assign queue_walk_book_record = book_record;
  assign queue_walk_flight      = flight_now;

  // ---------------------------------------------------------------------------
  // Event snoop
  // ---------------------------------------------------------------------------
  // Every applied event of the walked book names the levels it changed. A
  // pending walk record of such a level is dropped, because the event's own
  // record already carries the level.
  logic [1:0][1:0] side_hit;
  logic            clear_seen;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      for (int c = 0; c < 2; c++) begin
        side_hit[s][c] = book_record && egress_queue_change_valid[c] &&
                         (egress_queue_record_side == s[0]) && walk_queue_active;
      end
    end
  end

  function automatic logic snooped(input logic [1:0] hit, input key_t [1:0] hit_key,
                                   input key_t key);
    return (hit[0] && (hit_key[0] == key)) || (hit[1] && (hit_key[1] == key));
  endfunction

  // A clear queued after SNAP_BEGIN ends the walk and drops every pending level
  assign clear_seen = book_record && egress_queue_record_clear && walk_queue_begin_sent &&
                      walk_queue_active;

  assign queue_walk_clear = clear_seen;
  assign queue_walk_change_hit = side_hit[walk_queue_side];

  // ---------------------------------------------------------------------------
  // Record queue
  // ---------------------------------------------------------------------------
  entry_ctrl_t [QueueDepth-1:0] entry_ctrl_q;
  entry_data_t [QueueDepth-1:0] entry_data_q;
  slot_t                        head_q;
  slot_t                        tail_q;
  depth_t                       count_q;

  logic                         alloc;
  entry_ctrl_t                  alloc_ctrl;
  entry_data_t                  alloc_data;
  slot_t                        fill_slot;
  logic                         fill;
  entry_ctrl_t                  head_ctrl;
  entry_data_t                  head_data;
  logic                         head_ready;
  logic                         head_drop;
  logic                         pop;

  assign queue_walk_room = (count_q < depth_t'(QueueDepth));
  assign alloc = walk_queue_start || walk_queue_read || walk_queue_ovf || walk_queue_end;

  always_comb begin
    alloc_ctrl        = '0;
    alloc_data        = '0;
    alloc_ctrl.side   = walk_queue_side;
    alloc_ctrl.filled = 1'b1;
    if (walk_queue_start) begin
      alloc_ctrl.kind = RecSnapBegin;
    end else if (walk_queue_end) begin
      alloc_ctrl.kind         = RecSnapEnd;
      alloc_ctrl.wait_records = flight_now;
    end else if (walk_queue_read) begin
      alloc_ctrl.kind = RecSnapLevel;
      alloc_ctrl.filled = 1'b0;
      alloc_ctrl.dropped = walk_queue_read_dropped || clear_seen ||
          snooped(queue_walk_change_hit, egress_queue_change_key, walk_queue_read_key);
      alloc_ctrl.wait_records = flight_now;
      alloc_data.key = walk_queue_read_key;
    end else begin
      alloc_ctrl.kind = RecSnapLevel;
      alloc_ctrl.dropped = walk_queue_ovf_dropped || clear_seen ||
          snooped(queue_walk_change_hit, egress_queue_change_key, walk_queue_ovf_level.key);
      alloc_ctrl.wait_records = wait_next(walk_queue_ovf_wait, book_record);
      alloc_data = '{
          key: walk_queue_ovf_level.key,
          qty: walk_queue_ovf_level.qty,
          count: walk_queue_ovf_level.count
      };
    end
  end

  // Slots of reads in flight, filled in order of issue
  logic   slots_empty;
  // The slot queue has a place for every queue entry, so it never fills
  /* verilator lint_off UNUSEDSIGNAL */
  logic   slots_full;
  depth_t slots_level;
  /* verilator lint_on UNUSEDSIGNAL */

  sdw_fifo #(
      .WIDTH(EntryIdxW),
      .DEPTH(QueueDepth)
  ) u_read_slots (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (walk_queue_read),
      .push_data(tail_q),
      .pop      (sched_queue_read_valid_r1),
      .pop_data (fill_slot),
      .empty    (slots_empty),
      .full     (slots_full),
      .level    (slots_level)
  );

  assign fill = sched_queue_read_valid_r1 && !slots_empty;

  // A level that the walk sees pass through count 0 is not sent
  assign head_ctrl = entry_ctrl_q[head_q];
  assign head_data = entry_data_q[head_q];
  assign head_ready = (count_q != '0) && head_ctrl.filled && (head_ctrl.wait_records == '0);
  assign head_drop  = (count_q != '0) && head_ctrl.filled && (head_ctrl.kind == RecSnapLevel) &&
                      head_ctrl.dropped;
  assign pop = head_drop || egress_queue_take;

  function automatic slot_t next_slot(input slot_t slot);
    return (slot == slot_t'(QueueDepth - 1)) ? '0 : slot + slot_t'(1);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_ctrl_q <= '0;
      head_q       <= '0;
      tail_q       <= '0;
      count_q      <= '0;
    end else begin
      for (int e = 0; e < QueueDepth; e++) begin
        entry_ctrl_q[e].wait_records <= wait_next(entry_ctrl_q[e].wait_records, book_record);
        if ((entry_ctrl_q[e].kind == RecSnapLevel) && (clear_seen || snooped(
                side_hit[entry_ctrl_q[e].side], egress_queue_change_key, entry_data_q[e].key
            ))) begin
          entry_ctrl_q[e].dropped <= 1'b1;
        end
      end
      if (fill) begin
        entry_ctrl_q[fill_slot].filled <= 1'b1;
        if (sched_queue_read_count_r1 == '0) entry_ctrl_q[fill_slot].dropped <= 1'b1;
      end
      if (alloc) begin
        entry_ctrl_q[tail_q] <= alloc_ctrl;
        tail_q <= next_slot(tail_q);
      end
      if (pop) begin
        head_q <= next_slot(head_q);
      end
      if (alloc != pop) begin
        count_q <= alloc ? count_q + depth_t'(1) : count_q - depth_t'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fill) begin
      entry_data_q[fill_slot].qty   <= sched_queue_read_qty_r1;
      entry_data_q[fill_slot].count <= sched_queue_read_count_r1;
    end
    if (alloc) begin
      entry_data_q[tail_q] <= alloc_data;
    end
  end

  assign queue_walk_begin_taken = egress_queue_take && (head_ctrl.kind == RecSnapBegin);
  assign queue_walk_end_taken   = egress_queue_take && (head_ctrl.kind == RecSnapEnd);

  // ---------------------------------------------------------------------------
  // Level records sent per side
  // ---------------------------------------------------------------------------
  index_t [1:0] level_count_q;
  logic         level_taken;

  assign level_taken = egress_queue_take && (head_ctrl.kind == RecSnapLevel);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_count_q <= '0;
    end else if (walk_queue_start) begin
      level_count_q <= '0;
    end else if (level_taken) begin
      level_count_q[head_ctrl.side] <= level_count_q[head_ctrl.side] + index_t'(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Starvation
  // ---------------------------------------------------------------------------
  // A walk record that has waited StarveCycles may take a beat behind a busy
  // queue, but only once the consumer has held m_axis_tready low during the
  // wait. While the output runs freely a forced beat would push event records
  // past their bound, so the walk then waits for a free slot however long.
  starve_t starve_q;
  logic    stalled_q;
  logic    urgent_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      starve_q  <= '0;
      stalled_q <= 1'b0;
      urgent_q  <= 1'b0;
    end else if (queue_egress_valid || (starve_q != '0) || stalled_q || urgent_q) begin
      if (queue_egress_valid && !urgent_q) begin
        if (starve_q != starve_t'(StarveCycles - 1)) starve_q <= starve_q + starve_t'(1);
      end else begin
        starve_q <= '0;
      end
      stalled_q <= queue_egress_valid && !urgent_q && (stalled_q || egress_queue_stalled);
      urgent_q <= queue_egress_valid &&
                  (urgent_q || ((starve_q == starve_t'(StarveCycles - 1)) && stalled_q));
    end
  end

  assign queue_egress_urgent = urgent_q;

  // ---------------------------------------------------------------------------
  // Output beat
  // ---------------------------------------------------------------------------
  // The index and the level counts are taken as the record leaves, so that
  // dropped levels are not counted. Egress fills in the sequence of begin
  // and end records.
  snap_level_record_t level_beat;
  snap_mark_record_t  mark_beat;

  always_comb begin
    level_beat       = '0;
    level_beat.kind  = RecSnapLevel;
    level_beat.side  = head_ctrl.side;
    level_beat.book  = book_field_t'(walk_queue_book);
    level_beat.count = head_data.count;
    level_beat.price = key_to_price(head_ctrl.side, head_data.key);
    level_beat.qty   = head_data.qty;
    level_beat.index = level_count_q[head_ctrl.side];

    mark_beat        = '0;
    mark_beat.kind   = head_ctrl.kind;
    mark_beat.book   = book_field_t'(walk_queue_book);
    if (head_ctrl.kind == RecSnapEnd) begin
      mark_beat.bid_levels = level_count_q[SideBid];
      mark_beat.ask_levels = level_count_q[SideAsk];
    end
  end

  assign queue_egress_valid = head_ready && !head_drop;
  assign queue_egress_beat  = (head_ctrl.kind == RecSnapLevel) ? level_beat : mark_beat;

endmodule
