// =============================================================================
// hmk_link_chk.sv
// Link invariants and handshake checks
// =============================================================================

module hmk_link_chk
  import hmk_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 rst_next_n,
    input logic                                 restart,
    input logic                                 restart_next,
    input logic                                 train_up,
    input logic                                 apply_now,
    input logic                                 discard_now,
    input logic                                 link_up,
    input logic                                 link_death,
    input logic                                 discard_mode,
    input logic                                 rebase_valid,
    input logic       [  SEQ_W-1:0]             next_seq,
    input logic       [  SEQ_W-1:0]             ack_seq,
    input logic       [  SEQ_W-1:0]             send_seq,
    input logic       [NUM_VCS-1:0][HELD_W-1:0] pending,
    input logic                                 credit_attach,
    input logic       [NUM_VCS-1:0]             credit_grant,
    input logic                                 return_valid,
    input logic       [   VC_W-1:0]             return_vc,
    input logic                                 slot_send,
    input logic                                 send_replay,
    input logic                                 send_flit,
    input logic                                 send_null,
    input logic                                 replay_block,
    input logic                                 present_valid,
    input logic                                 ram_write,
    input logic       [  SEQ_W-2:0]             ram_write_addr,
    input logic                                 ram_read,
    input logic       [  SEQ_W-2:0]             ram_read_addr,
    input logic                                 flit_valid,
    input logic                                 flit_ready,
    input kind_e                                flit_kind,
    input logic                                 rx_flit_valid,
    input kind_e                                rx_flit_kind,
    input logic                                 rx_credit_valid,
    input logic                                 mirror_load,
    input logic                                 tx_valid,
    input kind_e                                tx_kind,
    input ctrl_type_e                           tx_ctype,
    input logic                                 tx_credit_valid
);

  // Checks start after a reset of two cycles or more, because state is
  // random before it and the synchronizer output can glitch at power-up
  logic reset_low = 1'b0;
  logic reset_seen = 1'b0;
  logic checking;

  always @(posedge clk) begin
    reset_low <= !rst_n;
    if (!rst_n && reset_low) reset_seen <= 1'b1;
  end

  assign checking = rst_n && reset_seen;

  localparam logic [HELD_W-1:0] PENDING_MAX = '1;

  // ---------------------------------------------------------------------------
  // Window and sequencing
  // ---------------------------------------------------------------------------

  a_window :
  assert property (@(posedge clk) disable iff (!checking)
      SEQ_W'(next_seq - ack_seq) <= SEQ_W'(REPLAY_DEPTH));

  a_send_in_window :
  assert property (@(posedge clk) disable iff (!checking)
      SEQ_W'(send_seq - ack_seq) <= SEQ_W'(next_seq - ack_seq));

  a_one_word :
  assert property (@(posedge clk) disable iff (!checking) $onehot0(
      {slot_send, send_replay, send_flit, send_null}
  ));

  a_new_in_order :
  assert property (@(posedge clk) disable iff (!checking)
      (send_flit || send_null) |-> (send_seq == next_seq) && !replay_block);

  a_replay_after_control :
  assert property (@(posedge clk) disable iff (!checking)
      send_replay |-> !replay_block && present_valid);

  a_sequenced_only_up :
  assert property (@(posedge clk) disable iff (!checking)
      (send_flit || send_null || send_replay) |-> link_up && !restart);

  a_no_reserved_kind :
  assert property (@(posedge clk) disable iff (!checking) tx_valid |-> tx_kind != KIND_RESERVED);

  // In INIT and INIT_ACK the credit_valid bit is the kept flag
  a_control_without_credit :
  assert property (@(posedge clk) disable iff (!checking)
      (tx_valid && (tx_kind == KIND_CONTROL) && !(tx_ctype inside {CTRL_INIT, CTRL_INIT_ACK}))
      |-> !tx_credit_valid);

  // The last word sent is written a cycle late, and a replay read must never meet it
  a_no_read_write_collision :
  assert property (@(posedge clk) disable iff (!checking)
      (ram_read && ram_write) |-> ram_read_addr != ram_write_addr);

  // ---------------------------------------------------------------------------
  // Credits
  // ---------------------------------------------------------------------------

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!checking) $onehot0(credit_grant));

  a_credit_granted :
  assert property (@(posedge clk) disable iff (!checking) credit_attach |-> $onehot(credit_grant));

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_pending
    a_credit_not_negative :
    assert property (@(posedge clk) disable iff (!checking)
        (credit_attach && credit_grant[v]) |-> pending[v] != '0);

    a_pending_no_overflow :
    assert property (@(posedge clk) disable iff (!checking)
        (return_valid && !restart && (return_vc == VC_W'(v))) |-> pending[v] != PENDING_MAX);
  end

  // ---------------------------------------------------------------------------
  // Port handshakes
  // ---------------------------------------------------------------------------

  a_txq_kind :
  assert property (@(posedge clk) disable iff (!checking)
      (flit_valid && flit_ready && link_up) |-> flit_kind inside {KIND_BODY, KIND_HEAD, KIND_TAIL,
      KIND_SINGLE, KIND_ERROR});

  a_rx_flit_kind :
  assert property (@(posedge clk) disable iff (!checking)
      rx_flit_valid |-> rx_flit_kind inside {KIND_BODY, KIND_HEAD, KIND_TAIL, KIND_SINGLE,
      KIND_ERROR});

  // Not disabled by the reset it checks
  a_tx_quiet_in_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) (!rst_n || restart) |-> !tx_valid);

  // Outputs are cleared a cycle ahead, so the next values must hold
  a_reset_next :
  assert property (@(posedge clk) disable iff (!reset_seen) 1'b1 |=> rst_n == $past(rst_next_n));

  a_restart_next :
  assert property (@(posedge clk) disable iff (!checking) 1'b1 |=> restart == $past(restart_next));

  a_up_in_reset_restart :
  assert property (@(posedge clk) disable iff (!reset_seen)
      link_up == (train_up && !restart && rst_n));

  a_load_in_reset :
  assert property (@(posedge clk) disable iff (!reset_seen)
      mirror_load == (apply_now && discard_now && rst_n));

  a_quiet_in_restart :
  assert property (@(posedge clk) disable iff (!checking)
      restart |-> !rx_flit_valid && !rx_credit_valid && !flit_ready && !mirror_load);

  a_mirror_load_training :
  assert property (@(posedge clk) disable iff (!checking) mirror_load |-> !link_up);

  a_deliver_only_up :
  assert property (@(posedge clk) disable iff (!checking) rx_flit_valid |-> link_up);

  // ---------------------------------------------------------------------------
  // Death discards the replay buffer
  // ---------------------------------------------------------------------------

  logic death_open;

  // Set by a death and cleared when a discard walk rebases the buffer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      death_open <= 1'b0;
    end else if (link_death && !restart) begin
      death_open <= 1'b1;
    end else if (rebase_valid) begin
      death_open <= 1'b0;
    end
  end

  a_death_discards_at_once :
  assert property (@(posedge clk) disable iff (!checking) (link_death && !restart) |=> discard_mode);

  a_death_discard_before_up :
  assert property (@(posedge clk) disable iff (!checking) death_open |-> !link_up);

endmodule
