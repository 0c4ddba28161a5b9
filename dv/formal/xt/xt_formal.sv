module xt_formal
  import tmg_pkg::*;
#(
    parameter int unsigned N_OUT = 3
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic       [N_OUT-1:0][DAC_WORD_W-1:0] lane_xt_word_i,
    input pd_select_t [N_OUT-1:0][PD_SOURCES-1:0] pd_xt_select_i,
    input pd_select_t [N_OUT-1:0][PD_SOURCES-1:0] pd_xt_source_i
);

  logic started_q = 1'b0;

  logic [N_OUT-1:0][PD_SOURCES-1:0][DAC_WORD_W-1:0] xt_pd_word;
  logic [N_OUT-1:0][PD_SOURCES-1:0] xt_pd_nonzero;
  logic [N_OUT-1:0][PD_SOURCES-1:0] xt_pd_source_nonzero;
  logic [N_OUT-1:0][PD_SOURCES-1:0][SAMPLE_W-1:0] xt_pd_precursor;

  // each lane's word of the previous cycle, zero after a reset cycle
  logic [N_OUT-1:0][DAC_WORD_W-1:0] last_word_q;

  // a silent lane with a zero register in the previous cycle, and its register then
  logic [N_OUT-1:0] silent_q;
  logic [N_OUT-1:0][DAC_WORD_W-1:0] register_before_q;

  // the first cycle is a reset cycle, and a reset may come in any later cycle
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  tmg_xt #(
      .N_OUT(N_OUT)
  ) u_xt (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .lane_xt_word_i        (lane_xt_word_i),
      .pd_xt_select_i        (pd_xt_select_i),
      .pd_xt_source_i        (pd_xt_source_i),
      .xt_pd_word_o          (xt_pd_word),
      .xt_pd_nonzero_o       (xt_pd_nonzero),
      .xt_pd_source_nonzero_o(xt_pd_source_nonzero),
      .xt_pd_precursor_o     (xt_pd_precursor)
  );

  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < N_OUT; lane++) begin
      last_word_q[lane] <= rst_n ? lane_xt_word_i[lane] : '0;
      silent_q[lane] <= rst_n && lane_xt_word_i[lane] == '0 && !u_xt.xt_nonzero_q[lane];
      register_before_q[lane] <= u_xt.xt_word_q[lane];
    end
  end

  // registers
  always_comb begin
    if (rst_n) begin
      for (int unsigned lane = 0; lane < N_OUT; lane++) begin
        assert (u_xt.xt_word_q[lane] == last_word_q[lane]);
        assert (u_xt.xt_nonzero_q[lane] == (u_xt.xt_word_q[lane] != '0));
        if (silent_q[lane]) begin
          assert (u_xt.xt_word_q[lane] == register_before_q[lane] && !u_xt.xt_nonzero_q[lane]);
        end
      end
    end
  end

  // delivered words, flags and pre-cursor samples, each the named lane's register
  always_comb begin
    if (rst_n) begin
      for (int unsigned victim = 0; victim < N_OUT; victim++) begin
        for (int unsigned source = 0; source < PD_SOURCES; source++) begin
          pd_select_t selected;
          pd_select_t in_force;
          logic [DAC_WORD_W-1:0] expected_word;
          logic [SAMPLE_W-1:0] expected_precursor;
          logic expected_source_nonzero;

          selected = pd_xt_select_i[victim][source];
          in_force = pd_xt_source_i[victim][source];
          expected_word = '0;
          expected_precursor = '0;
          expected_source_nonzero = 1'b0;
          if (selected.enable && 32'(selected.lane) < N_OUT) begin
            expected_word = last_word_q[selected.lane];
            assert (xt_pd_word[victim][source] == u_xt.xt_word_q[selected.lane]);
            assert (xt_pd_nonzero[victim][source] == u_xt.xt_nonzero_q[selected.lane]);
          end
          if (in_force.enable && 32'(in_force.lane) < N_OUT) begin
            expected_precursor = last_word_q[in_force.lane][SAMPLE_W-1:0];
            expected_source_nonzero = last_word_q[in_force.lane] != '0;
            assert (xt_pd_precursor[victim][source] == u_xt.xt_word_q[in_force.lane][SAMPLE_W-1:0]);
            assert (xt_pd_source_nonzero[victim][source] == u_xt.xt_nonzero_q[in_force.lane]);
          end

          assert (xt_pd_word[victim][source] == expected_word);
          assert (xt_pd_nonzero[victim][source] == (xt_pd_word[victim][source] != '0));
          assert (xt_pd_precursor[victim][source] == expected_precursor);
          assert (xt_pd_source_nonzero[victim][source] == expected_source_nonzero);
        end
      end
    end
  end

endmodule
