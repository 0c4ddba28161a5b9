module tmg_frame_window_chk
  import tmg_pkg::*;
#(
    parameter int unsigned COUNT_W     = 2,
    parameter int unsigned DROP_INPUTS = 1,
    parameter int unsigned DATA_W      = 1,
    parameter int unsigned FIFO_W      = 1
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    data_clk_en,
    input logic                                    fifo_clk_en,
    input logic                                    window_enable,
    input logic     [      TONES-1:0]              change_enable,
    input logic                                    window_clear,
    input ro_drop_t [DROP_INPUTS-1:0]              drop_in,
    input logic                                    window_used_q,
    input logic     [      TONES-1:0][COUNT_W-1:0] change_count_q,
    input logic     [     DATA_W-1:0]              data_bank,
    input logic     [     FIFO_W-1:0]              fifo_bank
);

  logic drop_write;

  always_comb begin
    drop_write = 1'b0;
    for (int unsigned i = 0; i < DROP_INPUTS; i++) begin
      drop_write = drop_write || drop_in[i].valid;
    end
  end

  // window tones, times and change words
  tmg_gate_chk #(
      .WIDTH(DATA_W)
  ) u_data_gate_chk (
      .clk         (clk),
      .rst_n       (rst_n),
      .gate_en_i   (data_clk_en),
      .bank_write_i(!window_clear && (window_enable || (change_enable != '0))),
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

  // the data of the window are read only under these flags
  a_unused_no_changes :
  assert property (@(posedge clk) disable iff (!rst_n) !window_used_q |-> change_count_q == '0);

endmodule

bind tmg_frame_window tmg_frame_window_chk #(
    .COUNT_W(COUNT_W),
    .DROP_INPUTS(DROP_INPUTS),
    .DATA_W($bits(
        window_tones_q
    ) + $bits(
        window_start_q
    ) + $bits(
        window_stop_q
    ) + $bits(
        change_word_q
    )),
    .FIFO_W($bits(drop_fifo_q))
) u_tmg_frame_window_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .data_clk_en   (data_clk_en),
    .fifo_clk_en   (fifo_clk_en),
    .window_enable (window_enable),
    .change_enable (change_enable),
    .window_clear  (window_clear),
    .drop_in       (drop_in),
    .window_used_q (window_used_q),
    .change_count_q(change_count_q),
    .data_bank     ({window_tones_q, window_start_q, window_stop_q, change_word_q}),
    .fifo_bank     (drop_fifo_q)
);
