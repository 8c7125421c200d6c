// =============================================================================
// hmk_top_apb_if.sv
// APB host standing in for the flight computer
// =============================================================================

interface hmk_top_apb_if (
    input logic clk
);
  import hmk_top_tb_pkg::*;

  localparam int unsigned TIMEOUT_CYCLES = 2000;

  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;

  typedef enum int {
    BUS_IDLE,
    BUS_SETUP,
    BUS_ACCESS
  } bus_state_e;

  bus_state_e             state;
  bit                     request;
  longint unsigned        request_cycle;
  bit                     request_write;
  logic            [15:0] request_address;
  logic            [31:0] request_data;
  bit                     dropped;
  bit                     finished;
  logic            [31:0] response_data;
  bit                     response_error;
  int unsigned            waits;

  // Wait states and setup cycle of the last access
  int unsigned            last_waits;
  longint unsigned        last_setup_cycle;
  bit                     checking_waits;
  int unsigned            expected_waits;

  // Access left by the host in a chosen cycle
  longint unsigned        leave_cycle;
  bit                     left;

  // Back-to-back reads of one register, setup cycle and data of each
  bit                     polling;
  logic            [15:0] poll_address;
  longint unsigned        poll_start;
  bit                     poll_access;
  longint unsigned        poll_setup       [$];
  logic            [31:0] poll_data        [$];

  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    state = BUS_IDLE;
    request = 1'b0;
    dropped = 1'b0;
    finished = 1'b0;
    checking_waits = 1'b0;
    expected_waits = 4;
    leave_cycle = '1;
    left = 1'b0;
    polling = 1'b0;
    poll_access = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Bus driver
  // ---------------------------------------------------------------------------

  // Only this block drives the bus, once per edge, because NBAs to one signal
  // from two task calls in one time step were seen to commit out of order.
  // A request is taken at the first edge after the one it was posted at, so
  // the setup phase does not depend on process order within an edge.
  always @(posedge clk) begin
    bit start;
    bit poll;
    start = 1'b0;
    poll  = 1'b0;
    case (state)
      BUS_IDLE: begin
        start = request && request_cycle < cycle;
        poll  = !start && polling && cycle + 1 >= poll_start;
      end
      BUS_SETUP: begin
        if (cycle + 1 == leave_cycle) begin
          psel <= 1'b0;
          penable <= 1'b0;
          left = 1'b1;
          state <= BUS_IDLE;
        end else begin
          penable <= 1'b1;
          waits = 0;
          state <= BUS_ACCESS;
        end
      end
      default: begin
        if (dropped) begin
          psel <= 1'b0;
          penable <= 1'b0;
          state <= BUS_IDLE;
        end else if (pready === 1'b1) begin
          if (poll_access) begin
            poll_setup.push_back(last_setup_cycle);
            poll_data.push_back(prdata);
          end else begin
            response_data = prdata;
            response_error = pslverr;
            last_waits = waits;
            finished = 1'b1;
          end
          start = request && request_cycle < cycle;
          poll  = !start && polling;
          if (!start && !poll) begin
            psel <= 1'b0;
            penable <= 1'b0;
            state <= BUS_IDLE;
          end
        end else if (cycle + 1 == leave_cycle) begin
          psel <= 1'b0;
          penable <= 1'b0;
          left = 1'b1;
          state <= BUS_IDLE;
        end else begin
          waits++;
        end
      end
    endcase

    // Host reset in the cycle the setup phase was due
    if (start && cycle + 1 == leave_cycle) begin
      start   = 1'b0;
      request = 1'b0;
      left    = 1'b1;
    end

    if (start || poll) begin
      psel <= 1'b1;
      penable <= 1'b0;
      pwrite <= start ? request_write : 1'b0;
      paddr <= start ? request_address : poll_address;
      pwdata <= start ? request_data : '0;
      last_setup_cycle = cycle + 1;
      poll_access = poll;
      if (start) request = 1'b0;
      state <= BUS_SETUP;
    end
    dropped = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // One transfer, setup phase in the cycle after the next edge
  // ---------------------------------------------------------------------------

  task automatic access (input bit write, input logic [15:0] address, input logic [31:0] wdata,
                         output logic [31:0] rdata, output bit slverr);
    int unsigned waited;
    request_write = write;
    request_address = address;
    request_data = wdata;
    finished = 1'b0;
    request_cycle = cycle;
    request = 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!finished && waited < TIMEOUT_CYCLES);
    if (!finished) begin
      fail($sformatf("APB %s %04h: no PREADY", write ? "write" : "read", address));
      request = 1'b0;
      dropped = 1'b1;
      @(posedge clk);
    end
    rdata  = response_data;
    slverr = response_error;
    if (checking_waits && last_waits != expected_waits)
      fail($sformatf(
           "APB %s %04h took %0d wait states, expected %0d",
           write ? "write" : "read",
           address,
           last_waits,
           expected_waits
           ));
  endtask

  task automatic write(input logic [15:0] address, input logic [31:0] data);
    logic [31:0] rdata;
    bit          slverr;
    access (1'b1, address, data, rdata, slverr);
    if (slverr) fail($sformatf("APB write %04h = %08h: PSLVERR", address, data));
  endtask

  task automatic read(input logic [15:0] address, output logic [31:0] data);
    bit slverr;
    access (1'b0, address, '0, data, slverr);
    if (slverr) fail($sformatf("APB read %04h: PSLVERR", address));
  endtask

  task automatic read_expect(input logic [15:0] address, input logic [31:0] expected,
                             input string label);
    logic [31:0] data;
    read(address, data);
    if (data !== expected)
      fail($sformatf("%s: read %04h = %08h, expected %08h", label, address, data, expected));
  endtask

  // Start a transfer and give the bus up two cycles into its access phase, as
  // a host does when its own reset hits
  task automatic start_and_drop(input logic [15:0] address, input logic [31:0] wdata);
    request_write = 1'b1;
    request_address = address;
    request_data = wdata;
    finished = 1'b0;
    request_cycle = cycle;
    request = 1'b1;
    @(posedge clk);
    @(posedge clk);
    @(posedge clk);
    dropped = 1'b1;
    @(posedge clk);
  endtask

  // Start a transfer that the host leaves in cycle leave_after of it, counted
  // from its setup cycle (0), when its own reset hits. The caller posts it
  // between edges, so the setup phase falls two cycles after the current one.
  function automatic longint unsigned post_and_leave(input bit is_write, input logic [15:0] address,
                                                     input logic [31:0] wdata,
                                                     input int unsigned leave_after);
    request_write = is_write;
    request_address = address;
    request_data = wdata;
    finished = 1'b0;
    left = 1'b0;
    request_cycle = cycle;
    leave_cycle = cycle + 2 + leave_after;
    request = 1'b1;
    return leave_cycle;
  endfunction

endinterface
