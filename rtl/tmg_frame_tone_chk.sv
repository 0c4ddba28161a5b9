module tmg_frame_tone_chk
  import tmg_pkg::*;
#(
    parameter int unsigned BUF_INDEX_W = 2,
    parameter int unsigned STAGE1_W    = 1,
    parameter int unsigned STAGE2_W    = 1,
    parameter int unsigned STAGE3_W    = 1,
    parameter int unsigned STAGE4_W    = 1,
    parameter int unsigned NOTICE_W    = 1,
    parameter int unsigned BASE_W      = 1
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic        [            4:1]              stage_clk_en,
    input logic                                       notice_clk_en,
    input logic        [ TQ_RELEASE-1:0][  TONES-1:0] tone_mul_valid_d,
    input logic        [ TQ_RELEASE-1:0]              alloc_acquire_i,
    input logic        [ TQ_RELEASE-1:0]              acquire_q2,
    input logic        [ TQ_RELEASE-1:0]              acquire_q3,
    input acq_window_t [ TQ_RELEASE-1:0]              commit_window,
    input logic        [BUF_INDEX_W-1:0]              out_index_i,
    input logic                                       notice_read,
    input logic        [   STAGE1_W-1:0]              stage1_bank,
    input logic        [   STAGE2_W-1:0]              stage2_bank,
    input logic        [   STAGE3_W-1:0]              stage3_bank,
    input logic        [   STAGE4_W-1:0]              stage4_bank,
    input logic        [   NOTICE_W-1:0]              notice_bank,
    input logic                                       host_seq_abort_i,
    input logic                                       lane_frame_tb_load_i,
    input logic                                       base_clk_en,
    input logic                                       base_phase_clk_en,
    input logic        [      TONES-1:0]              base_load,
    input logic                                       step0_load,
    input logic        [      TONES-1:0]              base_phase_load,
    input logic        [ TQ_RELEASE-1:0]              first_op_d,
    input logic        [ TQ_RELEASE-1:0][ TONE_W-1:0] front_tone_i,
    input logic        [ TQ_RELEASE-1:0]              first_op_q4,
    input logic        [ TQ_RELEASE-1:0][ TONE_W-1:0] first_op_tone_q4,
    input logic        [      TONES-1:0][ FREQ_W-1:0] frame_freq_i,
    input logic        [      TONES-1:0][PHASE_W-1:0] frame_tref_i,
    input logic        [      TONES-1:0][PHASE_W-1:0] frame_phase_i,
    input logic        [      TONES-1:0]              base_valid_q,
    input logic        [      TONES-1:0][ FREQ_W-1:0] base_freq_q,
    input logic        [      TONES-1:0][PHASE_W-1:0] base_tref_q,
    input logic        [      TONES-1:0][PHASE_W-1:0] base_phase_q,
    input logic        [     BASE_W-1:0]              base_bank
);

  logic notice_write;

  // a window committed for a later word, or a notice taken by the walk
  always_comb begin
    notice_write = notice_read;
    for (int unsigned k = 0; k < TQ_RELEASE; k++) begin
      notice_write = notice_write || (commit_window[k].valid &&
          commit_window[k].start_word[WORD_SHIFT+:BUF_INDEX_W] != out_index_i);
    end
  end

  tmg_gate_chk #(
      .WIDTH(STAGE1_W)
  ) u_stage1_gate_chk (
      .clk         (clk),
      .rst_n       (rst_n),
      .gate_en_i   (stage_clk_en[1]),
      .bank_write_i(tone_mul_valid_d != '0),
      .bank_i      (stage1_bank)
  );

  tmg_gate_chk #(
      .WIDTH(STAGE2_W)
  ) u_stage2_gate_chk (
      .clk         (clk),
      .rst_n       (rst_n),
      .gate_en_i   (stage_clk_en[2]),
      .bank_write_i(alloc_acquire_i != '0),
      .bank_i      (stage2_bank)
  );

  tmg_gate_chk #(
      .WIDTH(STAGE3_W)
  ) u_stage3_gate_chk (
      .clk         (clk),
      .rst_n       (rst_n),
      .gate_en_i   (stage_clk_en[3]),
      .bank_write_i(acquire_q2 != '0),
      .bank_i      (stage3_bank)
  );

  tmg_gate_chk #(
      .WIDTH(STAGE4_W)
  ) u_stage4_gate_chk (
      .clk         (clk),
      .rst_n       (rst_n),
      .gate_en_i   (stage_clk_en[4]),
      .bank_write_i(acquire_q3 != '0),
      .bank_i      (stage4_bank)
  );

  tmg_gate_chk #(
      .WIDTH(NOTICE_W)
  ) u_notice_gate_chk (
      .clk         (clk),
      .rst_n       (rst_n),
      .gate_en_i   (notice_clk_en),
      .bank_write_i(notice_write),
      .bank_i      (notice_bank)
  );

  // saved frequency, reference time and word of each tone
  tmg_gate_chk #(
      .WIDTH(BASE_W)
  ) u_base_gate_chk (
      .clk         (clk),
      .rst_n       (rst_n),
      .gate_en_i   (base_clk_en),
      .bank_write_i(base_load != '0),
      .bank_i      (base_bank)
  );

  // saved phase, and the step of a pair's first entry that it may need
  tmg_gate_chk #(
      .WIDTH($bits(base_phase_q) + PHASE_W)
  ) u_base_phase_gate_chk (
      .clk         (clk),
      .rst_n       (rst_n),
      .gate_en_i   (base_phase_clk_en),
      .bank_write_i(step0_load || (base_phase_load != '0)),
      .bank_i      ({base_phase_q, tmg_frame_tone.step0_q4})
  );

  // The state saved for a tone is its frame state before its first operation of the word. For
  // the first entry of a pair that is the state of the cycle, and its phase is the phase state
  // at the operation's commit. The antecedent leaves out an abort cycle, because the abort
  // clears the state at its edge and disable iff reads the abort only after that edge.
  for (genvar j = 0; j < TONES; j++) begin : g_tone
    a_base_state :
    assert property (@(posedge clk) disable iff (!rst_n || host_seq_abort_i)
        !host_seq_abort_i && first_op_d[0] && front_tone_i[0] == TONE_W'(j) &&
        !(first_op_d[1] && front_tone_i[1] == TONE_W'(j))
        |=> base_valid_q[j] && base_freq_q[j] == $past(
        frame_freq_i[j]
    ) && base_tref_q[j] == $past(
        frame_tref_i[j]
    ));

    a_base_phase :
    assert property (@(posedge clk) disable iff (!rst_n)
        first_op_q4[0] && first_op_tone_q4[0] == TONE_W'(j) &&
        !(first_op_q4[1] && first_op_tone_q4[1] == TONE_W'(j))
        |=> base_phase_q[j] == $past(
        frame_phase_i[j]
    ));

    // a load forgets every saved state
    a_base_load :
    assert property (@(posedge clk) disable iff (!rst_n) lane_frame_tb_load_i |=> !base_valid_q[j]);
  end

endmodule

bind tmg_frame_tone tmg_frame_tone_chk #(
    .BUF_INDEX_W(BUF_INDEX_W),
    .STAGE1_W($bits(tone_freq_q1) + $bits(tone_delta_q1) + $bits(use_base_q1)),
    .STAGE2_W($bits(
        tone_freq_q2
    ) + $bits(
        use_base_q2
    ) + $bits(
        thread_q2
    ) + $bits(
        acq_q2
    ) + $bits(
        word_q2
    )),
    .STAGE3_W($bits(
        tone_freq_q3
    ) + $bits(
        use_base_q3
    ) + $bits(
        thread_q3
    ) + $bits(
        acq_q3
    ) + $bits(
        word_q3
    )),
    .STAGE4_W($bits(
        tone_freq_q4
    ) + $bits(
        use_base_q4
    ) + $bits(
        thread_q4
    ) + $bits(
        acq_q4
    ) + $bits(
        word_q4
    ) + $bits(
        tone_sum_q4
    ) + $bits(
        tone_forward_q4
    )),
    .NOTICE_W($bits(notice_q) + $bits(walk_thread_q) + $bits(walk_tones_q)),
    .BASE_W($bits(base_word_q) + $bits(base_freq_q) + $bits(base_tref_q))
) u_tmg_frame_tone_chk (
    .clk(clk),
    .rst_n(rst_n),
    .stage_clk_en(stage_clk_en),
    .notice_clk_en(notice_clk_en),
    .tone_mul_valid_d(tone_mul_valid_d),
    .alloc_acquire_i(alloc_acquire_i),
    .acquire_q2(acquire_q2),
    .acquire_q3(acquire_q3),
    .commit_window(commit_window),
    .out_index_i(out_index_i),
    .notice_read(notice_d.valid),
    .stage1_bank({tone_freq_q1, tone_delta_q1, use_base_q1}),
    .stage2_bank({tone_freq_q2, use_base_q2, thread_q2, acq_q2, word_q2}),
    .stage3_bank({tone_freq_q3, use_base_q3, thread_q3, acq_q3, word_q3}),
    .stage4_bank({
      tone_freq_q4, use_base_q4, thread_q4, acq_q4, word_q4, tone_sum_q4, tone_forward_q4
    }),
    .notice_bank({notice_q, walk_thread_q, walk_tones_q}),
    .host_seq_abort_i(host_seq_abort_i),
    .lane_frame_tb_load_i(lane_frame_tb_load_i),
    .base_clk_en(base_clk_en),
    .base_phase_clk_en(base_phase_clk_en),
    .base_load(base_load),
    .step0_load(step0_load),
    .base_phase_load(base_phase_load),
    .first_op_d(first_op_d),
    .front_tone_i(front_tone_i),
    .first_op_q4(first_op_q[4]),
    .first_op_tone_q4(first_op_tone_q[4]),
    .frame_freq_i(frame_freq_i),
    .frame_tref_i(frame_tref_i),
    .frame_phase_i(frame_phase_i),
    .base_valid_q(base_valid_q),
    .base_freq_q(base_freq_q),
    .base_tref_q(base_tref_q),
    .base_phase_q(base_phase_q),
    .base_bank({base_word_q, base_freq_q, base_tref_q})
);
