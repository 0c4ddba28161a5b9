module tmg_mix
  import tmg_pkg::*;
(
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  logic [     SLOTS-1:0][DAC_SAMPLES-1:0][SAMPLE_W-1:0] env_mix_i_i,
    input  logic [     SLOTS-1:0][DAC_SAMPLES-1:0][SAMPLE_W-1:0] env_mix_q_i,
    input  logic [     SLOTS-1:0][DAC_SAMPLES-1:0]               env_mix_valid_i,
    input  logic [     SLOTS-1:0][DAC_SAMPLES-1:0][   NCO_W-1:0] nco_mix_cos_i,
    input  logic [     SLOTS-1:0][DAC_SAMPLES-1:0][   NCO_W-1:0] nco_mix_sin_i,
    output logic [DAC_WORD_W-1:0]                                mix_lane_data_o
);

  localparam int unsigned PRODUCT_W = SAMPLE_W + NCO_W;
  localparam int unsigned TERM_W = PRODUCT_W + 1;
  localparam int unsigned SUM_W = TERM_W + 1;
  localparam int unsigned MIX_SHIFT = 17;
  localparam logic signed [SUM_W-1:0] MIX_ROUND = SUM_W'(1) <<< (MIX_SHIFT - 1);
  localparam logic signed [SUM_W-1:0] SAMPLE_MAX = SUM_W'((1 << (SAMPLE_W - 1)) - 1);
  localparam logic signed [SUM_W-1:0] SAMPLE_MIN = -SAMPLE_MAX - 1;

  logic [SLOTS-1:0][DAC_SAMPLES-1:0] mix_valid_q1;
  logic [SLOTS-1:0][DAC_SAMPLES-1:0][TERM_W-1:0] mix_term_q1;
  logic mix_busy_q2;
  logic mix_clk_en;
  logic mix_clk;

  // data clock from the first valid sample until two cycles after the last
  assign mix_clk_en = (env_mix_valid_i != '0) || (mix_valid_q1 != '0) || mix_busy_q2;

  tmg_clk_gate u_gate_mix (
      .clk    (clk),
      .en     (mix_clk_en),
      .test_en(1'b0),
      .gclk   (mix_clk)
  );

  // stage 1: real part per sample, held while the sample is silent
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    for (genvar sample = 0; sample < DAC_SAMPLES; sample ++) begin : g_sample
      logic signed [TERM_W-1:0] mix_term;

      assign mix_term =
          TERM_W'(signed'(env_mix_i_i[slot][sample])) * TERM_W'(signed'(nco_mix_cos_i[slot][sample])) -
          TERM_W'(signed'(env_mix_q_i[slot][sample])) * TERM_W'(signed'(nco_mix_sin_i[slot][sample]));

      always_ff @(posedge mix_clk) begin
        if (env_mix_valid_i[slot][sample]) begin
          mix_term_q1[slot][sample] <= unsigned'(mix_term);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mix_valid_q1 <= '0;
      mix_busy_q2  <= 1'b0;
    end else begin
      mix_valid_q1 <= env_mix_valid_i;
      mix_busy_q2  <= |mix_valid_q1;
    end
  end

  // stage 2: slot sum, round, saturate
  for (genvar sample = 0; sample < DAC_SAMPLES; sample ++) begin : g_out
    logic signed [SUM_W-1:0] mix_sum;
    logic signed [SUM_W-1:0] mix_scaled;
    logic [SAMPLE_W-1:0] mix_sample;
    logic mix_any;

    always_comb begin
      mix_sum = MIX_ROUND;
      mix_any = 1'b0;
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        if (mix_valid_q1[slot][sample]) begin
          mix_sum = mix_sum + SUM_W'(signed'(mix_term_q1[slot][sample]));
          mix_any = 1'b1;
        end
      end
      mix_scaled = mix_sum >>> MIX_SHIFT;
      if (mix_scaled > SAMPLE_MAX) mix_sample = SAMPLE_W'(unsigned'(SAMPLE_MAX));
      else if (mix_scaled < SAMPLE_MIN) mix_sample = SAMPLE_W'(unsigned'(SAMPLE_MIN));
      else mix_sample = SAMPLE_W'(unsigned'(mix_scaled));
      if (!mix_any) mix_sample = '0;
    end

    always_ff @(posedge mix_clk) begin
      if (|mix_valid_q1 || mix_busy_q2) begin
        mix_lane_data_o[sample*SAMPLE_W+:SAMPLE_W] <= mix_sample;
      end
    end
  end

endmodule
