// =============================================================================
// hmk_top_reset_paths.svh
// Paths of the reset leaves and restart registers
// =============================================================================

  // Keep every path into the reset tree and the restart flops here, because
  // they move whenever the tree is restructured. check_reset_paths fails a
  // test whose leaf count no longer matches the router.

  // Core reset leaves, three flops voted at the output each
  `define HMK_CORE_LEAVES                (NUM_PORTS + NUM_GROUPS + 3 + hmk_mgmt_pkg::MGMT_LEAVES)
  `define HMK_CORE_LEAF_OUT              dut.rst_n
  `define HMK_CORE_LEAF_COPY(leaf, copy) dut.u_core_rst_tree.g_leaf[leaf].u_leaf.copy_q[copy]
  `define HMK_CORE_LEAF_MISMATCH(leaf) \
    ((`HMK_CORE_LEAF_COPY(leaf, 0) != `HMK_CORE_LEAF_COPY(leaf, 1)) \
        || (`HMK_CORE_LEAF_COPY(leaf, 1) != `HMK_CORE_LEAF_COPY(leaf, 2)))
  `define HMK_PORT_LEAF(port)            (port)
  `define HMK_SWITCH_LEAF                (NUM_PORTS + NUM_GROUPS)
  `define HMK_MGMT_LEAF                  (NUM_PORTS + NUM_GROUPS + 2)

  // Port restart registers in hmk_fault, two voted flops per link port
  `define HMK_RESTART_LEAVES                    2
  `define HMK_RESTART_OUT(port, leaf)           dut.u_fault.g_port[port].g_restart[leaf].u_restart.q
  `define HMK_RESTART_COPY(port, leaf, copy)    dut.u_fault.g_port[port].g_restart[leaf].u_restart.copy_q[copy]
  `define HMK_RESTART_MISMATCH(port, leaf)      dut.u_fault.g_port[port].g_restart[leaf].u_restart.mismatch

  function automatic void check_reset_paths();
    if ($bits(`HMK_CORE_LEAF_OUT) != `HMK_CORE_LEAVES)
      fail($sformatf("bench: %0d core reset leaves in the router, %0d in the leaf paths",
                     $bits(`HMK_CORE_LEAF_OUT), `HMK_CORE_LEAVES));
  endfunction
