// =============================================================================
// fakeram7_2048x39.sv : behavioural model of the ASAP7 single-port RAM macro
// =============================================================================

module fakeram7_2048x39 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [10:0] addr_in,
    input  logic [38:0] wd_in,
    output logic [38:0] rd_out
);

  localparam int unsigned Words = 2048;

  logic [38:0] mem[Words];

  // ---------------------------------------------------------------------------
  // Access
  // ---------------------------------------------------------------------------
  // rd_out changes only on a read, so it holds through idle and write cycles.
  // An unknown enable, write enable or address in a 4-state simulator makes
  // the read data unknown and, where a write may have happened, every word,
  // because the macro could have written any of them.
  always_ff @(posedge clk) begin
    if ($isunknown(ce_in) || (ce_in && $isunknown({we_in, addr_in}))) begin
      rd_out <= 'x;
      if (we_in !== 1'b0) begin
        for (int word = 0; word < Words; word++) begin
          mem[word] <= 'x;
        end
      end
    end else if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end else if (ce_in) begin
      rd_out <= mem[addr_in];
    end
  end

endmodule
