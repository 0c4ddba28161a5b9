`timescale 1ns / 1ps

module tb;
  import tmg_pkg::*;

  // clock of 3.125 ns, rising edge n at 3.125 n + 1.562 ns
  localparam realtime HIGH_DELAY = 1.562ns;
  localparam realtime LOW_DELAY = 1.563ns;
  localparam realtime PERIOD = 3.125ns;

  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned WATCHDOG_CYCLES = 100000;
  localparam real TWO_PI = 6.283185307179586;

  // weight load, 256 rows on both lanes, two beats a row
  localparam int unsigned LOAD_ROWS = 256;
  localparam int unsigned BEATS_PER_ROW = WEIGHT_ROW_BITS / AXI_DATA_W;
  localparam int unsigned TONES_PER_BEAT = TONES / BEATS_PER_ROW;

  // acquisition stream: back-to-back windows on all eight tones
  localparam int unsigned WINDOW_WORDS = 200;
  localparam int unsigned ROW_STEP = 7;
  localparam int unsigned ROW_PHASES = 8;
  localparam int unsigned FIRST_WINDOW_DELAY = 64;
  localparam int unsigned INSERT_LEAD = 48;
  localparam int unsigned QUEUE_LIMIT = 24;

  // ADC tones, one on each tone frame's frequency, with a little noise
  localparam real TONE_AMP = 700.0;
  localparam int unsigned NOISE_SPAN = 41;
  localparam logic [FREQ_W-1:0] FREQ_STEP = 40'h0400000000;
  localparam logic [FREQ_W-1:0] FREQ_SKEW = 40'h0001234567;

  // result scale and discriminator
  localparam int unsigned RESULT_SHIFT = 4;
  localparam logic [DISC_COEF_W-1:0] DISC_COEF_I = 16'h2000;
  localparam logic [DISC_COEF_W-1:0] DISC_COEF_Q = 16'hE000;
  localparam real MAGNITUDE_TOLERANCE = 0.05;

  logic clk;
  logic rst_n;
  logic [TIME_W-1:0] timebase;
  logic acquire_insert;
  tq_entry_t acquire_entry;
  logic idle_insert;
  tq_entry_t idle_entry;
  logic [ADC_WORD_W-1:0] adc_word;
  disc_cfg_t [TONES-1:0] disc;
  mem_req_t mem_req;
  tq_free_t [TQ_RELEASE-1:0] acquire_free;
  tq_free_t [TQ_RELEASE-1:0] idle_free;
  mem_rsp_t acquire_mem_rsp;
  mem_rsp_t idle_mem_rsp;
  ro_status_t acquire_status;
  ro_status_t idle_status;
  ro_result_t [TONES-1:0] acquire_result;
  ro_result_t [TONES-1:0] idle_result;
  ro_drop_t acquire_drop;
  ro_drop_t idle_drop;
  logic [TONES-1:0] acquire_valid;
  logic [TONES-1:0] idle_valid;

  tmg_ro u_acquire (
      .clk                  (clk),
      .rst_n                (rst_n),
      .host_seq_abort_i     (1'b0),
      .host_timebase_i      (timebase),
      .sync_i               (1'b0),
      .host_tb_armed_i      (1'b0),
      .host_tb_load_now_i   (1'b0),
      .host_tb_value_i      ('0),
      .exec_ro_insert_i     (acquire_insert),
      .exec_tq_entry_i      (acquire_entry),
      .ro_sched_free_o      (acquire_free),
      .adc_ro_data_i        (adc_word),
      .host_ro_shift_i      (SHIFT_W'(RESULT_SHIFT)),
      .host_ro_disc_i       (disc),
      .host_ro_fault_clear_i('0),
      .host_ro_mem_i        (mem_req),
      .ro_host_mem_o        (acquire_mem_rsp),
      .ro_host_status_o     (acquire_status),
      .ro_fb_result_o       (acquire_result),
      .ro_fb_drop_o         (acquire_drop)
  );

  tmg_ro u_idle (
      .clk                  (clk),
      .rst_n                (rst_n),
      .host_seq_abort_i     (1'b0),
      .host_timebase_i      (timebase),
      .sync_i               (1'b0),
      .host_tb_armed_i      (1'b0),
      .host_tb_load_now_i   (1'b0),
      .host_tb_value_i      ('0),
      .exec_ro_insert_i     (idle_insert),
      .exec_tq_entry_i      (idle_entry),
      .ro_sched_free_o      (idle_free),
      .adc_ro_data_i        (adc_word),
      .host_ro_shift_i      (SHIFT_W'(RESULT_SHIFT)),
      .host_ro_disc_i       (disc),
      .host_ro_fault_clear_i('0),
      .host_ro_mem_i        (mem_req),
      .ro_host_mem_o        (idle_mem_rsp),
      .ro_host_status_o     (idle_status),
      .ro_fb_result_o       (idle_result),
      .ro_fb_drop_o         (idle_drop)
  );

  assign idle_insert = 1'b0;
  assign idle_entry  = '0;

  for (genvar k = 0; k < TONES; k++) begin : g_tone
    assign disc[k].coef_i = DISC_COEF_I;
    assign disc[k].coef_q = DISC_COEF_Q;
    assign disc[k].threshold = '0;
    assign acquire_valid[k] = acquire_result[k].valid;
    assign idle_valid[k] = idle_result[k].valid;
  end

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

  // tone frequencies in turns per sample, scaled by 2^40
  function automatic logic [FREQ_W-1:0] tone_freq(int unsigned tone);
    return FREQ_W'(tone + 1) * FREQ_STEP + FREQ_W'(2 * tone + 3) * FREQ_SKEW;
  endfunction

  function automatic real tone_phase(int unsigned tone);
    return 0.7 * real'(tone);
  endfunction

  // The noise is a hash of the sample time, so that the word of a time is the same in every run.
  function automatic logic signed [ADC_W-1:0] adc_sample(longint unsigned t);
    real value;
    longint unsigned hash;
    value = 0.0;
    for (int unsigned k = 0; k < TONES; k++) begin
      real turns;
      turns = real'(tone_freq(k)) / (2.0 ** 40) * real'(t);
      turns = turns - $floor(turns);
      value += TONE_AMP * $cos(TWO_PI * turns + tone_phase(k));
    end
    hash = (t * 64'd2654435761) >> 13;
    value += real'(hash % NOISE_SPAN) - real'(NOISE_SPAN / 2);
    return ADC_W'($rtoi(value + (value < 0.0 ? -0.5 : 0.5)));
  endfunction

  // samples at X, X + 2, X + 4 and X + 6 while the timebase is X
  always_comb begin
    for (int unsigned j = 0; j < ADC_SAMPLES; j++) begin
      adc_word[j*ADC_W+:ADC_W] = adc_sample(longint'(timebase) + 2 * j);
    end
  end

  // weights: a smooth gain over the rows, turned by a phase of each tone's own
  int weight_i[LOAD_ROWS][TONES];
  int weight_q[LOAD_ROWS][TONES];

  function automatic void make_weights();
    for (int unsigned row = 0; row < LOAD_ROWS; row++) begin
      real gain;
      gain = 11000.0 + 3000.0 * $sin(TWO_PI * real'(row) / 64.0);
      for (int unsigned k = 0; k < TONES; k++) begin
        real angle;
        angle = TWO_PI * real'(k) / real'(TONES);
        weight_i[row][k] = $rtoi(gain * $cos(angle));
        weight_q[row][k] = $rtoi(gain * $sin(angle));
      end
    end
  endfunction

  task automatic load_weights();
    for (int unsigned beat = 0; beat < LOAD_ROWS * BEATS_PER_ROW; beat++) begin
      mem_req_t request;
      request = '0;
      request.valid = 1'b1;
      request.write = 1'b1;
      request.addr = MEM_ADDR_W'(beat);
      for (int unsigned m = 0; m < TONES_PER_BEAT; m++) begin
        int unsigned row;
        int unsigned tone;
        row = beat / BEATS_PER_ROW;
        tone = (beat % BEATS_PER_ROW) * TONES_PER_BEAT + m;
        request.wdata[m*2*WEIGHT_W+:WEIGHT_W] = WEIGHT_W'(weight_i[row][tone]);
        request.wdata[m*2*WEIGHT_W+WEIGHT_W+:WEIGHT_W] = WEIGHT_W'(weight_q[row][tone]);
      end
      mem_req <= request;
      @(posedge clk);
      if (acquire_mem_rsp.error || idle_mem_rsp.error) $fatal(1, "weight write refused");
    end
    // the last beat answers in the second cycle after its request
    mem_req <= '0;
    repeat (2) begin
      @(posedge clk);
      if (acquire_mem_rsp.error || idle_mem_rsp.error) $fatal(1, "weight write refused");
    end
  endtask

  // A matched tone demodulates to about 4 A per word, so a window's result has the magnitude
  // 4 A |sum of its complex weights| / 2^shift. The other tones and the noise stay well within
  // the tolerance over a window.
  typedef struct {
    longint unsigned result_time;
    real magnitude[TONES];
  } window_t;

  window_t expected[$];

  function automatic window_t make_window(longint unsigned start_word, int unsigned row);
    window_t window;
    window.result_time = start_word + longint'(WINDOW_WORDS - 1) * DAC_SAMPLES;
    for (int unsigned k = 0; k < TONES; k++) begin
      real sum_i;
      real sum_q;
      sum_i = 0.0;
      sum_q = 0.0;
      for (int unsigned n = 0; n < WINDOW_WORDS; n++) begin
        sum_i += real'(weight_i[row+n][k]);
        sum_q += real'(weight_q[row+n][k]);
      end
      window.magnitude[k] = 4.0 * TONE_AMP * $sqrt(sum_i * sum_i + sum_q * sum_q) /
          (2.0 ** RESULT_SHIFT);
    end
    return window;
  endfunction

  // entry stream of the acquiring lane, in time order
  tq_entry_t stream[$];
  longint unsigned next_window;
  int unsigned window_index;
  int unsigned queued;

  function automatic tq_entry_t frame_entry(longint unsigned t, int unsigned tone);
    tq_entry_t entry;
    tq_frame_t value;
    value.freq = tone_freq(tone);
    value.phase = '0;
    entry = '0;
    entry.time_stamp = TIME_W'(t);
    entry.op = TOP_FRAME;
    entry.frame = FRAME_W'(tone);
    entry.data = value;
    return entry;
  endfunction

  function automatic void add_window(longint unsigned start_word, int unsigned index);
    tq_entry_t entry;
    tq_acq_t value;
    int unsigned row;
    row = (index % ROW_PHASES) * ROW_STEP;
    value.tones = '1;
    value.no_wake = 1'b0;
    value.weight_row = WEIGHT_ROW_W'(row);
    value.length = ACQ_LEN_W'(WINDOW_WORDS);
    entry = '0;
    entry.time_stamp = TIME_W'(start_word);
    entry.op = TOP_ACQUIRE;
    entry.data = TQ_DATA_W'(value);
    stream.push_back(entry);
    expected.push_back(make_window(start_word, row));
  endfunction

  // one insert a cycle, at most INSERT_LEAD cycles ahead of the entry's word
  bit streaming;

  always @(posedge clk) begin
    int unsigned freed;
    freed = 0;
    for (int unsigned k = 0; k < TQ_RELEASE; k++) begin
      freed += acquire_free[k].valid;
    end
    acquire_insert <= 1'b0;
    if (streaming) begin
      if (stream.size() < 2) begin
        add_window(next_window, window_index);
        next_window += longint'(WINDOW_WORDS) * DAC_SAMPLES;
        window_index++;
      end
      if ((stream[0].time_stamp >> WORD_SHIFT) <= longint'(cycle + INSERT_LEAD) &&
          queued + 1 - freed <= QUEUE_LIMIT) begin
        acquire_insert <= 1'b1;
        acquire_entry <= stream.pop_front();
        queued <= queued + 1 - freed;
      end else begin
        queued <= queued - freed;
      end
    end
  end

  // results of every window, checked against the stimulus
  int unsigned windows_done;
  int unsigned errors;
  real worst_deviation;

  always @(posedge clk) begin
    if (rst_n && acquire_valid != '0) begin
      window_t window;
      if (expected.size() == 0) $fatal(1, "result without a window");
      window = expected.pop_front();
      for (int unsigned k = 0; k < TONES; k++) begin
        real i_value;
        real q_value;
        real deviation;
        i_value   = real'($signed(acquire_result[k].i_value));
        q_value   = real'($signed(acquire_result[k].q_value));
        deviation = $sqrt(i_value * i_value + q_value * q_value) / window.magnitude[k] - 1.0;
        if (deviation < 0.0) deviation = -deviation;
        if (deviation > worst_deviation) worst_deviation = deviation;
        if (!acquire_result[k].valid) begin
          $error("window at M %0h without a result of tone %0d", window.result_time, k);
          errors++;
        end else if (acquire_result[k].time_stamp != TIME_W'(window.result_time)) begin
          $error("tone %0d result at M %0h, expected %0h", k, acquire_result[k].time_stamp,
                 window.result_time);
          errors++;
        end else if (deviation > MAGNITUDE_TOLERANCE) begin
          $error("tone %0d at M %0h: magnitude %0.0f, expected %0.0f", k, window.result_time,
                 $sqrt(i_value * i_value + q_value * q_value), window.magnitude[k]);
          errors++;
        end
      end
      windows_done <= windows_done + 1;
    end
    if (rst_n && (idle_valid != '0 || idle_drop.valid || idle_status.integrating)) begin
      $error("idle lane busy at %0h", timebase);
      errors++;
    end
    if (rst_n && acquire_drop.valid) begin
      $error("window of tones %h dropped", acquire_drop.tones);
      errors++;
    end
  end

  // window
  int unsigned window_start;
  int unsigned window_cycles;
  int unsigned busy_cycles;
  bit in_window;

  always @(posedge clk) begin
    if (in_window) busy_cycles <= busy_cycles + acquire_status.integrating;
  end

  initial begin
    int unsigned windows_before;
    if (!$value$plusargs("window_start=%d", window_start)) window_start = 1000;
    if (!$value$plusargs("window_cycles=%d", window_cycles)) window_cycles = 1000;
    edges = 0;
    rst_n = 1'b0;
    mem_req = '0;
    acquire_insert = 1'b0;
    acquire_entry = '0;
    streaming = 1'b0;
    queued = 0;
    window_index = 0;
    windows_done = 0;
    errors = 0;
    worst_deviation = 0.0;
    in_window = 1'b0;
    busy_cycles = 0;
    make_weights();
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    load_weights();

    // tone frames set a word ahead of the first window
    next_window = longint'(cycle + FIRST_WINDOW_DELAY) * DAC_SAMPLES;
    for (int unsigned k = 0; k < TONES; k++) begin
      stream.push_back(frame_entry(next_window - DAC_SAMPLES, k));
    end
    streaming = 1'b1;

    // the window lies in steady acquisition, with results coming out
    if (window_start < edges + FIRST_WINDOW_DELAY + WINDOW_WORDS + 16)
      $fatal(1, "window starts before the first result");
    #(PERIOD * window_start - $realtime);
    $display("window from %0d ps, %0d cycles", longint'(PERIOD * window_start / 1ps),
             window_cycles);
    windows_before = windows_done;
    in_window = 1'b1;
    #(PERIOD * window_cycles);
    in_window = 1'b0;

    if (acquire_status.late || acquire_status.collision) begin
      $error("acquiring lane fault");
      errors++;
    end
    if (idle_status.late || idle_status.collision) begin
      $error("idle lane fault");
      errors++;
    end
    if (busy_cycles != window_cycles) begin
      $error("acquiring lane idle in %0d of %0d cycles", window_cycles - busy_cycles,
             window_cycles);
      errors++;
    end
    if (windows_done - windows_before < window_cycles / WINDOW_WORDS - 1) begin
      $error("%0d windows ended in %0d cycles", windows_done - windows_before, window_cycles);
      errors++;
    end
    $display("acquiring lane windows %0d, %0d in the window, largest magnitude deviation %0.3f",
             windows_done, windows_done - windows_before, worst_deviation);
    if (errors == 0) $display("PASS");
    $finish;
  end

endmodule
