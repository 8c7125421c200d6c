// =============================================================================
// ram_1r1w_check.sv
// Two-port RAM wrapper against an array model
// =============================================================================

module ram_1r1w_check #(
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

  logic              we;
  logic [ADDR_W-1:0] waddr;
  logic [ WIDTH-1:0] wdata;
  logic              re;
  logic [ADDR_W-1:0] raddr;
  logic [ WIDTH-1:0] rdata;

  hmk_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk  (clk),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata),
      .re   (re),
      .raddr(raddr),
      .rdata(rdata)
  );

  logic [WIDTH-1:0] model[DEPTH];
  bit               known[DEPTH];

  function automatic void fail(input string what);
    if (errors < 10) $display("ERROR 1r1w %0dx%0d: %s", DEPTH, WIDTH, what);
    errors++;
  endfunction

  // Mostly a few hot addresses so that reads meet writes, including the ends
  function automatic logic [ADDR_W-1:0] pick_address();
    case ($urandom % 4)
      0: return ADDR_W'($urandom % DEPTH);
      1: return (($urandom % 2) != 0) ? ADDR_W'(DEPTH - 1) : '0;
      default: return ADDR_W'(($urandom % HOT) * (DEPTH / HOT));
    endcase
  endfunction

  initial begin
    logic [WIDTH-1:0] held;
    bit               held_known;
    int               same_address;
    done         = 1'b0;
    errors       = 0;
    same_address = 0;
    held_known   = 1'b0;
    held         = '0;
    we           = 1'b0;
    re           = 1'b0;
    waddr        = '0;
    raddr        = '0;
    wdata        = '0;
    for (int i = 0; i < DEPTH; i++) known[i] = 1'b0;
    for (int n = 0; n < STEPS; n++) begin
      @(negedge clk);
      if (held_known && rdata != held) fail($sformatf("rdata %h, expected %h", rdata, held));
      we    = ($urandom % 3) != 0;
      re    = ($urandom % 3) != 0;
      waddr = pick_address();
      raddr = ($urandom % 3 == 0) ? waddr : pick_address();
      for (int b = 0; b < WIDTH; b++) wdata[b] = 1'($urandom);
      @(posedge clk);

      // Read returns the word before a same-cycle write, and holds after
      if (re) begin
        held       = model[raddr];
        held_known = known[raddr];
        if (we && waddr == raddr) same_address++;
      end
      if (we) begin
        model[waddr] = wdata;
        known[waddr] = 1'b1;
      end
    end
    if (same_address < 50) fail($sformatf("only %0d same-address cycles", same_address));
    done = 1'b1;
  end

endmodule
