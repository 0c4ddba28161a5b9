module tmg_env_interp
  import tmg_pkg::*;
(
    input logic clk,
    input logic data_clk,
    input logic rst_n,
    input logic host_seq_abort_i,

    input logic [DAC_SAMPLES-1:0]                      slot_interp_valid_i,
    input logic [DAC_SAMPLES-1:0]                      slot_interp_new_i,
    input logic [DAC_SAMPLES-1:0][       SAMPLE_W-1:0] slot_interp_base_i_i,
    input logic [DAC_SAMPLES-1:0][       SAMPLE_W-1:0] slot_interp_base_q_i,
    input logic [DAC_SAMPLES-1:0][         SAMPLE_W:0] slot_interp_diff_i_i,
    input logic [DAC_SAMPLES-1:0][         SAMPLE_W:0] slot_interp_diff_q_i,
    input logic [DAC_SAMPLES-1:0][INTERP_WEIGHT_W-1:0] slot_interp_weight_i,
    input logic [      AMP_W-1:0]                      slot_interp_amp_old_i,
    input logic [      AMP_W-1:0]                      slot_interp_amp_new_i,

    output logic [DAC_SAMPLES-1:0][SAMPLE_W-1:0] interp_mix_i_o,
    output logic [DAC_SAMPLES-1:0][SAMPLE_W-1:0] interp_mix_q_o,
    output logic [DAC_SAMPLES-1:0]               interp_mix_valid_o
);

  localparam int unsigned FRAC_W = 15;
  localparam int unsigned PRODUCT_W = 2 * SAMPLE_W + 1;
  localparam int unsigned SCALED_W = 2 * SAMPLE_W;
  localparam int unsigned ROUNDED_W = SCALED_W - FRAC_W;
  localparam logic signed [SCALED_W-1:0] HALF_LSB = SCALED_W'(1) <<< (FRAC_W - 1);
  localparam logic signed [ROUNDED_W-1:0] SAMPLE_MAX = ROUNDED_W'((1 << (SAMPLE_W - 1)) - 1);
  localparam logic signed [ROUNDED_W-1:0] SAMPLE_MIN = -ROUNDED_W'(1 << (SAMPLE_W - 1));

  logic [DAC_SAMPLES-1:0] s3_valid_q;
  logic [DAC_SAMPLES-1:0] s4_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid_q <= '0;
      s4_valid_q <= '0;
      interp_mix_valid_o <= '0;
    end else if (host_seq_abort_i) begin
      s3_valid_q <= '0;
      s4_valid_q <= '0;
      interp_mix_valid_o <= '0;
    end else if ((slot_interp_valid_i != '0) || (s3_valid_q != '0) || (s4_valid_q != '0) ||
                 (interp_mix_valid_o != '0)) begin
      s3_valid_q <= slot_interp_valid_i;
      s4_valid_q <= s3_valid_q;
      interp_mix_valid_o <= s4_valid_q;
    end
  end

  for (genvar j = 0; j < DAC_SAMPLES; j++) begin : g_sample
    // the interpolated point always fits 16 bits, so the top and fraction bits are dropped
    /* verilator lint_off UNUSEDSIGNAL */
    logic signed [PRODUCT_W-1:0] product_i;
    logic signed [PRODUCT_W-1:0] product_q;
    logic signed [ SCALED_W-1:0] scaled_i;
    logic signed [ SCALED_W-1:0] scaled_q;
    /* verilator lint_on UNUSEDSIGNAL */
    logic signed [ SAMPLE_W-1:0] s3_point_i_q;
    logic signed [ SAMPLE_W-1:0] s3_point_q_q;
    logic signed [    AMP_W-1:0] s3_amp_q;
    logic signed [ROUNDED_W-1:0] s4_scaled_i_q;
    logic signed [ROUNDED_W-1:0] s4_scaled_q_q;

    logic signed [PRODUCT_W-1:0] base_i;
    logic signed [PRODUCT_W-1:0] base_q;

    // interpolate, base folded in above the rounding bit
    assign base_i = PRODUCT_W'($signed({slot_interp_base_i_i[j], 1'b1, {(FRAC_W - 1) {1'b0}}}));
    assign base_q = PRODUCT_W'($signed({slot_interp_base_q_i[j], 1'b1, {(FRAC_W - 1) {1'b0}}}));
    assign product_i = $signed(
        slot_interp_diff_i_i[j]
    ) * $signed(
        {1'b0, slot_interp_weight_i[j]}
    ) + base_i;
    assign product_q = $signed(
        slot_interp_diff_q_i[j]
    ) * $signed(
        {1'b0, slot_interp_weight_i[j]}
    ) + base_q;

    always_ff @(posedge data_clk) begin
      if (slot_interp_valid_i[j]) begin
        s3_point_i_q <= product_i[FRAC_W+:SAMPLE_W];
        s3_point_q_q <= product_q[FRAC_W+:SAMPLE_W];
        s3_amp_q <= slot_interp_new_i[j] ? slot_interp_amp_new_i : slot_interp_amp_old_i;
      end
    end

    // amplitude
    assign scaled_i = s3_point_i_q * s3_amp_q + HALF_LSB;
    assign scaled_q = s3_point_q_q * s3_amp_q + HALF_LSB;

    always_ff @(posedge data_clk) begin
      if (s3_valid_q[j]) begin
        s4_scaled_i_q <= scaled_i[SCALED_W-1:FRAC_W];
        s4_scaled_q_q <= scaled_q[SCALED_W-1:FRAC_W];
      end
    end

    // saturate
    always_ff @(posedge data_clk) begin
      if (s4_valid_q[j]) begin
        interp_mix_i_o[j] <= (s4_scaled_i_q > SAMPLE_MAX) ? SAMPLE_MAX[SAMPLE_W-1:0] :
            (s4_scaled_i_q < SAMPLE_MIN) ? SAMPLE_MIN[SAMPLE_W-1:0] : s4_scaled_i_q[SAMPLE_W-1:0];
        interp_mix_q_o[j] <= (s4_scaled_q_q > SAMPLE_MAX) ? SAMPLE_MAX[SAMPLE_W-1:0] :
            (s4_scaled_q_q < SAMPLE_MIN) ? SAMPLE_MIN[SAMPLE_W-1:0] : s4_scaled_q_q[SAMPLE_W-1:0];
      end
    end
  end

endmodule
