// =============================================================================
// hmk_top_large_upset.sv
// Upset forcing inside the large-build switch core
// =============================================================================

package hmk_top_upset_pkg;

  localparam int unsigned VOTED_GROUPS = 21;
  localparam int unsigned GROUP_ORDER = 21;
  localparam int unsigned GROUP_AGE = 22;
  localparam int unsigned GROUP_POINTER = 23;
  localparam int unsigned GROUP_WORD = 24;
  localparam int unsigned GROUPS = 25;
  localparam int unsigned WORD_PORTS[3] = '{5, 17, 26};

  // One request at a time: the testbench sets the fields and go, and the
  // agent clears go, makes the flip and sets done
  int unsigned group;
  int unsigned hold;
  int unsigned word_slot;
  bit          go;
  bit          done;
  bit          hit;

endpackage

// The testbench cannot name the large switch core through hmk_router,
// because the simulator resolves hierarchical names into the generate
// branch of the small build. The agent is bound into hmk_switch_large and
// names the state from there.
module hmk_top_large_upset_agent (
    input logic clk
);
  import hmk_top_upset_pkg::*;

  // One bit of one copy kept wrong for a number of cycles by flipping it
  // again after each falling edge, since the vote rewrites every copy
  `define HMK_AGENT_HOLD_COPY(path) \
    begin \
      int unsigned copy_index; \
      int unsigned bit_index; \
      copy_index = $urandom % 3; \
      bit_index = $urandom % $bits(path.copy_q[0]); \
      for (int c = 0; c < hold; c++) begin \
        if (c != 0) @(negedge clk); \
        path.copy_q[copy_index][bit_index] = ~path.copy_q[copy_index][bit_index]; \
      end \
    end

  `define HMK_AGENT_FLIP_BIT(path) \
    begin \
      int unsigned bit_index; \
      bit_index = $urandom % $bits(path); \
      path[bit_index] = ~path[bit_index]; \
    end

  // A column register word is flipped only while it is presented to the
  // output queue
  `define HMK_AGENT_FLIP_WORD(port) \
    if (hmk_switch_large.u_xbar.g_output[port].u_column.out_valid) begin \
      `HMK_AGENT_FLIP_BIT(hmk_switch_large.u_xbar.g_output[port].u_column.out_word) \
      hit = 1; \
    end

  always @(negedge clk) begin
    if (go) begin
      int unsigned output_index;
      int unsigned lane_index;
      int unsigned slot_index;
      go  = 0;
      hit = 1;
      case (group)
        0: `HMK_AGENT_HOLD_COPY(hmk_switch_large.g_request[5].u_request)
        1: `HMK_AGENT_HOLD_COPY(hmk_switch_large.g_request[22].u_request)
        2: `HMK_AGENT_HOLD_COPY(hmk_switch_large.g_record[3].u_record)
        3: `HMK_AGENT_HOLD_COPY(hmk_switch_large.g_record[30].u_record)
        4: `HMK_AGENT_HOLD_COPY(hmk_switch_large.g_claim[7].u_claim.u_state)
        5: `HMK_AGENT_HOLD_COPY(hmk_switch_large.g_slots[11].u_slots)
        6: `HMK_AGENT_HOLD_COPY(hmk_switch_large.g_slots[26].u_slots)
        7: `HMK_AGENT_HOLD_COPY(hmk_switch_large.g_vcalloc[4].u_vcalloc.u_state)
        8: `HMK_AGENT_HOLD_COPY(hmk_switch_large.g_vcalloc[19].u_vcalloc.u_grantable)
        9: `HMK_AGENT_HOLD_COPY(hmk_switch_large.u_launch)
        10: `HMK_AGENT_HOLD_COPY(hmk_switch_large.u_xbar.g_row[1].g_column[2].u_subswitch.u_bus)
        11:
        `HMK_AGENT_HOLD_COPY(hmk_switch_large.u_xbar.g_row[0].g_column[1].u_subswitch.g_buffer[3].u_state)
        12:
        `HMK_AGENT_HOLD_COPY(hmk_switch_large.u_xbar.g_row[3].g_column[3].u_subswitch.u_transfer)
        13: `HMK_AGENT_HOLD_COPY(hmk_switch_large.u_xbar.g_row[2].g_column[0].u_subswitch.u_hold)
        14: `HMK_AGENT_HOLD_COPY(hmk_switch_large.u_xbar.g_row[1].g_column[1].u_subswitch.u_out)
        15:
        `HMK_AGENT_HOLD_COPY(hmk_switch_large.u_xbar.g_row[2].g_column[3].u_subswitch.u_slot_free)
        16: `HMK_AGENT_HOLD_COPY(hmk_switch_large.u_xbar.g_row[0].g_column[2].u_subswitch.u_report)
        17: `HMK_AGENT_HOLD_COPY(hmk_switch_large.u_xbar.g_output[9].u_assign.u_state)
        18: `HMK_AGENT_HOLD_COPY(hmk_switch_large.u_xbar.g_output[27].u_assign.u_wire)
        19: `HMK_AGENT_HOLD_COPY(hmk_switch_large.u_xbar.g_output[14].u_column.u_valid)
        20: `HMK_AGENT_HOLD_COPY(hmk_switch_large.u_xbar.g_output[6].u_column.u_paid)

        // The reference order of a forced age arbiter no longer holds
        GROUP_ORDER: begin
          if ($urandom % 2 == 0) begin
            hmk_switch_large.g_input[12].u_age.u_chk.order_check = 0;
            `HMK_AGENT_FLIP_BIT(hmk_switch_large.g_input[12].u_age.older_q)
          end else begin
            `HMK_AGENT_FLIP_BIT(hmk_switch_large.u_xbar.g_row[1].g_column[0].u_subswitch.older_q)
          end
        end

        GROUP_AGE: begin
          output_index = $urandom % 8;
          lane_index = $urandom % 2;
          slot_index = $urandom % 3;
          `HMK_AGENT_FLIP_BIT(hmk_switch_large.u_xbar.g_row[3].g_column[1].u_subswitch.out_age_q[
                              output_index][lane_index][slot_index])
        end

        GROUP_POINTER: `HMK_AGENT_FLIP_BIT(hmk_switch_large.u_xbar.g_output[18].u_column.pointer_q)

        default: begin
          hit = 0;
          case (word_slot)
            0: `HMK_AGENT_FLIP_WORD(5)
            1: `HMK_AGENT_FLIP_WORD(17)
            default: `HMK_AGENT_FLIP_WORD(26)
          endcase
        end
      endcase
      done = 1;
    end
  end

  `undef HMK_AGENT_HOLD_COPY
  `undef HMK_AGENT_FLIP_BIT
  `undef HMK_AGENT_FLIP_WORD

endmodule

bind hmk_switch_large hmk_top_large_upset_agent u_upset_agent (.clk(clk));
