module tb;
  import tmg_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 100000;
  localparam int unsigned WORDS = 20000;
  localparam int unsigned OUT_PHASES = DAC_SAMPLES;
  localparam int unsigned RO_PHASES = ADC_SAMPLES;
  localparam int unsigned RO_STRIDE = DAC_SAMPLES / ADC_SAMPLES;
  localparam longint KD = 51472;
  localparam int NCO_MAX = 131071;
  localparam real TWO_PI = 6.283185307179586;
  localparam real PHASE_SCALE = 1099511627776.0;

  typedef struct {
    bit active;
    longint unsigned phase[OUT_PHASES];
  } expect_t;

  logic clk;
  logic rst_n;
  slot_word_t word;
  logic [OUT_PHASES-1:0][NCO_W-1:0] out_cos;
  logic [OUT_PHASES-1:0][NCO_W-1:0] out_sin;
  logic [RO_PHASES-1:0][NCO_W-1:0] ro_cos;
  logic [RO_PHASES-1:0][NCO_W-1:0] ro_sin;

  // data clock gated as in the lane, while a word is active or in the pipeline
  logic [NCO_LAT-2:0] active_history;
  logic data_clk;

  always @(posedge clk) begin
    active_history <= rst_n ? {active_history[NCO_LAT-3:0], word.active} : '0;
  end

  tmg_clk_gate u_gate_nco (
      .clk    (clk),
      .en     (word.active || (active_history != '0)),
      .test_en(1'b0),
      .gclk   (data_clk)
  );

  tmg_nco #(
      .PHASES(OUT_PHASES),
      .STRIDE(1)
  ) u_out (
      .clk             (clk),
      .data_clk        (data_clk),
      .rst_n           (rst_n),
      .host_seq_abort_i(1'b0),
      .frame_nco_word_i(word),
      .nco_cos_o       (out_cos),
      .nco_sin_o       (out_sin)
  );

  tmg_nco #(
      .PHASES(RO_PHASES),
      .STRIDE(RO_STRIDE)
  ) u_ro (
      .clk             (clk),
      .data_clk        (data_clk),
      .rst_n           (rst_n),
      .host_seq_abort_i(1'b0),
      .frame_nco_word_i(word),
      .nco_cos_o       (ro_cos),
      .nco_sin_o       (ro_sin)
  );

  int table_values[512];
  expect_t pipeline[$];
  longint unsigned run_phase;
  longint unsigned run_freq;
  int unsigned cycle;
  int unsigned errors;
  int unsigned checked;
  real error_sum;
  real error_max;
  int unsigned error_count;
  logic [OUT_PHASES-1:0][NCO_W-1:0] held_out_cos;
  logic [RO_PHASES-1:0][NCO_W-1:0] held_ro_cos;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog expired");
  end

  function automatic int round_away(real value);
    int magnitude = int'($floor((value < 0 ? -value : value) + 0.5));
    return value < 0 ? -magnitude : magnitude;
  endfunction

  // integer NCO as the specification writes it
  function automatic void nco_formula(longint unsigned theta, output int cos_value,
                                      output int sin_value);
    int quadrant = int'((theta >> 38) & 3);
    int index = int'((theta >> 29) & 511);
    int delta = int'((theta >> 13) & 65535) - 32768;
    longint fine = (longint'(delta) * KD) >>> 16;
    longint s0 = longint'(table_values[index]);
    longint c0 = longint'(table_values[511-index]);
    longint sinq = s0 + ((c0 * fine + (64'sd1 <<< 23)) >>> 24);
    longint cosq = c0 - ((s0 * fine + (64'sd1 <<< 23)) >>> 24);
    if (sinq > longint'(NCO_MAX)) sinq = longint'(NCO_MAX);
    if (sinq < -longint'(NCO_MAX)) sinq = -longint'(NCO_MAX);
    if (cosq > longint'(NCO_MAX)) cosq = longint'(NCO_MAX);
    if (cosq < -longint'(NCO_MAX)) cosq = -longint'(NCO_MAX);
    case (quadrant)
      0: begin
        cos_value = int'(cosq);
        sin_value = int'(sinq);
      end
      1: begin
        cos_value = int'(-sinq);
        sin_value = int'(cosq);
      end
      2: begin
        cos_value = int'(-cosq);
        sin_value = int'(-sinq);
      end
      default: begin
        cos_value = int'(sinq);
        sin_value = int'(-cosq);
      end
    endcase
  endfunction

  task automatic report(string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
    if (errors > 10) $fatal(1, "too many errors");
  endtask

  task automatic check_sample(string name, int sample, longint unsigned theta,
                              logic [NCO_W-1:0] cos_port, logic [NCO_W-1:0] sin_port);
    int  cos_value;
    int  sin_value;
    real angle = TWO_PI * real'(theta) / PHASE_SCALE;
    real cos_error;
    real sin_error;
    nco_formula(theta, cos_value, sin_value);
    if (int'(signed'(cos_port)) != cos_value || int'(signed'(sin_port)) != sin_value) begin
      report($sformatf(
             "%s sample %0d theta %h: got (%0d, %0d), expected (%0d, %0d)",
             name,
             sample,
             theta,
             signed'(cos_port),
             signed'(sin_port),
             cos_value,
             sin_value
             ));
    end
    cos_error = real'(signed'(cos_port)) - real'(NCO_MAX) * $cos(angle);
    sin_error = real'(signed'(sin_port)) - real'(NCO_MAX) * $sin(angle);
    error_sum += cos_error * cos_error + sin_error * sin_error;
    error_count += 2;
    if (cos_error < 0) cos_error = -cos_error;
    if (sin_error < 0) sin_error = -sin_error;
    if (cos_error > error_max) error_max = cos_error;
    if (sin_error > error_max) error_max = sin_error;
    checked++;
  endtask

  // phases of the word on the input, per DAC offset, and the running state after it
  function automatic expect_t word_phases();
    expect_t item;
    longint unsigned mask = (64'd1 << PHASE_W) - 1;
    longint unsigned last_phase = run_phase;
    longint unsigned last_freq = run_freq;
    item.active = word.active;
    for (int offset = 0; offset < OUT_PHASES; offset++) begin
      longint unsigned phase = run_phase;
      longint unsigned freq = run_freq;
      for (int change = 0; change < 2; change++) begin
        if (word.change[change].valid && int'(word.change[change].offset) <= offset) begin
          phase = 64'(word.change[change].phase);
          freq  = 64'(word.change[change].freq);
        end
      end
      item.phase[offset] = (phase + longint'(offset) * freq) & mask;
    end
    for (int change = 0; change < 2; change++) begin
      if (word.change[change].valid) begin
        last_phase = 64'(word.change[change].phase);
        last_freq  = 64'(word.change[change].freq);
      end
    end
    if (word.active) begin
      run_phase = (last_phase + 8 * last_freq) & mask;
      run_freq  = last_freq;
    end
    return item;
  endfunction

  function automatic logic [FREQ_W-1:0] random_freq(int unsigned kind);
    logic [FREQ_W-1:0] value = FREQ_W'({$urandom, $urandom});
    case (kind)
      0: return value;
      1: return FREQ_W'($urandom_range(255, 0));
      2: return -FREQ_W'($urandom_range(255, 0));
      3: return {2'b00, value[FREQ_W-3:0]};
      default: return FREQ_W'(1) << $urandom_range(39, 0);
    endcase
  endfunction

  task automatic random_word(int unsigned active_percent, int unsigned change_percent);
    word = '0;
    word.active = $urandom_range(99, 0) < active_percent;
    if ($urandom_range(99, 0) < change_percent) begin
      int unsigned first = $urandom_range(7, 0);
      int unsigned kind = $urandom_range(4, 0);
      word.change[0].valid  = 1'b1;
      word.change[0].start  = 1'(($urandom));
      word.change[0].offset = OFFSET_W'(first);
      word.change[0].phase  = PHASE_W'({$urandom, $urandom});
      word.change[0].freq   = random_freq(kind);
      if ($urandom_range(2, 0) == 0) begin
        word.change[1].valid  = 1'b1;
        word.change[1].offset = OFFSET_W'($urandom_range(7, first));
        word.change[1].phase  = PHASE_W'({$urandom, $urandom});
        word.change[1].freq   = random_freq(kind);
      end
    end
  endtask

  task automatic compare_outputs();
    expect_t item = pipeline.pop_front();
    if (item.active) begin
      for (int sample = 0; sample < OUT_PHASES; sample ++) begin
        check_sample("output", sample, item.phase[sample], out_cos[sample], out_sin[sample]);
      end
      for (int sample = 0; sample < RO_PHASES; sample ++) begin
        check_sample("readout", sample, item.phase[RO_STRIDE*sample], ro_cos[sample],
                     ro_sin[sample]);
      end
    end else begin
      if (out_cos !== held_out_cos || ro_cos !== held_ro_cos) report("idle output changed");
    end
    held_out_cos = out_cos;
    held_ro_cos  = ro_cos;
  endtask

  initial begin
    int unsigned seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    for (int index = 0; index < 512; index++) begin
      table_values[index] =
          round_away(real'(NCO_MAX) * $sin(TWO_PI * (real'(index) + 0.5) / 2048.0));
    end
    cycle = 0;
    word = '0;
    run_phase = 0;
    run_freq = 0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // a first word always starts a segment
    @(negedge clk);
    random_word(100, 100);
    word.change[0].offset = '0;
    pipeline.push_back(word_phases());
    for (int unsigned index = 0; index < WORDS; index++) begin
      @(negedge clk);
      if (pipeline.size() == NCO_LAT) compare_outputs();
      if (index < WORDS / 2) random_word(90, 30);
      else random_word(60, 70);
      pipeline.push_back(word_phases());
    end
    repeat (NCO_LAT) begin
      @(negedge clk);
      compare_outputs();
      word = '0;
      pipeline.push_back(word_phases());
    end

    $display("checked %0d samples, rms error %f LSB, max error %f LSB", checked,
             $sqrt(error_sum / real'(error_count)), error_max);
    if ($sqrt(error_sum / real'(error_count)) > 0.75) report("rms error above 0.75 LSB");
    if (error_max > 1.5) report("error above 1.5 LSB");
    if (errors == 0) $display("PASS");
    $finish;
  end

endmodule
