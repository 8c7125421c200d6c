// =============================================================================
// hmk_inbuf_chk.sv
// Input buffer ownership, limit and credit checks
// =============================================================================

module hmk_inbuf_chk #(
    parameter  int unsigned SLOTS    = hmk_pkg::INBUF_SLOTS,
    parameter  int unsigned RESERVED = hmk_pkg::VC_RESERVED,
    parameter  int unsigned SHARED   = hmk_pkg::SHARED_POOL,
    localparam int unsigned ADDR_W   = $clog2(SLOTS),
    localparam int unsigned COUNT_W  = $clog2(SLOTS + 2)
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     clear,
    input logic [hmk_pkg::NUM_VCS-1:0]              to_ram,
    input logic [          ADDR_W-1:0]              write_slot,
    input logic                                     slot_ready,
    input logic                                     free_lost,
    input logic [hmk_pkg::NUM_VCS-1:0]              accept,
    input logic [          ADDR_W-1:0]              release_slot,
    input logic [hmk_pkg::NUM_VCS-1:0]              choose,
    input logic [hmk_pkg::NUM_VCS-1:0]              charge,
    input logic [hmk_pkg::NUM_VCS-1:0][COUNT_W-1:0] charged,
    input logic [         COUNT_W-1:0]              shared_used,
    input logic [hmk_pkg::NUM_VCS-1:0][COUNT_W-1:0] held,
    input logic                                     restart,
    input logic                                     restart_next,
    input logic                                     flush,
    input logic                                     credit_valid,
    input logic [   hmk_pkg::VC_W-1:0]              credit_vc,
    input logic [hmk_pkg::NUM_VCS-1:0]              pop,
    input logic [hmk_pkg::NUM_VCS-1:0]              front_valid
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

  import hmk_pkg::*;

  localparam int unsigned LIMIT = RESERVED + SHARED;

  // ---------------------------------------------------------------------------
  // Slot ownership shadow
  // ---------------------------------------------------------------------------

  logic [SLOTS-1:0] owned;
  logic [ VC_W-1:0] owner      [SLOTS];
  logic [ VC_W-1:0] write_vc;
  logic [ VC_W-1:0] release_vc;

  always_comb begin
    write_vc   = '0;
    release_vc = '0;
    for (int v = 0; v < NUM_VCS; v++) begin
      if (to_ram[v]) begin
        write_vc = VC_W'(v);
      end
      if (accept[v]) begin
        release_vc = VC_W'(v);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      owned <= '0;
    end else begin
      if (|accept) begin
        owned[release_slot] <= 1'b0;
      end
      if (|to_ram) begin
        owned[write_slot] <= 1'b1;
        owner[write_slot] <= write_vc;
      end
    end
  end

  write_to_free_slot :
  assert property (@(posedge clk) disable iff (!checking || clear) (|to_ram) |-> !owned[write_slot])
  else $error("slot %0d written while still owned", write_slot);

  write_needs_slot :
  assert property (@(posedge clk) disable iff (!checking || clear) (|to_ram) |-> slot_ready)
  else $error("RAM write without an allocated slot");

  release_by_owner :
  assert property (@(posedge clk) disable iff (!checking || clear)
      (|accept) |-> owner[release_slot] == release_vc)
  else
    $error("slot %0d of VC %0d released by VC %0d", release_slot, owner[release_slot], release_vc);

  release_owned_slot :
  assert property (@(posedge clk) disable iff (!checking || clear) (|accept) |-> owned[release_slot])
  else $error("slot %0d released but not owned", release_slot);

  // A free slot is offered again within four cycles of the last write or
  // release. A double error in the free list drops its word until the flush.
  localparam int unsigned SETTLE_CYCLES = 4;

  int unsigned settled;
  logic        list_broken;

  always_ff @(posedge clk) begin
    if (!rst_n || clear || (|to_ram) || (|accept)) begin
      settled <= 0;
    end else if (settled < SETTLE_CYCLES) begin
      settled <= settled + 1;
    end
    if (!rst_n || clear) begin
      list_broken <= 1'b0;
    end else if (free_lost) begin
      list_broken <= 1'b1;
    end
  end

  free_slot_offered :
  assert property (@(posedge clk) disable iff (!checking || clear || list_broken || free_lost)
      settled >= SETTLE_CYCLES && owned != '1 |-> slot_ready)
  else $error("a slot is free but none is offered");

  // ---------------------------------------------------------------------------
  // One read and one write
  // ---------------------------------------------------------------------------

  one_write :
  assert property (@(posedge clk) disable iff (!checking) $onehot0(to_ram))
  else $error("more than one buffer write in a cycle");

  one_read :
  assert property (@(posedge clk) disable iff (!checking) $onehot0(choose))
  else $error("more than one buffer read in a cycle");

  one_landing :
  assert property (@(posedge clk) disable iff (!checking) $onehot0(accept))
  else $error("more than one landing in a cycle");

  pop_needs_front :
  assert property (@(posedge clk) disable iff (!checking) (pop & ~front_valid) == '0)
  else $error("pop of a VC whose front is not valid");

  // ---------------------------------------------------------------------------
  // Limits
  // ---------------------------------------------------------------------------

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_limit
    charged_in_limit :
    assert property (@(posedge clk) disable iff (!checking) 32'(charged[v]) <= LIMIT)
    else $error("VC %0d charged %0d above its limit", v, charged[v]);

    held_within_charged :
    assert property (@(posedge clk) disable iff (!checking) held[v] <= charged[v])
    else $error("VC %0d holds %0d flits but only %0d are charged", v, held[v], charged[v]);
  end

  shared_in_limit :
  assert property (@(posedge clk) disable iff (!checking) 32'(shared_used) <= SHARED)
  else $error("shared pool use %0d above its size", shared_used);

  // ---------------------------------------------------------------------------
  // Credit balance
  // ---------------------------------------------------------------------------

  // Registered restart and clear equal the port restart
  a_restart_next :
  assert property (@(posedge clk) disable iff (!checking) 1'b1 |=> restart == $past(restart_next));

  a_clear :
  assert property (@(posedge clk) disable iff (!checking) clear == (flush || restart));

  // Credits returned plus credits still owed equal the flits charged
  int unsigned charges [NUM_VCS];
  int unsigned returned[NUM_VCS];

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        charges[v]  <= 0;
        returned[v] <= 0;
      end
    end else begin
      for (int v = 0; v < NUM_VCS; v++) begin
        charges[v] <= charges[v] + 32'(charge[v]);
        if (credit_valid && (credit_vc == VC_W'(v))) begin
          returned[v] <= returned[v] + 1;
        end
      end
    end
  end

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_balance
    logic on_wire;

    assign on_wire = credit_valid && (credit_vc == VC_W'(v));

    credit_balance :
    assert property (@(posedge clk) disable iff (!checking || restart)
        32'(charged[v]) + returned[v] + 32'(on_wire) == charges[v])
    else $error("VC %0d credit balance broken", v);
  end

endmodule
