module tmg_env_chk
  import tmg_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic host_seq_abort_i,

    input slot_word_t    [SLOTS-1:0] frame_env_word_i,
    input env_prefetch_t [SLOTS-1:0] frame_env_prefetch_i,

    input logic     host_lane_bank_sel_i,
    // only the handshake of the host port is checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input mem_req_t host_lane_mem_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input mem_rsp_t lane_host_mem_o,

    input logic [SLOTS-1:0][DAC_SAMPLES-1:0] env_mix_valid_o,
    input logic                              env_bank_active_o,

    input logic             turn_q,
    input logic [SLOTS-1:0] slot_read,
    input logic [SLOTS-1:0] slot_announced,
    input logic             host_access,
    input logic             host_bank,
    input logic             host_read_answer,
    input logic             bank_active_q
);

  // slot data registers, then the interpolation stages a sample
  localparam int unsigned PAIR_W = 2 * ENV_ROW_BITS;
  localparam int unsigned POINT_INDEX_W = $clog2(4 * ENV_POINTS_PER_ROW);
  localparam int unsigned SPAN_W = 5;
  localparam int unsigned RING_INDEX_W = 2;
  localparam int unsigned SLOT_DATA_W = INTERP_WEIGHT_W + AMP_W + DAC_SAMPLES * SPAN_W +
      DAC_SAMPLES * (1 + 2 * POINT_INDEX_W + INTERP_W) + 2 * RING_INDEX_W + 2 * INTERP_WEIGHT_W +
      2 * AMP_W + 4 * PAIR_W + DAC_SAMPLES * (1 + 4 * SAMPLE_W + 2 + INTERP_WEIGHT_W) + 2 * AMP_W;
  localparam int unsigned INTERP_STAGE_W = 2 * SAMPLE_W + AMP_W + 2 * (2 * SAMPLE_W - 15);
  localparam int unsigned ENV_DATA_W = SLOT_DATA_W + DAC_SAMPLES * INTERP_STAGE_W + 2 * DAC_WORD_W;

  // slot control registers and the valid bits of the slot and the interpolator
  localparam int unsigned FETCH_W = PULSE_LEN_W + 2;
  localparam int unsigned ENV_CTRL_W = 1 + PULSE_LEN_W + POINT_INDEX_W + INTERP_W + 1 +
      2 * RING_INDEX_W + ENV_ROW_W + 3 * FETCH_W + 2 + ENV_ROW_W + 2 + RING_INDEX_W + ENV_LAT +
      DAC_SAMPLES + 1 + 4 * DAC_SAMPLES;

  default clocking cb @(posedge clk);
  endclocking

  // the asynchronous reset only gates the checks here
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // host port, answered from registers in the second cycle after the request
  a_host_answered :
  assert property (host_lane_mem_i.valid |-> ##2 lane_host_mem_o.ready);
  a_host_asked :
  assert property (lane_host_mem_o.ready |-> $past(host_lane_mem_i.valid, 2));
  a_host_error_with_ready :
  assert property (lane_host_mem_o.error |-> lane_host_mem_o.ready);
  a_host_not_active :
  assert property (host_access |-> host_bank != bank_active_q);
  a_host_not_requested :
  assert property (host_access |-> host_bank != host_lane_bank_sel_i);

  // read data changes only in the cycle after an accepted read, and reads zero from reset
  a_host_rdata_held :
  assert property (!host_read_answer |=> $stable(lane_host_mem_o.rdata));
  a_host_read_answer :
  assert property (host_read_answer |=> lane_host_mem_o.ready && !lane_host_mem_o.error);
  a_host_rdata_reset :
  assert property ($rose(rst_n) |-> lane_host_mem_o.rdata == '0);

  // banks
  a_swap_idle :
  assert property (env_bank_active_o != $past(
      env_bank_active_o
  ) |-> $past(
      !frame_env_word_i[0].active && !frame_env_word_i[1].active && !(|slot_announced)
  ));

  // prefetch and starts, per slot
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    logic start;
    logic [OFFSET_W-1:0] start_offset;
    logic announced_q;
    logic [3:0] words_q;
    logic [OFFSET_W-1:0] last_offset_q;

    always_comb begin
      start = 1'b0;
      start_offset = frame_env_word_i[slot].change[0].offset;
      if (frame_env_word_i[slot].change[0].valid && frame_env_word_i[slot].change[0].start) begin
        start = 1'b1;
      end else if (frame_env_word_i[slot].change[1].valid &&
                   frame_env_word_i[slot].change[1].start) begin
        start = 1'b1;
        start_offset = frame_env_word_i[slot].change[1].offset;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        announced_q <= 1'b0;
        words_q <= '1;
        last_offset_q <= '0;
      end else if (host_seq_abort_i) begin
        announced_q <= 1'b0;
        words_q <= '1;
      end else begin
        if (frame_env_prefetch_i[slot].valid) begin
          announced_q <= 1'b1;
        end else if (start) begin
          announced_q <= 1'b0;
        end
        if (start) begin
          words_q <= 4'd1;
          last_offset_q <= start_offset;
        end else if (words_q != '1) begin
          words_q <= words_q + 1'b1;
        end
      end
    end

    a_prefetch_slot :
    assert property (frame_env_prefetch_i[slot].valid |->
        frame_env_prefetch_i[slot].slot == 1'(slot));
    a_prefetch_not_with_start :
    assert property (frame_env_prefetch_i[slot].valid |-> !start);
    // a bank swap may fall on the cut word, so it must neither play nor announce
    a_cut_idle :
    assert property (frame_env_word_i[slot].cut |->
        !frame_env_word_i[slot].active && !frame_env_prefetch_i[slot].valid);
    a_start_announced :
    assert property (start |-> announced_q);
    a_start_spacing :
    assert property (start |->
        (32'(words_q) * DAC_SAMPLES + 32'(start_offset) >= SLOT_SPACING + 32'(last_offset_q)));
    // the slot's data clock runs in active words, which must hold every start
    a_start_active :
    assert property (start |-> frame_env_word_i[slot].active);
    a_read_turn :
    assert property (slot_read[slot] |-> turn_q == 1'(slot));

    // own counters agree with the frame unit
    // the word held by the frame unit in the abort cycle is dropped. disable iff reads the
    // abort flop after the edge, so that word is left out of the antecedent instead.
    a_active_valid :
    assert property (disable iff (!rst_n || host_seq_abort_i)
        frame_env_word_i[slot].active && !host_seq_abort_i |-> ##ENV_LAT |env_mix_valid_o[slot]);
    a_valid_active :
    assert property (|env_mix_valid_o[slot] |-> $past(frame_env_word_i[slot].active, ENV_LAT));

    // data gate
    logic data_write;
    logic [DAC_SAMPLES-1:0][INTERP_STAGE_W-1:0] interp_stages;
    logic [ENV_DATA_W-1:0] data_bank;

    assign data_write = tmg_env.g_slot[slot].u_slot.start ||
        tmg_env.g_slot[slot].u_slot.s2_enable || tmg_env.g_slot[slot].u_slot.s2_start_q ||
        tmg_env.g_slot[slot].u_slot.stream_return ||
        (tmg_env.g_slot[slot].u_slot.env_slot_return_i &&
         tmg_env.g_slot[slot].u_slot.flight_next_q) ||
        (tmg_env.g_slot[slot].u_slot.s2_valid_q != '0) ||
        (tmg_env.g_slot[slot].u_interp.slot_interp_valid_i != '0) ||
        (tmg_env.g_slot[slot].u_interp.s3_valid_q != '0) ||
        (tmg_env.g_slot[slot].u_interp.s4_valid_q != '0);

    for (genvar j = 0; j < DAC_SAMPLES; j++) begin : g_sample
      assign interp_stages[j] = {
        tmg_env.g_slot[slot].u_interp.g_sample[j].s3_point_i_q,
        tmg_env.g_slot[slot].u_interp.g_sample[j].s3_point_q_q,
        tmg_env.g_slot[slot].u_interp.g_sample[j].s3_amp_q,
        tmg_env.g_slot[slot].u_interp.g_sample[j].s4_scaled_i_q,
        tmg_env.g_slot[slot].u_interp.g_sample[j].s4_scaled_q_q
      };
    end

    assign data_bank = {
      tmg_env.g_slot[slot].u_slot.recip_q,
      tmg_env.g_slot[slot].u_slot.amp_q,
      tmg_env.g_slot[slot].u_slot.multiples_q,
      tmg_env.g_slot[slot].u_slot.s2_new_q,
      tmg_env.g_slot[slot].u_slot.s2_point_q,
      tmg_env.g_slot[slot].u_slot.s2_neighbour_q,
      tmg_env.g_slot[slot].u_slot.s2_residue_q,
      tmg_env.g_slot[slot].u_slot.s2_entry_lo_q,
      tmg_env.g_slot[slot].u_slot.s2_entry_hi_q,
      tmg_env.g_slot[slot].u_slot.s2_recip_old_q,
      tmg_env.g_slot[slot].u_slot.s2_recip_new_q,
      tmg_env.g_slot[slot].u_slot.s2_amp_old_q,
      tmg_env.g_slot[slot].u_slot.s2_amp_new_q,
      tmg_env.g_slot[slot].u_slot.ring_q[0],
      tmg_env.g_slot[slot].u_slot.ring_q[1],
      tmg_env.g_slot[slot].u_slot.ring_q[2],
      tmg_env.g_slot[slot].u_slot.next_pair_q,
      tmg_env.g_slot[slot].u_slot.slot_interp_new_o,
      tmg_env.g_slot[slot].u_slot.slot_interp_base_i_o,
      tmg_env.g_slot[slot].u_slot.slot_interp_base_q_o,
      tmg_env.g_slot[slot].u_slot.slot_interp_diff_i_o,
      tmg_env.g_slot[slot].u_slot.slot_interp_diff_q_o,
      tmg_env.g_slot[slot].u_slot.slot_interp_weight_o,
      tmg_env.g_slot[slot].u_slot.slot_interp_amp_old_o,
      tmg_env.g_slot[slot].u_slot.slot_interp_amp_new_o,
      interp_stages,
      tmg_env.g_slot[slot].u_interp.interp_mix_i_o,
      tmg_env.g_slot[slot].u_interp.interp_mix_q_o
    };

    tmg_gate_chk #(
        .WIDTH(ENV_DATA_W)
    ) u_data_gate_chk (
        .clk         (clk),
        .rst_n       (rst_n),
        .gate_en_i   (tmg_env.g_slot[slot].env_clk_en),
        .bank_write_i(data_write),
        .bank_i      (data_bank)
    );
  end

  // slot control gates
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_ctrl_gate
    logic ctrl_write;
    logic [ENV_CTRL_W-1:0] ctrl_bank;

    assign ctrl_write = host_seq_abort_i || tmg_env.g_slot[slot].u_slot.start ||
        tmg_env.g_slot[slot].u_slot.busy_q || tmg_env.g_slot[slot].u_slot.cut ||
        tmg_env.g_slot[slot].u_slot.slot_env_read_o || frame_env_prefetch_i[slot].valid ||
        tmg_env.g_slot[slot].u_slot.read_next_wait ||
        (tmg_env.g_slot[slot].u_slot.env_slot_return_i &&
         tmg_env.g_slot[slot].u_slot.flight_next_q) ||
        tmg_env.g_slot[slot].u_slot.data_run || (tmg_env.g_slot[slot].u_slot.data_run_q != '0) ||
        (tmg_env.g_slot[slot].u_slot.sample_valid != '0) ||
        (tmg_env.g_slot[slot].u_slot.s2_valid_q != '0) || tmg_env.g_slot[slot].u_slot.s2_start_q ||
        (tmg_env.g_slot[slot].u_slot.slot_interp_valid_o != '0) ||
        (tmg_env.g_slot[slot].u_interp.s3_valid_q != '0) ||
        (tmg_env.g_slot[slot].u_interp.s4_valid_q != '0) ||
        (tmg_env.g_slot[slot].u_interp.interp_mix_valid_o != '0);

    assign ctrl_bank = {
      tmg_env.g_slot[slot].u_slot.busy_q,
      tmg_env.g_slot[slot].u_slot.remain_q,
      tmg_env.g_slot[slot].u_slot.point_q,
      tmg_env.g_slot[slot].u_slot.residue_q,
      tmg_env.g_slot[slot].u_slot.gen_q,
      tmg_env.g_slot[slot].u_slot.ring_head_q,
      tmg_env.g_slot[slot].u_slot.ring_count_q,
      tmg_env.g_slot[slot].u_slot.fetch_row_q,
      tmg_env.g_slot[slot].u_slot.fetch_need_q,
      tmg_env.g_slot[slot].u_slot.fetch_limit_q,
      tmg_env.g_slot[slot].u_slot.fetch_step_q,
      tmg_env.g_slot[slot].u_slot.next_state_q,
      tmg_env.g_slot[slot].u_slot.next_row_q,
      tmg_env.g_slot[slot].u_slot.flight_next_q,
      tmg_env.g_slot[slot].u_slot.flight_gen_q,
      tmg_env.g_slot[slot].u_slot.flight_entry_q,
      tmg_env.g_slot[slot].u_slot.data_run_q,
      tmg_env.g_slot[slot].u_slot.s2_valid_q,
      tmg_env.g_slot[slot].u_slot.s2_start_q,
      tmg_env.g_slot[slot].u_slot.slot_interp_valid_o,
      tmg_env.g_slot[slot].u_interp.s3_valid_q,
      tmg_env.g_slot[slot].u_interp.s4_valid_q,
      tmg_env.g_slot[slot].u_interp.interp_mix_valid_o
    };

    tmg_gate_chk #(
        .WIDTH(ENV_CTRL_W)
    ) u_ctrl_gate_chk (
        .clk         (clk),
        .rst_n       (rst_n),
        .gate_en_i   (tmg_env.g_slot[slot].ctrl_clk_en),
        .bank_write_i(ctrl_write),
        .bank_i      (ctrl_bank)
    );

    // every control register resets to zero, also when the reset gave no falling edge
    a_ctrl_reset_clear :
    assert property (disable iff (1'b0) !rst_n ##1 !rst_n |-> ctrl_bank == '0);
  end

  // waveform memory gates, the read register of each memory as its bank
  for (genvar bank = 0; bank < ENV_BANKS; bank++) begin : g_bank
    for (genvar half = 0; half < 2; half++) begin : g_half
      tmg_gate_chk #(
          .WIDTH(ENV_ROW_BITS)
      ) u_memory_gate_chk (
          .clk         (clk),
          .rst_n       (rst_n),
          .gate_en_i   (tmg_env.g_bank[bank].g_half[half].u_ram.en),
          .bank_write_i(tmg_env.g_bank[bank].g_half[half].u_ram.en),
          .bank_i      (tmg_env.g_bank[bank].g_half[half].u_ram.rdata)
      );
    end
  end

endmodule

bind tmg_env tmg_env_chk u_tmg_env_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .host_seq_abort_i    (host_seq_abort_i),
    .frame_env_word_i    (frame_env_word_i),
    .frame_env_prefetch_i(frame_env_prefetch_i),
    .host_lane_bank_sel_i(host_lane_bank_sel_i),
    .host_lane_mem_i     (host_lane_mem_i),
    .lane_host_mem_o     (lane_host_mem_o),
    .env_mix_valid_o     (env_mix_valid_o),
    .env_bank_active_o   (env_bank_active_o),
    .turn_q              (turn_q),
    .slot_read           (slot_read),
    .slot_announced      (slot_announced),
    .host_access         (host_access),
    .host_bank           (host_bank),
    .host_read_answer    (host_read_answer),
    .bank_active_q       (bank_active_q)
);
