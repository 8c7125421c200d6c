// =============================================================================
// hmk_vcalloc_prop.sv
// Output VC ownership proof
// =============================================================================

module hmk_vcalloc_prop #(
    parameter  int unsigned NUM_INPUTS  = 2,
    localparam int unsigned NUM_VCS     = hmk_pkg::NUM_VCS,
    localparam int unsigned VC_W        = hmk_pkg::VC_W,
    localparam int unsigned REQUESTERS  = NUM_INPUTS * NUM_VCS,
    localparam int unsigned REQUESTER_W = $clog2(REQUESTERS)
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic [REQUESTERS-1:0]              request,
    input logic [REQUESTERS-1:0][NUM_VCS-1:0] vc_mask,
    input logic [REQUESTERS-1:0]              abort,
    input logic [   NUM_VCS-1:0]              available,
    input logic                               live,
    input logic                               release_valid,
    input logic [      VC_W-1:0]              release_vc
);

  logic [REQUESTERS-1:0]                  eligible;
  logic [REQUESTERS-1:0]                  grant;
  logic [REQUESTERS-1:0][       VC_W-1:0] grant_vc;
  logic [   NUM_VCS-1:0]                  busy;
  logic [   NUM_VCS-1:0][REQUESTER_W-1:0] owner;
  logic [   NUM_VCS-1:0]                  next_valid;
  logic [   NUM_VCS-1:0][REQUESTER_W-1:0] next_owner;
  logic [REQUESTERS-1:0]                  active;
  logic                                   corrected;

  hmk_vcalloc #(
      .PORT      (1),
      .NUM_INPUTS(NUM_INPUTS)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .request      (request),
      .vc_mask      (vc_mask),
      .abort        (abort),
      .available    (available),
      .live         (live),
      .release_valid(release_valid),
      .release_vc   (release_vc),
      .eligible     (eligible),
      .grant        (grant),
      .grant_vc     (grant_vc),
      .busy         (busy),
      .owner        (owner),
      .next_valid   (next_valid),
      .next_owner   (next_owner),
      .active       (active),
      .corrected    (corrected)
  );

  // ---------------------------------------------------------------------------
  // Reset in the first cycle
  // ---------------------------------------------------------------------------

  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb if (!started) assume (!rst_n);

  // ---------------------------------------------------------------------------
  // Holders as seen at the ports
  // ---------------------------------------------------------------------------

  logic [REQUESTERS-1:0] holding;
  logic [   NUM_VCS-1:0] released;
  logic [   NUM_VCS-1:0] granted;
  logic [   NUM_VCS-1:0] single_granted;

  always_comb begin
    holding        = '0;
    granted        = '0;
    single_granted = '0;
    for (int v = 0; v < NUM_VCS; v++) begin
      if (busy[v]) holding[owner[v]] = 1'b1;
      if (next_valid[v]) holding[next_owner[v]] = 1'b1;
      released[v] = release_valid && (release_vc == VC_W'(v));
    end
    for (int r = 0; r < REQUESTERS; r++) begin
      if (grant[r]) begin
        granted[grant_vc[r]] = 1'b1;
        if ((vc_mask[r] & (vc_mask[r] - 1)) == '0) single_granted[grant_vc[r]] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Legal use
  // ---------------------------------------------------------------------------

  // A requester asks for one VC class at a time and not while it holds a
  // VC, and only the owner's end flit releases a VC
  always_comb begin
    if (rst_n) begin
      for (int r = 0; r < REQUESTERS; r++) begin
        if (request[r]) assume (vc_mask[r] != '0 && !holding[r]);
      end
      if (release_valid) assume (busy[release_vc]);
    end
  end

  // ---------------------------------------------------------------------------
  // Previous cycle
  // ---------------------------------------------------------------------------

  logic                                   past_valid = 1'b0;
  logic [REQUESTERS-1:0]                  past_abort;
  logic [REQUESTERS-1:0]                  past_grant;
  logic [REQUESTERS-1:0][       VC_W-1:0] past_grant_vc;
  logic [   NUM_VCS-1:0]                  past_busy;
  logic [   NUM_VCS-1:0][REQUESTER_W-1:0] past_owner;
  logic [   NUM_VCS-1:0]                  past_next_valid;
  logic [   NUM_VCS-1:0][REQUESTER_W-1:0] past_next_owner;
  logic [   NUM_VCS-1:0]                  past_released;

  always_ff @(posedge clk) begin
    past_valid      <= rst_n;
    past_abort      <= abort;
    past_grant      <= grant;
    past_grant_vc   <= grant_vc;
    past_busy       <= busy;
    past_owner      <= owner;
    past_next_valid <= next_valid;
    past_next_owner <= next_owner;
    past_released   <= released;
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  always_comb begin
    if (started && rst_n) begin

      // Grants
      for (int r = 0; r < REQUESTERS; r++) begin
        if (grant[r]) begin
          assert (request[r]);
          assert (vc_mask[r][grant_vc[r]]);
          if ((vc_mask[r] & (vc_mask[r] - 1)) != '0) assert (!busy[grant_vc[r]]);
          if (busy[grant_vc[r]]) assert (!next_valid[grant_vc[r]]);
          if (!busy[grant_vc[r]]) assert (available[grant_vc[r]]);
          for (int q = 0; q < REQUESTERS; q++) begin
            if (q != r && grant[q]) assert (grant_vc[q] != grant_vc[r]);
          end
        end
      end

      // One owner and one next owner per VC, one VC per requester
      for (int v = 0; v < NUM_VCS; v++) begin
        if (next_valid[v]) assert (busy[v] && next_owner[v] != owner[v]);
        for (int w = 0; w < NUM_VCS; w++) begin
          if (w != v && busy[v] && busy[w]) assert (owner[v] != owner[w]);
          if (w != v && busy[v] && next_valid[w]) assert (owner[v] != next_owner[w]);
          if (w != v && next_valid[v] && next_valid[w]) assert (next_owner[v] != next_owner[w]);
        end
      end
    end

    // Ownership changes only by a grant, a release or an abort
    if (started && rst_n && past_valid) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        if (past_busy[v] && !past_released[v] && !past_abort[past_owner[v]]) begin
          assert (busy[v] && owner[v] == past_owner[v]);
        end
        if (past_busy[v] && past_released[v] && past_next_valid[v]
            && !past_abort[past_next_owner[v]]) begin
          assert (busy[v] && owner[v] == past_next_owner[v]);
        end
        if (busy[v] && !(past_busy[v] && owner[v] == past_owner[v])
            && !(past_next_valid[v] && owner[v] == past_next_owner[v])) begin
          assert (past_grant[owner[v]] && past_grant_vc[owner[v]] == VC_W'(v));
        end
        if (next_valid[v] && !(past_next_valid[v] && next_owner[v] == past_next_owner[v])) begin
          assert (past_grant[next_owner[v]] && past_grant_vc[next_owner[v]] == VC_W'(v));
        end
      end
    end
  end

endmodule
