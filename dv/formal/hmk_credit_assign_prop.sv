// =============================================================================
// hmk_credit_assign_prop.sv
// Downstream credit assignment and conservation proof
// =============================================================================

module hmk_credit_assign_prop #(
    parameter  int unsigned ROWS    = 2,
    parameter  int unsigned HOLD    = 4,
    localparam int unsigned NUM_VCS = hmk_pkg::NUM_VCS,
    localparam int unsigned VC_W    = hmk_pkg::VC_W,
    localparam int unsigned PORT_W  = hmk_pkg::PORT_W,
    localparam int unsigned LOCAL_W = $clog2(hmk_pkg::GROUP_SIZE),
    localparam int unsigned HOLD_W  = $clog2(HOLD + 1)
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic [NUM_VCS-1:0]                           available,
    input logic [NUM_VCS-1:0]                           grant,
    input logic [NUM_VCS-1:0][ PORT_W-1:0]              grant_port,
    input logic [NUM_VCS-1:0]                           abort_owner,
    input logic [NUM_VCS-1:0]                           abort_next,
    input logic                                         release_valid,
    input logic [   VC_W-1:0]                           release_vc,
    input logic [   ROWS-1:0][NUM_VCS-1:0]              pass,
    input logic [   ROWS-1:0][NUM_VCS-1:0][LOCAL_W-1:0] pass_input,
    input logic [   ROWS-1:0][NUM_VCS-1:0]              pass_tail,
    input logic [   ROWS-1:0][NUM_VCS-1:0]              pass_free
);

  // Tail seen for at least this many cycles before the column can release
  localparam int unsigned RELEASE_AGE = 2;

  // Cycles a holder keeps credits of a packet no longer served, counted
  // until the recall that returns them
  localparam int unsigned STALE_LIMIT = 1;

  localparam int unsigned KEPT_LIMIT = 8;

  typedef logic [1:0] age_t;

  logic                                        spend;
  logic [   VC_W-1:0]                          spend_vc;
  logic [NUM_VCS-1:0]                          banked;
  logic                                        give_back;
  logic [   VC_W-1:0]                          give_back_vc;
  logic [   ROWS-1:0][NUM_VCS-1:0]             spent;
  logic [   ROWS-1:0][NUM_VCS-1:0]             tail_passed;
  logic [   ROWS-1:0][NUM_VCS-1:0][HOLD_W-1:0] returned;
  logic [   ROWS-1:0][NUM_VCS-1:0]             assign_credit;
  logic [NUM_VCS-1:0][LOCAL_W-1:0]             assign_tag;
  logic [   ROWS-1:0][NUM_VCS-1:0]             recall;

  // Output VC owners kept by the wrapper in place of hmk_vcalloc
  logic [NUM_VCS-1:0]                          busy_q;
  logic [NUM_VCS-1:0][ PORT_W-1:0]             owner_q;
  age_t [NUM_VCS-1:0]                          owner_age_q;
  logic [NUM_VCS-1:0]                          owner_used_q;
  logic [NUM_VCS-1:0]                          next_valid_q;
  logic [NUM_VCS-1:0][ PORT_W-1:0]             next_q;
  age_t [NUM_VCS-1:0]                          next_age_q;
  logic [NUM_VCS-1:0]                          next_used_q;

  hmk_credit_assign #(
      .ROWS(ROWS),
      .HOLD(HOLD)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .available    (available),
      .spend        (spend),
      .spend_vc     (spend_vc),
      .banked       (banked),
      .give_back    (give_back),
      .give_back_vc (give_back_vc),
      .vc_busy      (busy_q),
      .vc_owner     (owner_q),
      .vc_next_valid(next_valid_q),
      .vc_next      (next_q),
      .release_valid(release_valid),
      .release_vc   (release_vc),
      .spent        (spent),
      .tail_passed  (tail_passed),
      .returned     (returned),
      .assign_credit(assign_credit),
      .assign_tag   (assign_tag),
      .recall       (recall),
      .corrected    ()
  );

  // ---------------------------------------------------------------------------
  // Reset in the first cycle
  // ---------------------------------------------------------------------------

  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb assume (rst_n == started);

  // ---------------------------------------------------------------------------
  // Packets at the subswitch
  // ---------------------------------------------------------------------------

  function automatic logic [PORT_W-1:0] port_of(int row, logic [LOCAL_W-1:0] local_input);
    return PORT_W'((row << LOCAL_W) | int'(local_input));
  endfunction

  logic [   ROWS-1:0][NUM_VCS-1:0][PORT_W-1:0] pass_port;
  logic [   ROWS-1:0][NUM_VCS-1:0]             pass_owner;
  logic [   ROWS-1:0][NUM_VCS-1:0]             pass_next;
  logic [NUM_VCS-1:0]                          owner_live;
  logic [NUM_VCS-1:0]                          next_live;
  logic [NUM_VCS-1:0]                          owner_tail;
  logic [NUM_VCS-1:0]                          next_tail;
  logic [NUM_VCS-1:0]                          owner_moved;
  logic [NUM_VCS-1:0]                          owner_use;
  logic [NUM_VCS-1:0]                          next_use;

  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      owner_live[v] = busy_q[v] && (owner_age_q[v] == '0);
      next_live[v]  = busy_q[v] && next_valid_q[v] && (next_age_q[v] == '0);
      owner_use[v]  = 1'b0;
      next_use[v]   = 1'b0;
      owner_tail[v] = 1'b0;
      next_tail[v]  = 1'b0;
      for (int r = 0; r < ROWS; r++) begin
        pass_port[r][v] = port_of(r, pass_input[r][v]);
        pass_owner[r][v] = pass[r][v] && owner_live[v] && (owner_q[v] == pass_port[r][v]);
        pass_next[r][v]  = pass[r][v] && !pass_owner[r][v] && next_live[v]
            && (next_q[v] == pass_port[r][v]);
        owner_use[v] = owner_use[v] | pass_owner[r][v];
        next_use[v] = next_use[v] | pass_next[r][v];
        owner_tail[v] = owner_tail[v] | (pass_owner[r][v] && pass_tail[r][v]);
        next_tail[v] = next_tail[v] | (pass_next[r][v] && pass_tail[r][v]);
      end
      owner_moved[v] = abort_owner[v] || (release_valid && release_vc == VC_W'(v));
    end
  end

  // ---------------------------------------------------------------------------
  // Output VC owners
  // ---------------------------------------------------------------------------

  function automatic age_t older(age_t age, logic tail);
    if (age != '0) return (age == 2'd1) ? 2'd2 : age;
    return tail ? 2'd1 : 2'd0;
  endfunction

  always_ff @(posedge clk) begin
    for (int v = 0; v < NUM_VCS; v++) begin
      if (!rst_n) begin
        busy_q[v]       <= 1'b0;
        owner_q[v]      <= '0;
        owner_age_q[v]  <= '0;
        owner_used_q[v] <= 1'b0;
        next_valid_q[v] <= 1'b0;
        next_q[v]       <= '0;
        next_age_q[v]   <= '0;
        next_used_q[v]  <= 1'b0;
      end else if (owner_moved[v]) begin
        busy_q[v]       <= next_valid_q[v];
        owner_q[v]      <= next_q[v];
        owner_age_q[v]  <= older(next_age_q[v], next_tail[v]);
        owner_used_q[v] <= next_used_q[v] | next_use[v];
        next_valid_q[v] <= 1'b0;
        next_age_q[v]   <= '0;
        next_used_q[v]  <= 1'b0;
      end else if (grant[v] && !busy_q[v]) begin
        busy_q[v]       <= 1'b1;
        owner_q[v]      <= grant_port[v];
        owner_age_q[v]  <= '0;
        owner_used_q[v] <= 1'b0;
      end else begin
        owner_age_q[v]  <= older(owner_age_q[v], owner_tail[v]);
        owner_used_q[v] <= owner_used_q[v] | owner_use[v];
        if (abort_next[v]) begin
          next_valid_q[v] <= 1'b0;
          next_age_q[v]   <= '0;
          next_used_q[v]  <= 1'b0;
        end else if (grant[v]) begin
          next_valid_q[v] <= 1'b1;
          next_q[v]       <= grant_port[v];
          next_age_q[v]   <= '0;
          next_used_q[v]  <= 1'b0;
        end else begin
          next_age_q[v]  <= older(next_age_q[v], next_tail[v]);
          next_used_q[v] <= next_used_q[v] | next_use[v];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Holders at the subswitches
  // ---------------------------------------------------------------------------

  // A credit can be used in the cycle it arrives, and a credit under recall
  // cannot. The recall returns everything held before it, and a credit that
  // arrives with it stays under the new tag.
  logic [ROWS-1:0][NUM_VCS-1:0][ HOLD_W-1:0] held_q;
  logic [ROWS-1:0][NUM_VCS-1:0][LOCAL_W-1:0] tag_q;
  logic [ROWS-1:0][NUM_VCS-1:0]              credit_ok;
  logic [ROWS-1:0][NUM_VCS-1:0]              use_credit;

  always_comb begin
    for (int r = 0; r < ROWS; r++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        credit_ok[r][v] = ((held_q[r][v] != '0) && !recall[r][v] && (tag_q[r][v] == pass_input[r][v]))
            || (assign_credit[r][v] && (assign_tag[v] == pass_input[r][v]));
        use_credit[r][v] = pass[r][v] && !pass_free[r][v];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int r = 0; r < ROWS; r++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        if (!rst_n) begin
          held_q[r][v]      <= '0;
          tag_q[r][v]       <= '0;
          returned[r][v]    <= '0;
          spent[r][v]       <= 1'b0;
          tail_passed[r][v] <= 1'b0;
        end else begin
          if (recall[r][v]) begin
            held_q[r][v]   <= HOLD_W'(assign_credit[r][v]) - HOLD_W'(use_credit[r][v]);
            returned[r][v] <= held_q[r][v];
          end else begin
            held_q[r][v] <= held_q[r][v] + HOLD_W'(assign_credit[r][v]) - HOLD_W'(use_credit[r][v]);
            returned[r][v] <= '0;
          end
          if (assign_credit[r][v]) tag_q[r][v] <= assign_tag[v];
          spent[r][v]       <= use_credit[r][v];
          tail_passed[r][v] <= pass[r][v] && pass_tail[r][v];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Legal use
  // ---------------------------------------------------------------------------

  always_comb begin
    if (rst_n) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        // Two rows hold input ports 0 to 15
        if (grant[v]) assume (grant_port[v] < PORT_W'(ROWS * hmk_pkg::GROUP_SIZE));

        // Only VC0 and VC1 take a next owner, and a grant does not meet a
        // release or abort of the same VC
        if (grant[v] && busy_q[v])
          assume (v <= 1 && !next_valid_q[v] && !owner_moved[v] && !abort_next[v]);

        // The buffer claim keeps a second packet of the owner's input port
        // out of the slot until the owner's tail has passed the subswitch
        if (grant[v] && busy_q[v]) assume (grant_port[v] != owner_q[v] || owner_age_q[v] != '0);

        // The column releases only the owner, after its tail has left its
        // output register
        if (release_valid && release_vc == VC_W'(v))
          assume (busy_q[v] && owner_age_q[v] == age_t'(RELEASE_AGE));

        // An abort names a packet that has launched no flit
        if (abort_owner[v]) assume (busy_q[v] && !owner_used_q[v] && !owner_use[v]);
        if (abort_next[v])
          assume (next_valid_q[v] && !next_used_q[v] && !next_use[v] && !owner_moved[v]);

        for (int r = 0; r < ROWS; r++) begin
          // Only a packet that owns or follows the VC sends flits, and its
          // tail ends them
          if (pass[r][v]) assume (pass_owner[r][v] || pass_next[r][v]);

          // A flit passes on a credit tagged with its input, or without one
          // only as the owner on a dead port
          if (pass[r][v] && !pass_free[r][v]) assume (credit_ok[r][v]);
          if (pass[r][v] && pass_free[r][v]) assume (pass_owner[r][v]);
        end
      end

      // One flit per cycle at each subswitch output
      for (int r = 0; r < ROWS; r++) begin
        assume ((pass[r] & (pass[r] - 1'b1)) == '0);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // History
  // ---------------------------------------------------------------------------

  // Packet served, credits kept at the assigner and stale holders
  logic        [NUM_VCS-1:0]                   expected_valid_q;
  logic        [NUM_VCS-1:0][ PORT_W-1:0]      expected_port_q;
  logic signed [NUM_VCS-1:0][        5:0]      kept_q;
  logic signed [NUM_VCS-1:0][        5:0]      at_assigner;
  logic        [NUM_VCS-1:0]                   drawn;
  logic        [NUM_VCS-1:0]                   given_back;
  logic signed [NUM_VCS-1:0][        5:0]      returned_sum;
  logic        [   ROWS-1:0][NUM_VCS-1:0]      stale;
  logic        [   ROWS-1:0][NUM_VCS-1:0][1:0] stale_q;

  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      drawn[v]        = spend && (spend_vc == VC_W'(v));
      given_back[v]   = give_back && (give_back_vc == VC_W'(v));
      at_assigner[v]  = kept_q[v];
      returned_sum[v] = '0;
      for (int r = 0; r < ROWS; r++) begin
        returned_sum[v] = returned_sum[v] + 6'(returned[r][v]);
        at_assigner[v] = at_assigner[v] - 6'(assign_credit[r][v]);
        stale[r][v] = (held_q[r][v] != '0) &&
            !(owner_live[v] && owner_q[v] == port_of(r, tag_q[r][v])) &&
            !(next_live[v] && next_q[v] == port_of(r, tag_q[r][v]));
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int v = 0; v < NUM_VCS; v++) begin
      if (!rst_n) begin
        expected_valid_q[v] <= 1'b0;
        expected_port_q[v]  <= '0;
        kept_q[v]           <= '0;
      end else begin
        expected_valid_q[v] <= owner_live[v] || next_live[v];
        expected_port_q[v]  <= owner_live[v] ? owner_q[v] : next_q[v];
        kept_q[v]           <= at_assigner[v] + 6'(drawn[v]) + returned_sum[v] - 6'(given_back[v]);
      end
      for (int r = 0; r < ROWS; r++) begin
        if (!rst_n || !stale[r][v] || recall[r][v]) stale_q[r][v] <= '0;
        else if (stale_q[r][v] != 2'd3) stale_q[r][v] <= stale_q[r][v] + 2'd1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  always_comb begin
    if (rst_n) begin
      // Draws
      assert (!spend || available[spend_vc]);

      for (int v = 0; v < NUM_VCS; v++) begin
        // Conservation at the assigner
        assert (at_assigner[v] >= 0);
        assert (at_assigner[v] <= 6'(KEPT_LIMIT));
        assert (banked[v] == (at_assigner[v] != 0));
        assert (!drawn[v] || at_assigner[v] == 0);

        // Give-back only from an idle VC with credits banked
        assert (!given_back[v] || (at_assigner[v] != 0 && !owner_live[v] && !next_live[v]));

        for (int r = 0; r < ROWS; r++) begin
          // One holder per VC
          for (int q = r + 1; q < ROWS; q++) begin
            assert (!(assign_credit[r][v] && assign_credit[q][v]));
          end

          // Tagged for the packet served
          assert (!assign_credit[r][v] || (expected_valid_q[v] && expected_port_q[v] == port_of(
              r, assign_tag[v]
          )));

          // Holder bound and unused credits returned
          assert (held_q[r][v] <= HOLD_W'(HOLD));
          assert (stale_q[r][v] <= 2'(STALE_LIMIT));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Handoff cases reached
  // ---------------------------------------------------------------------------

  always_comb begin
    if (rst_n) begin
      cover (release_valid && next_valid_q[release_vc] && banked[release_vc]);
      cover (recall[1][1] && assign_credit[1][1] && assign_tag[1] != tag_q[1][1] && held_q[1][1] != '0);
      cover (abort_next[0] && held_q[0][0] != '0 && port_of(0, tag_q[0][0]) == next_q[0]);
      cover (pass_next[0][0] && pass_tail[0][0]);
    end
  end

endmodule
