// =============================================================================
// tb_gate_reset.sv : netlist reset from unknown state, control outputs known
// =============================================================================

`timescale 1ns / 1ps

module tb_gate_reset;

  localparam int unsigned BeatW = 256;
  localparam int unsigned ApbAddrW = 12;
  localparam int unsigned ApbDataW = 32;
  localparam int unsigned Controls = 6;
  localparam int unsigned ResetCycles = 16;
  localparam int unsigned InitCycles = 8192;
  localparam int unsigned MaxReports = 20;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  // Every input is driven from time 0 except rst_n, which starts unknown.
  // Data inputs are held at zero, so an unknown output traces back to state.
  logic                clk = 1'b0;
  logic                rst_n = 1'bx;
  logic                s_axis_tvalid = 1'b0;
  logic                s_axis_tready;
  logic [   BeatW-1:0] s_axis_tdata = '0;
  logic                m_axis_tvalid;
  logic                m_axis_tready = 1'b1;
  logic [   BeatW-1:0] m_axis_tdata;
  logic                m_axis_tlast;
  logic                psel = 1'b0;
  logic                penable = 1'b0;
  logic                pwrite = 1'b0;
  logic [ApbAddrW-1:0] paddr = '0;
  logic [ApbDataW-1:0] pwdata = '0;
  logic [         3:0] pstrb = '0;
  logic [         2:0] pprot = '0;
  logic                pready;
  logic [ApbDataW-1:0] prdata;
  logic                pslverr;
  logic                irq;

  always #1.25 clk = ~clk;

  sdw_top dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tlast (m_axis_tlast),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .pready       (pready),
      .prdata       (prdata),
      .pslverr      (pslverr),
      .irq          (irq)
  );

  // ---------------------------------------------------------------------------
  // Control outputs
  // ---------------------------------------------------------------------------
  logic [Controls-1:0] control;

  assign control = {s_axis_tready, m_axis_tvalid, m_axis_tlast, pready, pslverr, irq};

  function automatic string control_name(int unsigned index);
    case (index)
      5:       return "s_axis_tready";
      4:       return "m_axis_tvalid";
      3:       return "m_axis_tlast";
      2:       return "pready";
      1:       return "pslverr";
      default: return "irq";
    endcase
  endfunction

  int unsigned checks = 0;
  int unsigned unknowns = 0;
  int unsigned faults = 0;

  function automatic void report(string text);
    if (unknowns + faults <= MaxReports) $display("ERROR %s", text);
  endfunction

  // Every control output is 0 or 1
  function automatic void check_known(string where);
    for (int unsigned index = 0; index < Controls; index++) begin
      checks++;
      if ($isunknown(control[index])) begin
        unknowns++;
        report($sformatf("%s is %b %s", control_name(index), control[index], where));
      end
    end
  endfunction

  // The specification holds every control output low in reset
  function automatic void check_low(string where);
    for (int unsigned index = 0; index < Controls; index++) begin
      checks++;
      if (control[index] !== 1'b0) begin
        faults++;
        report($sformatf("%s is %b, not 0, %s", control_name(index), control[index], where));
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  // Reset is asserted mid-cycle, as it may be asynchronously, and released
  // just after a rising edge, as by a synchronizer on clk. Outputs are read
  // at each falling edge, half a cycle after the flops have moved.
  int unsigned cycles;
  int          ready_cycle = -1;

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) cycles = InitCycles + 64;
    $display("INFO reset from unknown state, %0d cycles checked after release", cycles);

    repeat (2) @(posedge clk);
    #0.6 rst_n = 1'b0;
    #0.1 check_low("just after reset assertion");
    for (int unsigned cycle = 0; cycle < ResetCycles; cycle++) begin
      @(negedge clk);
      check_low($sformatf("in reset cycle %0d", cycle));
      check_known($sformatf("in reset cycle %0d", cycle));
    end

    @(posedge clk);
    #0.1 rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      check_known($sformatf("in cycle %0d after release", cycle));
      if (ready_cycle < 0 && s_axis_tready === 1'b1) ready_cycle = int'(cycle);
      if (cycle % 1024 == 1023) $display("INFO %0d cycles after release", cycle + 1);
    end

    // Initialization ends 8,192 cycles after release, and s_axis_tready
    // rises in the cycle after, so a run past that must see it
    if (ready_cycle >= 0) begin
      $display("INFO s_axis_tready rose %0d cycles after release", ready_cycle);
    end else if (cycles > InitCycles + 16) begin
      faults++;
      report($sformatf("s_axis_tready never rose in %0d cycles after release", cycles));
    end
    $display("INFO unknown bits at the end: m_axis_tdata %0d, prdata %0d",
             $countbits(m_axis_tdata, 1'bx, 1'bz), $countbits(prdata, 1'bx, 1'bz));

    $display("RESULT gate_reset checks=%0d unknowns=%0d faults=%0d %s", checks, unknowns, faults,
             (unknowns == 0 && faults == 0 && checks > 0) ? "PASS" : "FAIL");
    if (unknowns != 0 || faults != 0) $fatal(1, "gate_reset failed");
    $finish;
  end

endmodule
