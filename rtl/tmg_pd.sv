module tmg_pd
  import tmg_pkg::*;
#(
    // the lane's place in the build is read by the bound checker alone
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned N_OUT = 8,
    parameter int unsigned LANE  = 0
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        host_seq_abort_i,
    input  logic       [DAC_WORD_W-1:0]                 mix_pd_word_i,
    input  logic                                        mix_pd_zero_i,
    input  pd_set_t                                     host_pd_set_i,
    input  logic                                        host_pd_commit_i,
    output pd_select_t [PD_SOURCES-1:0]                 pd_xt_select_o,
    output pd_select_t [PD_SOURCES-1:0]                 pd_xt_source_o,
    input  logic       [PD_SOURCES-1:0][DAC_WORD_W-1:0] xt_pd_word_i,
    input  logic       [PD_SOURCES-1:0]                 xt_pd_nonzero_i,
    input  logic       [PD_SOURCES-1:0]                 xt_pd_source_nonzero_i,
    input  logic       [PD_SOURCES-1:0][  SAMPLE_W-1:0] xt_pd_precursor_i,
    output logic       [DAC_WORD_W-1:0]                 pd_dac_data_o,
    output logic                                        pd_clip_o
);

  // sample windows of the product stage, oldest sample first
  localparam int unsigned OWN_WINDOW = PD_TAPS - 1 + DAC_SAMPLES;
  localparam int unsigned OWN_TAIL = PD_TAPS - 1 - PD_PRECURSOR - DAC_SAMPLES;
  localparam int unsigned OWN_WORDS = 3;
  localparam int unsigned XT_WINDOW = PD_SOURCE_TAPS - 1 + DAC_SAMPLES;
  localparam int unsigned XT_TAIL = PD_SOURCE_TAPS - 1 - PD_SOURCE_PRECURSOR;

  // sample 7 takes its pre-cursor crosstalk operands straight from the crossbar
  localparam int unsigned LAST_SAMPLE = DAC_SAMPLES - 1;

  // a word stays in the three history words, the tail and the three sum stages
  localparam int unsigned SUM_STAGES = 3;
  localparam int unsigned FLUSH_DEPTH = OWN_WORDS + 1 + SUM_STAGES;
  localparam int unsigned FLUSH_W = $clog2(FLUSH_DEPTH + 1);

  logic commit_q;
  pd_set_t active_set_q;
  pd_select_t [PD_SOURCES-1:0] capture_select_q;
  logic [PD_SOURCES-1:0] source_changed;

  logic zero_q1;
  logic zero_q2;
  logic zero_q3;
  logic zero_q4;
  logic own_nonzero;
  logic xt_nonzero;
  logic flush_reload;
  logic [FLUSH_W-1:0] flush_count_q;
  logic pd_clk_en;
  logic pd_clk;

  logic [OWN_WORDS-1:0][DAC_WORD_W-1:0] own_word_q;
  logic [OWN_TAIL-1:0][SAMPLE_W-1:0] own_tail_q;
  logic [PD_SOURCES-1:0][DAC_WORD_W-1:0] xt_word_q;
  logic [PD_SOURCES-1:0][XT_TAIL-1:0][SAMPLE_W-1:0] xt_tail_q;
  logic [PD_SOURCES-1:0][SAMPLE_W-1:0] xt_precursor;
  logic [OWN_WINDOW-1:0][SAMPLE_W-1:0] own_window;
  logic [PD_SOURCES-1:0][XT_WINDOW-1:0][SAMPLE_W-1:0] xt_window;

  logic [PD_SOURCES-1:0][PD_SOURCE_TAPS-1:0][PD_COEF_W-1:0] source_tap;
  logic [DAC_SAMPLES-1:0][SAMPLE_W-1:0] sum_sample;
  logic [DAC_SAMPLES-1:0] sum_clip;

  // coefficient sets. the host's commit pulse comes a cycle ahead of the commit cycle, and the
  // shadow set holds still over both cycles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_set_q <= pd_identity_set();
    end else if (commit_q) begin
      active_set_q <= host_pd_set_i;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_q <= 1'b0;
    end else begin
      commit_q <= host_pd_commit_i;
    end
  end

  // the crossbar captures the new source's word from the commit cycle on, while the old set's
  // last word still takes its pre-cursor sample from the old source
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      // the identity set has both sources off
      capture_select_q <= '0;
    end else if (host_pd_commit_i) begin
      for (int unsigned source = 0; source < PD_SOURCES; source++) begin
        capture_select_q[source] <= host_pd_set_i.source[source].select;
      end
    end
  end

  always_comb begin
    for (int unsigned source = 0; source < PD_SOURCES; source++) begin
      source_changed[source] = commit_q &&
          (capture_select_q[source] != active_set_q.source[source].select);
      pd_xt_select_o[source] = capture_select_q[source];
      pd_xt_source_o[source] = active_set_q.source[source].select;
    end
  end

  // zero flags of the words in flight, set by reset so that sums of the unreset stages never
  // reach the port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zero_q1 <= 1'b1;
      zero_q2 <= 1'b1;
      zero_q3 <= 1'b1;
      zero_q4 <= 1'b1;
    end else begin
      zero_q1 <= mix_pd_zero_i;
      zero_q2 <= zero_q1;
      zero_q3 <= zero_q2;
      zero_q4 <= zero_q3;
    end
  end

  // clock gate and flush count. reset opens the gate because a simulation that starts in reset
  // gives the asynchronous clears no edge, and the clock must clear the registers instead.
  always_comb begin
    for (int unsigned source = 0; source < PD_SOURCES; source++) begin
      xt_precursor[source] = zero_q1 ? '0 : xt_pd_precursor_i[source];
    end
    own_nonzero = !mix_pd_zero_i && (mix_pd_word_i != '0);
    xt_nonzero = !zero_q1 && ((xt_pd_nonzero_i != '0) || (xt_pd_source_nonzero_i != '0));
    flush_reload = own_nonzero || xt_nonzero || host_seq_abort_i;
    pd_clk_en = !rst_n || own_nonzero || xt_nonzero || (flush_count_q != '0);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_count_q <= FLUSH_W'(FLUSH_DEPTH);
    end else if (flush_reload) begin
      flush_count_q <= FLUSH_W'(FLUSH_DEPTH);
    end else if (flush_count_q != '0) begin
      flush_count_q <= flush_count_q - 1'b1;
    end
  end

  tmg_clk_gate u_gate_pd (
      .clk    (clk),
      .en     (pd_clk_en),
      .test_en(1'b0),
      .gclk   (pd_clk)
  );

  // sample history, cleared by reset because samples before it count as zero
  always_ff @(posedge pd_clk or negedge rst_n) begin
    if (!rst_n) begin
      own_word_q <= '0;
      own_tail_q <= '0;
      xt_word_q  <= '0;
      xt_tail_q  <= '0;
    end else begin
      own_word_q[0] <= mix_pd_zero_i ? '0 : mix_pd_word_i;
      for (int unsigned word = 1; word < OWN_WORDS; word++) begin
        own_word_q[word] <= own_word_q[word-1];
      end
      own_tail_q <= own_word_q[OWN_WORDS-1][DAC_WORD_W-1-:OWN_TAIL*SAMPLE_W];
      for (int unsigned source = 0; source < PD_SOURCES; source++) begin
        xt_word_q[source] <= zero_q1 ? '0 : xt_pd_word_i[source];
        if (source_changed[source]) begin
          xt_tail_q[source] <= '0;
        end else begin
          xt_tail_q[source] <= xt_word_q[source][DAC_WORD_W-1-:XT_TAIL*SAMPLE_W];
        end
      end
    end
  end

  assign own_window = {
    own_word_q[0][PD_PRECURSOR*SAMPLE_W-1:0], own_word_q[1], own_word_q[2], own_tail_q
  };

  for (genvar source = 0; source < PD_SOURCES; source++) begin : g_window
    assign xt_window[source] = {xt_precursor[source], xt_word_q[source], xt_tail_q[source]};
  end

  // products, sums, round and saturate, per output sample
  always_comb begin
    for (int unsigned source = 0; source < PD_SOURCES; source++) begin
      source_tap[source] = active_set_q.source[source].tap;
    end
  end

  for (genvar sample = 0; sample < DAC_SAMPLES; sample ++) begin : g_sample
    logic [PD_TAPS-1:0][SAMPLE_W-1:0] own_operand;
    logic [PD_SOURCES-1:0][PD_SOURCE_TAPS-1:0][SAMPLE_W-1:0] source_operand;

    always_comb begin
      for (int unsigned tap = 0; tap < PD_TAPS; tap++) begin
        own_operand[tap] = own_window[sample+PD_TAPS-1-tap];
      end
      for (int unsigned source = 0; source < PD_SOURCES; source++) begin
        for (int unsigned tap = 0; tap < PD_SOURCE_TAPS; tap++) begin
          source_operand[source][tap] = xt_window[source][sample+PD_SOURCE_TAPS-1-tap];
        end
      end
    end

    tmg_pd_sample #(
        .LAST(sample == LAST_SAMPLE)
    ) u_sample (
        .clk                   (pd_clk),
        .pd_sample_own_i       (own_operand),
        .pd_sample_source_i    (source_operand),
        .pd_sample_tap_i       (active_set_q.tap),
        .pd_sample_source_tap_i(source_tap),
        .pd_sample_value_o     (sum_sample[sample]),
        .pd_sample_clip_o      (sum_clip[sample])
    );
  end

  // output register, zero for a muted or disabled word
  always_ff @(posedge pd_clk or negedge rst_n) begin
    if (!rst_n) begin
      pd_dac_data_o <= '0;
    end else begin
      pd_dac_data_o <= zero_q4 ? '0 : sum_sample;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pd_clip_o <= 1'b0;
    end else if (pd_clk_en) begin
      pd_clip_o <= !zero_q4 && (sum_clip != '0);
    end
  end

endmodule
