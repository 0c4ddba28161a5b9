module tmg_nco
  import tmg_pkg::*;
#(
    parameter int unsigned PHASES = DAC_SAMPLES,
    parameter int unsigned STRIDE = 1
) (
    input  logic                               clk,
    input  logic                               data_clk,
    input  logic                               rst_n,
    input  logic                               host_seq_abort_i,
    // the cut bit is for the envelope slots
    /* verilator lint_off UNUSEDSIGNAL */
    input  slot_word_t                         frame_nco_word_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       [PHASES-1:0][NCO_W-1:0] nco_cos_o,
    output logic       [PHASES-1:0][NCO_W-1:0] nco_sin_o
);

  localparam int unsigned CHANGES = 2;
  localparam int unsigned QUADRANT_W = 2;
  localparam int unsigned INDEX_W = 9;
  localparam int unsigned TABLE_W = NCO_W - 1;
  localparam int unsigned DELTA_W = 16;
  localparam int unsigned ANGLE_W = QUADRANT_W + INDEX_W + DELTA_W;
  localparam int unsigned ANGLE_LSB = PHASE_W - ANGLE_W;
  localparam int unsigned SLOPE_W = 17;
  localparam int unsigned SLOPE_SHIFT = 16;
  localparam int unsigned SLOPE_PRODUCT_W = DELTA_W + SLOPE_W;
  localparam int unsigned CORRECTION_SHIFT = 24;
  localparam int unsigned CORRECTION_PRODUCT_W = TABLE_W + 1 + DELTA_W;
  localparam int unsigned RAW_W = NCO_W + 1;
  localparam int unsigned CORRECTION_W = CORRECTION_PRODUCT_W - CORRECTION_SHIFT;
  localparam int unsigned STEP_W = $clog2(DAC_SAMPLES);

  // slope of the first-order correction, 2 pi / 2048 in units of 2^-24
  localparam logic signed [SLOPE_W-1:0] SLOPE = SLOPE_W'(51472);
  localparam logic signed [RAW_W-1:0] NCO_MAX = RAW_W'((1 << (NCO_W - 1)) - 1);

  typedef struct packed {
    logic [PHASE_W-1:0] phase;
    logic [FREQ_W-1:0]  freq;
  } segment_t;

  function automatic logic [PHASE_W-1:0] times_small(input logic [FREQ_W-1:0] freq,
                                                     input int unsigned multiple);
    logic [PHASE_W-1:0] sum;
    sum = '0;
    for (int unsigned bit_index = 0; bit_index < STEP_W; bit_index++) begin
      if (multiple[bit_index]) sum = sum + (freq << bit_index);
    end
    return sum;
  endfunction

  function automatic logic signed [RAW_W-1:0] clamp_nco(input logic signed [RAW_W-1:0] value);
    if (value > NCO_MAX) return NCO_MAX;
    if (value < -NCO_MAX) return -NCO_MAX;
    return value;
  endfunction

  // running state, phase at the first sample of the next word
  segment_t nco_run_state_q;
  segment_t nco_word_last;
  segment_t [PHASES-1:0] nco_sample_segment;

  logic active_q1;
  logic active_q2;
  logic active_q3;
  logic active_q4;

  logic [PHASES-1:0][ANGLE_W-1:0] nco_angle_q1;
  logic [PHASES-1:0][QUADRANT_W-1:0] nco_quadrant_q2;
  logic [PHASES-1:0][TABLE_W-1:0] nco_table_sin_q2;
  logic [PHASES-1:0][TABLE_W-1:0] nco_table_cos_q2;
  logic [PHASES-1:0][DELTA_W-1:0] nco_fine_q2;
  logic [PHASES-1:0][QUADRANT_W-1:0] nco_quadrant_q3;
  logic [PHASES-1:0][TABLE_W-1:0] nco_table_sin_q3;
  logic [PHASES-1:0][TABLE_W-1:0] nco_table_cos_q3;
  logic [PHASES-1:0][CORRECTION_W-1:0] nco_sin_correction_q3;
  logic [PHASES-1:0][CORRECTION_W-1:0] nco_cos_correction_q3;
  logic [PHASES-1:0] nco_sin_round_q3;
  logic [PHASES-1:0] nco_cos_round_q3;
  logic [PHASES-1:0][QUADRANT_W-1:0] nco_quadrant_q4;
  logic [PHASES-1:0][RAW_W-1:0] nco_sin_raw_q4;
  logic [PHASES-1:0][RAW_W-1:0] nco_cos_raw_q4;

  // segment of each sample
  always_comb begin
    nco_word_last = nco_run_state_q;
    for (int unsigned change = 0; change < CHANGES; change++) begin
      if (frame_nco_word_i.change[change].valid) begin
        nco_word_last.phase = frame_nco_word_i.change[change].phase;
        nco_word_last.freq  = frame_nco_word_i.change[change].freq;
      end
    end
  end

  always_comb begin
    for (int unsigned sample = 0; sample < PHASES; sample ++) begin
      nco_sample_segment[sample] = nco_run_state_q;
      for (int unsigned change = 0; change < CHANGES; change++) begin
        if (frame_nco_word_i.change[change].valid &&
            32'(frame_nco_word_i.change[change].offset) <= STRIDE * sample) begin
          nco_sample_segment[sample].phase = frame_nco_word_i.change[change].phase;
          nco_sample_segment[sample].freq  = frame_nco_word_i.change[change].freq;
        end
      end
    end
  end

  always_ff @(posedge data_clk) begin
    if (frame_nco_word_i.active) begin
      nco_run_state_q.phase <= nco_word_last.phase + (nco_word_last.freq << WORD_SHIFT);
      nco_run_state_q.freq  <= nco_word_last.freq;
    end
  end

  // stage 1: sample phases
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q1 <= 1'b0;
      active_q2 <= 1'b0;
      active_q3 <= 1'b0;
      active_q4 <= 1'b0;
    end else if (host_seq_abort_i) begin
      active_q1 <= 1'b0;
      active_q2 <= 1'b0;
      active_q3 <= 1'b0;
      active_q4 <= 1'b0;
    end else begin
      active_q1 <= frame_nco_word_i.active;
      active_q2 <= active_q1;
      active_q3 <= active_q2;
      active_q4 <= active_q3;
    end
  end

  for (genvar sample = 0; sample < PHASES; sample ++) begin : g_sample
    logic [ANGLE_W-1:0] nco_angle;
    logic [DELTA_W-1:0] nco_delta;
    logic [DELTA_W-1:0] nco_fine;
    logic [TABLE_W-1:0] nco_table_sin;
    logic [TABLE_W-1:0] nco_table_cos;
    logic signed [CORRECTION_PRODUCT_W-1:0] nco_sin_product;
    logic signed [CORRECTION_PRODUCT_W-1:0] nco_cos_product;
    logic signed [RAW_W-1:0] nco_sin_correction;
    logic signed [RAW_W-1:0] nco_cos_correction;
    logic signed [RAW_W-1:0] nco_cos_clamped;
    logic signed [RAW_W-1:0] nco_sin_clamped;

    assign nco_angle = ANGLE_W'((nco_sample_segment[sample].phase + times_small(
        nco_sample_segment[sample].freq, STRIDE * sample
    )) >> ANGLE_LSB);

    always_ff @(posedge data_clk) begin
      if (frame_nco_word_i.active) begin
        nco_angle_q1[sample] <= nco_angle;
      end
    end

    // stage 2: table and slope
    assign nco_delta = {~nco_angle_q1[sample][DELTA_W-1], nco_angle_q1[sample][DELTA_W-2:0]};
    assign nco_fine = DELTA_W'(unsigned'((SLOPE_PRODUCT_W'(signed'(nco_delta)) * SLOPE_PRODUCT_W'(SLOPE)) >>> SLOPE_SHIFT));

    tmg_nco_table u_table_sin (
        .nco_table_index_i(nco_angle_q1[sample][DELTA_W+:INDEX_W]),
        .nco_table_value_o(nco_table_sin)
    );

    tmg_nco_table u_table_cos (
        .nco_table_index_i(~nco_angle_q1[sample][DELTA_W+:INDEX_W]),
        .nco_table_value_o(nco_table_cos)
    );

    always_ff @(posedge data_clk) begin
      if (active_q1) begin
        nco_quadrant_q2[sample] <= nco_angle_q1[sample][ANGLE_W-1-:QUADRANT_W];
        nco_table_sin_q2[sample] <= nco_table_sin;
        nco_table_cos_q2[sample] <= nco_table_cos;
        nco_fine_q2[sample] <= nco_fine;
      end
    end

    // stage 3: first-order correction
    assign nco_sin_product = CORRECTION_PRODUCT_W'(signed'({1'b0, nco_table_cos_q2[sample]})) *
        CORRECTION_PRODUCT_W'(signed'(nco_fine_q2[sample]));
    assign nco_cos_product = CORRECTION_PRODUCT_W'(signed'({1'b0, nco_table_sin_q2[sample]})) *
        CORRECTION_PRODUCT_W'(signed'(nco_fine_q2[sample]));

    // bit 23 of the product stands in for the rounding constant and enters the table add of
    // stage 4 as its carry, so this stage holds the multiply alone
    always_ff @(posedge data_clk) begin
      if (active_q2) begin
        nco_quadrant_q3[sample] <= nco_quadrant_q2[sample];
        nco_table_sin_q3[sample] <= nco_table_sin_q2[sample];
        nco_table_cos_q3[sample] <= nco_table_cos_q2[sample];
        nco_sin_correction_q3[sample] <= nco_sin_product[CORRECTION_PRODUCT_W-1:CORRECTION_SHIFT];
        nco_cos_correction_q3[sample] <= nco_cos_product[CORRECTION_PRODUCT_W-1:CORRECTION_SHIFT];
        nco_sin_round_q3[sample] <= nco_sin_product[CORRECTION_SHIFT-1];
        nco_cos_round_q3[sample] <= nco_cos_product[CORRECTION_SHIFT-1];
      end
    end

    // stage 4: table add
    assign nco_sin_correction = RAW_W'(signed'(nco_sin_correction_q3[sample]));
    assign nco_cos_correction = RAW_W'(signed'(nco_cos_correction_q3[sample]));

    always_ff @(posedge data_clk) begin
      if (active_q3) begin
        nco_quadrant_q4[sample] <= nco_quadrant_q3[sample];
        nco_sin_raw_q4[sample] <= unsigned'(RAW_W'(signed'({1'b0, nco_table_sin_q3[sample]})) +
            nco_sin_correction + RAW_W'(nco_sin_round_q3[sample]));
        nco_cos_raw_q4[sample] <= unsigned'(RAW_W'(signed'({1'b0, nco_table_cos_q3[sample]})) +
            ~nco_cos_correction + RAW_W'(!nco_cos_round_q3[sample]));
      end
    end

    // stage 5: clamp and quadrant
    assign nco_cos_clamped = clamp_nco(signed'(nco_cos_raw_q4[sample]));
    assign nco_sin_clamped = clamp_nco(signed'(nco_sin_raw_q4[sample]));

    always_ff @(posedge data_clk) begin
      if (active_q4) begin
        unique case (nco_quadrant_q4[sample])
          2'd0: begin
            nco_cos_o[sample] <= NCO_W'(unsigned'(nco_cos_clamped));
            nco_sin_o[sample] <= NCO_W'(unsigned'(nco_sin_clamped));
          end
          2'd1: begin
            nco_cos_o[sample] <= NCO_W'(unsigned'(-nco_sin_clamped));
            nco_sin_o[sample] <= NCO_W'(unsigned'(nco_cos_clamped));
          end
          2'd2: begin
            nco_cos_o[sample] <= NCO_W'(unsigned'(-nco_cos_clamped));
            nco_sin_o[sample] <= NCO_W'(unsigned'(-nco_sin_clamped));
          end
          2'd3: begin
            nco_cos_o[sample] <= NCO_W'(unsigned'(nco_sin_clamped));
            nco_sin_o[sample] <= NCO_W'(unsigned'(-nco_cos_clamped));
          end
        endcase
      end
    end
  end

endmodule
