// =============================================================================
// hmk_subswitch.sv
// One 8x8 subswitch of the hierarchical crossbar
// =============================================================================

module hmk_subswitch
  import hmk_pkg::*;
#(
    parameter  int unsigned OUTPUTS = GROUP_SIZE,
    parameter  int unsigned DEPTH   = 4,
    parameter  int unsigned HOLD    = 4,
    parameter  int unsigned AGE_W   = 3,
    parameter  type         word_t  = xbar_word_t,
    localparam int unsigned LOCAL_W = $clog2(GROUP_SIZE),
    localparam int unsigned HOLD_W  = $clog2(HOLD + 1),
    localparam int unsigned LANES   = 2
) (
    input logic clk,
    input logic rst_n,

    // Row bus of each input, already filtered for this column
    input logic  [GROUP_SIZE-1:0]              bus_valid,
    input word_t [GROUP_SIZE-1:0]              bus_word,
    input logic  [GROUP_SIZE-1:0][   VC_W-1:0] bus_in_vc,
    input logic  [GROUP_SIZE-1:0][LOCAL_W-1:0] bus_target,
    input logic  [GROUP_SIZE-1:0][   VC_W-1:0] bus_out_vc,
    input logic  [GROUP_SIZE-1:0]              bus_first,
    input logic  [GROUP_SIZE-1:0]              bus_last,
    input logic  [GROUP_SIZE-1:0]              bus_error,

    output logic [GROUP_SIZE-1:0][NUM_VCS-1:0] slot_free,

    // Downstream credit holders of the outputs
    input  logic [OUTPUTS-1:0]                           dead,
    input  logic [OUTPUTS-1:0][NUM_VCS-1:0]              owner_here,
    input  logic [OUTPUTS-1:0][NUM_VCS-1:0][LOCAL_W-1:0] owner_local,
    input  logic [OUTPUTS-1:0][NUM_VCS-1:0]              assign_credit,
    input  logic [OUTPUTS-1:0][NUM_VCS-1:0][LOCAL_W-1:0] assign_tag,
    input  logic [OUTPUTS-1:0][NUM_VCS-1:0]              recall,
    output logic [OUTPUTS-1:0][NUM_VCS-1:0]              spent,
    output logic [OUTPUTS-1:0][NUM_VCS-1:0]              tail_passed,
    output logic [OUTPUTS-1:0][NUM_VCS-1:0][ HOLD_W-1:0] returned,

    // Output registers toward the column stages, lane 0 for VC0
    input  logic                                      age_tick,
    input  logic  [OUTPUTS-1:0][LANES-1:0]            take,
    output logic  [OUTPUTS-1:0][LANES-1:0]            head_valid,
    output word_t [OUTPUTS-1:0][LANES-1:0]            head_word,
    output logic  [OUTPUTS-1:0][LANES-1:0][ VC_W-1:0] head_vc,
    output logic  [OUTPUTS-1:0][LANES-1:0]            head_last,
    output logic  [OUTPUTS-1:0][LANES-1:0]            head_paid,
    output logic  [OUTPUTS-1:0][LANES-1:0][AGE_W-1:0] head_age,

    // A voted copy was repaired in this cycle
    output logic corrected
);

  localparam int unsigned INPUTS = GROUP_SIZE;
  localparam int unsigned REQUESTERS = INPUTS * NUM_VCS;
  localparam int unsigned BUFFER_SLOT_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned PAIRS = REQUESTERS * (REQUESTERS - 1) / 2;
  localparam int unsigned TIE_W = $clog2(REQUESTERS);
  localparam int unsigned OUT_DEPTH = 3;
  localparam int unsigned OUT_SLOT_W = 2;
  localparam int unsigned LANE_CONTROL = 0;

  typedef struct packed {
    logic [LOCAL_W-1:0] target;
    logic [VC_W-1:0]    vc;
    logic               first;
    logic               last;
    logic               error;
  } tag_t;

  typedef struct packed {
    logic            valid;
    logic [VC_W-1:0] in_vc;
    tag_t            tag;
  } bus_t;

  typedef struct packed {
    tag_t [NUM_VCS-1:0][DEPTH-1:0] tag;
    logic [NUM_VCS-1:0][BUFFER_SLOT_W-1:0] read;
    logic [NUM_VCS-1:0][COUNT_W-1:0] count;
  } buffer_t;

  typedef struct packed {
    logic [OUT_DEPTH-1:0][VC_W-1:0] vc;
    logic [OUT_DEPTH-1:0]           last;
    logic [OUT_DEPTH-1:0]           paid;
    logic [OUT_SLOT_W-1:0]          read;
    logic [OUT_SLOT_W-1:0]          count;
  } out_state_t;

  typedef struct packed {
    logic            valid;
    logic [VC_W-1:0] vc;
    logic            last;
    logic            paid;
  } move_t;

  typedef struct packed {
    logic [OUTPUTS-1:0][REQUESTERS-1:0]       grant;
    logic [REQUESTERS-1:0][BUFFER_SLOT_W-1:0] slot;
    move_t [OUTPUTS-1:0]                      move;
  } transfer_t;

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------

  bus_t       [    INPUTS-1:0]                                            bus_d;
  bus_t       [    INPUTS-1:0]                                            bus_q;
  word_t      [    INPUTS-1:0]                                            bus_word_q;
  buffer_t    [    INPUTS-1:0]                                            buffer_q;
  buffer_t    [    INPUTS-1:0]                                            buffer_next;
  word_t      [    INPUTS-1:0][   NUM_VCS-1:0][     DEPTH-1:0]            slot_word_q;
  logic       [    INPUTS-1:0][   NUM_VCS-1:0]                            write;
  logic       [    INPUTS-1:0][   NUM_VCS-1:0]                            push;

  logic       [REQUESTERS-1:0]                                            front_valid;
  tag_t       [REQUESTERS-1:0]                                            front_tag;
  logic       [REQUESTERS-1:0]                                            front_buffered;
  logic       [REQUESTERS-1:0]                                            front_held_q;
  logic       [REQUESTERS-1:0]                                            arrive;
  logic       [REQUESTERS-1:0]                                            pop;

  logic       [   OUTPUTS-1:0][   NUM_VCS-1:0][    HOLD_W-1:0]            hold_q;
  logic       [   OUTPUTS-1:0][   NUM_VCS-1:0][    HOLD_W-1:0]            hold_next;
  logic       [   OUTPUTS-1:0][   NUM_VCS-1:0][   LOCAL_W-1:0]            tag_q;
  logic       [   OUTPUTS-1:0][   NUM_VCS-1:0][   LOCAL_W-1:0]            tag_next;
  logic       [   OUTPUTS-1:0][   NUM_VCS-1:0][    HOLD_W-1:0]            returned_d;
  logic       [   OUTPUTS-1:0][   NUM_VCS-1:0]                            spent_d;
  logic       [   OUTPUTS-1:0][   NUM_VCS-1:0]                            tail_d;
  logic       [   OUTPUTS-1:0][   NUM_VCS-1:0][    INPUTS-1:0]            credit_ok;
  logic       [   OUTPUTS-1:0][   NUM_VCS-1:0][    INPUTS-1:0]            free_pass;
  logic       [   OUTPUTS-1:0]                                            granted_paid;

  logic       [   OUTPUTS-1:0][REQUESTERS-1:0]                            request;
  logic       [   OUTPUTS-1:0][REQUESTERS-1:0]                            tier;
  logic       [   OUTPUTS-1:0][REQUESTERS-1:0]                            oldest;
  logic       [   OUTPUTS-1:0][REQUESTERS-1:0]                            grant;
  logic       [   OUTPUTS-1:0][   NUM_VCS-1:0]                            granted_vc;
  logic       [   OUTPUTS-1:0][   NUM_VCS-1:0]                            granted_tail;
  transfer_t                                                              transfer_d;
  transfer_t                                                              transfer_q;
  word_t      [   OUTPUTS-1:0]                                            moved_word;

  logic       [     PAIRS-1:0]                                            older_q;
  logic       [     PAIRS-1:0]                                            older_next;
  logic       [REQUESTERS-1:0][REQUESTERS-1:0]                            older;
  logic       [     TIE_W-1:0]                                            tie_q;

  out_state_t [   OUTPUTS-1:0][     LANES-1:0]                            out_q;
  out_state_t [   OUTPUTS-1:0][     LANES-1:0]                            out_next;
  word_t      [   OUTPUTS-1:0][     LANES-1:0][ OUT_DEPTH-1:0]            out_word_q;
  logic       [   OUTPUTS-1:0][     LANES-1:0][ OUT_DEPTH-1:0][AGE_W-1:0] out_age_q;
  logic       [   OUTPUTS-1:0][     LANES-1:0]                            out_room;
  logic       [   OUTPUTS-1:0][     LANES-1:0]                            out_push;

  logic                                                                   bus_mismatch;
  logic       [    INPUTS-1:0]                                            buffer_mismatch;
  logic                                                                   slot_free_mismatch;
  logic                                                                   transfer_mismatch;
  logic                                                                   hold_mismatch;
  logic                                                                   report_mismatch;
  logic                                                                   out_mismatch;

  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [    INPUTS-1:0][   NUM_VCS-1:0][   COUNT_W-1:0]            buffer_count;
  logic       [   OUTPUTS-1:0][     LANES-1:0][OUT_SLOT_W-1:0]            out_count;
  logic       [REQUESTERS-1:0]                                            front_error;
  logic       [REQUESTERS-1:0]                                            front_last;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int i = 0; i < INPUTS; i++) begin
      buffer_count[i] = buffer_q[i].count;
    end
    for (int j = 0; j < OUTPUTS; j++) begin
      for (int k = 0; k < LANES; k++) begin
        out_count[j][k] = out_q[j][k].count;
      end
    end
    for (int n = 0; n < REQUESTERS; n++) begin
      front_error[n] = front_tag[n].error;
      front_last[n]  = front_tag[n].last;
    end
  end

  // ===========================================================================
  // Row-bus registers
  // ===========================================================================

  always_comb begin
    for (int i = 0; i < INPUTS; i++) begin
      bus_d[i].valid      = bus_valid[i];
      bus_d[i].in_vc      = bus_in_vc[i];
      bus_d[i].tag.target = bus_target[i];
      bus_d[i].tag.vc     = bus_out_vc[i];
      bus_d[i].tag.first  = bus_first[i];
      bus_d[i].tag.last   = bus_last[i];
      bus_d[i].tag.error  = bus_error[i];
    end
  end

  hmk_tmr_reg #(
      .WIDTH      ($bits(bus_q)),
      .RESET_VALUE('0)
  ) u_bus (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .d       (bus_d),
      .q       (bus_q),
      .mismatch(bus_mismatch)
  );

  // Words stay in their codeword and are not reset
  always_ff @(posedge clk) begin
    for (int i = 0; i < INPUTS; i++) begin
      if (bus_valid[i]) begin
        bus_word_q[i] <= bus_word[i];
      end
    end
  end

  // ===========================================================================
  // Input buffers
  // ===========================================================================

  // A flit in the row-bus register is the front of its buffer when the
  // buffer is empty. It is always written into the slot after the last one,
  // because the flit moves to its output register from that slot one cycle
  // after its grant, and it is counted only if it loses the output stage.
  always_comb begin
    for (int i = 0; i < INPUTS; i++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        front_buffered[i*NUM_VCS+v] = buffer_q[i].count[v] != '0;
        if (front_buffered[i*NUM_VCS+v]) begin
          front_valid[i*NUM_VCS+v] = 1'b1;
          front_tag[i*NUM_VCS+v]   = buffer_q[i].tag[v][buffer_q[i].read[v]];
        end else begin
          front_valid[i*NUM_VCS+v] = bus_q[i].valid && (bus_q[i].in_vc == VC_W'(v));
          front_tag[i*NUM_VCS+v]   = bus_q[i].tag;
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < INPUTS; i++) begin
      buffer_next[i] = buffer_q[i];
      for (int v = 0; v < NUM_VCS; v++) begin
        logic [BUFFER_SLOT_W-1:0] write_slot;
        logic                     drain;
        write_slot = buffer_q[i].read[v] + BUFFER_SLOT_W'(buffer_q[i].count[v]);
        drain = pop[i*NUM_VCS+v] && front_buffered[i*NUM_VCS+v];
        write[i][v] = bus_q[i].valid && (bus_q[i].in_vc == VC_W'(v));
        push[i][v] = write[i][v] && !(pop[i*NUM_VCS+v] && !front_buffered[i*NUM_VCS+v]);
        if (write[i][v]) begin
          buffer_next[i].tag[v][write_slot] = bus_q[i].tag;
        end
        if (drain) begin
          buffer_next[i].read[v] = buffer_q[i].read[v] + BUFFER_SLOT_W'(1'b1);
        end
        buffer_next[i].count[v] = buffer_q[i].count[v] + COUNT_W'(push[i][v]) - COUNT_W'(drain);
      end
    end
  end

  for (genvar i = 0; i < INPUTS; i++) begin : g_buffer
    hmk_tmr_reg #(
        .WIDTH      ($bits(buffer_t)),
        .RESET_VALUE('0)
    ) u_state (
        .clk     (clk),
        .rst_n   (rst_n),
        .we      (1'b1),
        .d       (buffer_next[i]),
        .q       (buffer_q[i]),
        .mismatch(buffer_mismatch[i])
    );
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < INPUTS; i++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        if (write[i][v]) begin
          slot_word_q[i][v][buffer_q[i].read[v]+BUFFER_SLOT_W'(buffer_q[i].count[v])] <= bus_word_q[i];
        end
      end
    end
  end

  // ===========================================================================
  // Order matrix
  // ===========================================================================

  // A head becomes the youngest when it reaches the front of its buffer.
  // The matrix is antisymmetric by construction, and an upset that breaks
  // transitivity is caught by the lowest-index fallback of the grant.
  always_comb begin
    for (int n = 0; n < REQUESTERS; n++) begin
      arrive[n] = front_valid[n] && front_tag[n].first && !front_held_q[n];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      front_held_q <= '0;
    end else begin
      front_held_q <= front_valid & ~pop;
    end
  end

  always_comb begin
    int unsigned k;
    k     = 0;
    older = '1;
    for (int a = 0; a < REQUESTERS; a++) begin
      for (int b = a + 1; b < REQUESTERS; b++) begin
        older[a][b] = older_q[k];
        older[b][a] = !older_q[k];
        k++;
      end
    end
  end

  always_comb begin
    int unsigned k;
    k          = 0;
    older_next = older_q;
    for (int a = 0; a < REQUESTERS; a++) begin
      for (int b = a + 1; b < REQUESTERS; b++) begin
        if (arrive[a] && arrive[b]) begin
          older_next[k] = !((tie_q > TIE_W'(a)) && (tie_q <= TIE_W'(b)));
        end else if (arrive[a]) begin
          older_next[k] = 1'b0;
        end else if (arrive[b]) begin
          older_next[k] = 1'b1;
        end
        k++;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      older_q <= '1;
      tie_q   <= '0;
    end else begin
      older_q <= older_next;
      if (|arrive) begin
        tie_q <= tie_q + TIE_W'(1'b1);
      end
    end
  end

  // ===========================================================================
  // Output stage
  // ===========================================================================

  // A holder credit serves only the input named by its tag, so a next owner
  // in the owner's row cannot spend the owner's credits. An arriving credit
  // can be spent in the cycle it arrives, while credits being recalled
  // cannot. A flit of the owner of an output VC on a dead port passes
  // without a credit, because hmk_outq drops it and a full mirror would
  // otherwise strand it here until the link came back. Only flits that were
  // here at the death and error end marks are launched toward a dead port.
  // A flit granted in the previous cycle still counts against the room of
  // its output register, where it lands at the end of this cycle.
  always_comb begin
    for (int j = 0; j < OUTPUTS; j++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        for (int i = 0; i < INPUTS; i++) begin
          credit_ok[j][v][i] = ((hold_q[j][v] != '0) && !recall[j][v]
              && (tag_q[j][v] == LOCAL_W'(i)))
              || (assign_credit[j][v] && (assign_tag[j][v] == LOCAL_W'(i)));
          free_pass[j][v][i] = dead[j] && owner_here[j][v] && (owner_local[j][v] == LOCAL_W'(i));
        end
      end
      for (int k = 0; k < LANES; k++) begin
        logic moving;
        moving = transfer_q.move[j].valid
            && ((transfer_q.move[j].vc == VC_W'(VC_CONTROL)) == (k == LANE_CONTROL));
        out_room[j][k] = ({1'b0, out_q[j][k].count} + (OUT_SLOT_W + 1)'(moving))
            < (OUT_SLOT_W + 1)'(OUT_DEPTH);
      end
    end
  end

  always_comb begin
    for (int j = 0; j < OUTPUTS; j++) begin
      for (int n = 0; n < REQUESTERS; n++) begin
        logic bulk;
        bulk = front_tag[n].vc != VC_W'(VC_CONTROL);
        request[j][n] = front_valid[n] && (front_tag[n].target == LOCAL_W'(j))
            && out_room[j][bulk] && (dead[j] ? free_pass[j][front_tag[n].vc][n/NUM_VCS]
            : credit_ok[j][front_tag[n].vc][n/NUM_VCS]);
      end
    end
  end

  always_comb begin
    for (int j = 0; j < OUTPUTS; j++) begin
      logic [REQUESTERS-1:0] control;
      for (int n = 0; n < REQUESTERS; n++) begin
        control[n] = request[j][n] && (front_tag[n].vc == VC_W'(VC_CONTROL));
      end
      tier[j] = (|control) ? control : request[j];
      for (int n = 0; n < REQUESTERS; n++) begin
        oldest[j][n] = tier[j][n] && (&(older[n] | ~tier[j]));
      end
      grant[j] = (|oldest[j]) ? oldest[j] : (tier[j] & ~(tier[j] - REQUESTERS'(1'b1)));
    end
  end

  // Grant decode
  always_comb begin
    pop = '0;
    for (int j = 0; j < OUTPUTS; j++) begin
      pop = pop | grant[j];
      granted_vc[j] = '0;
      granted_tail[j] = '0;
      for (int n = 0; n < REQUESTERS; n++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          if (grant[j][n] && (front_tag[n].vc == VC_W'(v))) begin
            granted_vc[j][v]   = 1'b1;
            granted_tail[j][v] = front_tag[n].last;
          end
        end
      end
    end
  end

  hmk_tmr_reg #(
      .WIDTH      ($bits(slot_free)),
      .RESET_VALUE('0)
  ) u_slot_free (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .d       (pop),
      .q       (slot_free),
      .mismatch(slot_free_mismatch)
  );

  // ===========================================================================
  // Data select
  // ===========================================================================

  // The grant is registered and the flit is read one cycle later from the
  // slot that was the front at the grant. The credit scheme keeps that slot
  // from being rewritten before the read, because its slot_free pulse is
  // sent only in the cycle of the read.
  always_comb begin
    transfer_d.grant = grant;
    for (int i = 0; i < INPUTS; i++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        transfer_d.slot[i*NUM_VCS+v] = buffer_q[i].read[v];
      end
    end
    for (int j = 0; j < OUTPUTS; j++) begin
      transfer_d.move[j].valid = |grant[j];
      transfer_d.move[j].vc    = '0;
      transfer_d.move[j].last  = |granted_tail[j];
      transfer_d.move[j].paid  = granted_paid[j];
      for (int v = 0; v < NUM_VCS; v++) begin
        if (granted_vc[j][v]) begin
          transfer_d.move[j].vc = transfer_d.move[j].vc | VC_W'(v);
        end
      end
    end
  end

  hmk_tmr_reg #(
      .WIDTH      ($bits(transfer_t)),
      .RESET_VALUE('0)
  ) u_transfer (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .d       (transfer_d),
      .q       (transfer_q),
      .mismatch(transfer_mismatch)
  );

  always_comb begin
    for (int j = 0; j < OUTPUTS; j++) begin
      moved_word[j] = '0;
      for (int i = 0; i < INPUTS; i++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          if (transfer_q.grant[j][i*NUM_VCS+v]) begin
            moved_word[j] = moved_word[j] | slot_word_q[i][v][transfer_q.slot[i*NUM_VCS+v]];
          end
        end
      end
    end
  end

  // ===========================================================================
  // Downstream credit holders
  // ===========================================================================

  // A recall follows every assignment on the same wire, so the holder
  // returns everything it had before it. A credit arriving with the recall
  // belongs to the next packet and stays, under its tag.
  always_comb begin
    for (int j = 0; j < OUTPUTS; j++) begin
      granted_paid[j] = 1'b0;
      for (int v = 0; v < NUM_VCS; v++) begin
        logic use_credit;
        use_credit = granted_vc[j][v] && !dead[j];
        granted_paid[j] = granted_paid[j] | use_credit;
        spent_d[j][v] = use_credit;
        tail_d[j][v] = granted_tail[j][v];
        if (recall[j][v]) begin
          hold_next[j][v]  = HOLD_W'(assign_credit[j][v]) - HOLD_W'(use_credit);
          returned_d[j][v] = hold_q[j][v];
        end else begin
          hold_next[j][v]  = hold_q[j][v] + HOLD_W'(assign_credit[j][v]) - HOLD_W'(use_credit);
          returned_d[j][v] = '0;
        end
        tag_next[j][v] = assign_credit[j][v] ? assign_tag[j][v] : tag_q[j][v];
      end
    end
  end

  hmk_tmr_reg #(
      .WIDTH      ($bits(hold_q) + $bits(tag_q)),
      .RESET_VALUE('0)
  ) u_hold (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .d       ({hold_next, tag_next}),
      .q       ({hold_q, tag_q}),
      .mismatch(hold_mismatch)
  );

  hmk_tmr_reg #(
      .WIDTH      ($bits(spent) + $bits(tail_passed) + $bits(returned)),
      .RESET_VALUE('0)
  ) u_report (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .d       ({spent_d, tail_d, returned_d}),
      .q       ({spent, tail_passed, returned}),
      .mismatch(report_mismatch)
  );

  // ===========================================================================
  // Output registers
  // ===========================================================================

  // Three slots per lane, because a grant lands here one cycle after it is
  // made and the output stage sees the column grant of the previous cycle only
  function automatic logic [OUT_SLOT_W-1:0] out_slot(input logic [OUT_SLOT_W-1:0] base,
                                                     input logic [OUT_SLOT_W-1:0] offset);
    logic [OUT_SLOT_W:0] sum;
    sum = {1'b0, base} + {1'b0, offset};
    return (sum >= (OUT_SLOT_W + 1)'(OUT_DEPTH)) ? OUT_SLOT_W'(sum - (OUT_SLOT_W + 1)'(OUT_DEPTH))
        : OUT_SLOT_W'(sum);
  endfunction

  always_comb begin
    for (int j = 0; j < OUTPUTS; j++) begin
      for (int k = 0; k < LANES; k++) begin
        logic [OUT_SLOT_W-1:0] write_slot;
        out_push[j][k] = transfer_q.move[j].valid
            && ((transfer_q.move[j].vc == VC_W'(VC_CONTROL)) == (k == LANE_CONTROL));
        out_next[j][k] = out_q[j][k];
        write_slot = out_slot(out_q[j][k].read, out_q[j][k].count);
        if (out_push[j][k]) begin
          out_next[j][k].vc[write_slot]   = transfer_q.move[j].vc;
          out_next[j][k].last[write_slot] = transfer_q.move[j].last;
          out_next[j][k].paid[write_slot] = transfer_q.move[j].paid;
        end
        if (take[j][k]) begin
          out_next[j][k].read = out_slot(out_q[j][k].read, OUT_SLOT_W'(1'b1));
        end
        out_next[j][k].count = out_q[j][k].count + OUT_SLOT_W'(out_push[j][k])
            - OUT_SLOT_W'(take[j][k]);
      end
    end
  end

  hmk_tmr_reg #(
      .WIDTH      ($bits(out_q)),
      .RESET_VALUE('0)
  ) u_out (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .d       (out_next),
      .q       (out_q),
      .mismatch(out_mismatch)
  );

  always_ff @(posedge clk) begin
    for (int j = 0; j < OUTPUTS; j++) begin
      for (int k = 0; k < LANES; k++) begin
        if (out_push[j][k]) begin
          out_word_q[j][k][out_slot(out_q[j][k].read, out_q[j][k].count)] <= moved_word[j];
        end
      end
    end
  end

  // Coarse age saturates rather than wraps, so a long wait never looks young
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_age_q <= '0;
    end else begin
      for (int j = 0; j < OUTPUTS; j++) begin
        for (int k = 0; k < LANES; k++) begin
          for (int s = 0; s < OUT_DEPTH; s++) begin
            if (out_push[j][k] && (OUT_SLOT_W'(s) == out_slot(
                    out_q[j][k].read, out_q[j][k].count
                ))) begin
              out_age_q[j][k][s] <= '0;
            end else if (age_tick && (out_age_q[j][k][s] != '1)) begin
              out_age_q[j][k][s] <= out_age_q[j][k][s] + AGE_W'(1'b1);
            end
          end
        end
      end
    end
  end

  always_comb begin
    for (int j = 0; j < OUTPUTS; j++) begin
      for (int k = 0; k < LANES; k++) begin
        head_valid[j][k] = out_q[j][k].count != '0;
        head_word[j][k]  = out_word_q[j][k][out_q[j][k].read];
        head_vc[j][k]    = out_q[j][k].vc[out_q[j][k].read];
        head_last[j][k]  = out_q[j][k].last[out_q[j][k].read];
        head_paid[j][k]  = out_q[j][k].paid[out_q[j][k].read];
        head_age[j][k]   = out_age_q[j][k][out_q[j][k].read];
      end
    end
  end

  // ===========================================================================
  // Repaired copies
  // ===========================================================================

  assign corrected = bus_mismatch || (|buffer_mismatch) || slot_free_mismatch
      || transfer_mismatch || hold_mismatch || report_mismatch || out_mismatch;

endmodule
