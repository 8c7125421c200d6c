// =============================================================================
// hmk_link_bfm_pkg.sv
// Link word checks and flit tags for testbenches
// =============================================================================

package hmk_link_bfm_pkg;
  import hmk_pkg::*;

  // ---------------------------------------------------------------------------
  // Reference CRCs
  // ---------------------------------------------------------------------------

  function automatic logic [7:0] crc8(input logic [7:0] context_value, input logic [71:0] body);
    logic [79:0] message;
    logic [ 7:0] crc;
    logic        feedback;
    message = {context_value, body};
    crc = 8'h00;
    for (int k = 79; k >= 0; k--) begin
      feedback = crc[7] ^ message[k];
      crc = {crc[6:0], 1'b0} ^ (feedback ? CRC_POLY : 8'h00);
    end
    return crc;
  endfunction

  function automatic logic [15:0] crc16(input logic [47:0] data);
    logic [15:0] crc;
    logic        feedback;
    crc = CRC16_INIT;
    for (int k = 47; k >= 0; k--) begin
      feedback = crc[15] ^ data[k];
      crc = {crc[14:0], 1'b0} ^ (feedback ? CRC16_POLY : 16'h0000);
    end
    return crc;
  endfunction

  function automatic logic [71:0] body_of(input link_word_t word);
    return word[LINK_BODY_W-1:0];
  endfunction

  function automatic bit passes(input link_word_t word, input logic [7:0] context_value);
    return crc8(context_value, body_of(word)) == word.crc;
  endfunction

  // CRC bits to flip so that a word built for context a passes against b
  function automatic logic [7:0] alias_pattern(input logic [7:0] a, input logic [7:0] b);
    return crc8(a ^ b, 72'd0);
  endfunction

  // ---------------------------------------------------------------------------
  // Word decode, as seen on the wire
  // ---------------------------------------------------------------------------

  typedef enum int {
    WORD_DATA,
    WORD_ACK,
    WORD_NAK,
    WORD_REPLAY,
    WORD_INIT,
    WORD_INIT_ACK,
    WORD_OTHER
  } word_class_e;

  typedef struct {
    word_class_e word_class;
    bit          sequenced;
    bit          known;          // context found
    logic [7:0]  context_value;
    bit          credit_valid;
    logic [1:0]  credit_vc;
    bit          crc16_ok;
  } word_info_t;

  function automatic bit control_crc_ok(input link_word_t word);
    return crc16(word.payload[47:0]) == word.payload[63:48];
  endfunction

  function automatic word_class_e classify(input link_word_t word);
    if (word.kind == KIND_RESERVED) return WORD_OTHER;
    if (word.kind != KIND_CONTROL) return WORD_DATA;
    case (word.payload[47:45])
      CTRL_ACK:      return WORD_ACK;
      CTRL_NAK:      return WORD_NAK;
      CTRL_REPLAY:   return WORD_REPLAY;
      CTRL_INIT:     return WORD_INIT;
      CTRL_INIT_ACK: return WORD_INIT_ACK;
      default:       return WORD_OTHER;
    endcase
  endfunction

  // The context is searched near the last one seen first, then everywhere
  function automatic word_info_t decode(input link_word_t word, input logic [7:0] hint);
    word_info_t info;
    info.word_class = classify(word);
    info.sequenced = info.word_class == WORD_DATA;
    info.credit_valid = info.sequenced && word.credit_valid;
    info.credit_vc = word.credit_vc;
    info.crc16_ok = word.kind == KIND_CONTROL && control_crc_ok(word);
    info.known = 0;
    info.context_value = 8'd0;
    if (info.word_class inside {WORD_INIT, WORD_INIT_ACK}) begin
      info.known = passes(word, 8'd0);
      return info;
    end
    for (int k = 0; k < 4; k++) begin
      if (passes(word, hint + 8'(k))) begin
        info.known = 1;
        info.context_value = hint + 8'(k);
        return info;
      end
    end
    for (int k = 0; k < 256; k++) begin
      if (passes(word, 8'(k))) begin
        info.known = 1;
        info.context_value = 8'(k);
        return info;
      end
    end
    return info;
  endfunction

  // ---------------------------------------------------------------------------
  // Directed serializer faults
  // ---------------------------------------------------------------------------

  typedef enum int {
    MATCH_ANY,
    MATCH_DATA,
    MATCH_DATA_CREDIT,
    MATCH_DATA_SEQ,
    MATCH_ACK,
    MATCH_NAK,
    MATCH_REPLAY,
    MATCH_INIT,
    MATCH_INIT_ACK,
    MATCH_CONTROL
  } match_e;

  typedef enum int {
    ACTION_DROP,
    ACTION_FLIP,
    ACTION_ALIAS_NEXT
  } action_e;

  // ---------------------------------------------------------------------------
  // Flit tags carried in the payload
  // ---------------------------------------------------------------------------

  // data[63]     source side
  // data[62:61]  VC
  // data[60:32]  flit number within the VC
  // data[31:0]   random filler
  function automatic logic [63:0] tag_flit(input int side, input int vc, input int number);
    return {1'(side), 2'(vc), 29'(number), $urandom()};
  endfunction

  function automatic int tag_number(input logic [63:0] data);
    return int'(data[60:32]);
  endfunction

endpackage
