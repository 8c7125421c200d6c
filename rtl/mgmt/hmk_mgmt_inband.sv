// =============================================================================
// hmk_mgmt_inband.sv
// In-band register requests on port 0
// =============================================================================

module hmk_mgmt_inband
  import hmk_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
           hmk_txq_if.sink             request,
           hmk_credit_if.source        request_credit,
           hmk_flit_if.source          response,
           hmk_credit_if.sink          response_credit,
    output logic                       access_req,
    output logic                       access_write,
    output logic                [15:0] access_address,
    output logic                [31:0] access_wdata,
    input  logic                       access_grant,
    input  logic                       access_done,
    input  logic                [31:0] access_rdata,
    input  logic                       access_error,
    output logic                       served,
    output logic                       discarded,
    output logic                       busy,
    output logic                       upset_corrected
);

  localparam logic [3:0] OPCODE_READ = 4'd1;
  localparam logic [3:0] OPCODE_WRITE = 4'd2;
  localparam logic [1:0] STATUS_DONE = 2'd0;
  localparam logic [1:0] STATUS_SLVERR = 2'd1;
  localparam logic [1:0] STATUS_BAD_OPCODE = 2'd2;
  localparam int unsigned COUNT_W = $clog2(MGMT_INBUF_SLOTS + 1);
  localparam int unsigned HALF_W = FLIT_W / 2;

  typedef enum logic [1:0] {
    EXPECT_HEAD,
    EXPECT_TAIL,
    SKIP
  } parse_e;

  typedef enum logic [2:0] {
    SLOT_EMPTY,
    SLOT_ACCESS,
    SLOT_WAIT,
    SLOT_HEAD,
    SLOT_TAIL
  } slot_e;

  typedef struct packed {
    parse_e [NUM_VCS-1:0]            parse;
    logic [NUM_VCS-1:0][HALF_W-1:0]  head;
    slot_e                           slot;
    logic [VC_W-1:0]                 slot_vc;
    logic [HALF_W-1:0]               slot_head;
    logic [FLIT_W-1:0]               slot_tail;
    logic [1:0]                      status;
    logic [31:0]                     rdata;
    logic                            credit_valid;
    logic [VC_W-1:0]                 credit_vc;
    logic                            out_valid;
    logic [VC_W-1:0]                 out_vc;
    flit_t                           out_flit;
    logic [NUM_VCS-1:0][COUNT_W-1:0] sent;
    logic                            served;
    logic                            discarded;
  } state_t;

  state_t                            state_q;
  state_t                            state_d;

  parse_e [NUM_VCS-1:0]              parse_q;
  logic   [NUM_VCS-1:0][ HALF_W-1:0] head_q;
  slot_e                             slot_q;
  logic   [   VC_W-1:0]              slot_vc_q;
  logic   [ HALF_W-1:0]              slot_head_q;
  logic   [ FLIT_W-1:0]              slot_tail_q;
  logic   [        1:0]              status_q;
  logic   [       31:0]              rdata_q;
  logic                              credit_valid_q;
  logic   [   VC_W-1:0]              credit_vc_q;
  logic                              out_valid_q;
  logic   [   VC_W-1:0]              out_vc_q;
  flit_t                             out_flit_q;
  logic   [NUM_VCS-1:0][COUNT_W-1:0] sent_q;
  logic                              served_q;
  logic                              discarded_q;

  logic                              take;
  kind_e                             kind;
  logic   [   VC_W-1:0]              vc;
  parse_e                            parse;
  logic                              complete;
  logic                              drop;
  logic   [        3:0]              opcode;
  logic   [COUNT_W-1:0]              shared_used;
  logic                              may_send;
  logic                              send;
  logic                              unused_reserved;

  // ---------------------------------------------------------------------------
  // Request intake
  // ---------------------------------------------------------------------------

  // Every flit is consumed at once unless a request waits for its response,
  // so port 0 never holds a flit longer than one request takes
  assign request.ready = (slot_q == SLOT_EMPTY);
  assign take          = request.valid && request.ready;
  assign kind          = request.flit.kind;
  assign vc            = request.vc;
  assign parse         = parse_q[vc];

  always_comb begin
    complete = 1'b0;
    drop     = 1'b0;
    if (take) begin
      unique case (kind)
        KIND_HEAD:   drop = (parse != EXPECT_HEAD);
        KIND_TAIL: begin
          complete = (parse == EXPECT_TAIL);
          drop     = (parse != EXPECT_TAIL);
        end
        KIND_SINGLE: drop = 1'b1;
        KIND_ERROR:  drop = 1'b1;
        default:     ;
      endcase
    end
  end

  assign request_credit.valid = credit_valid_q;
  assign request_credit.vc    = credit_vc_q;

  // ---------------------------------------------------------------------------
  // Request slot
  // ---------------------------------------------------------------------------

  assign opcode               = slot_head_q[31:28];
  assign access_req           = (slot_q == SLOT_ACCESS);
  assign access_write         = (opcode == OPCODE_WRITE);
  assign access_address       = slot_head_q[15:0];
  assign access_wdata         = slot_tail_q[31:0];

  // ---------------------------------------------------------------------------
  // Port 0 buffer credits
  // ---------------------------------------------------------------------------

  // Same reserved and shared rule as the port 0 input buffer applies
  always_comb begin
    shared_used = '0;
    for (int v = 0; v < NUM_VCS; v++) begin
      if (sent_q[v] > COUNT_W'(MGMT_VC_RESERVED)) begin
        shared_used += sent_q[v] - COUNT_W'(MGMT_VC_RESERVED);
      end
    end
  end

  assign may_send = (sent_q[slot_vc_q] < COUNT_W'(MGMT_VC_RESERVED))
      || (shared_used < COUNT_W'(MGMT_SHARED_POOL));
  assign send = may_send && (slot_q == SLOT_HEAD || slot_q == SLOT_TAIL);

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  assign response.valid = out_valid_q;
  assign response.unchecked = out_valid_q;
  assign response.vc = out_vc_q;
  assign response.flit = out_flit_q;

  assign unused_reserved = ^slot_head_q[19:16];

  assign served = served_q;
  assign discarded = discarded_q;
  assign busy = (slot_q != SLOT_EMPTY);

  // Next state
  always_comb begin
    state_d = state_q;

    state_d.credit_valid = take;
    state_d.credit_vc = vc;
    state_d.discarded = drop;
    if (take) begin
      unique case (kind)
        KIND_HEAD: begin
          state_d.parse[vc] = EXPECT_TAIL;
          state_d.head[vc]  = request.flit.data[HALF_W-1:0];
        end
        KIND_BODY:   state_d.parse[vc] = SKIP;
        KIND_TAIL:   state_d.parse[vc] = EXPECT_HEAD;
        KIND_SINGLE: state_d.parse[vc] = EXPECT_HEAD;
        KIND_ERROR:  state_d.parse[vc] = EXPECT_HEAD;
        default:     ;
      endcase
    end

    state_d.served = 1'b0;
    unique case (slot_q)
      SLOT_EMPTY: begin
        if (complete) begin
          state_d.slot_vc = vc;
          state_d.slot_head = head_q[vc];
          state_d.slot_tail = request.flit.data;
          state_d.rdata = '0;
          if (head_q[vc][31:28] == OPCODE_READ || head_q[vc][31:28] == OPCODE_WRITE) begin
            state_d.status = STATUS_DONE;
            state_d.slot   = SLOT_ACCESS;
          end else begin
            state_d.status = STATUS_BAD_OPCODE;
            state_d.slot   = SLOT_HEAD;
          end
        end
      end
      SLOT_ACCESS: begin
        if (access_grant) state_d.slot = SLOT_WAIT;
      end
      SLOT_WAIT: begin
        if (access_done) begin
          state_d.status = access_error ? STATUS_SLVERR : STATUS_DONE;
          state_d.rdata  = (access_error || access_write) ? '0 : access_rdata;
          state_d.slot   = SLOT_HEAD;
        end
      end
      SLOT_HEAD: begin
        if (may_send) state_d.slot = SLOT_TAIL;
      end
      SLOT_TAIL: begin
        if (may_send) begin
          state_d.slot   = SLOT_EMPTY;
          state_d.served = 1'b1;
        end
      end
      default: state_d.slot = SLOT_EMPTY;
    endcase

    for (int v = 0; v < NUM_VCS; v++) begin
      if ((send && slot_vc_q == VC_W'(v))
          && !(response_credit.valid && response_credit.vc == VC_W'(v))) begin
        state_d.sent[v] = sent_q[v] + 1'b1;
      end else if (!(send && slot_vc_q == VC_W'(v))
          && (response_credit.valid && response_credit.vc == VC_W'(v))) begin
        state_d.sent[v] = sent_q[v] - 1'b1;
      end
    end

    state_d.out_valid = send;
    if (send) begin
      state_d.out_vc = slot_vc_q;
      if (slot_q == SLOT_HEAD) begin
        state_d.out_flit.kind = KIND_HEAD;
        state_d.out_flit.data = {
          slot_tail_q[FLIT_W-1:HALF_W], slot_head_q[31:20], status_q, 2'b00, slot_head_q[15:0]
        };
      end else begin
        state_d.out_flit.kind = KIND_TAIL;
        state_d.out_flit.data = {{HALF_W{1'b0}}, rdata_q};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Voted state
  // ---------------------------------------------------------------------------

  hmk_tmr_reg #(
      .WIDTH      ($bits(state_t)),
      .RESET_VALUE('0)
  ) u_state (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .d       (state_d),
      .q       (state_q),
      .mismatch(upset_corrected)
  );

  assign parse_q        = state_q.parse;
  assign head_q         = state_q.head;
  assign slot_q         = state_q.slot;
  assign slot_vc_q      = state_q.slot_vc;
  assign slot_head_q    = state_q.slot_head;
  assign slot_tail_q    = state_q.slot_tail;
  assign status_q       = state_q.status;
  assign rdata_q        = state_q.rdata;
  assign credit_valid_q = state_q.credit_valid;
  assign credit_vc_q    = state_q.credit_vc;
  assign out_valid_q    = state_q.out_valid;
  assign out_vc_q       = state_q.out_vc;
  assign out_flit_q     = state_q.out_flit;
  assign sent_q         = state_q.sent;
  assign served_q       = state_q.served;
  assign discarded_q    = state_q.discarded;

endmodule
