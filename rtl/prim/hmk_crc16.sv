// =============================================================================
// hmk_crc16.sv
// Control message CRC-16
// =============================================================================

module hmk_crc16
  import hmk_pkg::*;
(
    input  logic [CTRL_BODY_W-1:0] data,
    output logic [    CRC16_W-1:0] crc
);

  // ---------------------------------------------------------------------------
  // Bit contributions
  // ---------------------------------------------------------------------------

  // Message bit p contributes x^(p+16) mod g
  function automatic logic [CTRL_BODY_W-1:0][CRC16_W-1:0] bit_columns();
    logic [CTRL_BODY_W-1:0][CRC16_W-1:0] columns;
    logic [CRC16_W-1:0] power;
    power = CRC16_POLY;
    for (int p = 0; p < CTRL_BODY_W; p++) begin
      columns[p] = power;
      power      = {power[CRC16_W-2:0], 1'b0} ^ (power[CRC16_W-1] ? CRC16_POLY : '0);
    end
    return columns;
  endfunction

  // The start value shifted through the whole message with zero input
  function automatic logic [CRC16_W-1:0] init_term();
    logic [CRC16_W-1:0] state;
    state = CRC16_INIT;
    for (int p = 0; p < CTRL_BODY_W; p++) begin
      state = {state[CRC16_W-2:0], 1'b0} ^ (state[CRC16_W-1] ? CRC16_POLY : '0);
    end
    return state;
  endfunction

  localparam logic [CTRL_BODY_W-1:0][CRC16_W-1:0] COLUMNS = bit_columns();
  localparam logic [CRC16_W-1:0] INIT_TERM = init_term();

  // ---------------------------------------------------------------------------
  // Parity tree
  // ---------------------------------------------------------------------------

  always_comb begin
    crc = INIT_TERM;
    for (int p = 0; p < CTRL_BODY_W; p++) begin
      crc ^= COLUMNS[p] & {CRC16_W{data[p]}};
    end
  end

endmodule
