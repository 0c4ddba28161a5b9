module tmg_frame_window_chk
  import tmg_pkg::*;
#(
    parameter  int unsigned DROP_INPUTS = 1,
    parameter  int unsigned DATA_W      = 1,
    parameter  int unsigned FIFO_W      = 1,
    parameter  int unsigned START_W     = 1,
    parameter  int unsigned SEGMENT_W   = 1,
    parameter  int unsigned BUF_INDEX_W = 2,
    localparam int unsigned DEPTH       = 1 << BUF_INDEX_W,
    localparam int unsigned CLASSES     = ADC_SAMPLES + 1,
    localparam int unsigned TONE_WORDS  = (CLASSES + 1) / 2
) (
    input logic                                                          clk,
    input logic                                                          rst_n,
    input logic                                                          host_seq_abort_i,
    input logic                                                          lane_frame_tb_load_i,
    input logic                                                          data_clk_en,
    input logic                                                          fifo_clk_en,
    input logic                                                          start_clk_en,
    input logic       [           TONES-1:0]                             pending_clk_en,
    input logic       [           TONES-1:0]                             word_clk_en,
    input logic       [           TONES-1:0]                             word_load,
    input logic                                                          window_enable,
    input logic                                                          window_clear,
    input ro_drop_t   [     DROP_INPUTS-1:0]                             drop_in,
    input logic                                                          start_write,
    input logic                                                          start_seen,
    input logic       [           TONES-1:0]                             start_tones,
    input logic       [     BUF_INDEX_W-1:0]                             out_index_i,
    input logic       [           TONES-1:0]                             pending_write,
    input logic       [           TONES-1:0][    DEPTH-1:0][CLASSES-1:0] pending_valid_bank,
    input logic       [           TONES-1:0][    DEPTH-1:0]              pending_start_bank,
    input logic       [           TONES-1:0]                             word_class0,
    input logic       [          DATA_W-1:0]                             data_bank,
    input logic       [          FIFO_W-1:0]                             fifo_bank,
    input logic       [         START_W-1:0]                             start_bank,
    input logic       [           TONES-1:0][SEGMENT_W-1:0]              pending_bank,
    input slot_word_t [TONES*TONE_WORDS-1:0]                             frame_word_o
);

  logic drop_write;

  always_comb begin
    drop_write = 1'b0;
    for (int unsigned i = 0; i < DROP_INPUTS; i++) begin
      drop_write = drop_write || drop_in[i].valid;
    end
  end

  // window tones and times
  tmg_gate_chk #(
      .WIDTH(DATA_W)
  ) u_data_gate_chk (
      .clk         (clk),
      .rst_n       (rst_n),
      .gate_en_i   (data_clk_en),
      .bank_write_i(!window_clear && window_enable),
      .bank_i      (data_bank)
  );

  // drop FIFO array
  tmg_gate_chk #(
      .WIDTH(FIFO_W)
  ) u_fifo_gate_chk (
      .clk         (clk),
      .rst_n       (rst_n),
      .gate_en_i   (fifo_clk_en),
      .bank_write_i(drop_write),
      .bank_i      (fifo_bank)
  );

  // window starts waiting for their word, and the window being read out
  tmg_gate_chk #(
      .WIDTH(START_W)
  ) u_start_gate_chk (
      .clk         (clk),
      .rst_n       (rst_n),
      .gate_en_i   (start_clk_en),
      .bank_write_i(start_write || start_seen),
      .bank_i      (start_bank)
  );

  for (genvar j = 0; j < TONES; j++) begin : g_tone
    tmg_gate_chk #(
        .WIDTH(SEGMENT_W + DEPTH)
    ) u_pending_gate_chk (
        .clk         (clk),
        .rst_n       (rst_n),
        .gate_en_i   (pending_clk_en[j]),
        .bank_write_i(pending_write[j]),
        .bank_i      ({pending_bank[j], pending_start_bank[j]})
    );

    tmg_gate_chk #(
        .WIDTH($bits(slot_word_t) * TONE_WORDS)
    ) u_word_gate_chk (
        .clk         (clk),
        .rst_n       (rst_n),
        .gate_en_i   (word_clk_en[j]),
        .bank_write_i(host_seq_abort_i || word_load[j]),
        .bank_i      (frame_word_o[j*TONE_WORDS+:TONE_WORDS])
    );

    // every tone of a window starts its first word with a change at offset 0
    a_start_class0 :
    assert property (@(posedge clk) disable iff (!rst_n)
        start_seen && start_tones[j] |-> word_class0[j]);

    // a window start never replaces an operation at the first sample of its word
    for (genvar i = 0; i < DEPTH; i++) begin : g_index
      a_start_under_op :
      assert property (@(posedge clk) disable iff (!rst_n)
          pending_valid_bank[j][i][0] && !pending_start_bank[j][i] &&
          out_index_i != BUF_INDEX_W'(i) && !lane_frame_tb_load_i && !host_seq_abort_i
          |=> pending_valid_bank[j][i][0] && !pending_start_bank[j][i]);
    end
  end

  // the word registers clear behind their gates
  a_word_reset_clear :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> frame_word_o == '0);

  // the three words of a tone carry one activity and one cut mark
  for (genvar j = 0; j < TONES; j++) begin : g_tone_words
    for (genvar m = 1; m < TONE_WORDS; m++) begin : g_word
      a_word_flags :
      assert property (@(posedge clk) disable iff (!rst_n)
          frame_word_o[j*TONE_WORDS+m].active == frame_word_o[j*TONE_WORDS].active &&
          frame_word_o[j*TONE_WORDS+m].cut == frame_word_o[j*TONE_WORDS].cut);
    end
  end

endmodule

bind tmg_frame_window tmg_frame_window_chk #(
    .DROP_INPUTS(DROP_INPUTS),
    .DATA_W($bits(window_tones_q) + $bits(window_start_q) + $bits(window_stop_q)),
    .FIFO_W($bits(drop_fifo_q)),
    .START_W($bits(
        start_tones_q
    ) + $bits(
        start_length_q
    ) + $bits(
        busy_tones_q
    ) + $bits(
        busy_until_q
    )),
    .SEGMENT_W($bits(pending_bank[0])),
    .BUF_INDEX_W(BUF_INDEX_W)
) u_tmg_frame_window_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .host_seq_abort_i    (host_seq_abort_i),
    .lane_frame_tb_load_i(lane_frame_tb_load_i),
    .data_clk_en         (data_clk_en),
    .fifo_clk_en         (fifo_clk_en),
    .start_clk_en        (start_clk_en),
    .pending_clk_en      (pending_clk_en),
    .word_clk_en         (word_clk_en),
    .word_load           (word_load),
    .window_enable       (window_enable),
    .window_clear        (window_clear),
    .drop_in             (drop_in),
    .start_write         (start_write),
    .start_seen          (start_seen),
    .start_tones         (start_tones),
    .out_index_i         (out_index_i),
    .pending_write       (pending_write),
    .pending_valid_bank  (pending_valid_bank),
    .pending_start_bank  (pending_start_bank),
    .word_class0         (word_class0),
    .data_bank           ({window_tones_q, window_start_q, window_stop_q}),
    .fifo_bank           (drop_fifo_q),
    .start_bank          ({start_tones_q, start_length_q, busy_tones_q, busy_until_q}),
    .pending_bank        (pending_bank),
    .frame_word_o        (frame_word_o)
);
