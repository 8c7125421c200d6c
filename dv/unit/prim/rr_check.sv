// =============================================================================
// rr_check.sv
// Round-robin arbiter against a pointer model
// =============================================================================

module rr_check #(
    parameter int unsigned N     = 5,
    parameter int unsigned STEPS = 3000
) (
    input  logic clk,
    input  logic rst_n,
    output logic done,
    output int   errors
);

  localparam int unsigned POINTER_W = (N > 1) ? $clog2(N) : 1;
  localparam int unsigned ROUNDS = 4;

  logic [N-1:0] req;
  logic         advance;
  logic [N-1:0] gnt;

  hmk_rr_arb #(
      .N(N)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (req),
      .advance(advance),
      .gnt    (gnt)
  );

  // ---------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------

  int pointer;

  // First requester at or after the pointer; none at or after it means the
  // lowest requester
  function automatic logic [N-1:0] expected_grant();
    for (int i = pointer; i < N; i++) if (req[i]) return N'(1) << i;
    for (int i = 0; i < N; i++) if (req[i]) return N'(1) << i;
    return '0;
  endfunction

  function automatic void fail(input string what);
    if (errors < 10) $display("ERROR rr N=%0d: %s", N, what);
    errors++;
  endfunction

  task automatic step(input logic [N-1:0] request, input logic move);
    @(negedge clk);
    req     = request;
    advance = move;
    #1;
    if (gnt != expected_grant())
      fail($sformatf("req %b pointer %0d: gnt %b, expected %b", req, pointer, gnt, expected_grant()
           ));
    @(posedge clk);
    if (advance && (|req)) begin
      for (int i = 0; i < N; i++) if (gnt[i]) pointer = (i + 1) % N;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    int grants[N];
    done    = 1'b0;
    errors  = 0;
    req     = '0;
    advance = 1'b0;
    pointer = 0;
    wait (rst_n);

    // Fairness: every requester is served once per N grants
    for (int i = 0; i < N; i++) grants[i] = 0;
    for (int n = 0; n < ROUNDS * N; n++) begin
      step('1, 1'b1);
      for (int i = 0; i < N; i++) grants[i] += int'(gnt[i]);
    end
    for (int i = 0; i < N; i++) begin
      if (grants[i] != ROUNDS)
        fail($sformatf("requester %0d got %0d of %0d", i, grants[i], ROUNDS));
    end

    // Random requests and advances
    for (int n = 0; n < STEPS; n++) begin
      step(N'($urandom), ($urandom % 4) != 0);
    end

    // Any pointer value, including ones past N-1
    u_arb.u_chk.order_check = 1'b0;
    for (int value = 0; value < (1 << POINTER_W); value++) begin
      @(negedge clk);
      force u_arb.pointer_q = POINTER_W'(value);
      pointer = value;
      for (int n = 0; n < 16; n++) begin
        req = N'($urandom);
        #1;
        if (gnt != expected_grant()) fail($sformatf("forced pointer %0d: gnt %b", value, gnt));
        if ((|req) && !$onehot(gnt)) fail("forced pointer: not exactly one grant");
      end
      release u_arb.pointer_q;
      step(N'($urandom), 1'b1);
    end
    done = 1'b1;
  end

endmodule
