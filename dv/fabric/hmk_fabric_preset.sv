// =============================================================================
// hmk_fabric_preset.sv
// Epoch counter preset for the wrap test
// =============================================================================

// The epoch counters are never cleared and a write to them is an error, and
// the bench cannot reach inside the compiled router model. This module is
// therefore bound into every counter block, where it forces each counter's
// next value to +epoch_preset for two edges right after reset, then releases.
module hmk_fabric_preset (
    input logic clk,
    input logic rst_n
);

  localparam int unsigned EPOCHS = 2;
  localparam int unsigned COUNTERS = 4;
  localparam int unsigned FORCE_EDGES = 2;

  logic [31:0] preset;
  bit          enabled;
  int unsigned edges;

  initial begin
    enabled = $value$plusargs("epoch_preset=%h", preset);
    edges   = 0;
  end

  always @(posedge clk) begin
    if (!rst_n) edges <= 0;
    else if (edges <= FORCE_EDGES) edges <= edges + 1;
  end

  for (genvar e = 0; e < EPOCHS; e++) begin : g_epoch
    for (genvar k = 0; k < COUNTERS; k++) begin : g_counter
      always @(posedge clk) begin
        if (enabled && rst_n && edges == 0)
          force hmk_mgmt_counters.g_epoch[e].g_counter[k].next = preset;
        if (enabled && rst_n && edges == FORCE_EDGES)
          release hmk_mgmt_counters.g_epoch[e].g_counter[k].next;
      end
    end
  end

endmodule

bind hmk_mgmt_counters hmk_fabric_preset u_fabric_preset (
    .clk  (clk),
    .rst_n(rst_n)
);
