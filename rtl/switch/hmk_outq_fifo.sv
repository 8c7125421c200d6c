// =============================================================================
// hmk_outq_fifo.sv
// Output staging FIFO with voted pointers and tags
// =============================================================================

module hmk_outq_fifo #(
    parameter  int unsigned WORD_W  = 8,
    parameter  int unsigned TAG_W   = 4,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               push,
    input  logic [ WORD_W-1:0] wdata_word,
    input  logic [  TAG_W-1:0] wdata_tag,
    input  logic               pop,
    output logic [ WORD_W-1:0] rdata_word,
    output logic [  TAG_W-1:0] rdata_tag,
    output logic               full,
    output logic               empty,
    output logic [COUNT_W-1:0] count,
    output logic               corrected
);

  localparam int unsigned POINTER_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [POINTER_W-1:0] LAST = POINTER_W'(DEPTH - 1);

  typedef struct packed {
    logic [POINTER_W-1:0] write;
    logic [POINTER_W-1:0] read;
    logic [COUNT_W-1:0]   count;
  } pointer_t;

  pointer_t                         pointer_q;
  pointer_t                         pointer_d;
  logic                             pointer_mismatch;
  logic     [WORD_W-1:0]            word_q           [DEPTH];
  logic     [ DEPTH-1:0][TAG_W-1:0] tag_q;
  logic     [ DEPTH-1:0]            tag_mismatch;
  logic                             do_push;
  logic                             do_pop;

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------

  assign count      = pointer_q.count;
  assign full       = (pointer_q.count == COUNT_W'(DEPTH));
  assign empty      = (pointer_q.count == '0);
  assign rdata_word = word_q[pointer_q.read];
  assign rdata_tag  = tag_q[pointer_q.read];

  // A push into a full FIFO is taken when a pop frees the head slot in the
  // same cycle. A push or pop that cannot be taken is dropped.
  assign do_pop     = pop && !empty;
  assign do_push    = push && (!full || do_pop);

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------

  // Words carry their own codeword and are checked where they are read
  always_ff @(posedge clk) begin
    if (do_push) begin
      word_q[pointer_q.write] <= wdata_word;
    end
  end

  // Tags steer the transmit side without a check, so every slot is voted
  for (genvar i = 0; i < DEPTH; i++) begin : g_tag
    hmk_tmr_reg #(
        .WIDTH      (TAG_W),
        .RESET_VALUE('0)
    ) u_tag (
        .clk     (clk),
        .rst_n   (rst_n),
        .we      (do_push && (pointer_q.write == POINTER_W'(i))),
        .d       (wdata_tag),
        .q       (tag_q[i]),
        .mismatch(tag_mismatch[i])
    );
  end

  // ---------------------------------------------------------------------------
  // Pointers
  // ---------------------------------------------------------------------------

  always_comb begin
    pointer_d = pointer_q;
    if (do_push) begin
      pointer_d.write = (pointer_q.write == LAST) ? '0 : pointer_q.write + POINTER_W'(1'b1);
    end
    if (do_pop) begin
      pointer_d.read = (pointer_q.read == LAST) ? '0 : pointer_q.read + POINTER_W'(1'b1);
    end
    if (do_push && !do_pop) begin
      pointer_d.count = pointer_q.count + COUNT_W'(1'b1);
    end else if (do_pop && !do_push) begin
      pointer_d.count = pointer_q.count - COUNT_W'(1'b1);
    end
  end

  hmk_tmr_reg #(
      .WIDTH      ($bits(pointer_t)),
      .RESET_VALUE('0)
  ) u_pointer (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .d       (pointer_d),
      .q       (pointer_q),
      .mismatch(pointer_mismatch)
  );

  assign corrected = pointer_mismatch || (|tag_mismatch);

endmodule
