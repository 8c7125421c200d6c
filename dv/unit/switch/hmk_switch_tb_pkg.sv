// =============================================================================
// hmk_switch_tb_pkg.sv
// Reference code and packet functions for switch tests
// =============================================================================

package hmk_switch_tb_pkg;
  import hmk_pkg::*;

  // ---------------------------------------------------------------------------
  // Reference Hsiao code
  // ---------------------------------------------------------------------------

  // Written from the code definition, not from the primitives: column j is
  // the j-th odd-weight vector of weight three or more, by weight then value.
  localparam int unsigned MAX_DATA_W = 128;

  logic [7:0] columns[int unsigned][$];

  function automatic void build_columns(input int unsigned check_w);
    for (int unsigned weight = 3; weight <= check_w; weight += 2) begin
      for (int unsigned value = 0; value < (1 << check_w); value++) begin
        if ($countones(value) == weight) columns[check_w].push_back(value[7:0]);
      end
    end
  endfunction

  function automatic logic [7:0] hsiao_check(input logic [MAX_DATA_W-1:0] data,
                                             input int unsigned width, input int unsigned check_w);
    logic [7:0] check;
    if (!columns.exists(check_w)) build_columns(check_w);
    check = '0;
    for (int unsigned j = 0; j < width; j++) begin
      if (data[j]) check ^= columns[check_w][j];
    end
    return check;
  endfunction

  function automatic flit_word_t make_front_word(input flit_t flit);
    flit_word_t word;
    word.flit  = flit;
    word.check = FLIT_CHECK_W'(hsiao_check(MAX_DATA_W'(flit), FLIT_BITS, FLIT_CHECK_W));
    return word;
  endfunction

  function automatic xbar_word_t make_xbar_word(input xbar_flit_t fields);
    xbar_word_t word;
    word.flit  = fields;
    word.check = XBAR_CHECK_W'(hsiao_check(MAX_DATA_W'(fields), XBAR_BITS, XBAR_CHECK_W));
    return word;
  endfunction

  // ---------------------------------------------------------------------------
  // Packets
  // ---------------------------------------------------------------------------

  function automatic logic is_start(input kind_e kind);
    return (kind == KIND_HEAD) || (kind == KIND_SINGLE);
  endfunction

  function automatic logic is_end(input kind_e kind);
    return (kind == KIND_TAIL) || (kind == KIND_SINGLE) || (kind == KIND_ERROR);
  endfunction

  function automatic kind_e kind_of(input int unsigned index, input int unsigned length);
    if (length == 1) return KIND_SINGLE;
    if (index == 0) return KIND_HEAD;
    if (index == length - 1) return KIND_TAIL;
    return KIND_BODY;
  endfunction

  // Body data carries the packet number and index, so the scoreboard can
  // name every flit it sees
  function automatic logic [FLIT_W-1:0] body_data(input int unsigned packet,
                                                  input int unsigned index);
    return {16'hB0D1, 16'(packet ^ 16'h5A5A), 16'(packet), 16'(index)};
  endfunction

  // Head rewrite as the output queue must apply it
  function automatic logic [FLIT_W-1:0] rewrite_head(input logic [FLIT_W-1:0] data,
                                                     input rewrite_t rewrite);
    head_path_t head;
    head = head_path_t'(data);
    if (rewrite.strip) begin
      head = {
        head.path_mode,
        head.epoch,
        head.misroute,
        head.reserved,
        head.count - 3'd1,
        head.hop1,
        head.hop2,
        head.hop3,
        head.hop4,
        5'd0,
        head.payload
      };
    end
    if (rewrite.set_misroute) head.misroute = 1'b1;
    if (rewrite.stamp) head.epoch = rewrite.epoch;
    return FLIT_W'(head);
  endfunction

endpackage
