module tmg_frame_out_chk
  import tmg_pkg::*;
#(
    parameter  int unsigned CHANNELS    = SLOTS,
    parameter  int unsigned BUF_INDEX_W = 2,
    localparam int unsigned DEPTH       = 1 << BUF_INDEX_W,
    localparam int unsigned CHANGES     = 2
) (
    input logic                                                         clk,
    input logic                                                         rst_n,
    input logic                                                         host_seq_abort_i,
    input logic         [BUF_INDEX_W-1:0]                               out_index_i,
    input logic         [ TQ_RELEASE-1:0]                               commit_valid_i,
    input logic         [ TQ_RELEASE-1:0][   CHANNELS-1:0]              commit_write_i,
    input logic         [ TQ_RELEASE-1:0][BUF_INDEX_W-1:0]              commit_index_i,
    input logic         [   CHANNELS-1:0]                               pending_clk_en,
    input logic         [   CHANNELS-1:0]                               word_clk_en,
    input logic         [   CHANNELS-1:0]                               word_load,
    input slot_change_t [   CHANNELS-1:0][      DEPTH-1:0][CHANGES-1:0] pending_bank,
    input logic         [   CHANNELS-1:0][     TIME_W-1:0]              busy_until_bank,
    input slot_word_t   [   CHANNELS-1:0]                               frame_word_o
);

  for (genvar c = 0; c < CHANNELS; c++) begin : g_channel
    logic pending_write;

    // a commit to this channel into a word other than the one read now
    always_comb begin
      pending_write = 1'b0;
      for (int unsigned k = 0; k < TQ_RELEASE; k++) begin
        pending_write = pending_write ||
            (commit_valid_i[k] && commit_write_i[k][c] && commit_index_i[k] != out_index_i);
      end
    end

    tmg_gate_chk #(
        .WIDTH($bits(pending_bank[c]))
    ) u_pending_gate_chk (
        .clk         (clk),
        .rst_n       (rst_n),
        .gate_en_i   (pending_clk_en[c]),
        .bank_write_i(pending_write),
        .bank_i      (pending_bank[c])
    );

    tmg_gate_chk #(
        .WIDTH($bits(frame_word_o[c]) + TIME_W)
    ) u_word_gate_chk (
        .clk         (clk),
        .rst_n       (rst_n),
        .gate_en_i   (word_clk_en[c]),
        .bank_write_i(host_seq_abort_i || word_load[c]),
        .bank_i      ({frame_word_o[c], busy_until_bank[c]})
    );
  end

  // the word registers clear behind their gates, as the phase state does
  a_word_reset_clear :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> frame_word_o == '0);

endmodule

bind tmg_frame_out tmg_frame_out_chk #(
    .CHANNELS   (CHANNELS),
    .BUF_INDEX_W(BUF_INDEX_W)
) u_tmg_frame_out_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .host_seq_abort_i(host_seq_abort_i),
    .out_index_i     (out_index_i),
    .commit_valid_i  (commit_valid_i),
    .commit_write_i  (commit_write_i),
    .commit_index_i  (commit_index_i),
    .pending_clk_en  (pending_clk_en),
    .word_clk_en     (word_clk_en),
    .word_load       (word_load),
    .pending_bank    (pending_bank),
    .busy_until_bank (busy_until_bank),
    .frame_word_o    (frame_word_o)
);
