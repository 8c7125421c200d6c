// =============================================================================
// hmk_ram_1r1w.sv
// One-read one-write RAM wrapper
// =============================================================================

module hmk_ram_1r1w #(
    parameter  int unsigned WIDTH  = 64,
    parameter  int unsigned DEPTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata,
    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata
);

  // ---------------------------------------------------------------------------
  // Macro choice
  // ---------------------------------------------------------------------------

  localparam int unsigned MACROS = 3;
  localparam int unsigned MACRO_DEPTH[MACROS] = '{128, 64, 32};
  localparam int unsigned MACRO_WIDTH[MACROS] = '{64, 64, 46};

`ifdef SYNTHESIS
  localparam int unsigned MAX_FLOP_BITS = 4096;
  localparam bit USE_MACRO = (WIDTH * DEPTH > MAX_FLOP_BITS);
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  // Fewest tiles first, then fewest macro bits
  function automatic int unsigned pick_macro();
    int unsigned best;
    int unsigned best_tiles;
    int unsigned best_bits;
    best       = 0;
    best_tiles = '1;
    best_bits  = '1;
    for (int unsigned m = 0; m < MACROS; m++) begin
      int unsigned tiles;
      tiles = ((DEPTH + MACRO_DEPTH[m] - 1) / MACRO_DEPTH[m])
          * ((WIDTH + MACRO_WIDTH[m] - 1) / MACRO_WIDTH[m]);
      if (tiles < best_tiles
          || (tiles == best_tiles && tiles * MACRO_DEPTH[m] * MACRO_WIDTH[m] < best_bits)) begin
        best       = m;
        best_tiles = tiles;
        best_bits  = tiles * MACRO_DEPTH[m] * MACRO_WIDTH[m];
      end
    end
    return best;
  endfunction

  if (!USE_MACRO) begin : g_array

    // -------------------------------------------------------------------------
    // Behavioral array
    // -------------------------------------------------------------------------

    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (we) begin
        mem[waddr] <= wdata;
      end
      if (re) begin
        rdata <= mem[raddr];
      end
    end

  end else begin : g_macro

    // -------------------------------------------------------------------------
    // Macro tiles
    // -------------------------------------------------------------------------

    localparam int unsigned MACRO = pick_macro();
    localparam int unsigned TILE_DEPTH = MACRO_DEPTH[MACRO];
    localparam int unsigned TILE_WIDTH = MACRO_WIDTH[MACRO];
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned WIDE_W = COLUMNS * TILE_WIDTH;

    logic [WIDE_W-1:0]             wdata_wide;
    logic [  ROWS-1:0][WIDE_W-1:0] rdata_rows;
    logic [  ROWS-1:0]             read_row_q;
    logic [WIDE_W-1:0]             rdata_wide;

    assign wdata_wide = WIDE_W'(wdata);

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic write_here;
      logic read_here;

      assign write_here = we && ((32'(waddr) >> TILE_ADDR_W) == 32'(row));
      assign read_here  = re && ((32'(raddr) >> TILE_ADDR_W) == 32'(row));

      // Read select is held between reads, like the macro outputs
      always_ff @(posedge clk) begin
        if (re) begin
          read_row_q[row] <= read_here;
        end
      end

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        logic [TILE_ADDR_W-1:0] tile_waddr;
        logic [TILE_ADDR_W-1:0] tile_raddr;
        logic [ TILE_WIDTH-1:0] tile_wdata;
        logic [ TILE_WIDTH-1:0] tile_rdata;

        assign tile_waddr = TILE_ADDR_W'(waddr);
        assign tile_raddr = TILE_ADDR_W'(raddr);
        assign tile_wdata = wdata_wide[column*TILE_WIDTH+:TILE_WIDTH];
        assign rdata_rows[row][column*TILE_WIDTH+:TILE_WIDTH] = tile_rdata;

        case (MACRO)
          0: begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (read_here),
                .raddr_in (tile_raddr),
                .rdata_out(tile_rdata),
                .wen_in   (write_here),
                .waddr_in (tile_waddr),
                .wdata_in (tile_wdata),
                .wmask_in ('1)
            );
          end
          1: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (read_here),
                .raddr_in (tile_raddr),
                .rdata_out(tile_rdata),
                .wen_in   (write_here),
                .waddr_in (tile_waddr),
                .wdata_in (tile_wdata),
                .wmask_in ('1)
            );
          end
          default:
          begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (read_here),
                .raddr_in (tile_raddr),
                .rdata_out(tile_rdata),
                .wen_in   (write_here),
                .waddr_in (tile_waddr),
                .wdata_in (tile_wdata),
                .wmask_in ('1)
            );
          end
        endcase
      end
    end

    // Output select
    always_comb begin
      rdata_wide = '0;
      for (int row = 0; row < ROWS; row++) begin
        rdata_wide |= rdata_rows[row] & {WIDE_W{read_row_q[row]}};
      end
    end

    assign rdata = rdata_wide[WIDTH-1:0];

  end

endmodule
