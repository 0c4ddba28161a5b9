module tmg_pd_sample
  import tmg_pkg::*;
#(
    parameter bit LAST = 1'b0
) (
    input  logic                                                     clk,
    input  logic [   PD_TAPS-1:0][      SAMPLE_W-1:0]                pd_sample_own_i,
    input  logic [PD_SOURCES-1:0][PD_SOURCE_TAPS-1:0][ SAMPLE_W-1:0] pd_sample_source_i,
    input  logic [   PD_TAPS-1:0][     PD_COEF_W-1:0]                pd_sample_tap_i,
    input  logic [PD_SOURCES-1:0][PD_SOURCE_TAPS-1:0][PD_COEF_W-1:0] pd_sample_source_tap_i,
    output logic [  SAMPLE_W-1:0]                                    pd_sample_value_o,
    output logic                                                     pd_sample_clip_o
);

  // products in pairs, the pre-cursor crosstalk products as the last pair
  localparam int unsigned PRODUCTS = PD_TAPS + PD_SOURCES * PD_SOURCE_TAPS;
  localparam int unsigned TERMS = PRODUCTS / 2;
  localparam int unsigned GROUP_TERMS = 4;
  localparam int unsigned GROUPS = TERMS / GROUP_TERMS;

  localparam int unsigned PRODUCT_W = 2 * PD_COEF_W;
  localparam int unsigned TERM_W = PRODUCT_W + 1;
  localparam int unsigned GROUP_W = TERM_W + 2;
  localparam int unsigned SUM_W = GROUP_W + 1;
  localparam logic signed [SUM_W-1:0] SUM_ROUND = SUM_W'(1) <<< (PD_FRAC_W - 1);
  localparam logic signed [SUM_W-1:0] SAMPLE_MAX = SUM_W'((1 << (SAMPLE_W - 1)) - 1);
  localparam logic signed [SUM_W-1:0] SAMPLE_MIN = -SAMPLE_MAX - 1;

  function automatic int unsigned xt_product(int unsigned source, int unsigned tap);
    if (tap == 0) return PRODUCTS - PD_SOURCES + source;
    return PD_TAPS + source * (PD_SOURCE_TAPS - 1) + tap - 1;
  endfunction

  logic [PRODUCTS-1:0][PD_COEF_W-1:0] coef;
  logic [PRODUCTS-1:0][SAMPLE_W-1:0] operand;
  logic [PRODUCTS-1:0][PRODUCT_W-1:0] product;
  logic [TERMS-1:0][TERM_W-1:0] term;
  logic [TERMS-1:0][TERM_W-1:0] sum_term_q3;
  logic [GROUPS-1:0][GROUP_W-1:0] group;
  logic [GROUPS-1:0][GROUP_W-1:0] sum_group_q4;
  logic signed [SUM_W-1:0] sum_precursor;
  logic signed [SUM_W-1:0] sum;
  logic signed [SUM_W-1:0] scaled;

  // products
  always_comb begin
    for (int unsigned tap = 0; tap < PD_TAPS; tap++) begin
      coef[tap] = pd_sample_tap_i[tap];
      operand[tap] = pd_sample_own_i[tap];
    end
    for (int unsigned source = 0; source < PD_SOURCES; source++) begin
      for (int unsigned tap = 0; tap < PD_SOURCE_TAPS; tap++) begin
        coef[xt_product(source, tap)] = pd_sample_source_tap_i[source][tap];
        operand[xt_product(source, tap)] = pd_sample_source_i[source][tap];
      end
    end
  end

  for (genvar index = 0; index < PRODUCTS; index++) begin : g_product
    logic signed [PRODUCT_W-1:0] signed_product;

    assign signed_product = PRODUCT_W'(signed'(coef[index])) * PRODUCT_W'(signed'(operand[index]));
    assign product[index] = unsigned'(signed_product);
  end

  // pair sums. in the last sample the pre-cursor crosstalk operands come straight from the
  // crossbar, so its two pre-cursor products are registered without an add
  always_comb begin
    for (int unsigned index = 0; index < TERMS; index++) begin
      term[index] = unsigned'(TERM_W'(signed'(product[2*index])) +
                              TERM_W'(signed'(product[2*index+1])));
    end
    if (LAST) begin
      term[TERMS-1] = unsigned'(TERM_W'(signed'(product[PRODUCTS-2])));
    end
  end

  always_ff @(posedge clk) begin
    sum_term_q3 <= term;
  end

  // group sums
  always_comb begin
    for (int unsigned index = 0; index < GROUPS; index++) begin
      group[index] = '0;
      for (int unsigned part = 0; part < GROUP_TERMS; part++) begin
        group[index] = unsigned'(signed'(group[index]) +
                                 GROUP_W'(signed'(sum_term_q3[GROUP_TERMS*index+part])));
      end
    end
  end

  always_ff @(posedge clk) begin
    sum_group_q4 <= group;
  end

  if (LAST) begin : g_precursor
    logic [PRODUCT_W-1:0] sum_precursor_q3;
    logic [PRODUCT_W-1:0] sum_precursor_q4;

    always_ff @(posedge clk) begin
      sum_precursor_q3 <= product[PRODUCTS-1];
      sum_precursor_q4 <= sum_precursor_q3;
    end

    assign sum_precursor = SUM_W'(signed'(sum_precursor_q4));
  end else begin : g_no_precursor
    assign sum_precursor = '0;
  end

  // final sum, round and saturate
  always_comb begin
    sum = SUM_ROUND;
    for (int unsigned index = 0; index < GROUPS; index++) begin
      sum = sum + SUM_W'(signed'(sum_group_q4[index]));
    end
    if (LAST) begin
      sum = sum + sum_precursor;
    end
    scaled = sum >>> PD_FRAC_W;
    pd_sample_clip_o = (scaled > SAMPLE_MAX) || (scaled < SAMPLE_MIN);
    if (scaled > SAMPLE_MAX) pd_sample_value_o = SAMPLE_W'(unsigned'(SAMPLE_MAX));
    else if (scaled < SAMPLE_MIN) pd_sample_value_o = SAMPLE_W'(unsigned'(SAMPLE_MIN));
    else pd_sample_value_o = SAMPLE_W'(unsigned'(scaled));
  end

endmodule
