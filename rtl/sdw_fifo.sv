// =============================================================================
// sdw_fifo.sv : synchronous show-ahead FIFO in flops
// =============================================================================

module sdw_fifo #(
  parameter  int unsigned WIDTH  = 8,
  parameter  int unsigned DEPTH  = 4,
  localparam int unsigned LevelW = $clog2(DEPTH + 1)
) (
  input  logic              clk,
  input  logic              rst_n,

  input  logic              push,
  input  logic [WIDTH-1:0]  push_data,
  input  logic              pop,
  output logic [WIDTH-1:0]  pop_data,

  output logic              empty,
  output logic              full,
  output logic [LevelW-1:0] level
);

  localparam int unsigned PtrW = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  typedef logic [PtrW-1:0] ptr_t;

  // ---------------------------------------------------------------------------
  // Pointers and level
  // ---------------------------------------------------------------------------
  ptr_t              write_ptr_q;
  ptr_t              read_ptr_q;
  logic [LevelW-1:0] level_q;
  logic              write_en;
  logic              read_en;

  assign write_en = push && !full;
  assign read_en  = pop && !empty;

  function automatic ptr_t advance(input ptr_t ptr);
    return (ptr == ptr_t'(DEPTH - 1)) ? '0 : ptr + ptr_t'(1);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      level_q     <= '0;
    end else begin
      if (write_en) begin
        write_ptr_q <= advance(write_ptr_q);
      end
      if (read_en) begin
        read_ptr_q <= advance(read_ptr_q);
      end
      if (write_en != read_en) begin
        level_q <= write_en ? level_q + LevelW'(1) : level_q - LevelW'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  // A packed array keeps the entries as plain flops. Synthesis would treat an
  // unpacked array as a memory and refuse it past the flow's memory size limit.
  logic [DEPTH-1:0][WIDTH-1:0] storage_q;

  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_entry
    always_ff @(posedge clk) begin
      if (write_en && (write_ptr_q == ptr_t'(entry))) begin
        storage_q[entry] <= push_data;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign pop_data = storage_q[read_ptr_q];
  assign empty    = (level_q == '0);
  assign full     = (level_q == LevelW'(DEPTH));
  assign level    = level_q;

endmodule
