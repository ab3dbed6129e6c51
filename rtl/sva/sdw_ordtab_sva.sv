// =============================================================================
// sdw_ordtab_sva.sv : order table checker, bound into sdw_ordtab
// =============================================================================

// The checker samples rst_n synchronously for disable iff, which the design
// also uses as its asynchronous reset.
/* verilator lint_off SYNCASYNCNET */
module sdw_ordtab_sva
  import sdw_pkg::*;
(
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         ingress_ordtab_valid_s0,
    input logic                                         ordtab_ingress_init_done,
    input logic                                         stale_valid,
    input logic                                         sched_valid_s3,
    input error_e                                       sched_error_s3,
    input logic                                         sched_drop_s3,
    input logic                                         sched_change0_valid_s3,
    input logic                                         sched_change1_valid_s3,
    input logic          [ StashIdxW:0]                 ordtab_regs_stash_count,
    input event_type_e                                  event_type_s0,
    input logic                                         event_drop_s0,
    input book_t                                        event_book_s0,
    input logic          [         1:0]                 ram_read,
    input logic          [         1:0]                 ram_write,
    input ord_set_t      [         1:0]                 ram_addr,
    input logic          [         1:0][OrdSetBits-1:0] ram_wdata,
    input logic          [         1:0][OrdSetBits-1:0] ram_rdata,
    input logic          [         1:0]                 event_read,
    input logic          [         1:0]                 event_write,
    input logic          [         1:0]                 scrub_read,
    input logic          [         1:0]                 scrub_write,
    input ord_set_t      [         1:0]                 scrub_pointer,
    input ord_set_data_t [         1:0]                 scrub_wdata,
    input logic          [NumBooks-1:0]                 clear_block,
    input logic          [        15:0]                 scrub_passes,
    input logic                                         wbuf_valid_q,
    input logic                                         wbuf_due_q,
    input logic                                         write_load_s2,
    input ord_set_data_t                                write_data_s2,
    input epoch_t        [NumBooks-1:0]                 ingress_ordtab_epochs,
    input logic                                         lookup_s2,
    input book_t                                        event_book_s2,
    input logic          [NumBooks-1:0]                 book_stale_s2,
    input logic                                         stash_update_s2,
    input logic          [ OrdWays*2:0]                 cand_match
);

  localparam int unsigned NumHalves = 2;

  ord_set_data_t [NumHalves-1:0] write_set;
  logic          [NumHalves-1:0] write_duplicate;

  always_comb begin
    for (int h = 0; h < NumHalves; h++) begin
      write_set[h] = ord_set_data_t'(ram_wdata[h]);
    end
  end

  // A set leaves the resolve stage holding live ways only
  logic write_dead_way;

  always_comb begin
    write_dead_way = 1'b0;
    for (int i = 0; i < OrdWays; i++) begin
      if (write_data_s2[i].valid
          && ((write_data_s2[i].epoch != ingress_ordtab_epochs[write_data_s2[i].book])
          || book_stale_s2[write_data_s2[i].book])) begin
        write_dead_way = 1'b1;
      end
    end
  end

  // Two valid ways of one book and epoch with one order ID
  always_comb begin
    for (int h = 0; h < NumHalves; h++) begin
      write_duplicate[h] = 1'b0;
      for (int i = 0; i < OrdWays; i++) begin
        for (int j = i + 1; j < OrdWays; j++) begin
          if (write_set[h][i].valid && write_set[h][j].valid
              && (write_set[h][i].book == write_set[h][j].book)
              && (write_set[h][i].epoch == write_set[h][j].epoch)
              && (write_set[h][i].order_id == write_set[h][j].order_id)) begin
            write_duplicate[h] = 1'b1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  a_input_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
    ingress_ordtab_valid_s0 |=> !ingress_ordtab_valid_s0);

  a_input_after_init :
  assert property (@(posedge clk) disable iff (!rst_n)
    ingress_ordtab_valid_s0 |-> ordtab_ingress_init_done);

  // ---------------------------------------------------------------------------
  // Table
  // ---------------------------------------------------------------------------
  a_init_done_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
    ordtab_ingress_init_done |=> ordtab_ingress_init_done);

  a_half0_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(ram_read[0] && ram_write[0]));

  a_half1_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(ram_read[1] && ram_write[1]));

  a_no_duplicate_way0 :
  assert property (@(posedge clk) disable iff (!rst_n)
    ram_write[0] && ordtab_ingress_init_done |-> !write_duplicate[0]);

  a_no_duplicate_way1 :
  assert property (@(posedge clk) disable iff (!rst_n)
    ram_write[1] && ordtab_ingress_init_done |-> !write_duplicate[1]);

  a_write_live_ways :
  assert property (@(posedge clk) disable iff (!rst_n) write_load_s2 |-> !write_dead_way);

  a_wbuf_not_overrun :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_load_s2 |-> !(wbuf_valid_q && !wbuf_due_q));

  a_single_match :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_s2 |-> $onehot0(cand_match));

  a_stash_count_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    ordtab_regs_stash_count <= (StashIdxW + 1)'(StashEntries));

  // ---------------------------------------------------------------------------
  // Scrubber history
  // ---------------------------------------------------------------------------
  // Per half: the set of the last scrub read and its data, whether any write or
  // an event write reached that set since, whether the set at the pointer is
  // done, and how many sets the pointer passed since the last counted pass.
  localparam int unsigned HandledW = OrdSetW + 2;

  ord_set_t      [NumHalves-1:0] read_set_q;
  ord_set_data_t [NumHalves-1:0] read_data_q;
  logic          [NumHalves-1:0] read_last_q;
  logic          [NumHalves-1:0] landed_q;
  logic          [NumHalves-1:0] event_landed_q;
  logic          [NumHalves-1:0] resolved_q;
  ord_set_t      [NumHalves-1:0] pointer_last_q;
  logic          [ HandledW-1:0] handled_q      [NumHalves];
  logic          [         15:0] passes_last_q;
  ord_set_data_t [NumHalves-1:0] read_data;
  logic          [NumHalves-1:0] read_clean;
  logic          [NumHalves-1:0] landing;
  logic          [NumHalves-1:0] resolved;
  logic          [NumHalves-1:0] pointer_moved;
  logic                          pass_counted;

  assign pass_counted = (scrub_passes != passes_last_q);

  // A set is done once its read data held no dead way, or a write reached it
  // after the read
  always_comb begin
    for (int h = 0; h < NumHalves; h++) begin
      read_data[h]  = read_last_q[h] ? ord_set_data_t'(ram_rdata[h]) : read_data_q[h];
      read_clean[h] = 1'b1;
      for (int w = 0; w < OrdWays; w++) begin
        if (read_data[h][w].valid
            && (read_data[h][w].epoch != ingress_ordtab_epochs[read_data[h][w].book])) begin
          read_clean[h] = 1'b0;
        end
      end
      landing[h] = ram_write[h] && (ram_addr[h] == read_set_q[h]);
      resolved[h]      = (read_set_q[h] == scrub_pointer[h])
          && (landed_q[h] || landing[h] || read_clean[h]);
      pointer_moved[h] = (scrub_pointer[h] != pointer_last_q[h]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_last_q    <= '0;
      landed_q       <= '1;
      event_landed_q <= '0;
      resolved_q     <= '0;
      pointer_last_q <= '0;
      passes_last_q  <= '0;
      for (int h = 0; h < NumHalves; h++) begin
        read_set_q[h] <= '0;
        handled_q[h]  <= '0;
      end
    end else begin
      if (pass_counted) begin
        passes_last_q <= scrub_passes;
      end
      for (int h = 0; h < NumHalves; h++) begin
        if (scrub_read[h] || read_last_q[h]) begin
          read_last_q[h] <= scrub_read[h];
        end
        if (pointer_moved[h]) begin
          pointer_last_q[h] <= scrub_pointer[h];
        end
        if (resolved[h] != resolved_q[h]) begin
          resolved_q[h] <= resolved[h];
        end
        if (scrub_read[h]) begin
          read_set_q[h]     <= ram_addr[h];
          landed_q[h]       <= 1'b0;
          event_landed_q[h] <= 1'b0;
        end else if (landing[h]) begin
          landed_q[h]       <= 1'b1;
          event_landed_q[h] <= event_landed_q[h] || event_write[h];
        end
        if (pass_counted) begin
          handled_q[h] <= HandledW'(pointer_moved[h]);
        end else if (pointer_moved[h]) begin
          handled_q[h] <= handled_q[h] + HandledW'(1);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int h = 0; h < NumHalves; h++) begin
      if (read_last_q[h]) begin
        read_data_q[h] <= ord_set_data_t'(ram_rdata[h]);
      end
    end
  end

  // Scrub write against the data it read
  logic [NumHalves-1:0] scrub_data_ok;

  always_comb begin
    for (int h = 0; h < NumHalves; h++) begin
      scrub_data_ok[h] = 1'b1;
      for (int w = 0; w < OrdWays; w++) begin
        if (read_data[h][w].valid
            && (read_data[h][w].epoch == ingress_ordtab_epochs[read_data[h][w].book])) begin
          scrub_data_ok[h] = scrub_data_ok[h] && (scrub_wdata[h][w] == read_data[h][w]);
        end else begin
          scrub_data_ok[h] = scrub_data_ok[h] && (scrub_wdata[h][w] == '0);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Scrubber
  // ---------------------------------------------------------------------------
  for (genvar h = 0; h < NumHalves; h++) begin : g_scrub
    a_scrub_yields :
    assert property (@(posedge clk) disable iff (!rst_n)
      scrub_read[h] || scrub_write[h] |-> !event_read[h] && !event_write[h]);

    a_scrub_write_after_read :
    assert property (@(posedge clk) disable iff (!rst_n)
      scrub_write[h] |-> !landed_q[h] && (ram_addr[h] == read_set_q[h])
          && (read_set_q[h] == scrub_pointer[h]));

    a_scrub_write_not_stale :
    assert property (@(posedge clk) disable iff (!rst_n) scrub_write[h] |-> !event_landed_q[h]);

    a_scrub_write_data :
    assert property (@(posedge clk) disable iff (!rst_n) scrub_write[h] |-> scrub_data_ok[h]);

    a_scrub_pointer_step :
    assert property (@(posedge clk) disable iff (!rst_n)
      pointer_moved[h] |-> scrub_pointer[h] == pointer_last_q[h] + ord_set_t'(1));

    a_scrub_pointer_resolved :
    assert property (@(posedge clk) disable iff (!rst_n) pointer_moved[h] |-> resolved_q[h]);

    a_scrub_pass_whole :
    assert property (@(posedge clk) disable iff (!rst_n)
      pass_counted |-> handled_q[h] == HandledW'(OrdSetsPerHalf));
  end

  a_scrub_pass_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    pass_counted |-> scrub_passes == passes_last_q + 16'd1);

  // A clear of a blocked book never starts
  a_clear_not_blocked :
  assert property (@(posedge clk) disable iff (!rst_n)
    ingress_ordtab_valid_s0 && (event_type_s0 == EvClear) && !event_drop_s0
        |-> !clear_block[event_book_s0]);

  for (genvar book = 0; book < NumBooks; book++) begin : g_block
    a_block_moves :
    assert property (@(posedge clk) disable iff (!rst_n) $changed(
        clear_block[book]
    ) |-> $past(
        pass_counted
    ) || $past(
        ingress_ordtab_valid_s0 && (event_type_s0 == EvClear) && !event_drop_s0
              && (event_book_s0 == book_t'(book)),
        2
    ));
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  a_fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    ingress_ordtab_valid_s0 |-> ##3 sched_valid_s3);

  a_stale_with_error :
  assert property (@(posedge clk) disable iff (!rst_n)
    stale_valid |-> sched_valid_s3 && (sched_error_s3 != ErrNone));

  // An event of a stale book never writes the table
  a_stale_book_no_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    (write_load_s2 || stash_update_s2) |-> !book_stale_s2[event_book_s2]);

  a_dropped_no_change :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_valid_s3 && sched_drop_s3 |-> !sched_change0_valid_s3 && !sched_change1_valid_s3);

endmodule
/* verilator lint_on SYNCASYNCNET */

bind sdw_ordtab sdw_ordtab_sva u_sdw_ordtab_sva (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .ingress_ordtab_valid_s0 (ingress_ordtab_valid_s0),
    .ordtab_ingress_init_done(ordtab_ingress_init_done),
    .stale_valid             (ordtab_ingress_stale.valid),
    .sched_valid_s3          (ordtab_sched_valid_s3),
    .sched_error_s3          (ordtab_sched_event_s3.ev.error),
    .sched_drop_s3           (ordtab_sched_event_s3.ev.drop),
    .sched_change0_valid_s3  (ordtab_sched_event_s3.change0.valid),
    .sched_change1_valid_s3  (ordtab_sched_event_s3.change1.valid),
    .ordtab_regs_stash_count (ordtab_regs_stash_count),
    .event_type_s0           (ingress_ordtab_event_s0.event_type),
    .event_drop_s0           (ingress_ordtab_event_s0.drop),
    .event_book_s0           (ingress_ordtab_event_s0.book),
    .ram_read                (ram_read),
    .ram_write               (ram_write),
    .ram_addr                (ram_addr),
    .ram_wdata               (ram_wdata),
    .ram_rdata               (ram_rdata),
    .event_read              (event_read),
    .event_write             (event_write),
    .scrub_read              (scrub_read),
    .scrub_write             (scrub_write),
    .scrub_pointer           (u_scrub.pointer_q),
    .scrub_wdata             (scrub_wdata),
    .clear_block             (ordtab_ingress_clear_block),
    .scrub_passes            (ordtab_regs_scrub_passes),
    .wbuf_valid_q            (wbuf_valid_q),
    .wbuf_due_q              (wbuf_due_q),
    .write_load_s2           (write_load_s2),
    .write_data_s2           (write_data_s2),
    .ingress_ordtab_epochs   (ingress_ordtab_epochs),
    .lookup_s2               (lookup_s2),
    .event_book_s2           (event_s2.book),
    .book_stale_s2           (book_stale_s2),
    .stash_update_s2         (stash_update_s2),
    .cand_match              (cand_match)
);
