// =============================================================================
// sdw_regs_sva.sv : APB and register checks for sdw_regs
// =============================================================================

module sdw_regs_sva
  import sdw_pkg::*;
#(
    parameter int unsigned NumEventCounters = 10
) (
    input logic clk,
    input logic rst_n,

    input logic                psel,
    input logic                penable,
    input logic                pwrite,
    input logic [ApbAddrW-1:0] paddr,
    input logic [ApbDataW-1:0] pwdata,
    input logic [         3:0] pstrb,
    input logic                pready,
    input logic [ApbDataW-1:0] prdata,
    input logic                pslverr,
    input logic                irq,

    input record_report_t               egress_regs_report,
    input logic           [StashIdxW:0] ordtab_regs_stash_count,
    input logic           [StashIdxW:0] ordtab_regs_stash_high,
    input logic                         sched_regs_ovf_lost,

    input logic                 counter_clear,
    input logic                 err_status_write,
    input logic [ ApbDataW-1:0] apb_write_bits,
    input logic [NumErrors-1:1] err_status_q,
    input logic [ ApbDataW-1:0] event_count_q   [NumEventCounters],
    input logic [ ApbDataW-1:0] error_count_q   [   NumErrors-1:1],

    input logic regs_egress_snap_start,
    input logic egress_regs_snap_busy,
    input logic egress_regs_snap_done,
    input logic snap_start_write,
    input logic snap_busy,
    input logic snap_reject
);

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  // Checked from the second edge in reset, because a simulation that starts
  // with rst_n already low has no falling edge to clear the flops before the
  // first one.
  a_reset_outputs_low :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !pready && !pslverr && !irq);

  // ---------------------------------------------------------------------------
  // APB master
  // ---------------------------------------------------------------------------
  a_apb_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable);

  a_apb_stable_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !pready |=> $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ));

  // ---------------------------------------------------------------------------
  // APB slave
  // ---------------------------------------------------------------------------
  a_apb_no_wait_state :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> pready);

  a_apb_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable);

  a_apb_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready);

  a_apb_write_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n) pready && pwrite |-> prdata == '0);

  a_apb_error_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> prdata == '0);

  // ---------------------------------------------------------------------------
  // Neighbour inputs
  // ---------------------------------------------------------------------------
  a_report_error_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    egress_regs_report.valid |-> int'(egress_regs_report.error) < NumErrors);

  a_report_clear_applied :
  assert property (@(posedge clk) disable iff (!rst_n)
    egress_regs_report.valid && egress_regs_report.event_type == EvClear
    |-> egress_regs_report.applied);

  a_stash_count_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(ordtab_regs_stash_count) <= StashEntries);

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  // History is kept in flops here because Verilator evaluates $past in a
  // consequent at the start of the attempt.
  logic               history_valid;
  logic               counter_clear_prev;
  logic [StashIdxW:0] stash_high_prev;
  logic               snap_busy_prev;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_valid      <= 1'b0;
      counter_clear_prev <= 1'b0;
      stash_high_prev    <= '0;
      snap_busy_prev     <= 1'b0;
    end else begin
      history_valid      <= 1'b1;
      counter_clear_prev <= counter_clear;
      stash_high_prev    <= ordtab_regs_stash_high;
      snap_busy_prev     <= egress_regs_snap_busy;
    end
  end

  for (genvar n = 1; n < NumErrors; n++) begin : g_error
    logic [ApbDataW-1:0] count;
    logic [ApbDataW-1:0] count_prev;

    assign count = error_count_q[n];

    always_ff @(posedge clk) begin
      count_prev <= count;
    end

    a_sticky_until_w1c :
    assert property (@(posedge clk) disable iff (!rst_n)
      err_status_q[n] && !(err_status_write && apb_write_bits[n]) |=> err_status_q[n]);

    a_error_sets_bit :
    assert property (@(posedge clk) disable iff (!rst_n)
      egress_regs_report.valid && egress_regs_report.error == error_e'(n) |=> err_status_q[n]);

    // Only ERR_OVF_FULL has two sources that can meet, a record and a slide
    a_error_count_step :
    assert property (@(posedge clk) disable iff (!rst_n)
      history_valid && !counter_clear_prev |-> count == count_prev || count == count_prev + 1 ||
      (n == ErrOvfFull && count == count_prev + 2));

    a_error_count_clear :
    assert property (@(posedge clk) disable iff (!rst_n) counter_clear |=> count == '0);
  end

  for (genvar i = 0; i < NumEventCounters; i++) begin : g_event
    logic [ApbDataW-1:0] count;
    logic [ApbDataW-1:0] count_prev;

    assign count = event_count_q[i];

    always_ff @(posedge clk) begin
      count_prev <= count;
    end

    a_event_count_step :
    assert property (@(posedge clk) disable iff (!rst_n)
      history_valid && !counter_clear_prev |-> count == count_prev || count == count_prev + 1);

    a_event_count_clear :
    assert property (@(posedge clk) disable iff (!rst_n) counter_clear |=> count == '0);
  end

  a_stash_high_water :
  assert property (@(posedge clk) disable iff (!rst_n)
    history_valid |-> ordtab_regs_stash_high >= ordtab_regs_stash_count &&
    ordtab_regs_stash_high >= stash_high_prev);

  a_slide_loss_sets_bit :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_regs_ovf_lost |=> err_status_q[ErrOvfFull]);


  // ---------------------------------------------------------------------------
  // Snapshot request
  // ---------------------------------------------------------------------------
  a_snap_start_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_egress_snap_start |=> !regs_egress_snap_start);

  // The walk may answer a start in the cycle of the pulse, so its busy level
  // is checked in the cycle of the write
  a_snap_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_egress_snap_start |-> history_valid && !snap_busy_prev);

  a_snap_start_written :
  assert property (@(posedge clk) disable iff (!rst_n)
    snap_start_write && !snap_busy |=> regs_egress_snap_start);

  a_snap_reject_error :
  assert property (@(posedge clk) disable iff (!rst_n)
    snap_start_write && snap_busy |=> err_status_q[ErrSnapBusy] && !regs_egress_snap_start);

  a_snap_busy_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) regs_egress_snap_start |-> snap_busy);

endmodule

bind sdw_regs sdw_regs_sva u_sdw_regs_sva (.*);
