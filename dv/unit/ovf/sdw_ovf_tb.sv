// =============================================================================
// sdw_ovf_tb.sv : overflow store unit testbench
// =============================================================================

module sdw_ovf_tb;
  import sdw_pkg::*;

  // ---------------------------------------------------------------------------
  // Model interface
  // ---------------------------------------------------------------------------
  import "DPI-C" function void ovf_model_init(input int seed);
  import "DPI-C" function void ovf_model_reset();
  import "DPI-C" function void ovf_model_next(
    output bit valid,
    output int kind,
    output int side,
    output longint key,
    output longint limit,
    output longint dqty,
    output int dcount,
    output int qty,
    output int count
  );
  import "DPI-C" function void ovf_content_begin();
  import "DPI-C" function void ovf_content_entry(
    input int side,
    input longint key,
    input int qty,
    input int count
  );
  import "DPI-C" function void ovf_model_check(
    input bit valid,
    input int kind,
    input int side,
    input bit found,
    input bit created,
    input bit emptied,
    input bit qty_wrap,
    input bit full,
    input int num_levels,
    input bit exhausted,
    input longint key0,
    input int qty0,
    input int count0,
    input longint key1,
    input int qty1,
    input int count1,
    input int occupancy,
    input int high_water,
    input bit early_error
  );
  import "DPI-C" function void ovf_model_report(
    output longint pass_count,
    output longint fail_count
  );

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                    clk;
  logic                    rst_n;
  logic                    sched_ovf_op_valid;
  ovf_op_t                 sched_ovf_op;
  ovf_result_t             ovf_sched_result;
  logic                    ovf_sched_early_error;
  logic        [OvfIdxW:0] ovf_regs_occupancy;
  logic        [OvfIdxW:0] ovf_regs_high_water;

  sdw_ovf u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .sched_ovf_op_valid   (sched_ovf_op_valid),
      .sched_ovf_op         (sched_ovf_op),
      .ovf_sched_result     (ovf_sched_result),
      .ovf_sched_early_error(ovf_sched_early_error),
      .ovf_regs_occupancy   (ovf_regs_occupancy),
      .ovf_regs_high_water  (ovf_regs_high_water)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Per-cycle drive and check
  // ---------------------------------------------------------------------------
  function automatic longint key_value(input key_t key);
    return longint'($signed(key));
  endfunction

  task automatic check_cycle();
    ovf_content_begin();
    for (int i = 0; i < OvfEntries; i++) begin
      if (u_dut.entry_valid_q[i]) begin
        ovf_content_entry(int'(u_dut.entry_q[i].book_side), key_value(u_dut.entry_q[i].level.key),
                          int'(u_dut.entry_q[i].level.qty), int'(u_dut.entry_q[i].level.count));
      end
    end
    ovf_model_check(ovf_sched_result.valid, int'(ovf_sched_result.kind),
                    int'(ovf_sched_result.book_side), ovf_sched_result.found,
                    ovf_sched_result.created, ovf_sched_result.emptied, ovf_sched_result.qty_wrap,
                    ovf_sched_result.full, int'(ovf_sched_result.num_levels),
                    ovf_sched_result.exhausted, key_value(ovf_sched_result.level0.key),
                    int'(ovf_sched_result.level0.qty), int'(ovf_sched_result.level0.count),
                    key_value(ovf_sched_result.level1.key), int'(ovf_sched_result.level1.qty),
                    int'(ovf_sched_result.level1.count), int'(ovf_regs_occupancy),
                    int'(ovf_regs_high_water), ovf_sched_early_error);
  endtask

  // The model returns whole ints, which are cut to field width here
  /* verilator lint_off UNUSEDSIGNAL */
  task automatic drive_next();
    bit     valid;
    int     kind;
    int     side;
    longint key;
    longint limit;
    longint dqty;
    int     dcount;
    int     qty;
    int     count;
    ovf_model_next(valid, kind, side, key, limit, dqty, dcount, qty, count);
    sched_ovf_op_valid     = valid;
    sched_ovf_op.kind      = ovf_op_kind_e'(kind[2:0]);
    sched_ovf_op.book_side = book_side_t'(side);
    sched_ovf_op.key       = key_t'(key);
    sched_ovf_op.limit     = key_t'(limit);
    sched_ovf_op.dqty      = delta_qty_t'(dqty);
    sched_ovf_op.dcount    = dcount[1:0];
    sched_ovf_op.qty       = qty_t'(qty);
    sched_ovf_op.count     = count_t'(count);
  endtask
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Stimulus coverage
  // ---------------------------------------------------------------------------
  // Internal signals are read here only to show that the stimulus reached
  // each case. Expected values come from the model alone.
  localparam int NumCovers = 7;

  longint cover_hits[NumCovers];
  string cover_names[NumCovers] = '{
      "shift down",
      "shift up",
      "place in hole",
      "moves replayed",
      "stored value bypassed",
      "same book-side back to back",
      "full store"
  };

  always @(posedge clk) begin
    if (rst_n && u_dut.op_valid_s1) begin
      if (u_dut.shift_down != '0) cover_hits[0]++;
      if (u_dut.shift_up != '0) cover_hits[1]++;
      if (u_dut.place && u_dut.shift_down == '0 && u_dut.shift_up == '0) cover_hits[2]++;
      if ((u_dut.shift_down_q | u_dut.shift_up_q | u_dut.place_q) != '0) cover_hits[3]++;
      if (u_dut.amend && u_dut.placed_match_s1 && u_dut.wrote_q) cover_hits[4]++;
      if (sched_ovf_op_valid && sched_ovf_op.book_side == u_dut.op_s1.book_side) cover_hits[5]++;
      if (u_dut.store_full) cover_hits[6]++;
    end
  end

  int     seed;
  int     ops;
  int     reset_at;
  longint pass_count;
  longint fail_count;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("ops=%d", ops)) ops = 20000;
    reset_at = ops / 2;
    ovf_model_init(seed);

    // Inputs carry noise while in reset
    rst_n              = 1'b0;
    sched_ovf_op_valid = 1'b1;
    sched_ovf_op       = '1;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    drive_next();

    for (int cycle = 1; cycle <= ops; cycle++) begin
      @(negedge clk);
      check_cycle();

      // Reset in mid-traffic, with an op waiting on the first cycle after it
      if (cycle == reset_at) begin
        rst_n              = 1'b0;
        sched_ovf_op_valid = 1'b1;
        @(negedge clk);
        @(negedge clk);
        if (ovf_sched_result.valid || ovf_regs_occupancy != '0 || ovf_regs_high_water != '0 ||
            u_dut.entry_valid_q != '0) begin
          $display("ovf: MISMATCH state not cleared by reset");
          $fatal(1, "reset");
        end
        ovf_model_reset();
        rst_n = 1'b1;
      end

      drive_next();
    end

    @(negedge clk);
    check_cycle();
    ovf_model_report(pass_count, fail_count);
    for (int c = 0; c < NumCovers; c++) begin
      $display("ovf: cover %-28s %0d", cover_names[c], cover_hits[c]);
      if (cover_hits[c] == 0) begin
        $display("ovf: MISMATCH cover %s not reached", cover_names[c]);
        fail_count++;
      end
    end
    $display("ovf: seed %0d: %0d passed, %0d failed", seed, pass_count, fail_count);
    $finish;
  end

endmodule
