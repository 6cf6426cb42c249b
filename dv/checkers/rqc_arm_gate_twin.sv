// Concurrent twins of the gate proof's properties for one arm stage
module rqc_arm_gate_twin #(
    parameter int TONES     = 4,
    parameter int PAYLOAD_W = 51
) (
    input logic                   clk,
    input logic                   core_rst_n,
    input logic                   test_mode,
    input logic                   accept,
    input logic [            7:0] slot_valid_reg,
    input logic [           31:0] slot_waits,
    input logic [           23:0] slot_classes,
    input logic [           23:0] grp_class,
    input logic [    8*TONES-1:0] grp_pass,
    input logic [           15:0] grp_pos,
    input logic [8*PAYLOAD_W-1:0] grp_payload,
    input logic [            3:0] grp_unresolved_count,
    input logic [            3:0] grp_unresolved_qubit,
    input logic                   slots_en,
    input logic                   slots_clk
);

  // Edges of the gated clock, and whether the gate passed the last one
  logic seen_reset;
  logic checking;
  logic pass_before;

  rqc_gated_clock_chk u_edges (
      .clk       (clk),
      .rst_n     (core_rst_n),
      .gclk      (slots_clk),
      .pass      (slots_en | test_mode),
      .seen_reset(seen_reset),
      .passed    (pass_before),
      .checking  (checking)
  );

  // Slot state the gate must see
  logic [7:0] counting;
  logic [7:0] classless;

  always_comb begin
    for (int k = 0; k < 8; k++) begin
      counting[k]  = slot_waits[4*k+:4] != 4'd0;
      classless[k] = slot_classes[3*k+:3] == 3'd0;
    end
  end

  wire [48+8*TONES+8*PAYLOAD_W-1:0] group = {
    grp_class, grp_pass, grp_pos, grp_payload, grp_unresolved_count, grp_unresolved_qubit
  };

  a_slots_load :
  assert property (@(posedge clk) disable iff (!seen_reset) accept |-> slots_en)
  else $error("arm slot load with its gate shut");

  a_slots_group :
  assert property (@(posedge clk) disable iff (!seen_reset)
      grp_class != '0 || grp_pass != '0 || grp_unresolved_count != '0 || grp_unresolved_qubit != '0 |-> slots_en)
  else $error("decided group held with the slot gate shut");

  a_slots_reset :
  assert property (@(posedge clk) disable iff (!seen_reset) !core_rst_n |-> slots_en)
  else $error("arm slot gate shut in reset");

  a_free_still :
  assert property (@(posedge clk) disable iff (!seen_reset || !core_rst_n) (counting & ~slot_valid_reg) == '0)
  else $error("free arm slot still counting");

  a_held_class :
  assert property (@(posedge clk) disable iff (!seen_reset || !core_rst_n) (classless & slot_valid_reg) == '0)
  else $error("held arm slot without a class");

  a_slots_held :
  assert property (@(posedge clk) disable iff (!checking) !pass_before |-> $stable(
      slot_waits
  ) && $stable(
      slot_classes
  ) && $stable(
      group
  ))
  else $error("arm slots changed behind a shut gate");


endmodule

bind rqc_arm_stage rqc_arm_gate_twin #(
    .TONES    (TONES),
    .PAYLOAD_W(PAYLOAD_W)
) u_arm_gate_twin (
    .clk(clk),
    .core_rst_n(core_rst_n),
    .test_mode(test_mode),
    .accept(accept),
    .slot_valid_reg(slot_valid_reg),
    .slot_waits({
      slot_wait_reg[7],
      slot_wait_reg[6],
      slot_wait_reg[5],
      slot_wait_reg[4],
      slot_wait_reg[3],
      slot_wait_reg[2],
      slot_wait_reg[1],
      slot_wait_reg[0]
    }),
    .slot_classes({
      slot_class_reg[7],
      slot_class_reg[6],
      slot_class_reg[5],
      slot_class_reg[4],
      slot_class_reg[3],
      slot_class_reg[2],
      slot_class_reg[1],
      slot_class_reg[0]
    }),
    .grp_class(grp_class),
    .grp_pass(grp_pass),
    .grp_pos(grp_pos),
    .grp_payload(grp_payload),
    .grp_unresolved_count(grp_unresolved_count),
    .grp_unresolved_qubit(grp_unresolved_qubit),
    .slots_en(slots_en),
    .slots_clk(slots_clk)
);
