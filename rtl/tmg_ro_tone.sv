module tmg_ro_tone
  import tmg_pkg::*;
(
    input logic word_clk,
    input logic result_clk,

    input logic [ADC_SAMPLES-1:0][ADC_W-1:0] ro_tone_adc_i,
    input logic [ADC_SAMPLES-1:0][NCO_W-1:0] ro_tone_cos_i,
    input logic [ADC_SAMPLES-1:0][NCO_W-1:0] ro_tone_sin_i,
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
        mix_cos_q2[j] <= $signed(ro_tone_adc_i[j]) * $signed(ro_tone_cos_i[j]);
        mix_sin_q2[j] <= $signed(ro_tone_adc_i[j]) * $signed(ro_tone_sin_i[j]);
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
