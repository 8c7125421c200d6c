// =============================================================================
// hmk_prim_chk_ram.sv
// RAM wrapper address checks
// =============================================================================

module hmk_prim_chk_ram #(
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic              clk,
    input logic              we,
    input logic [ADDR_W-1:0] waddr,
    input logic              re,
    input logic [ADDR_W-1:0] raddr
);

  write_in_range :
  assert property (@(posedge clk) we |-> 32'(waddr) < DEPTH)
  else $error("RAM write beyond depth");

  read_in_range :
  assert property (@(posedge clk) re |-> 32'(raddr) < DEPTH)
  else $error("RAM read beyond depth");

  // Legal, and returns the old word
  same_address :
  cover property (@(posedge clk) we && re && waddr == raddr);

endmodule
