// =============================================================================
// hmk_link_replay_chk.sv
// Replay order and window checks
// =============================================================================

module hmk_link_replay_chk
  import hmk_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic [      SEQ_W-1:0] next_seq,
    input logic [      SEQ_W-1:0] ack_seq,
    input logic [      SEQ_W-1:0] send_seq,
    input logic                   send_replay,
    input logic                   replay_cancel,
    input logic [LINK_BODY_W-1:0] replay_body,
    input logic                   write_valid,
    input logic [      SEQ_W-1:0] write_seq,
    input logic [LINK_BODY_W-1:0] write_body
);

  logic reset_low = 1'b0;
  logic reset_seen = 1'b0;
  logic checking;

  always @(posedge clk) begin
    reset_low <= !rst_n;
    if (!rst_n && reset_low) reset_seen <= 1'b1;
  end

  assign checking = rst_n && reset_seen;

  // ---------------------------------------------------------------------------
  // Bodies by sequence number
  // ---------------------------------------------------------------------------

  logic [LINK_BODY_W-1:0] body_q        [2**SEQ_W];
  logic [      SEQ_W-1:0] window;
  logic [      SEQ_W-1:0] replay_offset;

  always_ff @(posedge clk) begin
    if (write_valid) body_q[write_seq] <= write_body;
  end

  assign window        = next_seq - ack_seq;
  assign replay_offset = send_seq - ack_seq;

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  replay_window_limit :
  assert property (@(posedge clk) disable iff (!checking) 32'(window) <= REPLAY_DEPTH)
  else $error("hmk_link: %0d words unacknowledged", window);

  replay_in_window :
  assert property (@(posedge clk) disable iff (!checking) send_replay |-> replay_offset < window)
  else $error("hmk_link: replay of %0d outside the window", send_seq);

  replay_in_order :
  assert property (@(posedge clk) disable iff (!checking)
      send_replay && !replay_cancel |-> replay_body == body_q[send_seq])
  else
    $error("hmk_link: replay of %0d sent %h, written %h", send_seq, replay_body, body_q[send_seq]);

endmodule
