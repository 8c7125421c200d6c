// =============================================================================
// hmk_fabric_head_upset.sv
// Double-bit upset in one marked head flit
// =============================================================================

// The bench cannot reach inside the compiled router model, so this module is
// bound into every input buffer. When +head_upset names a packet number, it
// flips two data bits of that packet's head right after the buffer stores it,
// in the RAM word or in the staging register that took it. Only a head whose
// epoch bit reads 0 is hit. The bench sends the packet with the bit set, so
// the copy at the edge port is passed over and the copy stamped with epoch 0
// is hit on the next router.
module hmk_fabric_head_upset
  import hmk_pkg::*;
#(
    parameter int unsigned SLOTS  = INBUF_SLOTS,
    parameter int unsigned ADDR_W = $clog2(SLOTS)
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic       [NUM_VCS-1:0]        arrive,
    input logic       [NUM_VCS-1:0]        to_ram,
    input logic       [ ADDR_W-1:0]        write_slot,
    input flit_word_t                      arrive_word
);

  localparam int unsigned STAGES = 4;
  localparam int unsigned EPOCH_BIT = 32 + 30;
  localparam int unsigned FIRST_BIT = 3;
  localparam int unsigned SECOND_BIT = 50;

  logic        [31:0] marker;
  bit                 enabled;
  bit                 done;
  bit                 in_ram;
  bit                 in_stage;
  int unsigned        stage_vc;
  logic [ADDR_W-1:0]  ram_slot;

  initial begin
    enabled  = $value$plusargs("head_upset=%h", marker);
    done     = 0;
    in_ram   = 0;
    in_stage = 0;
  end

  function automatic bit marked(input flit_word_t word);
    return (word.flit.kind == KIND_HEAD || word.flit.kind == KIND_SINGLE) &&
        word.flit.data[31:0] == marker && !word.flit.data[EPOCH_BIT];
  endfunction

  function automatic flit_word_t upset(input flit_word_t word);
    flit_word_t result;
    result = word;
    result.flit.data[FIRST_BIT]  = !word.flit.data[FIRST_BIT];
    result.flit.data[SECOND_BIT] = !word.flit.data[SECOND_BIT];
    return result;
  endfunction

  // Store seen at the clock edge
  always @(posedge clk) begin
    if (enabled && !done && rst_n && (arrive != '0) && marked(arrive_word)) begin
      for (int v = 0; v < NUM_VCS; v++) if (arrive[v]) stage_vc = v;
      in_ram   = (to_ram != '0);
      in_stage = (to_ram == '0);
      ram_slot = write_slot;
    end
  end

  // Flip in the falling half of the same cycle, before any read of the word
  always @(negedge clk) begin
    if (in_ram) begin
      hmk_inbuf.u_data_ram.g_array.mem[ram_slot] = upset(hmk_inbuf.u_data_ram.g_array.mem[ram_slot]);
      $display("NOTE %m: double upset in the head of packet %08h, RAM slot %0d", marker, ram_slot);
      done   = 1;
      in_ram = 0;
    end
  end

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
    always @(negedge clk) begin
      if (in_stage && stage_vc == v) begin
        for (int i = 0; i < STAGES; i++)
        if (marked(hmk_inbuf.g_vc[v].u_vc.stage_q[i])) begin
          hmk_inbuf.g_vc[v].u_vc.stage_q[i] = upset(hmk_inbuf.g_vc[v].u_vc.stage_q[i]);
          $display("NOTE %m: double upset in the head of packet %08h, VC %0d stage %0d", marker, v,
                   i);
          done = 1;
        end
        in_stage = 0;
      end
    end
  end

endmodule

bind hmk_inbuf hmk_fabric_head_upset #(
    .SLOTS(SLOTS)
) u_fabric_head_upset (
    .clk        (clk),
    .rst_n      (rst_n),
    .arrive     (arrive),
    .to_ram     (to_ram),
    .write_slot (alloc_slot),
    .arrive_word(arrive_word)
);
