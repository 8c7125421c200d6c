// =============================================================================
// hmk_inbuf_alloc_prop.sv
// Slot ownership and free count proof
// =============================================================================

module hmk_inbuf_alloc_prop #(
    parameter  int unsigned SLOTS  = 8,
    localparam int unsigned ADDR_W = $clog2(SLOTS)
) (
    input logic              clk,
    input logic              rst_n,
    input logic              clear,
    input logic              take,
    input logic              release_valid,
    input logic [ADDR_W-1:0] release_slot
);

  localparam int unsigned COUNT_W = $clog2(SLOTS + 1);

  logic              ready;
  logic [ADDR_W-1:0] slot;
  logic              corrected;
  logic              uncorrectable;
  logic              state_mismatch;

  hmk_inbuf_alloc #(
      .SLOTS(SLOTS)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .take          (take),
      .ready         (ready),
      .slot          (slot),
      .release_valid (release_valid),
      .release_slot  (release_slot),
      .corrected     (corrected),
      .uncorrectable (uncorrectable),
      .state_mismatch(state_mismatch)
  );

  // ---------------------------------------------------------------------------
  // Reset in the first cycle
  // ---------------------------------------------------------------------------

  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb if (!started) assume (!rst_n);

  // ---------------------------------------------------------------------------
  // Slots held by the buffer
  // ---------------------------------------------------------------------------

  logic [  SLOTS-1:0] held;
  logic [COUNT_W-1:0] held_count;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      held <= '0;
    end else begin
      if (release_valid) held[release_slot] <= 1'b0;
      if (take && ready) held[slot] <= 1'b1;
    end
  end

  always_comb begin
    held_count = '0;
    for (int s = 0; s < SLOTS; s++) held_count += COUNT_W'(held[s]);
  end

  // Cycles since the last take, release, flush or reset
  localparam int unsigned SETTLE_CYCLES = 4;

  logic [2:0] settled;

  always_ff @(posedge clk) begin
    if (!rst_n || clear || take || release_valid) begin
      settled <= '0;
    end else if (settled < 3'(SETTLE_CYCLES)) begin
      settled <= settled + 3'd1;
    end
  end

  // ---------------------------------------------------------------------------
  // Legal use
  // ---------------------------------------------------------------------------

  // Only held slots are released, never during a flush, and a take waits for
  // ready
  always_comb begin
    if (rst_n) begin
      if (take) assume (ready && !clear);
      if (release_valid) assume (held[release_slot] && !clear);
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  always_comb begin
    if (started && rst_n) begin
      if (ready) assert (!held[slot]);
      if (held_count == COUNT_W'(SLOTS)) assert (!ready);
      if (!clear && held_count < COUNT_W'(SLOTS) && settled >= 3'(SETTLE_CYCLES)) assert (ready);
      assert (!corrected && !uncorrectable && !state_mismatch);
    end
  end

endmodule
