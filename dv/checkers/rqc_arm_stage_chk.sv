// Slot, timing and order assertions for one arm stage
`include "rqc_defs.vh"
module rqc_arm_stage_chk #(
    parameter int TONES      = 4,
    parameter int KIND       = 0,
    parameter int QUBIT_BASE = 0
) (
    input logic             clk,
    input logic             core_rst_n,
    input logic             accept,
    input logic [      7:0] free_onehot,
    input logic [      3:0] rel_wait,
    input logic [      7:0] slot_valid_reg,
    input logic [      7:0] leave,
    input logic [      7:0] is_window,
    input logic [      7:0] is_marker,
    input logic [      7:0] is_muted,
    input logic [TONES-1:0] slot_tones_reg[8],
    input logic [     14:0] slot_cond_reg [8],
    input logic [      2:0] rank          [8],
    input logic [    255:0] result_reg,
    input logic [     23:0] grp_class
);

  localparam int SLOTS = 8;
  localparam int KIND_ACQ = 2;

  // Shadow countdown and release order per slot
  int wait_left[SLOTS];
  longint order[SLOTS];
  longint released;

  always @(posedge clk) begin
    if (!core_rst_n) begin
      released <= 0;
      for (int k = 0; k < SLOTS; k++) begin
        wait_left[k] <= 0;
        order[k]     <= 0;
      end
    end else begin
      for (int k = 0; k < SLOTS; k++) begin
        if (slot_valid_reg[k]) begin
          // Never before the entry cycle
          a_leave_when_due :
          assert (!leave[k] || wait_left[k] == 0)
          else $error("arm slot %0d left %0d cycles early", k, wait_left[k]);

          // Tone and flux lanes let every due slot go
          if (KIND != KIND_ACQ && wait_left[k] == 0) begin
            a_due_leaves :
            assert (leave[k])
            else $error("due arm slot %0d held back", k);
          end
        end

        // Leaving slots keep queue order in the group
        for (int j = 0; j < SLOTS; j++) begin
          if (leave[k] && leave[j] && order[j] < order[k]) begin
            a_group_order :
            assert (rank[j] < rank[k])
            else $error("arm slots %0d and %0d leave out of queue order", j, k);
          end
        end

        if (KIND == KIND_ACQ) begin
          for (int j = 0; j < SLOTS; j++) begin
            if (j != k && leave[k] && leave[j] && is_window[k] && is_window[j]) begin
              a_one_window_per_tone :
              assert ((slot_tones_reg[k] & slot_tones_reg[j]) == '0)
              else $error("two windows on one tone in one cycle");
            end
            if (leave[k] && is_marker[k] && slot_valid_reg[j] && order[j] < order[k]) begin
              a_marker_after_older :
              assert (leave[j] && !is_marker[j])
              else $error("marker left ahead of an older event");
            end
          end
        end

        if (slot_valid_reg[k] && wait_left[k] != 0) begin
          wait_left[k] <= wait_left[k] - 1;
        end
      end

      // Slots are taken only when free
      if (accept) begin
        a_free_slot :
        assert ($onehot(free_onehot) && (free_onehot & slot_valid_reg) == '0)
        else $error("arm stage wrote a slot that is taken");
        for (int k = 0; k < SLOTS; k++) begin
          if (free_onehot[k]) begin
            wait_left[k] <= rel_wait;
            order[k]     <= released;
          end
        end
        released <= released + 1;
      end
    end
  end

  // The registered group is packed from index 0
  a_group_packed :
  assert property (@(posedge clk) disable iff (!core_rst_n)
    (grp_class[5:3] == '0 || grp_class[2:0] != '0) && (grp_class[8:6] == '0 || grp_class[5:3] != '0) &&
    (grp_class[11:9] == '0 || grp_class[8:6] != '0) && (grp_class[14:12] == '0 || grp_class[11:9] != '0) &&
    (grp_class[17:15] == '0 || grp_class[14:12] != '0) && (grp_class[20:18] == '0 || grp_class[17:15] != '0) &&
    (grp_class[23:21] == '0 || grp_class[20:18] != '0))
  else $error("leaving group not packed");

  // Every state a leaving condition reads is 0, 1 or 2, never both bits
  function automatic logic state_three(int qubit);
    return result_reg[qubit*16+`RQC_RR_BIT] && result_reg[qubit*16+`RQC_RR_LEAKED];
  endfunction

  logic [SLOTS-1:0] reads_three;

  always_comb begin
    for (int k = 0; k < SLOTS; k++) begin
      reads_three[k] = 1'b0;
      if (leave[k] && slot_cond_reg[k][14] && !is_window[k] && !is_marker[k] && !is_muted[k]) begin
        if (slot_cond_reg[k][13]) begin
          for (int t = 0; t < TONES; t++) begin
            if (slot_tones_reg[k][t] && state_three(QUBIT_BASE + t)) begin
              reads_three[k] = 1'b1;
            end
          end
        end else begin
          reads_three[k] = state_three(int'(slot_cond_reg[k][11:8]));
        end
      end
    end
  end

  a_state_not_three :
  assert property (@(posedge clk) disable iff (!core_rst_n) reads_three == '0)
  else $error("arm slots %b decided on a result register in state 3", $sampled(reads_three));

  // One marker a cycle
  a_one_marker :
  assert property (@(posedge clk) disable iff (!core_rst_n) $countones(leave & is_marker) <= 1)
  else $error("two markers leave in one cycle");

endmodule

bind rqc_arm_stage rqc_arm_stage_chk #(
    .TONES     (TONES),
    .KIND      (KIND),
    .QUBIT_BASE(QUBIT_BASE)
) u_arm_stage_chk (
    .clk           (clk),
    .core_rst_n    (core_rst_n),
    .accept        (accept),
    .free_onehot   (free_onehot),
    .rel_wait      (rel_wait),
    .slot_valid_reg(slot_valid_reg),
    .leave         (leave),
    .is_window     (is_window),
    .is_marker     (is_marker),
    .is_muted      (is_muted),
    .slot_tones_reg(slot_tones_reg),
    .slot_cond_reg (slot_cond_reg),
    .rank          (rank),
    .result_reg    (result_reg),
    .grp_class     (grp_class)
);
