// =============================================================================
// hmk_inbuf_alloc.sv
// Input buffer slot allocator with free list
// =============================================================================

module hmk_inbuf_alloc #(
    parameter  int unsigned SLOTS  = hmk_pkg::INBUF_SLOTS,
    localparam int unsigned ADDR_W = $clog2(SLOTS)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              clear,
    input  logic              take,
    output logic              ready,
    output logic [ADDR_W-1:0] slot,
    input  logic              release_valid,
    input  logic [ADDR_W-1:0] release_slot,
    output logic              corrected,
    output logic              uncorrectable,
    output logic              state_mismatch
);

  localparam int unsigned QUEUE = 3;
  localparam int unsigned QUEUE_W = 2;
  localparam int unsigned POINTER_W = ADDR_W + 1;
  localparam int unsigned CHECK_W = hmk_pkg::secded_check_w(ADDR_W);
  localparam int unsigned WORD_W = ADDR_W + CHECK_W;
  localparam logic [POINTER_W-1:0] SLOT_COUNT = POINTER_W'(SLOTS);

  // ---------------------------------------------------------------------------
  // Voted state
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [QUEUE-1:0][ADDR_W-1:0] entry;
    logic [QUEUE_W-1:0]           count;
    logic [POINTER_W-1:0]         fresh;
    logic [POINTER_W-1:0]         read_pointer;
    logic [POINTER_W-1:0]         write_pointer;
    logic                         reading;
    logic                         release_valid;
    logic [ADDR_W-1:0]            release_slot;
  } state_t;

  state_t state_q;
  state_t state_d;
  state_t current;

  hmk_tmr_reg #(
      .WIDTH      ($bits(state_t)),
      .RESET_VALUE('0)
  ) u_state (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .d       (state_d),
      .q       (state_q),
      .mismatch(state_mismatch)
  );

  // Every slot counts as fresh again after a flush
  always_comb begin
    current = state_q;
    if (clear) begin
      current = '0;
    end
  end

  // The slot is used only while ready, so it skips the clear, which keeps
  // the clear off the next-pointer encoders and the fetch pointers
  assign ready = (current.count != '0);
  assign slot  = state_q.entry[0];

  // ---------------------------------------------------------------------------
  // Free list RAM
  // ---------------------------------------------------------------------------

  logic               ram_we;
  logic [ WORD_W-1:0] ram_wdata;
  logic [CHECK_W-1:0] write_check;
  logic               ram_re;
  logic [ WORD_W-1:0] ram_rdata;

  hmk_secded_enc #(
      .DATA_W (ADDR_W),
      .CHECK_W(CHECK_W)
  ) u_enc (
      .data (current.release_slot),
      .check(write_check)
  );

  assign ram_wdata = {write_check, current.release_slot};

  hmk_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(SLOTS)
  ) u_free_ram (
      .clk  (clk),
      .we   (ram_we),
      .waddr(current.write_pointer[ADDR_W-1:0]),
      .wdata(ram_wdata),
      .re   (ram_re),
      .raddr(current.read_pointer[ADDR_W-1:0]),
      .rdata(ram_rdata)
  );

  // Only the decoder flags are needed here
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CHECK_W-1:0] syndrome;
  /* verilator lint_on UNUSEDSIGNAL */
  logic               read_single;
  logic               read_double;
  logic [ ADDR_W-1:0] read_slot;

  hmk_secded_dec #(
      .DATA_W (ADDR_W),
      .CHECK_W(CHECK_W)
  ) u_dec (
      .data          (ram_rdata[ADDR_W-1:0]),
      .check         (ram_rdata[WORD_W-1:ADDR_W]),
      .syndrome      (syndrome),
      .single_error  (read_single),
      .double_error  (read_double),
      .data_corrected(read_slot)
  );

  assign corrected     = current.reading && read_single;
  assign uncorrectable = current.reading && read_double;

  // ---------------------------------------------------------------------------
  // Refill
  // ---------------------------------------------------------------------------

  // The queue decision uses registered state only. Three entries cover one
  // take per cycle across the one-cycle free list read.
  logic [  QUEUE_W-1:0] claimed;
  logic                 refill;
  logic                 recycle;
  logic                 use_fresh;
  logic [POINTER_W-1:0] listed;

  assign claimed   = current.count + QUEUE_W'(current.reading);
  assign listed    = current.write_pointer - current.read_pointer;
  assign refill    = (claimed <= QUEUE_W'(2));
  assign recycle   = refill && current.release_valid;
  assign ram_re    = refill && !recycle && (listed != '0);
  assign use_fresh = refill && !recycle && (listed == '0) && (current.fresh < SLOT_COUNT);
  assign ram_we    = current.release_valid && !recycle;

  logic [  QUEUE-1:0][ADDR_W-1:0] queue;
  logic [QUEUE_W-1:0]             queue_count;

  always_comb begin
    queue       = current.entry;
    queue_count = current.count;

    // Take
    if (take && (queue_count != '0)) begin
      queue[0]    = queue[1];
      queue[1]    = queue[2];
      queue_count = queue_count - 1'b1;
    end

    // Free list landing
    if (current.reading && !read_double) begin
      queue[queue_count] = read_slot;
      queue_count        = queue_count + 1'b1;
    end

    // New slot
    if (recycle) begin
      queue[queue_count] = current.release_slot;
      queue_count        = queue_count + 1'b1;
    end else if (use_fresh) begin
      queue[queue_count] = current.fresh[ADDR_W-1:0];
      queue_count        = queue_count + 1'b1;
    end
  end

  always_comb begin
    state_d               = current;
    state_d.entry         = queue;
    state_d.count         = queue_count;
    state_d.fresh         = current.fresh + POINTER_W'(use_fresh);
    state_d.read_pointer  = current.read_pointer + POINTER_W'(ram_re);
    state_d.write_pointer = current.write_pointer + POINTER_W'(ram_we);
    state_d.reading       = ram_re;
    state_d.release_valid = release_valid;
    state_d.release_slot  = release_slot;
  end

endmodule
