// =============================================================================
// sdw_ingress_sva.sv : ingress handshake and start checker
// =============================================================================

// The checker samples rst_n as data, while the design uses it as an
// asynchronous reset.
/* verilator lint_off SYNCASYNCNET */
module sdw_ingress_sva
  import sdw_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       s_axis_tvalid,
    input logic                       s_axis_tready,
    input logic        [   BeatW-1:0] s_axis_tdata,
    input logic                       ordtab_ingress_init_done,
    input logic                       egress_ingress_room,
    input logic                       ingress_egress_start,
    input logic                       ingress_ordtab_valid_s0,
    input logic                       phase_q,
    input logic        [         1:0] held_q,
    input event_type_e                head_type,
    input book_t                      head_book,
    input logic        [NumBooks-1:0] ordtab_ingress_clear_block,
    input logic                       ingress_regs_clear_wait
);

  localparam int unsigned StartDeadline = 2;
  localparam int unsigned HoldEntries = 2;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // Input stream
  // ---------------------------------------------------------------------------
  a_tvalid_held :
  assert property (s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid);

  a_tdata_held :
  assert property (s_axis_tvalid && !s_axis_tready |=> $stable(s_axis_tdata));

  a_ready_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> !s_axis_tready);

  a_ready_init :
  assert property (s_axis_tready |-> ordtab_ingress_init_done);

  // ---------------------------------------------------------------------------
  // Starts
  // ---------------------------------------------------------------------------
  a_phase_toggle :
  assert property (1'b1 |=> phase_q != $past(phase_q));

  a_start_even :
  assert property (ingress_egress_start |-> !phase_q);

  a_start_spaced :
  assert property (ingress_egress_start |=> !ingress_egress_start);

  a_start_both :
  assert property (ingress_egress_start == ingress_ordtab_valid_s0);

  a_start_room :
  assert property (ingress_egress_start |-> egress_ingress_room && ordtab_ingress_init_done);

  a_start_held :
  assert property (ingress_egress_start |-> held_q != '0);

  // ---------------------------------------------------------------------------
  // Clear wait
  // ---------------------------------------------------------------------------
  a_wait_def :
  assert property (ingress_regs_clear_wait == ((held_q != '0) && (head_type == EvClear)
      && ordtab_ingress_clear_block[head_book]));

  a_wait_no_start :
  assert property (ingress_regs_clear_wait |-> !ingress_egress_start);

  a_wait_not_ready :
  assert property (ingress_regs_clear_wait |=> !s_axis_tready);

  // The head stays put while it waits
  a_wait_head_held :
  assert property (ingress_regs_clear_wait |=> (held_q != '0) && (head_type == EvClear)
      && (head_book == $past(
      head_book
  )));

  // ---------------------------------------------------------------------------
  // Buffer bound
  // ---------------------------------------------------------------------------
  a_held_range :
  assert property (held_q <= 2'(HoldEntries));

  a_held_full :
  assert property (held_q == 2'(HoldEntries) |-> !s_axis_tready);

  // ---------------------------------------------------------------------------
  // Start deadline
  // ---------------------------------------------------------------------------
  // Each held beat carries its age and whether a start was refused for lack of
  // room or initialization, or held by a waiting clear. An unexcused beat must
  // start within two cycles of its acceptance.
  typedef struct packed {
    logic [2:0] age;
    logic       excused;
  } wait_t;

  wait_t [HoldEntries-1:0] wait_q;
  logic  [            1:0] count_q;
  logic                    accept;
  logic                    refused;

  assign accept = s_axis_tvalid && s_axis_tready;
  assign refused = (count_q != '0) && !phase_q &&
                   !(egress_ingress_room && ordtab_ingress_init_done && !ingress_regs_clear_wait);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q  <= '0;
      count_q <= '0;
    end else begin
      wait_t [HoldEntries-1:0] wait_next;
      logic  [            1:0] count_next;

      wait_next  = wait_q;
      count_next = count_q;

      // Ageing
      for (int entry = 0; entry < HoldEntries; entry++) begin
        if (wait_next[entry].age != '1) begin
          wait_next[entry].age = wait_next[entry].age + 3'd1;
        end
        wait_next[entry].excused = wait_next[entry].excused || refused;
      end

      // Start takes the head
      if (ingress_egress_start && (count_next != '0)) begin
        wait_next[0] = wait_next[1];
        wait_next[1] = '0;
        count_next   = count_next - 2'd1;
      end

      // Accept joins the tail
      if (accept && (count_next < 2'(HoldEntries))) begin
        wait_next[count_next[0]].age     = 3'd1;
        wait_next[count_next[0]].excused = refused;
        count_next                       = count_next + 2'd1;
      end

      wait_q  <= wait_next;
      count_q <= count_next;
    end
  end

  a_count_match :
  assert property (count_q == held_q);

  a_deadline :
  assert property (
    ingress_egress_start |-> wait_q[0].excused || (wait_q[0].age <= 3'(StartDeadline)));

endmodule
/* verilator lint_on SYNCASYNCNET */

bind sdw_ingress sdw_ingress_sva u_sdw_ingress_sva (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .s_axis_tvalid             (s_axis_tvalid),
    .s_axis_tready             (s_axis_tready),
    .s_axis_tdata              (s_axis_tdata),
    .ordtab_ingress_init_done  (ordtab_ingress_init_done),
    .egress_ingress_room       (egress_ingress_room),
    .ingress_egress_start      (ingress_egress_start),
    .ingress_ordtab_valid_s0   (ingress_ordtab_valid_s0),
    .phase_q                   (phase_q),
    .held_q                    (held_q),
    .head_type                 (head_q.event_type),
    .head_book                 (head_q.book),
    .ordtab_ingress_clear_block(ordtab_ingress_clear_block),
    .ingress_regs_clear_wait   (ingress_regs_clear_wait)
);
