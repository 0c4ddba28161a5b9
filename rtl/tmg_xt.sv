module tmg_xt
  import tmg_pkg::*;
#(
    parameter int unsigned N_OUT = 8
) (
    input  logic                                                   clk,
    input  logic                                                   rst_n,
    input  logic       [N_OUT-1:0][DAC_WORD_W-1:0]                 lane_xt_word_i,
    input  pd_select_t [N_OUT-1:0][PD_SOURCES-1:0]                 pd_xt_select_i,
    input  pd_select_t [N_OUT-1:0][PD_SOURCES-1:0]                 pd_xt_source_i,
    output logic       [N_OUT-1:0][PD_SOURCES-1:0][DAC_WORD_W-1:0] xt_pd_word_o,
    output logic       [N_OUT-1:0][PD_SOURCES-1:0]                 xt_pd_nonzero_o,
    output logic       [N_OUT-1:0][PD_SOURCES-1:0]                 xt_pd_source_nonzero_o,
    output logic       [N_OUT-1:0][PD_SOURCES-1:0][  SAMPLE_W-1:0] xt_pd_precursor_o
);

  logic [N_OUT-1:0] lane_nonzero;
  logic [N_OUT-1:0][DAC_WORD_W-1:0] xt_word_q;
  logic [N_OUT-1:0] xt_nonzero_q;

  // every lane's word, held still while the lane is silent
  always_comb begin
    for (int unsigned lane = 0; lane < N_OUT; lane++) begin
      lane_nonzero[lane] = lane_xt_word_i[lane] != '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xt_word_q <= '0;
      xt_nonzero_q <= '0;
    end else begin
      for (int unsigned lane = 0; lane < N_OUT; lane++) begin
        if (lane_nonzero[lane] || xt_nonzero_q[lane]) begin
          xt_word_q[lane] <= lane_xt_word_i[lane];
          xt_nonzero_q[lane] <= lane_nonzero[lane];
        end
      end
    end
  end

  // selects after the register, so that one word serves the old and the new source of a commit.
  // the word and its flag follow the capture select, and the pre-cursor sample and the flag of
  // its lane follow the select of the set in force
  always_comb begin
    for (int unsigned victim = 0; victim < N_OUT; victim++) begin
      for (int unsigned source = 0; source < PD_SOURCES; source++) begin
        xt_pd_word_o[victim][source] = '0;
        xt_pd_nonzero_o[victim][source] = 1'b0;
        xt_pd_source_nonzero_o[victim][source] = 1'b0;
        xt_pd_precursor_o[victim][source] = '0;
        for (int unsigned lane = 0; lane < N_OUT; lane++) begin
          if (pd_xt_select_i[victim][source].enable &&
              pd_xt_select_i[victim][source].lane == PD_LANE_W'(lane)) begin
            xt_pd_word_o[victim][source] = xt_pd_word_o[victim][source] | xt_word_q[lane];
            xt_pd_nonzero_o[victim][source] = xt_pd_nonzero_o[victim][source] | xt_nonzero_q[lane];
          end
          if (pd_xt_source_i[victim][source].enable &&
              pd_xt_source_i[victim][source].lane == PD_LANE_W'(lane)) begin
            xt_pd_precursor_o[victim][source] = xt_pd_precursor_o[victim][source] |
                xt_word_q[lane][SAMPLE_W-1:0];
            xt_pd_source_nonzero_o[victim][source] = xt_pd_source_nonzero_o[victim][source] |
                xt_nonzero_q[lane];
          end
        end
      end
    end
  end

endmodule
