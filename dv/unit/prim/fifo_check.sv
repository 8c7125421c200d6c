// =============================================================================
// fifo_check.sv
// Random push and pop against a queue model
// =============================================================================

module fifo_check #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4,
    parameter int unsigned STEPS = 4000
) (
    input  logic clk,
    input  logic rst_n,
    output logic done,
    output int   errors
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic               push;
  logic [  WIDTH-1:0] wdata;
  logic               pop;
  logic [  WIDTH-1:0] rdata;
  logic               full;
  logic               empty;
  logic [COUNT_W-1:0] count;

  hmk_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk  (clk),
      .rst_n(rst_n),
      .push (push),
      .wdata(wdata),
      .pop  (pop),
      .rdata(rdata),
      .full (full),
      .empty(empty),
      .count(count)
  );

  logic [WIDTH-1:0] model[$];

  function automatic void fail(input string what);
    if (errors < 10) $display("ERROR fifo %0dx%0d: %s", WIDTH, DEPTH, what);
    errors++;
  endfunction

  initial begin
    int push_percent;
    int pop_percent;
    done   = 1'b0;
    errors = 0;
    push   = 1'b0;
    pop    = 1'b0;
    wdata  = '0;
    wait (rst_n);
    for (int n = 0; n < STEPS; n++) begin
      @(negedge clk);

      // Status against the model
      if (count != COUNT_W'(model.size()))
        fail($sformatf("count %0d, model %0d", count, model.size()));
      if (full != (model.size() == DEPTH)) fail("full wrong");
      if (empty != (model.size() == 0)) fail("empty wrong");
      if (model.size() != 0 && rdata != model[0])
        fail($sformatf("rdata %h, model %h", rdata, model[0]));

      // Phases that fill, drain and hover
      case ((n / 200) % 3)
        0: begin
          push_percent = 80;
          pop_percent  = 30;
        end
        1: begin
          push_percent = 30;
          pop_percent  = 80;
        end
        default: begin
          push_percent = 50;
          pop_percent  = 50;
        end
      endcase
      pop   = (model.size() != 0) && (($urandom % 100) < pop_percent);
      push  = (model.size() < DEPTH || pop) && (($urandom % 100) < push_percent);
      wdata = WIDTH'($urandom);

      @(posedge clk);
      if (pop) void'(model.pop_front());
      if (push) model.push_back(wdata);
    end
    done = 1'b1;
  end

endmodule
