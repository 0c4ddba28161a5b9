module tmg_ro_chk
  import tmg_pkg::*;
#(
    parameter int unsigned RESULT_CYCLES = 12,
    parameter int unsigned CTRL_STAGES   = LANE_CMD_LEAD + RESULT_CYCLES - 1,
    parameter int unsigned ENCODE_STAGES = 2,
    parameter int unsigned WORD_FIRST    = ENCODE_STAGES + NCO_LAT,
    parameter int unsigned WORD_LAST     = LANE_CMD_LEAD + 5,
    parameter int unsigned RESULT_FIRST  = LANE_CMD_LEAD + 6,
    parameter int unsigned NCO_DELAY     = LANE_CMD_LEAD - ENCODE_STAGES - NCO_LAT + 1,
    parameter int unsigned TONE_WORDS    = 3
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  host_seq_abort_i,
    input logic       [   TIME_W-1:0]            host_timebase_i,
    input logic                                  tb_load,
    input logic       [CTRL_STAGES:0][TONES-1:0] word_tones,
    input logic       [CTRL_STAGES:0][TONES-1:0] last_tones,
    input logic       [CTRL_STAGES:0]            ctrl_valid,
    input slot_word_t [TONES*TONE_WORDS-1:0]     frame_word,
    input logic       [    TONES-1:0]            nco_gate_q,
    input logic       [    TONES-1:0]            word_gate_q,
    input logic       [    TONES-1:0]            result_gate_q,
    input logic                                  adc_gate_q,
    input logic                                  window_notice,
    input logic                                  window_active_q,
    input logic                                  host_request,
    input logic                                  host_ready,
    input logic                                  host_error,
    input logic       [AXI_DATA_W-1:0]           host_rdata,
    input logic                                  host_read_q,
    input ro_result_t [    TONES-1:0]            ro_fb_result_o
);

  int failures = 0;

  // data registers behind each gate: a tone's nco, its word stages with the nco output delay, its
  // result stages with the result register, and the word control
  localparam int unsigned NCO_TABLE_W = NCO_W - 1;
  localparam int unsigned NCO_FINE_W = 16;
  localparam int unsigned NCO_ANGLE_W = 2 + 9 + NCO_FINE_W;
  localparam int unsigned NCO_CORRECTION_W = NCO_W - 8;
  localparam int unsigned NCO_SAMPLE_W = NCO_ANGLE_W + 3 * 2 + 4 * NCO_TABLE_W + NCO_FINE_W +
      2 * NCO_CORRECTION_W + 2 + 2 * (NCO_W + 1) + 2 * NCO_W;
  localparam int unsigned ENCODE_CHANGE_W = OFFSET_W + PHASE_W + FREQ_W;
  localparam int unsigned ENCODE_W = 4 * ENCODE_CHANGE_W + 2 + ADC_SAMPLES * NCO_ANGLE_W + 2 +
      PHASE_W + FREQ_W;
  localparam int unsigned NCO_BANK_W = ENCODE_W + PHASE_W + FREQ_W + ADC_SAMPLES * NCO_SAMPLE_W;
  localparam int unsigned NCO_WORD_W = ADC_SAMPLES * NCO_W;
  localparam int unsigned WEIGHTED_W = DEMOD_W + WEIGHT_W;
  localparam int unsigned WORD_BANK_W = 2 * NCO_DELAY * NCO_WORD_W +
      2 * ADC_SAMPLES * (ADC_W + NCO_W) + 2 * DEMOD_W + 2 * WEIGHT_W + 4 * WEIGHTED_W +
      2 * (WEIGHTED_W + 1) + 2 * ACC_W + 2;
  localparam int unsigned HALF_W = RESULT_IQ_W / 2;
  localparam int unsigned RESULT_BANK_W = 2 * ACC_W + 8 * RESULT_IQ_W + 2 * DISC_COEF_W +
      2 * REG_W + 2 * (DISC_COEF_W + HALF_W) + 2 * (DISC_COEF_W + HALF_W + 1) + 2 * (REG_W + 2) +
      1 + 1 + 1 + THREAD_W + 2 * RESULT_IQ_W;
  localparam int unsigned CTRL_W = 3 + TONES + THREAD_W + 1 + WEIGHT_ROW_W;
  localparam int unsigned CTRL_BANK_W = WEIGHT_ROW_W + TONES + THREAD_W + 1 + TIME_W +
      CTRL_STAGES * CTRL_W + TIME_W;

  localparam logic [TIME_W-1:0] RESULT_AGE = TIME_W'(RESULT_CYCLES << WORD_SHIFT);

  // cycles since the last timebase load, saturating. the count starts at zero, as after a load,
  // so it holds the time check off at start and needs no reset
  /* verilator lint_off PROCASSINIT */
  int load_age = 0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) begin
    if (tb_load) begin
      load_age <= 0;
    end else if (load_age <= RESULT_CYCLES + LANE_CMD_LEAD) begin
      load_age <= load_age + 1;
    end
  end

  // result exactly twelve cycles after the last adc word
  for (genvar k = 0; k < TONES; k++) begin : g_tone
    assert property (@(posedge clk) disable iff (!rst_n || host_seq_abort_i)
        !host_seq_abort_i && last_tones[LANE_CMD_LEAD][k] |-> ##RESULT_CYCLES ro_fb_result_o[k].valid)
    else begin
      $error("tone %0d result missing twelve cycles after its last word", k);
      failures++;
    end

    // a long $past is cheap here, the pipeline is one bit per tone
    /* verilator lint_off TICKCOUNT */
    assert property (@(posedge clk) disable iff (!rst_n) ro_fb_result_o[k].valid |-> $past(
        last_tones[LANE_CMD_LEAD][k], RESULT_CYCLES
    ))
    else begin
      $error("tone %0d result without a window end", k);
      failures++;
    end
    /* verilator lint_on TICKCOUNT */

    // a load leaves the adc words of its next eight cycles in the old count, so a result's time
    // follows the timebase only when no load came in the command lead before its last word
    assert property (@(posedge clk) disable iff (!rst_n)
        ro_fb_result_o[k].valid && (load_age > RESULT_CYCLES + LANE_CMD_LEAD) |->
        ro_fb_result_o[k].time_stamp == host_timebase_i - RESULT_AGE)
    else begin
      $error("tone %0d result time is not the last word", k);
      failures++;
    end
  end

  // Every ADC sample phase that a tone's NCO takes is the phase that the tone's changes of the
  // word give it, in the bits that the NCO reads: the last class at or before the sample, else
  // the segment that runs on from the word before. The NCO takes a word three cycles after the
  // frame sends it.
  localparam int unsigned ANGLE_LSB = PHASE_W - NCO_ANGLE_W;
  localparam int unsigned NCO_TAKE = 3;
  localparam int unsigned CLASSES = ADC_SAMPLES + 1;

  for (genvar k = 0; k < TONES; k++) begin : g_phase
    logic [PHASE_W-1:0] run_phase_q;
    logic [FREQ_W-1:0] run_freq_q;
    logic [PHASE_W-1:0] end_phase;
    logic [FREQ_W-1:0] end_freq;
    logic [ADC_SAMPLES-1:0][NCO_ANGLE_W-1:0] angle;
    logic [NCO_TAKE:1] angle_valid_q;
    logic [NCO_TAKE:1][ADC_SAMPLES-1:0][NCO_ANGLE_W-1:0] angle_q;

    always_comb begin
      end_phase = run_phase_q;
      end_freq  = run_freq_q;
      for (int unsigned c = 0; c < CLASSES; c++) begin
        if (frame_word[k*TONE_WORDS+c/2].change[c%2].valid) begin
          end_phase = frame_word[k*TONE_WORDS+c/2].change[c%2].phase;
          end_freq  = frame_word[k*TONE_WORDS+c/2].change[c%2].freq;
        end
        if (c < ADC_SAMPLES) begin
          angle[c] = NCO_ANGLE_W'((end_phase + end_freq * FREQ_W'(2 * c)) >> ANGLE_LSB);
        end
      end
    end

    always_ff @(posedge clk) begin
      if (frame_word[k*TONE_WORDS].active) begin
        run_phase_q <= end_phase + (end_freq << WORD_SHIFT);
        run_freq_q  <= end_freq;
      end
      angle_q <= {angle_q[NCO_TAKE-1:1], angle};
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        angle_valid_q <= '0;
      end else begin
        angle_valid_q <= host_seq_abort_i ? '0 :
            {angle_valid_q[NCO_TAKE-1:1], frame_word[k*TONE_WORDS].active};
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n)
        angle_valid_q[NCO_TAKE] && !host_seq_abort_i
        |-> tmg_ro.g_tone[k].u_tone.u_nco.nco_angle_q1 == angle_q[NCO_TAKE])
    else begin
      $error("tone %0d sample phases differ from its changes", k);
      failures++;
    end
  end

  // every register behind a clock gate loads only while its gate is open
  logic [TONES-1:0] nco_busy;
  logic [TONES-1:0][ENCODE_STAGES+NCO_LAT-1:1] nco_history;
  logic [TONES-1:0] word_busy;
  logic [TONES-1:0] result_busy;

  always_comb begin
    word_busy   = '0;
    result_busy = '0;
    for (int k = 0; k < TONES; k++) begin
      nco_busy[k] = frame_word[k*TONE_WORDS].active || (|nco_history[k]);
    end
    for (int n = WORD_FIRST; n <= WORD_LAST; n++) begin
      word_busy = word_busy | word_tones[n];
    end
    for (int n = RESULT_FIRST; n <= CTRL_STAGES; n++) begin
      result_busy = result_busy | last_tones[n];
    end
  end

  // the phase encoder's and nco's active pipeline behind the tone's word from the frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nco_history <= '0;
    end else begin
      for (int k = 0; k < TONES; k++) begin
        nco_history[k] <= host_seq_abort_i ? '0 :
            (ENCODE_STAGES + NCO_LAT - 1)'({nco_history[k], frame_word[k*TONE_WORDS].active});
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) (nco_busy & ~nco_gate_q) == '0)
  else begin
    $error("tone nco active behind a closed clock gate");
    failures++;
  end

  assert property (@(posedge clk) disable iff (!rst_n) (word_busy & ~word_gate_q) == '0)
  else begin
    $error("tone word stage active behind a closed clock gate");
    failures++;
  end

  assert property (@(posedge clk) disable iff (!rst_n) (result_busy & ~result_gate_q) == '0)
  else begin
    $error("tone result stage active behind a closed clock gate");
    failures++;
  end

  assert property (@(posedge clk) disable iff (!rst_n) ctrl_valid[LANE_CMD_LEAD] |-> adc_gate_q)
  else begin
    $error("adc capture behind a closed clock gate");
    failures++;
  end

  // every gate holds while closed and writes only while open. the write conditions are the
  // registers' own load conditions, not the enables above.
  for (genvar k = 0; k < TONES; k++) begin : g_gate
    logic [NCO_BANK_W-1:0] nco_bank;
    logic word_write;
    logic [WORD_BANK_W-1:0] word_bank;
    logic result_write;
    logic [RESULT_BANK_W-1:0] result_bank;

    assign nco_bank = {
      tmg_ro.g_tone[k].u_tone.plain_q1,
      tmg_ro.g_tone[k].u_tone.sample_angle_q1,
      tmg_ro.g_tone[k].u_tone.first_sample_q1,
      tmg_ro.g_tone[k].u_tone.carry_q,
      tmg_ro.g_tone[k].u_tone.nco_valid_q,
      tmg_ro.g_tone[k].u_tone.nco_change_q,
      tmg_ro.g_tone[k].u_tone.u_nco.nco_run_state_q,
      tmg_ro.g_tone[k].u_tone.u_nco.nco_angle_q1,
      tmg_ro.g_tone[k].u_tone.u_nco.nco_quadrant_q2,
      tmg_ro.g_tone[k].u_tone.u_nco.nco_table_sin_q2,
      tmg_ro.g_tone[k].u_tone.u_nco.nco_table_cos_q2,
      tmg_ro.g_tone[k].u_tone.u_nco.nco_fine_q2,
      tmg_ro.g_tone[k].u_tone.u_nco.nco_quadrant_q3,
      tmg_ro.g_tone[k].u_tone.u_nco.nco_table_sin_q3,
      tmg_ro.g_tone[k].u_tone.u_nco.nco_table_cos_q3,
      tmg_ro.g_tone[k].u_tone.u_nco.nco_sin_correction_q3,
      tmg_ro.g_tone[k].u_tone.u_nco.nco_cos_correction_q3,
      tmg_ro.g_tone[k].u_tone.u_nco.nco_sin_round_q3,
      tmg_ro.g_tone[k].u_tone.u_nco.nco_cos_round_q3,
      tmg_ro.g_tone[k].u_tone.u_nco.nco_quadrant_q4,
      tmg_ro.g_tone[k].u_tone.u_nco.nco_sin_raw_q4,
      tmg_ro.g_tone[k].u_tone.u_nco.nco_cos_raw_q4,
      tmg_ro.g_tone[k].u_tone.u_nco.nco_cos_o,
      tmg_ro.g_tone[k].u_tone.u_nco.nco_sin_o
    };

    tmg_gate_chk #(
        .WIDTH(NCO_BANK_W)
    ) u_nco_gate_chk (
        .clk         (clk),
        .rst_n       (rst_n),
        .gate_en_i   (nco_gate_q[k]),
        .bank_write_i(nco_busy[k]),
        .bank_i      (nco_bank)
    );

    always_comb begin
      word_write = tmg_ro.g_tone[k].tone_acc_en_q;
      for (int n = WORD_FIRST; n < WORD_LAST; n++) begin
        word_write = word_write || word_tones[n][k];
      end
    end

    assign word_bank = {
      tmg_ro.g_tone[k].u_tone.nco_cos_delay[NCO_DELAY:1],
      tmg_ro.g_tone[k].u_tone.nco_sin_delay[NCO_DELAY:1],
      tmg_ro.g_tone[k].u_tone.mix_cos_q2,
      tmg_ro.g_tone[k].u_tone.mix_sin_q2,
      tmg_ro.g_tone[k].u_tone.demod_i_q3,
      tmg_ro.g_tone[k].u_tone.demod_q_q3,
      tmg_ro.g_tone[k].u_tone.weight_i_q3,
      tmg_ro.g_tone[k].u_tone.weight_q_q3,
      tmg_ro.g_tone[k].u_tone.weighted_ii_q4,
      tmg_ro.g_tone[k].u_tone.weighted_qq_q4,
      tmg_ro.g_tone[k].u_tone.weighted_iq_q4,
      tmg_ro.g_tone[k].u_tone.weighted_qi_q4,
      tmg_ro.g_tone[k].u_tone.term_i_q5,
      tmg_ro.g_tone[k].u_tone.term_q_q5,
      tmg_ro.g_tone[k].u_tone.acc_i_lo_q6,
      tmg_ro.g_tone[k].u_tone.acc_q_lo_q6,
      tmg_ro.g_tone[k].u_tone.acc_i_hi_q6,
      tmg_ro.g_tone[k].u_tone.acc_q_hi_q6,
      tmg_ro.g_tone[k].u_tone.acc_i_carry_q6,
      tmg_ro.g_tone[k].u_tone.acc_q_carry_q6
    };

    tmg_gate_chk #(
        .WIDTH(WORD_BANK_W)
    ) u_word_gate_chk (
        .clk         (clk),
        .rst_n       (rst_n),
        .gate_en_i   (word_gate_q[k]),
        .bank_write_i(word_write),
        .bank_i      (word_bank)
    );

    assign result_write = result_busy[k];

    assign result_bank = {
      tmg_ro.g_tone[k].u_tone.scaled_i_q7,
      tmg_ro.g_tone[k].u_tone.scaled_q_q7,
      tmg_ro.g_tone[k].u_tone.iq_i_q8,
      tmg_ro.g_tone[k].u_tone.iq_q_q8,
      tmg_ro.g_tone[k].u_tone.coef_i_q8,
      tmg_ro.g_tone[k].u_tone.coef_q_q8,
      tmg_ro.g_tone[k].u_tone.threshold_q8,
      tmg_ro.g_tone[k].u_tone.disc_i_hi_q9,
      tmg_ro.g_tone[k].u_tone.disc_i_lo_q9,
      tmg_ro.g_tone[k].u_tone.disc_q_hi_q9,
      tmg_ro.g_tone[k].u_tone.disc_q_lo_q9,
      tmg_ro.g_tone[k].u_tone.iq_i_q9,
      tmg_ro.g_tone[k].u_tone.iq_q_q9,
      tmg_ro.g_tone[k].u_tone.threshold_q9,
      tmg_ro.g_tone[k].u_tone.disc_hi_q10,
      tmg_ro.g_tone[k].u_tone.disc_lo_q10,
      tmg_ro.g_tone[k].u_tone.iq_i_q10,
      tmg_ro.g_tone[k].u_tone.iq_q_q10,
      tmg_ro.g_tone[k].u_tone.state_q11,
      tmg_ro.g_tone[k].u_tone.iq_i_q11,
      tmg_ro.g_tone[k].u_tone.iq_q_q11,
      tmg_ro.result_state_q[k],
      tmg_ro.result_no_wake_q[k],
      tmg_ro.result_thread_q[k],
      tmg_ro.result_i_q[k],
      tmg_ro.result_q_q[k]
    };

    tmg_gate_chk #(
        .WIDTH(RESULT_BANK_W)
    ) u_result_gate_chk (
        .clk         (clk),
        .rst_n       (rst_n),
        .gate_en_i   (result_gate_q[k]),
        .bank_write_i(result_write),
        .bank_i      (result_bank)
    );
  end

  tmg_gate_chk #(
      .WIDTH(ADC_WORD_W)
  ) u_adc_gate_chk (
      .clk         (clk),
      .rst_n       (rst_n),
      .gate_en_i   (adc_gate_q),
      .bank_write_i(ctrl_valid[LANE_CMD_LEAD]),
      .bank_i      (tmg_ro.adc_q1)
  );

  // result time, from the second stage on, and the result register's time
  tmg_gate_chk #(
      .WIDTH(CTRL_STAGES * TIME_W)
  ) u_end_gate_chk (
      .clk         (clk),
      .rst_n       (rst_n),
      .gate_en_i   (tmg_ro.end_gate_q),
      .bank_write_i(tmg_ro.last_valid[CTRL_STAGES:1] != '0),
      .bank_i      ({tmg_ro.end_time_q[CTRL_STAGES:2], tmg_ro.result_time_q})
  );

  logic ctrl_write;
  logic [CTRL_BANK_W-1:0] ctrl_bank;

  assign ctrl_write = host_seq_abort_i || window_notice || window_active_q || (ctrl_valid != '0);
  assign ctrl_bank = {
    tmg_ro.window_row_q,
    tmg_ro.window_tones_q,
    tmg_ro.window_thread_q,
    tmg_ro.window_no_wake_q,
    tmg_ro.window_end_q,
    tmg_ro.ctrl[CTRL_STAGES:1],
    tmg_ro.end_time_q[1]
  };

  tmg_gate_chk #(
      .WIDTH(CTRL_BANK_W)
  ) u_ctrl_gate_chk (
      .clk         (clk),
      .rst_n       (rst_n),
      .gate_en_i   (tmg_ro.ctrl_clk_en),
      .bank_write_i(ctrl_write),
      .bank_i      (ctrl_bank)
  );

  // the word control stages clear from the second cycle of a reset, also without a falling edge
  a_ctrl_reset_clear :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> tmg_ro.ctrl[CTRL_STAGES:1] == '0)
  else begin
    $error("word control not cleared in reset");
    failures++;
  end

  tmg_gate_chk #(
      .WIDTH(WEIGHT_ROW_BITS)
  ) u_weight_gate_chk (
      .clk         (clk),
      .rst_n       (rst_n),
      .gate_en_i   (tmg_ro.weight_en),
      .bank_write_i(tmg_ro.weight_en),
      .bank_i      (tmg_ro.weight_rdata)
  );

  // one window at a time
  assert property (@(posedge clk) disable iff (!rst_n) window_notice |-> !window_active_q)
  else begin
    $error("window notice while a window runs");
    failures++;
  end

  // host port answers every request from registers in the second cycle after it, one beat a
  // cycle
  assert property (@(posedge clk) disable iff (!rst_n) host_request |-> ##2 host_ready)
  else begin
    $error("weight port did not answer");
    failures++;
  end

  assert property (@(posedge clk) disable iff (!rst_n) host_ready |-> $past(host_request, 2))
  else begin
    $error("weight port answered no request");
    failures++;
  end

  assert property (@(posedge clk) disable iff (!rst_n) host_error |-> host_ready)
  else begin
    $error("weight port error without an answer");
    failures++;
  end

  // read data changes only in the cycle after an accepted read, and reads zero from reset
  assert property (@(posedge clk) disable iff (!rst_n) !host_read_q |=> $stable(host_rdata))
  else begin
    $error("weight port read data changed without a read");
    failures++;
  end

  assert property (@(posedge clk) disable iff (!rst_n) host_read_q |=> host_ready && !host_error)
  else begin
    $error("weight port read answered as refused");
    failures++;
  end

  assert property (@(posedge clk) disable iff (!rst_n) $rose(rst_n) |-> host_rdata == '0)
  else begin
    $error("weight port read data not cleared by reset");
    failures++;
  end

endmodule

bind tmg_ro tmg_ro_chk #(
    .ENCODE_STAGES(ENCODE_STAGES),
    .WORD_FIRST   (WORD_FIRST),
    .WORD_LAST    (WORD_LAST),
    .RESULT_FIRST (RESULT_FIRST),
    .NCO_DELAY    (NCO_DELAY),
    .TONE_WORDS   (TONE_WORDS)
) u_ro_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .host_seq_abort_i(host_seq_abort_i),
    .host_timebase_i (host_timebase_i),
    .tb_load         (tb_load),
    .word_tones      (word_tones),
    .last_tones      (last_tones),
    .ctrl_valid      (ctrl_valid),
    .frame_word      (frame_word),
    .nco_gate_q      (nco_gate_q),
    .word_gate_q     (word_gate_q),
    .result_gate_q   (result_gate_q),
    .adc_gate_q      (adc_gate_q),
    .window_notice   (frame_ro_window.valid),
    .window_active_q (window_active_q),
    .host_request    (host_ro_mem_i.valid),
    .host_ready      (ro_host_mem_o.ready),
    .host_error      (ro_host_mem_o.error),
    .host_rdata      (ro_host_mem_o.rdata),
    .host_read_q     (host_read_q),
    .ro_fb_result_o  (ro_fb_result_o)
);
