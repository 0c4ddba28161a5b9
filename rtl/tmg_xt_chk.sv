module tmg_xt_chk
  import tmg_pkg::*;
#(
    parameter int unsigned N_OUT = 8
) (
    input logic                                                   clk,
    input logic                                                   rst_n,
    input logic       [N_OUT-1:0][DAC_WORD_W-1:0]                 lane_xt_word_i,
    input pd_select_t [N_OUT-1:0][PD_SOURCES-1:0]                 pd_xt_select_i,
    input pd_select_t [N_OUT-1:0][PD_SOURCES-1:0]                 pd_xt_source_i,
    input logic       [N_OUT-1:0][PD_SOURCES-1:0][DAC_WORD_W-1:0] xt_pd_word_o,
    input logic       [N_OUT-1:0][PD_SOURCES-1:0]                 xt_pd_nonzero_o,
    input logic       [N_OUT-1:0][PD_SOURCES-1:0]                 xt_pd_source_nonzero_o,
    input logic       [N_OUT-1:0][PD_SOURCES-1:0][  SAMPLE_W-1:0] xt_pd_precursor_o,
    input logic       [N_OUT-1:0][DAC_WORD_W-1:0]                 xt_word_q,
    input logic       [N_OUT-1:0]                                 xt_nonzero_q
);

  default clocking cb @(posedge clk);
  endclocking

  // the asynchronous reset only gates the checks here
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // each lane's register and flag, held still while the lane is silent
  for (genvar lane = 0; lane < N_OUT; lane++) begin : g_register
    a_register :
    assert property (xt_word_q[lane] == ($past(rst_n) ? $past(lane_xt_word_i[lane]) : '0));
    a_flag :
    assert property (xt_nonzero_q[lane] == (xt_word_q[lane] != '0));
    a_held :
    assert property (lane_xt_word_i[lane] == '0 && !xt_nonzero_q[lane] |=> $stable(
        xt_word_q[lane]
    ) && !xt_nonzero_q[lane]);
  end

  for (genvar victim = 0; victim < N_OUT; victim++) begin : g_victim
    for (genvar source = 0; source < PD_SOURCES; source++) begin : g_source
      logic word_named;
      logic precursor_named;

      assign word_named = pd_xt_select_i[victim][source].enable &&
          32'(pd_xt_select_i[victim][source].lane) < N_OUT;
      assign precursor_named = pd_xt_source_i[victim][source].enable &&
          32'(pd_xt_source_i[victim][source].lane) < N_OUT;

      a_nonzero :
      assert property (xt_pd_nonzero_o[victim][source] == (xt_pd_word_o[victim][source] != '0));
      a_word_off :
      assert property (!word_named |-> xt_pd_word_o[victim][source] == '0);
      a_precursor_off :
      assert property (!precursor_named |-> xt_pd_precursor_o[victim][source] == '0 &&
          !xt_pd_source_nonzero_o[victim][source]);

      // the named lane's word of the previous cycle, zero in the first cycle after reset, and
      // every output straight from the named lane's register
      for (genvar lane = 0; lane < N_OUT; lane++) begin : g_lane
        logic word_lane;
        logic precursor_lane;

        assign word_lane = word_named && pd_xt_select_i[victim][source].lane == PD_LANE_W'(lane);
        assign precursor_lane = precursor_named &&
            pd_xt_source_i[victim][source].lane == PD_LANE_W'(lane);

        a_word_register :
        assert property (word_lane |-> xt_pd_word_o[victim][source] == xt_word_q[lane] &&
            xt_pd_nonzero_o[victim][source] == xt_nonzero_q[lane]);
        a_precursor_register :
        assert property (precursor_lane |->
            xt_pd_precursor_o[victim][source] == xt_word_q[lane][SAMPLE_W-1:0] &&
            xt_pd_source_nonzero_o[victim][source] == xt_nonzero_q[lane]);
        a_source_nonzero :
        assert property (precursor_lane |-> xt_pd_source_nonzero_o[victim][source] == ($past(
            rst_n
        ) && $past(
            lane_xt_word_i[lane]
        ) != '0));
        a_word :
        assert property (word_named && pd_xt_select_i[victim][source].lane == PD_LANE_W'(lane) |->
            xt_pd_word_o[victim][source] == ($past(
            rst_n
        ) ? $past(
            lane_xt_word_i[lane]
        ) : '0));
        a_precursor :
        assert property (precursor_named &&
            pd_xt_source_i[victim][source].lane == PD_LANE_W'(lane) |->
            xt_pd_precursor_o[victim][source] ==
            ($past(
            rst_n
        ) ? $past(
            lane_xt_word_i[lane][SAMPLE_W-1:0]
        ) : '0));
      end
    end
  end

  c_select_differs :
  cover property (pd_xt_select_i != pd_xt_source_i);

endmodule

bind tmg_xt tmg_xt_chk #(
    .N_OUT(N_OUT)
) u_tmg_xt_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .lane_xt_word_i        (lane_xt_word_i),
    .pd_xt_select_i        (pd_xt_select_i),
    .pd_xt_source_i        (pd_xt_source_i),
    .xt_pd_word_o          (xt_pd_word_o),
    .xt_pd_nonzero_o       (xt_pd_nonzero_o),
    .xt_pd_source_nonzero_o(xt_pd_source_nonzero_o),
    .xt_pd_precursor_o     (xt_pd_precursor_o),
    .xt_word_q             (xt_word_q),
    .xt_nonzero_q          (xt_nonzero_q)
);
