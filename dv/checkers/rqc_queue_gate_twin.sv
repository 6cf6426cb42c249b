// Concurrent twins of the gate proof's properties for one event queue
module rqc_queue_gate_twin (
    input logic         clk,
    input logic         core_rst_n,
    input logic         test_mode,
    input logic         s_valid,
    input logic         ram_read,
    input logic         head_load,
    input logic         storage_en,
    input logic         storage_clk,
    input logic [127:0] fetch_entry,
    input logic [127:0] head_entry_reg,
    input logic [ 45:0] now_next,
    input logic [ 15:0] now_high,
    input logic [ 45:0] now_cycle_reg,
    input logic [ 47:0] prev_time_reg,
    input logic         prev_valid_reg,
    input logic         fetch_valid_reg,
    input logic         head_valid_reg
);

  // Edges of the gated clock, and whether the gate passed the last one
  logic seen_reset;
  logic checking;
  logic pass_before;

  rqc_gated_clock_chk u_edges (
      .clk       (clk),
      .rst_n     (core_rst_n),
      .gclk      (storage_clk),
      .pass      (storage_en | test_mode),
      .seen_reset(seen_reset),
      .passed    (pass_before),
      .checking  (checking)
  );

  a_queue_write :
  assert property (@(posedge clk) disable iff (!seen_reset) s_valid |-> storage_en)
  else $error("queue write with its storage gate shut");

  a_queue_read :
  assert property (@(posedge clk) disable iff (!seen_reset) ram_read |-> storage_en)
  else $error("queue RAM read with its storage gate shut");

  a_queue_head :
  assert property (@(posedge clk) disable iff (!seen_reset) head_load |-> storage_en)
  else $error("queue head load with its storage gate shut");

  // The last released time is forgotten once the timebase's bits 47:32 run
  // 2 to 2^15 - 1 ahead of its own
  wire [15:0] prev_age = now_high - prev_time_reg[47:32];

  a_queue_forget :
  assert property (@(posedge clk) disable iff (!seen_reset)
      core_rst_n && prev_valid_reg && prev_age >= 16'd2 && prev_age < 16'h8000 |-> storage_en)
  else $error("queue forgets its last time with its storage gate shut");

  a_queue_reset :
  assert property (@(posedge clk) disable iff (!seen_reset) !core_rst_n |-> storage_en)
  else $error("queue storage gate shut in reset");

  a_queue_held :
  assert property (@(posedge clk) disable iff (!checking) !pass_before |-> $stable(
      fetch_entry
  ) && $stable(
      head_entry_reg
  ) && $stable(
      now_cycle_reg
  ) && $stable(
      prev_time_reg
  ) && $stable(
      prev_valid_reg
  ))
  else $error("queue storage changed behind a shut gate");

  // The time copy behind the gate is current whenever a measure is used
  logic [45:0] now_cycle;

  always_ff @(posedge clk) now_cycle <= now_next;

  a_queue_now :
  assert property (@(posedge clk) disable iff (!seen_reset)
      core_rst_n && (fetch_valid_reg || head_valid_reg) |-> now_cycle_reg == now_cycle)
  else $error("queue measured against a stale time copy");

endmodule

bind rqc_event_queue rqc_queue_gate_twin u_queue_gate_twin (
    .clk            (clk),
    .core_rst_n     (core_rst_n),
    .test_mode      (test_mode),
    .s_valid        (s_valid),
    .ram_read       (ram_read),
    .head_load      (head_load),
    .storage_en     (storage_en),
    .storage_clk    (storage_clk),
    .fetch_entry    (fetch_entry),
    .head_entry_reg (head_entry_reg),
    .now_next       (now_next),
    .now_high       (now_high),
    .now_cycle_reg  (now_cycle_reg),
    .prev_time_reg  (prev_time_reg),
    .prev_valid_reg (prev_valid_reg),
    .fetch_valid_reg(fetch_valid_reg),
    .head_valid_reg (head_valid_reg)
);
