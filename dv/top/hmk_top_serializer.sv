// =============================================================================
// hmk_top_serializer.sv
// Serializer model with latency, bit errors and cuts
// =============================================================================

module hmk_top_serializer
  import hmk_pkg::*;
  import hmk_top_tb_pkg::*;
#(
    parameter int unsigned PORT        = 1,
    parameter int unsigned DIRECTION   = 0,
    parameter int unsigned MAX_LATENCY = 32
) (
    input  logic       clk,
    input  logic       in_valid,
    input  link_word_t in_word,
    output logic       out_valid,
    output link_word_t out_word
);

  logic       line_valid[MAX_LATENCY];
  link_word_t line_word [MAX_LATENCY];
  bit         line_hit  [MAX_LATENCY];

  // ---------------------------------------------------------------------------
  // Delay line
  // ---------------------------------------------------------------------------

  // The line has no reset on purpose: the serializer keeps running through
  // every router reset, and its first words are marked invalid in the bench
  initial begin
    for (int i = 0; i < MAX_LATENCY; i++) begin
      line_valid[i] = 1'b0;
      line_hit[i]   = 1'b0;
    end
    out_valid = 1'b0;
    out_word  = '0;
  end

  always @(posedge clk) begin
    logic        valid;
    link_word_t  word;
    bit          hit;
    int unsigned latency;
    int unsigned bit_index;

    valid = in_valid;
    word  = in_word;
    hit   = 1'b0;

    // Faults on entry
    if (valid && serdes_drop_words[DIRECTION][PORT] != 0) begin
      serdes_drop_words[DIRECTION][PORT]--;
      valid = 1'b0;
    end
    if (serdes_cut[DIRECTION][PORT]) valid = 1'b0;
    if (valid && serdes_flip_per_billion[DIRECTION][PORT] != 0 &&
        ($urandom % 1000000000) < serdes_flip_per_billion[DIRECTION][PORT] * LINK_W) begin
      bit_index = $urandom % LINK_W;
      word[bit_index] = ~word[bit_index];
      serdes_flips[DIRECTION][PORT]++;
      if (in_word.kind <= KIND_ERROR && in_word.credit_valid) begin
        hit = 1'b1;
        serdes_credit_flips[DIRECTION][PORT]++;
      end
    end

    for (int i = MAX_LATENCY - 1; i > 0; i--) begin
      line_valid[i] <= line_valid[i-1];
      line_word[i]  <= line_word[i-1];
      line_hit[i]   <= line_hit[i-1];
    end
    line_valid[0] <= valid;
    line_word[0]  <= word;
    line_hit[0]   <= hit;

    // Output, with a forced word when one is due on the pins next cycle. The
    // flag of a corrupted credit word leaves with the word.
    latency = serdes_latency[DIRECTION][PORT];
    if (latency < 1) latency = 1;
    if (latency > MAX_LATENCY) latency = MAX_LATENCY;
    if (latency == 1) begin
      out_valid <= valid;
      out_word  <= word;
      serdes_out_credit_hit[DIRECTION][PORT] <= hit;
    end else begin
      out_valid <= line_valid[latency-2];
      out_word  <= line_word[latency-2];
      serdes_out_credit_hit[DIRECTION][PORT] <= line_hit[latency-2];
    end
    while (serdes_inject_cycle[DIRECTION][PORT].size() != 0 &&
           serdes_inject_cycle[DIRECTION][PORT][0] <= cycle + 1) begin
      if (serdes_inject_cycle[DIRECTION][PORT][0] == cycle + 1) begin
        out_valid <= 1'b1;
        out_word  <= serdes_inject_word[DIRECTION][PORT][0];
        serdes_out_credit_hit[DIRECTION][PORT] <= 1'b0;
      end
      void'(serdes_inject_cycle[DIRECTION][PORT].pop_front());
      void'(serdes_inject_word[DIRECTION][PORT].pop_front());
    end
  end

endmodule
