module tb;
  import tmg_pkg::*;
  import tb_frame_model_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 40000;
  localparam int unsigned RANDOM_ENTRIES = 400;
  localparam logic [TIME_W-1:0] ABORT_AFTER = 48'd22000;
  localparam int unsigned ABORT_QUIET = 3;
  localparam logic [TIME_W-1:0] RELEASE_LEAD = TIME_W'(LOOKAHEAD_CYCLES * DAC_SAMPLES);
  localparam logic [TIME_W-1:0] LATE_AFTER =
      (TIME_W'(LOOKAHEAD_CYCLES) - TIME_W'(RELEASE_SLACK)) * TIME_W'(DAC_SAMPLES);
  localparam logic [TIME_W-1:0] WORD_AHEAD = TIME_W'(LANE_CMD_LEAD * DAC_SAMPLES);
  localparam logic [TIME_W-1:0] PREFETCH_AHEAD = TIME_W'(ENV_PREFETCH_LEAD * DAC_SAMPLES);

  // The stand-in queue and the stimulus count time in steady steps (timebase). The units see
  // physical = timebase + offset, and a load changes the offset. The loads put the wrap of
  // the count into the random output traffic.
  localparam int unsigned LOADS = 5;
  localparam logic [TIME_W-1:0] LOAD_AT[LOADS] = '{
      48'd5200,
      48'd5240,
      48'd11600,
      48'd20400,
      48'd37600
  };
  // the second load comes five cycles after the first, the last one in an idle lane
  localparam logic [TIME_W-1:0] LOAD_TO[LOADS] = '{
      48'hFFFF_FFFF_CD38,
      48'hFFFF_FFFF_B1E0,
      48'hFFFF_FFFF_D698,
      48'hFFFF_FFFF_FC18,
      48'h0000_0040_0000
  };
  localparam logic [TIME_W-1:0] WORD_SENT = (TIME_W'(LANE_CMD_LEAD) + 1) * TIME_W'(DAC_SAMPLES);
  localparam int unsigned CUT_DROP_CYCLES = 16;

  // Directed gate cases: an abort with the gates open, a reset with changes pending and a
  // pulse running, and a load in an idle lane. Entries from EXACT_FROM on are released in the
  // first cycle they are due, so that each lands in its planned cycle.
  localparam logic [TIME_W-1:0] EXACT_FROM = 48'd30000;
  localparam int ABORT_OPEN_CYCLE = 4100;
  localparam int RESET_CYCLE = 4400;
  localparam int RESET_CYCLES = 3;
  localparam int IDLE_LOAD_CYCLE = int'(LOAD_AT[LOADS-1] / TIME_W'(DAC_SAMPLES)) - 1;

  logic clk;
  logic rst_n;
  logic abort;
  logic [TIME_W-1:0] timebase;
  logic [TIME_W-1:0] offset;
  logic [TIME_W-1:0] physical;
  logic [TIME_W-1:0] word_time;
  logic tb_load;
  logic [TIME_W-1:0] tb_value;
  int load_index;
  int load_cycle;
  int cycle;
  // unit 0 is an output lane, unit 1 a readout lane
  localparam int unsigned UNITS = 2;
  localparam int unsigned OUT = 0;
  localparam int unsigned RO = 1;

  tq_release_t [UNITS-1:0][TQ_RELEASE-1:0] release_pair;
  slot_word_t [SLOTS-1:0] frame_word;
  slot_word_t [TONES*TONE_WORDS-1:0] tone_word;
  env_prefetch_t [SLOTS-1:0] frame_prefetch;
  env_prefetch_t [SLOTS-1:0] tone_prefetch;
  acq_window_t [UNITS-1:0] frame_window;
  ro_drop_t [UNITS-1:0] frame_drop;
  logic [UNITS-1:0] frame_late;
  logic [UNITS-1:0] frame_collision;

  frame_model model[UNITS];
  stim_t pending[UNITS][$];
  int unit;
  int insert_count;
  int errors;
  int late_expected[UNITS];
  int late_seen[UNITS];
  // cycles in which the late output must be high: after a late release, and L + 8 after a cut
  bit late_at[UNITS][int];
  int collision_expected[UNITS];
  int collision_seen[UNITS];
  int prefetch_seen;
  int windows_seen;
  int drops_seen;
  int words_checked;
  int quiet_cycles;
  bit aborted;
  bit release_in_abort;
  bit abort_open_seen;
  bit reset_busy_seen;
  bit load_idle_seen;
  logic [TIME_W-1:0] last_time;
  logic [SLOTS-1:0][TIME_W-1:0] start_sent;

  tmg_frame #(
      .READOUT(1'b0)
  ) dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .host_seq_abort_i     (abort),
      .lane_frame_timebase_i(physical),
      .lane_frame_tb_load_i (tb_load),
      .lane_frame_tb_value_i(tb_value),
      .tq_frame_release_i   (release_pair[OUT]),
      .frame_word_o         (frame_word),
      .frame_env_prefetch_o (frame_prefetch),
      .frame_ro_window_o    (frame_window[OUT]),
      .frame_ro_drop_o      (frame_drop[OUT]),
      .frame_late_o         (frame_late[OUT]),
      .frame_collision_o    (frame_collision[OUT])
  );

  tmg_frame #(
      .READOUT(1'b1)
  ) dut_readout (
      .clk                  (clk),
      .rst_n                (rst_n),
      .host_seq_abort_i     (abort),
      .lane_frame_timebase_i(physical),
      .lane_frame_tb_load_i (tb_load),
      .lane_frame_tb_value_i(tb_value),
      .tq_frame_release_i   (release_pair[RO]),
      .frame_word_o         (tone_word),
      .frame_env_prefetch_o (tone_prefetch),
      .frame_ro_window_o    (frame_window[RO]),
      .frame_ro_drop_o      (frame_drop[RO]),
      .frame_late_o         (frame_late[RO]),
      .frame_collision_o    (frame_collision[RO])
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Gate enables of both units, for the directed cases. The readout unit's second front
  // multiplier is left out. Its two release cycles before an abort carry four entries, and
  // five would be needed: an accepted and a dropped acquire, an acquire for the second tone
  // stage, and a phase or frequency operation on each port.
  logic [7:0] output_open;
  logic [14:0] readout_open;
  logic [TQ_RELEASE-1:0][TONES-1:0] tone_mul_open;

  assign output_open = {
    dut.front_clk_en,
    dut.g_mul[0].u_mul.data_clk_en,
    dut.g_mul[1].u_mul.data_clk_en,
    dut.g_slot.u_slot.data_clk_en,
    &dut.u_phase.stage_clk_en,
    dut.u_phase.state_clk_en,
    &dut.g_channel.u_out.pending_clk_en,
    &dut.g_channel.u_out.word_clk_en
  };

  for (genvar k = 0; k < TQ_RELEASE; k++) begin : g_tone_entry
    for (genvar j = 0; j < TONES; j++) begin : g_tone
      assign tone_mul_open[k][j] = dut_readout.g_tone.u_tone.g_entry[k].g_tone_mul[j].u_mul.data_clk_en;
    end
  end

  assign readout_open = {
    dut_readout.front_clk_en,
    dut_readout.g_mul[0].u_mul.data_clk_en,
    &dut_readout.u_phase.stage_clk_en,
    dut_readout.u_phase.state_clk_en,
    &dut_readout.g_window.u_window.pending_clk_en,
    &dut_readout.g_window.u_window.word_clk_en,
    dut_readout.g_window.u_window.start_clk_en,
    dut_readout.g_tone.u_tone.base_clk_en,
    dut_readout.g_tone.u_tone.base_phase_clk_en,
    &dut_readout.g_tone.u_tone.stage_clk_en[2:1],
    &dut_readout.g_tone.u_tone.stage_clk_en[4:3],
    dut_readout.g_tone.u_tone.notice_clk_en,
    &tone_mul_open,
    dut_readout.g_window.u_window.data_clk_en,
    dut_readout.g_window.u_window.fifo_clk_en
  };

  c_abort_gates_open :
  cover property (@(posedge clk) abort && &output_open && &readout_open);

  c_reset_busy :
  cover property (@(posedge clk) $fell(rst_n) && reset_busy_seen);

  c_load_idle :
  cover property (@(posedge clk) disable iff (!rst_n)
      tb_load && !dut.g_slot.u_slot.data_clk_en && !dut_readout.g_window.u_window.data_clk_en);

  // sorted insert by time, then thread, then insertion
  function automatic void add(logic [TIME_W-1:0] t, int thread, timed_op_e op, int frame,
                              logic [TQ_DATA_W-1:0] data, bit force_late = 1'b0);
    stim_t e;
    int position;
    e.time_stamp = t;
    e.thread = THREAD_W'(thread);
    e.op = op;
    e.frame = FRAME_W'(frame);
    e.data = data;
    e.force_late = force_late;
    position = pending[unit].size();
    for (int i = 0; i < pending[unit].size(); i++) begin
      if (pending[unit][i].time_stamp > t ||
          (pending[unit][i].time_stamp == t && pending[unit][i].thread > e.thread)) begin
        position = i;
        break;
      end
    end
    pending[unit].insert(position, e);
    insert_count++;
    if (t > last_time) last_time = t;
  endfunction

  function automatic logic [TQ_DATA_W-1:0] frame_data(logic [PHASE_W-1:0] phase,
                                                      logic [FREQ_W-1:0] freq);
    tq_frame_t v;
    v.phase = phase;
    v.freq  = freq;
    return TQ_DATA_W'(v);
  endfunction

  function automatic logic [TQ_DATA_W-1:0] play_data(int amp, int row, int interp_m1, int length);
    tq_play_t v;
    v.amp = AMP_W'(amp);
    v.env_row = ENV_ROW_W'(row);
    v.interp_m1 = INTERP_W'(interp_m1);
    v.length = PULSE_LEN_W'(length);
    return TQ_DATA_W'(v);
  endfunction

  function automatic logic [TQ_DATA_W-1:0] acq_data(int tones, int length, int row = 0,
                                                    bit no_wake = 1'b0);
    tq_acq_t v;
    v.tones = TONES'(tones);
    v.no_wake = no_wake;
    v.weight_row = WEIGHT_ROW_W'(row);
    v.length = ACQ_LEN_W'(length);
    return TQ_DATA_W'(v);
  endfunction

  function automatic logic [FREQ_W-1:0] random40();
    return FREQ_W'({$urandom(), $urandom()});
  endfunction

  task automatic add_frame(logic [TIME_W-1:0] t, int f, bit force_late = 1'b0);
    add(t, 0, TOP_FRAME, f, frame_data(random40(), random40()), force_late);
  endtask

  task automatic add_freq(logic [TIME_W-1:0] t, int f, bit force_late = 1'b0);
    add(t, 0, TOP_FREQ, f, frame_data('0, random40()), force_late);
  endtask

  task automatic add_phase(logic [TIME_W-1:0] t, int f, bit force_late = 1'b0);
    add(t, 0, TOP_PHASE, f, frame_data(random40(), '0), force_late);
  endtask

  task automatic add_vz(logic [TIME_W-1:0] t, int f, bit force_late = 1'b0);
    add(t, 0, TOP_VZ, f, frame_data(random40(), '0), force_late);
  endtask

  task automatic add_play(logic [TIME_W-1:0] t, int f, int length, bit force_late = 1'b0,
                          int thread = 0);
    add(t, thread, TOP_PLAY, f, play_data(
        $urandom_range(65535), $urandom_range(255), $urandom_range(15), length), force_late);
  endtask

  task automatic add_acquire(logic [TIME_W-1:0] t, int tones, int length, bit force_late = 1'b0,
                             int thread = 0);
    add(t, thread, TOP_ACQUIRE, 0, acq_data(
        tones, length, $urandom_range(1023), 1'($urandom_range(1))), force_late);
  endtask

  // readout windows, one region each
  task automatic build_readout();
    logic [TIME_W-1:0] base;
    logic [TIME_W-1:0] t;
    unit = RO;

    // tone frames, back-to-back windows, an overlap and retunes
    base = 48'd2000;
    for (int k = 0; k < TONES; k++) add_frame(base - 100 + TIME_W'(k), k);
    add_acquire(base, 'hff, 4);
    add_acquire(base + 32, 'h0f, 3, 1'b0, 2);
    add_acquire(base + 40, 'h01, 2, 1'b0, 3);
    add_vz(base + 35, 3);
    add_freq(base + 50, 1);
    add_vz(base + 50, 5);
    add_phase(base + 70, 2);

    // operations at the window start on both sides of the acquire
    base = 48'd4000;
    add(base, 0, TOP_FREQ, 2, frame_data('0, random40()));
    add_acquire(base, 'h3c, 6, 1'b0, 1);
    add(base, 2, TOP_VZ, 3, frame_data(random40(), '0));
    add(base, 2, TOP_VZ, 3, frame_data(random40(), '0));
    add(base, 2, TOP_VZ, 3, frame_data(random40(), '0));

    // sample offset ignored, then two dropped acquires in one pair
    base = 48'd6000;
    add_acquire(base + 5, 'h81, 10);
    add_acquire(base + 16, 'h02, 2, 1'b0, 4);
    add_acquire(base + 17, 'h04, 2, 1'b0, 5);
    add_acquire(base + 200, 'h10, 1, 1'b1, 6);
    add_acquire(base + 400, 'h20, 1);
    add_acquire(base + 408, 'h40, 1);

    // operations ahead of an acquire in queue order inside its first word, for every acquire
    // offset and from a lower thread at the acquire's own time, an operation at the first sample
    // ahead of an acquire, and several operations of one tone in one word
    base = 48'd7000;
    for (int i = 0; i < 7; i++) begin
      t = base + TIME_W'(64 * i);
      add(t + TIME_W'(i / 2), 0, timed_op_e'(int'(TOP_FRAME) + i % 4), i, frame_data(
          random40(), random40()));
      add_acquire(t + TIME_W'(i + 1), (1 << i) | (1 << ((i + 4) % TONES)), 3, 1'b0, 1);
      add(t + TIME_W'(i + 1), 2, TOP_VZ, i, frame_data(random40(), '0));
    end
    t = base + 512;
    add(t + 5, 0, TOP_VZ, 2, frame_data(random40(), '0));
    add_acquire(t + 5, 'h04, 2, 1'b0, 3);
    t = base + 640;
    add_acquire(t, 'h18, 3, 1'b0, 1);
    add(t, 2, TOP_VZ, 4, frame_data(random40(), '0));
    add_phase(t + 2, 3);
    add_vz(t + 4, 3);
    add_vz(t + 9, 3);
    add_freq(t + 10, 3);
    add_vz(t + 12, 3);
    add_vz(t + 15, 3);
    for (int k = 0; k < 4; k++) add_vz(t + 17 + TIME_W'(2 * k), 4);
    t = base + 768;
    add_vz(t, 5);
    add_freq(t + 3, 5);
    add_acquire(t + 4, 'h20, 2, 1'b0, 1);

    // random windows and tone operations
    t = 48'd9000;
    for (int i = 0; i < RANDOM_ENTRIES; i++) begin
      int choice;
      int f;
      bit late;
      t = t + TIME_W'($urandom_range(24));
      f = $urandom_range(TONES - 1);
      late = ($urandom_range(39) == 0);
      choice = $urandom_range(99);
      if (choice < 25) begin
        add_acquire(t, 1 + $urandom_range(254), 1 + $urandom_range(15), late, $urandom_range(7));
      end else if (choice < 40) add_frame(t, f, late);
      else if (choice < 55) add_freq(t, f, late);
      else if (choice < 70) add_phase(t, f, late);
      else add_vz(t, f, late);
    end
  endtask

  // directed cases, one region each
  task automatic build_directed();
    logic [TIME_W-1:0] base;
    unit = OUT;

    // closed form, offset 7 start across a word
    base = 48'd2000;
    add_frame(base + 3, 1);
    add_frame(base + 5, 2);
    add_play(base + 107, 1, 60);
    add_play(base + 300, 2, 33);

    // pair forwarding: several operations on one frame at one time
    base = 48'd4000;
    add_frame(base, 3);
    add_play(base, 3, 120);
    add_vz(base, 3);
    add_freq(base + 1, 3);
    add_vz(base + 9, 3);
    add_phase(base + 9, 3);
    add_freq(base + 17, 3);
    add_vz(base + 18, 3);

    // end and start in one word on the same slot
    base = 48'd6000;
    add_frame(base - 20, 1);
    add_frame(base - 20, 4);
    add_play(base, 1, 800);
    add_play(base + 8, 4, 52);
    add_play(base + 60, 4, 40);
    add_play(base + 103, 4, 40);

    // retunes and frequency change mid-pulse
    base = 48'd8000;
    add_frame(base - 30, 5);
    add_play(base, 5, 300);
    add_vz(base + 77, 5);
    add_freq(base + 150, 5);
    add_phase(base + 203, 5);
    add_frame(base + 251, 5);
    add_vz(base + 299, 5);
    add_vz(base + 300, 5);

    // third pulse
    base = 48'd10000;
    add_play(base, 1, 200);
    add_play(base + 40, 2, 200);
    add_play(base + 80, 3, 20);

    // spacing on the lowest free slot
    base = 48'd11000;
    add_play(base, 1, 10);
    add_play(base + 20, 1, 10);
    add_play(base + 40, 1, 10);

    // third change in one word
    base = 48'd12000;
    add_play(base, 6, 100);
    add_vz(base + 50, 6);
    add_vz(base + 51, 6);
    add_vz(base + 52, 6);
    add_freq(base + 53, 6);

    // late entries, and a backed-up word
    base = 48'd14000;
    add_frame(base, 7);
    add_play(base + 16, 7, 50, 1'b1);
    add_freq(base + 24, 7, 1'b1);
    add_play(base + 100, 7, 50);
    for (int i = 0; i < 10; i++) begin
      add_vz(base + 400, 8, 1'b0);
    end
    add_play(base + 400, 8, 16, 1'b0, 1);

    // equal times from two threads
    base = 48'd16000;
    add_frame(base, 9);
    add_play(base + 64, 9, 40, 1'b0, 3);
    add_play(base + 64, 10, 40, 1'b0, 2);
  endtask

  // traffic across the first two loads: pulses and windows that play through the cut word,
  // start just before or after it, retunes after it and new entries released after the load
  task automatic build_cuts();
    logic [TIME_W-1:0] base;
    for (int i = 1; i < 3; i++) begin
      base = LOAD_AT[i];
      unit = OUT;
      add_frame(base - 300, 11);
      add_frame(base - 300, 12);
      add_play(base - 200, 11, 400);
      add_play(base + 40, 12, 100);
      add_vz(base + 100, 11);
      add_freq(base + 110, 12);
      add_play(base + 200, 12, 40);
      add_play(base + 260, 11, 30);
      add_vz(base + 270, 11);
    end

    // released between the first two loads, cut by the second
    unit = OUT;
    add_frame(LOAD_AT[0] - 300, 13);
    add_play(LOAD_AT[0] + 150, 13, 50);
    add_vz(LOAD_AT[0] + 160, 13);

    unit = RO;
    base = LOAD_AT[0];
    add_acquire(base - 320, 'h03, 4, 1'b0, 1);
    add_acquire(base - 40, 'h11, 30, 1'b0, 2);
    add_vz(base + 100, 4);
    base = LOAD_AT[3];
    add_acquire(base - 80, 'h06, 2, 1'b0, 3);
    add_acquire(base + 64, 'h48, 2, 1'b0, 4);
    add_acquire(base + 88, 'h80, 3, 1'b0, 5);
    add_acquire(base + 96, 'h01, 1, 1'b0, 6);
    add_acquire(base + 112, 'h21, 1, 1'b0, 7);
    add_acquire(base + 200, 'h0c, 2, 1'b0, 1);
  endtask

  // entry time released exactly in cycle c
  function automatic logic [TIME_W-1:0] due_in(int c);
    return TIME_W'(c + int'(LOOKAHEAD_CYCLES)) * DAC_SAMPLES;
  endfunction

  // Abort in cycle A with releases in A - 6 to A: a pulse and a window running, retunes and
  // window starts committed and pending, both multipliers, every phase and tone stage, a
  // window drop and the entries of the abort cycle itself.
  task automatic build_abort_open();
    int a;
    a = ABORT_OPEN_CYCLE;

    unit = OUT;
    add_frame(due_in(a - 60), 14);
    add_play(due_in(a - 40), 14, 800);
    add_vz(due_in(a - 6), 14);
    add_vz(due_in(a - 5), 14);
    add_play(due_in(a - 4), 15, 200);
    add(due_in(a - 4), 1, TOP_VZ, 14, frame_data(random40(), '0));
    add_vz(due_in(a - 3), 14);
    add_vz(due_in(a - 2), 14);
    add(due_in(a - 2), 1, TOP_FREQ, 15, frame_data('0, random40()));
    add_vz(due_in(a - 1), 14);
    add_vz(due_in(a), 14);

    unit = RO;
    for (int k = 0; k < TONES; k++) add_frame(due_in(a - 80 + 2 * k), k);
    add_acquire(due_in(a - 60), 'hff, 54, 1'b0, 1);
    add_acquire(due_in(a - 6), 'hff, 1, 1'b0, 1);
    add_acquire(due_in(a - 5), 'hff, 1, 1'b0, 2);
    add_acquire(due_in(a - 4), 'hff, 1, 1'b0, 3);
    add_acquire(due_in(a - 3), 'hff, 1, 1'b0, 4);
    add_acquire(due_in(a - 2), 'hff, 1, 1'b0, 0);
    add_acquire(due_in(a - 2), 'hff, 1, 1'b0, 5);
    add_vz(due_in(a - 4), 2);
    add(due_in(a - 1), 0, TOP_VZ, 3, frame_data(random40(), '0));
    add_acquire(due_in(a - 1), 'hff, 1, 1'b0, 6);
    add_acquire(due_in(a), 'h0f, 1, 1'b0, 7);
    add_vz(due_in(a), 4);
  endtask

  // Reset in cycle R with a pulse and a window running and changes pending; the entries of the
  // first cycle after it are added when the reset starts.
  task automatic build_reset_busy();
    int r;
    r = RESET_CYCLE;

    unit = OUT;
    add_frame(due_in(r - 60), 13);
    add_play(due_in(r - 40), 13, 800);
    add_vz(due_in(r - 6), 13);
    add_vz(due_in(r - 5), 13);
    add_play(due_in(r - 4), 12, 100);
    add_vz(due_in(r - 3), 13);
    add_vz(due_in(r - 1), 13);

    unit = RO;
    add_acquire(due_in(r - 60), 'h3c, 54, 1'b0, 1);
    add_acquire(due_in(r - 6), 'hff, 2, 1'b0, 2);
    add_acquire(due_in(r - 4), 'h81, 1, 1'b0, 3);
    add_vz(due_in(r - 3), 0);
  endtask

  task automatic add_reset_access();
    logic [TIME_W-1:0] t;
    t = due_in(RESET_CYCLE + RESET_CYCLES);
    unit = OUT;
    add_frame(t, 12);
    add_play(t, 12, 40, 1'b0, 1);
    unit = RO;
    add_frame(t, 2);
    add_acquire(t, 'h05, 2, 1'b0, 1);
  endtask

  // a play and an acquire released in the cycle after a load in an idle lane
  task automatic build_load_idle();
    unit = OUT;
    add_play(due_in(IDLE_LOAD_CYCLE + 1), 3, 40);
    unit = RO;
    add_acquire(due_in(IDLE_LOAD_CYCLE + 1), 'h11, 2);
  endtask

  task automatic build_random();
    logic [TIME_W-1:0] t;
    unit = OUT;
    t = 48'd18000;
    for (int i = 0; i < RANDOM_ENTRIES; i++) begin
      int choice;
      int f;
      bit late;
      t = t + TIME_W'($urandom_range(24));
      f = $urandom_range(3);
      late = ($urandom_range(39) == 0);
      choice = $urandom_range(99);
      if (choice < 40) add_play(t, f, 1 + $urandom_range(119), late, $urandom_range(7));
      else if (choice < 50) add_frame(t, f, late);
      else if (choice < 65) add_freq(t, f, late);
      else if (choice < 75) add_phase(t, f, late);
      else add_vz(t, f, late);
    end
  endtask

  // queue stand-in: up to two releases a cycle, in order, never early
  task automatic release_cycle(int u);
    int taken;
    int index;
    bit any_late;
    taken = 0;
    index = 0;
    any_late = 1'b0;
    release_pair[u] = '0;
    if (!rst_n || (abort && !release_in_abort)) return;
    while (taken < TQ_RELEASE && index < pending[u].size()) begin
      stim_t e;
      logic [TIME_W-1:0] word;
      bit late;
      e = pending[u][index];
      word = word_of(e.time_stamp);
      if (e.force_late && timebase + RELEASE_LEAD < word + 8) begin
        index++;
        continue;
      end
      if (timebase + RELEASE_LEAD < word) break;
      late = e.force_late || (timebase + LATE_AFTER > word);
      if (!late && e.time_stamp < EXACT_FROM && $urandom_range(3) == 0) break;
      release_pair[u][taken].valid = 1'b1;
      release_pair[u][taken].late = late;
      e.time_stamp = e.time_stamp + offset;
      release_pair[u][taken].entry.time_stamp = e.time_stamp;
      release_pair[u][taken].entry.thread = e.thread;
      release_pair[u][taken].entry.op = timed_op_e'(e.op);
      release_pair[u][taken].entry.frame = e.frame;
      release_pair[u][taken].entry.data = e.data;
      // entries released in an abort cycle are lost with it
      if (!abort) void'(model[u].apply(e, late));
      if (late && !abort) any_late = 1'b1;
      pending[u].delete(index);
      taken++;
    end
    if (any_late) late_at[u][cycle+1] = 1'b1;
    if (taken > 0) quiet_cycles = 0;
  endtask

  task automatic check_cycle();
    for (int s = 0; s < SLOTS; s++) begin
      slot_word_t expected;
      expected = model[OUT].expect_word(word_time, s);
      expected.cut = cycle == load_cycle + 1;
      if (frame_word[s] !== expected) begin
        errors++;
        $error("word %0h slot %0d: got %h expected %h", word_time, s, frame_word[s], expected);
      end
      words_checked++;
      for (int p = 0; p < 2; p++) begin
        if (frame_word[s].change[p].valid && frame_word[s].change[p].start) begin
          start_sent[s] = timebase;
        end
      end
      if (frame_prefetch[s].valid) begin
        prefetch_seen++;
        if (model[OUT].prefetch[s].size() == 0) begin
          errors++;
          $error("slot %0d: unexpected prefetch at %0d", s, timebase);
        end else begin
          prefetch_exp_t head;
          head = model[OUT].prefetch[s].pop_front();
          if (frame_prefetch[s].env_row !== head.env_row || earlier(
                  head.word, word_time + PREFETCH_AHEAD - WORD_AHEAD
              ) || timebase <= start_sent[s] && start_sent[s] != '0) begin
            errors++;
            $error("slot %0d: prefetch row %0d at %0d, expected row %0d for word %0d", s,
                   frame_prefetch[s].env_row, timebase, head.env_row, head.word);
          end
        end
      end
    end
    if (tone_prefetch !== '0 || frame_window[OUT] !== '0 || frame_drop[OUT] !== '0) begin
      errors++;
      $error("readout outputs of an output lane at %0d", timebase);
    end

    for (int k = 0; k < TONES; k++) begin
      for (int m = 0; m < TONE_WORDS; m++) begin
        slot_word_t expected;
        expected = model[RO].expect_tone_word(word_time, k, m);
        expected.cut = cycle == load_cycle + 1;
        if (tone_word[k*TONE_WORDS+m] !== expected) begin
          errors++;
          $error("word %0h tone %0d part %0d: got %h expected %h", word_time, k, m,
                 tone_word[k*TONE_WORDS+m], expected);
        end
      end
      words_checked++;
    end
    begin
      acq_window_t expected;
      expected = model[RO].expect_notice(word_time);
      if (frame_window[RO] !== expected) begin
        errors++;
        $error("window at %0h: got %h expected %h", word_time, frame_window[RO], expected);
      end
      if (frame_window[RO].valid) windows_seen++;
    end
    if (frame_drop[RO].valid) begin
      drops_seen++;
      if (!model[RO].take_drop(frame_drop[RO])) begin
        errors++;
        $error("unexpected drop %h at %0d", frame_drop[RO], timebase);
      end
    end
    // the windows cut by a load are dropped within a bound
    if (cycle == load_cycle + CUT_DROP_CYCLES) begin
      foreach (model[RO].drop_cycle[i]) begin
        if (model[RO].drop_cycle[i] < load_cycle) begin
          errors++;
          $error("drop %h from before the load at %0d still missing", model[RO].drops[i],
                 load_cycle);
        end
      end
    end

    for (int u = 0; u < UNITS; u++) begin
      bit expected;
      if (frame_late[u]) late_seen[u]++;
      if (late_at[u].exists(cycle)) late_expected[u]++;
      if (frame_late[u] !== late_at[u].exists(cycle)) begin
        errors++;
        $error("unit %0d: late %b in cycle %0d", u, frame_late[u], cycle);
      end
      if (frame_collision[u]) collision_seen[u]++;
      expected = model[u].expect_collision(word_time);
      if (expected) collision_expected[u]++;
      if (frame_collision[u] !== expected) begin
        errors++;
        $error("unit %0d: collision %b at word %0h, expected %b", u, frame_collision[u], word_time,
               expected);
      end
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    model[OUT] = new(1'b0);
    model[RO] = new(1'b1);
    insert_count = 0;
    errors = 0;
    for (int u = 0; u < UNITS; u++) begin
      late_expected[u] = 0;
      late_seen[u] = 0;
      collision_expected[u] = 0;
      collision_seen[u] = 0;
    end
    prefetch_seen = 0;
    windows_seen = 0;
    drops_seen = 0;
    words_checked = 0;
    last_time = '0;
    start_sent = '0;
    build_directed();
    build_random();
    build_readout();
    build_cuts();
    build_abort_open();
    build_reset_busy();
    build_load_idle();

    rst_n = 1'b0;
    abort = 1'b0;
    timebase = '0;
    offset = '0;
    physical = '0;
    word_time = WORD_AHEAD;
    tb_load = 1'b0;
    tb_value = '0;
    load_index = 0;
    load_cycle = -10;
    release_pair = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    cycle = 0;
    quiet_cycles = 0;
    aborted = 1'b0;
    release_in_abort = 1'b0;
    abort_open_seen = 1'b0;
    reset_busy_seen = 1'b0;
    load_idle_seen = 1'b0;
    while (pending[OUT].size() > 0 || pending[RO].size() > 0 || timebase < last_time + 2048) begin
      @(negedge clk);
      cycle++;
      if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog at cycle %0d", cycle);
      timebase  = TIME_W'(cycle) * DAC_SAMPLES;
      word_time = physical + WORD_SENT;
      if (tb_load) begin
        offset = tb_value - timebase;
        load_cycle = cycle;
      end
      physical = timebase + offset;
      model[OUT].now = cycle;
      model[RO].now = cycle;
      check_cycle();
      if (tb_load) begin
        for (int u = 0; u < UNITS; u++) begin
          if (model[u].load(word_time - WORD_AHEAD)) late_at[u][cycle+LANE_CMD_LEAD] = 1'b1;
        end
        start_sent = '0;
      end
      tb_load = 1'b0;
      if (load_index < LOADS && timebase + TIME_W'(DAC_SAMPLES) == LOAD_AT[load_index]) begin
        tb_load  = 1'b1;
        tb_value = LOAD_TO[load_index];
        load_index++;
      end

      // one abort in mid-traffic; entries already due are lost with the queue
      abort = 1'b0;
      if (!aborted && timebase >= ABORT_AFTER && quiet_cycles >= ABORT_QUIET) begin
        aborted = 1'b1;
        abort   = 1'b1;
        for (int u = 0; u < UNITS; u++) begin
          model[u].abort();
          for (int i = pending[u].size() - 1; i >= 0; i--) begin
            if (word_of(pending[u][i].time_stamp) < timebase + 2 * RELEASE_LEAD) begin
              pending[u].delete(i);
            end
          end
        end
        start_sent = '0;
      end

      // abort with the gates open; the entries due in its cycle are released and lost
      release_in_abort = 1'b0;
      if (cycle == ABORT_OPEN_CYCLE) begin
        abort = 1'b1;
        release_in_abort = 1'b1;
        for (int u = 0; u < UNITS; u++) model[u].abort();
        start_sent = '0;
      end

      // reset with changes pending and a pulse running, and an entry in its first cycle after
      if (cycle == RESET_CYCLE) begin
        reset_busy_seen = dut.g_channel.u_out.pending_valid_q != '0 &&
            dut.g_channel.u_out.busy_q != '0 &&
            dut_readout.g_window.u_window.pending_valid_bank != '0 &&
            dut_readout.g_window.u_window.busy_q &&
            dut_readout.g_tone.u_tone.walk_left_q != '0;
        if (!reset_busy_seen) begin
          errors++;
          $error("reset in cycle %0d finds no pending change or running pulse", cycle);
        end
        rst_n = 1'b0;
        for (int u = 0; u < UNITS; u++) begin
          model[u].reset();
          for (int i = pending[u].size() - 1; i >= 0; i--) begin
            if (word_of(pending[u][i].time_stamp) < timebase + 2 * RELEASE_LEAD) begin
              pending[u].delete(i);
            end
          end
        end
        start_sent = '0;
        add_reset_access();
      end else if (cycle == RESET_CYCLE + RESET_CYCLES) begin
        rst_n = 1'b1;
      end

      quiet_cycles++;
      release_cycle(OUT);
      release_cycle(RO);

      #1;
      if (cycle == ABORT_OPEN_CYCLE) begin
        abort_open_seen = &output_open && &readout_open;
        if (!abort_open_seen) begin
          errors++;
          $error("abort in cycle %0d: gates open %b (output unit), %b (readout unit)", cycle,
                 output_open, readout_open);
        end
      end
      if (cycle == RESET_CYCLE + RESET_CYCLES && release_pair[OUT][0].valid !== 1'b1) begin
        errors++;
        $error("no entry released in the first cycle after the reset");
      end
      if (cycle == IDLE_LOAD_CYCLE) begin
        load_idle_seen = tb_load && !dut.g_slot.u_slot.data_clk_en &&
            !dut_readout.g_window.u_window.data_clk_en;
        if (!load_idle_seen) begin
          errors++;
          $error("load in cycle %0d: slot or window data gate open", cycle);
        end
      end
      if (cycle == IDLE_LOAD_CYCLE + 1 && !(release_pair[OUT][0].valid && release_pair[RO][0].valid)) begin
        errors++;
        $error("no play or acquire released in the cycle after the idle load");
      end
    end
    @(negedge clk);
    check_cycle();

    for (int u = 0; u < UNITS; u++) begin
      if (late_seen[u] != late_expected[u]) begin
        errors++;
        $error("unit %0d: late pulses %0d, expected %0d", u, late_seen[u], late_expected[u]);
      end
      if (collision_seen[u] != collision_expected[u]) begin
        errors++;
        $error("unit %0d: collision pulses %0d, expected %0d", u, collision_seen[u],
               collision_expected[u]);
      end
      $display("unit %0d: accepted %0d retunes %0d collisions %0d late cycles %0d cut %0d", u,
               model[u].accepted, model[u].retunes, model[u].collisions, late_expected[u],
               model[u].cuts);
    end
    for (int s = 0; s < SLOTS; s++) begin
      if (model[OUT].prefetch[s].size() != 0) begin
        errors++;
        $error("slot %0d: %0d prefetches missing", s, model[OUT].prefetch[s].size());
      end
    end
    if (model[RO].drops.size() != 0) begin
      errors++;
      $error("%0d drops missing", model[RO].drops.size());
    end
    if (!abort_open_seen || !reset_busy_seen || !load_idle_seen) begin
      errors++;
      $error("directed gate cases reached: abort %b reset %b load %b", abort_open_seen,
             reset_busy_seen, load_idle_seen);
    end
    if (!aborted) begin
      errors++;
      $error("no abort");
    end
    if (load_index != LOADS) begin
      errors++;
      $error("%0d loads of %0d", load_index, LOADS);
    end
    $display("entries %0d words %0d prefetches %0d windows %0d drops %0d", insert_count,
             words_checked, prefetch_seen, windows_seen, drops_seen);
    if (errors == 0) $display("PASS");
    else $fatal(1, "%0d errors", errors);
    $finish;
  end

endmodule
