// =============================================================================
// hmk_vcalloc_large_tb.sv
// VC allocator test at the large-build size
// =============================================================================

module hmk_vcalloc_large_tb;

  hmk_vcalloc_tb #(
      .NUM_INPUTS (32),
      .ABORT_BY_VC(1'b1)
  ) u_test ();

endmodule
