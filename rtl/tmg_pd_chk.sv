module tmg_pd_chk
  import tmg_pkg::*;
#(
    parameter int unsigned N_OUT = 8,
    parameter int unsigned LANE = 0,
    parameter int unsigned FLUSH_W = 3,
    parameter int unsigned OWN_WORDS = 3,
    parameter int unsigned OWN_TAIL = 3,
    parameter int unsigned XT_TAIL = 2
) (
    input logic                                                      clk,
    input logic                                                      rst_n,
    input logic                                                      host_seq_abort_i,
    input logic       [DAC_WORD_W-1:0]                               mix_pd_word_i,
    input logic                                                      mix_pd_zero_i,
    input pd_set_t                                                   host_pd_set_i,
    input logic                                                      host_pd_commit_i,
    input pd_select_t [PD_SOURCES-1:0]                               pd_xt_select_o,
    input pd_select_t [PD_SOURCES-1:0]                               pd_xt_source_o,
    input logic       [PD_SOURCES-1:0]                               xt_pd_nonzero_i,
    input logic       [PD_SOURCES-1:0]                               xt_pd_source_nonzero_i,
    input logic       [PD_SOURCES-1:0][  SAMPLE_W-1:0]               xt_pd_precursor_i,
    input logic       [DAC_WORD_W-1:0]                               pd_dac_data_o,
    input logic                                                      pd_clip_o,
    input logic                                                      commit_q,
    input pd_set_t                                                   active_set_q,
    input pd_select_t [PD_SOURCES-1:0]                               capture_select_q,
    input logic                                                      zero_q1,
    input logic       [   FLUSH_W-1:0]                               flush_count_q,
    input logic                                                      pd_clk_en,
    input logic       [ OWN_WORDS-1:0][DAC_WORD_W-1:0]               own_word_q,
    input logic       [  OWN_TAIL-1:0][  SAMPLE_W-1:0]               own_tail_q,
    input logic       [PD_SOURCES-1:0][DAC_WORD_W-1:0]               xt_word_q,
    input logic       [PD_SOURCES-1:0][   XT_TAIL-1:0][SAMPLE_W-1:0] xt_tail_q
);

  // the own taps reach two words back, and the last word then takes the latency to the port
  localparam int unsigned FLUSH_DEPTH = 2 + PD_LATENCY;
  localparam logic [SAMPLE_W-1:0] SAMPLE_MAX = SAMPLE_W'((1 << (SAMPLE_W - 1)) - 1);
  localparam logic [SAMPLE_W-1:0] SAMPLE_MIN = SAMPLE_W'(1 << (SAMPLE_W - 1));

  default clocking cb @(posedge clk);
  endclocking

  // the asynchronous reset only gates the checks here
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  pd_set_t identity;
  logic is_identity;
  logic own_nonzero;
  logic xt_nonzero;
  logic reload;
  logic [PD_SOURCES-1:0] source_changed;
  logic [DAC_SAMPLES-1:0] sample_full_scale;
  logic [DAC_SAMPLES-1:0] sample_empty;
  logic [FLUSH_W-1:0] reset_age_q;
  logic [FLUSH_W-1:0] commit_age_q;
  pd_select_t [PD_SOURCES-1:0] select_before_q;

  always_comb begin
    identity = '0;
    identity.tap[PD_PRECURSOR] = PD_COEF_W'(1) << PD_FRAC_W;
    is_identity = active_set_q == identity;
    own_nonzero = !mix_pd_zero_i && (mix_pd_word_i != '0);
    xt_nonzero = !zero_q1 && ((xt_pd_nonzero_i != '0) || (xt_pd_source_nonzero_i != '0));
    reload = own_nonzero || xt_nonzero || host_seq_abort_i;
    for (int unsigned source = 0; source < PD_SOURCES; source++) begin
      source_changed[source] = select_before_q[source] != active_set_q.source[source].select;
    end
    for (int unsigned sample = 0; sample < DAC_SAMPLES; sample ++) begin
      sample_full_scale[sample] = pd_dac_data_o[sample*SAMPLE_W+:SAMPLE_W] == SAMPLE_MAX ||
          pd_dac_data_o[sample*SAMPLE_W+:SAMPLE_W] == SAMPLE_MIN;
    end
  end

  // the shadow selects of the cycle before, those of the host's commit pulse in the commit cycle
  always_ff @(posedge clk) begin
    for (int unsigned source = 0; source < PD_SOURCES; source++) begin
      select_before_q[source] <= host_pd_set_i.source[source].select;
    end
  end

  // cycles since reset, and since the last commit or reset, counted up to the flush depth
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_age_q  <= '0;
      commit_age_q <= '0;
    end else begin
      if (reset_age_q != FLUSH_W'(FLUSH_DEPTH)) begin
        reset_age_q <= reset_age_q + 1'b1;
      end
      if (commit_q) begin
        commit_age_q <= '0;
      end else if (commit_age_q != FLUSH_W'(FLUSH_DEPTH)) begin
        commit_age_q <= commit_age_q + 1'b1;
      end
    end
  end

  // flush counter and gate
  a_count_reset :
  assert property (reset_age_q == '0 |-> flush_count_q == FLUSH_W'(FLUSH_DEPTH));
  // disable iff reads rst_n as it is, so the steps also wait for its sampled value, which a
  // reset released by a synchronizer on this clock gives one edge later
  a_count_reload :
  assert property (rst_n && reload |=> flush_count_q == FLUSH_W'(FLUSH_DEPTH));
  a_count_down :
  assert property (rst_n && !reload && flush_count_q != '0 |=> flush_count_q == $past(
      flush_count_q
  ) - 1'b1);
  a_count_empty :
  assert property (rst_n && !reload && flush_count_q == '0 |=> flush_count_q == '0);
  a_enable :
  assert property (pd_clk_en == (own_nonzero || xt_nonzero || flush_count_q != '0));
  a_enable_known :
  assert property (!$isunknown(pd_clk_en));

  // sum registers of each sample
  for (genvar sample = 0; sample < DAC_SAMPLES; sample ++) begin : g_sample
    if (sample == DAC_SAMPLES - 1) begin : g_last
      assign sample_empty[sample] = tmg_pd.g_sample[sample].u_sample.sum_term_q3 == '0 &&
          tmg_pd.g_sample[sample].u_sample.sum_group_q4 == '0 &&
          tmg_pd.g_sample[sample].u_sample.g_precursor.sum_precursor_q3 == '0 &&
          tmg_pd.g_sample[sample].u_sample.g_precursor.sum_precursor_q4 == '0;
    end else begin : g_inner
      assign sample_empty[sample] = tmg_pd.g_sample[sample].u_sample.sum_term_q3 == '0 &&
          tmg_pd.g_sample[sample].u_sample.sum_group_q4 == '0;
    end
  end

  // the clock stops only with every gated register at zero
  a_closed_empty :
  assert property (!pd_clk_en |-> own_word_q == '0 && own_tail_q == '0 && xt_word_q == '0 &&
      xt_tail_q == '0 && sample_empty == '1 && pd_dac_data_o == '0);

  // commits. the host's pulse comes in the handshake cycle, the lane's own register acts in the
  // next, and the shadow set holds still over both
  a_commit_spacing :
  assert property (host_pd_commit_i |=> !host_pd_commit_i);
  a_commit_register :
  assert property (commit_q == ($past(rst_n) && $past(host_pd_commit_i)));
  a_commit_shadow :
  assert property (host_pd_commit_i |=> $stable(host_pd_set_i));
  a_commit_copy :
  assert property (commit_q |=> active_set_q == $past(host_pd_set_i));
  a_set_held :
  assert property (!commit_q |=> $stable(active_set_q));

  // the crossbar selects are registers. the capture select names the new source from the commit
  // cycle, the pre-cursor select from the cycle after it
  for (genvar source = 0; source < PD_SOURCES; source++) begin : g_source
    a_select_register :
    assert property (pd_xt_select_o[source] == capture_select_q[source]);
    a_select_commit :
    assert property (commit_q |-> pd_xt_select_o[source] == select_before_q[source]);
    a_select_in_force :
    assert property (!commit_q |-> pd_xt_select_o[source] == active_set_q.source[source].select);
    a_select_change :
    assert property (!$stable(pd_xt_select_o[source]) |-> $past(host_pd_commit_i));
    a_source :
    assert property (pd_xt_source_o[source] == active_set_q.source[source].select);
    a_source_change :
    assert property (!$stable(pd_xt_source_o[source]) |-> $past(commit_q));
    // only where the instance is told its lane
    if (LANE < N_OUT) begin : g_own_lane
      a_not_own_lane :
      assert property (host_pd_commit_i && host_pd_set_i.source[source].select.enable |->
          host_pd_set_i.source[source].select.lane != PD_LANE_W'(LANE));
    end
    // the crossbar gives nothing for a source that is off or outside the build
    a_xt_word_off :
    assert property (!(pd_xt_select_o[source].enable &&
        32'(pd_xt_select_o[source].lane) < N_OUT) |-> !xt_pd_nonzero_i[source]);
    a_xt_precursor_off :
    assert property (!(pd_xt_source_o[source].enable &&
        32'(pd_xt_source_o[source].lane) < N_OUT) |-> xt_pd_precursor_i[source] == '0 &&
        !xt_pd_source_nonzero_i[source]);
    // the history of a source whose lane or enable the commit changes is zero in the next cycle
    a_history_cleared :
    assert property (commit_q && source_changed[source] |=> xt_tail_q[source] == '0);

    c_source_moved :
    cover property (commit_q && source_changed[source] && xt_pd_nonzero_i[source]);
    c_old_source_reload :
    cover property (commit_q && source_changed[source] && !xt_pd_nonzero_i[source] &&
        xt_pd_source_nonzero_i[source] && !zero_q1);
  end

  // output words
  a_reset_zero :
  assert property (reset_age_q < FLUSH_W'(PD_LATENCY) |-> pd_dac_data_o == '0 && !pd_clip_o);
  a_zero_word :
  assert property (mix_pd_zero_i |-> ##PD_LATENCY pd_dac_data_o == '0 && !pd_clip_o);
  a_identity :
  assert property (is_identity && commit_age_q == FLUSH_W'(FLUSH_DEPTH) |-> pd_dac_data_o == ($past(
      mix_pd_zero_i, PD_LATENCY
  ) ? '0 : $past(
      mix_pd_word_i, PD_LATENCY
  )));
  a_clip_full_scale :
  assert property (pd_clip_o |-> sample_full_scale != '0);

  c_gate_close :
  cover property (own_nonzero ##1 !reload [* FLUSH_DEPTH] ##1 !pd_clk_en);
  c_xt_reload :
  cover property (xt_nonzero && !own_nonzero && flush_count_q == '0);
  c_clip :
  cover property (pd_clip_o);

endmodule

bind tmg_pd tmg_pd_chk #(
    .N_OUT    (N_OUT),
    .LANE     (LANE),
    .FLUSH_W  (FLUSH_W),
    .OWN_WORDS(OWN_WORDS),
    .OWN_TAIL (OWN_TAIL),
    .XT_TAIL  (XT_TAIL)
) u_tmg_pd_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .host_seq_abort_i      (host_seq_abort_i),
    .mix_pd_word_i         (mix_pd_word_i),
    .mix_pd_zero_i         (mix_pd_zero_i),
    .host_pd_set_i         (host_pd_set_i),
    .host_pd_commit_i      (host_pd_commit_i),
    .pd_xt_select_o        (pd_xt_select_o),
    .pd_xt_source_o        (pd_xt_source_o),
    .xt_pd_nonzero_i       (xt_pd_nonzero_i),
    .xt_pd_source_nonzero_i(xt_pd_source_nonzero_i),
    .xt_pd_precursor_i     (xt_pd_precursor_i),
    .pd_dac_data_o         (pd_dac_data_o),
    .pd_clip_o             (pd_clip_o),
    .commit_q              (commit_q),
    .active_set_q          (active_set_q),
    .capture_select_q      (capture_select_q),
    .zero_q1               (zero_q1),
    .flush_count_q         (flush_count_q),
    .pd_clk_en             (pd_clk_en),
    .own_word_q            (own_word_q),
    .own_tail_q            (own_tail_q),
    .xt_word_q             (xt_word_q),
    .xt_tail_q             (xt_tail_q)
);
