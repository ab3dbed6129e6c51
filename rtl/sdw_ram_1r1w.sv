// =============================================================================
// sdw_ram_1r1w.sv : one-read one-write RAM, registered read
// =============================================================================

module sdw_ram_1r1w #(
    parameter int unsigned DEPTH = 1024,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned AddrW = $clog2(DEPTH)
) (
    input logic clk,

    input  logic             re,
    input  logic [AddrW-1:0] raddr,
    output logic [WIDTH-1:0] rdata,

    input logic             we,
    input logic [AddrW-1:0] waddr,
    input logic [WIDTH-1:0] wdata
);

  // Behavioural array, no reset
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (we) begin
      mem[waddr] <= wdata;
    end
  end

  // A read and a write of one address in one cycle return the old data
  always_ff @(posedge clk) begin
    if (re) begin
      rdata <= mem[raddr];
    end
  end

endmodule
