module tmg_frame
  import tmg_pkg::*;
#(
    parameter bit READOUT = 1'b0,
    localparam int unsigned CHANNELS = READOUT ? TONES : SLOTS,
    // a readout tone's word is its five sample classes of changes in three channel words
    localparam int unsigned TONE_WORDS = (ADC_SAMPLES + 2) / 2,
    localparam int unsigned WORDS = READOUT ? TONES * TONE_WORDS : SLOTS
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           host_seq_abort_i,
    input  logic          [    TIME_W-1:0] lane_frame_timebase_i,
    input  logic                           lane_frame_tb_load_i,
    // the timebase input already shows the loaded value in the load cycle
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic          [    TIME_W-1:0] lane_frame_tb_value_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  tq_release_t   [TQ_RELEASE-1:0] tq_frame_release_i,
    output slot_word_t    [     WORDS-1:0] frame_word_o,
    output env_prefetch_t [     SLOTS-1:0] frame_env_prefetch_o,
    output acq_window_t                    frame_ro_window_o,
    output ro_drop_t                       frame_ro_drop_o,
    output logic                           frame_late_o,
    output logic                           frame_collision_o
);

  localparam int unsigned NUM_FRAMES = READOUT ? TONES : FRAMES;
  localparam int unsigned FRAME_IDX_W = $clog2(NUM_FRAMES);
  localparam int unsigned PAIR = TQ_RELEASE;
  localparam int unsigned PLAY_W = $bits(tq_play_t);
  localparam int unsigned ACQ_W = $bits(tq_acq_t);
  localparam int unsigned BUF_INDEX_W = 2;
  localparam int unsigned TONE_CUT_DROPS = 1 + (1 << BUF_INDEX_W) + 3 * TQ_RELEASE;

  // last sample of a pulse or window, as a short add on the low bits and an increment above.
  // the length is at least one, because a zero length is an illegal bundle.
  localparam int unsigned END_OFFSET_W = ACQ_LEN_W + WORD_SHIFT;

  function automatic logic [TIME_W-1:0] time_plus(input logic [TIME_W-1:0] time_stamp,
                                                  input logic [END_OFFSET_W-1:0] offset);
    logic [END_OFFSET_W:0] low;
    logic [TIME_W-1:0] sum;
    logic carry;
    low = {1'b0, time_stamp[END_OFFSET_W-1:0]} + {1'b0, offset};
    sum = time_stamp;
    sum[END_OFFSET_W-1:0] = low[END_OFFSET_W-1:0];
    carry = low[END_OFFSET_W];
    for (int unsigned position = END_OFFSET_W; position < TIME_W; position++) begin
      sum[position] = time_stamp[position] ^ carry;
      carry = carry && time_stamp[position];
    end
    return sum;
  endfunction

  // phase differences into the closed-form product, in two halves with the high half formed
  // for both borrows of the low half
  localparam int unsigned HALF_W = PHASE_W / 2;

  function automatic logic [PHASE_W-1:0] phase_minus(input logic [PHASE_W-1:0] a,
                                                     input logic [PHASE_W-1:0] b);
    logic [HALF_W:0] low;
    logic [PHASE_W-HALF_W-1:0] high;
    logic [PHASE_W-HALF_W-1:0] high_borrowed;
    low = {1'b0, a[HALF_W-1:0]} - {1'b0, b[HALF_W-1:0]};
    high = a[PHASE_W-1:HALF_W] - b[PHASE_W-1:HALF_W];
    high_borrowed = a[PHASE_W-1:HALF_W] - b[PHASE_W-1:HALF_W] - 1'b1;
    return {low[HALF_W] ? high_borrowed : high, low[HALF_W-1:0]};
  endfunction

  // timebase offsets of the words read out this cycle
  localparam int unsigned CMD_AHEAD_SAMPLES = (LANE_CMD_LEAD + 1) * DAC_SAMPLES;
  localparam logic [TIME_W-1:0] CMD_AHEAD = TIME_W'(CMD_AHEAD_SAMPLES);

  typedef struct packed {
    logic                   late;
    logic                   is_play;
    logic                   is_acquire;
    logic                   is_frame_op;
    logic                   is_set;
    logic                   is_freq;
    logic                   is_vz;
    logic [THREAD_W-1:0]    thread;
    logic [FRAME_IDX_W-1:0] frame;
    logic [TIME_W-1:0]      time_stamp;
    logic [TIME_W-1:0]      end_time;
    tq_play_t               play;
    tq_acq_t                acq;
    logic [FREQ_W-1:0]      freq_new;
    logic [PHASE_W-1:0]     value;
    logic [PHASE_W-1:0]     tref_new;
  } front_t;

  logic [TIME_W-1:0] out_word;
  logic [BUF_INDEX_W-1:0] out_index;

  // front stage
  logic [NUM_FRAMES-1:0][FREQ_W-1:0] frame_freq_q;
  logic [NUM_FRAMES-1:0][PHASE_W-1:0] frame_tref_q;
  logic [PAIR-1:0] front_valid_d;
  front_t [PAIR-1:0] front_d;
  logic [PAIR-1:0] front_mul_valid_d;
  logic [PAIR-1:0][FREQ_W-1:0] front_mul_a_d;
  logic [PAIR-1:0][PHASE_W-1:0] front_mul_b_d;
  logic [PAIR-1:0] front_valid_q1;
  front_t [PAIR-1:0] front_q1;
  logic [PAIR-1:0] front_mul_valid_q1;
  logic [PAIR-1:0][FREQ_W-1:0] front_mul_a_q1;
  logic [PAIR-1:0][PHASE_W-1:0] front_mul_b_q1;
  logic front_late_q1;

  // high in the load cycle, while the front stage holds the last entries released before it
  logic load_cut_q1;

  // a cut by a load with its strobe in cycle L - 1 raises late in cycle L + 8, so the lane mutes
  // from the word of L + 9, the first word cut
  localparam int unsigned CUT_LATE_DELAY = LANE_CMD_LEAD;
  logic out_cut_found;
  logic pipe_cut_found;
  logic pipe_cut_found_q1;
  logic front_cut_found;
  logic [CUT_LATE_DELAY-1:0] cut_late_q;
  // drops of windows cut by a load, zero on an output lane
  /* verilator lint_off UNUSEDSIGNAL */
  ro_drop_t [TONE_CUT_DROPS-1:0] tone_cut_drop;
  /* verilator lint_on UNUSEDSIGNAL */

  // allocation
  logic [PAIR-1:0][CHANNELS-1:0] alloc_write;
  logic [PAIR-1:0][CHANNELS-1:0] alloc_position;
  logic [PAIR-1:0] alloc_accept;
  logic [PAIR-1:0] alloc_collision;

  // phase pipeline
  logic [PAIR-1:0] front_play_q1;
  logic [PAIR-1:0] front_frame_op_q1;
  logic [PAIR-1:0] front_set_q1;
  logic [PAIR-1:0] front_freq_op_q1;
  logic [PAIR-1:0] front_vz_q1;
  logic [PAIR-1:0][FRAME_IDX_W-1:0] front_frame_q1;
  logic [PAIR-1:0][OFFSET_W-1:0] front_offset_q1;
  logic [PAIR-1:0][BUF_INDEX_W-1:0] front_index_q1;
  tq_play_t [PAIR-1:0] front_pulse_q1;
  logic [PAIR-1:0][FREQ_W-1:0] front_freq_new_q1;
  logic [PAIR-1:0][PHASE_W-1:0] front_value_q1;
  logic [PAIR-1:0][PHASE_W-1:0] mul_product_q3;
  logic phase_cut_found;
  // read by the tone windows only, so unused on an output lane
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PAIR-1:0] phase_accept_d2;
  logic [NUM_FRAMES-1:0][PHASE_W-1:0] frame_phase_q;
  logic first_frame_op_q3;
  logic [FRAME_IDX_W-1:0] first_frame_q3;
  logic [PHASE_W-1:0] first_step_q3;
  logic [PHASE_W-1:0] first_base_q4;
  /* verilator lint_on UNUSEDSIGNAL */

  // commit
  logic [PAIR-1:0] commit_valid_q4;
  logic [PAIR-1:0][CHANNELS-1:0] commit_write_q4;
  // read by the slot words only, so unused on a readout lane
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PAIR-1:0][CHANNELS-1:0] commit_position_q4;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PAIR-1:0][BUF_INDEX_W-1:0] commit_index_q4;
  slot_change_t [PAIR-1:0] commit_change;
  slot_change_t [PAIR-1:0][CHANNELS-1:0] commit_channel_change;
  // window starts at commit, zero on an output lane
  /* verilator lint_off UNUSEDSIGNAL */
  acq_window_t [PAIR-1:0] commit_window;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PAIR-1:0] commit_collision_q4;
  logic [PAIR-1:0][BUF_INDEX_W-1:0] commit_collision_index_q4;

  assign out_word  = lane_frame_timebase_i + CMD_AHEAD;
  assign out_index = out_word[WORD_SHIFT+:BUF_INDEX_W];

  // decode and frequency state, in queue order
  always_comb begin
    for (int unsigned k = 0; k < PAIR; k++) begin
      tq_entry_t entry;
      tq_frame_t frame_value;
      logic [FREQ_W-1:0] freq_cur;
      logic [PHASE_W-1:0] tref_cur;
      logic [PHASE_W-1:0] word_low;

      entry = tq_frame_release_i[k].entry;
      frame_value = tq_frame_t'(entry.data);
      word_low = {entry.time_stamp[PHASE_W-1:WORD_SHIFT], {WORD_SHIFT{1'b0}}};

      front_valid_d[k] = tq_frame_release_i[k].valid;
      front_d[k] = '0;
      front_d[k].late = tq_frame_release_i[k].late;
      front_d[k].is_play = !READOUT && (entry.op == TOP_PLAY);
      front_d[k].is_acquire = READOUT && (entry.op == TOP_ACQUIRE);
      front_d[k].is_set = (entry.op == TOP_FRAME) || (entry.op == TOP_PHASE);
      front_d[k].is_freq = entry.op == TOP_FREQ;
      front_d[k].is_vz = entry.op == TOP_VZ;
      front_d[k].is_frame_op = front_d[k].is_set || front_d[k].is_freq || front_d[k].is_vz;
      front_d[k].thread = entry.thread;
      front_d[k].frame = entry.frame[FRAME_IDX_W-1:0];
      front_d[k].time_stamp = entry.time_stamp;
      front_d[k].play = tq_play_t'(entry.data[PLAY_W-1:0]);
      front_d[k].acq = tq_acq_t'(entry.data[ACQ_W-1:0]);
      if (front_d[k].is_acquire) begin
        front_d[k].end_time =
            time_plus(word_of(entry.time_stamp), {front_d[k].acq.length - ACQ_LEN_W'(1), 3'b111});
      end else begin
        front_d[k].end_time =
            time_plus(entry.time_stamp, END_OFFSET_W'(front_d[k].play.length - PULSE_LEN_W'(1)));
      end
      front_d[k].value = frame_value.phase;

      freq_cur = frame_freq_q[front_d[k].frame];
      tref_cur = frame_tref_q[front_d[k].frame];
      if (k > 0) begin
        for (int unsigned older = 0; older < k; older++) begin
          if (front_valid_d[older] && front_d[older].is_frame_op &&
              front_d[older].frame == front_d[k].frame) begin
            freq_cur = front_d[older].freq_new;
            tref_cur = front_d[older].tref_new;
          end
        end
      end

      front_d[k].freq_new = (entry.op == TOP_FRAME || front_d[k].is_freq) ?
          frame_value.freq : freq_cur;
      front_d[k].tref_new = front_d[k].is_set || front_d[k].is_freq ?
          entry.time_stamp[PHASE_W-1:0] : tref_cur;

      // closed form at the word for starts and vz retunes, at its own sample for freq
      front_mul_valid_d[k] = front_valid_d[k] &&
          ((front_d[k].is_play && !front_d[k].late) || front_d[k].is_vz || front_d[k].is_freq);
      front_mul_a_d[k] = freq_cur;
      front_mul_b_d[k] =
          phase_minus(front_d[k].is_freq ? entry.time_stamp[PHASE_W-1:0] : word_low, tref_cur);
    end
  end

  // frame state and front registers. reset opens the gate because a simulation that starts in
  // reset gives the asynchronous clear no edge, and the clock must clear them instead.
  logic front_clk_en;
  logic front_clk;

  assign front_clk_en = !rst_n || host_seq_abort_i || (front_valid_d != '0);

  tmg_clk_gate u_gate_front (
      .clk    (clk),
      .en     (front_clk_en),
      .test_en(1'b0),
      .gclk   (front_clk)
  );

  always_ff @(posedge front_clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_freq_q <= '0;
      frame_tref_q <= '0;
    end else if (host_seq_abort_i) begin
      frame_freq_q <= '0;
      frame_tref_q <= '0;
    end else begin
      for (int unsigned k = 0; k < PAIR; k++) begin
        if (front_valid_d[k] && front_d[k].is_frame_op) begin
          frame_freq_q[front_d[k].frame] <= front_d[k].freq_new;
          frame_tref_q[front_d[k].frame] <= front_d[k].tref_new;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_cut_q1 <= 1'b0;
    end else begin
      load_cut_q1 <= lane_frame_tb_load_i;
    end
  end

  // starts, collisions and drops in flight when the load strobe is high, and the entries that
  // the front stage holds in the load cycle
  always_comb begin
    pipe_cut_found  = out_cut_found || phase_cut_found;
    front_cut_found = 1'b0;
    for (int unsigned k = 0; k < PAIR; k++) begin
      if (front_valid_q1[k] && (alloc_accept[k] || alloc_collision[k])) begin
        pipe_cut_found = 1'b1;
      end
      if (front_valid_q1[k] && !front_q1[k].late &&
          (front_q1[k].is_play || front_q1[k].is_acquire)) begin
        front_cut_found = 1'b1;
      end
    end
    for (int unsigned i = 0; i < TONE_CUT_DROPS; i++) begin
      if (tone_cut_drop[i].valid) begin
        pipe_cut_found = 1'b1;
      end
    end
    pipe_cut_found  = pipe_cut_found && lane_frame_tb_load_i;
    front_cut_found = front_cut_found && load_cut_q1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_cut_found_q1 <= 1'b0;
      cut_late_q <= '0;
    end else if (host_seq_abort_i) begin
      pipe_cut_found_q1 <= 1'b0;
      cut_late_q <= '0;
    end else begin
      pipe_cut_found_q1 <= pipe_cut_found;
      cut_late_q <= {cut_late_q[CUT_LATE_DELAY-2:0], pipe_cut_found_q1 || front_cut_found};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      front_late_q1 <= 1'b0;
      front_mul_valid_q1 <= '0;
      front_valid_q1 <= '0;
    end else begin
      front_late_q1 <= 1'b0;
      for (int unsigned k = 0; k < PAIR; k++) begin
        front_valid_q1[k] <= front_valid_d[k] && !host_seq_abort_i;
        front_mul_valid_q1[k] <= front_mul_valid_d[k] && !host_seq_abort_i;
        if (front_valid_d[k] && front_d[k].late) begin
          front_late_q1 <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge front_clk) begin
    for (int unsigned k = 0; k < PAIR; k++) begin
      if (front_valid_d[k]) begin
        front_q1[k] <= front_d[k];
      end
      if (front_mul_valid_d[k]) begin
        front_mul_a_q1[k] <= front_mul_a_d[k];
        front_mul_b_q1[k] <= front_mul_b_d[k];
      end
    end
  end

  assign frame_late_o = front_late_q1 || cut_late_q[CUT_LATE_DELAY-1];

  // closed-form products, one per entry of the pair
  for (genvar k = 0; k < PAIR; k++) begin : g_mul
    tmg_frame_mul #(
        .WIDTH(PHASE_W)
    ) u_mul (
        .clk                (clk),
        .rst_n              (rst_n),
        .frame_mul_valid_i  (front_mul_valid_q1[k]),
        .frame_mul_a_i      (front_mul_a_q1[k]),
        .frame_mul_b_i      (front_mul_b_q1[k]),
        .mul_frame_product_o(mul_product_q3[k])
    );
  end

  // slots or tone windows
  if (READOUT) begin : g_window
    logic [PAIR-1:0] front_valid;
    logic [PAIR-1:0] front_late;
    logic [PAIR-1:0] front_acquire;
    logic [PAIR-1:0] front_frame_op;
    logic [PAIR-1:0][TONE_W-1:0] front_tone;
    logic [PAIR-1:0][THREAD_W-1:0] front_thread;
    logic [PAIR-1:0][TIME_W-1:0] front_time;
    logic [PAIR-1:0][TIME_W-1:0] front_end;
    logic [PAIR-1:0][TONES-1:0] front_tones;

    for (genvar k = 0; k < PAIR; k++) begin : g_entry
      assign front_valid[k] = front_valid_q1[k];
      assign front_late[k] = front_q1[k].late;
      assign front_acquire[k] = front_q1[k].is_acquire;
      assign front_frame_op[k] = front_q1[k].is_frame_op;
      assign front_tone[k] = TONE_W'(front_q1[k].frame);
      assign front_thread[k] = front_q1[k].thread;
      assign front_time[k] = front_q1[k].time_stamp;
      assign front_end[k] = front_q1[k].end_time;
      assign front_tones[k] = front_q1[k].acq.tones;
    end

    tmg_frame_window #(
        .CUT_DROPS  (TONE_CUT_DROPS),
        .BUF_INDEX_W(BUF_INDEX_W)
    ) u_window (
        .clk                     (clk),
        .rst_n                   (rst_n),
        .host_seq_abort_i        (host_seq_abort_i),
        .lane_frame_timebase_i   (lane_frame_timebase_i),
        .lane_frame_tb_load_i    (lane_frame_tb_load_i),
        .tone_cut_drop_i         (tone_cut_drop),
        .front_cut_i             (load_cut_q1),
        .front_valid_i           (front_valid),
        .front_late_i            (front_late),
        .front_acquire_i         (front_acquire),
        .front_frame_op_i        (front_frame_op),
        .front_tone_i            (front_tone),
        .front_thread_i          (front_thread),
        .front_time_i            (front_time),
        .front_end_i             (front_end),
        .front_tones_i           (front_tones),
        .window_write_o          (alloc_write),
        .window_accept_o         (alloc_accept),
        .frame_ro_drop_o         (frame_ro_drop_o),
        .window_collision_o      (alloc_collision),
        .out_word_i              (out_word),
        .out_index_i             (out_index),
        .commit_valid_i          (commit_valid_q4),
        .commit_write_i          (commit_write_q4),
        .commit_index_i          (commit_index_q4),
        .commit_change_i         (commit_channel_change),
        .commit_window_i         (commit_window),
        .commit_collision_i      (commit_collision_q4),
        .commit_collision_index_i(commit_collision_index_q4),
        .frame_word_o            (frame_word_o),
        .frame_collision_o       (frame_collision_o),
        .out_cut_found_o         (out_cut_found)
    );
    // a tone's class follows from the change's offset
    assign alloc_position = '0;
    assign frame_env_prefetch_o = '0;
  end else begin : g_slot
    logic [PAIR-1:0] front_valid;
    logic [PAIR-1:0] front_late;
    logic [PAIR-1:0] front_play;
    logic [PAIR-1:0] front_frame_op;
    logic [PAIR-1:0][FRAME_W-1:0] front_frame;
    logic [PAIR-1:0][TIME_W-1:0] front_time;
    logic [PAIR-1:0][TIME_W-1:0] front_end;
    logic [PAIR-1:0][ENV_ROW_W-1:0] front_env_row;
    logic [PAIR-1:0][TIME_W-1:0] release_time;

    for (genvar k = 0; k < PAIR; k++) begin : g_entry
      assign front_valid[k] = front_valid_q1[k];
      assign front_late[k] = front_q1[k].late;
      assign front_play[k] = front_q1[k].is_play;
      assign front_frame_op[k] = front_q1[k].is_frame_op;
      assign front_frame[k] = FRAME_W'(front_q1[k].frame);
      assign front_time[k] = front_q1[k].time_stamp;
      assign front_end[k] = front_q1[k].end_time;
      assign front_env_row[k] = front_q1[k].play.env_row;
      assign release_time[k] = front_d[k].time_stamp;
    end

    tmg_frame_slot u_slot (
        .clk                  (clk),
        .rst_n                (rst_n),
        .host_seq_abort_i     (host_seq_abort_i),
        .lane_frame_timebase_i(lane_frame_timebase_i),
        .lane_frame_tb_load_i (lane_frame_tb_load_i),
        .release_valid_i      (front_valid_d),
        .release_time_i       (release_time),
        .release_length_i     (front_d[0].play.length),
        .front_cut_i          (load_cut_q1),
        .front_valid_i        (front_valid),
        .front_late_i         (front_late),
        .front_play_i         (front_play),
        .front_frame_op_i     (front_frame_op),
        .front_frame_i        (front_frame),
        .front_time_i         (front_time),
        .front_end_i          (front_end),
        .front_env_row_i      (front_env_row),
        .slot_write_o         (alloc_write),
        .slot_position_o      (alloc_position),
        .slot_accept_o        (alloc_accept),
        .frame_env_prefetch_o (frame_env_prefetch_o),
        .slot_collision_o     (alloc_collision)
    );
    assign frame_ro_drop_o = '0;
  end

  // phase pipeline and phase state
  for (genvar k = 0; k < PAIR; k++) begin : g_front
    assign front_play_q1[k] = front_q1[k].is_play;
    assign front_frame_op_q1[k] = front_q1[k].is_frame_op;
    assign front_set_q1[k] = front_q1[k].is_set;
    assign front_freq_op_q1[k] = front_q1[k].is_freq;
    assign front_vz_q1[k] = front_q1[k].is_vz;
    assign front_frame_q1[k] = front_q1[k].frame;
    assign front_offset_q1[k] = front_q1[k].time_stamp[OFFSET_W-1:0];
    assign front_index_q1[k] = front_q1[k].time_stamp[WORD_SHIFT+:BUF_INDEX_W];
    assign front_pulse_q1[k] = front_q1[k].play;
    assign front_freq_new_q1[k] = front_q1[k].freq_new;
    assign front_value_q1[k] = front_q1[k].value;
  end

  tmg_frame_phase #(
      .READOUT(READOUT),
      .BUF_INDEX_W(BUF_INDEX_W)
  ) u_phase (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .host_seq_abort_i        (host_seq_abort_i),
      .lane_frame_tb_load_i    (lane_frame_tb_load_i),
      .front_valid_i           (front_valid_q1),
      .front_play_i            (front_play_q1),
      .front_frame_op_i        (front_frame_op_q1),
      .front_set_i             (front_set_q1),
      .front_freq_op_i         (front_freq_op_q1),
      .front_vz_i              (front_vz_q1),
      .front_frame_i           (front_frame_q1),
      .front_offset_i          (front_offset_q1),
      .front_index_i           (front_index_q1),
      .front_pulse_i           (front_pulse_q1),
      .front_freq_new_i        (front_freq_new_q1),
      .front_value_i           (front_value_q1),
      .alloc_accept_i          (alloc_accept),
      .alloc_collision_i       (alloc_collision),
      .alloc_write_i           (alloc_write),
      .alloc_position_i        (alloc_position),
      .mul_phase_product_i     (mul_product_q3),
      .phase_accept_o          (phase_accept_d2),
      .phase_cut_found_o       (phase_cut_found),
      .frame_phase_o           (frame_phase_q),
      .first_frame_op_o        (first_frame_op_q3),
      .first_frame_o           (first_frame_q3),
      .first_step_o            (first_step_q3),
      .first_base_o            (first_base_q4),
      .commit_valid_o          (commit_valid_q4),
      .commit_write_o          (commit_write_q4),
      .commit_position_o       (commit_position_q4),
      .commit_index_o          (commit_index_q4),
      .commit_change_o         (commit_change),
      .commit_collision_o      (commit_collision_q4),
      .commit_collision_index_o(commit_collision_index_q4)
  );

  // window starts, one closed-form product per tone of an acquire
  if (READOUT) begin : g_tone
    logic [PAIR-1:0] front_acquire;
    logic [PAIR-1:0] front_frame_op;
    logic [PAIR-1:0] front_word_op;
    logic [PAIR-1:0][TONE_W-1:0] front_tone;
    logic [PAIR-1:0][TONES-1:0] front_tones;
    logic [PAIR-1:0][TIME_W-1:0] front_time;
    logic [PAIR-1:0][FREQ_W-1:0] front_freq_new;
    logic [PAIR-1:0][PHASE_W-1:0] front_tref_new;
    logic [PAIR-1:0] alloc_acquire;
    logic [PAIR-1:0] alloc_candidate;
    logic [PAIR-1:0][THREAD_W-1:0] alloc_thread;
    tq_acq_t [PAIR-1:0] alloc_acq;
    logic [PAIR-1:0][TIME_W-1:0] alloc_time;

    for (genvar k = 0; k < PAIR; k++) begin : g_entry
      assign front_acquire[k] = front_valid_d[k] && front_d[k].is_acquire && !front_d[k].late;
      assign front_frame_op[k] = front_valid_d[k] && front_d[k].is_frame_op;
      assign front_word_op[k] = front_frame_op[k] && !front_d[k].late;
      assign front_tone[k] = TONE_W'(front_d[k].frame);
      assign front_tones[k] = front_d[k].acq.tones;
      assign front_time[k] = front_d[k].time_stamp;
      assign front_freq_new[k] = front_d[k].freq_new;
      assign front_tref_new[k] = front_d[k].tref_new;
      assign alloc_acquire[k] = phase_accept_d2[k] && front_q1[k].is_acquire;
      assign alloc_candidate[k] = front_valid_q1[k] && front_q1[k].is_acquire;
      assign alloc_thread[k] = front_q1[k].thread;
      assign alloc_acq[k] = front_q1[k].acq;
      assign alloc_time[k] = front_q1[k].time_stamp;
    end

    tmg_frame_tone #(
        .BUF_INDEX_W(BUF_INDEX_W)
    ) u_tone (
        .clk                    (clk),
        .rst_n                  (rst_n),
        .host_seq_abort_i       (host_seq_abort_i),
        .lane_frame_tb_load_i   (lane_frame_tb_load_i),
        .out_index_i            (out_index),
        .frame_freq_i           (frame_freq_q),
        .frame_tref_i           (frame_tref_q),
        .frame_phase_i          (frame_phase_q),
        .front_acquire_i        (front_acquire),
        .front_frame_op_i       (front_frame_op),
        .front_word_op_i        (front_word_op),
        .front_tone_i           (front_tone),
        .front_tones_i          (front_tones),
        .front_time_i           (front_time),
        .front_freq_new_i       (front_freq_new),
        .front_tref_new_i       (front_tref_new),
        .alloc_acquire_i        (alloc_acquire),
        .alloc_candidate_i      (alloc_candidate),
        .alloc_thread_i         (alloc_thread),
        .alloc_acq_i            (alloc_acq),
        .alloc_time_i           (alloc_time),
        .first_frame_op_i       (first_frame_op_q3),
        .first_tone_i           (TONE_W'(first_frame_q3)),
        .first_step_i           (first_step_q3),
        .first_base_i           (first_base_q4),
        .commit_change_i        (commit_change),
        .commit_channel_change_o(commit_channel_change),
        .commit_window_o        (commit_window),
        .frame_ro_window_o      (frame_ro_window_o),
        .tone_cut_drop_o        (tone_cut_drop)
    );
  end else begin : g_channel
    always_comb begin
      for (int unsigned k = 0; k < PAIR; k++) begin
        for (int unsigned c = 0; c < CHANNELS; c++) begin
          commit_channel_change[k][c] = commit_change[k];
        end
      end
    end
    assign commit_window = '0;
    assign frame_ro_window_o = '0;
    assign tone_cut_drop = '0;

    // slot words
    tmg_frame_out #(
        .READOUT(READOUT),
        .CHANNELS(CHANNELS),
        .BUF_INDEX_W(BUF_INDEX_W)
    ) u_out (
        .clk                     (clk),
        .rst_n                   (rst_n),
        .host_seq_abort_i        (host_seq_abort_i),
        .lane_frame_tb_load_i    (lane_frame_tb_load_i),
        .load_cut_i              (load_cut_q1),
        .out_word_i              (out_word),
        .out_index_i             (out_index),
        .commit_valid_i          (commit_valid_q4),
        .commit_write_i          (commit_write_q4),
        .commit_position_i       (commit_position_q4),
        .commit_index_i          (commit_index_q4),
        .commit_change_i         (commit_channel_change),
        .commit_collision_i      (commit_collision_q4),
        .commit_collision_index_i(commit_collision_index_q4),
        .frame_word_o            (frame_word_o),
        .frame_collision_o       (frame_collision_o),
        .out_cut_found_o         (out_cut_found)
    );
  end

endmodule
