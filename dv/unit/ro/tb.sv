module tb;
  import tmg_pkg::*;

  localparam int unsigned SEED = 11;
  localparam int unsigned SIM_WORDS = 16000;
  localparam int unsigned WATCHDOG_CYCLES = SIM_WORDS - 100;
  localparam int unsigned RESULT_LATENCY = 12;
  localparam int unsigned TABLE_SIZE = 512;
  localparam longint NCO_LIMIT = 131071;
  localparam longint KD = 51472;
  localparam int unsigned BEATS_PER_ROW = 2;
  localparam int unsigned TONES_PER_BEAT = TONES / BEATS_PER_ROW;
  localparam real TWO_PI = 6.283185307179586;

  logic clk;
  logic rst_n;
  logic host_seq_abort;
  logic [TIME_W-1:0] timebase;
  logic tb_load;
  logic tb_load_now;
  logic tb_armed;
  logic sync;
  logic load_on_sync_q;
  logic [TIME_W-1:0] tb_value;
  longint cycle;
  logic ro_insert;
  tq_entry_t ro_entry;
  tq_free_t [TQ_RELEASE-1:0] sched_free;
  logic [ADC_WORD_W-1:0] adc_word;
  logic [SHIFT_W-1:0] ro_shift;
  disc_cfg_t [TONES-1:0] ro_disc;
  fault_clear_t fault_clear;
  mem_req_t mem_req;
  mem_rsp_t mem_rsp;
  ro_status_t ro_status;
  ro_result_t [TONES-1:0] result;
  ro_drop_t drop;

  tmg_ro u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .host_seq_abort_i     (host_seq_abort),
      .host_timebase_i      (timebase),
      .sync_i               (sync),
      .host_tb_armed_i      (tb_armed),
      .host_tb_load_now_i   (tb_load_now),
      .host_tb_value_i      (tb_value),
      .exec_ro_insert_i     (ro_insert),
      .exec_tq_entry_i      (ro_entry),
      .ro_sched_free_o      (sched_free),
      .adc_ro_data_i        (adc_word),
      .host_ro_shift_i      (ro_shift),
      .host_ro_disc_i       (ro_disc),
      .host_ro_fault_clear_i(fault_clear),
      .host_ro_mem_i        (mem_req),
      .ro_host_mem_o        (mem_rsp),
      .ro_host_status_o     (ro_status),
      .ro_fb_result_o       (result),
      .ro_fb_drop_o         (drop)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timebase <= '0;
      cycle    <= 0;
    end else begin
      timebase <= tb_load ? tb_value : timebase + TIME_W'(DAC_SAMPLES);
      cycle    <= cycle + 1;
    end
  end

  // a load alternates between the immediate form and an armed sync_i. between loads the arm
  // state and sync_i are each high alone in some cycles, and must not load
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_on_sync_q <= 1'b0;
    end else if (tb_load) begin
      load_on_sync_q <= !load_on_sync_q;
    end
  end

  always_comb begin
    tb_load_now = tb_load && !load_on_sync_q;
    tb_armed = cycle[1] || (tb_load && load_on_sync_q);
    sync = tb_load ? (cycle[0] || load_on_sync_q) : (cycle[0] && !cycle[1]);
  end

  int errors;

  // Adc samples, resonator-like sum of tones, indexed by the cycle so that the words around a
  // timebase load stay those of the old count. A word time maps to its cycle by the timebase
  // and cycle at the time a window is set up.
  int adc_mem[SIM_WORDS][ADC_SAMPLES];
  real tone_amp[TONES];
  real tone_phase[TONES];
  logic [FREQ_W-1:0] tone_freq[TONES];

  always_comb begin
    for (int j = 0; j < ADC_SAMPLES; j++) begin
      adc_word[j*ADC_W+:ADC_W] = ADC_W'(adc_mem[int'(cycle%64'(SIM_WORDS))][j]);
    end
  end

  // model state. a tone frame is its state at the last timebase load, abort or reset, and the
  // operations since, in queue order (time, thread, insertion)
  int nco_table[TABLE_SIZE];
  int weight_mem[WEIGHT_ROWS][TONES][2];
  logic [FREQ_W-1:0] frame_freq[TONES];
  logic [PHASE_W-1:0] frame_phase[TONES];
  logic [TIME_W-1:0] frame_tref[TONES];

  typedef struct {
    logic [TIME_W-1:0]  time_stamp;
    int                 thread;
    int                 order;
    timed_op_e          op;
    logic [FREQ_W-1:0]  freq;
    logic [PHASE_W-1:0] value;
  } frame_op_t;

  frame_op_t frame_ops[TONES][$];
  int op_order;

  typedef struct {
    logic [TIME_W-1:0] time_stamp;
    logic [THREAD_W-1:0] thread;
    logic no_wake;
    logic state;
    logic [RESULT_IQ_W-1:0] i_value;
    logic [RESULT_IQ_W-1:0] q_value;
  } expect_t;

  typedef struct {
    logic [THREAD_W-1:0] thread;
    logic [TONES-1:0] tones;
  } expect_drop_t;

  expect_t expected[TONES][$];
  longint expected_cycle[TONES][$];
  expect_drop_t expected_drops[$];
  int results_seen;
  int states_set;
  int saturated;

  function automatic void nco(input logic [PHASE_W-1:0] theta, output longint cos_value,
                              output longint sin_value);
    logic [1:0] quadrant;
    int index;
    logic [28:0] rest;
    logic signed [15:0] delta;
    longint slope;
    longint s0;
    longint c0;
    longint sinq;
    longint cosq;
    quadrant = theta[39:38];
    index = int'(theta[37:29]);
    rest = theta[28:0];
    delta = {~rest[28], rest[27:13]};
    slope = (longint'(delta) * KD) >>> 16;
    s0 = longint'(nco_table[index]);
    c0 = longint'(nco_table[TABLE_SIZE-1-index]);
    sinq = s0 + ((c0 * slope + (64'sd1 <<< 23)) >>> 24);
    cosq = c0 - ((s0 * slope + (64'sd1 <<< 23)) >>> 24);
    if (sinq > NCO_LIMIT) sinq = NCO_LIMIT;
    if (sinq < -NCO_LIMIT) sinq = -NCO_LIMIT;
    if (cosq > NCO_LIMIT) cosq = NCO_LIMIT;
    if (cosq < -NCO_LIMIT) cosq = -NCO_LIMIT;
    case (quadrant)
      2'd0: begin
        cos_value = cosq;
        sin_value = sinq;
      end
      2'd1: begin
        cos_value = -sinq;
        sin_value = cosq;
      end
      2'd2: begin
        cos_value = -cosq;
        sin_value = -sinq;
      end
      default: begin
        cos_value = sinq;
        sin_value = -cosq;
      end
    endcase
  endfunction

  function automatic logic [PHASE_W-1:0] state_phi(logic [FREQ_W-1:0] freq,
                                                   logic [PHASE_W-1:0] phase,
                                                   logic [TIME_W-1:0] tref,
                                                   logic [TIME_W-1:0] sample);
    logic [TIME_W-1:0] elapsed;
    elapsed = sample - tref;
    return phase + PHASE_W'(freq * elapsed);
  endfunction

  // Interface manual, Frames: an operation at time t takes effect at sample t, and operations
  // at one time apply in queue order
  function automatic void apply_op(frame_op_t op, inout logic [FREQ_W-1:0] freq,
                                   inout logic [PHASE_W-1:0] phase, inout logic [TIME_W-1:0] tref);
    case (op.op)
      TOP_FRAME: begin
        freq  = op.freq;
        phase = op.value;
        tref  = op.time_stamp;
      end
      TOP_FREQ: begin
        phase = state_phi(freq, phase, tref, op.time_stamp);
        tref  = op.time_stamp;
        freq  = op.freq;
      end
      TOP_PHASE: begin
        phase = op.value;
        tref  = op.time_stamp;
      end
      default: phase = phase + op.value;
    endcase
  endfunction

  function automatic logic [PHASE_W-1:0] frame_phi(int tone, logic [TIME_W-1:0] sample);
    logic [FREQ_W-1:0] freq;
    logic [PHASE_W-1:0] phase;
    logic [TIME_W-1:0] tref;
    freq  = frame_freq[tone];
    phase = frame_phase[tone];
    tref  = frame_tref[tone];
    foreach (frame_ops[tone][i]) begin
      if (frame_ops[tone][i].time_stamp > sample) break;
      apply_op(frame_ops[tone][i], freq, phase, tref);
    end
    return state_phi(freq, phase, tref, sample);
  endfunction

  // a timebase load: the state so far stays, and later operations count in the new count
  function automatic void settle_frames();
    for (int k = 0; k < TONES; k++) begin
      foreach (frame_ops[k][i]) begin
        apply_op(frame_ops[k][i], frame_freq[k], frame_phase[k], frame_tref[k]);
      end
      frame_ops[k].delete();
    end
  endfunction

  function automatic int word_cycle(logic [TIME_W-1:0] word);
    logic [TIME_W-1:0] ahead;
    ahead = word - word_of(timebase);
    return int'(cycle + (longint'(ahead) >> WORD_SHIFT));
  endfunction

  function automatic longint wrap_acc(longint value);
    return (value <<< (64 - ACC_W)) >>> (64 - ACC_W);
  endfunction

  function automatic longint sat_iq(longint value);
    if (value > 64'sd2147483647) return 64'sd2147483647;
    if (value < -64'sd2147483648) return -64'sd2147483648;
    return value;
  endfunction

  // expected result of one tone of one window
  function automatic expect_t model_window(int tone, logic [TIME_W-1:0] start_word, int length,
                                           int row, logic [THREAD_W-1:0] thread, logic no_wake,
                                           int shift, disc_cfg_t disc);
    expect_t e;
    longint  acc_i;
    longint  acc_q;
    longint  value_i;
    longint  value_q;
    longint  decision;
    acc_i = 0;
    acc_q = 0;
    for (int n = 0; n < length; n++) begin
      logic [TIME_W-1:0] word;
      longint sum_i;
      longint sum_q;
      longint demod_i;
      longint demod_q;
      longint weight_i;
      longint weight_q;
      int weight_row;
      word  = start_word + TIME_W'(n * DAC_SAMPLES);
      sum_i = 0;
      sum_q = 0;
      for (int j = 0; j < ADC_SAMPLES; j++) begin
        longint c;
        longint s;
        longint x;
        nco(frame_phi(tone, word + TIME_W'(2 * j)), c, s);
        x = longint'(adc_mem[word_cycle(word)%SIM_WORDS][j]);
        sum_i += x * c;
        sum_q -= x * s;
      end
      demod_i = (sum_i + 64'sd32768) >>> 16;
      demod_q = (sum_q + 64'sd32768) >>> 16;
      weight_row = (row + n) % WEIGHT_ROWS;
      weight_i = longint'(weight_mem[weight_row][tone][0]);
      weight_q = longint'(weight_mem[weight_row][tone][1]);
      acc_i = wrap_acc(acc_i + demod_i * weight_i - demod_q * weight_q);
      acc_q = wrap_acc(acc_q + demod_i * weight_q + demod_q * weight_i);
    end
    if (sat_iq(
            acc_i >>> shift
        ) != (acc_i >>> shift) || sat_iq(
            acc_q >>> shift
        ) != (acc_q >>> shift)) begin
      saturated++;
    end
    value_i = sat_iq(acc_i >>> shift);
    value_q = sat_iq(acc_q >>> shift);
    decision = longint'($signed(disc.coef_i)) * value_i + longint'($signed(disc.coef_q)) * value_q -
        (longint'($signed(disc.threshold)) <<< 16);
    e.time_stamp = start_word + (TIME_W'(length) - 1) * TIME_W'(DAC_SAMPLES);
    e.thread = thread;
    e.no_wake = no_wake;
    e.state = decision >= 0;
    e.i_value = RESULT_IQ_W'(value_i);
    e.q_value = RESULT_IQ_W'(value_q);
    return e;
  endfunction

  // result and drop checks
  always @(posedge clk) begin
    if (rst_n) begin
      for (int k = 0; k < TONES; k++) begin
        if (result[k].valid) begin
          results_seen++;
          states_set += int'(result[k].state);
          if (expected[k].size() == 0) begin
            $error("tone %0d unexpected result at %0h", k, timebase);
            errors++;
          end else begin
            expect_t e;
            longint  when;
            e = expected[k].pop_front();
            when = expected_cycle[k].pop_front();
            if (cycle != when ||
                result[k].time_stamp != e.time_stamp || result[k].thread != e.thread ||
                result[k].no_wake != e.no_wake || result[k].state != e.state ||
                result[k].i_value != e.i_value || result[k].q_value != e.q_value) begin
              $error(
                  "tone %0d at %0h: got M %0h I %0d Q %0d bit %0b thread %0d, expected M %0h I %0d Q %0d bit %0b thread %0d",
                  k, timebase, result[k].time_stamp, $signed(result[k].i_value),
                  $signed(result[k].q_value), result[k].state, result[k].thread, e.time_stamp,
                  $signed(e.i_value), $signed(e.q_value), e.state, e.thread);
              errors++;
            end
          end
        end else if (expected[k].size() != 0 && cycle == expected_cycle[k][0]) begin
          $error("tone %0d missing result at %0h", k, timebase);
          errors++;
        end
      end
      // drops of one load may come in any order
      if (drop.valid) begin
        int match;
        match = -1;
        foreach (expected_drops[i]) begin
          if (match < 0 && drop.thread == expected_drops[i].thread &&
              drop.tones == expected_drops[i].tones) begin
            match = i;
          end
        end
        if (match < 0) begin
          $error("unexpected drop: thread %0d tones %h", drop.thread, drop.tones);
          errors++;
        end else begin
          expected_drops.delete(match);
        end
      end
    end
  end

  // weight port answers, each in the second cycle after its request. read data holds from the
  // last accepted read, zero from reset.
  typedef struct {
    logic                  write;
    logic                  refused;
    logic [AXI_DATA_W-1:0] rdata;
    int                    beat;
    string                 what;
  } beat_check_t;

  beat_check_t beat_next;
  beat_check_t beat_pipe[2];
  logic [1:0] beat_pipe_valid;
  logic [AXI_DATA_W-1:0] weight_held;

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_pipe_valid = '0;
    end else begin
      beat_pipe[1] = beat_pipe[0];
      beat_pipe[0] = beat_next;
      beat_pipe_valid = {beat_pipe_valid[0], mem_req.valid};
    end
  end

  // nothing valid in reset, checked from the second falling edge of a reset on, after the reset
  // values have settled
  logic reset_held;

  always @(negedge clk) begin
    reset_held <= !rst_n;
    if (reset_held && !rst_n && (mem_rsp.ready || sched_free[0].valid || sched_free[1].valid || drop.valid)) begin
      $error("output valid in reset");
      errors++;
    end
    for (int k = 0; k < TONES; k++) begin
      if (reset_held && !rst_n && result[k].valid) begin
        $error("result valid in reset");
        errors++;
      end
    end

    // weight port
    if (!rst_n) begin
      weight_held = '0;
    end else begin
      if (mem_rsp.ready !== beat_pipe_valid[1]) begin
        $error("weight port ready %0b, expected %0b", mem_rsp.ready, beat_pipe_valid[1]);
        errors++;
      end
      if (beat_pipe_valid[1]) begin
        if (mem_rsp.error !== beat_pipe[1].refused) begin
          $error("%s: weight %s %s, expected %s", beat_pipe[1].what,
                 beat_pipe[1].write ? "write" : "read", mem_rsp.error ? "refused" : "taken",
                 beat_pipe[1].refused ? "refused" : "taken");
          errors++;
        end
        if (!beat_pipe[1].refused && !beat_pipe[1].write) weight_held = beat_pipe[1].rdata;
      end
      if (mem_rsp.rdata !== weight_held) begin
        $error("weight port read data %h, expected %h", mem_rsp.rdata, weight_held);
        errors++;
      end
    end
  end

  // stimulus
  task automatic next_cycle();
    @(negedge clk);
    ro_insert = 1'b0;
    fault_clear = '0;
    host_seq_abort = 1'b0;
    tb_load = 1'b0;
  endtask

  task automatic wait_until(logic [TIME_W-1:0] when);
    while (timebase < when) next_cycle();
  endtask

  // the weight port check above judges the answer, in the second cycle after the request
  task automatic mem_access(logic write, int beat, logic [AXI_DATA_W-1:0] wdata, logic expect_error,
                            output logic [AXI_DATA_W-1:0] rdata);
    mem_req.valid = 1'b1;
    mem_req.write = write;
    mem_req.addr  = MEM_ADDR_W'(beat);
    mem_req.wdata = wdata;
    beat_next = '{write: write, refused: expect_error, rdata: weight_beat(beat), beat: beat,
                  what: $sformatf("beat %0d", beat)};
    @(negedge clk);
    mem_req = '0;
    @(negedge clk);
    rdata = mem_rsp.rdata;
  endtask

  function automatic logic [AXI_DATA_W-1:0] weight_beat(int beat);
    logic [AXI_DATA_W-1:0] data;
    for (int m = 0; m < TONES_PER_BEAT; m++) begin
      int tone;
      tone = (beat % BEATS_PER_ROW) * TONES_PER_BEAT + m;
      data[m*2*WEIGHT_W+:WEIGHT_W] = WEIGHT_W'(weight_mem[beat/BEATS_PER_ROW][tone][0]);
      data[m*2*WEIGHT_W+WEIGHT_W+:WEIGHT_W] = WEIGHT_W'(weight_mem[beat/BEATS_PER_ROW][tone][1]);
    end
    return data;
  endfunction

  // a weight write of the stored value, refused or taken as expected
  task automatic weight_probe(int beat, logic refused, string what);
    mem_req.valid = 1'b1;
    mem_req.write = 1'b1;
    mem_req.addr  = MEM_ADDR_W'(beat);
    mem_req.wdata = weight_beat(beat);
    beat_next = '{write: 1'b1, refused: refused, rdata: '0, beat: beat, what: what};
    @(negedge clk);
    mem_req = '0;
  endtask

  task automatic insert(tq_entry_t entry);
    ro_insert = 1'b1;
    ro_entry  = entry;
    next_cycle();
  endtask

  // a frame operation, inserted and added to the model in queue order
  task automatic insert_op(int tone, logic [TIME_W-1:0] when, timed_op_e op,
                           logic [FREQ_W-1:0] freq, logic [PHASE_W-1:0] phase, int thread = 0);
    tq_entry_t entry;
    tq_frame_t value;
    frame_op_t model_op;
    int position;
    value.freq = freq;
    value.phase = phase;
    entry = '0;
    entry.time_stamp = when;
    entry.thread = THREAD_W'(thread);
    entry.op = op;
    entry.frame = FRAME_W'(tone);
    entry.data = value;
    model_op = '{time_stamp: when, thread: thread, order: op_order, op: op, freq: freq,
                 value: phase};
    op_order++;
    position = frame_ops[tone].size();
    foreach (frame_ops[tone][i]) begin
      if (frame_ops[tone][i].time_stamp > when ||
          (frame_ops[tone][i].time_stamp == when && frame_ops[tone][i].thread > thread)) begin
        position = i;
        break;
      end
    end
    frame_ops[tone].insert(position, model_op);
    insert(entry);
  endtask

  task automatic insert_frame(int tone, logic [TIME_W-1:0] when, logic [FREQ_W-1:0] freq,
                              logic [PHASE_W-1:0] phase);
    insert_op(tone, when, TOP_FRAME, freq, phase);
  endtask

  function automatic logic [PHASE_W-1:0] random_phase();
    return PHASE_W'({$urandom(), $urandom()});
  endfunction

  // a random frame operation, with a frequency near the tone's own
  task automatic insert_random_op(int tone, logic [TIME_W-1:0] when, int thread);
    timed_op_e op;
    logic [FREQ_W-1:0] freq;
    op = timed_op_e'(int'(TOP_FRAME) + $urandom_range(3));
    freq = tone_freq[tone] + FREQ_W'($urandom_range(1 << 20));
    insert_op(tone, when, op, freq, random_phase(), thread);
  endtask

  // acquire, with its expected results or drop
  task automatic acquire(logic [TIME_W-1:0] when, logic [TONES-1:0] tones, int row, int length,
                         int thread, logic no_wake, logic dropped, int shift);
    tq_entry_t entry;
    tq_acq_t   value;
    value.tones = tones;
    value.no_wake = no_wake;
    value.weight_row = WEIGHT_ROW_W'(row);
    value.length = ACQ_LEN_W'(length);
    entry = '0;
    entry.time_stamp = when;
    entry.thread = THREAD_W'(thread);
    entry.op = TOP_ACQUIRE;
    entry.data = TQ_DATA_W'(value);
    if (dropped) begin
      expect_drop_t d;
      d.thread = THREAD_W'(thread);
      d.tones  = tones;
      expected_drops.push_back(d);
    end else begin
      for (int k = 0; k < TONES; k++) begin
        if (tones[k]) begin
          expected[k].push_back(
              model_window(
              k, word_of(when), length, row, THREAD_W'(thread), no_wake, shift, ro_disc[k]));
          expected_cycle[k].push_back(longint'(word_cycle(window_end(when, length)
                                      )) + 64'(RESULT_LATENCY));
        end
      end
    end
    insert(entry);
  endtask

  task automatic set_disc(int shift, int spread);
    ro_shift = SHIFT_W'(shift);
    for (int k = 0; k < TONES; k++) begin
      ro_disc[k].coef_i = DISC_COEF_W'($urandom());
      ro_disc[k].coef_q = DISC_COEF_W'($urandom());
      ro_disc[k].threshold = REG_W'($signed($urandom_range(2 * spread)) - spread);
    end
  endtask

  // An abort or reset ends every window, and the frames restart from zero.
  function automatic void forget_windows();
    for (int k = 0; k < TONES; k++) begin
      expected[k].delete();
      expected_cycle[k].delete();
      frame_freq[k]  = '0;
      frame_phase[k] = '0;
      frame_tref[k]  = '0;
      frame_ops[k].delete();
    end
  endfunction

  // The premise of a test, every clock gate of the lane open or every one closed in this cycle.
  // It reads the gate enables and is no check of the results.
  task automatic expect_faults(logic late, logic collision, string what);
    if (ro_status.late != late || ro_status.collision != collision) begin
      $error("%s: late %0b collision %0b, expected %0b %0b", what, ro_status.late,
             ro_status.collision, late, collision);
      errors++;
    end
  endtask

  task automatic expect_gates(logic open, string what);
    logic all_open;
    logic all_closed;
    all_open = (&u_dut.nco_gate_q) && (&u_dut.word_gate_q) && (&u_dut.result_gate_q) &&
        u_dut.adc_gate_q && u_dut.end_gate_q && u_dut.ctrl_clk_en && u_dut.weight_en;
    all_closed = !(|u_dut.nco_gate_q) && !(|u_dut.word_gate_q) && !(|u_dut.result_gate_q) &&
        !u_dut.adc_gate_q && !u_dut.end_gate_q && !u_dut.ctrl_clk_en && !u_dut.weight_en;
    if (open ? !all_open : !all_closed) begin
      $error("%s: clock gates not all %s", what, open ? "open" : "closed");
      errors++;
    end
  endtask

  function automatic logic [TIME_W-1:0] window_end(logic [TIME_W-1:0] start, int length);
    return word_of(start) + (TIME_W'(length) - 1) * TIME_W'(DAC_SAMPLES);
  endfunction

  // Entries of one batch by word, so that no n consecutive words hold more than 2 (n + 3) and
  // every entry leaves the queue on time (Interface manual, Lane queues).
  int batch_words[longint];
  int batch_entries;

  function automatic void batch_start();
    batch_words.delete();
    batch_entries = 0;
  endfunction

  function automatic bit batch_fits(logic [TIME_W-1:0] when, int count);
    longint word;
    word = longint'(when) >>> WORD_SHIFT;
    if (batch_entries + count > 24) return 1'b0;
    for (longint first = word - 12; first <= word; first++) begin
      for (longint last = word; last <= word + 12; last++) begin
        int total;
        total = count;
        for (longint w = first; w <= last; w++) begin
          if (batch_words.exists(w)) total += batch_words[w];
        end
        if (total > 2 * (int'(last - first) + 1 + 3)) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic void batch_take(logic [TIME_W-1:0] when, int count);
    longint word;
    word = longint'(when) >>> WORD_SHIFT;
    if (!batch_words.exists(word)) batch_words[word] = 0;
    batch_words[word] += count;
    batch_entries += count;
  endfunction

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

  initial begin
    int seed;
    logic [AXI_DATA_W-1:0] rdata;
    logic [TIME_W-1:0] base;
    logic [TIME_W-1:0] next_start;
    // +seed=n draws from SEED + n - 1, so seed 1 keeps the fixed stimulus
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(SEED + seed - 1));
    errors = 0;
    op_order = 0;
    results_seen = 0;
    states_set = 0;
    saturated = 0;
    rst_n = 1'b0;
    ro_insert = 1'b0;
    ro_entry = '0;
    mem_req = '0;
    fault_clear = '0;
    host_seq_abort = 1'b0;
    ro_shift = '0;
    ro_disc = '0;
    tb_load = 1'b0;
    tb_value = '0;

    for (int k = 0; k < TABLE_SIZE; k++) begin
      nco_table[k] = $rtoi((2.0 ** 17 - 1.0) * $sin(TWO_PI * (k + 0.5) / 2048.0) + 0.5);
    end

    // tones of the resonator and the frames that follow them
    for (int k = 0; k < TONES; k++) begin
      longint freq;
      freq = longint'($urandom_range(2000)) - 1000;
      tone_freq[k] = FREQ_W'(freq * 64'd549755813);
      tone_amp[k] = 300.0 + $urandom_range(600);
      tone_phase[k] = TWO_PI * $urandom_range(999) / 1000.0;
    end
    for (int w = 0; w < SIM_WORDS; w++) begin
      for (int j = 0; j < ADC_SAMPLES; j++) begin
        real value;
        longint sample;
        sample = longint'(w) * DAC_SAMPLES + 2 * j;
        value  = 0.0;
        for (int k = 0; k < TONES; k++) begin
          real turns;
          turns = $itor($signed(tone_freq[k])) / (2.0 ** 40) * $itor(sample);
          value += tone_amp[k] * $cos(TWO_PI * turns + tone_phase[k]);
        end
        value += $itor($urandom_range(40)) - 20.0;
        adc_mem[w][j] = $rtoi(value);
      end
    end
    for (int r = 0; r < WEIGHT_ROWS; r++) begin
      for (int k = 0; k < TONES; k++) begin
        weight_mem[r][k][0] = int'($urandom_range(8000)) + 8000;
        weight_mem[r][k][1] = int'($urandom_range(8000)) - 4000;
        if (r % 97 == 5) begin
          weight_mem[r][k][0] = int'($signed(16'($urandom())));
        end
      end
    end

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    next_cycle();

    // weights through the host port, then read back a few
    for (int beat = 0; beat < WEIGHT_ROWS * BEATS_PER_ROW; beat++) begin
      mem_access(1'b1, beat, weight_beat(beat), 1'b0, rdata);
    end
    for (int i = 0; i < 16; i++) begin
      int beat;
      beat = $urandom_range(WEIGHT_ROWS * BEATS_PER_ROW - 1);
      mem_access(1'b0, beat, '0, 1'b0, rdata);
      if (rdata != weight_beat(beat)) begin
        $error("weight read back mismatch at beat %0d", beat);
        errors++;
      end
    end

    // tone frames
    base = word_of(timebase) + TIME_W'(300 * DAC_SAMPLES);
    for (int k = 0; k < TONES; k++) begin
      insert_frame(k, base + TIME_W'(k * DAC_SAMPLES) + TIME_W'(k), tone_freq[k], PHASE_W'({
                   $urandom(), $urandom()}));
    end
    set_disc(10, 4000);

    // long window, back-to-back window across the row wrap, an overlapping one, short windows
    base = base + TIME_W'(100 * DAC_SAMPLES);
    acquire(base + 3, 8'hff, 3, 24, 1, 1'b0, 1'b0, 10);
    next_start = window_end(base, 24) + TIME_W'(DAC_SAMPLES);
    acquire(next_start, 8'h5a, 1018, 12, 2, 1'b1, 1'b0, 10);
    acquire(next_start + TIME_W'(2 * DAC_SAMPLES), 8'h0f, 40, 3, 3, 1'b0, 1'b1, 10);
    next_start = window_end(next_start, 12) + TIME_W'(DAC_SAMPLES);
    for (int i = 0; i < 3; i++) begin
      acquire(next_start, TONES'(8'h81 << i | 8'h10), 700 + i, 1, 4 + i, 1'b0, 1'b0, 10);
      next_start = next_start + TIME_W'(DAC_SAMPLES);
    end

    // a weight write and read during the long window are refused
    wait_until(base + TIME_W'(4 * DAC_SAMPLES));
    mem_access(1'b1, 20, '1, 1'b1, rdata);
    mem_access(1'b0, 20, '0, 1'b1, rdata);
    wait_until(next_start + TIME_W'(40 * DAC_SAMPLES));
    mem_access(1'b0, 20, '0, 1'b0, rdata);
    if (rdata != weight_beat(20)) begin
      $error("refused write changed the weights");
      errors++;
    end
    expect_faults(1'b0, 1'b1, "overlapping acquires");

    // late acquire, which takes no weight lock
    acquire(word_of(timebase) + TIME_W'(12 * DAC_SAMPLES), 8'h33, 0, 4, 5, 1'b0, 1'b1, 10);
    for (int i = 0; i < 30; i++) begin
      weight_probe(77, 1'b0, "late acquire");
    end
    if (!ro_status.late) begin
      $error("late fault expected");
      errors++;
    end
    fault_clear.late = 1'b1;
    fault_clear.collision = 1'b1;
    next_cycle();
    next_cycle();
    expect_faults(1'b0, 1'b0, "faults cleared");

    // saturating shift, then random windows with gaps
    for (int phase = 0; phase < 5; phase++) begin
      int shift;
      shift = (phase == 0) ? 0 : $urandom_range(4, 20);
      set_disc(shift, 1 << $urandom_range(4, 24));
      next_start = word_of(timebase) + TIME_W'(60 * DAC_SAMPLES);
      for (int i = 0; i < 8; i++) begin
        int length;
        length = (phase == 0) ? $urandom_range(60, 120) : $urandom_range(1, 40);
        acquire(next_start + TIME_W'($urandom_range(7)), TONES'($urandom_range(1, 255)),
                $urandom_range(WEIGHT_ROWS - 1), length, $urandom_range(7), 1'($urandom()), 1'b0,
                shift);
        next_start = window_end(next_start, length) + TIME_W'($urandom_range(1, 3) * DAC_SAMPLES);
      end
      wait_until(next_start + TIME_W'(40 * DAC_SAMPLES));
    end

    // Frame operations inside windows (Interface manual, Frames and Readout lanes). Operations
    // ahead of an acquire in queue order but inside its first word act from their own sample,
    // for every acquire offset, every operation and an operation at the acquire's own time from
    // a lower thread. Each window's expected results are formed when its acquire is inserted,
    // so its operations are inserted first, and queue order comes from time and thread.
    set_disc(12, 1 << 12);
    for (int i = 0; i < 16; i++) begin
      int tone;
      int offset;
      timed_op_e op;
      logic [TIME_W-1:0] op_time;
      next_start = word_of(timebase) + TIME_W'(60 * DAC_SAMPLES);
      tone = i % TONES;
      offset = 1 + i % 7;
      op = timed_op_e'(int'(TOP_FRAME) + i % 4);
      op_time = next_start + TIME_W'(unsigned'((offset == 1) ? 0 : 1 + i % (offset - 1)));
      insert_op(tone, op_time, op, tone_freq[tone] + FREQ_W'($urandom_range(1 << 20)),
                random_phase(), 0);
      if (i >= 8) begin
        insert_op(tone, next_start + TIME_W'(offset), TOP_VZ, '0, random_phase(), 1);
      end
      acquire(next_start + TIME_W'(offset), TONES'(1 << tone) | TONES'(1 << ((tone + 3) % TONES)),
              $urandom_range(WEIGHT_ROWS - 1), 2, 2, 1'b0, 1'b0, 12);
      wait_until(next_start + TIME_W'(20 * DAC_SAMPLES));
    end

    // several operations on one tone inside one word of a window: a third change in the first
    // word and in a later one, operations at one sample, at offset 7, and one at the window's
    // first sample before and after the acquire in queue order
    next_start = word_of(timebase) + TIME_W'(60 * DAC_SAMPLES);
    insert_op(3, next_start + 2, TOP_PHASE, '0, PHASE_W'(40'h40_0000_0000), 0);
    insert_op(3, next_start + 4, TOP_VZ, '0, PHASE_W'(40'h10_0000_0000), 0);
    insert_op(3, next_start + 9, TOP_VZ, '0, random_phase(), 0);
    insert_op(3, next_start + 10, TOP_FREQ, tone_freq[3] + FREQ_W'(12345), '0, 0);
    insert_op(3, next_start + 12, TOP_VZ, '0, random_phase(), 0);
    insert_op(5, next_start, TOP_VZ, '0, random_phase(), 0);
    acquire(next_start, 8'h28, 0, 3, 1, 1'b0, 1'b0, 12);
    wait_until(next_start + TIME_W'(20 * DAC_SAMPLES));

    next_start = word_of(timebase) + TIME_W'(60 * DAC_SAMPLES);
    for (int offset = 1; offset < DAC_SAMPLES; offset++) begin
      insert_op(6, next_start + TIME_W'(2 * DAC_SAMPLES + offset),
                (offset % 3 == 0) ? TOP_FREQ : TOP_VZ,
                tone_freq[6] + FREQ_W'($urandom_range(1 << 16)), random_phase(), offset % 2);
    end
    insert_op(6, next_start + TIME_W'(2 * DAC_SAMPLES + 7), TOP_VZ, '0, random_phase(), 2);
    insert_op(1, next_start, TOP_PHASE, '0, random_phase(), 2);
    insert_op(6, next_start, TOP_VZ, '0, random_phase(), 3);
    acquire(next_start, 8'h42, 9, 4, 1, 1'b0, 1'b0, 12);
    wait_until(next_start + TIME_W'(20 * DAC_SAMPLES));
    expect_faults(1'b0, 1'b0, "operations inside windows");

    // random windows, each with operations on its own tones and others in bursts of up to five
    // in one word, inside the window and in the words just before and after it
    for (int i = 0; i < 40; i++) begin
      int length;
      logic [TONES-1:0] tones;
      logic [TIME_W-1:0] acquire_time;
      length = $urandom_range(1, 10);
      tones = TONES'($urandom_range(1, 255));
      next_start = word_of(timebase) + TIME_W'(60 * DAC_SAMPLES);
      acquire_time = next_start + TIME_W'($urandom_range(7));
      batch_start();
      batch_take(acquire_time, 1);
      for (int w = -1; w <= length; w++) begin
        int burst;
        burst = ($urandom_range(2) == 0) ? 0 : $urandom_range(1, 5);
        for (int b = 0; b < burst; b++) begin
          logic [TIME_W-1:0] when;
          int tone;
          when = next_start + TIME_W'(w * int'(DAC_SAMPLES) + int'($urandom_range(7)));
          tone = $urandom_range(TONES - 1);
          if ($urandom_range(3) != 0) begin
            for (int k = 0; k < TONES; k++) begin
              if (tones[(tone+k)%TONES]) begin
                tone = (tone + k) % TONES;
                break;
              end
            end
          end
          if (batch_fits(when, 1)) begin
            batch_take(when, 1);
            insert_random_op(tone, when, $urandom_range(7));
          end
        end
      end
      acquire(acquire_time, tones, $urandom_range(WEIGHT_ROWS - 1), length,
              $urandom_range(7), 1'($urandom()), 1'b0, 12);
      wait_until(next_start + TIME_W'(unsigned'(length + 16)) * TIME_W'(DAC_SAMPLES));
    end
    expect_faults(1'b0, 1'b0, "random operations inside windows");

    // Timebase loads late in a window, its last word the last one before the load's cut, and
    // after its last word, with the result still in the pipeline. Both windows end normally and
    // keep the time of their own last word.
    set_disc(12, 1 << 12);
    for (int i = 0; i < 2; i++) begin
      logic [TIME_W-1:0] last_word;
      next_start = word_of(timebase) + TIME_W'(60 * DAC_SAMPLES);
      acquire(next_start, 8'h96, 200 + i, 20, 1 + i, 1'b0, 1'b0, 12);
      last_word = window_end(next_start, 20);
      wait_until(
          i == 0 ? last_word - TIME_W'(9 * DAC_SAMPLES) : last_word + TIME_W'(5 * DAC_SAMPLES));
      settle_frames();
      tb_load  = 1'b1;
      tb_value = word_of(timebase) + (5000 + TIME_W'(i)) * TIME_W'(DAC_SAMPLES);
      next_cycle();
      repeat (40) next_cycle();
    end

    // A load cuts an open window whose last word is the first one it cuts, and drops the next
    // window, released and accepted but not started, both without results and with LATE from
    // L + 9. Windows released after the load are checked against each other only, so a backward
    // load takes new windows at times below the dropped ones.
    for (int i = 0; i < 2; i++) begin
      next_start = word_of(timebase) + TIME_W'(60 * DAC_SAMPLES);
      acquire(next_start, 8'h3c, 300, 40, 3, 1'b0, 1'b1, 12);
      acquire(window_end(next_start, 40) + TIME_W'(DAC_SAMPLES), 8'h81, 400, 5, 4, 1'b0, 1'b1, 12);
      wait_until(next_start + TIME_W'(29 * DAC_SAMPLES));
      settle_frames();
      tb_load = 1'b1;
      tb_value = word_of(timebase) +
          ((i == 0) ? -TIME_W'(2000 * DAC_SAMPLES) : TIME_W'(3000 * DAC_SAMPLES));
      next_cycle();
      repeat (8) next_cycle();
      if (ro_status.late) begin
        $error("late fault before L + 9");
        errors++;
      end
      next_cycle();
      expect_faults(1'b1, 1'b0, "cut window in L + 9");
      repeat (10) next_cycle();
      weight_probe(31, 1'b1, "cut window at L + 19");
      weight_probe(31, 1'b0, "cut window at L + 20");
      fault_clear.late = 1'b1;
      repeat (10) next_cycle();
      next_start = word_of(timebase) + TIME_W'(40 * DAC_SAMPLES);
      acquire(next_start, 8'h66, 500, 12, 5, 1'b0, 1'b0, 12);
      wait_until(next_start + TIME_W'(40 * DAC_SAMPLES));
      expect_faults(1'b0, 1'b0, "after a cut window");
    end

    // The weight lock of a window ends 11 cycles after its last word, also with a refused
    // acquire beside it.
    for (int i = 0; i < 2; i++) begin
      logic [TIME_W-1:0] last_word;
      next_start = word_of(timebase) + TIME_W'(40 * DAC_SAMPLES);
      acquire(next_start, 8'h24, 100, 6, 2, 1'b0, 1'b0, 12);
      if (i == 1) begin
        acquire(next_start + TIME_W'(2 * DAC_SAMPLES), 8'h01, 120, 3, 6, 1'b0, 1'b1, 12);
      end
      last_word = window_end(next_start, 6);
      wait_until(last_word + TIME_W'(11 * DAC_SAMPLES));
      weight_probe(52, 1'b1, "window at C + 11");
      weight_probe(52, 1'b0, "window at C + 12");
      repeat (10) next_cycle();
    end
    fault_clear.collision = 1'b1;
    next_cycle();

    // twenty one-word windows back to back, more than the lookahead holds at once
    next_start = word_of(timebase) + TIME_W'(40 * DAC_SAMPLES);
    for (int i = 0; i < 20; i++) begin
      acquire(next_start, TONES'($urandom_range(1, 255)), $urandom_range(WEIGHT_ROWS - 1), 1,
              $urandom_range(7), 1'($urandom()), 1'b0, 12);
      next_start = next_start + TIME_W'(DAC_SAMPLES);
    end
    wait_until(next_start + TIME_W'(30 * DAC_SAMPLES));
    expect_faults(1'b0, 1'b0, "after one-word windows");

    // abort in the middle of a window, weight access in the next cycle, then a fresh start
    set_disc(12, 1 << 12);
    next_start = word_of(timebase) + TIME_W'(60 * DAC_SAMPLES);
    acquire(next_start, 8'hff, 9, 30, 0, 1'b0, 1'b0, 12);
    wait_until(next_start + TIME_W'(10 * DAC_SAMPLES));
    host_seq_abort = 1'b1;
    next_cycle();
    forget_windows();
    mem_access(1'b0, 18, '0, 1'b0, rdata);
    if (rdata != weight_beat(18)) begin
      $error("weight read after abort mismatch");
      errors++;
    end
    base = word_of(timebase) + TIME_W'(40 * DAC_SAMPLES);
    for (int k = 0; k < TONES; k += 2) begin
      insert_frame(k, base + TIME_W'(k * DAC_SAMPLES), tone_freq[k], PHASE_W'({
                   $urandom(), $urandom()}));
    end
    next_start = base + TIME_W'(30 * DAC_SAMPLES);
    acquire(next_start, 8'hff, 500, 17, 6, 1'b1, 1'b0, 12);
    wait_until(next_start + TIME_W'(40 * DAC_SAMPLES));

    // reset in the middle of a window, weight access in the first cycle after it, then a new window
    next_start = word_of(timebase) + TIME_W'(60 * DAC_SAMPLES);
    acquire(next_start, 8'h77, 64, 25, 2, 1'b0, 1'b0, 12);
    wait_until(next_start + TIME_W'(5 * DAC_SAMPLES));
    rst_n = 1'b0;
    forget_windows();
    repeat (3) next_cycle();
    rst_n = 1'b1;
    mem_access(1'b0, 1001, '0, 1'b0, rdata);
    if (rdata != weight_beat(1001)) begin
      $error("weight read after reset mismatch");
      errors++;
    end
    if (ro_status.late || ro_status.collision || ro_status.integrating) begin
      $error("status not cleared by reset");
      errors++;
    end
    base = word_of(timebase) + TIME_W'(40 * DAC_SAMPLES);
    insert_frame(3, base, tone_freq[3], PHASE_W'({$urandom(), $urandom()}));
    next_start = base + TIME_W'(20 * DAC_SAMPLES);
    acquire(next_start, 8'h0c, 1000, 33, 7, 1'b0, 1'b0, 12);
    wait_until(next_start + TIME_W'(50 * DAC_SAMPLES));

    // Every gate open at once, with the last word of one window on all tones in the result
    // stages and the words of the next in the word stages. An abort, a weight read in the next
    // cycle and a new window, then the same with a reset and the read in the first cycle after it.
    for (int i = 0; i < 2; i++) begin
      logic [TIME_W-1:0] first_end;
      string what;
      what = (i == 0) ? "abort with every gate open" : "reset with every gate open";
      base = word_of(timebase) + TIME_W'(40 * DAC_SAMPLES);
      for (int k = 0; k < TONES; k++) begin
        insert_frame(k, base + TIME_W'(k), tone_freq[k], PHASE_W'({$urandom(), $urandom()}));
      end
      next_start = base + TIME_W'(30 * DAC_SAMPLES);
      acquire(next_start, 8'hff, 200 + i, 6, 1, 1'b0, 1'b0, 12);
      first_end = window_end(next_start, 6);
      acquire(first_end + TIME_W'(DAC_SAMPLES), 8'hff, 300 + i, 20, 2, 1'b1, 1'b0, 12);
      wait_until(first_end + TIME_W'(6 * DAC_SAMPLES));
      expect_gates(1'b1, what);
      if (i == 0) begin
        host_seq_abort = 1'b1;
        next_cycle();
        forget_windows();
      end else begin
        rst_n = 1'b0;
        forget_windows();
        repeat (3) next_cycle();
        rst_n = 1'b1;
      end
      mem_access(1'b0, 2 * (400 + i) + 1, '0, 1'b0, rdata);
      if (rdata != weight_beat(2 * (400 + i) + 1)) begin
        $error("%s: weight read in the next cycle mismatch", what);
        errors++;
      end
      if (ro_status.integrating || (i == 1 && (ro_status.late || ro_status.collision))) begin
        $error("%s: status not cleared", what);
        errors++;
      end
      base = word_of(timebase) + TIME_W'(40 * DAC_SAMPLES);
      insert_frame(5, base, tone_freq[5], PHASE_W'({$urandom(), $urandom()}));
      next_start = base + TIME_W'(20 * DAC_SAMPLES);
      acquire(next_start, 8'h20, 600 + i, 9, 3, 1'b0, 1'b0, 12);
      wait_until(next_start + TIME_W'(40 * DAC_SAMPLES));
    end

    // A timebase load on the idle lane, with every gate closed, and an acquire inserted in the
    // next cycle on the new count.
    base = word_of(timebase) + TIME_W'(30 * DAC_SAMPLES);
    insert_frame(0, base, tone_freq[0], PHASE_W'({$urandom(), $urandom()}));
    insert_frame(6, base + 1, tone_freq[6], PHASE_W'({$urandom(), $urandom()}));
    wait_until(base + TIME_W'(30 * DAC_SAMPLES));
    expect_gates(1'b0, "load on an idle lane");
    settle_frames();
    tb_load  = 1'b1;
    tb_value = word_of(timebase) + TIME_W'(7000 * DAC_SAMPLES);
    next_cycle();
    next_start = word_of(timebase) + TIME_W'(20 * DAC_SAMPLES);
    acquire(next_start, 8'h41, 800, 7, 4, 1'b0, 1'b0, 12);
    wait_until(next_start + TIME_W'(40 * DAC_SAMPLES));
    expect_faults(1'b0, 1'b0, "after a load on an idle lane");

    for (int k = 0; k < TONES; k++) begin
      if (expected[k].size() != 0) begin
        $error("tone %0d has %0d results outstanding", k, expected[k].size());
        errors++;
      end
    end
    if (expected_drops.size() != 0) begin
      $error("%0d drops outstanding", expected_drops.size());
      errors++;
    end
    $display("%0d results, %0d with state 1, %0d saturated", results_seen, states_set, saturated);
    if (results_seen < 100 || saturated == 0 || states_set < results_seen / 8 ||
        states_set > results_seen * 7 / 8) begin
      $error("too few results or too few of one state");
      errors++;
    end
    errors += u_dut.u_ro_chk.failures;
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $fatal(1, "%0d errors", errors);
    end
    $finish;
  end

endmodule
