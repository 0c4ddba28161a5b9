module tmg_frame_tone_chk
  import tmg_pkg::*;
#(
    parameter int unsigned BUF_INDEX_W = 2,
    parameter int unsigned STAGE1_W    = 1,
    parameter int unsigned STAGE2_W    = 1,
    parameter int unsigned STAGE3_W    = 1,
    parameter int unsigned STAGE4_W    = 1,
    parameter int unsigned NOTICE_W    = 1
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic        [            4:1]            stage_clk_en,
    input logic                                     notice_clk_en,
    input logic        [ TQ_RELEASE-1:0][TONES-1:0] tone_mul_valid_d,
    input logic        [ TQ_RELEASE-1:0]            alloc_acquire_i,
    input logic        [ TQ_RELEASE-1:0]            acquire_q2,
    input logic        [ TQ_RELEASE-1:0]            acquire_q3,
    input acq_window_t [ TQ_RELEASE-1:0]            commit_window,
    input logic        [BUF_INDEX_W-1:0]            out_index_i,
    input logic                                     notice_read,
    input logic        [   STAGE1_W-1:0]            stage1_bank,
    input logic        [   STAGE2_W-1:0]            stage2_bank,
    input logic        [   STAGE3_W-1:0]            stage3_bank,
    input logic        [   STAGE4_W-1:0]            stage4_bank,
    input logic        [   NOTICE_W-1:0]            notice_bank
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

endmodule

bind tmg_frame_tone tmg_frame_tone_chk #(
    .BUF_INDEX_W(BUF_INDEX_W),
    .STAGE1_W($bits(tone_freq_q1) + $bits(tone_delta_q1)),
    .STAGE2_W($bits(tone_freq_q2) + $bits(thread_q2) + $bits(acq_q2) + $bits(word_q2)),
    .STAGE3_W($bits(tone_freq_q3) + $bits(thread_q3) + $bits(acq_q3) + $bits(word_q3)),
    .STAGE4_W($bits(
        tone_freq_q4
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
    .NOTICE_W($bits(notice_q) + $bits(walk_thread_q) + $bits(walk_tones_q))
) u_tmg_frame_tone_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .stage_clk_en    (stage_clk_en),
    .notice_clk_en   (notice_clk_en),
    .tone_mul_valid_d(tone_mul_valid_d),
    .alloc_acquire_i (alloc_acquire_i),
    .acquire_q2      (acquire_q2),
    .acquire_q3      (acquire_q3),
    .commit_window   (commit_window),
    .out_index_i     (out_index_i),
    .notice_read     (notice_d.valid),
    .stage1_bank     ({tone_freq_q1, tone_delta_q1}),
    .stage2_bank     ({tone_freq_q2, thread_q2, acq_q2, word_q2}),
    .stage3_bank     ({tone_freq_q3, thread_q3, acq_q3, word_q3}),
    .stage4_bank     ({tone_freq_q4, thread_q4, acq_q4, word_q4, tone_sum_q4, tone_forward_q4}),
    .notice_bank     ({notice_q, walk_thread_q, walk_tones_q})
);
