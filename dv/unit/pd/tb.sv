module tb;
  import tmg_pkg::*;

  localparam int unsigned N_OUT = 3;
  localparam int unsigned MAX_REPORTS = 40;
  localparam int unsigned MAX_SEEDS = 64;

  typedef logic [DAC_WORD_W-1:0] word_t;

  logic clk;
  logic rst_n;
  logic abort;
  logic [N_OUT-1:0][DAC_WORD_W-1:0] mix_word;
  logic [N_OUT-1:0] mix_zero;
  logic [N_OUT-1:0] commit;
  pd_set_t [N_OUT-1:0] shadow;
  pd_select_t [N_OUT-1:0][PD_SOURCES-1:0] xt_select;
  pd_select_t [N_OUT-1:0][PD_SOURCES-1:0] xt_source;
  logic [N_OUT-1:0][PD_SOURCES-1:0][DAC_WORD_W-1:0] xt_word;
  logic [N_OUT-1:0][PD_SOURCES-1:0] xt_nonzero;
  logic [N_OUT-1:0][PD_SOURCES-1:0] xt_source_nonzero;
  logic [N_OUT-1:0][PD_SOURCES-1:0][SAMPLE_W-1:0] xt_precursor;
  logic [N_OUT-1:0][DAC_WORD_W-1:0] dac_data;
  logic [N_OUT-1:0] clip;
  logic [N_OUT-1:0] clk_en;
  pd_select_t [N_OUT-1:0][PD_SOURCES-1:0] range_select;
  pd_select_t [N_OUT-1:0][PD_SOURCES-1:0] range_source;
  logic [N_OUT-1:0][PD_SOURCES-1:0][DAC_WORD_W-1:0] range_word;
  logic [N_OUT-1:0][PD_SOURCES-1:0] range_nonzero;
  logic [N_OUT-1:0][PD_SOURCES-1:0] range_source_nonzero;
  logic [N_OUT-1:0][PD_SOURCES-1:0][SAMPLE_W-1:0] range_precursor;

  tmg_xt #(
      .N_OUT(N_OUT)
  ) u_xt (
      .clk              (clk),
      .rst_n            (rst_n),
      .lane_xt_word_i   (mix_word),
      .pd_xt_select_i   (xt_select),
      .pd_xt_source_i   (xt_source),
      .xt_pd_word_o          (xt_word),
      .xt_pd_nonzero_o       (xt_nonzero),
      .xt_pd_source_nonzero_o(xt_source_nonzero),
      .xt_pd_precursor_o     (xt_precursor)
  );

  // a second crossbar takes selects that the host would refuse, lanes at or
  // above N_OUT and a victim's own lane among them
  tmg_xt #(
      .N_OUT(N_OUT)
  ) u_xt_range (
      .clk              (clk),
      .rst_n            (rst_n),
      .lane_xt_word_i   (mix_word),
      .pd_xt_select_i   (range_select),
      .pd_xt_source_i   (range_source),
      .xt_pd_word_o          (range_word),
      .xt_pd_nonzero_o       (range_nonzero),
      .xt_pd_source_nonzero_o(range_source_nonzero),
      .xt_pd_precursor_o     (range_precursor)
  );

  // the testbench plays the mixers and the host of every lane. the host's commit pulse comes a
  // cycle ahead of the cycle in which the commit acts, which the stimulus gives
  for (genvar lane = 0; lane < N_OUT; lane++) begin : g_lane
    tmg_pd #(
        .N_OUT(N_OUT),
        .LANE (lane)
    ) u_pd (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .host_seq_abort_i      (abort),
        .mix_pd_word_i         (mix_word[lane]),
        .mix_pd_zero_i         (mix_zero[lane]),
        .host_pd_set_i         (shadow[lane]),
        .host_pd_commit_i      (commit[lane]),
        .pd_xt_select_o        (xt_select[lane]),
        .pd_xt_source_o        (xt_source[lane]),
        .xt_pd_word_i          (xt_word[lane]),
        .xt_pd_nonzero_i       (xt_nonzero[lane]),
        .xt_pd_source_nonzero_i(xt_source_nonzero[lane]),
        .xt_pd_precursor_i     (xt_precursor[lane]),
        .pd_dac_data_o         (dac_data[lane]),
        .pd_clip_o             (clip[lane])
    );

    assign clk_en[lane] = u_pd.pd_clk_en;
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // per seed: cycles, words compared, gate checks, mismatches
  int unsigned seed_cycles[MAX_SEEDS];
  int unsigned seed_words[MAX_SEEDS];
  int unsigned seed_gate[MAX_SEEDS];
  int unsigned seed_errors[MAX_SEEDS];
  int seed_number[MAX_SEEDS];
  int unsigned seed_count;
  int unsigned seed_start;
  int unsigned errors;

  function automatic string samples(input word_t word);
    string text;
    text = "";
    for (int j = 0; j < DAC_SAMPLES; j++) begin
      text = {text, $sformatf(" %0d", $signed(word[j*SAMPLE_W+:SAMPLE_W]))};
    end
    return text;
  endfunction

  task automatic report(input int seed, input int cycle, input int lane, input string what);
    errors++;
    seed_errors[seed_count-1]++;
    if (errors <= MAX_REPORTS) $display("seed %0d cycle %0d lane %0d: %s", seed, cycle, lane, what);
  endtask

  string folder;
  int stimulus;
  int expected;

  // one line of the stimulus and expected files, read a line ahead of the cycle it drives
  int line_seed;
  int line_reset;
  int line_abort;
  logic [N_OUT-1:0] line_commit;
  logic [N_OUT-1:0] line_zero;
  word_t line_word[N_OUT];
  pd_set_t line_set[N_OUT];
  pd_select_t [N_OUT-1:0][PD_SOURCES-1:0] line_select;
  pd_select_t [N_OUT-1:0][PD_SOURCES-1:0] line_source;
  word_t line_expect_word[N_OUT];
  int line_expect_clip[N_OUT];
  int line_expect_closed[N_OUT];
  word_t line_range_word[N_OUT][PD_SOURCES];
  int line_range_nonzero[N_OUT][PD_SOURCES];
  int line_range_source_nonzero[N_OUT][PD_SOURCES];
  logic [SAMPLE_W-1:0] line_range_precursor[N_OUT][PD_SOURCES];
  int lines_read;

  task automatic read_line(output bit found);
    int fields;
    found  = 1'b0;
    fields = $fscanf(stimulus, "%d %d %d", line_seed, line_reset, line_abort);
    if (fields <= 0) return;
    if (fields != 3) $fatal(1, "stimulus line %0d unparsed", lines_read + 1);
    for (int lane = 0; lane < N_OUT; lane++) begin
      int commit_value;
      int zero_value;
      fields = $fscanf(stimulus, " %d %d %h %h", commit_value, zero_value, line_word[lane],
                       line_set[lane]);
      if (fields != 4) $fatal(1, "stimulus line %0d unparsed", lines_read + 1);
      line_commit[lane] = commit_value[0];
      line_zero[lane]   = zero_value[0];
      fields = $fscanf(expected, " %h %d %d", line_expect_word[lane], line_expect_clip[lane],
                       line_expect_closed[lane]);
      if (fields != 3) $fatal(1, "expected line %0d unparsed", lines_read + 1);
    end
    for (int victim = 0; victim < N_OUT; victim++) begin
      for (int source = 0; source < PD_SOURCES; source++) begin
        // read into plain words, because coverage builds cannot scan into a packed field
        int select_value;
        int source_value;
        fields = $fscanf(stimulus, " %h %h", select_value, source_value);
        if (fields != 2) $fatal(1, "stimulus line %0d unparsed", lines_read + 1);
        line_select[victim][source] = pd_select_t'(select_value);
        line_source[victim][source] = pd_select_t'(source_value);
        fields = $fscanf(expected, " %h %d %d %h", line_range_word[victim][source],
                         line_range_nonzero[victim][source],
                         line_range_source_nonzero[victim][source],
                         line_range_precursor[victim][source]);
        if (fields != 4) $fatal(1, "expected line %0d unparsed", lines_read + 1);
      end
    end
    lines_read++;
    found = 1'b1;
  endtask

  initial begin
    int seed;
    int cycle;
    bit found;
    pd_set_t set_now[N_OUT];
    word_t expect_word[N_OUT];
    int expect_clip[N_OUT];
    int expect_closed[N_OUT];
    pd_select_t [N_OUT-1:0][PD_SOURCES-1:0] select_now;
    pd_select_t [N_OUT-1:0][PD_SOURCES-1:0] source_now;
    word_t range_expect_word[N_OUT][PD_SOURCES];
    int range_expect_nonzero[N_OUT][PD_SOURCES];
    int range_expect_source_nonzero[N_OUT][PD_SOURCES];
    logic [SAMPLE_W-1:0] range_expect_precursor[N_OUT][PD_SOURCES];

    if (!$value$plusargs("vectors=%s", folder)) $fatal(1, "no +vectors=<folder> given");
    stimulus = $fopen({folder, "/stimulus.txt"}, "r");
    expected = $fopen({folder, "/expected.txt"}, "r");
    if (stimulus == 0 || expected == 0) $fatal(1, "cannot open the files in %s", folder);

    errors = 0;
    seed_count = 0;
    lines_read = 0;
    rst_n = 1'b0;
    abort = 1'b0;
    mix_word = '0;
    mix_zero = '0;
    commit = '0;
    shadow = '0;
    range_select = '0;
    range_source = '0;
    cycle = 0;

    // the fall of rst_n at time 0 can come before the design's processes wait
    // for it, so two clock edges in reset come before the first line
    repeat (2) @(posedge clk);

    read_line(found);
    while (found) begin
      @(negedge clk);
      seed = line_seed;
      rst_n = line_reset[0];
      abort = line_abort[0];
      mix_zero = line_zero;
      select_now = line_select;
      source_now = line_source;
      for (int lane = 0; lane < N_OUT; lane++) begin
        mix_word[lane] = line_word[lane];
        set_now[lane] = line_set[lane];
        expect_word[lane] = line_expect_word[lane];
        expect_clip[lane] = line_expect_clip[lane];
        expect_closed[lane] = line_expect_closed[lane];
        for (int source = 0; source < PD_SOURCES; source++) begin
          range_expect_word[lane][source] = line_range_word[lane][source];
          range_expect_nonzero[lane][source] = line_range_nonzero[lane][source];
          range_expect_source_nonzero[lane][source] = line_range_source_nonzero[lane][source];
          range_expect_precursor[lane][source] = line_range_precursor[lane][source];
        end
      end
      range_select = select_now;
      range_source = source_now;

      // the host pulses a commit in the cycle before it acts, with the shadow set that the
      // commit copies, and holds that set through the cycle in which it acts
      read_line(found);
      for (int lane = 0; lane < N_OUT; lane++) begin
        commit[lane] = found && line_commit[lane];
        shadow[lane] = commit[lane] ? line_set[lane] : set_now[lane];
      end

      if (seed_count == 0 || seed_number[seed_count-1] != seed) begin
        if (seed_count == MAX_SEEDS) $fatal(1, "more than %0d seeds", MAX_SEEDS);
        seed_number[seed_count] = seed;
        seed_cycles[seed_count] = 0;
        seed_words[seed_count] = 0;
        seed_gate[seed_count] = 0;
        seed_errors[seed_count] = 0;
        seed_count++;
        seed_start = cycle;
      end

      // outputs of this cycle
      #1;
      seed_cycles[seed_count-1]++;
      for (int lane = 0; lane < N_OUT; lane++) begin
        seed_words[seed_count-1]++;
        if (dac_data[lane] !== expect_word[lane]) begin
          report(seed, cycle - seed_start, lane, $sformatf("dac_data_o%s, expected%s", samples(dac_data[lane]),
                                              samples(expect_word[lane])));
        end
        if (clip[lane] !== expect_clip[lane][0]) begin
          report(seed, cycle - seed_start, lane, $sformatf("pd_clip_o %b, expected %0d", clip[lane],
                                              expect_clip[lane]));
        end
        if (expect_closed[lane] != 0) begin
          seed_gate[seed_count-1]++;
          if (clk_en[lane] !== 1'b0) begin
            report(seed, cycle - seed_start, lane, $sformatf(
                   "pd_clk_en %b, expected 0 with no reload in the last eight cycles",
                   clk_en[lane]));
          end
        end
      end
      for (int victim = 0; victim < N_OUT; victim++) begin
        for (int source = 0; source < PD_SOURCES; source++) begin
          if (range_word[victim][source] !== range_expect_word[victim][source] ||
              range_nonzero[victim][source] !== range_expect_nonzero[victim][source][0] ||
              range_source_nonzero[victim][source] !==
              range_expect_source_nonzero[victim][source][0] ||
              range_precursor[victim][source] !== range_expect_precursor[victim][source]) begin
            report(seed, cycle - seed_start, victim, $sformatf(
                   "second crossbar, source %0d, select %h and %h: word%s, nonzero %b and %b, pre-cursor %0d, expected word%s, nonzero %0d and %0d, pre-cursor %0d",
                   source + 1, select_now[victim][source], source_now[victim][source],
                   samples(range_word[victim][source]), range_nonzero[victim][source],
                   range_source_nonzero[victim][source],
                   $signed(range_precursor[victim][source]), samples(
                   range_expect_word[victim][source]), range_expect_nonzero[victim][source],
                   range_expect_source_nonzero[victim][source],
                   $signed(range_expect_precursor[victim][source])));
          end
        end
      end
      cycle++;
    end

    if ($fscanf(expected, " %h", expect_word[0]) == 1) $fatal(1, "expected file longer than stimulus");
    if (seed_count == 0) $fatal(1, "no stimulus in %s", folder);
    for (int i = 0; i < seed_count; i++) begin
      $display("seed %0d: %0d cycles, %0d words and clip flags, %0d closed-gate cycles, %0d mismatches",
               seed_number[i], seed_cycles[i], seed_words[i], seed_gate[i], seed_errors[i]);
    end
    if (errors != 0) $fatal(1, "%0d mismatches", errors);
    $display("PASS");
    $finish;
  end

endmodule
