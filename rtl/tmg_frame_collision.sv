module tmg_frame_collision
  import tmg_pkg::*;
#(
    parameter int unsigned BUF_INDEX_W = 2
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    host_seq_abort_i,
    input  logic                                    lane_frame_tb_load_i,
    input  logic [ BUF_INDEX_W-1:0]                 out_index_i,
    input  logic [  TQ_RELEASE-1:0]                 commit_collision_i,
    input  logic [  TQ_RELEASE-1:0][BUF_INDEX_W-1:0] commit_collision_index_i,
    output logic                                    frame_collision_o,
    output logic                                    collision_later_o
);

  localparam int unsigned PAIR = TQ_RELEASE;
  localparam int unsigned DEPTH = 1 << BUF_INDEX_W;

  // collisions waiting for their word, by buffer index
  logic [DEPTH-1:0] pending_q;
  logic collision_now;

  always_comb begin
    collision_now     = pending_q[out_index_i];
    collision_later_o = 1'b0;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      if (BUF_INDEX_W'(i) != out_index_i && pending_q[i]) begin
        collision_later_o = 1'b1;
      end
    end
    for (int unsigned k = 0; k < PAIR; k++) begin
      if (commit_collision_i[k] && commit_collision_index_i[k] == out_index_i) begin
        collision_now = 1'b1;
      end
      if (commit_collision_i[k] && commit_collision_index_i[k] != out_index_i) begin
        collision_later_o = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q         <= '0;
      frame_collision_o <= 1'b0;
    end else if (host_seq_abort_i) begin
      pending_q         <= '0;
      frame_collision_o <= 1'b0;
    end else begin
      frame_collision_o <= collision_now;
      if (lane_frame_tb_load_i) begin
        pending_q <= '0;
      end else begin
        for (int unsigned i = 0; i < DEPTH; i++) begin
          if (BUF_INDEX_W'(i) == out_index_i) begin
            pending_q[i] <= 1'b0;
          end
        end
        for (int unsigned k = 0; k < PAIR; k++) begin
          if (commit_collision_i[k] && commit_collision_index_i[k] != out_index_i) begin
            pending_q[commit_collision_index_i[k]] <= 1'b1;
          end
        end
      end
    end
  end

endmodule
