// =============================================================================
// sdw_egress_sva.sv : egress stream, framing and credit checker
// =============================================================================

// The checker samples rst_n as data, while the design uses it as an
// asynchronous reset.
/* verilator lint_off SYNCASYNCNET */
module sdw_egress_sva
  import sdw_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  sched_egress_valid_s6,
    input logic                  ingress_egress_start,
    input logic                  egress_ingress_room,
    input logic                  sched_egress_wait_push,
    input logic                  sched_egress_wait_pop,
    input logic                  egress_sched_replay_room,
    input logic                  m_axis_tvalid,
    input logic                  m_axis_tready,
    input logic [BeatW-1:0]      m_axis_tdata,
    input logic                  m_axis_tlast,
    input logic [      5:0]      free_q,
    input logic [      1:0]      bank_empty,
    input logic [      1:0][4:0] bank_level,
    input logic                  snap_push
);

  localparam int unsigned QueueBeats = 32;
  localparam int unsigned RecordBeats = 2;
  localparam int unsigned PendingW = 6;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // Output stream
  // ---------------------------------------------------------------------------
  a_tvalid_held :
  assert property (m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid);

  a_tdata_held :
  assert property (m_axis_tvalid && !m_axis_tready |=> $stable(m_axis_tdata));

  a_tlast_held :
  assert property (m_axis_tvalid && !m_axis_tready |=> $stable(m_axis_tlast));

  a_tlast_low_without_beat :
  assert property (@(posedge clk) disable iff (1'b0) !m_axis_tvalid |-> !m_axis_tlast);

  a_valid_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> !m_axis_tvalid);

  // ---------------------------------------------------------------------------
  // Record framing
  // ---------------------------------------------------------------------------
  // Beat 0 is a top-of-book beat. A beat 0 without TLAST is followed by a
  // level-delta beat with TLAST.
  logic         beat_out;
  logic         mid_record_q;
  record_kind_e beat_kind;

  assign beat_out  = m_axis_tvalid && m_axis_tready;
  assign beat_kind = record_kind_e'(m_axis_tdata[2:0]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mid_record_q <= 1'b0;
    end else if (beat_out) begin
      mid_record_q <= !m_axis_tlast;
    end
  end

  // Snapshot records are single beats
  logic snap_kind;

  assign snap_kind = (beat_kind == RecSnapBegin) || (beat_kind == RecSnapLevel) ||
                     (beat_kind == RecSnapEnd);

  a_first_top :
  assert property (m_axis_tvalid && !mid_record_q |-> beat_kind == RecTop || snap_kind);

  a_snap_single :
  assert property (m_axis_tvalid && snap_kind |-> m_axis_tlast);

  a_second_delta :
  assert property (m_axis_tvalid && mid_record_q |-> beat_kind == RecDelta && m_axis_tlast);

  // ---------------------------------------------------------------------------
  // Credits
  // ---------------------------------------------------------------------------
  // Free beats, beats held for started events and queued beats add up to the
  // queue size.
  logic [PendingW-1:0] pending_q;
  logic [         5:0] queued;

  assign queued = 6'(bank_level[0]) + 6'(bank_level[1]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_q + PendingW'(ingress_egress_start) + PendingW'(sched_egress_wait_pop) -
                   PendingW'(sched_egress_valid_s6) - PendingW'(sched_egress_wait_push);
    end
  end

  a_done_pending :
  assert property (sched_egress_valid_s6 |-> pending_q != '0);

  a_free_range :
  assert property (free_q <= 6'(QueueBeats));

  a_start_credit :
  assert property (ingress_egress_start |-> free_q >= 6'(RecordBeats));

  a_room_credit :
  assert property (egress_ingress_room |-> free_q >= 6'(RecordBeats));

  a_replay_credit :
  assert property (sched_egress_wait_pop |-> egress_sched_replay_room &&
                   free_q >= 6'(2 * RecordBeats));

  a_push_pending :
  assert property (sched_egress_wait_push |-> pending_q != '0);

  // A walk record never shares a cycle with an event record, and never takes
  // a beat that a start or replay of the same cycle needs
  a_snap_slot :
  assert property (snap_push |-> !sched_egress_valid_s6 &&
                   free_q > (ingress_egress_start ? 6'(RecordBeats) : 6'd0) +
                            (sched_egress_wait_pop ? 6'(RecordBeats) : 6'd0));

  a_credit_sum :
  assert property (8'(free_q) + 8'(RecordBeats) * 8'(pending_q) + 8'(queued) == 8'(QueueBeats));

  // Banks stay within one beat of each other
  a_bank_balance :
  assert property (
    (bank_level[0] == bank_level[1]) || (bank_level[0] == bank_level[1] + 5'd1) ||
    (bank_level[1] == bank_level[0] + 5'd1));

  // ---------------------------------------------------------------------------
  // Latency
  // ---------------------------------------------------------------------------
  a_record_next :
  assert property (sched_egress_valid_s6 && (&bank_empty) |=> m_axis_tvalid && beat_kind == RecTop);

endmodule
/* verilator lint_on SYNCASYNCNET */

bind sdw_egress sdw_egress_sva u_sdw_egress_sva (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .sched_egress_valid_s6   (sched_egress_valid_s6),
    .ingress_egress_start    (ingress_egress_start),
    .egress_ingress_room     (egress_ingress_room),
    .sched_egress_wait_push  (sched_egress_wait_push),
    .sched_egress_wait_pop   (sched_egress_wait_pop),
    .egress_sched_replay_room(egress_sched_replay_room),
    .m_axis_tvalid           (m_axis_tvalid),
    .m_axis_tready           (m_axis_tready),
    .m_axis_tdata            (m_axis_tdata),
    .m_axis_tlast            (m_axis_tlast),
    .free_q                  (free_q),
    .bank_empty              (bank_empty),
    .bank_level              (bank_level),
    .snap_push               (snap_push)
);
