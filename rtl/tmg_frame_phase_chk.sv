module tmg_frame_phase_chk
  import tmg_pkg::*;
#(
    parameter int unsigned STAGE2_W = 1,
    parameter int unsigned STAGE3_W = 1,
    parameter int unsigned STAGE4_W = 1,
    parameter int unsigned STATE_W  = 1
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  host_seq_abort_i,
    input logic [           4:2] stage_clk_en,
    input logic                  state_clk_en,
    input logic [TQ_RELEASE-1:0] front_valid_i,
    input logic [TQ_RELEASE-1:0] alloc_collision_i,
    input logic [TQ_RELEASE-1:0] side_valid_d2,
    input logic [TQ_RELEASE-1:0] side_valid_q2,
    input logic [TQ_RELEASE-1:0] collision_q2,
    input logic [TQ_RELEASE-1:0] side_valid_q3,
    input logic [TQ_RELEASE-1:0] collision_q3,
    input logic [TQ_RELEASE-1:0] commit_frame_op,
    input logic [  STAGE2_W-1:0] stage2_bank,
    input logic [  STAGE3_W-1:0] stage3_bank,
    input logic [  STAGE4_W-1:0] stage4_bank,
    input logic [   STATE_W-1:0] state_bank
);

  tmg_gate_chk #(
      .WIDTH(STAGE2_W)
  ) u_stage2_gate_chk (
      .clk         (clk),
      .rst_n       (rst_n),
      .gate_en_i   (stage_clk_en[2]),
      .bank_write_i((side_valid_d2 != '0) || ((front_valid_i & alloc_collision_i) != '0)),
      .bank_i      (stage2_bank)
  );

  tmg_gate_chk #(
      .WIDTH(STAGE3_W)
  ) u_stage3_gate_chk (
      .clk         (clk),
      .rst_n       (rst_n),
      .gate_en_i   (stage_clk_en[3]),
      .bank_write_i((side_valid_q2 != '0) || (collision_q2 != '0)),
      .bank_i      (stage3_bank)
  );

  tmg_gate_chk #(
      .WIDTH(STAGE4_W)
  ) u_stage4_gate_chk (
      .clk         (clk),
      .rst_n       (rst_n),
      .gate_en_i   (stage_clk_en[4]),
      .bank_write_i((side_valid_q3 != '0) || (collision_q3 != '0)),
      .bank_i      (stage4_bank)
  );

  tmg_gate_chk #(
      .WIDTH(STATE_W)
  ) u_state_gate_chk (
      .clk         (clk),
      .rst_n       (rst_n),
      .gate_en_i   (state_clk_en),
      .bank_write_i(host_seq_abort_i || (commit_frame_op != '0)),
      .bank_i      (state_bank)
  );

  // the reset clears the phase state behind its closed gate
  a_state_reset_clear :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> state_bank == '0);

endmodule

bind tmg_frame_phase tmg_frame_phase_chk #(
    .STAGE2_W($bits(collision_index_q2) + $bits(side_q2) + $bits(small_q2)),
    .STAGE3_W($bits(collision_index_q3) + $bits(side_q3) + $bits(small_q3)),
    .STAGE4_W($bits(
        collision_index_q4
    ) + $bits(
        side_q4
    ) + $bits(
        sum_x_q4
    ) + $bits(
        sum_y_q4
    ) + $bits(
        forward_q4
    )),
    .STATE_W($bits(frame_phase_q))
) u_tmg_frame_phase_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .host_seq_abort_i (host_seq_abort_i),
    .stage_clk_en     (stage_clk_en),
    .state_clk_en     (state_clk_en),
    .front_valid_i    (front_valid_i),
    .alloc_collision_i(alloc_collision_i),
    .side_valid_d2    (side_valid_d2),
    .side_valid_q2    (side_valid_q2),
    .collision_q2     (collision_q2),
    .side_valid_q3    (side_valid_q3),
    .collision_q3     (collision_q3),
    .commit_frame_op  (commit_frame_op),
    .stage2_bank      ({collision_index_q2, side_q2, small_q2}),
    .stage3_bank      ({collision_index_q3, side_q3, small_q3}),
    .stage4_bank      ({collision_index_q4, side_q4, sum_x_q4, sum_y_q4, forward_q4}),
    .state_bank       (frame_phase_q)
);
