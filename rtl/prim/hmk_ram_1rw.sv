// =============================================================================
// hmk_ram_1rw.sv
// Single-port RAM wrapper
// =============================================================================

module hmk_ram_1rw #(
    parameter  int unsigned WIDTH  = 64,
    parameter  int unsigned DEPTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  // ---------------------------------------------------------------------------
  // Macro choice
  // ---------------------------------------------------------------------------

  localparam int unsigned MACROS = 9;
  localparam int unsigned MACRO_DEPTH[MACROS] = '{128, 2048, 256, 256, 256, 64, 64, 64, 64};
  localparam int unsigned MACRO_WIDTH[MACROS] = '{64, 39, 256, 32, 34, 21, 25, 256, 28};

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
      if (en && we) begin
        mem[addr] <= wdata;
      end
      if (en && !we) begin
        rdata <= mem[addr];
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

    logic [     WIDE_W-1:0]             wdata_wide;
    logic [       ROWS-1:0][WIDE_W-1:0] rdata_rows;
    logic [       ROWS-1:0]             read_row_q;
    logic [     WIDE_W-1:0]             rdata_wide;
    logic [TILE_ADDR_W-1:0]             tile_addr;

    assign wdata_wide = WIDE_W'(wdata);
    assign tile_addr  = TILE_ADDR_W'(addr);

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic enable_here;

      assign enable_here = en && ((32'(addr) >> TILE_ADDR_W) == 32'(row));

      // Row of the last read
      always_ff @(posedge clk) begin
        if (en && !we) begin
          read_row_q[row] <= enable_here;
        end
      end

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        logic [TILE_WIDTH-1:0] tile_wdata;
        logic [TILE_WIDTH-1:0] tile_rdata;

        assign tile_wdata = wdata_wide[column*TILE_WIDTH+:TILE_WIDTH];
        assign rdata_rows[row][column*TILE_WIDTH+:TILE_WIDTH] = tile_rdata;

        case (MACRO)
          0: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk   (clk),
                .ce_in (enable_here),
                .we_in (we),
                .addr_in(tile_addr),
                .wd_in (tile_wdata),
                .rd_out(tile_rdata)
            );
          end
          1: begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk   (clk),
                .ce_in (enable_here),
                .we_in (we),
                .addr_in(tile_addr),
                .wd_in (tile_wdata),
                .rd_out(tile_rdata)
            );
          end
          2: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk   (clk),
                .ce_in (enable_here),
                .we_in (we),
                .addr_in(tile_addr),
                .wd_in (tile_wdata),
                .rd_out(tile_rdata)
            );
          end
          3: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk   (clk),
                .ce_in (enable_here),
                .we_in (we),
                .addr_in(tile_addr),
                .wd_in (tile_wdata),
                .rd_out(tile_rdata)
            );
          end
          4: begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk   (clk),
                .ce_in (enable_here),
                .we_in (we),
                .addr_in(tile_addr),
                .wd_in (tile_wdata),
                .rd_out(tile_rdata)
            );
          end
          5: begin : g_64x21
            fakeram7_64x21 u_macro (
                .clk   (clk),
                .ce_in (enable_here),
                .we_in (we),
                .addr_in(tile_addr),
                .wd_in (tile_wdata),
                .rd_out(tile_rdata)
            );
          end
          6: begin : g_64x25
            fakeram7_64x25 u_macro (
                .clk   (clk),
                .ce_in (enable_here),
                .we_in (we),
                .addr_in(tile_addr),
                .wd_in (tile_wdata),
                .rd_out(tile_rdata)
            );
          end
          7: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk   (clk),
                .ce_in (enable_here),
                .we_in (we),
                .addr_in(tile_addr),
                .wd_in (tile_wdata),
                .rd_out(tile_rdata)
            );
          end
          default:
          begin : g_64x28
            fakeram7_64x28 u_macro (
                .clk   (clk),
                .ce_in (enable_here),
                .we_in (we),
                .addr_in(tile_addr),
                .wd_in (tile_wdata),
                .rd_out(tile_rdata)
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
