// =============================================================================
// ram_1rw_check.sv
// Single-port RAM wrapper against an array model
// =============================================================================

module ram_1rw_check #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 16,
    parameter int unsigned STEPS = 6000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned HOT = 6;

  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;

  hmk_ram_1rw #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  logic [WIDTH-1:0] model[DEPTH];
  bit               known[DEPTH];

  function automatic void fail(input string what);
    if (errors < 10) $display("ERROR 1rw %0dx%0d: %s", DEPTH, WIDTH, what);
    errors++;
  endfunction

  function automatic logic [ADDR_W-1:0] pick_address();
    case ($urandom % 4)
      0: return ADDR_W'($urandom % DEPTH);
      1: return (($urandom % 2) != 0) ? ADDR_W'(DEPTH - 1) : '0;
      default: return ADDR_W'(($urandom % HOT) * (DEPTH / HOT));
    endcase
  endfunction

  initial begin
    logic [WIDTH-1:0] expected;
    bit               check_next;
    int               reads;
    done       = 1'b0;
    errors     = 0;
    reads      = 0;
    check_next = 1'b0;
    expected   = '0;
    en         = 1'b0;
    we         = 1'b0;
    addr       = '0;
    wdata      = '0;
    for (int i = 0; i < DEPTH; i++) known[i] = 1'b0;
    for (int n = 0; n < STEPS; n++) begin
      @(negedge clk);
      if (check_next) begin
        reads++;
        if (rdata != expected) fail($sformatf("rdata %h, expected %h", rdata, expected));
      end
      en   = ($urandom % 4) != 0;
      we   = ($urandom % 2) != 0;
      addr = pick_address();
      for (int b = 0; b < WIDTH; b++) wdata[b] = 1'($urandom);
      @(posedge clk);

      // Data is defined only in the cycle after a read
      check_next = en && !we && known[addr];
      if (en && !we) expected = model[addr];
      if (en && we) begin
        model[addr] = wdata;
        known[addr] = 1'b1;
      end
    end
    if (reads < STEPS / 8) fail($sformatf("only %0d checked reads", reads));
    done = 1'b1;
  end

endmodule
