// =============================================================================
// sdw_ram_1rw.sv : single-port RAM, registered read
// =============================================================================

module sdw_ram_1rw #(
    parameter  int unsigned DEPTH = 1024,
    parameter  int unsigned WIDTH = 32,
    localparam int unsigned AddrW = $clog2(DEPTH)
) (
    input  logic             clk,
    input  logic             en,
    input  logic             we,
    input  logic [AddrW-1:0] addr,
    input  logic [WIDTH-1:0] wdata,
    output logic [WIDTH-1:0] rdata
);

  // Behavioural array, no reset
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (en && we) begin
      mem[addr] <= wdata;
    end
  end

  always_ff @(posedge clk) begin
    if (en && !we) begin
      rdata <= mem[addr];
    end
  end

endmodule
