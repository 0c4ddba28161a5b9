module tmg_frame_window
  import tmg_pkg::*;
#(
    parameter int unsigned CUT_DROPS = 11
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    host_seq_abort_i,
    input  logic     [    TIME_W-1:0]               lane_frame_timebase_i,
    input  logic                                    lane_frame_tb_load_i,
    input  ro_drop_t [ CUT_DROPS-1:0]               tone_cut_drop_i,
    input  logic                                    front_cut_i,
    input  logic     [TQ_RELEASE-1:0]               front_valid_i,
    input  logic     [TQ_RELEASE-1:0]               front_late_i,
    input  logic     [TQ_RELEASE-1:0]               front_acquire_i,
    input  logic     [TQ_RELEASE-1:0]               front_frame_op_i,
    input  logic     [TQ_RELEASE-1:0][  TONE_W-1:0] front_tone_i,
    input  logic     [TQ_RELEASE-1:0][THREAD_W-1:0] front_thread_i,
    input  logic     [TQ_RELEASE-1:0][  TIME_W-1:0] front_time_i,
    input  logic     [TQ_RELEASE-1:0][  TIME_W-1:0] front_end_i,
    input  logic     [TQ_RELEASE-1:0][   TONES-1:0] front_tones_i,
    output logic     [TQ_RELEASE-1:0][   TONES-1:0] window_write_o,
    output logic     [TQ_RELEASE-1:0][   TONES-1:0] window_position_o,
    output logic     [TQ_RELEASE-1:0]               window_accept_o,
    output ro_drop_t                                frame_ro_drop_o,
    output logic     [TQ_RELEASE-1:0]               window_collision_o
);

  localparam int unsigned PAIR = TQ_RELEASE;
  localparam int unsigned COUNT_W = 2;
  localparam logic [COUNT_W-1:0] MAX_CHANGES = COUNT_W'(2);
  localparam int unsigned DROP_INPUTS = PAIR + CUT_DROPS;
  localparam int unsigned DROP_PTR_W = 6;
  localparam int unsigned DROP_DEPTH = 1 << DROP_PTR_W;

  typedef struct packed {
    logic              used;
    logic [TONES-1:0]  tones;
    logic [TIME_W-1:0] start;
    logic [TIME_W-1:0] stop;
  } window_state_t;

  window_state_t window_q;
  window_state_t window_d;
  logic window_enable;
  logic window_retire;
  logic [TONES-1:0][TIME_W-1:0] change_word_q;
  logic [TONES-1:0][COUNT_W-1:0] change_count_q;
  logic [TONES-1:0][TIME_W-1:0] change_word_d;
  logic [TONES-1:0][COUNT_W-1:0] change_count_d;
  logic [TONES-1:0] change_enable;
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

  always_comb begin
    window_d = window_q;
    window_enable = 1'b0;
    change_word_d = change_word_q;
    change_count_d = change_count_q;
    change_enable = '0;
    window_collision_o = '0;
    window_write_o = '0;
    window_position_o = '0;
    window_accept_o = '0;
    drop_d = '0;
    for (int unsigned k = 0; k < PAIR; k++) begin
      logic [TIME_W-1:0] word;
      logic [TONES-1:0][COUNT_W-1:0] count;

      word = word_of(front_time_i[k]);
      for (int unsigned j = 0; j < TONES; j++) begin
        count[j] = (change_word_d[j] == word) ? change_count_d[j] : '0;
      end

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
          for (int unsigned j = 0; j < TONES; j++) begin
            if (front_tones_i[k][j]) begin
              window_write_o[k][j] = 1'b1;
              window_position_o[k][j] = count[j][0];
              change_enable[j] = 1'b1;
              change_word_d[j] = word;
              change_count_d[j] = count[j] + COUNT_W'(1);
            end
          end
        end
      end

      // retune of a tone inside its window
      if (front_valid_i[k] && !front_late_i[k] && !front_cut_i && front_frame_op_i[k] &&
          window_d.used && window_d.tones[front_tone_i[k]] &&
          !time_before(
              front_time_i[k], window_d.start
          ) && !time_before(
              window_d.stop, front_time_i[k]
          )) begin
        if (count[front_tone_i[k]] == MAX_CHANGES) begin
          window_collision_o[k] = 1'b1;
        end else begin
          window_write_o[k][front_tone_i[k]] = 1'b1;
          window_position_o[k][front_tone_i[k]] = count[front_tone_i[k]][0];
          change_enable[front_tone_i[k]] = 1'b1;
          change_word_d[front_tone_i[k]] = word;
          change_count_d[front_tone_i[k]] = count[front_tone_i[k]] + COUNT_W'(1);
        end
      end
    end
  end

  // the window is forgotten once the timebase is past it, like a slot's pulse
  assign window_retire = window_q.used && time_before(window_q.stop, lane_frame_timebase_i);

  // tones, times and change words have no reset and load only with an allocation, because they
  // are read only while the window is used or a tone counts changes. a clear or retire resets
  // the flags.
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
      window_used_q  <= 1'b0;
      change_count_q <= '0;
    end else if (window_clear) begin
      window_used_q  <= 1'b0;
      change_count_q <= '0;
    end else begin
      if (window_enable) begin
        window_used_q <= window_d.used;
      end else if (window_retire) begin
        window_used_q  <= 1'b0;
        change_count_q <= '0;
      end
      for (int unsigned j = 0; j < TONES; j++) begin
        if (change_enable[j]) begin
          change_count_q[j] <= change_count_d[j];
        end
      end
    end
  end

  always_ff @(posedge data_clk) begin
    if (window_enable && !window_clear) begin
      window_tones_q <= window_d.tones;
      window_start_q <= window_d.start;
      window_stop_q  <= window_d.stop;
    end
    for (int unsigned j = 0; j < TONES; j++) begin
      if (change_enable[j] && !window_clear) begin
        change_word_q[j] <= change_word_d[j];
      end
    end
  end

  assign window_q = '{
          used: window_used_q,
          tones: window_tones_q,
          start: window_start_q,
          stop: window_stop_q
      };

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
