// =============================================================================
// hmk_prim_lint.sv
// Lint and elaboration top for the primitives
// =============================================================================

module hmk_prim_lint
  import hmk_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_in_n,
    input  logic [  XBAR_BITS-1:0] data,
    input  logic [LINK_BODY_W-1:0] body,
    input  logic [      SEQ_W-1:0] seq_context,
    input  logic                   we,
    input  logic                   re,
    input  logic [  NUM_PORTS-1:0] req,
    input  logic [  NUM_PORTS-1:0] arrive,
    output logic                   parity
);

  localparam int unsigned WIDE_W = 80;
  localparam int unsigned WIDE_DEPTH = 128;
  localparam int unsigned FIFO_DEPTH = 5;

  logic rst_n;

  hmk_rst_sync u_rst_sync (
      .clk     (clk),
      .rst_in_n(rst_in_n),
      .rst_n   (rst_n)
  );

  // ---------------------------------------------------------------------------
  // Codes
  // ---------------------------------------------------------------------------

  logic [ FLIT_CHECK_W-1:0] flit_check;
  logic [ XBAR_CHECK_W-1:0] xbar_check;
  logic [ XBAR_CHECK_W-1:0] xbar_syndrome;
  logic [    XBAR_BITS-1:0] xbar_corrected;
  logic                     xbar_single;
  logic                     xbar_double;
  logic [ENTRY_CHECK_W-1:0] entry_check;
  logic [        CRC_W-1:0] crc;
  logic [      CRC16_W-1:0] crc16;

  hmk_secded_enc #(
      .DATA_W(FLIT_BITS)
  ) u_flit_enc (
      .data (data[FLIT_BITS-1:0]),
      .check(flit_check)
  );

  hmk_secded_enc #(
      .DATA_W(XBAR_BITS)
  ) u_xbar_enc (
      .data (data),
      .check(xbar_check)
  );

  hmk_secded_dec #(
      .DATA_W (XBAR_BITS),
      .CHECK_W(XBAR_CHECK_W)
  ) u_xbar_dec (
      .data          (data),
      .check         (xbar_check ^ flit_check),
      .syndrome      (xbar_syndrome),
      .single_error  (xbar_single),
      .double_error  (xbar_double),
      .data_corrected(xbar_corrected)
  );

  hmk_secded_enc #(
      .DATA_W(ENTRY_W)
  ) u_entry_enc (
      .data (data[ENTRY_W-1:0]),
      .check(entry_check)
  );

  hmk_crc8 u_crc8 (
      .seq_context(seq_context),
      .body       (body),
      .crc        (crc)
  );

  hmk_crc16 u_crc16 (
      .data(body[CTRL_BODY_W-1:0]),
      .crc (crc16)
  );

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  logic [ SEQ_W-1:0] tmr_q;
  logic              tmr_mismatch;
  logic [SLOT_W-1:0] ecc_q;
  logic              ecc_mismatch;
  logic              ecc_corrected;
  logic              ecc_uncorrectable;

  hmk_tmr_reg #(
      .WIDTH      (SEQ_W),
      .RESET_VALUE(8'h5A)
  ) u_tmr (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (we),
      .d       (seq_context),
      .q       (tmr_q),
      .mismatch(tmr_mismatch)
  );

  hmk_ecc_reg #(
      .WIDTH      (SLOT_W),
      .RESET_VALUE('0)
  ) u_ecc (
      .clk          (clk),
      .rst_n        (rst_n),
      .we           (we),
      .d            (data[SLOT_W-1:0]),
      .q            (ecc_q),
      .mismatch     (ecc_mismatch),
      .corrected    (ecc_corrected),
      .uncorrectable(ecc_uncorrectable)
  );

  // ---------------------------------------------------------------------------
  // Arbiters and FIFO
  // ---------------------------------------------------------------------------

  logic [           NUM_PORTS-1:0] rr_gnt;
  logic [           NUM_PORTS-1:0] age_gnt;
  logic [               SEQ_W-1:0] fifo_rdata;
  logic                            fifo_full;
  logic                            fifo_empty;
  logic [$clog2(FIFO_DEPTH+1)-1:0] fifo_count;

  hmk_rr_arb #(
      .N(NUM_PORTS)
  ) u_rr (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (req),
      .advance(we),
      .gnt    (rr_gnt)
  );

  hmk_age_arb #(
      .N(NUM_PORTS)
  ) u_age (
      .clk   (clk),
      .rst_n (rst_n),
      .arrive(arrive),
      .req   (req),
      .gnt   (age_gnt)
  );

  hmk_fifo #(
      .WIDTH(SEQ_W),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk  (clk),
      .rst_n(rst_n),
      .push (we),
      .wdata(seq_context),
      .pop  (re),
      .rdata(fifo_rdata),
      .full (fifo_full),
      .empty(fifo_empty),
      .count(fifo_count)
  );

  // ---------------------------------------------------------------------------
  // RAMs
  // ---------------------------------------------------------------------------

  localparam int unsigned FLIT_WORD_W = FLIT_BITS + FLIT_CHECK_W;

  logic [              FLIT_WORD_W-1:0] buffer_rdata;
  logic [                   WIDE_W-1:0] replay_rdata;
  logic [2*(ENTRY_W+ENTRY_CHECK_W)-1:0] bank_rdata;
  logic [                    SEQ_W-1:0] small_rdata;

  hmk_ram_1r1w #(
      .WIDTH(FLIT_WORD_W),
      .DEPTH(INBUF_SLOTS)
  ) u_buffer (
      .clk  (clk),
      .we   (we),
      .waddr(data[SLOT_W-1:0]),
      .wdata({flit_check, data[FLIT_BITS-1:0]}),
      .re   (re),
      .raddr(data[2*SLOT_W-1:SLOT_W]),
      .rdata(buffer_rdata)
  );

  hmk_ram_1r1w #(
      .WIDTH(WIDE_W),
      .DEPTH(WIDE_DEPTH)
  ) u_replay (
      .clk  (clk),
      .we   (we),
      .waddr(body[6:0]),
      .wdata({crc, body}),
      .re   (re),
      .raddr(body[13:7]),
      .rdata(replay_rdata)
  );

  hmk_ram_1rw #(
      .WIDTH(2 * (ENTRY_W + ENTRY_CHECK_W)),
      .DEPTH(BANK_ROWS)
  ) u_bank (
      .clk  (clk),
      .en   (re),
      .we   (we),
      .addr (data[BANK_ROW_W-1:0]),
      .wdata({2{entry_check, data[ENTRY_W-1:0]}}),
      .rdata(bank_rdata)
  );

  hmk_ram_1rw #(
      .WIDTH(SEQ_W),
      .DEPTH(16)
  ) u_small (
      .clk  (clk),
      .en   (re),
      .we   (we),
      .addr (seq_context[3:0]),
      .wdata(tmr_q),
      .rdata(small_rdata)
  );

  // ---------------------------------------------------------------------------
  // Result
  // ---------------------------------------------------------------------------

  assign parity = ^{xbar_syndrome, xbar_corrected, xbar_single, xbar_double, entry_check, crc16,
                    tmr_mismatch, ecc_q, ecc_mismatch, ecc_corrected, ecc_uncorrectable, rr_gnt,
                    age_gnt, fifo_rdata, fifo_full, fifo_empty, fifo_count, buffer_rdata,
                    replay_rdata, bank_rdata, small_rdata};

endmodule
