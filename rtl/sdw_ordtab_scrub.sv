// =============================================================================
// sdw_ordtab_scrub.sv : order table epoch scrubber
// =============================================================================

module sdw_ordtab_scrub
  import sdw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                  ordtab_scrub_init_done,
    input epoch_t [NumBooks-1:0] ingress_ordtab_epochs,

    // Event use of each half in this cycle
    input logic     [1:0]                 ordtab_scrub_busy,
    input logic     [1:0]                 ordtab_scrub_event_write,
    input ord_set_t                       ordtab_scrub_event_set,
    input logic     [1:0][OrdSetBits-1:0] ordtab_scrub_rdata,

    output logic          [1:0] scrub_ordtab_read,
    output logic          [1:0] scrub_ordtab_write,
    output ord_set_t      [1:0] scrub_ordtab_set,
    output ord_set_data_t [1:0] scrub_ordtab_wdata,

    output logic [NumBooks-1:0] ordtab_ingress_clear_block,
    output logic [        15:0] ordtab_regs_scrub_passes
);

  localparam int unsigned NumHalves = 2;
  localparam ord_set_t LastSet = ord_set_t'(OrdSetsPerHalf - 1);

  typedef enum logic [1:0] {
    PassStart  = 2'd0,
    PassSettle = 2'd1,
    PassRun    = 2'd2
  } pass_state_e;

  typedef enum logic [1:0] {
    HalfDone  = 2'd0,
    HalfRead  = 2'd1,
    HalfFresh = 2'd2,
    HalfHeld  = 2'd3
  } half_state_e;

  // ---------------------------------------------------------------------------
  // Pass control
  // ---------------------------------------------------------------------------
  pass_state_e                 pass_state_q;
  half_state_e [NumHalves-1:0] half_state_q;
  epoch_t      [ NumBooks-1:0] start_epoch_q;
  epoch_t      [ NumBooks-1:0] oldest_epoch_q;
  logic        [         15:0] passes_q;
  logic                        pass_done;

  assign pass_done = (pass_state_q == PassRun)
      && (half_state_q[0] == HalfDone) && (half_state_q[1] == HalfDone);

  // Reads begin two cycles after the start epochs are taken. A set write
  // formed before the start lands by then, so the pass reads it and no
  // in-flight write can put back an epoch older than the recorded one.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_state_q <= PassStart;
    end else begin
      unique case (pass_state_q)
        PassStart: begin
          if (ordtab_scrub_init_done) begin
            pass_state_q <= PassSettle;
          end
        end
        PassSettle: pass_state_q <= PassRun;
        default: begin
          if (pass_done) begin
            pass_state_q <= PassStart;
          end
        end
      endcase
    end
  end

  // The post-reset initialization counts as a pass that recorded epoch 0
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_epoch_q  <= '0;
      oldest_epoch_q <= '0;
      passes_q       <= '0;
    end else if ((pass_state_q == PassStart) && ordtab_scrub_init_done) begin
      start_epoch_q <= ingress_ordtab_epochs;
    end else if (pass_done) begin
      oldest_epoch_q <= start_epoch_q;
      passes_q       <= passes_q + 16'd1;
    end
  end

  // The block trails a clear by one cycle, which is enough because a book's
  // next clear starts two cycles later at the earliest. It trails a pass
  // completion too, which can only lift a block.
  logic [NumBooks-1:0] clear_block_next;

  always_comb begin
    for (int book = 0; book < NumBooks; book++) begin
      clear_block_next[book] = (ingress_ordtab_epochs[book] + epoch_t'(1)) == oldest_epoch_q[book];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ordtab_ingress_clear_block <= '0;
    end else if (clear_block_next != ordtab_ingress_clear_block) begin
      ordtab_ingress_clear_block <= clear_block_next;
    end
  end

  assign ordtab_regs_scrub_passes = passes_q;

  // ---------------------------------------------------------------------------
  // Half engines
  // ---------------------------------------------------------------------------
  ord_set_t      [NumHalves-1:0] pointer_q;
  logic          [NumHalves-1:0] cancel_q;
  ord_set_data_t [NumHalves-1:0] held_q;
  ord_set_data_t [NumHalves-1:0] source;
  ord_set_data_t [NumHalves-1:0] cleaned;
  logic          [NumHalves-1:0] dirty;
  logic          [NumHalves-1:0] free;
  logic          [NumHalves-1:0] fresh;
  logic          [NumHalves-1:0] held;
  logic          [NumHalves-1:0] last;
  logic          [NumHalves-1:0] event_hit;
  logic          [NumHalves-1:0] skip;
  logic          [NumHalves-1:0] read_ahead;
  logic          [NumHalves-1:0] advance;
  logic          [NumHalves-1:0] capture;

  // Ways of a dead epoch are dropped
  always_comb begin
    for (int h = 0; h < NumHalves; h++) begin
      source[h] = (half_state_q[h] == HalfFresh) ? ord_set_data_t'(ordtab_scrub_rdata[h])
                                                  : held_q[h];
      dirty[h] = 1'b0;
      for (int w = 0; w < OrdWays; w++) begin
        if (source[h][w].valid
            && (source[h][w].epoch == ingress_ordtab_epochs[source[h][w].book])) begin
          cleaned[h][w] = source[h][w];
        end else begin
          cleaned[h][w] = '0;
          dirty[h]      = dirty[h] || source[h][w].valid;
        end
      end
    end
  end

  // A set with no dead way needs no write, and the port it leaves free reads
  // the next set.
  always_comb begin
    for (int h = 0; h < NumHalves; h++) begin
      free[h] = !ordtab_scrub_busy[h];
      fresh[h] = (half_state_q[h] == HalfFresh);
      held[h] = (half_state_q[h] == HalfHeld);
      last[h] = (pointer_q[h] == LastSet);
      event_hit[h] = ordtab_scrub_event_write[h] && (ordtab_scrub_event_set == pointer_q[h]);

      skip[h] = (fresh[h] && !dirty[h]) || (held[h] && (cancel_q[h] || !dirty[h]));
      read_ahead[h] = fresh[h] && !dirty[h] && free[h] && !last[h];
      capture[h] = fresh[h] && dirty[h] && !free[h];

      scrub_ordtab_write[h] = free[h] && dirty[h] && (fresh[h] || (held[h] && !cancel_q[h]));
      scrub_ordtab_read[h] = ((half_state_q[h] == HalfRead) && free[h]) || read_ahead[h];
      scrub_ordtab_set[h] = read_ahead[h] ? pointer_q[h] + ord_set_t'(1) : pointer_q[h];
      scrub_ordtab_wdata[h] = cleaned[h];
      advance[h] = scrub_ordtab_write[h] || skip[h];
    end
  end

  // An event write that lands on the set between its scrub read and the scrub
  // write cancels the scrub write. The event write already dropped every dead
  // way, and the older scrub data would undo its change.
  for (genvar h = 0; h < NumHalves; h++) begin : g_half
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        half_state_q[h] <= HalfDone;
        pointer_q[h]    <= '0;
        cancel_q[h]     <= 1'b0;
      end else if (pass_state_q == PassSettle) begin
        half_state_q[h] <= HalfRead;
        cancel_q[h]     <= 1'b0;
      end else begin
        if ((half_state_q[h] == HalfRead) && free[h]) begin
          half_state_q[h] <= HalfFresh;
          cancel_q[h]     <= 1'b0;
        end

        if (capture[h]) begin
          half_state_q[h] <= HalfHeld;
          cancel_q[h]     <= event_hit[h];
        end else if (held[h] && event_hit[h]) begin
          cancel_q[h] <= 1'b1;
        end

        // The pointer wraps to set 0 as the last set is done
        if (advance[h]) begin
          pointer_q[h] <= pointer_q[h] + ord_set_t'(1);
          cancel_q[h]  <= 1'b0;
          if (read_ahead[h]) begin
            half_state_q[h] <= HalfFresh;
          end else if (last[h]) begin
            half_state_q[h] <= HalfDone;
          end else begin
            half_state_q[h] <= HalfRead;
          end
        end
      end
    end

    // Set data is guarded by the engine state
    always_ff @(posedge clk) begin
      if (capture[h]) begin
        held_q[h] <= ord_set_data_t'(ordtab_scrub_rdata[h]);
      end
    end
  end

endmodule
