// =============================================================================
// tb_fifo.sv : sdw_fifo testbench against a queue model
// =============================================================================

module tb_fifo #(
  parameter bit GUARD = 1'b0
);

  localparam int unsigned NumConfigs = 4;
  localparam int unsigned Timeout = 200000;

  logic                         clk;
  int unsigned                  seed;
  logic        [NumConfigs-1:0] done;
  int                           passed[NumConfigs];
  int                           failed[NumConfigs];

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
  end

  // Queue width as used by the output queue, an odd depth, and the smallest sizes
  fifo_harness #(
    .WIDTH(257),
    .DEPTH(16),
    .SALT (1),
    .GUARD(GUARD)
  ) u_queue (
    .clk   (clk),
    .seed  (seed),
    .done  (done[0]),
    .passed(passed[0]),
    .failed(failed[0])
  );

  fifo_harness #(
    .WIDTH(8),
    .DEPTH(5),
    .SALT (2),
    .GUARD(GUARD)
  ) u_odd (
    .clk   (clk),
    .seed  (seed),
    .done  (done[1]),
    .passed(passed[1]),
    .failed(failed[1])
  );

  fifo_harness #(
    .WIDTH(3),
    .DEPTH(2),
    .SALT (3),
    .GUARD(GUARD)
  ) u_two (
    .clk   (clk),
    .seed  (seed),
    .done  (done[2]),
    .passed(passed[2]),
    .failed(failed[2])
  );

  fifo_harness #(
    .WIDTH(1),
    .DEPTH(1),
    .SALT (4),
    .GUARD(GUARD)
  ) u_one (
    .clk   (clk),
    .seed  (seed),
    .done  (done[3]),
    .passed(passed[3]),
    .failed(failed[3])
  );

  initial begin
    int total_passed;
    int total_failed;
    int cycles;

    cycles = 0;
    #0.5;
    while (!(&done) && (cycles < Timeout)) begin
      @(posedge clk);
      cycles++;
    end

    total_passed = 0;
    total_failed = 0;
    for (int config_index = 0; config_index < NumConfigs; config_index++) begin
      total_passed += passed[config_index];
      total_failed += failed[config_index];
      if (!done[config_index]) begin
        $display("FAIL fifo configuration %0d timed out", config_index);
        total_failed++;
      end
    end
    $display("fifo: %0d passed, %0d failed", total_passed, total_failed);
    $finish;
  end

endmodule
