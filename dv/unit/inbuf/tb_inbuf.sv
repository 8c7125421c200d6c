// =============================================================================
// tb_inbuf.sv
// Input buffer testbench top, link port size
// =============================================================================

module tb_inbuf;

  tb_inbuf_bench #(
      .SLOTS   (hmk_pkg::INBUF_SLOTS),
      .RESERVED(hmk_pkg::VC_RESERVED),
      .SHARED  (hmk_pkg::SHARED_POOL)
  ) u_bench ();

endmodule
