module tmg_lane
  import tmg_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          host_seq_abort_i,
    input  logic         [    TIME_W-1:0]                 host_timebase_i,
    input  logic                                          sync_i,
    input  logic                                          host_tb_armed_i,
    input  logic                                          host_tb_load_now_i,
    input  logic         [    TIME_W-1:0]                 host_tb_value_i,
    input  logic                                          exec_lane_insert_i,
    input  tq_entry_t                                     exec_tq_entry_i,
    output tq_free_t     [TQ_RELEASE-1:0]                 lane_sched_free_o,
    input  logic                                          host_lane_enable_i,
    input  logic                                          host_lane_bank_sel_i,
    input  fault_clear_t                                  host_lane_fault_clear_i,
    input  mem_req_t                                      host_lane_mem_i,
    output mem_rsp_t                                      lane_host_mem_o,
    output lane_status_t                                  lane_host_status_o,
    input  pd_set_t                                       host_pd_set_i,
    input  logic                                          host_pd_commit_i,
    output logic                                          lane_host_clip_o,
    output logic         [DAC_WORD_W-1:0]                 lane_xt_word_o,
    output pd_select_t   [PD_SOURCES-1:0]                 lane_xt_select_o,
    output pd_select_t   [PD_SOURCES-1:0]                 lane_xt_source_o,
    input  logic         [PD_SOURCES-1:0][DAC_WORD_W-1:0] xt_lane_word_i,
    input  logic         [PD_SOURCES-1:0]                 xt_lane_nonzero_i,
    input  logic         [PD_SOURCES-1:0]                 xt_lane_source_nonzero_i,
    input  logic         [PD_SOURCES-1:0][  SAMPLE_W-1:0] xt_lane_precursor_i,
    output logic         [DAC_WORD_W-1:0]                 lane_dac_data_o
);

  // cycles from frame_word_o to the mixer word register, by path
  localparam int unsigned WORD_LAT = ENV_LAT + MIX_LAT;
  localparam int unsigned ACTIVE_DEPTH = WORD_LAT + 1;

  // the lane runs its own time this many samples ahead of timebase_o, so its words reach the
  // port through the predistorter on time while the queue and frame unit keep their leads
  localparam int unsigned TIME_AHEAD = PD_LATENCY * DAC_SAMPLES;

  logic tb_load;
  logic [TIME_W-1:0] lane_timebase_q;
  tq_release_t [TQ_RELEASE-1:0] tq_frame_release;
  slot_word_t [SLOTS-1:0] frame_word;
  env_prefetch_t [SLOTS-1:0] frame_env_prefetch;
  // readout outputs of the frame unit are zero on an output lane
  /* verilator lint_off UNUSEDSIGNAL */
  acq_window_t frame_ro_window;
  ro_drop_t frame_ro_drop;
  /* verilator lint_on UNUSEDSIGNAL */
  logic frame_late;
  logic frame_collision;
  logic [SLOTS-1:0][DAC_SAMPLES-1:0][NCO_W-1:0] nco_cos;
  logic [SLOTS-1:0][DAC_SAMPLES-1:0][NCO_W-1:0] nco_sin;
  logic [SLOTS-1:0][DAC_SAMPLES-1:0][SAMPLE_W-1:0] env_mix_i;
  logic [SLOTS-1:0][DAC_SAMPLES-1:0][SAMPLE_W-1:0] env_mix_q;
  logic [SLOTS-1:0][DAC_SAMPLES-1:0] env_mix_valid;
  logic env_bank_active;
  logic [DAC_WORD_W-1:0] mix_lane_data;

  // slot activity of each word on its way to the port, index 0 one cycle after frame_word
  logic [ACTIVE_DEPTH-1:0][SLOTS-1:0] active_q;
  logic active_shift;
  logic [SLOTS-1:0] active_port_next;
  logic [SLOTS-1:0] active_port;

  // a collision comes with the command of its word and mutes from that word on
  logic [WORD_LAT-1:0] collision_delay_q;
  logic collision_at_port;

  logic late_q;
  logic collision_q;
  logic late_d;
  logic collision_d;
  logic muted_q;
  logic muted_d;
  logic dac_enable;
  logic [DAC_WORD_W-1:0] dac_d;
  logic dac_clk_en;
  logic dac_clk;
  logic mix_pd_zero_d;
  logic mix_pd_zero_q;
  logic [DAC_WORD_W-1:0] mix_pd_word_q;

  // timebase load strobe, formed here from sync_i and the host's arm and load registers as the
  // host forms its own, so that no path runs from sync_i through the host into this block
  assign tb_load = host_tb_load_now_i || (host_tb_armed_i && sync_i);

  // own time, a step ahead of the timebase plus the predistorter's lead. the host adds that
  // lead to the load value.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_timebase_q <= TIME_W'(TIME_AHEAD);
    end else if (tb_load) begin
      lane_timebase_q <= host_tb_value_i;
    end else begin
      lane_timebase_q <= host_timebase_i + TIME_W'(DAC_SAMPLES + TIME_AHEAD);
    end
  end

  tmg_tq u_tq (
      .clk               (clk),
      .rst_n             (rst_n),
      .host_seq_abort_i  (host_seq_abort_i),
      .lane_tq_timebase_i(lane_timebase_q),
      .lane_tq_tb_load_i (tb_load),
      .lane_tq_tb_value_i(host_tb_value_i),
      .lane_tq_insert_i  (exec_lane_insert_i),
      .lane_tq_entry_i   (exec_tq_entry_i),
      .tq_frame_release_o(tq_frame_release)
  );

  // credits return a cycle after release. an entry on the release port in the abort cycle
  // returns none, because the abort has already cleared the scheduler's count of it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_sched_free_o <= '0;
    end else begin
      for (int unsigned k = 0; k < TQ_RELEASE; k++) begin
        if (tq_frame_release[k].valid || lane_sched_free_o[k].valid) begin
          lane_sched_free_o[k].valid  <= tq_frame_release[k].valid && !host_seq_abort_i;
          lane_sched_free_o[k].thread <= tq_frame_release[k].entry.thread;
        end
      end
    end
  end

  tmg_frame #(
      .READOUT(1'b0)
  ) u_frame (
      .clk                  (clk),
      .rst_n                (rst_n),
      .host_seq_abort_i     (host_seq_abort_i),
      .lane_frame_timebase_i(lane_timebase_q),
      .lane_frame_tb_load_i (tb_load),
      .lane_frame_tb_value_i(host_tb_value_i),
      .tq_frame_release_i   (tq_frame_release),
      .frame_word_o         (frame_word),
      .frame_env_prefetch_o (frame_env_prefetch),
      .frame_ro_window_o    (frame_ro_window),
      .frame_ro_drop_o      (frame_ro_drop),
      .frame_late_o         (frame_late),
      .frame_collision_o    (frame_collision)
  );

  // nco data clocks, from an active word of the slot through the stages after it
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_nco
    logic nco_clk_en;
    logic nco_clk;

    always_comb begin
      nco_clk_en = frame_word[slot].active;
      for (int unsigned stage = 0; stage < NCO_LAT - 1; stage++) begin
        nco_clk_en = nco_clk_en || active_q[stage][slot];
      end
    end

    tmg_clk_gate u_gate_nco (
        .clk    (clk),
        .en     (nco_clk_en),
        .test_en(1'b0),
        .gclk   (nco_clk)
    );

    tmg_nco #(
        .PHASES(DAC_SAMPLES),
        .STRIDE(1)
    ) u_nco (
        .clk             (clk),
        .data_clk        (nco_clk),
        .rst_n           (rst_n),
        .host_seq_abort_i(host_seq_abort_i),
        .frame_nco_word_i(frame_word[slot]),
        .nco_cos_o       (nco_cos[slot]),
        .nco_sin_o       (nco_sin[slot])
    );
  end

  tmg_env u_env (
      .clk                 (clk),
      .rst_n               (rst_n),
      .host_seq_abort_i    (host_seq_abort_i),
      .frame_env_word_i    (frame_word),
      .frame_env_prefetch_i(frame_env_prefetch),
      .host_lane_bank_sel_i(host_lane_bank_sel_i),
      .host_lane_mem_i     (host_lane_mem_i),
      .lane_host_mem_o     (lane_host_mem_o),
      .env_mix_i_o         (env_mix_i),
      .env_mix_q_o         (env_mix_q),
      .env_mix_valid_o     (env_mix_valid),
      .env_bank_active_o   (env_bank_active)
  );

  // activity pipeline, moving only while some word in it is active
  always_comb begin
    active_shift = 1'b0;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      active_shift = active_shift || frame_word[slot].active;
    end
    active_shift = active_shift || (active_q != '0);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= '0;
    end else if (host_seq_abort_i) begin
      active_q <= '0;
    end else if (active_shift) begin
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        active_q[0][slot] <= frame_word[slot].active;
      end
      for (int unsigned stage = 1; stage < ACTIVE_DEPTH; stage++) begin
        active_q[stage] <= active_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      collision_delay_q <= '0;
    end else if (host_seq_abort_i) begin
      collision_delay_q <= '0;
    end else if (frame_collision || collision_delay_q != '0) begin
      collision_delay_q <= {collision_delay_q[WORD_LAT-2:0], frame_collision};
    end
  end

  assign collision_at_port = collision_delay_q[WORD_LAT-1];

  tmg_mix u_mix (
      .clk            (clk),
      .rst_n          (rst_n),
      .env_mix_i_i    (env_mix_i),
      .env_mix_q_i    (env_mix_q),
      .env_mix_valid_i(env_mix_valid),
      .nco_mix_cos_i  (nco_cos),
      .nco_mix_sin_i  (nco_sin),
      .mix_lane_data_o(mix_lane_data)
  );

  // faults, mute and the mixer word register
  assign active_port_next = active_q[WORD_LAT-1];
  assign active_port = active_q[WORD_LAT];

  always_comb begin
    late_d = (late_q && !host_lane_fault_clear_i.late) || frame_late;
    collision_d = (collision_q && !host_lane_fault_clear_i.collision) || collision_at_port;
    muted_d = late_d || collision_d || (muted_q && (active_port_next != '0));
    mix_pd_zero_d = muted_d || !host_lane_enable_i;
    dac_d = mix_pd_zero_d ? '0 : mix_lane_data;
    dac_enable = (active_port_next != '0) || (active_port != '0);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_q <= 1'b0;
      collision_q <= 1'b0;
      muted_q <= 1'b0;
      mix_pd_zero_q <= 1'b1;
    end else begin
      late_q <= late_d;
      collision_q <= collision_d;
      muted_q <= muted_d;
      mix_pd_zero_q <= mix_pd_zero_d;
    end
  end

  // mixer word clock. reset opens the gate because a simulation that starts in reset gives the
  // asynchronous clear no edge, and the clock must clear the register instead.
  assign dac_clk_en = !rst_n || host_seq_abort_i || dac_enable;

  tmg_clk_gate u_gate_dac (
      .clk    (clk),
      .en     (dac_clk_en),
      .test_en(1'b0),
      .gclk   (dac_clk)
  );

  always_ff @(posedge dac_clk or negedge rst_n) begin
    if (!rst_n) begin
      mix_pd_word_q <= '0;
    end else if (host_seq_abort_i) begin
      mix_pd_word_q <= '0;
    end else if (dac_enable) begin
      mix_pd_word_q <= dac_d;
    end
  end

  assign lane_xt_word_o = mix_pd_word_q;

  // the lane has no parameters, so the predistorter is told no lane number
  tmg_pd #(
      .N_OUT(MAX_OUT_LANES),
      .LANE (MAX_OUT_LANES)
  ) u_pd (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .host_seq_abort_i      (host_seq_abort_i),
      .mix_pd_word_i         (mix_pd_word_q),
      .mix_pd_zero_i         (mix_pd_zero_q),
      .host_pd_set_i         (host_pd_set_i),
      .host_pd_commit_i      (host_pd_commit_i),
      .pd_xt_select_o        (lane_xt_select_o),
      .pd_xt_source_o        (lane_xt_source_o),
      .xt_pd_word_i          (xt_lane_word_i),
      .xt_pd_nonzero_i       (xt_lane_nonzero_i),
      .xt_pd_source_nonzero_i(xt_lane_source_nonzero_i),
      .xt_pd_precursor_i     (xt_lane_precursor_i),
      .pd_dac_data_o         (lane_dac_data_o),
      .pd_clip_o             (lane_host_clip_o)
  );

  assign lane_host_status_o = '{
          late: late_q,
          collision: collision_q,
          muted: muted_q,
          bank_active: env_bank_active
      };

endmodule
