module tmg_frame_window
  import tmg_pkg::*;
#(
    parameter  int unsigned CUT_DROPS   = 11,
    parameter  int unsigned BUF_INDEX_W = 2,
    localparam int unsigned CLASSES     = ADC_SAMPLES + 1,
    localparam int unsigned TONE_WORDS  = (CLASSES + 1) / 2
) (
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  logic                                                 host_seq_abort_i,
    input  logic         [          TIME_W-1:0]                  lane_frame_timebase_i,
    input  logic                                                 lane_frame_tb_load_i,
    input  ro_drop_t     [       CUT_DROPS-1:0]                  tone_cut_drop_i,
    // high in the cycle after a load, for the entries in the front stage and the word read out
    input  logic                                                 front_cut_i,
    input  logic         [      TQ_RELEASE-1:0]                  front_valid_i,
    input  logic         [      TQ_RELEASE-1:0]                  front_late_i,
    input  logic         [      TQ_RELEASE-1:0]                  front_acquire_i,
    input  logic         [      TQ_RELEASE-1:0]                  front_frame_op_i,
    input  logic         [      TQ_RELEASE-1:0][     TONE_W-1:0] front_tone_i,
    input  logic         [      TQ_RELEASE-1:0][   THREAD_W-1:0] front_thread_i,
    input  logic         [      TQ_RELEASE-1:0][     TIME_W-1:0] front_time_i,
    input  logic         [      TQ_RELEASE-1:0][     TIME_W-1:0] front_end_i,
    input  logic         [      TQ_RELEASE-1:0][      TONES-1:0] front_tones_i,
    output logic         [      TQ_RELEASE-1:0][      TONES-1:0] window_write_o,
    output logic         [      TQ_RELEASE-1:0]                  window_accept_o,
    output ro_drop_t                                             frame_ro_drop_o,
    output logic         [      TQ_RELEASE-1:0]                  window_collision_o,
    input  logic         [          TIME_W-1:0]                  out_word_i,
    input  logic         [     BUF_INDEX_W-1:0]                  out_index_i,
    input  logic         [      TQ_RELEASE-1:0]                  commit_valid_i,
    input  logic         [      TQ_RELEASE-1:0][      TONES-1:0] commit_write_i,
    input  logic         [      TQ_RELEASE-1:0][BUF_INDEX_W-1:0] commit_index_i,
    input  slot_change_t [      TQ_RELEASE-1:0][      TONES-1:0] commit_change_i,
    input  acq_window_t  [      TQ_RELEASE-1:0]                  commit_window_i,
    input  logic         [      TQ_RELEASE-1:0]                  commit_collision_i,
    input  logic         [      TQ_RELEASE-1:0][BUF_INDEX_W-1:0] commit_collision_index_i,
    output slot_word_t   [TONES*TONE_WORDS-1:0]                  frame_word_o,
    output logic                                                 frame_collision_o,
    output logic                                                 out_cut_found_o
);

  localparam int unsigned PAIR = TQ_RELEASE;
  localparam int unsigned DROP_INPUTS = PAIR + CUT_DROPS;
  localparam int unsigned DROP_PTR_W = 6;
  localparam int unsigned DROP_DEPTH = 1 << DROP_PTR_W;
  localparam int unsigned DEPTH = 1 << BUF_INDEX_W;
  localparam int unsigned CLASS_W = $clog2(CLASSES);

  typedef struct packed {
    logic              used;
    logic [TONES-1:0]  tones;
    logic [TIME_W-1:0] start;
    logic [TIME_W-1:0] stop;
  } window_state_t;

  // a segment of a tone's phase, as the phase at the word's first sample and the frequency
  typedef struct packed {
    logic [PHASE_W-1:0] phase;
    logic [FREQ_W-1:0]  freq;
  } segment_t;

  // A change at sample offset o reaches the ADC samples at offsets 2j >= o. Changes of one
  // class reach the same samples, so the last one of a class in queue order is all a word
  // needs, and a tone takes any number of changes in a word. Class 4 (offset 7) reaches only
  // the phase that runs on into the next word.
  function automatic logic [CLASS_W-1:0] class_of(input logic [OFFSET_W-1:0] offset);
    logic [OFFSET_W:0] sum;
    sum = {1'b0, offset} + (OFFSET_W + 1)'(1);
    return CLASS_W'(sum >> 1);
  endfunction

  function automatic logic [OFFSET_W-1:0] class_offset(input int unsigned class_index);
    return (class_index == CLASSES - 1) ? '1 : OFFSET_W'(2 * class_index);
  endfunction

  window_state_t window_q;
  window_state_t window_d;
  logic window_enable;
  logic window_retire;
  ro_drop_t [PAIR-1:0] drop_d;
  ro_drop_t [PAIR-1:0] drop_q1;
  ro_drop_t [CUT_DROPS-1:0] cut_drop_q1;

  // drops wait here for the one-a-cycle output. every acquire of the lane is in the queue, in
  // this unit or in this FIFO, and the level only grows while the queue drains, so 64 entries
  // hold every drop even right after a load.
  ro_drop_t [DROP_DEPTH-1:0] drop_fifo_q;
  logic [DROP_PTR_W-1:0] drop_head_q;
  logic [DROP_PTR_W:0] drop_level_q;
  ro_drop_t [DROP_INPUTS-1:0] drop_in;
  logic [DROP_INPUTS-1:0][DROP_PTR_W-1:0] drop_slot;
  logic [DROP_PTR_W:0] drop_count;

  // Windows, and the tones that an operation reaches. An operation on time reaches its tone's
  // word unless it falls before the end of the latest window and its tone is not in that
  // window, since a later acquire can start no earlier. It reaches words outside a window too,
  // because an acquire later in queue order can still start in its word.
  always_comb begin
    window_d = window_q;
    window_enable = 1'b0;
    window_collision_o = '0;
    window_write_o = '0;
    window_accept_o = '0;
    drop_d = '0;
    for (int unsigned k = 0; k < PAIR; k++) begin
      logic [TIME_W-1:0] word;
      logic not_before_start;
      logic not_after_stop;

      word = word_of(front_time_i[k]);

      // a window opens only after the last word of the one before
      if (front_valid_i[k] && front_acquire_i[k]) begin
        if (front_late_i[k] || front_cut_i) begin
          drop_d[k] = '{valid: 1'b1, thread: front_thread_i[k], tones: front_tones_i[k]};
        end else if (window_d.used && !time_before(window_d.stop, word)) begin
          window_collision_o[k] = 1'b1;
          drop_d[k] = '{valid: 1'b1, thread: front_thread_i[k], tones: front_tones_i[k]};
        end else begin
          window_accept_o[k] = 1'b1;
          window_enable = 1'b1;
          window_d.used = 1'b1;
          window_d.tones = front_tones_i[k];
          window_d.start = word;
          window_d.stop = front_end_i[k];
          window_write_o[k] = front_tones_i[k];
        end
      end

      not_before_start = !time_before(front_time_i[k], window_d.start);
      not_after_stop   = !time_before(window_d.stop, front_time_i[k]);
      if (front_valid_i[k] && !front_late_i[k] && !front_cut_i && front_frame_op_i[k] &&
          (!(window_d.used && not_after_stop) ||
           (not_before_start && window_d.tones[front_tone_i[k]]))) begin
        window_write_o[k][front_tone_i[k]] = 1'b1;
      end
    end
  end

  // the window is forgotten once the timebase is past it, like a slot's pulse
  assign window_retire = window_q.used && time_before(window_q.stop, lane_frame_timebase_i);

  // tones and times have no reset and load only with an allocation, because they are read only
  // while the window is used. a clear or retire resets the flag.
  logic window_used_q;
  logic [TONES-1:0] window_tones_q;
  logic [TIME_W-1:0] window_start_q;
  logic [TIME_W-1:0] window_stop_q;
  logic data_clk_en;
  logic data_clk;
  logic window_clear;

  assign window_clear = host_seq_abort_i || lane_frame_tb_load_i;
  assign data_clk_en  = front_valid_i != '0;

  tmg_clk_gate u_gate_data (
      .clk    (clk),
      .en     (data_clk_en),
      .test_en(1'b0),
      .gclk   (data_clk)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_used_q <= 1'b0;
    end else if (window_clear) begin
      window_used_q <= 1'b0;
    end else if (window_enable) begin
      window_used_q <= window_d.used;
    end else if (window_retire) begin
      window_used_q <= 1'b0;
    end
  end

  always_ff @(posedge data_clk) begin
    if (window_enable && !window_clear) begin
      window_tones_q <= window_d.tones;
      window_start_q <= window_d.start;
      window_stop_q  <= window_d.stop;
    end
  end

  assign window_q = '{
          used: window_used_q,
          tones: window_tones_q,
          start: window_start_q,
          stop: window_stop_q
      };

  // collisions are reported with the command of their word
  logic collision_later;

  tmg_frame_collision #(
      .BUF_INDEX_W(BUF_INDEX_W)
  ) u_collision (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .host_seq_abort_i        (host_seq_abort_i),
      .lane_frame_tb_load_i    (lane_frame_tb_load_i),
      .out_index_i             (out_index_i),
      .commit_collision_i      (commit_collision_i),
      .commit_collision_index_i(commit_collision_index_i),
      .frame_collision_o       (frame_collision_o),
      .collision_later_o       (collision_later)
  );

  // window starts waiting for their first word, one a word since windows do not overlap, and the
  // window running through the words read out
  logic [DEPTH-1:0] start_valid_q;
  logic [DEPTH-1:0][TONES-1:0] start_tones_q;
  logic [DEPTH-1:0][ACQ_LEN_W-1:0] start_length_q;
  logic start_seen;
  logic [TONES-1:0] start_tones;
  logic [ACQ_LEN_W-1:0] start_length;
  logic start_later;
  logic busy_q;
  logic [TONES-1:0] busy_tones_q;
  logic [TIME_W-1:0] busy_until_q;
  logic running;
  logic [TONES-1:0] active_tones;
  logic window_later;
  logic [TONES-1:0] tone_start_pending;

  always_comb begin
    start_seen = start_valid_q[out_index_i];
    start_tones = start_tones_q[out_index_i];
    start_length = start_length_q[out_index_i];
    start_later = 1'b0;
    tone_start_pending = '0;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      if (start_valid_q[i]) begin
        tone_start_pending = tone_start_pending | start_tones_q[i];
        if (BUF_INDEX_W'(i) != out_index_i) begin
          start_later = 1'b1;
        end
      end
    end
    for (int unsigned k = 0; k < PAIR; k++) begin
      if (commit_window_i[k].valid) begin
        tone_start_pending = tone_start_pending | commit_window_i[k].tones;
        if (commit_window_i[k].start_word[WORD_SHIFT+:BUF_INDEX_W] == out_index_i) begin
          start_seen   = 1'b1;
          start_tones  = commit_window_i[k].tones;
          start_length = commit_window_i[k].length;
        end else begin
          start_later = 1'b1;
        end
      end
    end

    running = busy_q && !time_before(busy_until_q, out_word_i);
    active_tones = start_seen ? start_tones : (running ? busy_tones_q : '0);

    // the window goes on past this word, judged without the full-width end
    window_later = start_seen ? start_length > ACQ_LEN_W'(1) :
        running && (word_of(busy_until_q) != out_word_i);
  end

  // what a load in this cycle cuts: a window that goes on past this word, a start or a collision
  // of a later word
  assign out_cut_found_o = lane_frame_tb_load_i && (collision_later || window_later || start_later);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_valid_q <= '0;
      busy_q <= 1'b0;
    end else if (host_seq_abort_i) begin
      start_valid_q <= '0;
      busy_q <= 1'b0;
    end else begin
      // a load drops every start and window that the old count still had to send
      for (int unsigned i = 0; i < DEPTH; i++) begin
        if (BUF_INDEX_W'(i) == out_index_i || lane_frame_tb_load_i) begin
          start_valid_q[i] <= 1'b0;
        end
      end
      for (int unsigned k = 0; k < PAIR; k++) begin
        if (commit_window_i[k].valid &&
            commit_window_i[k].start_word[WORD_SHIFT+:BUF_INDEX_W] != out_index_i &&
            !lane_frame_tb_load_i) begin
          start_valid_q[commit_window_i[k].start_word[WORD_SHIFT+:BUF_INDEX_W]] <= 1'b1;
        end
      end
      if (lane_frame_tb_load_i) begin
        busy_q <= 1'b0;
      end else if (start_seen) begin
        busy_q <= 1'b1;
      end else if (busy_q && !running) begin
        busy_q <= 1'b0;
      end
    end
  end

  // start and window data
  logic start_clk_en;
  logic start_clk;

  always_comb begin
    start_clk_en = start_seen;
    for (int unsigned k = 0; k < PAIR; k++) begin
      start_clk_en = start_clk_en || commit_window_i[k].valid;
    end
  end

  tmg_clk_gate u_gate_start (
      .clk    (clk),
      .en     (start_clk_en),
      .test_en(1'b0),
      .gclk   (start_clk)
  );

  always_ff @(posedge start_clk) begin
    for (int unsigned k = 0; k < PAIR; k++) begin
      if (commit_window_i[k].valid &&
          commit_window_i[k].start_word[WORD_SHIFT+:BUF_INDEX_W] != out_index_i) begin
        start_tones_q[commit_window_i[k].start_word[WORD_SHIFT+:BUF_INDEX_W]] <=
            commit_window_i[k].tones;
        start_length_q[commit_window_i[k].start_word[WORD_SHIFT+:BUF_INDEX_W]] <=
            commit_window_i[k].length;
      end
    end
    if (start_seen) begin
      busy_tones_q <= start_tones;
      busy_until_q <= out_word_i + (TIME_W'(start_length) << WORD_SHIFT) - TIME_W'(1);
    end
  end

  // tone words, gathered for the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [TONES-1:0][DEPTH-1:0][CLASSES-1:0] pending_valid_bank;
  segment_t [TONES-1:0][DEPTH-1:0][CLASSES-1:0] pending_bank;
  logic [TONES-1:0][DEPTH-1:0] pending_start_bank;
  logic [TONES-1:0] pending_write;
  logic [TONES-1:0] word_class0;
  logic start_write;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [TONES-1:0] pending_clk_en;
  logic [TONES-1:0] word_clk_en;
  logic [TONES-1:0] word_load;

  for (genvar j = 0; j < TONES; j++) begin : g_tone
    // changes waiting for their word, by class, and whether class 0 holds a window start
    logic [DEPTH-1:0][CLASSES-1:0] pending_valid_q;
    logic [DEPTH-1:0] pending_start_q;
    segment_t [DEPTH-1:0][CLASSES-1:0] pending_q;
    logic [DEPTH-1:0][CLASSES-1:0] write_enable;
    logic [DEPTH-1:0] write_start;
    segment_t [DEPTH-1:0][CLASSES-1:0] write_segment;
    logic [PAIR-1:0] commit_here;
    logic [CLASSES-1:0] class_valid;
    logic class_start;
    segment_t [CLASSES-1:0] class_segment;
    slot_word_t [TONE_WORDS-1:0] word_d;
    slot_word_t [TONE_WORDS-1:0] word_q;
    logic pending_clk;
    logic word_clk;

    // Buffer writes from commit, in queue order. An operation replaces the change of its class.
    // A window start takes class 0 unless an operation at the word's first sample holds it,
    // whatever their queue order, since that operation reaches every sample of the word.
    always_comb begin
      write_enable  = '0;
      write_start   = '0;
      write_segment = '0;
      for (int unsigned k = 0; k < PAIR; k++) begin
        logic [BUF_INDEX_W-1:0] index;
        logic [CLASS_W-1:0] class_index;
        logic first_op;
        index = commit_index_i[k];
        class_index = commit_change_i[k][j].start ? '0 : class_of(commit_change_i[k][j].offset);
        first_op = write_enable[index][0] ? !write_start[index] :
            pending_valid_q[index][0] && !pending_start_q[index];
        if (commit_valid_i[k] && commit_write_i[k][j]) begin
          if (!commit_change_i[k][j].start || !first_op) begin
            write_enable[index][class_index] = 1'b1;
            write_segment[index][class_index] = '{
                phase: commit_change_i[k][j].phase,
                freq: commit_change_i[k][j].freq
            };
            if (class_index == '0) begin
              write_start[index] = commit_change_i[k][j].start;
            end
          end
        end
      end
    end

    // word read out this cycle, with changes committed in the same cycle
    always_comb begin
      for (int unsigned c = 0; c < CLASSES; c++) begin
        class_valid[c] = write_enable[out_index_i][c] || pending_valid_q[out_index_i][c];
        class_segment[c] = write_enable[out_index_i][c] ? write_segment[out_index_i][c] :
            pending_q[out_index_i][c];
      end
      class_start = write_enable[out_index_i][0] ? write_start[out_index_i] :
          pending_start_q[out_index_i];

      word_d = '0;
      for (int unsigned m = 0; m < TONE_WORDS; m++) begin
        word_d[m].cut = front_cut_i;
        word_d[m].active = active_tones[j];
        for (int unsigned p = 0; p < 2; p++) begin
          if (2 * m + p < CLASSES) begin
            if (active_tones[j] && class_valid[2*m+p]) begin
              word_d[m].change[p].valid  = 1'b1;
              word_d[m].change[p].start  = (2 * m + p == 0) && class_start;
              word_d[m].change[p].offset = class_offset(2 * m + p);
              word_d[m].change[p].phase  = class_segment[2*m+p].phase;
              word_d[m].change[p].freq   = class_segment[2*m+p].freq;
            end
          end
        end
      end
    end

    // buffer and word register clocks. the word gate opens in reset because a simulation that
    // starts in reset gives the asynchronous clear no edge.
    for (genvar k = 0; k < PAIR; k++) begin : g_commit
      assign commit_here[k] = commit_valid_i[k] && commit_write_i[k][j];
    end

    assign pending_clk_en[j] = commit_here != '0;
    assign word_clk_en[j] = !rst_n || host_seq_abort_i || front_cut_i || tone_start_pending[j] ||
        (busy_q && busy_tones_q[j]) || word_q[0].active || word_q[0].cut;
    assign word_load[j] = word_d[0].active || word_d[0].cut || word_q[0].active || word_q[0].cut;

    tmg_clk_gate u_gate_pending (
        .clk    (clk),
        .en     (pending_clk_en[j]),
        .test_en(1'b0),
        .gclk   (pending_clk)
    );

    tmg_clk_gate u_gate_word (
        .clk    (clk),
        .en     (word_clk_en[j]),
        .test_en(1'b0),
        .gclk   (word_clk)
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending_valid_q <= '0;
      end else if (host_seq_abort_i) begin
        pending_valid_q <= '0;
      end else begin
        // a load drops every change that the old count still had to send
        for (int unsigned i = 0; i < DEPTH; i++) begin
          for (int unsigned c = 0; c < CLASSES; c++) begin
            if (BUF_INDEX_W'(i) == out_index_i || lane_frame_tb_load_i) begin
              pending_valid_q[i][c] <= 1'b0;
            end else if (write_enable[i][c]) begin
              pending_valid_q[i][c] <= 1'b1;
            end
          end
        end
      end
    end

    always_ff @(posedge pending_clk) begin
      for (int unsigned i = 0; i < DEPTH; i++) begin
        if (BUF_INDEX_W'(i) != out_index_i) begin
          for (int unsigned c = 0; c < CLASSES; c++) begin
            if (write_enable[i][c]) begin
              pending_q[i][c] <= write_segment[i][c];
            end
          end
          if (write_enable[i][0]) begin
            pending_start_q[i] <= write_start[i];
          end
        end
      end
    end

    always_ff @(posedge word_clk or negedge rst_n) begin
      if (!rst_n) begin
        word_q <= '0;
      end else if (host_seq_abort_i) begin
        word_q <= '0;
      end else if (word_load[j]) begin
        word_q <= word_d;
      end
    end

    assign frame_word_o[j*TONE_WORDS+:TONE_WORDS] = word_q;
    assign pending_valid_bank[j] = pending_valid_q;
    assign pending_bank[j] = pending_q;
    assign pending_start_bank[j] = pending_start_q;
    assign word_class0[j] = class_valid[0];

    always_comb begin
      pending_write[j] = 1'b0;
      for (int unsigned i = 0; i < DEPTH; i++) begin
        if (BUF_INDEX_W'(i) != out_index_i && write_enable[i] != '0) begin
          pending_write[j] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    start_write = 1'b0;
    for (int unsigned k = 0; k < PAIR; k++) begin
      if (commit_window_i[k].valid &&
          commit_window_i[k].start_word[WORD_SHIFT+:BUF_INDEX_W] != out_index_i) begin
        start_write = 1'b1;
      end
    end
  end

  // drops are registered before packing, to keep the window compare, the notice buffer and the
  // packing out of one cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_q1 <= '0;
      cut_drop_q1 <= '0;
    end else if (host_seq_abort_i) begin
      drop_q1 <= '0;
      cut_drop_q1 <= '0;
    end else begin
      drop_q1 <= drop_d;
      cut_drop_q1 <= tone_cut_drop_i;
    end
  end

  // drop records, packed in input order behind the tail
  always_comb begin
    drop_in = {cut_drop_q1, drop_q1};
    drop_count = '0;
    for (int unsigned i = 0; i < DROP_INPUTS; i++) begin
      drop_slot[i] = drop_head_q + DROP_PTR_W'(drop_level_q) + DROP_PTR_W'(drop_count);
      drop_count   = drop_count + (DROP_PTR_W + 1)'(drop_in[i].valid);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_head_q <= '0;
      drop_level_q <= '0;
      frame_ro_drop_o <= '0;
    end else if (host_seq_abort_i) begin
      drop_head_q <= '0;
      drop_level_q <= '0;
      frame_ro_drop_o <= '0;
    end else begin
      if (drop_level_q != '0) begin
        frame_ro_drop_o <= drop_fifo_q[drop_head_q];
        drop_head_q <= drop_head_q + DROP_PTR_W'(1);
        drop_level_q <= drop_level_q + drop_count - (DROP_PTR_W + 1)'(1);
      end else begin
        frame_ro_drop_o <= '0;
        drop_level_q <= drop_count;
      end
    end
  end

  // drop FIFO clock
  logic fifo_clk_en;
  logic fifo_clk;

  always_comb begin
    fifo_clk_en = 1'b0;
    for (int unsigned i = 0; i < DROP_INPUTS; i++) begin
      fifo_clk_en = fifo_clk_en || drop_in[i].valid;
    end
  end

  tmg_clk_gate u_gate_fifo (
      .clk    (clk),
      .en     (fifo_clk_en),
      .test_en(1'b0),
      .gclk   (fifo_clk)
  );

  always_ff @(posedge fifo_clk) begin
    for (int unsigned i = 0; i < DROP_INPUTS; i++) begin
      if (drop_in[i].valid) begin
        drop_fifo_q[drop_slot[i]] <= drop_in[i];
      end
    end
  end

endmodule
