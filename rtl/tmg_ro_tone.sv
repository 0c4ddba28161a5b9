module tmg_ro_tone
  import tmg_pkg::*;
#(
    parameter  int unsigned NCO_DELAY  = 2,
    localparam int unsigned CLASSES    = ADC_SAMPLES + 1,
    localparam int unsigned TONE_WORDS = (CLASSES + 1) / 2
) (
    input logic clk,
    input logic rst_n,
    input logic host_seq_abort_i,
    input logic nco_clk,
    input logic word_clk,
    input logic result_clk,

    input slot_word_t [TONE_WORDS-1:0] ro_tone_frame_word_i,
    input logic       [ NCO_DELAY-1:0] ro_tone_delay_en_i,

    input logic [ADC_SAMPLES-1:0][ADC_W-1:0] ro_tone_adc_i,
    input logic                              ro_tone_mix_en_i,
    input logic                              ro_tone_demod_en_i,
    input logic                              ro_tone_weight_en_i,
    input logic [   WEIGHT_W-1:0]            ro_tone_weight_i_i,
    input logic [   WEIGHT_W-1:0]            ro_tone_weight_q_i,
    input logic                              ro_tone_term_en_i,
    input logic                              ro_tone_acc_en_i,
    input logic                              ro_tone_acc_first_i,
    input logic                              ro_tone_shift_en_i,
    input logic [    SHIFT_W-1:0]            ro_tone_shift_i,
    input logic                              ro_tone_sat_en_i,
    input logic                              ro_tone_disc_mul_en_i,
    input logic [DISC_COEF_W-1:0]            ro_tone_coef_i_i,
    input logic [DISC_COEF_W-1:0]            ro_tone_coef_q_i,
    input logic                              ro_tone_disc_sum_en_i,
    input logic [      REG_W-1:0]            ro_tone_threshold_i,
    input logic                              ro_tone_disc_cmp_en_i,

    output logic                   ro_tone_state_o,
    output logic [RESULT_IQ_W-1:0] ro_tone_i_o,
    output logic [RESULT_IQ_W-1:0] ro_tone_q_o
);

  localparam int unsigned CHANGES = 2;
  localparam int unsigned STRIDE = DAC_SAMPLES / ADC_SAMPLES;
  localparam int unsigned CLASS_W = $clog2(CLASSES);
  localparam int unsigned SAMPLE_INDEX_W = $clog2(ADC_SAMPLES);
  // the NCO reads bits 39:13 of a sample's phase
  localparam int unsigned ANGLE_LSB = 13;
  localparam int unsigned ANGLE_W = PHASE_W - ANGLE_LSB;

  typedef struct packed {
    logic [PHASE_W-1:0] phase;
    logic [FREQ_W-1:0]  freq;
  } segment_t;

  typedef struct packed {
    logic [OFFSET_W-1:0] offset;
    segment_t            segment;
  } change_t;

  // The frame sends a tone's changes of a word by sample class, one class for each ADC sample
  // and one for the phase that runs on into the next word. The NCO takes two changes a word.
  // A word with up to two is sent as it is. A word with more is sent as two segments through
  // the sample phases, each exact in the bits that the NCO reads and each covering up to two
  // samples. The NCO's running phase is then wrong, so the state after the word goes to the
  // next word as its change at offset 0 (the carry).

  // class changes and the carry
  logic word_active;
  logic [CLASSES-1:0] class_valid;
  segment_t [CLASSES-1:0] class_segment;
  logic carry_valid_q;
  segment_t carry_q;
  logic carry_used;

  always_comb begin
    word_active = ro_tone_frame_word_i[0].active;
    for (int unsigned c = 0; c < CLASSES; c++) begin
      class_valid[c] = ro_tone_frame_word_i[c/2].change[c%2].valid;
      class_segment[c] = '{
          phase: ro_tone_frame_word_i[c/2].change[c%2].phase,
          freq: ro_tone_frame_word_i[c/2].change[c%2].freq
      };
    end
    carry_used = carry_valid_q && !class_valid[0];
  end

  // encode stage 1: segment and phase of each sample, the changes of a plain word, the carry
  logic [ADC_SAMPLES-1:0] sample_known;
  segment_t [ADC_SAMPLES-1:0] sample_segment;
  logic [ADC_SAMPLES-1:0][ANGLE_W-1:0] sample_angle;
  logic [SAMPLE_INDEX_W-1:0] first_sample;
  segment_t end_segment;
  logic [CLASSES-1:0] item_valid;
  change_t [CLASSES-1:0] item;
  logic [CLASS_W:0] item_count;
  logic synthetic;
  logic [CHANGES-1:0] plain_valid;
  change_t [CHANGES-1:0] plain;
  segment_t carry_d;

  always_comb begin
    for (int unsigned j = 0; j < ADC_SAMPLES; j++) begin
      logic [PHASE_W-1:0] sample_phase;
      sample_known[j]   = carry_used;
      sample_segment[j] = carry_q;
      for (int unsigned c = 0; c <= j; c++) begin
        if (class_valid[c]) begin
          sample_known[j]   = 1'b1;
          sample_segment[j] = class_segment[c];
        end
      end
      sample_phase = sample_segment[j].phase;
      for (int unsigned bit_index = 0; bit_index < SAMPLE_INDEX_W + 1; bit_index++) begin
        if (((STRIDE * j) >> bit_index) % 2 == 1) begin
          sample_phase = sample_phase + (sample_segment[j].freq << bit_index);
        end
      end
      sample_angle[j] = sample_phase[PHASE_W-1:ANGLE_LSB];
    end

    first_sample = '0;
    for (int j = ADC_SAMPLES - 1; j >= 0; j--) begin
      if (sample_known[j]) begin
        first_sample = SAMPLE_INDEX_W'(j);
      end
    end
    end_segment = class_valid[CLASSES-1] ? class_segment[CLASSES-1] : sample_segment[ADC_SAMPLES-1];

    // the carry counts as the change at offset 0 of a word without one
    item_count = '0;
    for (int unsigned c = 0; c < CLASSES; c++) begin
      item_valid[c] = class_valid[c] || (c == 0 && carry_used);
      item[c].offset = (c == CLASSES - 1) ? '1 : OFFSET_W'(STRIDE * c);
      item[c].segment = (c == 0 && carry_used) ? carry_q : class_segment[c];
      item_count = item_count + (CLASS_W + 1)'(item_valid[c]);
    end
    synthetic = item_count > (CLASS_W + 1)'(CHANGES);

    // the items shift in from the last, so the first two end at the bottom
    plain_valid = '0;
    plain = '0;
    for (int c = CLASSES - 1; c >= 0; c--) begin
      if (item_valid[c]) begin
        plain_valid = {plain_valid[0], 1'b1};
        plain = {plain[0], item[c]};
      end
    end

    carry_d = '{
        phase: end_segment.phase + (end_segment.freq << WORD_SHIFT),
        freq: end_segment.freq
    };
  end

  logic encode_active_q1;
  logic encode_synthetic_q1;
  logic [CHANGES-1:0] plain_valid_q1;
  change_t [CHANGES-1:0] plain_q1;
  logic [ADC_SAMPLES-1:0][ANGLE_W-1:0] sample_angle_q1;
  logic [SAMPLE_INDEX_W-1:0] first_sample_q1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      encode_active_q1 <= 1'b0;
      encode_synthetic_q1 <= 1'b0;
      plain_valid_q1 <= '0;
      carry_valid_q <= 1'b0;
    end else if (host_seq_abort_i) begin
      encode_active_q1 <= 1'b0;
      encode_synthetic_q1 <= 1'b0;
      plain_valid_q1 <= '0;
      carry_valid_q <= 1'b0;
    end else if (word_active || encode_active_q1 || carry_valid_q) begin
      encode_active_q1 <= word_active;
      encode_synthetic_q1 <= word_active && synthetic;
      plain_valid_q1 <= word_active ? plain_valid : '0;
      carry_valid_q <= word_active && synthetic;
    end
  end

  always_ff @(posedge nco_clk) begin
    if (word_active) begin
      plain_q1 <= plain;
      sample_angle_q1 <= sample_angle;
      first_sample_q1 <= first_sample;
      if (synthetic) begin
        carry_q <= carry_d;
      end
    end
  end

  // encode stage 2: a segment through the phases of samples a and a + 1 has the phase
  // difference d of the two as twice its frequency and the phase of sample a less a d at
  // offset 0, in the bits that the NCO reads. a segment of the last sample alone has none.
  logic [ADC_SAMPLES-1:0][ANGLE_W-1:0] pair_difference;
  logic [ADC_SAMPLES-1:0][ANGLE_W-1:0] pair_phase;
  change_t [ADC_SAMPLES-1:0] pair;
  logic [CHANGES-1:0] synthetic_valid;
  change_t [CHANGES-1:0] synthetic_change;
  logic [CHANGES-1:0] nco_valid_d;
  change_t [CHANGES-1:0] nco_change_d;

  always_comb begin
    for (int unsigned a = 0; a < ADC_SAMPLES; a++) begin
      if (a + 1 < ADC_SAMPLES) begin
        pair_difference[a] = sample_angle_q1[a+1] - sample_angle_q1[a];
      end else begin
        pair_difference[a] = '0;
      end
      pair_phase[a] = sample_angle_q1[a] - ANGLE_W'(a * pair_difference[a]);
      pair[a].offset = OFFSET_W'(STRIDE * a);
      pair[a].segment.phase = {pair_phase[a], {ANGLE_LSB{1'b0}}};
      pair[a].segment.freq = FREQ_W'({pair_difference[a], {(ANGLE_LSB - 1) {1'b0}}});
    end

    synthetic_valid = {first_sample_q1 < SAMPLE_INDEX_W'(ADC_SAMPLES - CHANGES), 1'b1};
    synthetic_change[0] = pair[first_sample_q1];
    synthetic_change[1] = pair[first_sample_q1+SAMPLE_INDEX_W'(CHANGES)];

    nco_valid_d = encode_synthetic_q1 ? synthetic_valid : plain_valid_q1;
    nco_change_d = encode_synthetic_q1 ? synthetic_change : plain_q1;
  end

  // The NCO word, its activity on the free clock and its changes behind the NCO gate. The valid
  // bits of the changes are data too, because the NCO reads them only in an active word, and a
  // flop without reset takes the select of its first stage earlier.
  logic nco_active_q;
  logic [CHANGES-1:0] nco_valid_q;
  change_t [CHANGES-1:0] nco_change_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nco_active_q <= 1'b0;
    end else if (host_seq_abort_i) begin
      nco_active_q <= 1'b0;
    end else if (encode_active_q1 || nco_active_q) begin
      nco_active_q <= encode_active_q1;
    end
  end

  always_ff @(posedge nco_clk) begin
    if (encode_active_q1) begin
      nco_valid_q  <= nco_valid_d;
      nco_change_q <= nco_change_d;
    end
  end

  slot_word_t nco_word;

  always_comb begin
    nco_word = '0;
    nco_word.active = nco_active_q;
    for (int unsigned p = 0; p < CHANGES; p++) begin
      nco_word.change[p].valid  = nco_valid_q[p];
      nco_word.change[p].offset = nco_change_q[p].offset;
      nco_word.change[p].phase  = nco_change_q[p].segment.phase;
      nco_word.change[p].freq   = nco_change_q[p].segment.freq;
    end
  end

  // nco, and its output delayed to the adc word
  logic [ADC_SAMPLES-1:0][NCO_W-1:0] nco_cos;
  logic [ADC_SAMPLES-1:0][NCO_W-1:0] nco_sin;
  logic [NCO_DELAY:0][ADC_SAMPLES-1:0][NCO_W-1:0] nco_cos_delay;
  logic [NCO_DELAY:0][ADC_SAMPLES-1:0][NCO_W-1:0] nco_sin_delay;

  tmg_nco #(
      .PHASES(ADC_SAMPLES),
      .STRIDE(STRIDE)
  ) u_nco (
      .clk             (clk),
      .data_clk        (nco_clk),
      .rst_n           (rst_n),
      .host_seq_abort_i(host_seq_abort_i),
      .frame_nco_word_i(nco_word),
      .nco_cos_o       (nco_cos),
      .nco_sin_o       (nco_sin)
  );

  assign nco_cos_delay[0] = nco_cos;
  assign nco_sin_delay[0] = nco_sin;

  for (genvar d = 1; d <= NCO_DELAY; d++) begin : g_delay
    always_ff @(posedge word_clk) begin
      if (ro_tone_delay_en_i[d-1]) begin
        nco_cos_delay[d] <= nco_cos_delay[d-1];
        nco_sin_delay[d] <= nco_sin_delay[d-1];
      end
    end
  end

  localparam int unsigned MIX_W = ADC_W + NCO_W;
  localparam int unsigned MIX_SUM_W = MIX_W + 2;
  localparam int unsigned DEMOD_SHIFT = 16;
  localparam int unsigned WEIGHTED_W = DEMOD_W + WEIGHT_W;
  localparam int unsigned TERM_W = WEIGHTED_W + 1;
  localparam int unsigned ACC_LO_W = ACC_W / 2;
  localparam int unsigned ACC_HI_W = ACC_W - ACC_LO_W;
  localparam int unsigned HALF_W = RESULT_IQ_W / 2;
  localparam int unsigned DISC_HI_W = DISC_COEF_W + HALF_W;
  localparam int unsigned DISC_LO_W = DISC_COEF_W + HALF_W + 1;
  localparam int unsigned DISC_SUM_W = REG_W + 2;
  localparam int unsigned DISC_TOTAL_W = DISC_SUM_W + HALF_W + 1;

  localparam logic signed [MIX_SUM_W-1:0] MIX_ROUND = MIX_SUM_W'(1) <<< (DEMOD_SHIFT - 1);
  localparam logic signed [ACC_W-1:0] IQ_MAX = ACC_W'((64'sd1 <<< (RESULT_IQ_W - 1)) - 1);
  localparam logic signed [ACC_W-1:0] IQ_MIN = -(ACC_W'(64'sd1 <<< (RESULT_IQ_W - 1)));

  // mix
  logic [ADC_SAMPLES-1:0][MIX_W-1:0] mix_cos_q2;
  logic [ADC_SAMPLES-1:0][MIX_W-1:0] mix_sin_q2;

  always_ff @(posedge word_clk) begin
    if (ro_tone_mix_en_i) begin
      for (int j = 0; j < ADC_SAMPLES; j++) begin
        mix_cos_q2[j] <= $signed(ro_tone_adc_i[j]) * $signed(nco_cos_delay[NCO_DELAY][j]);
        mix_sin_q2[j] <= $signed(ro_tone_adc_i[j]) * $signed(nco_sin_delay[NCO_DELAY][j]);
      end
    end
  end

  // decimate, round to 18 bits
  logic signed [MIX_SUM_W-1:0] mix_cos_sum;
  logic signed [MIX_SUM_W-1:0] mix_sin_sum;
  logic signed [  DEMOD_W-1:0] demod_i_q3;
  logic signed [  DEMOD_W-1:0] demod_q_q3;

  always_comb begin
    mix_cos_sum = MIX_ROUND;
    mix_sin_sum = MIX_ROUND;
    for (int j = 0; j < ADC_SAMPLES; j++) begin
      mix_cos_sum = mix_cos_sum + MIX_SUM_W'($signed(mix_cos_q2[j]));
      mix_sin_sum = mix_sin_sum - MIX_SUM_W'($signed(mix_sin_q2[j]));
    end
  end

  // weights read a cycle early and registered here, so the multiply starts at a flop
  logic [WEIGHT_W-1:0] weight_i_q3;
  logic [WEIGHT_W-1:0] weight_q_q3;

  always_ff @(posedge word_clk) begin
    if (ro_tone_demod_en_i) begin
      demod_i_q3  <= mix_cos_sum[DEMOD_SHIFT+:DEMOD_W];
      demod_q_q3  <= mix_sin_sum[DEMOD_SHIFT+:DEMOD_W];
      weight_i_q3 <= ro_tone_weight_i_i;
      weight_q_q3 <= ro_tone_weight_q_i;
    end
  end

  // complex weight
  logic signed [WEIGHTED_W-1:0] weighted_ii_q4;
  logic signed [WEIGHTED_W-1:0] weighted_qq_q4;
  logic signed [WEIGHTED_W-1:0] weighted_iq_q4;
  logic signed [WEIGHTED_W-1:0] weighted_qi_q4;

  always_ff @(posedge word_clk) begin
    if (ro_tone_weight_en_i) begin
      weighted_ii_q4 <= demod_i_q3 * $signed(weight_i_q3);
      weighted_qq_q4 <= demod_q_q3 * $signed(weight_q_q3);
      weighted_iq_q4 <= demod_i_q3 * $signed(weight_q_q3);
      weighted_qi_q4 <= demod_q_q3 * $signed(weight_i_q3);
    end
  end

  logic signed [TERM_W-1:0] term_i_q5;
  logic signed [TERM_W-1:0] term_q_q5;

  always_ff @(posedge word_clk) begin
    if (ro_tone_term_en_i) begin
      term_i_q5 <= TERM_W'(weighted_ii_q4) - TERM_W'(weighted_qq_q4);
      term_q_q5 <= TERM_W'(weighted_iq_q4) + TERM_W'(weighted_qi_q4);
    end
  end

  // integrate in two halves with the low half's carry registered between them, so no stage
  // holds a 52-bit add. the carry joins the high half with the next word, or in the scale stage
  // after the last one.
  logic [ACC_LO_W-1:0] acc_i_lo_q6;
  logic [ACC_LO_W-1:0] acc_q_lo_q6;
  logic [ACC_HI_W-1:0] acc_i_hi_q6;
  logic [ACC_HI_W-1:0] acc_q_hi_q6;
  logic acc_i_carry_q6;
  logic acc_q_carry_q6;
  logic [ACC_HI_W-1:0] term_i_hi;
  logic [ACC_HI_W-1:0] term_q_hi;
  logic [ACC_LO_W:0] acc_i_lo_sum;
  logic [ACC_LO_W:0] acc_q_lo_sum;
  logic [ACC_HI_W-1:0] acc_i_hi_sum;
  logic [ACC_HI_W-1:0] acc_q_hi_sum;

  assign term_i_hi = ACC_HI_W'(term_i_q5 >>> ACC_LO_W);
  assign term_q_hi = ACC_HI_W'(term_q_q5 >>> ACC_LO_W);
  assign acc_i_lo_sum = {1'b0, acc_i_lo_q6} + {1'b0, term_i_q5[ACC_LO_W-1:0]};
  assign acc_q_lo_sum = {1'b0, acc_q_lo_q6} + {1'b0, term_q_q5[ACC_LO_W-1:0]};
  assign acc_i_hi_sum = acc_i_hi_q6 + term_i_hi + ACC_HI_W'(acc_i_carry_q6);
  assign acc_q_hi_sum = acc_q_hi_q6 + term_q_hi + ACC_HI_W'(acc_q_carry_q6);

  always_ff @(posedge word_clk) begin
    if (ro_tone_acc_en_i) begin
      if (ro_tone_acc_first_i) begin
        acc_i_lo_q6    <= term_i_q5[ACC_LO_W-1:0];
        acc_q_lo_q6    <= term_q_q5[ACC_LO_W-1:0];
        acc_i_carry_q6 <= 1'b0;
        acc_q_carry_q6 <= 1'b0;
        acc_i_hi_q6    <= term_i_hi;
        acc_q_hi_q6    <= term_q_hi;
      end else begin
        acc_i_lo_q6    <= acc_i_lo_sum[ACC_LO_W-1:0];
        acc_q_lo_q6    <= acc_q_lo_sum[ACC_LO_W-1:0];
        acc_i_carry_q6 <= acc_i_lo_sum[ACC_LO_W];
        acc_q_carry_q6 <= acc_q_lo_sum[ACC_LO_W];
        acc_i_hi_q6    <= acc_i_hi_sum;
        acc_q_hi_q6    <= acc_q_hi_sum;
      end
    end
  end

  // scale and saturate
  logic signed [ACC_W-1:0] acc_i_total;
  logic signed [ACC_W-1:0] acc_q_total;
  logic signed [ACC_W-1:0] scaled_i_q7;
  logic signed [ACC_W-1:0] scaled_q_q7;

  assign acc_i_total = {acc_i_hi_q6 + ACC_HI_W'(acc_i_carry_q6), acc_i_lo_q6};
  assign acc_q_total = {acc_q_hi_q6 + ACC_HI_W'(acc_q_carry_q6), acc_q_lo_q6};

  always_ff @(posedge result_clk) begin
    if (ro_tone_shift_en_i) begin
      scaled_i_q7 <= acc_i_total >>> ro_tone_shift_i;
      scaled_q_q7 <= acc_q_total >>> ro_tone_shift_i;
    end
  end

  function automatic logic [RESULT_IQ_W-1:0] sat_iq(input logic signed [ACC_W-1:0] value);
    if (value > IQ_MAX) begin
      return {1'b0, {(RESULT_IQ_W - 1) {1'b1}}};
    end else if (value < IQ_MIN) begin
      return {1'b1, {(RESULT_IQ_W - 1) {1'b0}}};
    end
    return value[RESULT_IQ_W-1:0];
  endfunction

  logic [RESULT_IQ_W-1:0] iq_i_q8;
  logic [RESULT_IQ_W-1:0] iq_q_q8;

  // discriminator settings are taken once per window, here
  logic [DISC_COEF_W-1:0] coef_i_q8;
  logic [DISC_COEF_W-1:0] coef_q_q8;
  logic [REG_W-1:0] threshold_q8;
  logic [REG_W-1:0] threshold_q9;

  always_ff @(posedge result_clk) begin
    if (ro_tone_sat_en_i) begin
      iq_i_q8 <= sat_iq(scaled_i_q7);
      iq_q_q8 <= sat_iq(scaled_q_q7);
      coef_i_q8 <= ro_tone_coef_i_i;
      coef_q_q8 <= ro_tone_coef_q_i;
      threshold_q8 <= ro_tone_threshold_i;
    end
  end

  // discriminate, I and Q split in signed high and unsigned low halves
  logic signed [DISC_HI_W-1:0] disc_i_hi_q9;
  logic signed [DISC_LO_W-1:0] disc_i_lo_q9;
  logic signed [DISC_HI_W-1:0] disc_q_hi_q9;
  logic signed [DISC_LO_W-1:0] disc_q_lo_q9;
  logic [RESULT_IQ_W-1:0] iq_i_q9;
  logic [RESULT_IQ_W-1:0] iq_q_q9;

  always_ff @(posedge result_clk) begin
    if (ro_tone_disc_mul_en_i) begin
      disc_i_hi_q9 <= $signed(coef_i_q8) * $signed(iq_i_q8[RESULT_IQ_W-1:HALF_W]);
      disc_i_lo_q9 <= $signed(coef_i_q8) * $signed({1'b0, iq_i_q8[HALF_W-1:0]});
      disc_q_hi_q9 <= $signed(coef_q_q8) * $signed(iq_q_q8[RESULT_IQ_W-1:HALF_W]);
      disc_q_lo_q9 <= $signed(coef_q_q8) * $signed({1'b0, iq_q_q8[HALF_W-1:0]});
      iq_i_q9 <= iq_i_q8;
      iq_q_q9 <= iq_q_q8;
      threshold_q9 <= threshold_q8;
    end
  end

  logic signed [DISC_SUM_W-1:0] disc_hi_q10;
  logic signed [DISC_SUM_W-1:0] disc_lo_q10;
  logic [RESULT_IQ_W-1:0] iq_i_q10;
  logic [RESULT_IQ_W-1:0] iq_q_q10;

  always_ff @(posedge result_clk) begin
    if (ro_tone_disc_sum_en_i) begin
      disc_hi_q10 <= DISC_SUM_W'(disc_i_hi_q9) + DISC_SUM_W'(disc_q_hi_q9) - DISC_SUM_W'($signed(
          threshold_q9
      ));
      disc_lo_q10 <= DISC_SUM_W'(disc_i_lo_q9) + DISC_SUM_W'(disc_q_lo_q9);
      iq_i_q10 <= iq_i_q9;
      iq_q_q10 <= iq_q_q9;
    end
  end

  logic signed [DISC_TOTAL_W-1:0] disc_total;
  logic state_q11;
  logic [RESULT_IQ_W-1:0] iq_i_q11;
  logic [RESULT_IQ_W-1:0] iq_q_q11;

  assign disc_total = (DISC_TOTAL_W'(disc_hi_q10) <<< HALF_W) + DISC_TOTAL_W'(disc_lo_q10);

  always_ff @(posedge result_clk) begin
    if (ro_tone_disc_cmp_en_i) begin
      state_q11 <= !disc_total[DISC_TOTAL_W-1];
      iq_i_q11  <= iq_i_q10;
      iq_q_q11  <= iq_q_q10;
    end
  end

  assign ro_tone_state_o = state_q11;
  assign ro_tone_i_o     = iq_i_q11;
  assign ro_tone_q_o     = iq_q_q11;

endmodule
