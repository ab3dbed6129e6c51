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
    // fakeram7_2048x39 tiling
    // -------------------------------------------------------------------------
    localparam int unsigned TileDepth = 2048;
    localparam int unsigned TileWidth = 39;
    localparam int unsigned TileAddrW = 11;
    localparam int unsigned Rows = (DEPTH + TileDepth - 1) / TileDepth;
    localparam int unsigned Cols = (WIDTH + TileWidth - 1) / TileWidth;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned WideW = Cols * TileWidth;

    logic [RowW+TileAddrW-1:0] addr_wide;
    logic [          RowW-1:0] addr_row;
    logic [         WideW-1:0] wdata_wide;
    logic [          Rows-1:0] row_enable;
    logic [          Rows-1:0] read_rows_q;
    logic [         WideW-1:0] row_rdata   [Rows];
    logic [         WideW-1:0] rdata_wide;

    assign addr_wide  = (RowW + TileAddrW)'(addr);
    assign addr_row   = addr_wide[RowW+TileAddrW-1:TileAddrW];
    assign wdata_wide = WideW'(wdata);

    for (genvar row = 0; row < Rows; row++) begin : g_row
      assign row_enable[row] = en && (addr_row == RowW'(row));

      for (genvar col = 0; col < Cols; col++) begin : g_col
        fakeram7_2048x39 u_tile (
            .clk    (clk),
            .ce_in  (row_enable[row]),
            .we_in  (we),
            .addr_in(addr_wide[TileAddrW-1:0]),
            .wd_in  (wdata_wide[col*TileWidth+:TileWidth]),
            .rd_out (row_rdata[row][col*TileWidth+:TileWidth])
        );
      end
    end

    // One-hot read row
    always_ff @(posedge clk) begin
      if (en && !we) begin
        read_rows_q <= row_enable;
      end
    end

    // The select moves only on a read, so rdata holds between reads only if
    // a tile keeps its output through idle and write cycles.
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
      if (en && we) begin
        mem[addr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (en && !we) begin
        rdata <= mem[addr];
      end
    end

  end

endmodule
