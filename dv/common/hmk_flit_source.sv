// =============================================================================
// hmk_flit_source.sv
// Output queue stand-in with credit mirror
// =============================================================================

module hmk_flit_source #(
    parameter int SIDE = 0
) (
    input logic              clk,
    input logic              rst_n,
          hmk_txq_if.source  tx,
          hmk_credit_if.sink rx_credit,
          hmk_mirror_if.outq mirror
);
  import hmk_pkg::*;
  import hmk_link_bfm_pkg::*;

  // ---------------------------------------------------------------------------
  // Knobs
  // ---------------------------------------------------------------------------

  bit                        enable = 0;
  bit          [NUM_VCS-1:0] vc_enable = '1;
  int unsigned               rate_percent = 100;
  int unsigned               min_length = 1;
  int unsigned               max_length = 8;
  int                        budget = -1;
  bit                        offer_in_reset = 0;
  // Share of cycles that announce a coming flit whether or not one follows
  int unsigned               coming_percent = 0;
  // Packets end with an error end mark after this many flits (0: never)
  int unsigned               cut_after = 0;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------

  int                        count              [NUM_VCS];
  int unsigned               number             [NUM_VCS];
  int unsigned               remaining          [NUM_VCS];
  int unsigned               position           [NUM_VCS];
  int unsigned               sent_flits = 0;
  int unsigned               errors = 0;
  int unsigned               last_vc = 0;
  string                     first_error = "";

  logic                      hold_valid;
  logic                      coming_q;
  logic        [   VC_W-1:0] hold_vc;
  flit_t                     hold_flit;

  assign tx.valid = hold_valid;
  assign tx.vc    = hold_vc;
  assign tx.flit  = hold_flit;

  // Coming is driven at random and promises nothing, which is the worst case
  // for the transmitter's control words
  assign tx.coming = coming_q;

  always @(posedge clk) begin
    coming_q <= rst_n && ($urandom_range(99, 0) < coming_percent);
  end

  function automatic int shared_used();
    int total = 0;
    for (int v = 0; v < NUM_VCS; v++) begin
      if (count[v] > int'(VC_RESERVED)) total += count[v] - int'(VC_RESERVED);
    end
    return total;
  endfunction

  function automatic bit may_send(int v);
    return count[v] < int'(VC_RESERVED) || shared_used() < int'(SHARED_POOL);
  endfunction

  function automatic void fail(string why);
    if (errors == 0) first_error = why;
    errors++;
  endfunction

  initial begin
    for (int v = 0; v < NUM_VCS; v++) begin
      count[v] = 0;
      number[v] = 0;
      remaining[v] = 0;
      position[v] = 0;
    end
    hold_valid = 0;
    coming_q = 0;
    hold_vc = '0;
    hold_flit = '0;
  end

  // ---------------------------------------------------------------------------
  // Offer and handshake
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        count[v] = 0;
        remaining[v] = 0;
        position[v] = 0;
      end
      hold_valid <= 0;

      // A single flit on offer from the first cycle after reset
      if (offer_in_reset) begin
        flit_t flit;
        flit.data = tag_flit(SIDE, 0, number[0]);
        flit.kind = KIND_SINGLE;
        remaining[0] = 1;
        hold_valid <= 1;
        hold_vc <= '0;
        hold_flit <= flit;
      end
    end else begin
      logic accepted;
      accepted = hold_valid && tx.ready;

      // Credits from the link
      if (rx_credit.valid) begin
        if (count[rx_credit.vc] <= 0)
          fail($sformatf("credit on VC%0d with none outstanding", rx_credit.vc));
        else count[rx_credit.vc]--;
      end

      if (accepted) begin
        count[hold_vc]++;
        number[hold_vc]++;
        remaining[hold_vc]--;
        position[hold_vc]++;
        sent_flits++;
        if (budget > 0) budget--;
      end

      // Restart from the peer's counts and close every open packet
      if (mirror.load) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          count[v] = int'(mirror.count[v]);
          remaining[v] = 0;
          position[v] = 0;
        end
        hold_valid <= 0;
      end else if (!hold_valid || accepted) begin
        int chosen;
        chosen = -1;
        hold_valid <= 0;
        if (enable && budget != 0 && ($urandom_range(99, 0) < rate_percent)) begin
          for (int k = 1; k <= NUM_VCS; k++) begin
            int v;
            v = (last_vc + k) % NUM_VCS;
            if (chosen < 0 && vc_enable[v] && may_send(v)) chosen = v;
          end
        end
        if (chosen >= 0) begin
          flit_t flit;
          if (remaining[chosen] == 0) begin
            remaining[chosen] = $urandom_range(max_length, min_length);
            position[chosen]  = 0;
          end
          flit.data = tag_flit(SIDE, chosen, number[chosen]);
          if (remaining[chosen] == 1 && position[chosen] == 0) flit.kind = KIND_SINGLE;
          else if (position[chosen] == 0) flit.kind = KIND_HEAD;
          else if (cut_after != 0 && position[chosen] == cut_after) begin
            flit.kind = KIND_ERROR;
            remaining[chosen] = 1;
          end else if (remaining[chosen] == 1) flit.kind = KIND_TAIL;
          else flit.kind = KIND_BODY;
          last_vc = chosen;
          hold_valid <= 1;
          hold_vc <= VC_W'(chosen);
          hold_flit <= flit;
        end
      end
    end
  end

endmodule
