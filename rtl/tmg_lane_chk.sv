module tmg_lane_chk
  import tmg_pkg::*;
#(
    localparam int unsigned ACTIVE_DEPTH = 8
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       host_seq_abort_i,
    input logic         [      TIME_W-1:0]            host_timebase_i,
    input logic         [      TIME_W-1:0]            lane_timebase_q,
    input tq_release_t  [  TQ_RELEASE-1:0]            tq_frame_release,
    input tq_free_t     [  TQ_RELEASE-1:0]            lane_sched_free_o,
    input fault_clear_t                               host_lane_fault_clear_i,
    input logic                                       frame_late,
    input logic                                       collision_at_port,
    input logic                                       late_q,
    input logic                                       collision_q,
    input logic                                       muted_q,
    input logic         [ACTIVE_DEPTH-1:0][SLOTS-1:0] active_q,
    input slot_word_t   [       SLOTS-1:0]            frame_word,
    input logic                                       dac_clk_en,
    input logic                                       dac_enable,
    input logic         [  DAC_WORD_W-1:0]            mix_pd_word_q,
    input logic                                       mix_pd_zero_q,
    input logic         [  DAC_WORD_W-1:0]            lane_dac_data_o
);

  localparam int unsigned PORT_STAGE = ACTIVE_DEPTH - 1;
  localparam int unsigned TIME_AHEAD = PD_LATENCY * DAC_SAMPLES;

  // nco data registers, the running state and five stages a sample
  localparam int unsigned NCO_TABLE_W = NCO_W - 1;
  localparam int unsigned NCO_FINE_W = 16;
  localparam int unsigned NCO_ANGLE_W = 2 + 9 + NCO_FINE_W;
  localparam int unsigned NCO_CORRECTION_W = NCO_W - 8;
  localparam int unsigned NCO_SAMPLE_W = NCO_ANGLE_W + 3 * 2 + 4 * NCO_TABLE_W + NCO_FINE_W +
      2 * NCO_CORRECTION_W + 2 + 2 * (NCO_W + 1) + 2 * NCO_W;
  localparam int unsigned NCO_BANK_W = PHASE_W + FREQ_W + DAC_SAMPLES * NCO_SAMPLE_W;

  // mixer data registers
  localparam int unsigned MIX_TERM_W = SAMPLE_W + NCO_W + 1;
  localparam int unsigned MIX_BANK_W = SLOTS * DAC_SAMPLES * MIX_TERM_W + DAC_WORD_W;

  // own time runs the predistorter's lead ahead of timebase_o, loads included
  a_lane_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_timebase_q == host_timebase_i + TIME_W'(TIME_AHEAD));

  // one credit back for every released entry that the abort did not clear
  for (genvar k = 0; k < TQ_RELEASE; k++) begin : g_free
    assert property (@(posedge clk) disable iff (!rst_n) lane_sched_free_o[k].valid == $past(
        tq_frame_release[k].valid && !host_seq_abort_i
    ) && (!lane_sched_free_o[k].valid || lane_sched_free_o[k].thread == $past(
        tq_frame_release[k].entry.thread
    )));
  end

  // sticky faults, set by the frame unit and cleared by the host
  assert property (@(posedge clk) disable iff (!rst_n) frame_late |=> late_q);

  assert property (@(posedge clk) disable iff (!rst_n) collision_at_port |=> collision_q);

  assert property (@(posedge clk) disable iff (!rst_n)
      late_q && !host_lane_fault_clear_i.late |=> late_q);

  assert property (@(posedge clk) disable iff (!rst_n)
      collision_q && !host_lane_fault_clear_i.collision |=> collision_q);

  // muted while a fault is set, and a muted or disabled word zero at the mixer and at the port
  assert property (@(posedge clk) disable iff (!rst_n) late_q || collision_q |-> muted_q);

  a_muted_zero :
  assert property (@(posedge clk) disable iff (!rst_n) muted_q |-> mix_pd_zero_q);

  a_zero_word :
  assert property (@(posedge clk) disable iff (!rst_n) mix_pd_zero_q |-> mix_pd_word_q == '0);

  a_zero_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      mix_pd_zero_q |-> ##(PD_LATENCY) lane_dac_data_o == '0);

  // unmute only on a word in which both slots are idle
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $fell(
      muted_q
  ) |-> active_q[PORT_STAGE] == '0);

  cover property (@(posedge clk) disable iff (!rst_n) $fell(muted_q));

  // the word cut by a timebase load reaches the predistorter as zero
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_word[0].cut |-> ##(ACTIVE_DEPTH) mix_pd_word_q == '0);

  // mixer word register gate
  tmg_gate_chk #(
      .WIDTH(DAC_WORD_W)
  ) u_dac_gate_chk (
      .clk         (clk),
      .rst_n       (rst_n),
      .gate_en_i   (dac_clk_en),
      .bank_write_i(host_seq_abort_i || dac_enable),
      .bank_i      (mix_pd_word_q)
  );

  // cleared from the second cycle of a reset, also when the reset gave no falling edge
  a_dac_reset_clear :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> lane_dac_data_o == '0);

  a_mix_reset_clear :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> mix_pd_word_q == '0);

  // nco gates
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_nco_gate
    logic nco_write;
    logic [NCO_BANK_W-1:0] nco_bank;

    assign nco_write = frame_word[slot].active || tmg_lane.g_nco[slot].u_nco.active_q1 ||
        tmg_lane.g_nco[slot].u_nco.active_q2 || tmg_lane.g_nco[slot].u_nco.active_q3 ||
        tmg_lane.g_nco[slot].u_nco.active_q4;

    assign nco_bank = {
      tmg_lane.g_nco[slot].u_nco.nco_run_state_q,
      tmg_lane.g_nco[slot].u_nco.nco_angle_q1,
      tmg_lane.g_nco[slot].u_nco.nco_quadrant_q2,
      tmg_lane.g_nco[slot].u_nco.nco_table_sin_q2,
      tmg_lane.g_nco[slot].u_nco.nco_table_cos_q2,
      tmg_lane.g_nco[slot].u_nco.nco_fine_q2,
      tmg_lane.g_nco[slot].u_nco.nco_quadrant_q3,
      tmg_lane.g_nco[slot].u_nco.nco_table_sin_q3,
      tmg_lane.g_nco[slot].u_nco.nco_table_cos_q3,
      tmg_lane.g_nco[slot].u_nco.nco_sin_correction_q3,
      tmg_lane.g_nco[slot].u_nco.nco_cos_correction_q3,
      tmg_lane.g_nco[slot].u_nco.nco_sin_round_q3,
      tmg_lane.g_nco[slot].u_nco.nco_cos_round_q3,
      tmg_lane.g_nco[slot].u_nco.nco_quadrant_q4,
      tmg_lane.g_nco[slot].u_nco.nco_sin_raw_q4,
      tmg_lane.g_nco[slot].u_nco.nco_cos_raw_q4,
      tmg_lane.g_nco[slot].u_nco.nco_cos_o,
      tmg_lane.g_nco[slot].u_nco.nco_sin_o
    };

    tmg_gate_chk #(
        .WIDTH(NCO_BANK_W)
    ) u_gate_chk (
        .clk         (clk),
        .rst_n       (rst_n),
        .gate_en_i   (tmg_lane.g_nco[slot].nco_clk_en),
        .bank_write_i(nco_write),
        .bank_i      (nco_bank)
    );
  end

  // mixer gate
  logic mix_write;

  assign mix_write = (tmg_lane.u_mix.env_mix_valid_i != '0) ||
      (tmg_lane.u_mix.mix_valid_q1 != '0) || tmg_lane.u_mix.mix_busy_q2;

  tmg_gate_chk #(
      .WIDTH(MIX_BANK_W)
  ) u_mix_gate_chk (
      .clk         (clk),
      .rst_n       (rst_n),
      .gate_en_i   (tmg_lane.u_mix.mix_clk_en),
      .bank_write_i(mix_write),
      .bank_i      ({tmg_lane.u_mix.mix_term_q1, tmg_lane.u_mix.mix_lane_data_o})
  );

endmodule

bind tmg_lane tmg_lane_chk u_tmg_lane_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .host_seq_abort_i       (host_seq_abort_i),
    .host_timebase_i        (host_timebase_i),
    .lane_timebase_q        (lane_timebase_q),
    .tq_frame_release       (tq_frame_release),
    .lane_sched_free_o      (lane_sched_free_o),
    .host_lane_fault_clear_i(host_lane_fault_clear_i),
    .frame_late             (frame_late),
    .collision_at_port      (collision_at_port),
    .late_q                 (late_q),
    .collision_q            (collision_q),
    .muted_q                (muted_q),
    .active_q               (active_q),
    .frame_word             (frame_word),
    .dac_clk_en             (dac_clk_en),
    .dac_enable             (dac_enable),
    .mix_pd_word_q          (mix_pd_word_q),
    .mix_pd_zero_q          (mix_pd_zero_q),
    .lane_dac_data_o        (lane_dac_data_o)
);
