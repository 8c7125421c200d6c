// =============================================================================
// tb_inbuf_mgmt.sv
// Input buffer testbench top, management port size
// =============================================================================

module tb_inbuf_mgmt;

  tb_inbuf_bench #(
      .SLOTS   (hmk_pkg::MGMT_INBUF_SLOTS),
      .RESERVED(hmk_pkg::MGMT_VC_RESERVED),
      .SHARED  (hmk_pkg::MGMT_SHARED_POOL)
  ) u_bench ();

endmodule
