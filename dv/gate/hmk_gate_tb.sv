// =============================================================================
// hmk_gate_tb.sv
// Generic netlist of the 8-port router started from X
// =============================================================================

// Icarus runs this bench on the Yosys netlist, in which every flop starts
// unknown. Nothing here gives the router an initial value.
module hmk_gate_tb;

  localparam int NUM_PORTS = 8;
  localparam int LINK_W = 80;
  localparam int RESET_CYCLES = 200;
  localparam int KNOWN_BOUND = 200;
  localparam int RUN_CYCLES = 5000;
  localparam int APB_WAIT_LIMIT = 64;
  localparam logic [15:0] ID_ADDRESS = 16'h0000;
  localparam logic [15:0] BUILD_ADDRESS = 16'h0008;
  localparam logic [15:0] PORT_BASE = 16'h1000;
  localparam logic [15:0] PORT_STRIDE = 16'h0080;
  localparam logic [15:0] PORT_STATUS = 16'h0004;
  localparam logic [31:0] ID_VALUE = 32'h484D_4B52;
  localparam logic [31:0] BUILD_VALUE = 32'h0100_1408;
  localparam int LINK_UP_BIT = 1;

  logic                             clk;
  logic                             rst_core_n;
  logic                             rst_apb_n;
  logic  [           NUM_PORTS-1:1] link_rx_valid;
  logic  [(NUM_PORTS-1)*LINK_W-1:0] link_rx_word;
  logic  [           NUM_PORTS-1:1] link_tx_valid;
  logic  [(NUM_PORTS-1)*LINK_W-1:0] link_tx_word;
  logic                             psel;
  logic                             penable;
  logic                             pwrite;
  logic  [                    15:0] paddr;
  logic  [                    31:0] pwdata;
  logic  [                    31:0] prdata;
  logic                             pready;
  logic                             pslverr;
  logic                             irq;

  string                            first_error = "";
  int                               errors = 0;
  int                               cycle = 0;
  int                               known_at = -1;
  bit                               watching = 1'b0;

  hmk_router u_dut (
      .clk          (clk),
      .rst_core_n   (rst_core_n),
      .rst_apb_n    (rst_apb_n),
      .link_rx_valid(link_rx_valid),
      .link_rx_word (link_rx_word),
      .link_tx_valid(link_tx_valid),
      .link_tx_word (link_tx_word),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .irq          (irq)
  );

  // Every link transmits to its own receive, so each one trains with itself
  assign link_rx_valid = link_tx_valid;
  assign link_rx_word  = link_tx_word;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      if (first_error == "") first_error = what;
      $display("ERROR at cycle %0d: %s", cycle, what);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Known outputs
  // ---------------------------------------------------------------------------

  function automatic bit outputs_known();
    return ^{link_tx_valid, link_tx_word, prdata, pready, pslverr, irq} !== 1'bx;
  endfunction

  // Outputs are sampled at the falling edge, counted in cycles from the
  // release of both reset pins
  always @(negedge clk) begin
    if (watching) begin
      cycle++;
      if (known_at < 0) begin
        if (outputs_known()) begin
          known_at = cycle;
          $display("outputs known %0d cycles after release", cycle);
        end else if (cycle == KNOWN_BOUND) begin
          check(1'b0, $sformatf(
                "outputs unknown %0d cycles after release: tx_valid %b irq %b pready %b pslverr %b",
                KNOWN_BOUND,
                link_tx_valid,
                irq,
                pready,
                pslverr
                ));
        end
      end else if (!outputs_known()) begin
        check(1'b0, "an output became unknown again");
      end
    end
  end

  // ---------------------------------------------------------------------------
  // APB host
  // ---------------------------------------------------------------------------

  task automatic apb_read(input logic [15:0] address, output logic [31:0] data, output logic error);
    int waited;
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = address;
    @(negedge clk);
    penable = 1'b1;
    waited  = 0;
    @(posedge clk);
    while (pready !== 1'b1 && waited < APB_WAIT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    check(pready === 1'b1, $sformatf("APB read of 0x%h not completed", address));
    data  = prdata;
    error = pslverr;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic expect_read(input logic [15:0] address, input logic [31:0] value,
                             input string name);
    logic [31:0] data;
    logic        error;
    apb_read(address, data, error);
    check(error === 1'b0 && data === value, $sformatf(
          "%s read 0x%h error %b, expected 0x%h", name, data, error, value));
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  initial begin
    logic [31:0] status;
    logic        error;
    rst_core_n = 1'b0;
    rst_apb_n  = 1'b0;
    psel       = 1'b0;
    penable    = 1'b0;
    pwrite     = 1'b0;
    paddr      = '0;
    pwdata     = '0;

    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    rst_core_n = 1'b1;
    rst_apb_n  = 1'b1;
    watching   = 1'b1;

    // A read presented as the resets end
    expect_read(ID_ADDRESS, ID_VALUE, "ID");
    expect_read(BUILD_ADDRESS, BUILD_VALUE, "BUILD");

    wait (cycle >= RUN_CYCLES);
    for (int port = 1; port < NUM_PORTS; port++) begin
      apb_read(PORT_BASE + PORT_STRIDE * 16'(port) + PORT_STATUS, status, error);
      check(error === 1'b0 && status[LINK_UP_BIT] === 1'b1, $sformatf(
            "port %0d status 0x%h error %b, link not up", port, status, error));
    end

    check(known_at >= 0, "outputs never known");
    if (errors == 0) begin
      $display("FIGURE gate outputs known %0d cycles after release, known for %0d cycles",
               known_at, cycle - known_at);
      $display("TEST PASSED gate");
      $finish;
    end else begin
      $display("TEST FAILED gate: %0d errors, first: %s", errors, first_error);
      $fatal(1);
    end
  end

endmodule
