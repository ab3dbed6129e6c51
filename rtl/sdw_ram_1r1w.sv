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

  // ---------------------------------------------------------------------------
  // Implementation choice
  // ---------------------------------------------------------------------------
`ifdef SDW_ASAP7_MACROS
  localparam int unsigned MaxFlopBits = 4096;
  localparam bit UseMacros = (DEPTH * WIDTH) > MaxFlopBits;
`else
  localparam bit UseMacros = 1'b0;
`endif

  if (UseMacros) begin : g_macro

    // -------------------------------------------------------------------------
    // fakeregfile_128x64 tiling
    // -------------------------------------------------------------------------
    localparam int unsigned TileDepth = 128;
    localparam int unsigned TileWidth = 64;
    localparam int unsigned TileAddrW = 7;
    localparam int unsigned Rows = (DEPTH + TileDepth - 1) / TileDepth;
    localparam int unsigned Cols = (WIDTH + TileWidth - 1) / TileWidth;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned WideW = Cols * TileWidth;

    logic [RowW+TileAddrW-1:0] raddr_wide;
    logic [RowW+TileAddrW-1:0] waddr_wide;
    logic [          RowW-1:0] raddr_row;
    logic [          RowW-1:0] waddr_row;
    logic [         WideW-1:0] wdata_wide;
    logic [          Rows-1:0] row_read;
    logic [          Rows-1:0] row_write;
    logic [          Rows-1:0] read_rows_q;
    logic [         WideW-1:0] row_rdata   [Rows];
    logic [         WideW-1:0] rdata_wide;

    assign raddr_wide = (RowW + TileAddrW)'(raddr);
    assign waddr_wide = (RowW + TileAddrW)'(waddr);
    assign raddr_row  = raddr_wide[RowW+TileAddrW-1:TileAddrW];
    assign waddr_row  = waddr_wide[RowW+TileAddrW-1:TileAddrW];
    assign wdata_wide = WideW'(wdata);

    for (genvar row = 0; row < Rows; row++) begin : g_row
      assign row_read[row]  = re && (raddr_row == RowW'(row));
      assign row_write[row] = we && (waddr_row == RowW'(row));

      for (genvar col = 0; col < Cols; col++) begin : g_col
        fakeregfile_128x64 u_tile (
            .rclk     (clk),
            .ren_in   (row_read[row]),
            .raddr_in (raddr_wide[TileAddrW-1:0]),
            .rdata_out(row_rdata[row][col*TileWidth+:TileWidth]),
            .wclk     (clk),
            .wen_in   (row_write[row]),
            .waddr_in (waddr_wide[TileAddrW-1:0]),
            .wdata_in (wdata_wide[col*TileWidth+:TileWidth]),
            .wmask_in ({TileWidth{1'b1}})
        );
      end
    end

    // One-hot read row
    always_ff @(posedge clk) begin
      if (re) begin
        read_rows_q <= row_read;
      end
    end

    // The select moves only on a read, so rdata holds between reads only if
    // an idle tile keeps its output. The tiles have no model, so the old-data
    // rule for a read and a write of one address rests on the macro.
    always_comb begin
      rdata_wide = '0;
      for (int row = 0; row < Rows; row++) begin
        rdata_wide |= row_rdata[row] & {WideW{read_rows_q[row]}};
      end
    end

    assign rdata = rdata_wide[WIDTH-1:0];

  end else begin : g_model

    // -------------------------------------------------------------------------
    // Behavioural array, no reset
    // -------------------------------------------------------------------------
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

  end

endmodule
