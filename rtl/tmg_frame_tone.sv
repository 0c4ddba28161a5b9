module tmg_frame_tone
  import tmg_pkg::*;
#(
    parameter  int unsigned BUF_INDEX_W = 2,
    localparam int unsigned CUT_DROPS   = 1 + (1 << BUF_INDEX_W) + 3 * TQ_RELEASE
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         host_seq_abort_i,
    input  logic                                         lane_frame_tb_load_i,
    input  logic         [BUF_INDEX_W-1:0]               out_index_i,
    input  logic         [      TONES-1:0][  FREQ_W-1:0] frame_freq_i,
    input  logic         [      TONES-1:0][ PHASE_W-1:0] frame_tref_i,
    input  logic         [      TONES-1:0][ PHASE_W-1:0] frame_phase_i,
    input  logic         [ TQ_RELEASE-1:0]               front_acquire_i,
    input  logic         [ TQ_RELEASE-1:0]               front_frame_op_i,
    // frame operations that are not late, which take effect at their own sample
    input  logic         [ TQ_RELEASE-1:0]               front_word_op_i,
    input  logic         [ TQ_RELEASE-1:0][  TONE_W-1:0] front_tone_i,
    input  logic         [ TQ_RELEASE-1:0][   TONES-1:0] front_tones_i,
    input  logic         [ TQ_RELEASE-1:0][  TIME_W-1:0] front_time_i,
    input  logic         [ TQ_RELEASE-1:0][  FREQ_W-1:0] front_freq_new_i,
    input  logic         [ TQ_RELEASE-1:0][ PHASE_W-1:0] front_tref_new_i,
    input  logic         [ TQ_RELEASE-1:0]               alloc_acquire_i,
    // acquires offered to the window allocator, accepted or not
    input  logic         [ TQ_RELEASE-1:0]               alloc_candidate_i,
    input  logic         [ TQ_RELEASE-1:0][THREAD_W-1:0] alloc_thread_i,
    input  tq_acq_t      [ TQ_RELEASE-1:0]               alloc_acq_i,
    input  logic         [ TQ_RELEASE-1:0][  TIME_W-1:0] alloc_time_i,
    input  logic                                         first_frame_op_i,
    input  logic         [     TONE_W-1:0]               first_tone_i,
    input  logic         [    PHASE_W-1:0]               first_step_i,
    input  logic         [    PHASE_W-1:0]               first_base_i,
    input  slot_change_t [ TQ_RELEASE-1:0]               commit_change_i,
    output slot_change_t [ TQ_RELEASE-1:0][   TONES-1:0] commit_channel_change_o,
    output acq_window_t  [ TQ_RELEASE-1:0]               commit_window_o,
    output acq_window_t                                  frame_ro_window_o,
    output ro_drop_t     [  CUT_DROPS-1:0]               tone_cut_drop_o
);

  localparam int unsigned PAIR = TQ_RELEASE;
  localparam int unsigned BUF_DEPTH = 1 << BUF_INDEX_W;
  localparam int unsigned WORD_INDEX_W = TIME_W - WORD_SHIFT;

  // phase sum of the saved state, in two halves with the high half formed for both carries
  localparam int unsigned HALF_W = PHASE_W / 2;

  function automatic logic [PHASE_W-1:0] phase_plus(input logic [PHASE_W-1:0] a,
                                                    input logic [PHASE_W-1:0] b);
    logic [HALF_W:0] low;
    logic [PHASE_W-HALF_W-1:0] high;
    logic [PHASE_W-HALF_W-1:0] high_carried;
    low = {1'b0, a[HALF_W-1:0]} + {1'b0, b[HALF_W-1:0]};
    high = a[PHASE_W-1:HALF_W] + b[PHASE_W-1:HALF_W];
    high_carried = a[PHASE_W-1:HALF_W] + b[PHASE_W-1:HALF_W] + 1'b1;
    return {low[HALF_W] ? high_carried : high, low[HALF_W-1:0]};
  endfunction

  logic [PAIR-1:0][TONES-1:0] tone_mul_valid_d;
  logic [PAIR-1:0][TONES-1:0][FREQ_W-1:0] tone_freq_d;
  logic [PAIR-1:0][TONES-1:0][PHASE_W-1:0] tone_delta_d;
  logic [PAIR-1:0][TONES-1:0] tone_mul_valid_q1;
  logic [PAIR-1:0][TONES-1:0][FREQ_W-1:0] tone_freq_q1;
  logic [PAIR-1:0][TONES-1:0][PHASE_W-1:0] tone_delta_q1;
  logic [PAIR-1:0][TONES-1:0][FREQ_W-1:0] tone_freq_q2;
  logic [PAIR-1:0][TONES-1:0][FREQ_W-1:0] tone_freq_q3;
  logic [PAIR-1:0][TONES-1:0][FREQ_W-1:0] tone_freq_q4;
  logic [PAIR-1:0][TONES-1:0][PHASE_W-1:0] tone_product_q3;
  logic [PAIR-1:0][TONES-1:0][PHASE_W-1:0] tone_sum_d4;
  logic [PAIR-1:0][TONES-1:0][PHASE_W-1:0] tone_sum_q4;
  logic [TONES-1:0] tone_forward_d4;
  logic [TONES-1:0] tone_forward_q4;
  acq_window_t [PAIR-1:0] commit_window;

  // acquires accepted by the window allocator, in step with the phase pipeline
  logic [PAIR-1:0] acquire_q2;
  logic [PAIR-1:0] acquire_q3;
  logic [PAIR-1:0] acquire_q4;
  logic [PAIR-1:0][THREAD_W-1:0] thread_q2;
  logic [PAIR-1:0][THREAD_W-1:0] thread_q3;
  logic [PAIR-1:0][THREAD_W-1:0] thread_q4;
  tq_acq_t [PAIR-1:0] acq_q2;
  tq_acq_t [PAIR-1:0] acq_q3;
  tq_acq_t [PAIR-1:0] acq_q4;
  logic [PAIR-1:0][TIME_W-1:0] word_q2;
  logic [PAIR-1:0][TIME_W-1:0] word_q3;
  logic [PAIR-1:0][TIME_W-1:0] word_q4;

  // The frame state of each tone before the operations of the latest word in which it had one.
  // An acquire of that word starts its tones from this state, and the operations themselves
  // reach the word as changes at their own samples. Late operations update the frame alone.
  logic [TONES-1:0] base_valid_q;
  logic [TONES-1:0][WORD_INDEX_W-1:0] base_word_q;
  logic [TONES-1:0][FREQ_W-1:0] base_freq_q;
  logic [TONES-1:0][PHASE_W-1:0] base_tref_q;
  logic [TONES-1:0][PHASE_W-1:0] base_phase_q;
  logic [TONES-1:0] base_valid_d;
  logic [TONES-1:0][WORD_INDEX_W-1:0] base_word_d;
  logic [TONES-1:0][FREQ_W-1:0] base_freq_d;
  logic [TONES-1:0][PHASE_W-1:0] base_tref_d;
  logic [TONES-1:0] base_load;

  // acquire tones that start from the saved state, per stage
  logic [PAIR-1:0][TONES-1:0] use_base_d;
  logic [PAIR-1:0][TONES-1:0] use_base_q1;
  logic [PAIR-1:0][TONES-1:0] use_base_q2;
  logic [PAIR-1:0][TONES-1:0] use_base_q3;
  logic [PAIR-1:0][TONES-1:0] use_base_q4;

  // first operation of its word on its tone, in step with the phase pipeline, which saves the
  // phase before it at commit
  logic [PAIR-1:0] first_op_d;
  logic [4:1][PAIR-1:0] first_op_q;
  logic [4:1][PAIR-1:0][TONE_W-1:0] first_op_tone_q;
  logic op0_q4;
  logic [TONE_W-1:0] op0_tone_q4;
  // tones of a first operation in the pair's first entry at commit, decoded a stage early
  logic [TONES-1:0] first_op0_tones_q4;
  logic [PHASE_W-1:0] step0_q4;
  logic step0_load;
  logic [TONES-1:0] base_phase_load;
  logic [TONES-1:0][PHASE_W-1:0] base_phase_d;

  // Start state of each acquire tone, and the saved state of each operated tone. Each state
  // comes from a source: the frame state, the saved state or the new state of an older entry of
  // the pair. The delta of every source is formed beside the word compares, so that the select
  // follows the subtract.
  localparam int unsigned SOURCES = 2 + PAIR;
  localparam int unsigned SOURCE_W = $clog2(SOURCES);
  localparam logic [SOURCE_W-1:0] FROM_FRAME = SOURCE_W'(0);
  localparam logic [SOURCE_W-1:0] FROM_BASE = SOURCE_W'(1);

  always_comb begin
    logic [TONES-1:0][SOURCE_W-1:0] base_source;
    base_valid_d = base_valid_q;
    base_word_d = base_word_q;
    base_freq_d = base_freq_q;
    base_tref_d = base_tref_q;
    base_source = {TONES{FROM_BASE}};
    base_load = '0;
    first_op_d = '0;
    for (int unsigned k = 0; k < PAIR; k++) begin
      logic [PHASE_W-1:0] word_low;
      logic [WORD_INDEX_W-1:0] word_index;
      word_low   = {front_time_i[k][PHASE_W-1:WORD_SHIFT], {WORD_SHIFT{1'b0}}};
      word_index = front_time_i[k][TIME_W-1:WORD_SHIFT];
      for (int unsigned j = 0; j < TONES; j++) begin
        logic [FREQ_W-1:0] freq_cur;
        logic [PHASE_W-1:0] tref_cur;
        logic [SOURCE_W-1:0] source_cur;
        logic [SOURCE_W-1:0] source;
        logic [SOURCES-1:0][PHASE_W-1:0] delta;
        freq_cur = frame_freq_i[j];
        tref_cur = frame_tref_i[j];
        source_cur = FROM_FRAME;
        delta = '0;
        delta[FROM_FRAME] = word_low - frame_tref_i[j];
        delta[FROM_BASE] = word_low - base_tref_q[j];
        for (int unsigned older = 0; older < k; older++) begin
          delta[2+older] = word_low - front_tref_new_i[older];
          if (front_frame_op_i[older] && front_tone_i[older] == TONE_W'(j)) begin
            freq_cur   = front_freq_new_i[older];
            tref_cur   = front_tref_new_i[older];
            source_cur = SOURCE_W'(2 + older);
          end
        end
        use_base_d[k][j] = base_valid_d[j] && base_word_d[j] == word_index;
        tone_mul_valid_d[k][j] = front_acquire_i[k] && front_tones_i[k][j];
        tone_freq_d[k][j] = use_base_d[k][j] ? base_freq_d[j] : freq_cur;
        source = use_base_d[k][j] ? base_source[j] : source_cur;
        tone_delta_d[k][j] = delta[source];

        if (front_word_op_i[k] && front_tone_i[k] == TONE_W'(j) && !use_base_d[k][j]) begin
          first_op_d[k] = 1'b1;
          base_load[j] = 1'b1;
          base_valid_d[j] = 1'b1;
          base_word_d[j] = word_index;
          base_freq_d[j] = freq_cur;
          base_tref_d[j] = tref_cur;
          base_source[j] = source_cur;
        end
      end
    end

    // entries of a load cycle are cut, and later ones are of the new count
    if (lane_frame_tb_load_i) begin
      base_valid_d = '0;
      first_op_d   = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_valid_q <= '0;
      first_op_q <= '0;
      first_op0_tones_q4 <= '0;
      op0_q4 <= 1'b0;
    end else if (host_seq_abort_i) begin
      base_valid_q <= '0;
      first_op_q <= '0;
      first_op0_tones_q4 <= '0;
      op0_q4 <= 1'b0;
    end else begin
      base_valid_q <= base_valid_d;
      first_op_q   <= {first_op_q[3:1], first_op_d};
      for (int unsigned j = 0; j < TONES; j++) begin
        first_op0_tones_q4[j] <= first_op_q[3][0] && first_op_tone_q[3][0] == TONE_W'(j);
      end
      op0_q4 <= first_frame_op_i;
    end
  end

  // the tone of each flagged operation, loaded with its flag
  always_ff @(posedge clk) begin
    for (int unsigned k = 0; k < PAIR; k++) begin
      if (first_op_d[k]) begin
        first_op_tone_q[1][k] <= front_tone_i[k];
      end
      for (int unsigned stage = 2; stage <= 4; stage++) begin
        if (first_op_q[stage-1][k]) begin
          first_op_tone_q[stage][k] <= first_op_tone_q[stage-1][k];
        end
      end
    end
    if (first_frame_op_i) begin
      op0_tone_q4 <= first_tone_i;
    end
  end

  // the phase before a flagged operation, forwarded from the first entry of its pair when that
  // entry changed the same tone
  assign step0_load = first_op_q[3][1] && first_frame_op_i && first_tone_i == first_op_tone_q[3][1];

  always_comb begin
    base_phase_load = '0;
    base_phase_d = base_phase_q;
    for (int unsigned k = 0; k < PAIR; k++) begin
      if (first_op_q[4][k]) begin
        base_phase_load[first_op_tone_q[4][k]] = 1'b1;
        if (k > 0 && op0_q4 && op0_tone_q4 == first_op_tone_q[4][k]) begin
          base_phase_d[first_op_tone_q[4][k]] = phase_plus(first_base_i, step0_q4);
        end else begin
          base_phase_d[first_op_tone_q[4][k]] = frame_phase_i[first_op_tone_q[4][k]];
        end
      end
    end
  end

  // saved state clocks
  logic base_clk_en;
  logic base_clk;
  logic base_phase_clk_en;
  logic base_phase_clk;

  assign base_clk_en = front_word_op_i != '0;
  assign base_phase_clk_en = step0_load || (first_op_q[4] != '0);

  tmg_clk_gate u_gate_base (
      .clk    (clk),
      .en     (base_clk_en),
      .test_en(1'b0),
      .gclk   (base_clk)
  );

  tmg_clk_gate u_gate_base_phase (
      .clk    (clk),
      .en     (base_phase_clk_en),
      .test_en(1'b0),
      .gclk   (base_phase_clk)
  );

  always_ff @(posedge base_clk) begin
    for (int unsigned j = 0; j < TONES; j++) begin
      if (base_load[j]) begin
        base_word_q[j] <= base_word_d[j];
        base_freq_q[j] <= base_freq_d[j];
        base_tref_q[j] <= base_tref_d[j];
      end
    end
  end

  always_ff @(posedge base_phase_clk) begin
    if (step0_load) begin
      step0_q4 <= first_step_i;
    end
    for (int unsigned j = 0; j < TONES; j++) begin
      if (base_phase_load[j]) begin
        base_phase_q[j] <= base_phase_d[j];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tone_mul_valid_q1 <= '0;
      acquire_q2 <= '0;
      acquire_q3 <= '0;
      acquire_q4 <= '0;
    end else if (host_seq_abort_i) begin
      tone_mul_valid_q1 <= '0;
      acquire_q2 <= '0;
      acquire_q3 <= '0;
      acquire_q4 <= '0;
    end else if (lane_frame_tb_load_i) begin
      tone_mul_valid_q1 <= tone_mul_valid_d;
      acquire_q2 <= '0;
      acquire_q3 <= '0;
      acquire_q4 <= '0;
    end else begin
      tone_mul_valid_q1 <= tone_mul_valid_d;
      acquire_q2 <= alloc_acquire_i;
      acquire_q3 <= acquire_q2;
      acquire_q4 <= acquire_q3;
    end
  end

  // stage clocks
  logic [4:1] stage_clk_en;
  logic [4:1] stage_clk;

  assign stage_clk_en[1] = front_acquire_i != '0;
  assign stage_clk_en[2] = alloc_candidate_i != '0;
  assign stage_clk_en[3] = acquire_q2 != '0;
  assign stage_clk_en[4] = acquire_q3 != '0;

  for (genvar stage = 1; stage <= 4; stage++) begin : g_stage_gate
    tmg_clk_gate u_gate_stage (
        .clk    (clk),
        .en     (stage_clk_en[stage]),
        .test_en(1'b0),
        .gclk   (stage_clk[stage])
    );
  end

  always_ff @(posedge stage_clk[1]) begin
    for (int unsigned k = 0; k < PAIR; k++) begin
      for (int unsigned j = 0; j < TONES; j++) begin
        if (tone_mul_valid_d[k][j]) begin
          tone_freq_q1[k][j]  <= tone_freq_d[k][j];
          tone_delta_q1[k][j] <= tone_delta_d[k][j];
          use_base_q1[k][j]   <= use_base_d[k][j];
        end
      end
    end
  end

  always_ff @(posedge stage_clk[2]) begin
    for (int unsigned k = 0; k < PAIR; k++) begin
      if (alloc_acquire_i[k]) begin
        tone_freq_q2[k] <= tone_freq_q1[k];
        use_base_q2[k] <= use_base_q1[k];
        thread_q2[k] <= alloc_thread_i[k];
        acq_q2[k] <= alloc_acq_i[k];
        word_q2[k] <= word_of(alloc_time_i[k]);
      end
    end
  end

  always_ff @(posedge stage_clk[3]) begin
    for (int unsigned k = 0; k < PAIR; k++) begin
      if (acquire_q2[k]) begin
        tone_freq_q3[k] <= tone_freq_q2[k];
        use_base_q3[k] <= use_base_q2[k];
        thread_q3[k] <= thread_q2[k];
        acq_q3[k] <= acq_q2[k];
        word_q3[k] <= word_q2[k];
      end
    end
  end

  always_ff @(posedge stage_clk[4]) begin
    for (int unsigned k = 0; k < PAIR; k++) begin
      if (acquire_q3[k]) begin
        tone_freq_q4[k] <= tone_freq_q3[k];
        use_base_q4[k] <= use_base_q3[k];
        thread_q4[k] <= thread_q3[k];
        acq_q4[k] <= acq_q3[k];
        word_q4[k] <= word_q3[k];
        tone_sum_q4[k] <= tone_sum_d4[k];
      end
    end
    if (acquire_q3[1]) begin
      tone_forward_q4 <= tone_forward_d4;
    end
  end

  for (genvar k = 0; k < PAIR; k++) begin : g_entry
    for (genvar j = 0; j < TONES; j++) begin : g_tone_mul
      tmg_frame_mul #(
          .WIDTH(PHASE_W)
      ) u_mul (
          .clk                (clk),
          .rst_n              (rst_n),
          .frame_mul_valid_i  (tone_mul_valid_q1[k][j]),
          .frame_mul_a_i      (tone_freq_q1[k][j]),
          .frame_mul_b_i      (tone_delta_q1[k][j]),
          .mul_frame_product_o(tone_product_q3[k][j])
      );
    end
  end

  // the second acquire of a pair sees the first entry's phase step, unless it starts from the
  // state saved before that entry
  always_comb begin
    tone_sum_d4 = tone_product_q3;
    for (int unsigned j = 0; j < TONES; j++) begin
      tone_forward_d4[j] = first_frame_op_i && first_tone_i == TONE_W'(j) && !use_base_q3[1][j];
      if (tone_forward_d4[j]) begin
        tone_sum_d4[1][j] = tone_product_q3[1][j] + first_step_i;
      end
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < PAIR; k++) begin
      for (int unsigned j = 0; j < TONES; j++) begin
        logic [PHASE_W-1:0] base;
        if (use_base_q4[k][j]) begin
          // a first operation of the word in the first entry saves its phase in this cycle
          base = (k > 0 && first_op0_tones_q4[j]) ? frame_phase_i[j] : base_phase_q[j];
        end else begin
          base = (k > 0 && tone_forward_q4[j]) ? first_base_i : frame_phase_i[j];
        end
        commit_channel_change_o[k][j] = commit_change_i[k];
        if (acquire_q4[k]) begin
          commit_channel_change_o[k][j] = '0;
          commit_channel_change_o[k][j].valid = 1'b1;
          commit_channel_change_o[k][j].start = 1'b1;
          commit_channel_change_o[k][j].phase = base + tone_sum_q4[k][j];
          commit_channel_change_o[k][j].freq = tone_freq_q4[k][j];
          commit_channel_change_o[k][j].length = acq_q4[k].length;
        end
      end
      commit_window[k] = '0;
      commit_window[k].valid = acquire_q4[k];
      commit_window[k].thread = thread_q4[k];
      commit_window[k].tones = acq_q4[k].tones;
      commit_window[k].no_wake = acq_q4[k].no_wake;
      commit_window[k].weight_row = acq_q4[k].weight_row;
      commit_window[k].length = acq_q4[k].length;
      commit_window[k].start_word = word_q4[k];
    end
  end

  assign commit_window_o = commit_window;

  // window notices wait for their first word like the changes
  acq_window_t [BUF_DEPTH-1:0] notice_q;
  logic [BUF_DEPTH-1:0] notice_valid_q;
  acq_window_t [BUF_DEPTH-1:0] notice_next;
  logic [BUF_DEPTH-1:0] notice_valid_next;
  acq_window_t notice_d;

  // the window being walked, until its last word is sent
  logic [ACQ_LEN_W-1:0] walk_left_q;
  logic [THREAD_W-1:0] walk_thread_q;
  logic [TONES-1:0] walk_tones_q;
  logic [ACQ_LEN_W-1:0] walk_left_d;
  logic [THREAD_W-1:0] walk_thread_d;
  logic [TONES-1:0] walk_tones_d;

  always_comb begin
    notice_d = '0;
    if (notice_valid_q[out_index_i]) begin
      notice_d = notice_q[out_index_i];
    end
    for (int unsigned k = 0; k < PAIR; k++) begin
      if (commit_window[k].valid &&
          commit_window[k].start_word[WORD_SHIFT+:BUF_INDEX_W] == out_index_i) begin
        notice_d = commit_window[k];
      end
    end

    notice_next = notice_q;
    notice_valid_next = notice_valid_q;
    for (int unsigned i = 0; i < BUF_DEPTH; i++) begin
      if (BUF_INDEX_W'(i) == out_index_i) begin
        notice_valid_next[i] = 1'b0;
      end
    end
    for (int unsigned k = 0; k < PAIR; k++) begin
      if (commit_window[k].valid &&
          commit_window[k].start_word[WORD_SHIFT+:BUF_INDEX_W] != out_index_i) begin
        notice_valid_next[commit_window[k].start_word[WORD_SHIFT+:BUF_INDEX_W]] = 1'b1;
        notice_next[commit_window[k].start_word[WORD_SHIFT+:BUF_INDEX_W]] = commit_window[k];
      end
    end

    walk_thread_d = notice_d.valid ? notice_d.thread : walk_thread_q;
    walk_tones_d  = notice_d.valid ? notice_d.tones : walk_tones_q;
    walk_left_d   = '0;
    if (notice_d.valid) begin
      walk_left_d = notice_d.length - ACQ_LEN_W'(1);
    end else if (walk_left_q != '0) begin
      walk_left_d = walk_left_q - ACQ_LEN_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      notice_valid_q <= '0;
      walk_left_q <= '0;
      frame_ro_window_o <= '0;
    end else if (host_seq_abort_i) begin
      notice_valid_q <= '0;
      walk_left_q <= '0;
      frame_ro_window_o <= '0;
    end else begin
      notice_valid_q <= lane_frame_tb_load_i ? '0 : notice_valid_next;
      walk_left_q <= lane_frame_tb_load_i ? '0 : walk_left_d;
      if (notice_d.valid || frame_ro_window_o.valid) begin
        frame_ro_window_o <= notice_d;
      end
    end
  end

  // notice and walk clock
  logic notice_clk_en;
  logic notice_clk;

  assign notice_clk_en = (acquire_q4 != '0) || (notice_valid_q != '0);

  tmg_clk_gate u_gate_notice (
      .clk    (clk),
      .en     (notice_clk_en),
      .test_en(1'b0),
      .gclk   (notice_clk)
  );

  always_ff @(posedge notice_clk) begin
    for (int unsigned k = 0; k < PAIR; k++) begin
      if (commit_window[k].valid &&
          commit_window[k].start_word[WORD_SHIFT+:BUF_INDEX_W] != out_index_i) begin
        notice_q[commit_window[k].start_word[WORD_SHIFT+:BUF_INDEX_W]] <= commit_window[k];
      end
    end
    if (notice_d.valid) begin
      walk_thread_q <= notice_d.thread;
      walk_tones_q  <= notice_d.tones;
    end
  end

  // a load drops every window still to be walked past the last word sent before it, which is
  // the rest of the walked one, the notices and the accepted acquires on their way
  always_comb begin
    tone_cut_drop_o = '0;
    if (lane_frame_tb_load_i) begin
      tone_cut_drop_o[0] = '{
          valid: walk_left_d != '0,
          thread: walk_thread_d,
          tones: walk_tones_d
      };
      for (int unsigned i = 0; i < BUF_DEPTH; i++) begin
        tone_cut_drop_o[1+i] = '{
            valid: notice_valid_next[i],
            thread: notice_next[i].thread,
            tones: notice_next[i].tones
        };
      end
      for (int unsigned k = 0; k < PAIR; k++) begin
        tone_cut_drop_o[1+BUF_DEPTH+k] = '{
            valid: alloc_acquire_i[k],
            thread: alloc_thread_i[k],
            tones: alloc_acq_i[k].tones
        };
        tone_cut_drop_o[1+BUF_DEPTH+PAIR+k] = '{
            valid: acquire_q2[k],
            thread: thread_q2[k],
            tones: acq_q2[k].tones
        };
        tone_cut_drop_o[1+BUF_DEPTH+2*PAIR+k] = '{
            valid: acquire_q3[k],
            thread: thread_q3[k],
            tones: acq_q3[k].tones
        };
      end
    end
  end

endmodule
