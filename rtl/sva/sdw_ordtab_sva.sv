// =============================================================================
// sdw_ordtab_sva.sv : order table checker, bound into sdw_ordtab
// =============================================================================

// The checker samples rst_n synchronously for disable iff, which the design
// also uses as its asynchronous reset.
/* verilator lint_off SYNCASYNCNET */
module sdw_ordtab_sva
  import sdw_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           ingress_ordtab_valid_s0,
    input logic                           ordtab_ingress_init_done,
    input logic                           stale_valid,
    input logic                           sched_valid_s3,
    input error_e                         sched_error_s3,
    input logic                           sched_drop_s3,
    input logic                           sched_change0_valid_s3,
    input logic                           sched_change1_valid_s3,
    input logic          [   StashIdxW:0] ordtab_regs_stash_count,
    input logic          [           1:0] ram_read,
    input logic          [           1:0] ram_write,
    input logic          [OrdSetBits-1:0] ram_wdata,
    input logic                           wbuf_valid_q,
    input logic                           wbuf_due_q,
    input logic                           write_load_s2,
    input ord_set_data_t                  write_data_s2,
    input epoch_t        [  NumBooks-1:0] ingress_ordtab_epochs,
    input logic                           lookup_s2,
    input logic          [   OrdWays*2:0] cand_match
);

  ord_set_data_t write_set;
  logic          write_duplicate;

  assign write_set = ord_set_data_t'(ram_wdata);

  // A set leaves the resolve stage holding live ways only
  logic write_dead_way;

  always_comb begin
    write_dead_way = 1'b0;
    for (int i = 0; i < OrdWays; i++) begin
      if (write_data_s2[i].valid
          && (write_data_s2[i].epoch != ingress_ordtab_epochs[write_data_s2[i].book])) begin
        write_dead_way = 1'b1;
      end
    end
  end

  // Two valid ways of one book and epoch with one order ID
  always_comb begin
    write_duplicate = 1'b0;
    for (int i = 0; i < OrdWays; i++) begin
      for (int j = i + 1; j < OrdWays; j++) begin
        if (write_set[i].valid && write_set[j].valid
            && (write_set[i].book == write_set[j].book)
            && (write_set[i].epoch == write_set[j].epoch)
            && (write_set[i].order_id == write_set[j].order_id)) begin
          write_duplicate = 1'b1;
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

  a_no_duplicate_way :
  assert property (@(posedge clk) disable iff (!rst_n)
    (|ram_write) && ordtab_ingress_init_done |-> !write_duplicate);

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
  // Outputs
  // ---------------------------------------------------------------------------
  a_fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    ingress_ordtab_valid_s0 |-> ##3 sched_valid_s3);

  a_stale_with_error :
  assert property (@(posedge clk) disable iff (!rst_n)
    stale_valid |-> sched_valid_s3 && (sched_error_s3 != ErrNone));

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
    .ram_read                (ram_read),
    .ram_write               (ram_write),
    .ram_wdata               (ram_wdata),
    .wbuf_valid_q            (wbuf_valid_q),
    .wbuf_due_q              (wbuf_due_q),
    .write_load_s2           (write_load_s2),
    .write_data_s2           (write_data_s2),
    .ingress_ordtab_epochs   (ingress_ordtab_epochs),
    .lookup_s2               (lookup_s2),
    .cand_match              (cand_match)
);
