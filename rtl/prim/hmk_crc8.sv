// =============================================================================
// hmk_crc8.sv
// Link word CRC-8 over sequence context and body
// =============================================================================

module hmk_crc8
  import hmk_pkg::*;
(
    input  logic [      SEQ_W-1:0] seq_context,
    input  logic [LINK_BODY_W-1:0] body,
    output logic [      CRC_W-1:0] crc
);

  localparam int unsigned MESSAGE_W = SEQ_W + LINK_BODY_W;

  // ---------------------------------------------------------------------------
  // Bit contributions
  // ---------------------------------------------------------------------------

  // With a zero start value the remainder is message * x^8 mod g, so message
  // bit p contributes x^(p+8) mod g.
  function automatic logic [MESSAGE_W-1:0][CRC_W-1:0] bit_columns();
    logic [MESSAGE_W-1:0][CRC_W-1:0] columns;
    logic [CRC_W-1:0] power;
    power = CRC_POLY;
    for (int p = 0; p < MESSAGE_W; p++) begin
      columns[p] = power;
      power      = {power[CRC_W-2:0], 1'b0} ^ (power[CRC_W-1] ? CRC_POLY : '0);
    end
    return columns;
  endfunction

  localparam logic [MESSAGE_W-1:0][CRC_W-1:0] COLUMNS = bit_columns();

  // ---------------------------------------------------------------------------
  // Parity tree
  // ---------------------------------------------------------------------------

  logic [MESSAGE_W-1:0] message;

  assign message = {seq_context, body};

  always_comb begin
    crc = '0;
    for (int p = 0; p < MESSAGE_W; p++) begin
      crc ^= COLUMNS[p] & {CRC_W{message[p]}};
    end
  end

endmodule
