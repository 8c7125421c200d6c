// =============================================================================
// hmk_flit_sink.sv
// Input buffer stand-in returning credits
// =============================================================================

module hmk_flit_sink #(
    parameter int SIDE = 0
) (
    input logic                   clk,
    input logic                   rst_n,
          hmk_flit_if.sink        in,
          hmk_credit_if.source    credit,
          hmk_port_ctrl_if.buffer ctrl
);
  import hmk_pkg::*;
  import hmk_link_bfm_pkg::*;

  // ---------------------------------------------------------------------------
  // Knobs
  // ---------------------------------------------------------------------------

  int unsigned               drain_percent = 100;
  bit          [NUM_VCS-1:0] stall = '0;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------

  flit_t                     queue               [NUM_VCS] [$];
  int unsigned               returned            [NUM_VCS];
  int unsigned               received            [NUM_VCS];
  int unsigned               flushed = 0;
  int unsigned               errors = 0;
  int unsigned               last_vc = 0;
  string                     first_error = "";

  logic                      credit_valid;
  logic        [   VC_W-1:0] credit_vc;

  assign credit.valid = credit_valid;
  assign credit.vc = credit_vc;
  assign ctrl.restart_req = 1'b0;

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_held
    assign ctrl.held[v] = HELD_W'(queue[v].size());
  end

  function automatic void fail(string why);
    if (errors == 0) first_error = why;
    errors++;
  endfunction

  function automatic int shared_used();
    int total = 0;
    for (int v = 0; v < NUM_VCS; v++) begin
      if (queue[v].size() > int'(VC_RESERVED)) total += queue[v].size() - int'(VC_RESERVED);
    end
    return total;
  endfunction

  function automatic int buffered(int v);
    return queue[v].size();
  endfunction

  initial begin
    for (int v = 0; v < NUM_VCS; v++) begin
      returned[v] = 0;
      received[v] = 0;
    end
    credit_valid = 0;
    credit_vc = '0;
  end

  // ---------------------------------------------------------------------------
  // Arrival, drain and flush
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    credit_valid <= 0;
    if (!rst_n || ctrl.restart) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        flushed += queue[v].size();
        queue[v].delete();
      end
      if (rst_n && in.valid) fail("flit delivered during port restart");
    end else begin
      int chosen;
      chosen = -1;

      // Arrival
      if (in.valid) begin
        if (queue[in.vc].size() >= int'(VC_RESERVED) && shared_used() >= int'(SHARED_POOL)) begin
          fail($sformatf("credit violation on VC%0d", in.vc));
        end
        if (in.flit.kind inside {KIND_CONTROL, KIND_RESERVED}) begin
          fail($sformatf("flit of kind %0d delivered", in.flit.kind));
        end
        queue[in.vc].push_back(in.flit);
        received[in.vc]++;
      end

      // Drain one flit and return its credit
      if ($urandom_range(99, 0) < drain_percent) begin
        for (int k = 1; k <= NUM_VCS; k++) begin
          int v;
          v = (last_vc + k) % NUM_VCS;
          if (chosen < 0 && !stall[v] && queue[v].size() != 0) chosen = v;
        end
      end
      if (chosen >= 0) begin
        void'(queue[chosen].pop_front());
        returned[chosen]++;
        last_vc = chosen;
        credit_valid <= 1;
        credit_vc <= VC_W'(chosen);
      end
    end
  end

endmodule
