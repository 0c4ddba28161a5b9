module tmg_frame_phase
  import tmg_pkg::*;
#(
    parameter  bit          READOUT     = 1'b0,
    parameter  int unsigned BUF_INDEX_W = 2,
    localparam int unsigned CHANNELS    = READOUT ? TONES : SLOTS,
    localparam int unsigned NUM_FRAMES  = READOUT ? TONES : FRAMES,
    localparam int unsigned FRAME_IDX_W = $clog2(NUM_FRAMES)
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            host_seq_abort_i,
    input  logic                                            lane_frame_tb_load_i,
    input  logic         [ TQ_RELEASE-1:0]                  front_valid_i,
    input  logic         [ TQ_RELEASE-1:0]                  front_play_i,
    input  logic         [ TQ_RELEASE-1:0]                  front_frame_op_i,
    input  logic         [ TQ_RELEASE-1:0]                  front_set_i,
    input  logic         [ TQ_RELEASE-1:0]                  front_freq_op_i,
    input  logic         [ TQ_RELEASE-1:0]                  front_vz_i,
    input  logic         [ TQ_RELEASE-1:0][FRAME_IDX_W-1:0] front_frame_i,
    input  logic         [ TQ_RELEASE-1:0][   OFFSET_W-1:0] front_offset_i,
    input  logic         [ TQ_RELEASE-1:0][BUF_INDEX_W-1:0] front_index_i,
    input  tq_play_t     [ TQ_RELEASE-1:0]                  front_pulse_i,
    input  logic         [ TQ_RELEASE-1:0][     FREQ_W-1:0] front_freq_new_i,
    input  logic         [ TQ_RELEASE-1:0][    PHASE_W-1:0] front_value_i,
    input  logic         [ TQ_RELEASE-1:0]                  alloc_accept_i,
    input  logic         [ TQ_RELEASE-1:0]                  alloc_collision_i,
    input  logic         [ TQ_RELEASE-1:0][   CHANNELS-1:0] alloc_write_i,
    input  logic         [ TQ_RELEASE-1:0][   CHANNELS-1:0] alloc_position_i,
    input  logic         [ TQ_RELEASE-1:0][    PHASE_W-1:0] mul_phase_product_i,
    output logic         [ TQ_RELEASE-1:0]                  phase_accept_o,
    output logic                                            phase_cut_found_o,
    output logic         [ NUM_FRAMES-1:0][    PHASE_W-1:0] frame_phase_o,
    output logic                                            first_frame_op_o,
    output logic         [FRAME_IDX_W-1:0]                  first_frame_o,
    output logic         [    PHASE_W-1:0]                  first_step_o,
    output logic         [    PHASE_W-1:0]                  first_base_o,
    output logic         [ TQ_RELEASE-1:0]                  commit_valid_o,
    output logic         [ TQ_RELEASE-1:0][   CHANNELS-1:0] commit_write_o,
    output logic         [ TQ_RELEASE-1:0][   CHANNELS-1:0] commit_position_o,
    output logic         [ TQ_RELEASE-1:0][BUF_INDEX_W-1:0] commit_index_o,
    output slot_change_t [ TQ_RELEASE-1:0]                  commit_change_o,
    output logic         [ TQ_RELEASE-1:0]                  commit_collision_o,
    output logic         [ TQ_RELEASE-1:0][BUF_INDEX_W-1:0] commit_collision_index_o
);

  localparam int unsigned PAIR = TQ_RELEASE;

  // phase sums into the word buffer and the phase state, in two halves with the high half
  // formed for both carries of the low half
  localparam int unsigned HALF_W = PHASE_W / 2;

  function automatic logic [PHASE_W-1:0] phase_plus(input logic [PHASE_W-1:0] a,
                                                    input logic [PHASE_W-1:0] b);
    logic [HALF_W:0] low;
    logic [PHASE_W-HALF_W-1:0] high;
    logic [PHASE_W-HALF_W-1:0] high_carried;
    low = {1'b0, a[HALF_W-1:0]} + {1'b0, b[HALF_W-1:0]};
    high = a[PHASE_W-1:HALF_W] + b[PHASE_W-1:HALF_W];
    high_carried = a[PHASE_W-1:HALF_W] + b[PHASE_W-1:HALF_W] + 1'b1;
    return {low[HALF_W] ? high_carried : high, low[HALF_W-1:0]};
  endfunction

  // per entry after allocation, phase still to come
  typedef struct packed {
    logic                   is_play;
    logic                   is_frame_op;
    logic                   is_set;
    logic                   is_freq;
    logic                   is_vz;
    logic [FRAME_IDX_W-1:0] frame;
    logic [OFFSET_W-1:0]    offset;
    logic [BUF_INDEX_W-1:0] word_index;
    tq_play_t               play;
    logic [FREQ_W-1:0]      freq_new;
    logic [PHASE_W-1:0]     value;
    logic [CHANNELS-1:0]    write;
    logic [CHANNELS-1:0]    position;
  } side_t;

  // collisions travel with the phase pipeline to the word of the offending entry
  logic [PAIR-1:0] collision_q2;
  logic [PAIR-1:0] collision_q3;
  logic [PAIR-1:0] collision_q4;
  logic [PAIR-1:0][BUF_INDEX_W-1:0] collision_index_q2;
  logic [PAIR-1:0][BUF_INDEX_W-1:0] collision_index_q3;
  logic [PAIR-1:0][BUF_INDEX_W-1:0] collision_index_q4;

  // phase pipeline
  logic [PAIR-1:0] side_valid_d2;
  side_t [PAIR-1:0] side_d2;
  logic [PAIR-1:0] side_valid_q2;
  side_t [PAIR-1:0] side_q2;
  logic [PAIR-1:0][FREQ_W-1:0] small_d2;
  logic [PAIR-1:0][FREQ_W-1:0] small_q2;
  logic [PAIR-1:0] side_valid_q3;
  side_t [PAIR-1:0] side_q3;
  logic [PAIR-1:0][FREQ_W-1:0] small_q3;
  logic [PAIR-1:0][PHASE_W-1:0] mul_product_q3;
  logic [PAIR-1:0] side_valid_q4;
  side_t [PAIR-1:0] side_q4;
  logic [PAIR-1:0][PHASE_W-1:0] sum_x_d4;
  logic [PAIR-1:0][PHASE_W-1:0] sum_y_d4;
  logic forward_d4;
  logic [PAIR-1:0][PHASE_W-1:0] sum_x_q4;
  logic [PAIR-1:0][PHASE_W-1:0] sum_y_q4;
  logic forward_q4;
  logic [PAIR-1:0][PHASE_W-1:0] term_x;
  logic [PAIR-1:0][PHASE_W-1:0] term_y;

  // commit
  logic [NUM_FRAMES-1:0][PHASE_W-1:0] frame_phase_q;
  logic [PAIR-1:0][PHASE_W-1:0] commit_base;
  logic [PAIR-1:0][PHASE_W-1:0] commit_phase_after;
  logic [PAIR-1:0][PHASE_W-1:0] commit_phase;
  slot_change_t [PAIR-1:0] commit_change;
  logic [PAIR-1:0] commit_frame_op;

  assign mul_product_q3 = mul_phase_product_i;

  // offset product for retunes at the frame's own sample
  always_comb begin
    for (int unsigned k = 0; k < PAIR; k++) begin
      side_d2[k] = '0;
      side_valid_d2[k] = front_valid_i[k] && (front_frame_op_i[k] || alloc_accept_i[k]);
      side_d2[k].is_play = front_play_i[k];
      side_d2[k].is_frame_op = front_frame_op_i[k];
      side_d2[k].is_set = front_set_i[k];
      side_d2[k].is_freq = front_freq_op_i[k];
      side_d2[k].is_vz = front_vz_i[k];
      side_d2[k].frame = front_frame_i[k];
      side_d2[k].offset = front_offset_i[k];
      side_d2[k].word_index = front_index_i[k];
      side_d2[k].play = front_pulse_i[k];
      side_d2[k].freq_new = front_freq_new_i[k];
      side_d2[k].value = front_value_i[k];
      side_d2[k].write = lane_frame_tb_load_i ? '0 : alloc_write_i[k];
      side_d2[k].position = alloc_position_i[k];
      small_d2[k] = '0;
      for (int unsigned bit_index = 0; bit_index < OFFSET_W; bit_index++) begin
        if (front_offset_i[k][bit_index]) begin
          small_d2[k] = small_d2[k] + (front_freq_new_i[k] << bit_index);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_valid_q2 <= '0;
      side_valid_q3 <= '0;
      side_valid_q4 <= '0;
      collision_q2  <= '0;
      collision_q3  <= '0;
      collision_q4  <= '0;
    end else begin
      for (int unsigned k = 0; k < PAIR; k++) begin
        side_valid_q2[k] <= side_valid_d2[k] && !host_seq_abort_i;
        side_valid_q3[k] <= side_valid_q2[k] && !host_seq_abort_i;
        side_valid_q4[k] <= side_valid_q3[k] && !host_seq_abort_i;
        collision_q2[k]  <= front_valid_i[k] && alloc_collision_i[k] && !host_seq_abort_i &&
            !lane_frame_tb_load_i;
        collision_q3[k] <= collision_q2[k] && !host_seq_abort_i && !lane_frame_tb_load_i;
        collision_q4[k] <= collision_q3[k] && !host_seq_abort_i && !lane_frame_tb_load_i;
      end
    end
  end

  // stage clocks
  logic [4:2] stage_clk_en;
  logic [4:2] stage_clk;

  assign stage_clk_en[2] = front_valid_i != '0;
  assign stage_clk_en[3] = (side_valid_q2 != '0) || (collision_q2 != '0);
  assign stage_clk_en[4] = (side_valid_q3 != '0) || (collision_q3 != '0);

  for (genvar stage = 2; stage <= 4; stage++) begin : g_stage_gate
    tmg_clk_gate u_gate_stage (
        .clk    (clk),
        .en     (stage_clk_en[stage]),
        .test_en(1'b0),
        .gclk   (stage_clk[stage])
    );
  end

  always_ff @(posedge stage_clk[2]) begin
    for (int unsigned k = 0; k < PAIR; k++) begin
      if (front_valid_i[k] && alloc_collision_i[k]) begin
        collision_index_q2[k] <= front_index_i[k];
      end
      if (side_valid_d2[k]) begin
        side_q2[k]  <= side_d2[k];
        small_q2[k] <= small_d2[k];
      end
    end
  end

  // a load drops the slot writes of entries released before it, not their frame updates
  always_ff @(posedge stage_clk[3]) begin
    for (int unsigned k = 0; k < PAIR; k++) begin
      if (collision_q2[k]) begin
        collision_index_q3[k] <= collision_index_q2[k];
      end
      if (side_valid_q2[k]) begin
        side_q3[k]  <= side_q2[k];
        small_q3[k] <= small_q2[k];
        if (lane_frame_tb_load_i) begin
          side_q3[k].write <= '0;
        end
      end
    end
  end

  always_ff @(posedge stage_clk[4]) begin
    for (int unsigned k = 0; k < PAIR; k++) begin
      if (collision_q3[k]) begin
        collision_index_q4[k] <= collision_index_q3[k];
      end
      if (side_valid_q3[k]) begin
        side_q4[k] <= side_q3[k];
        if (lane_frame_tb_load_i) begin
          side_q4[k].write <= '0;
        end
        sum_x_q4[k] <= sum_x_d4[k];
        sum_y_q4[k] <= sum_y_d4[k];
      end
    end
    if (side_valid_q3[1]) begin
      forward_q4 <= forward_d4;
    end
  end

  // starts and collisions still in the pipeline, which a load would cut
  always_comb begin
    phase_cut_found_o = 1'b0;
    for (int unsigned k = 0; k < PAIR; k++) begin
      if ((side_valid_q2[k] && !side_q2[k].is_frame_op && side_q2[k].write != '0) ||
          (side_valid_q3[k] && !side_q3[k].is_frame_op && side_q3[k].write != '0) ||
          collision_q2[k] || collision_q3[k]) begin
        phase_cut_found_o = 1'b1;
      end
    end
  end

  // phase terms that do not depend on the stored phase
  always_comb begin
    for (int unsigned k = 0; k < PAIR; k++) begin
      term_x[k] = '0;
      if (side_q3[k].is_freq) begin
        term_x[k] = mul_product_q3[k];
      end else if (side_q3[k].is_vz) begin
        term_x[k] = side_q3[k].value;
      end
      if (side_q3[k].is_play) begin
        term_y[k] = mul_product_q3[k];
      end else if (side_q3[k].is_vz) begin
        term_y[k] = mul_product_q3[k] + side_q3[k].value;
      end else if (side_q3[k].is_freq) begin
        term_y[k] = mul_product_q3[k] - small_q3[k];
      end else begin
        term_y[k] = '0 - small_q3[k];
      end
    end

    forward_d4 = side_valid_q3[0] && side_q3[0].is_frame_op && !side_q3[1].is_set &&
        side_q3[0].frame == side_q3[1].frame;
    sum_x_d4 = term_x;
    sum_y_d4 = term_y;
    if (forward_d4) begin
      sum_x_d4[1] = term_x[0] + term_x[1];
      sum_y_d4[1] = term_x[0] + term_y[1];
    end
  end

  // commit phase state and form the changes
  always_comb begin
    for (int unsigned k = 0; k < PAIR; k++) begin
      if (side_q4[k].is_set) begin
        commit_base[k] = side_q4[k].value;
      end else if (k > 0 && forward_q4) begin
        commit_base[k] = commit_base[0];
      end else begin
        commit_base[k] = frame_phase_q[side_q4[k].frame];
      end
      commit_phase_after[k] = phase_plus(commit_base[k], sum_x_q4[k]);
      commit_phase[k] = phase_plus(commit_base[k], sum_y_q4[k]);

      commit_change[k] = '0;
      commit_change[k].valid = 1'b1;
      commit_change[k].start = side_q4[k].is_play;
      commit_change[k].offset = side_q4[k].offset;
      commit_change[k].phase = commit_phase[k];
      commit_change[k].freq = side_q4[k].freq_new;
      if (side_q4[k].is_play) begin
        commit_change[k].amp = side_q4[k].play.amp;
        commit_change[k].env_row = side_q4[k].play.env_row;
        commit_change[k].interp_m1 = side_q4[k].play.interp_m1;
        commit_change[k].length = side_q4[k].play.length;
      end
    end
  end

  // phase state clock. it opens in reset because a simulation that starts in reset gives the
  // asynchronous clear no edge.
  logic state_clk_en;
  logic state_clk;

  for (genvar k = 0; k < PAIR; k++) begin : g_frame_op
    assign commit_frame_op[k] = side_valid_q4[k] && side_q4[k].is_frame_op;
  end

  assign state_clk_en = !rst_n || host_seq_abort_i || (commit_frame_op != '0);

  tmg_clk_gate u_gate_state (
      .clk    (clk),
      .en     (state_clk_en),
      .test_en(1'b0),
      .gclk   (state_clk)
  );

  always_ff @(posedge state_clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_phase_q <= '0;
    end else if (host_seq_abort_i) begin
      frame_phase_q <= '0;
    end else begin
      for (int unsigned k = 0; k < PAIR; k++) begin
        if (commit_frame_op[k]) begin
          frame_phase_q[side_q4[k].frame] <= commit_phase_after[k];
        end
      end
    end
  end

  // outputs
  assign phase_accept_o = side_valid_d2;
  assign frame_phase_o = frame_phase_q;
  assign first_frame_op_o = side_valid_q3[0] && side_q3[0].is_frame_op;
  assign first_frame_o = side_q3[0].frame;
  assign first_step_o = term_x[0];
  assign first_base_o = commit_base[0];
  assign commit_change_o = commit_change;
  assign commit_collision_o = collision_q4;
  assign commit_collision_index_o = collision_index_q4;

  for (genvar k = 0; k < PAIR; k++) begin : g_commit
    assign commit_valid_o[k] = side_valid_q4[k];
    assign commit_write_o[k] = side_q4[k].write;
    assign commit_position_o[k] = side_q4[k].position;
    assign commit_index_o[k] = side_q4[k].word_index;
  end

endmodule
