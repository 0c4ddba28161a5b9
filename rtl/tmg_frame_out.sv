module tmg_frame_out
  import tmg_pkg::*;
#(
    parameter bit READOUT = 1'b0,
    parameter int unsigned CHANNELS = SLOTS,
    parameter int unsigned BUF_INDEX_W = 2
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            host_seq_abort_i,
    input  logic                                            lane_frame_tb_load_i,
    input  logic                                            load_cut_i,
    input  logic         [     TIME_W-1:0]                  out_word_i,
    input  logic         [BUF_INDEX_W-1:0]                  out_index_i,
    input  logic         [ TQ_RELEASE-1:0]                  commit_valid_i,
    input  logic         [ TQ_RELEASE-1:0][   CHANNELS-1:0] commit_write_i,
    input  logic         [ TQ_RELEASE-1:0][   CHANNELS-1:0] commit_position_i,
    input  logic         [ TQ_RELEASE-1:0][BUF_INDEX_W-1:0] commit_index_i,
    input  slot_change_t [ TQ_RELEASE-1:0][   CHANNELS-1:0] commit_change_i,
    input  logic         [ TQ_RELEASE-1:0]                  commit_collision_i,
    input  logic         [ TQ_RELEASE-1:0][BUF_INDEX_W-1:0] commit_collision_index_i,
    output slot_word_t   [   CHANNELS-1:0]                  frame_word_o,
    output logic                                            frame_collision_o,
    output logic                                            out_cut_found_o
);

  localparam int unsigned PAIR = TQ_RELEASE;
  localparam int unsigned DEPTH = 1 << BUF_INDEX_W;
  localparam int unsigned CHANGES = 2;

  // last sample of a pulse, or last word of a window, that starts in this word
  function automatic logic [TIME_W-1:0] stop_of(input logic [OFFSET_W-1:0] offset,
                                                input logic [PULSE_LEN_W-1:0] length,
                                                input logic [TIME_W-1:0] word);
    if (READOUT) begin
      return word + (TIME_W'(length) << WORD_SHIFT) - TIME_W'(1);
    end
    return word + TIME_W'(offset) + TIME_W'(length) - TIME_W'(1);
  endfunction

  // changes waiting for their word, per channel
  logic [CHANNELS-1:0][DEPTH-1:0][CHANGES-1:0] pending_valid_q;
  logic [CHANNELS-1:0] busy_q;

  // per-channel banks, gathered for the checker
  /* verilator lint_off UNUSEDSIGNAL */
  slot_change_t [CHANNELS-1:0][DEPTH-1:0][CHANGES-1:0] pending_bank;
  logic [CHANNELS-1:0][TIME_W-1:0] busy_until_bank;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CHANNELS-1:0] word_load;
  logic [CHANNELS-1:0] pending_clk_en;
  logic [CHANNELS-1:0] word_clk_en;

  logic collision_later;
  logic [CHANNELS-1:0] channel_later;

  // a collision is reported with the command of its word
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

  // what a load in this cycle cuts: a pulse that goes on past this word, a start or a
  // collision of a later word
  assign out_cut_found_o = lane_frame_tb_load_i && (collision_later || (channel_later != '0));

  for (genvar c = 0; c < CHANNELS; c++) begin : g_channel
    slot_change_t [DEPTH-1:0][CHANGES-1:0] pending_q;
    logic [TIME_W-1:0] busy_until_q;
    slot_word_t word_q;
    slot_word_t word_d;
    logic [PAIR-1:0] commit_here;
    logic pending_clk;
    logic word_clk;
    logic [TIME_W-1:0] stop_d;
    logic later;
    logic start_spans;
    logic start_seen;
    logic [DEPTH-1:0][CHANGES-1:0] write_enable;
    slot_change_t [DEPTH-1:0][CHANGES-1:0] write_change;
    logic [PAIR-1:0][TIME_W-1:0] commit_stop;
    logic [CHANGES-1:0][TIME_W-1:0] change_stop;

    // buffer writes from commit
    always_comb begin
      write_enable = '0;
      write_change = '0;
      for (int unsigned k = 0; k < PAIR; k++) begin
        if (commit_valid_i[k] && commit_write_i[k][c]) begin
          write_enable[commit_index_i[k]][commit_position_i[k][c]] = 1'b1;
          write_change[commit_index_i[k]][commit_position_i[k][c]] = commit_change_i[k][c];
        end
      end
    end

    // an output lane sums the end of a pulse for every change that can start in this word
    // ahead of the select, because the commit select comes late in the cycle. a readout lane
    // sums after the select, because its word comes from a port and drives eight channels.
    always_comb begin
      for (int unsigned k = 0; k < PAIR; k++) begin
        commit_stop[k] =
            stop_of(commit_change_i[k][c].offset, commit_change_i[k][c].length, out_word_i);
      end
      for (int unsigned p = 0; p < CHANGES; p++) begin
        change_stop[p] =
            stop_of(pending_q[out_index_i][p].offset, pending_q[out_index_i][p].length, out_word_i);
        for (int unsigned k = 0; k < PAIR; k++) begin
          if (commit_here[k] && commit_index_i[k] == out_index_i &&
              commit_position_i[k][c] == 1'(p)) begin
            change_stop[p] = commit_stop[k];
          end
        end
      end
    end

    // word read out this cycle, with changes committed in the same cycle
    always_comb begin
      word_d = '0;
      for (int unsigned p = 0; p < CHANGES; p++) begin
        if (write_enable[out_index_i][p]) begin
          word_d.change[p] = write_change[out_index_i][p];
        end else if (pending_valid_q[c][out_index_i][p]) begin
          word_d.change[p] = pending_q[out_index_i][p];
        end
      end

      start_seen = 1'b0;
      start_spans = 1'b0;
      stop_d = busy_until_q;
      for (int unsigned p = 0; p < CHANGES; p++) begin
        if (word_d.change[p].valid && word_d.change[p].start) begin
          start_seen = 1'b1;
          stop_d = READOUT ? stop_of(word_d.change[p].offset, word_d.change[p].length, out_word_i) :
              change_stop[p];
          // a window start counts its length in words
          if (READOUT) begin
            start_spans = word_d.change[p].length > PULSE_LEN_W'(1);
          end else begin
            start_spans = (PULSE_LEN_W + 1)'(word_d.change[p].offset) +
                (PULSE_LEN_W + 1)'(word_d.change[p].length) > (PULSE_LEN_W + 1)'(DAC_SAMPLES);
          end
        end
      end
      word_d.cut = load_cut_i;
      word_d.active = start_seen || (busy_q[c] && !time_before(busy_until_q, out_word_i));

      // the pulse goes on past this word, judged without the full-width end
      later = start_seen ? start_spans : word_d.active && (word_of(busy_until_q) != out_word_i);
      for (int unsigned i = 0; i < DEPTH; i++) begin
        for (int unsigned p = 0; p < CHANGES; p++) begin
          if (BUF_INDEX_W'(i) != out_index_i &&
              ((write_enable[i][p] && write_change[i][p].start) ||
               (pending_valid_q[c][i][p] && pending_q[i][p].start))) begin
            later = 1'b1;
          end
        end
      end
    end

    assign channel_later[c] = later;

    // buffer and word register clocks. the word gate opens in reset because a simulation that
    // starts in reset gives the asynchronous clear no edge.
    for (genvar k = 0; k < PAIR; k++) begin : g_commit
      assign commit_here[k] = commit_valid_i[k] && commit_write_i[k][c];
    end

    assign pending_clk_en[c] = commit_here != '0;
    assign word_clk_en[c] = !rst_n || host_seq_abort_i || load_cut_i || pending_clk_en[c] ||
        busy_q[c] || (pending_valid_q[c] != '0) || word_q.active || word_q.cut;

    tmg_clk_gate u_gate_pending (
        .clk    (clk),
        .en     (pending_clk_en[c]),
        .test_en(1'b0),
        .gclk   (pending_clk)
    );

    tmg_clk_gate u_gate_word (
        .clk    (clk),
        .en     (word_clk_en[c]),
        .test_en(1'b0),
        .gclk   (word_clk)
    );

    assign word_load[c] = word_d.active || word_d.cut || word_q.active || word_q.cut;

    always_ff @(posedge word_clk or negedge rst_n) begin
      if (!rst_n) begin
        word_q <= '0;
      end else if (host_seq_abort_i) begin
        word_q <= '0;
      end else if (word_load[c]) begin
        word_q <= word_d;
      end
    end

    assign frame_word_o[c] = word_q;
    assign pending_bank[c] = pending_q;
    assign busy_until_bank[c] = busy_until_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending_valid_q[c] <= '0;
        busy_q[c] <= 1'b0;
      end else if (host_seq_abort_i) begin
        pending_valid_q[c] <= '0;
        busy_q[c] <= 1'b0;
      end else begin
        // a load drops every change and pulse that the old count still had to send
        for (int unsigned i = 0; i < DEPTH; i++) begin
          for (int unsigned p = 0; p < CHANGES; p++) begin
            if (BUF_INDEX_W'(i) == out_index_i || lane_frame_tb_load_i) begin
              pending_valid_q[c][i][p] <= 1'b0;
            end else if (write_enable[i][p]) begin
              pending_valid_q[c][i][p] <= 1'b1;
            end
          end
        end
        if (lane_frame_tb_load_i) begin
          busy_q[c] <= 1'b0;
        end else if (start_seen) begin
          busy_q[c] <= 1'b1;
        end else if (busy_q[c] && !word_d.active) begin
          busy_q[c] <= 1'b0;
        end
      end
    end

    always_ff @(posedge pending_clk) begin
      for (int unsigned i = 0; i < DEPTH; i++) begin
        for (int unsigned p = 0; p < CHANGES; p++) begin
          if (write_enable[i][p] && BUF_INDEX_W'(i) != out_index_i) begin
            pending_q[i][p] <= write_change[i][p];
          end
        end
      end
    end

    always_ff @(posedge word_clk) begin
      if (start_seen) begin
        busy_until_q <= stop_d;
      end
    end
  end

endmodule
