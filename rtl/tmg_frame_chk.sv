module tmg_frame_chk
  import tmg_pkg::*;
#(
    parameter bit READOUT = 1'b0,
    parameter int unsigned FRONT_W = 1,
    localparam int unsigned TONE_WORDS = (ADC_SAMPLES + 2) / 2,
    localparam int unsigned WORDS = READOUT ? TONES * TONE_WORDS : SLOTS,
    localparam int unsigned NUM_FRAMES = READOUT ? TONES : FRAMES
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        host_seq_abort_i,
    input logic                                        lane_frame_tb_load_i,
    input tq_release_t   [TQ_RELEASE-1:0]              tq_frame_release_i,
    input slot_word_t    [     WORDS-1:0]              frame_word_o,
    input env_prefetch_t [     SLOTS-1:0]              frame_env_prefetch_o,
    // the readout variant checks the window notice alone, the output variant that both stay zero
    /* verilator lint_off UNUSEDSIGNAL */
    input acq_window_t                                 frame_ro_window_o,
    input ro_drop_t                                    frame_ro_drop_o,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                        frame_late_o,
    input logic                                        frame_collision_o,
    input logic                                        cut_late,
    input logic          [    TIME_W-1:0]              out_word,
    input logic          [TQ_RELEASE-1:0]              commit_valid,
    input logic          [TQ_RELEASE-1:0]              commit_writes,
    input logic          [TQ_RELEASE-1:0][ TIME_W-1:0] alloc_time,
    input logic          [TQ_RELEASE-1:0]              mul_valid,
    input logic          [TQ_RELEASE-1:0][ FREQ_W-1:0] mul_a,
    input logic          [TQ_RELEASE-1:0][PHASE_W-1:0] mul_b,
    input logic          [TQ_RELEASE-1:0][PHASE_W-1:0] mul_product,
    input logic                                        front_clk_en,
    input logic          [TQ_RELEASE-1:0]              front_valid_d,
    input logic          [TQ_RELEASE-1:0]              front_mul_valid_d,
    input logic          [NUM_FRAMES-1:0][ FREQ_W-1:0] frame_freq_q,
    input logic          [NUM_FRAMES-1:0][PHASE_W-1:0] frame_tref_q,
    input logic          [   FRONT_W-1:0]              front_bank
);

  localparam int unsigned PAIR = TQ_RELEASE;
  localparam int unsigned MUL_LAT = 2;
  localparam int unsigned COMMIT_LAT = 3;
  localparam logic [TIME_W-1:0] COMMIT_SPAN = TIME_W'((RELEASE_SLACK) * DAC_SAMPLES);

  logic late_in;

  always_comb begin
    late_in = 1'b0;
    for (int unsigned k = 0; k < PAIR; k++) begin
      late_in = late_in || (tq_frame_release_i[k].valid && tq_frame_release_i[k].late);
    end
  end

  // one late pulse a cycle after each cycle with a late entry, and one for a cut by a load
  assert property (@(posedge clk) disable iff (!rst_n) !host_seq_abort_i |=> frame_late_o == ($past(
      late_in
  ) || cut_late));

  // a cut raises late in cycle L + 8, with the load strobe in L - 1
  assert property (@(posedge clk) disable iff (!rst_n) cut_late |-> $past(
      lane_frame_tb_load_i, LANE_CMD_LEAD + 1
  ));

  // changes only in active words, on an output lane in offset order
  for (genvar c = 0; c < WORDS; c++) begin : g_channel
    for (genvar p = 0; p < 2; p++) begin : g_change
      assert property (@(posedge clk) disable iff (!rst_n)
          frame_word_o[c].change[p].valid |-> frame_word_o[c].active);
    end

    if (!READOUT) begin : g_order
      assert property (@(posedge clk) disable iff (!rst_n)
          frame_word_o[c].change[1].valid
          |-> frame_word_o[c].change[0].valid &&
              frame_word_o[c].change[0].offset <= frame_word_o[c].change[1].offset);
    end

    assert property (@(posedge clk) disable iff (!rst_n)
        host_seq_abort_i |=> !frame_word_o[c].active);

    // the first word after a load is empty and marked cut, and only that word is
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_frame_tb_load_i ##1 !host_seq_abort_i
        |=> frame_word_o[c].cut && !frame_word_o[c].active && frame_word_o[c].change == '0);

    assert property (@(posedge clk) disable iff (!rst_n) frame_word_o[c].cut |-> $past(
        lane_frame_tb_load_i, 2
    ));
  end

  // a change is committed no later than the cycle its word is read out
  for (genvar k = 0; k < PAIR; k++) begin : g_commit
    assert property (@(posedge clk) disable iff (!rst_n)
        commit_valid[k] && commit_writes[k]
        |-> !time_before(
        word_of($past(alloc_time[k], COMMIT_LAT)), out_word
    ) && !time_before(
        out_word + COMMIT_SPAN, word_of($past(alloc_time[k], COMMIT_LAT))
    ));

    // closed-form product, low bits of the full product
    assert property (@(posedge clk) disable iff (!rst_n)
        mul_valid[k] |-> ##MUL_LAT mul_product[k] == PHASE_W'($past(
        mul_a[k], MUL_LAT
    ) * $past(
        mul_b[k], MUL_LAT
    )));
  end

  if (READOUT) begin : g_readout
    // every tone of a new window starts in the notice's word with a change at offset 0, a
    // start or an operation at the window's first sample, and no other tone is active then
    for (genvar j = 0; j < TONES; j++) begin : g_tone
      assert property (@(posedge clk) disable iff (!rst_n)
          frame_ro_window_o.valid
          |-> frame_word_o[j*TONE_WORDS].active == frame_ro_window_o.tones[j] &&
              (!frame_ro_window_o.tones[j] || frame_word_o[j*TONE_WORDS].change[0].valid));

      // a tone's changes by class, each at the first sample offset of its class, and only a
      // change at offset 0 marks a start
      for (genvar m = 0; m < TONE_WORDS; m++) begin : g_word
        for (genvar p = 0; p < 2; p++) begin : g_change
          localparam int unsigned CLASS = 2 * m + p;
          if (CLASS > ADC_SAMPLES) begin : g_none
            assert property (@(posedge clk) disable iff (!rst_n)
                !frame_word_o[j*TONE_WORDS+m].change[p].valid);
          end else begin : g_class
            assert property (@(posedge clk) disable iff (!rst_n)
                frame_word_o[j*TONE_WORDS+m].change[p].valid
                |-> frame_word_o[j*TONE_WORDS+m].change[p].offset ==
                    ((CLASS == ADC_SAMPLES) ? OFFSET_W'(DAC_SAMPLES - 1) : OFFSET_W'(2 * CLASS)) &&
                    (CLASS == 0 || !frame_word_o[j*TONE_WORDS+m].change[p].start));
          end
        end
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n) frame_env_prefetch_o == '0);

    assert property (@(posedge clk) disable iff (!rst_n)
        lane_frame_tb_load_i ##1 !host_seq_abort_i |=> !frame_ro_window_o.valid);
  end else begin : g_output
    for (genvar s = 0; s < SLOTS; s++) begin : g_slot
      assert property (@(posedge clk) disable iff (!rst_n)
          frame_env_prefetch_o[s].valid |-> frame_env_prefetch_o[s].slot == 1'(s));

      // a start is announced to the envelope fetch two cycles before its word is sent
      assert property (@(posedge clk) disable iff (!rst_n)
          frame_word_o[s].change[0].valid && frame_word_o[s].change[0].start && !$past(
          host_seq_abort_i, 2
      ) && $past(
          rst_n, 2
      ) |-> $past(
          frame_env_prefetch_o[s].valid, 2
      ) && $past(
          frame_env_prefetch_o[s].env_row, 2
      ) == frame_word_o[s].change[0].env_row);
    end

    assert property (@(posedge clk) disable iff (!rst_n)
        frame_ro_window_o == '0 && frame_ro_drop_o == '0);
  end

  // frame state, front registers and product operands
  tmg_gate_chk #(
      .WIDTH($bits(frame_freq_q) + $bits(frame_tref_q) + FRONT_W)
  ) u_front_gate_chk (
      .clk         (clk),
      .rst_n       (rst_n),
      .gate_en_i   (front_clk_en),
      .bank_write_i(host_seq_abort_i || (front_valid_d != '0) || (front_mul_valid_d != '0)),
      .bank_i      ({frame_freq_q, frame_tref_q, front_bank})
  );

  // the frame state clears behind its gate, as the phase state does
  a_front_reset_clear :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> frame_freq_q == '0 && frame_tref_q == '0);

  // collision is a single-cycle pulse per cycle of allocation
  cover property (@(posedge clk) disable iff (!rst_n) frame_collision_o);

  if (!READOUT) begin : g_corner
    logic [SLOTS-1:0] straddle;
    logic [SLOTS-1:0] retune;

    // a start at offset 7 runs on into the next word when it is longer than one sample
    always_comb begin
      for (int unsigned s = 0; s < SLOTS; s++) begin
        straddle[s] = 1'b0;
        retune[s]   = 1'b0;
        for (int unsigned c = 0; c < 2; c++) begin
          straddle[s] = straddle[s] || (frame_word_o[s].change[c].valid &&
              frame_word_o[s].change[c].start && frame_word_o[s].change[c].offset == '1 &&
              frame_word_o[s].change[c].length > PULSE_LEN_W'(1));
          retune[s] = retune[s] || (frame_word_o[s].change[c].valid &&
              !frame_word_o[s].change[c].start);
        end
      end
    end

    c_offset7_straddle :
    cover property (@(posedge clk) disable iff (!rst_n) |straddle);

    // a frequency, phase or vz change that reaches a pulse already playing
    c_retune_mid_pulse :
    cover property (@(posedge clk) disable iff (!rst_n) |retune);
  end

endmodule

bind tmg_frame tmg_frame_chk #(
    .READOUT(READOUT),
    .FRONT_W($bits(front_q1) + $bits(front_mul_a_q1) + $bits(front_mul_b_q1))
) u_tmg_frame_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .host_seq_abort_i    (host_seq_abort_i),
    .lane_frame_tb_load_i(lane_frame_tb_load_i),
    .tq_frame_release_i  (tq_frame_release_i),
    .frame_word_o        (frame_word_o),
    .frame_env_prefetch_o(frame_env_prefetch_o),
    .frame_ro_window_o   (frame_ro_window_o),
    .frame_ro_drop_o     (frame_ro_drop_o),
    .frame_late_o        (frame_late_o),
    .frame_collision_o   (frame_collision_o),
    .cut_late            (cut_late_q[CUT_LATE_DELAY-1]),
    .out_word            (out_word),
    .commit_valid        (commit_valid_q4),
    .commit_writes       ({|commit_write_q4[1], |commit_write_q4[0]}),
    .alloc_time          ({front_q1[1].time_stamp, front_q1[0].time_stamp}),
    .mul_valid           (front_mul_valid_q1),
    .mul_a               (front_mul_a_q1),
    .mul_b               (front_mul_b_q1),
    .mul_product         (mul_product_q3),
    .front_clk_en        (front_clk_en),
    .front_valid_d       (front_valid_d),
    .front_mul_valid_d   (front_mul_valid_d),
    .frame_freq_q        (frame_freq_q),
    .frame_tref_q        (frame_tref_q),
    .front_bank          ({front_q1, front_mul_a_q1, front_mul_b_q1})
);

// partials and product of every closed-form multiplier, tone multipliers included
bind tmg_frame_mul tmg_gate_chk #(
    .WIDTH($bits(partial_q1) + $bits(product_q2))
) u_data_gate_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .gate_en_i   (data_clk_en),
    .bank_write_i(frame_mul_valid_i || valid_q1),
    .bank_i      ({partial_q1, product_q2})
);
