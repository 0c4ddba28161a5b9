`timescale 1ns / 1ps

module tb;
  import tmg_pkg::*;

  // clock of 3.125 ns, rising edge n at 3.125 n + 1.562 ns
  localparam realtime HIGH_DELAY = 1.562ns;
  localparam realtime LOW_DELAY = 1.563ns;
  localparam realtime PERIOD = 3.125ns;

  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned WATCHDOG_CYCLES = 100000;

  // envelope load, 16 rows of bank 1 on both lanes
  localparam int unsigned ENV_LOAD_ROWS = 16;
  localparam int unsigned BEATS_PER_ROW = ENV_ROW_BITS / AXI_DATA_W;
  localparam int unsigned POINTS_PER_BEAT = AXI_DATA_W / (2 * SAMPLE_W);
  localparam int unsigned BANK_BEAT_BIT = ENV_ROW_W + $clog2(BEATS_PER_ROW);
  localparam int unsigned LOAD_BANK = 1;

  // pulse stream: two slots back to back, one frame each
  localparam int unsigned PULSE_LEN = 64;
  localparam int unsigned PERIOD_SAMPLES = PULSE_LEN;
  localparam int unsigned VZ_OFFSET = 29;
  localparam int unsigned FREQ_OFFSET = 37;
  localparam int unsigned FIRST_PULSE_DELAY = 64;
  localparam int unsigned INSERT_LEAD = 48;
  localparam int unsigned QUEUE_LIMIT = 24;

  localparam logic [FREQ_W-1:0] FREQ_A = 40'h0A3D70A3D7;
  localparam logic [FREQ_W-1:0] FREQ_B0 = 40'h1999999999;
  localparam logic [FREQ_W-1:0] FREQ_B1 = 40'h1C71C71C71;
  localparam logic [PHASE_W-1:0] PHASE_B = 40'h2000000000;
  localparam logic [PHASE_W-1:0] VZ_STEP = 40'h4000000000;
  localparam logic [AMP_W-1:0] AMP_A = 16'h4000;
  localparam logic [AMP_W-1:0] AMP_B = 16'h6000;

  // lanes of the crossbar model
  localparam int unsigned LANES = 3;
  localparam int unsigned PLAY_LANE = 0;
  localparam int unsigned PREDISTORT_LANE = 2;

  // line equalizer of the predistorting lane, Q2.14, with four pre-cursor taps, and its
  // canceller of the playing lane
  localparam logic signed [PD_COEF_W-1:0] EQUALIZER_TAP[PD_TAPS] = '{
      -16'sd41,
      16'sd98,
      -16'sd262,
      -16'sd1065,
      16'sd18924,
      -16'sd1638,
      -16'sd557,
      16'sd246,
      -16'sd180,
      16'sd115,
      -16'sd82,
      16'sd66,
      -16'sd49,
      16'sd33,
      -16'sd25,
      16'sd16
  };
  localparam logic signed [PD_COEF_W-1:0] CANCEL_TAP[PD_SOURCE_TAPS] = '{
      -16'sd49,
      -16'sd475,
      16'sd213,
      -16'sd98
  };

  // own and source words kept for the sample rule, index 0 the newest. The output word of the
  // word before the newest leaves the lane PD_LATENCY - 1 cycles later.
  localparam int unsigned CHECK_WORDS = 4;
  localparam int unsigned CHECK_DELAY = PD_LATENCY - 1;
  localparam longint SAMPLE_MAX = (longint'(1) <<< (SAMPLE_W - 1)) - 1;
  localparam longint SAMPLE_MIN = -SAMPLE_MAX - 1;

  logic clk;
  logic rst_n;
  logic [TIME_W-1:0] timebase;
  logic play_insert;
  tq_entry_t play_entry;
  logic idle_insert;
  tq_entry_t idle_entry;
  logic lane_enable;
  logic bank_sel;
  mem_req_t mem_req;
  tq_free_t [TQ_RELEASE-1:0] play_free;
  tq_free_t [TQ_RELEASE-1:0] idle_free;
  mem_rsp_t play_mem_rsp;
  mem_rsp_t idle_mem_rsp;
  lane_status_t play_status;
  lane_status_t idle_status;
  logic [DAC_WORD_W-1:0] play_dac;
  logic [DAC_WORD_W-1:0] idle_dac;
  logic predistort_commit;
  tq_free_t [TQ_RELEASE-1:0] predistort_free;
  mem_rsp_t predistort_mem_rsp;
  lane_status_t predistort_status;
  logic [DAC_WORD_W-1:0] predistort_dac;

  // The playing and idle lanes keep the identity set. The predistorting lane commits the
  // equalizer with source 1 on the playing lane. The crossbar register is modelled here.
  pd_set_t pd_identity;
  pd_set_t pd_equalizer;
  logic [LANES-1:0] clip;
  logic [LANES-1:0][DAC_WORD_W-1:0] xt_word;
  logic [LANES-1:0][DAC_WORD_W-1:0] xt_word_q;
  pd_select_t [LANES-1:0][PD_SOURCES-1:0] xt_select;
  pd_select_t [LANES-1:0][PD_SOURCES-1:0] xt_source;
  logic [LANES-1:0][PD_SOURCES-1:0][DAC_WORD_W-1:0] xt_lane_word;
  logic [LANES-1:0][PD_SOURCES-1:0] xt_lane_nonzero;
  logic [LANES-1:0][PD_SOURCES-1:0] xt_lane_source_nonzero;
  logic [LANES-1:0][PD_SOURCES-1:0][SAMPLE_W-1:0] xt_lane_precursor;

  always_comb begin
    pd_identity  = pd_identity_set();
    pd_equalizer = '0;
    for (int unsigned tap = 0; tap < PD_TAPS; tap++) begin
      pd_equalizer.tap[tap] = EQUALIZER_TAP[tap];
    end
    pd_equalizer.source[0].select.enable = 1'b1;
    pd_equalizer.source[0].select.lane   = PD_LANE_W'(PLAY_LANE);
    for (int unsigned tap = 0; tap < PD_SOURCE_TAPS; tap++) begin
      pd_equalizer.source[0].tap[tap] = CANCEL_TAP[tap];
    end

    for (int unsigned lane = 0; lane < LANES; lane++) begin
      for (int unsigned source = 0; source < PD_SOURCES; source++) begin
        xt_lane_word[lane][source] = '0;
        xt_lane_precursor[lane][source] = '0;
        xt_lane_source_nonzero[lane][source] = 1'b0;
        for (int unsigned aggressor = 0; aggressor < LANES; aggressor++) begin
          if (xt_select[lane][source].enable &&
              xt_select[lane][source].lane == PD_LANE_W'(aggressor)) begin
            xt_lane_word[lane][source] = xt_word_q[aggressor];
          end
          if (xt_source[lane][source].enable &&
              xt_source[lane][source].lane == PD_LANE_W'(aggressor)) begin
            xt_lane_precursor[lane][source] = xt_word_q[aggressor][SAMPLE_W-1:0];
            xt_lane_source_nonzero[lane][source] = xt_word_q[aggressor] != '0;
          end
        end
        xt_lane_nonzero[lane][source] = xt_lane_word[lane][source] != '0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) xt_word_q <= '0;
    else xt_word_q <= xt_word;
  end

  tmg_lane u_play (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .host_seq_abort_i       (1'b0),
      .host_timebase_i        (timebase),
      .sync_i                 (1'b0),
      .host_tb_armed_i        (1'b0),
      .host_tb_load_now_i     (1'b0),
      .host_tb_value_i        ('0),
      .exec_lane_insert_i     (play_insert),
      .exec_tq_entry_i        (play_entry),
      .lane_sched_free_o      (play_free),
      .host_lane_enable_i     (lane_enable),
      .host_lane_bank_sel_i   (bank_sel),
      .host_lane_fault_clear_i('0),
      .host_lane_mem_i        (mem_req),
      .lane_host_mem_o        (play_mem_rsp),
      .lane_host_status_o     (play_status),
      .host_pd_set_i          (pd_identity),
      .host_pd_commit_i       (1'b0),
      .lane_host_clip_o       (clip[0]),
      .lane_xt_word_o         (xt_word[0]),
      .lane_xt_select_o       (xt_select[0]),
      .lane_xt_source_o       (xt_source[0]),
      .xt_lane_word_i         (xt_lane_word[0]),
      .xt_lane_nonzero_i      (xt_lane_nonzero[0]),
      .xt_lane_source_nonzero_i(xt_lane_source_nonzero[0]),
      .xt_lane_precursor_i    (xt_lane_precursor[0]),
      .lane_dac_data_o        (play_dac)
  );

  tmg_lane u_idle (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .host_seq_abort_i       (1'b0),
      .host_timebase_i        (timebase),
      .sync_i                 (1'b0),
      .host_tb_armed_i        (1'b0),
      .host_tb_load_now_i     (1'b0),
      .host_tb_value_i        ('0),
      .exec_lane_insert_i     (idle_insert),
      .exec_tq_entry_i        (idle_entry),
      .lane_sched_free_o      (idle_free),
      .host_lane_enable_i     (lane_enable),
      .host_lane_bank_sel_i   (bank_sel),
      .host_lane_fault_clear_i('0),
      .host_lane_mem_i        (mem_req),
      .lane_host_mem_o        (idle_mem_rsp),
      .lane_host_status_o     (idle_status),
      .host_pd_set_i          (pd_identity),
      .host_pd_commit_i       (1'b0),
      .lane_host_clip_o       (clip[1]),
      .lane_xt_word_o         (xt_word[1]),
      .lane_xt_select_o       (xt_select[1]),
      .lane_xt_source_o       (xt_source[1]),
      .xt_lane_word_i         (xt_lane_word[1]),
      .xt_lane_nonzero_i      (xt_lane_nonzero[1]),
      .xt_lane_source_nonzero_i(xt_lane_source_nonzero[1]),
      .xt_lane_precursor_i    (xt_lane_precursor[1]),
      .lane_dac_data_o        (idle_dac)
  );

  // the playing lane's entries, through the equalizer
  tmg_lane u_predistort (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .host_seq_abort_i       (1'b0),
      .host_timebase_i        (timebase),
      .sync_i                 (1'b0),
      .host_tb_armed_i        (1'b0),
      .host_tb_load_now_i     (1'b0),
      .host_tb_value_i        ('0),
      .exec_lane_insert_i     (play_insert),
      .exec_tq_entry_i        (play_entry),
      .lane_sched_free_o      (predistort_free),
      .host_lane_enable_i     (lane_enable),
      .host_lane_bank_sel_i   (bank_sel),
      .host_lane_fault_clear_i('0),
      .host_lane_mem_i        (mem_req),
      .lane_host_mem_o        (predistort_mem_rsp),
      .lane_host_status_o     (predistort_status),
      .host_pd_set_i          (pd_equalizer),
      .host_pd_commit_i       (predistort_commit),
      .lane_host_clip_o       (clip[PREDISTORT_LANE]),
      .lane_xt_word_o         (xt_word[PREDISTORT_LANE]),
      .lane_xt_select_o       (xt_select[PREDISTORT_LANE]),
      .lane_xt_source_o       (xt_source[PREDISTORT_LANE]),
      .xt_lane_word_i         (xt_lane_word[PREDISTORT_LANE]),
      .xt_lane_nonzero_i      (xt_lane_nonzero[PREDISTORT_LANE]),
      .xt_lane_source_nonzero_i(xt_lane_source_nonzero[PREDISTORT_LANE]),
      .xt_lane_precursor_i    (xt_lane_precursor[PREDISTORT_LANE]),
      .lane_dac_data_o        (predistort_dac)
  );

  assign idle_insert = 1'b0;
  assign idle_entry  = '0;

  initial begin
    clk = 1'b0;
    forever begin
      #HIGH_DELAY clk = 1'b1;
      #LOW_DELAY clk = 1'b0;
    end
  end

  // cycle count and timebase, zero in the first cycle out of reset
  int unsigned edges;
  int unsigned cycle;

  always @(posedge clk) begin
    edges <= edges + 1;
    if (edges > WATCHDOG_CYCLES) $fatal(1, "watchdog expired");
    if (!rst_n) begin
      cycle <= 0;
      timebase <= '0;
    end else begin
      cycle <= cycle + 1;
      timebase <= timebase + TIME_W'(DAC_SAMPLES);
    end
  end

  // envelope points: a half sine on I, a full sine on Q
  function automatic logic [2*SAMPLE_W-1:0] env_point(int unsigned point);
    real angle;
    logic signed [SAMPLE_W-1:0] i_value;
    logic signed [SAMPLE_W-1:0] q_value;
    angle   = 3.14159265358979 * real'(point % PULSE_LEN) / real'(PULSE_LEN);
    i_value = SAMPLE_W'($rtoi(24000.0 * $sin(angle)));
    q_value = SAMPLE_W'($rtoi(9000.0 * $sin(2.0 * angle)));
    return {q_value, i_value};
  endfunction

  task automatic load_envelope();
    for (int unsigned beat = 0; beat < ENV_LOAD_ROWS * BEATS_PER_ROW; beat++) begin
      mem_req_t request;
      request = '0;
      request.valid = 1'b1;
      request.write = 1'b1;
      request.addr = MEM_ADDR_W'((LOAD_BANK << BANK_BEAT_BIT) + beat);
      for (int unsigned k = 0; k < POINTS_PER_BEAT; k++) begin
        request.wdata[k*2*SAMPLE_W+:2*SAMPLE_W] = env_point(beat * POINTS_PER_BEAT + k);
      end
      mem_req <= request;
      @(posedge clk);
      if (play_mem_rsp.error || idle_mem_rsp.error || predistort_mem_rsp.error) begin
        $fatal(1, "envelope write refused");
      end
    end
    // the last beat answers in the second cycle after its request
    mem_req <= '0;
    repeat (2) begin
      @(posedge clk);
      if (play_mem_rsp.error || idle_mem_rsp.error || predistort_mem_rsp.error) begin
        $fatal(1, "envelope write refused");
      end
    end
  endtask

  // entry stream of the playing lane, in time order
  tq_entry_t stream[$];
  longint unsigned next_period;
  int unsigned queued;

  function automatic tq_entry_t make_entry(longint unsigned t, timed_op_e op, int unsigned frame,
                                           logic [TQ_DATA_W-1:0] data);
    tq_entry_t entry;
    entry.time_stamp = TIME_W'(t);
    entry.thread = '0;
    entry.op = op;
    entry.frame = FRAME_W'(frame);
    entry.data = data;
    return entry;
  endfunction

  function automatic logic [TQ_DATA_W-1:0] play_data(logic [AMP_W-1:0] amp, int unsigned row,
                                                     int unsigned interp_m1);
    tq_play_t play;
    play.amp = amp;
    play.env_row = ENV_ROW_W'(row);
    play.interp_m1 = INTERP_W'(interp_m1);
    play.length = PULSE_LEN_W'(PULSE_LEN);
    return TQ_DATA_W'(play);
  endfunction

  function automatic void add_period(longint unsigned t, int unsigned index);
    stream.push_back(make_entry(t, TOP_PLAY, 0, play_data(AMP_A, 0, 0)));
    stream.push_back(make_entry(t, TOP_PLAY, 1, play_data(AMP_B, 8, 1)));
    stream.push_back(make_entry(t + VZ_OFFSET, TOP_VZ, 0, {VZ_STEP, FREQ_W'(0)}));
    stream.push_back(
        make_entry(t + FREQ_OFFSET, TOP_FREQ, 1, {PHASE_W'(0), (index % 2 == 0) ? FREQ_B1 : FREQ_B0}
        ));
  endfunction

  // one insert a cycle, at most INSERT_LEAD cycles ahead of the entry's word
  bit streaming;
  int unsigned period_index;

  always @(posedge clk) begin
    int unsigned freed;
    freed = 0;
    for (int unsigned k = 0; k < TQ_RELEASE; k++) begin
      freed += play_free[k].valid;
    end
    play_insert <= 1'b0;
    if (streaming) begin
      if (stream.size() < 4) begin
        add_period(next_period, period_index);
        next_period += PERIOD_SAMPLES;
        period_index++;
      end
      if ((stream[0].time_stamp >> WORD_SHIFT) <= longint'(cycle + INSERT_LEAD) &&
          queued + 1 - freed <= QUEUE_LIMIT) begin
        play_insert <= 1'b1;
        play_entry <= stream.pop_front();
        queued <= queued + 1 - freed;
      end else begin
        queued <= queued - freed;
      end
    end
  end

  // sample rule of the predistorting lane, offset counted from the first sample of own[1]
  function automatic longint history_sample(logic [CHECK_WORDS-1:0][DAC_WORD_W-1:0] history,
                                            int offset);
    int unsigned index;
    index = offset + int'((CHECK_WORDS - 2) * DAC_SAMPLES);
    return longint'(signed'(
        history[CHECK_WORDS-1-index/DAC_SAMPLES][(index%DAC_SAMPLES)*SAMPLE_W+:SAMPLE_W]));
  endfunction

  function automatic logic [DAC_WORD_W-1:0] predistorted_word(
      logic [CHECK_WORDS-1:0][DAC_WORD_W-1:0] own, logic [CHECK_WORDS-1:0][DAC_WORD_W-1:0] source,
      output bit clipped);
    logic [DAC_WORD_W-1:0] word;
    clipped = 1'b0;
    for (int sample = 0; sample < DAC_SAMPLES; sample ++) begin
      longint sum;
      longint scaled;
      sum = 0;
      for (int tap = 0; tap < PD_TAPS; tap++) begin
        sum += longint'(EQUALIZER_TAP[tap]) *
            history_sample(own, sample + int'(PD_PRECURSOR) - tap);
      end
      for (int tap = 0; tap < PD_SOURCE_TAPS; tap++) begin
        sum += longint'(CANCEL_TAP[tap]) *
            history_sample(source, sample + int'(PD_SOURCE_PRECURSOR) - tap);
      end
      scaled = (sum + (longint'(1) <<< (PD_FRAC_W - 1))) >>> PD_FRAC_W;
      if (scaled > SAMPLE_MAX) begin
        scaled  = SAMPLE_MAX;
        clipped = 1'b1;
      end else if (scaled < SAMPLE_MIN) begin
        scaled  = SAMPLE_MIN;
        clipped = 1'b1;
      end
      word[sample*SAMPLE_W+:SAMPLE_W] = SAMPLE_W'(scaled);
    end
    return word;
  endfunction

  // Words are sampled mid-cycle, since the flop outputs of the netlist change in the same time
  // step as the rising edge.
  logic [CHECK_WORDS-1:0][DAC_WORD_W-1:0] own_history;
  logic [CHECK_WORDS-1:0][DAC_WORD_W-1:0] source_history;
  logic [DAC_WORD_W-1:0] expected_words[$];
  bit checking;
  int unsigned checked_words;
  int unsigned wrong_words;
  int unsigned clipped_words;
  int unsigned free_mismatches;

  always @(negedge clk) begin
    if (checking) begin
      logic [DAC_WORD_W-1:0] expected;
      bit clipped;
      own_history = {own_history[CHECK_WORDS-2:0], xt_word[PREDISTORT_LANE]};
      source_history = {source_history[CHECK_WORDS-2:0], xt_word[PLAY_LANE]};
      if (expected_words.size() == CHECK_DELAY) begin
        expected = expected_words.pop_front();
        checked_words++;
        if (predistort_dac !== expected) begin
          if (wrong_words < 5) begin
            $display("predistorting lane at %0t: %h, expected %h", $realtime, predistort_dac,
                     expected);
          end
          wrong_words++;
        end
      end
      expected_words.push_back(predistorted_word(own_history, source_history, clipped));
      clipped_words += clipped;
      free_mismatches += predistort_free !== play_free;
    end
  end

  // window
  int unsigned window_start;
  int unsigned window_cycles;
  int unsigned play_words;
  int unsigned idle_words;
  int unsigned predistort_words;
  bit in_window;

  always @(posedge clk) begin
    if (in_window) begin
      play_words <= play_words + (play_dac != '0);
      idle_words <= idle_words + (idle_dac != '0);
      predistort_words <= predistort_words + (predistort_dac != '0);
    end
  end

  initial begin
    if (!$value$plusargs("window_start=%d", window_start)) window_start = 600;
    if (!$value$plusargs("window_cycles=%d", window_cycles)) window_cycles = 1000;
    edges = 0;
    rst_n = 1'b0;
    lane_enable = 1'b0;
    bank_sel = 1'b0;
    mem_req = '0;
    play_insert = 1'b0;
    play_entry = '0;
    streaming = 1'b0;
    queued = 0;
    period_index = 0;
    in_window = 1'b0;
    play_words = 0;
    idle_words = 0;
    predistort_words = 0;
    predistort_commit = 1'b0;
    own_history = '0;
    source_history = '0;
    checking = 1'b0;
    checked_words = 0;
    wrong_words = 0;
    clipped_words = 0;
    free_mismatches = 0;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // the lane registers the commit, so the active set follows two cycles after it
    predistort_commit <= 1'b1;
    @(posedge clk);
    predistort_commit <= 1'b0;
    repeat (2) @(posedge clk);
    if (!xt_source[PREDISTORT_LANE][0].enable) $fatal(1, "equalizer set not committed");

    load_envelope();
    bank_sel <= 1'b1;
    lane_enable <= 1'b1;
    repeat (4) @(posedge clk);
    if (!play_status.bank_active || !idle_status.bank_active ||
        !predistort_status.bank_active) begin
      $fatal(1, "bank swap missing");
    end
    checking = 1'b1;

    // frames set ahead of the first pulse
    next_period = longint'(cycle + FIRST_PULSE_DELAY) * DAC_SAMPLES;
    stream.push_back(make_entry(next_period - DAC_SAMPLES, TOP_FRAME, 0, {PHASE_W'(0), FREQ_A}));
    stream.push_back(make_entry(next_period - DAC_SAMPLES, TOP_FRAME, 1, {PHASE_B, FREQ_B0}));
    streaming = 1'b1;

    // the window lies in steady playback
    if (window_start < edges + 2 * FIRST_PULSE_DELAY) $fatal(1, "window starts before playback");
    #(PERIOD * window_start - $realtime);
    $display("window from %0d ps, %0d cycles", longint'(PERIOD * window_start / 1ps),
             window_cycles);
    in_window = 1'b1;
    #(PERIOD * window_cycles);
    in_window = 1'b0;

    if (play_status.late || play_status.collision) $error("playing lane fault");
    if (idle_status.late || idle_status.collision) $error("idle lane fault");
    if (play_words * 10 < window_cycles * 9)
      $error("playing lane silent in %0d of %0d words", window_cycles - play_words, window_cycles);
    if (idle_words != 0) $error("idle lane output in %0d words", idle_words);
    $display("playing lane words %0d of %0d", play_words, window_cycles);

    if (predistort_status.late || predistort_status.collision) $error("predistorting lane fault");
    if (predistort_words * 10 < window_cycles * 9) begin
      $error("predistorting lane silent in %0d of %0d words", window_cycles - predistort_words,
             window_cycles);
    end
    if (checked_words == 0) $error("no predistorted word checked");
    if (wrong_words != 0) begin
      $error("predistorting lane off the sample rule in %0d of %0d words", wrong_words,
             checked_words);
    end
    if (free_mismatches != 0) begin
      $error("queue credits of the predistorting lane differ in %0d cycles", free_mismatches);
    end
    $display("predistorting lane words %0d of %0d, %0d words checked, %0d with a clipped sample",
             predistort_words, window_cycles, checked_words, clipped_words);
    $display("PASS");
    $finish;
  end

endmodule
