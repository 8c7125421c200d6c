// =============================================================================
// hmk_link_replay.sv
// Replay buffer with corrected read and discard walk
// =============================================================================

module hmk_link_replay
  import hmk_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   write_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // The buffer is addressed by the low sequence bits
    input  logic [      SEQ_W-1:0] write_seq,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [LINK_BODY_W-1:0] write_body,
    input  logic                   rewind_valid,
    input  logic [      SEQ_W-1:0] rewind_seq,
    input  logic [      SEQ_W-1:0] end_seq,
    input  logic                   take,
    output logic                   present_valid,
    output logic [LINK_BODY_W-1:0] present_body,
    output logic                   present_cancel,
    output logic                   lost,
    input  logic [      SEQ_W-1:0] ack_seq,
    input  logic                   discard_mode,
    input  logic                   resolve_mode,
    input  logic                   resolve_known,
    input  logic [      SEQ_W-1:0] resolve_seq,
    input  logic                   rebase_valid,
    input  logic [      SEQ_W-1:0] rebase_seq,
    output logic                   walk_idle,
    output logic [      SEQ_W-1:0] unknown,
    output logic                   truncated,
    output logic                   unresolved,
    output logic                   ecc_corrected,
    output logic                   ecc_uncorrectable,
    output logic                   vote_corrected
);

  localparam int unsigned ADDR_W = $clog2(REPLAY_DEPTH);
  localparam int unsigned BODY_CHECK_W = secded_check_w(LINK_BODY_W);
  localparam int unsigned RAM_W = BODY_CHECK_W + LINK_BODY_W;

  typedef struct packed {
    logic             read_valid;
    logic             fix_valid;
    logic             broken;
    logic [SEQ_W-1:0] read_seq;
    logic             walk_valid;
    logic [SEQ_W-1:0] walk_seq;
    logic             walk_after;
    logic             passed;
    logic [NUM_VCS-1:0] pending;
    logic [SEQ_W-1:0] unknown;
  } replay_state_t;

  localparam int unsigned STATE_W = $bits(replay_state_t);

  replay_state_t state_q;
  replay_state_t state_d;
  logic          state_mismatch;

  hmk_tmr_reg #(
      .WIDTH      (STATE_W),
      .RESET_VALUE('0)
  ) u_state (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .d       (state_d),
      .q       (state_q),
      .mismatch(state_mismatch)
  );

  // ---------------------------------------------------------------------------
  // Buffer
  // ---------------------------------------------------------------------------

  logic [BODY_CHECK_W-1:0] write_check;
  logic                    read_enable;
  logic [      ADDR_W-1:0] read_addr;
  logic [       RAM_W-1:0] read_data;
  logic [BODY_CHECK_W-1:0] read_syndrome;
  logic                    read_single;
  logic                    read_double;
  logic [ LINK_BODY_W-1:0] read_corrected;

  hmk_secded_enc #(
      .DATA_W (LINK_BODY_W),
      .CHECK_W(BODY_CHECK_W)
  ) u_enc (
      .data (write_body),
      .check(write_check)
  );

  hmk_ram_1r1w #(
      .WIDTH(RAM_W),
      .DEPTH(REPLAY_DEPTH)
  ) u_ram (
      .clk  (clk),
      .we   (write_valid),
      .waddr(write_seq[ADDR_W-1:0]),
      .wdata({write_check, write_body}),
      .re   (read_enable),
      .raddr(read_addr),
      .rdata(read_data)
  );

  hmk_secded_dec #(
      .DATA_W (LINK_BODY_W),
      .CHECK_W(BODY_CHECK_W)
  ) u_dec (
      .data          (read_data[LINK_BODY_W-1:0]),
      .check         (read_data[LINK_BODY_W+:BODY_CHECK_W]),
      .syndrome      (read_syndrome),
      .single_error  (read_single),
      .double_error  (read_double),
      .data_corrected(read_corrected)
  );

  // ---------------------------------------------------------------------------
  // Replay read
  // ---------------------------------------------------------------------------

  logic                   restart_read;
  logic                   ram_consumed;
  logic                   replay_enable;
  logic [LINK_BODY_W-1:0] fix_body_q;

  assign restart_read = rewind_valid || rebase_valid || discard_mode;
  assign ram_consumed = take && !state_q.fix_valid;

  logic write_hazard;

  // The last word sent is written one cycle after it leaves. A read of that
  // word waits a cycle, because the RAM returns old data on a collision.
  assign write_hazard = write_valid && (write_seq[ADDR_W-1:0] == state_q.read_seq[ADDR_W-1:0]);

  // The next word is fetched as soon as the current one is taken. A word that
  // needs correction is sent later from the fix register, ahead of the word
  // already fetched behind it. A rewind only moves the read pointer, and the
  // first read follows a cycle later, to keep the acknowledge compare off the
  // RAM address.
  assign replay_enable = !restart_read && (state_q.read_seq != end_seq)
      && (!state_q.read_valid || ram_consumed) && !write_hazard;

  assign present_valid = (state_q.fix_valid || state_q.read_valid) && !state_q.broken;
  assign present_body = state_q.fix_valid ? fix_body_q : read_data[LINK_BODY_W-1:0];
  assign present_cancel = !state_q.fix_valid && (|read_syndrome);

  // The corrected word is sent under a fresh CRC, so it is voted
  logic fix_mismatch;

  hmk_tmr_reg #(
      .WIDTH      (LINK_BODY_W),
      .RESET_VALUE('0)
  ) u_fix (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (ram_consumed && read_single),
      .d       (read_corrected),
      .q       (fix_body_q),
      .mismatch(fix_mismatch)
  );

  // ---------------------------------------------------------------------------
  // Discard walks
  // ---------------------------------------------------------------------------

  /* verilator lint_off UNUSEDSIGNAL */
  // Only the kind and VC are needed to count packets
  link_word_t                 walk_word;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       walk_enable;
  logic                       walk_read;
  logic                       walk_counts;
  logic                       walk_count;
  logic                       walk_flush;
  logic         [NUM_VCS-1:0] walk_pending;
  logic         [NUM_VCS-1:0] walk_flush_vc;
  logic                       walk_packet;

  // Words from the acknowledge point on are read once, and each head or
  // single word is one packet. A death walk adds them to the unknown level.
  // A resolution walk counts those at or after the peer's expected number as
  // truncated, or every one as unresolved when that number is not known. The
  // read port is free, because nothing is replayed then. A walk started by a
  // link death can meet the write of the last word sent, so it waits out
  // that cycle.
  assign walk_enable = discard_mode && !rebase_valid && !write_valid
      && (state_q.walk_seq != end_seq);

  // A packet that ends with an error end mark was counted where it was cut,
  // so a head is held pending on its VC and counted only at a tail or once
  // the walk has passed the end of the window. An error end mark clears it.
  // A word with a double error is skipped, so a packet whose end was lost is
  // counted at the next start on its VC or at the end of the window.
  assign walk_read = state_q.walk_valid && !read_double;
  assign walk_counts = !resolve_mode || !resolve_known || state_q.walk_after;
  assign walk_word = link_word_t'({CRC_W'(0), read_corrected});

  always_comb begin
    walk_pending = state_q.pending;
    walk_count   = 1'b0;
    if (walk_read) begin
      unique case (walk_word.kind)
        KIND_SINGLE: begin
          walk_count = walk_counts || state_q.pending[walk_word.vc];
          walk_pending[walk_word.vc] = 1'b0;
        end
        KIND_HEAD: begin
          walk_count = state_q.pending[walk_word.vc];
          walk_pending[walk_word.vc] = walk_counts;
        end
        KIND_TAIL: begin
          walk_count = state_q.pending[walk_word.vc];
          walk_pending[walk_word.vc] = 1'b0;
        end
        KIND_ERROR:  walk_pending[walk_word.vc] = 1'b0;
        default:     ;
      endcase
    end
  end

  // Heads still pending at the end of the window count one per cycle
  assign walk_flush = discard_mode && !rebase_valid && (state_q.walk_seq == end_seq)
      && !state_q.walk_valid && (|state_q.pending);
  assign walk_flush_vc = state_q.pending & ~(state_q.pending - NUM_VCS'(1));

  assign walk_idle = (state_q.walk_seq == end_seq) && !state_q.walk_valid
      && (state_q.pending == '0);

  assign walk_packet = walk_count || walk_flush;

  assign read_enable = replay_enable || walk_enable;
  assign read_addr = ADDR_W'(discard_mode ? state_q.walk_seq : state_q.read_seq);

  // ---------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------

  always_comb begin
    state_d = state_q;

    // Replay pipeline
    if (restart_read) begin
      state_d.read_valid = 1'b0;
      state_d.fix_valid  = 1'b0;
      state_d.broken     = 1'b0;
      state_d.read_seq   = rebase_valid ? rebase_seq : rewind_seq;
    end else begin
      state_d.read_valid = replay_enable || (state_q.read_valid && !ram_consumed);
      state_d.read_seq   = state_q.read_seq + SEQ_W'(replay_enable);
      if (take && state_q.fix_valid) begin
        state_d.fix_valid = 1'b0;
      end else if (ram_consumed && read_double) begin
        state_d.broken = 1'b1;
      end else if (ram_consumed && read_single) begin
        state_d.fix_valid = 1'b1;
      end
    end

    // Walk
    if (!discard_mode || rebase_valid) begin
      state_d.walk_valid = 1'b0;
      state_d.walk_seq   = rebase_valid ? rebase_seq : ack_seq;
      state_d.walk_after = 1'b0;
      state_d.passed     = 1'b0;
      state_d.pending    = '0;
    end else begin
      state_d.walk_valid = walk_enable;
      state_d.walk_seq   = state_q.walk_seq + SEQ_W'(walk_enable);
      state_d.pending    = walk_flush ? (state_q.pending & ~walk_flush_vc) : walk_pending;
      if (walk_enable) begin
        state_d.walk_after = state_q.passed || (state_q.walk_seq == resolve_seq);
        state_d.passed     = state_q.passed || (state_q.walk_seq == resolve_seq);
      end
    end

    // Unknown level, held from a death walk until the retrain resolves it
    if (rebase_valid) begin
      state_d.unknown = '0;
    end else if (walk_packet && !resolve_mode) begin
      state_d.unknown = state_q.unknown + SEQ_W'(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------

  logic replay_single;
  logic replay_double;

  assign replay_single = ram_consumed && read_single && !state_q.broken;
  assign replay_double = ram_consumed && read_double && !state_q.broken;

  typedef struct packed {
    logic lost;
    logic truncated;
    logic unresolved;
    logic ecc_corrected;
    logic ecc_uncorrectable;
  } replay_events_t;

  replay_events_t events_q;
  replay_events_t events_d;
  logic           events_mismatch;

  assign events_d.lost = replay_double;
  assign events_d.truncated = walk_packet && resolve_mode && resolve_known;
  assign events_d.unresolved = walk_packet && resolve_mode && !resolve_known;
  assign events_d.ecc_corrected = replay_single || (state_q.walk_valid && read_single);
  assign events_d.ecc_uncorrectable = replay_double || (state_q.walk_valid && read_double);

  hmk_tmr_reg #(
      .WIDTH      ($bits(replay_events_t)),
      .RESET_VALUE('0)
  ) u_events (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .d       (events_d),
      .q       (events_q),
      .mismatch(events_mismatch)
  );

  assign lost              = events_q.lost;
  assign truncated         = events_q.truncated;
  assign unresolved        = events_q.unresolved;
  assign ecc_corrected     = events_q.ecc_corrected;
  assign ecc_uncorrectable = events_q.ecc_uncorrectable;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      vote_corrected <= 1'b0;
    end else begin
      vote_corrected <= state_mismatch || fix_mismatch || events_mismatch;
    end
  end

  assign unknown = state_q.unknown;

endmodule
