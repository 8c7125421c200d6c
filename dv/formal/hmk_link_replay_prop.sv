// =============================================================================
// hmk_link_replay_prop.sv
// Replay buffer order, loss and overflow proof
// =============================================================================

module hmk_link_replay_prop
  import hmk_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             send,
    input logic             write_bit,
    input logic             ack_valid,
    input logic [SEQ_W-1:0] ack_in,
    input logic             nak_valid,
    input logic [SEQ_W-1:0] nak_in,
    input logic             slot_free,
    input logic [SEQ_W-1:0] watch_in
);

  // ---------------------------------------------------------------------------
  // Transmitter pointers
  // ---------------------------------------------------------------------------

  // The wrapper keeps the pointers of hmk_link_tx for a link that stays up:
  // next number, acknowledge point, replay cursor and the rewind register.
  logic [      SEQ_W-1:0] next_q;
  logic [      SEQ_W-1:0] ack_q;
  logic [      SEQ_W-1:0] cursor_q;
  logic                   rewind_q;
  logic [      SEQ_W-1:0] rewind_seq_q;
  logic                   write_q;
  logic [      SEQ_W-1:0] write_seq_q;

  logic [      SEQ_W-1:0] window;
  logic                   ack_ok;
  logic                   nak_ok;
  logic                   replay_active;
  logic                   send_new;
  logic                   take;
  logic                   sent;
  logic                   ack_skip;
  logic                   rewind_now;
  logic [      SEQ_W-1:0] rewind_target;

  // Only the lowest body bit varies. One bit is enough, because the solver
  // can give the watched word a value that every other word lacks.
  logic [LINK_BODY_W-1:0] write_body;

  assign write_body = LINK_BODY_W'(write_bit);

  logic                   present_valid;
  logic [LINK_BODY_W-1:0] present_body;
  logic                   present_cancel;

  assign window = next_q - ack_q;
  assign ack_ok = ack_valid && (SEQ_W'(ack_in - ack_q) <= window);
  assign nak_ok = nak_valid && (SEQ_W'(nak_in - ack_q) <= window);
  assign replay_active = cursor_q != next_q;

  assign send_new = send && !replay_active && (window < SEQ_W'(REPLAY_DEPTH));
  assign take = slot_free && replay_active && !rewind_q && present_valid;
  assign sent = take && !present_cancel;

  assign ack_skip = ack_ok && (SEQ_W'(ack_in - cursor_q) != '0)
      && (SEQ_W'(ack_in - cursor_q) <= SEQ_W'(next_q - cursor_q));
  assign rewind_now = nak_ok || ack_skip;
  assign rewind_target = nak_ok ? nak_in : ack_in;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_q       <= '0;
      ack_q        <= '0;
      cursor_q     <= '0;
      rewind_q     <= 1'b0;
      rewind_seq_q <= '0;
      write_q      <= 1'b0;
      write_seq_q  <= '0;
    end else begin
      if (send_new) next_q <= next_q + 1'b1;
      if (ack_ok) ack_q <= ack_in;
      if (rewind_now) cursor_q <= rewind_target;
      else if (send_new || sent) cursor_q <= cursor_q + 1'b1;
      rewind_q     <= rewind_now;
      rewind_seq_q <= rewind_target;
      write_q      <= send_new;
      write_seq_q  <= next_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------

  logic lost;
  logic ecc_corrected;
  logic ecc_uncorrectable;

  /* verilator lint_off PINCONNECTEMPTY */
  hmk_link_replay u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .write_valid      (write_q),
      .write_seq        (write_seq_q),
      .write_body       (write_body),
      .rewind_valid     (rewind_q),
      .rewind_seq       (rewind_seq_q),
      .end_seq          (next_q),
      .take             (take),
      .present_valid    (present_valid),
      .present_body     (present_body),
      .present_cancel   (present_cancel),
      .lost             (lost),
      .ack_seq          (ack_q),
      .discard_mode     (1'b0),
      .resolve_mode     (1'b0),
      .resolve_known    (1'b0),
      .resolve_seq      ('0),
      .rebase_valid     (1'b0),
      .rebase_seq       ('0),
      .walk_idle        (),
      .unknown          (),
      .truncated        (),
      .unresolved       (),
      .ecc_corrected    (ecc_corrected),
      .ecc_uncorrectable(ecc_uncorrectable),
      .vote_corrected   ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // Reset in the first cycle
  // ---------------------------------------------------------------------------

  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb if (!started) assume (!rst_n);


  // ---------------------------------------------------------------------------
  // One watched number and the body last written under it
  // ---------------------------------------------------------------------------

  logic [      SEQ_W-1:0] watch;
  logic [      SEQ_W-1:0] watch_q;
  logic [LINK_BODY_W-1:0] watch_body_q;

  assign watch = started ? watch_q : watch_in;

  always_ff @(posedge clk) begin
    watch_q <= watch;
    if (write_q && (write_seq_q == watch)) watch_body_q <= write_body;
  end

  // ---------------------------------------------------------------------------
  // Cycles with a replay due and no word presented
  // ---------------------------------------------------------------------------

  localparam int unsigned GAP_LIMIT = 3;

  logic [1:0] gap_q;

  always_ff @(posedge clk) begin
    if (!rst_n || !replay_active || rewind_q || present_valid) gap_q <= '0;
    else if (gap_q != '1) gap_q <= gap_q + 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  always_comb begin
    if (started && rst_n) begin
      if (sent && (cursor_q == watch)) assert (present_body == watch_body_q);
      if (present_valid) assert (!present_cancel);
      assert (!lost && !ecc_corrected && !ecc_uncorrectable);
      assert (32'(gap_q) < GAP_LIMIT);
    end
  end

endmodule
