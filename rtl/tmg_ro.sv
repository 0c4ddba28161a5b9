module tmg_ro
  import tmg_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              host_seq_abort_i,
    input logic [TIME_W-1:0] host_timebase_i,
    input logic              sync_i,
    input logic              host_tb_armed_i,
    input logic              host_tb_load_now_i,
    input logic [TIME_W-1:0] host_tb_value_i,

    input  logic                       exec_ro_insert_i,
    input  tq_entry_t                  exec_tq_entry_i,
    output tq_free_t  [TQ_RELEASE-1:0] ro_sched_free_o,

    input logic [ADC_WORD_W-1:0] adc_ro_data_i,

    input  logic         [SHIFT_W-1:0] host_ro_shift_i,
    input  disc_cfg_t    [  TONES-1:0] host_ro_disc_i,
    input  fault_clear_t               host_ro_fault_clear_i,
    input  mem_req_t                   host_ro_mem_i,
    output mem_rsp_t                   ro_host_mem_o,
    output ro_status_t                 ro_host_status_o,

    output ro_result_t [TONES-1:0] ro_fb_result_o,
    output ro_drop_t               ro_fb_drop_o
);

  // a tone's word from the frame is its changes by sample class in three channel words
  localparam int unsigned TONE_WORDS = (ADC_SAMPLES + 2) / 2;

  // word control runs from the frame command, eight cycles ahead of a word, to the result
  // register. cycle 0 is the cycle in which the word is on adc_ro_data_i.
  localparam int unsigned CMD_LEAD = LANE_CMD_LEAD;
  localparam int unsigned MIX_CYCLE = 1;
  localparam int unsigned DEMOD_CYCLE = 2;
  localparam int unsigned READ_CYCLE = 1;
  localparam int unsigned WEIGHT_CYCLE = 3;
  localparam int unsigned TERM_CYCLE = 4;
  localparam int unsigned ACC_CYCLE = 5;
  localparam int unsigned SHIFT_CYCLE = 6;
  localparam int unsigned SAT_CYCLE = 7;
  localparam int unsigned DISC_MUL_CYCLE = 8;
  localparam int unsigned DISC_SUM_CYCLE = 9;
  localparam int unsigned DISC_CMP_CYCLE = 10;
  localparam int unsigned RESULT_CYCLE = 11;
  localparam int unsigned CTRL_STAGES = CMD_LEAD + RESULT_CYCLE;
  localparam int unsigned ENCODE_STAGES = 2;
  localparam int unsigned NCO_DELAY = CMD_LEAD - ENCODE_STAGES - NCO_LAT + MIX_CYCLE;
  localparam int unsigned NCO_OUT_STAGE = ENCODE_STAGES + NCO_LAT;
  localparam int unsigned WORD_FIRST = NCO_OUT_STAGE;
  localparam int unsigned WORD_LAST = CMD_LEAD + ACC_CYCLE;
  localparam int unsigned RESULT_FIRST = CMD_LEAD + SHIFT_CYCLE;
  localparam int unsigned ACCEPT_WAIT_CYCLES = LOOKAHEAD_CYCLES - LANE_CMD_LEAD;
  localparam int unsigned ACCEPT_WAIT_W = $clog2(ACCEPT_WAIT_CYCLES + 1);
  localparam int unsigned WEIGHT_SLICE_W = AXI_DATA_W;
  localparam int unsigned WEIGHT_SLICES = WEIGHT_ROW_BITS / WEIGHT_SLICE_W;
  localparam int unsigned TONE_WEIGHT_W = 2 * WEIGHT_W;

  typedef struct packed {
    logic                    valid;
    logic                    first;
    logic                    last;
    logic [TONES-1:0]        tones;
    logic [THREAD_W-1:0]     thread;
    logic                    no_wake;
    logic [WEIGHT_ROW_W-1:0] row;
  } word_ctrl_t;

  // timebase load strobe, formed here from sync_i and the host's arm and load registers as the
  // host forms its own, so that no path runs from sync_i through the host into this block
  logic tb_load;

  assign tb_load = host_tb_load_now_i || (host_tb_armed_i && sync_i);

  // queue and tone frames
  tq_release_t [TQ_RELEASE-1:0] tq_frame_release;
  slot_word_t [TONES*TONE_WORDS-1:0] frame_word;
  // envelope prefetch is zero in readout mode
  /* verilator lint_off UNUSEDSIGNAL */
  env_prefetch_t [SLOTS-1:0] frame_env_prefetch;
  /* verilator lint_on UNUSEDSIGNAL */
  acq_window_t frame_ro_window;
  ro_drop_t frame_ro_drop;
  logic frame_late;
  logic frame_collision;

  tmg_tq u_tq (
      .clk               (clk),
      .rst_n             (rst_n),
      .host_seq_abort_i  (host_seq_abort_i),
      .lane_tq_timebase_i(host_timebase_i),
      .lane_tq_tb_load_i (tb_load),
      .lane_tq_tb_value_i(host_tb_value_i),
      .lane_tq_insert_i  (exec_ro_insert_i),
      .lane_tq_entry_i   (exec_tq_entry_i),
      .tq_frame_release_o(tq_frame_release)
  );

  tmg_frame #(
      .READOUT(1'b1)
  ) u_frame (
      .clk                  (clk),
      .rst_n                (rst_n),
      .host_seq_abort_i     (host_seq_abort_i),
      .lane_frame_timebase_i(host_timebase_i),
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

  for (genvar i = 0; i < TQ_RELEASE; i++) begin : g_free
    assign ro_sched_free_o[i].valid  = tq_frame_release[i].valid;
    assign ro_sched_free_o[i].thread = tq_frame_release[i].entry.thread;
  end

  assign ro_fb_drop_o = frame_ro_drop;

  // window walk at command time. a timebase load cuts the walked window at the first command
  // after it, and the frame drops that window. a notice in the cut cycle is already of the new
  // count and starts as usual.
  logic window_active_q;
  logic [ACQ_LEN_W-1:0] window_left_q;
  logic [WEIGHT_ROW_W-1:0] window_row_q;
  logic [TONES-1:0] window_tones_q;
  logic [THREAD_W-1:0] window_thread_q;
  logic window_no_wake_q;
  logic [TIME_W-1:0] window_end_q;
  logic [TIME_W-1:0] notice_end;
  logic [TIME_W-1:0] cmd_end;
  logic window_cut;
  word_ctrl_t cmd_ctrl;

  // result time M, the word of the window's last adc word
  assign notice_end = frame_ro_window.start_word +
      (TIME_W'(frame_ro_window.length - ACQ_LEN_W'(1)) << WORD_SHIFT);

  // a notice is its window's last word only at length one, so the sum is needed only from the
  // next cycle on
  assign cmd_end = frame_ro_window.valid ? frame_ro_window.start_word : window_end_q;

  assign window_cut = frame_word[0].cut;

  always_comb begin
    cmd_ctrl = '0;
    if (frame_ro_window.valid) begin
      cmd_ctrl.valid   = 1'b1;
      cmd_ctrl.first   = 1'b1;
      cmd_ctrl.last    = frame_ro_window.length == ACQ_LEN_W'(1);
      cmd_ctrl.tones   = frame_ro_window.tones;
      cmd_ctrl.thread  = frame_ro_window.thread;
      cmd_ctrl.no_wake = frame_ro_window.no_wake;
      cmd_ctrl.row     = frame_ro_window.weight_row;
    end else if (window_active_q && !window_cut) begin
      cmd_ctrl.valid   = 1'b1;
      cmd_ctrl.last    = window_left_q == ACQ_LEN_W'(1);
      cmd_ctrl.tones   = window_tones_q;
      cmd_ctrl.thread  = window_thread_q;
      cmd_ctrl.no_wake = window_no_wake_q;
      cmd_ctrl.row     = window_row_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_active_q <= 1'b0;
      window_left_q   <= '0;
    end else if (host_seq_abort_i) begin
      window_active_q <= 1'b0;
      window_left_q   <= '0;
    end else if (frame_ro_window.valid) begin
      window_active_q <= frame_ro_window.length > ACQ_LEN_W'(1);
      window_left_q   <= frame_ro_window.length - ACQ_LEN_W'(1);
    end else if (window_cut) begin
      window_active_q <= 1'b0;
      window_left_q   <= '0;
    end else if (window_active_q) begin
      window_active_q <= window_left_q > ACQ_LEN_W'(1);
      window_left_q   <= window_left_q - ACQ_LEN_W'(1);
    end
  end

  // window registers and word control. reset opens their gate because a simulation that starts
  // in reset gives the asynchronous clear of the stages no edge, and the clock must clear them
  // instead.
  word_ctrl_t [CTRL_STAGES:0] ctrl;
  logic [CTRL_STAGES:0] ctrl_valid;
  logic ctrl_clk_en;
  logic ctrl_clk;

  assign ctrl_clk_en = !rst_n || host_seq_abort_i || frame_ro_window.valid || window_active_q ||
      (ctrl_valid[CTRL_STAGES:1] != '0);

  tmg_clk_gate u_gate_ctrl (
      .clk    (clk),
      .en     (ctrl_clk_en),
      .test_en(1'b0),
      .gclk   (ctrl_clk)
  );

  always_ff @(posedge ctrl_clk) begin
    if (frame_ro_window.valid) begin
      window_row_q     <= frame_ro_window.weight_row + WEIGHT_ROW_W'(1);
      window_tones_q   <= frame_ro_window.tones;
      window_thread_q  <= frame_ro_window.thread;
      window_no_wake_q <= frame_ro_window.no_wake;
      window_end_q     <= notice_end;
    end else if (window_active_q) begin
      window_row_q <= window_row_q + WEIGHT_ROW_W'(1);
    end
  end

  // word control pipeline, stage n holds the word of cycle n - CMD_LEAD
  assign ctrl[0] = cmd_ctrl;

  for (genvar n = 1; n <= CTRL_STAGES; n++) begin : g_ctrl
    word_ctrl_t ctrl_q;

    always_ff @(posedge ctrl_clk or negedge rst_n) begin
      if (!rst_n) begin
        ctrl_q <= '0;
      end else if (host_seq_abort_i) begin
        ctrl_q <= '0;
      end else if (ctrl[n-1].valid || ctrl_q.valid) begin
        ctrl_q <= ctrl[n-1];
      end
    end

    assign ctrl[n] = ctrl_q;
  end

  for (genvar n = 0; n <= CTRL_STAGES; n++) begin : g_ctrl_valid
    assign ctrl_valid[n] = ctrl[n].valid;
  end

  // the result time travels with each window's last word, so a timebase load while the result
  // is in the pipeline does not move it. the first stage loads with the word control and the
  // later ones behind their own gate.
  logic [CTRL_STAGES:0] last_valid;
  logic [CTRL_STAGES:1][TIME_W-1:0] end_time_q;
  logic end_gate_q;
  logic end_clk;

  for (genvar n = 0; n <= CTRL_STAGES; n++) begin : g_last_valid
    assign last_valid[n] = ctrl[n].valid && ctrl[n].last;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_gate_q <= 1'b0;
    end else begin
      end_gate_q <= |last_valid[CTRL_STAGES-1:0];
    end
  end

  tmg_clk_gate u_gate_end (
      .clk    (clk),
      .en     (end_gate_q),
      .test_en(1'b0),
      .gclk   (end_clk)
  );

  always_ff @(posedge ctrl_clk) begin
    if (last_valid[0]) begin
      end_time_q[1] <= cmd_end;
    end
  end

  for (genvar n = 2; n <= CTRL_STAGES; n++) begin : g_end_time
    always_ff @(posedge end_clk) begin
      if (last_valid[n-1]) begin
        end_time_q[n] <= end_time_q[n-1];
      end
    end
  end

  // tone enables per stage
  logic [CTRL_STAGES:0][TONES-1:0] word_tones;
  logic [CTRL_STAGES:0][TONES-1:0] last_tones;

  for (genvar n = 0; n <= CTRL_STAGES; n++) begin : g_tones
    assign word_tones[n] = ctrl[n].valid ? ctrl[n].tones : '0;
    assign last_tones[n] = ctrl[n].last ? word_tones[n] : '0;
  end

  // a released acquire refuses weight beats until its window notice, which the frame sends at
  // most eight cycles later. a collision drop holds the guard those cycles for nothing.
  logic [ACCEPT_WAIT_W-1:0] accept_wait_q;
  logic acquire_released;
  logic [TONES-1:0] released_tones;
  logic ro_busy;
  // only the tone mask of a released acquire is read here
  /* verilator lint_off UNUSEDSIGNAL */
  tq_acq_t [TQ_RELEASE-1:0] release_acquire;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar i = 0; i < TQ_RELEASE; i++) begin : g_release_acquire
    assign release_acquire[i] = tq_acq_t'(tq_frame_release[i].entry.data);
  end

  always_comb begin
    acquire_released = 1'b0;
    released_tones   = '0;
    for (int i = 0; i < TQ_RELEASE; i++) begin
      if (tq_frame_release[i].valid && !tq_frame_release[i].late &&
          (tq_frame_release[i].entry.op == TOP_ACQUIRE)) begin
        acquire_released = 1'b1;
        released_tones   = released_tones | release_acquire[i].tones;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_wait_q <= '0;
    end else if (host_seq_abort_i) begin
      accept_wait_q <= '0;
    end else if (acquire_released) begin
      accept_wait_q <= ACCEPT_WAIT_W'(ACCEPT_WAIT_CYCLES);
    end else if (accept_wait_q != '0) begin
      accept_wait_q <= accept_wait_q - ACCEPT_WAIT_W'(1);
    end
  end

  assign ro_busy = acquire_released || (accept_wait_q != '0) || frame_ro_window.valid ||
      window_active_q || (|ctrl_valid);

  // clock gate enables, each a flop loaded a cycle ahead of the registers it covers. a tone's NCO
  // gate covers its phase encoder and NCO, and starts with the first word of a window, which the
  // frame sends within the accept wait of the released acquire, so the tones of recent releases
  // hold it open until then.
  logic [TONES-1:0] pending_tones_q;
  logic [TONES-1:0][NCO_OUT_STAGE-3:0] nco_active_q;
  logic [TONES-1:0] nco_gate_d;
  logic [TONES-1:0] nco_gate_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_tones_q <= '0;
    end else if (host_seq_abort_i) begin
      pending_tones_q <= '0;
    end else if (acquire_released) begin
      pending_tones_q <= pending_tones_q | released_tones;
    end else if (accept_wait_q == ACCEPT_WAIT_W'(1)) begin
      pending_tones_q <= '0;
    end
  end

  for (genvar k = 0; k < TONES; k++) begin : g_nco_gate
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        nco_active_q[k] <= '0;
      end else begin
        nco_active_q[k] <= {nco_active_q[k][NCO_OUT_STAGE-4:0], frame_word[k*TONE_WORDS].active};
      end
    end

    assign nco_gate_d[k] = pending_tones_q[k] || released_tones[k] ||
        frame_word[k*TONE_WORDS].active || (|nco_active_q[k]);
  end

  logic [TONES-1:0] word_gate_d;
  logic [TONES-1:0] result_gate_d;
  logic [TONES-1:0] word_gate_q;
  logic [TONES-1:0] result_gate_q;
  logic adc_gate_q;

  always_comb begin
    word_gate_d   = '0;
    result_gate_d = '0;
    for (int n = WORD_FIRST - 1; n < WORD_LAST; n++) begin
      word_gate_d = word_gate_d | word_tones[n];
    end
    for (int n = RESULT_FIRST - 1; n < CTRL_STAGES; n++) begin
      result_gate_d = result_gate_d | last_tones[n];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nco_gate_q    <= '0;
      word_gate_q   <= '0;
      result_gate_q <= '0;
      adc_gate_q    <= 1'b0;
    end else begin
      nco_gate_q    <= nco_gate_d;
      word_gate_q   <= word_gate_d;
      result_gate_q <= result_gate_d;
      adc_gate_q    <= ctrl[CMD_LEAD-1].valid;
    end
  end

  // weight memory, host beats are half rows
  logic host_start;
  logic host_access;
  logic host_refuse;
  logic host_ready_q;
  logic host_error_q;
  logic host_read_q;
  logic host_half_q;
  logic weight_en;
  logic [WEIGHT_SLICES-1:0] weight_we;
  logic [WEIGHT_ROW_W-1:0] weight_addr;
  logic [WEIGHT_ROW_BITS-1:0] weight_rdata;
  logic [WEIGHT_ROW_BITS-1:0] weight_wdata;

  assign host_start = host_ro_mem_i.valid;
  assign host_refuse = host_start && ro_busy;
  assign host_access = host_start && !ro_busy;

  // combinational request, latched by the memory clock gate at the rising edge
  assign weight_en = ctrl[CMD_LEAD+READ_CYCLE].valid || host_access;
  assign weight_addr = ctrl[CMD_LEAD+READ_CYCLE].valid ? ctrl[CMD_LEAD+READ_CYCLE].row :
      host_ro_mem_i.addr[WEIGHT_ROW_W:1];
  assign weight_wdata = {WEIGHT_SLICES{host_ro_mem_i.wdata}};

  always_comb begin
    weight_we = '0;
    if (host_access && host_ro_mem_i.write && !ctrl[CMD_LEAD+READ_CYCLE].valid) begin
      weight_we[host_ro_mem_i.addr[0]] = 1'b1;
    end
  end

  tmg_ram_sp #(
      .DEPTH  (WEIGHT_ROWS),
      .WIDTH  (WEIGHT_ROW_BITS),
      .SLICE_W(WEIGHT_SLICE_W)
  ) u_weights (
      .clk  (clk),
      .en   (weight_en),
      .we   (weight_we),
      .addr (weight_addr),
      .wdata(weight_wdata),
      .rdata(weight_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_ready_q <= 1'b0;
      host_error_q <= 1'b0;
      host_read_q  <= 1'b0;
      host_half_q  <= 1'b0;
    end else if (host_start || host_ready_q) begin
      host_ready_q <= host_start;
      host_error_q <= host_refuse;
      host_read_q  <= host_access && !host_ro_mem_i.write;
      host_half_q  <= host_ro_mem_i.addr[0];
    end
  end

  // host answer registers
  tmg_mem_answer #(
      .DATA_W(WEIGHT_SLICE_W)
  ) u_host_answer (
      .clk     (clk),
      .rst_n   (rst_n),
      .answer_i(host_ready_q),
      .error_i (host_error_q),
      .read_i  (host_read_q),
      .rdata_i (weight_rdata[host_half_q*WEIGHT_SLICE_W+:WEIGHT_SLICE_W]),
      .ready_o (ro_host_mem_o.ready),
      .error_o (ro_host_mem_o.error),
      .rdata_o (ro_host_mem_o.rdata)
  );

  // adc capture
  logic adc_clk;
  logic [ADC_SAMPLES-1:0][ADC_W-1:0] adc_q1;

  tmg_clk_gate u_gate_adc (
      .clk    (clk),
      .en     (adc_gate_q),
      .test_en(1'b0),
      .gclk   (adc_clk)
  );

  always_ff @(posedge adc_clk) begin
    if (ctrl[CMD_LEAD].valid) begin
      adc_q1 <= adc_ro_data_i;
    end
  end

  // tones
  logic [TONES-1:0] result_state;
  logic [TONES-1:0][RESULT_IQ_W-1:0] result_i;
  logic [TONES-1:0][RESULT_IQ_W-1:0] result_q;
  logic [TONES-1:0] result_clk;

  for (genvar k = 0; k < TONES; k++) begin : g_tone
    logic nco_clk;
    logic word_clk;
    logic [NCO_DELAY-1:0] delay_en;

    tmg_clk_gate u_gate_nco (
        .clk    (clk),
        .en     (nco_gate_q[k]),
        .test_en(1'b0),
        .gclk   (nco_clk)
    );

    tmg_clk_gate u_gate_word (
        .clk    (clk),
        .en     (word_gate_q[k]),
        .test_en(1'b0),
        .gclk   (word_clk)
    );

    tmg_clk_gate u_gate_result (
        .clk    (clk),
        .en     (result_gate_q[k]),
        .test_en(1'b0),
        .gclk   (result_clk[k])
    );

    // nco output delay to the adc word
    for (genvar d = 0; d < NCO_DELAY; d++) begin : g_delay
      assign delay_en[d] = word_tones[NCO_OUT_STAGE+d][k];
    end

    // own copy of the accumulate controls, one stage early. the first flag is gated with the
    // tone's enable to keep synthesis from merging the eight copies back into one flop.
    logic tone_acc_en_q;
    logic tone_acc_first_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tone_acc_en_q    <= 1'b0;
        tone_acc_first_q <= 1'b0;
      end else if (host_seq_abort_i) begin
        tone_acc_en_q    <= 1'b0;
        tone_acc_first_q <= 1'b0;
      end else begin
        tone_acc_en_q <= word_tones[CMD_LEAD+ACC_CYCLE-1][k];
        tone_acc_first_q <= word_tones[CMD_LEAD+ACC_CYCLE-1][k] && ctrl[CMD_LEAD+ACC_CYCLE-1].first;
      end
    end

    tmg_ro_tone #(
        .NCO_DELAY(NCO_DELAY)
    ) u_tone (
        .clk                  (clk),
        .rst_n                (rst_n),
        .host_seq_abort_i     (host_seq_abort_i),
        .nco_clk              (nco_clk),
        .word_clk             (word_clk),
        .result_clk           (result_clk[k]),
        .ro_tone_frame_word_i (frame_word[k*TONE_WORDS+:TONE_WORDS]),
        .ro_tone_delay_en_i   (delay_en),
        .ro_tone_adc_i        (adc_q1),
        .ro_tone_mix_en_i     (word_tones[CMD_LEAD+MIX_CYCLE][k]),
        .ro_tone_demod_en_i   (word_tones[CMD_LEAD+DEMOD_CYCLE][k]),
        .ro_tone_weight_en_i  (word_tones[CMD_LEAD+WEIGHT_CYCLE][k]),
        .ro_tone_weight_i_i   (weight_rdata[k*TONE_WEIGHT_W+:WEIGHT_W]),
        .ro_tone_weight_q_i   (weight_rdata[k*TONE_WEIGHT_W+WEIGHT_W+:WEIGHT_W]),
        .ro_tone_term_en_i    (word_tones[CMD_LEAD+TERM_CYCLE][k]),
        .ro_tone_acc_en_i     (tone_acc_en_q),
        .ro_tone_acc_first_i  (tone_acc_first_q),
        .ro_tone_shift_en_i   (last_tones[CMD_LEAD+SHIFT_CYCLE][k]),
        .ro_tone_shift_i      (host_ro_shift_i),
        .ro_tone_sat_en_i     (last_tones[CMD_LEAD+SAT_CYCLE][k]),
        .ro_tone_disc_mul_en_i(last_tones[CMD_LEAD+DISC_MUL_CYCLE][k]),
        .ro_tone_coef_i_i     (host_ro_disc_i[k].coef_i),
        .ro_tone_coef_q_i     (host_ro_disc_i[k].coef_q),
        .ro_tone_disc_sum_en_i(last_tones[CMD_LEAD+DISC_SUM_CYCLE][k]),
        .ro_tone_threshold_i  (host_ro_disc_i[k].threshold),
        .ro_tone_disc_cmp_en_i(last_tones[CMD_LEAD+DISC_CMP_CYCLE][k]),
        .ro_tone_state_o      (result_state[k]),
        .ro_tone_i_o          (result_i[k]),
        .ro_tone_q_o          (result_q[k])
    );
  end

  // result register
  logic [TONES-1:0] result_valid_q;
  logic [TONES-1:0] result_state_q;
  logic [TONES-1:0] result_no_wake_q;
  logic [TONES-1:0][THREAD_W-1:0] result_thread_q;
  logic [TIME_W-1:0] result_time_q;
  logic [TONES-1:0][RESULT_IQ_W-1:0] result_i_q;
  logic [TONES-1:0][RESULT_IQ_W-1:0] result_q_q;
  logic [TONES-1:0] result_load;

  assign result_load = last_tones[CMD_LEAD+RESULT_CYCLE];

  // all tones of a window share one time, and a tone's time is read only while it is valid
  always_ff @(posedge end_clk) begin
    if (last_valid[CTRL_STAGES]) begin
      result_time_q <= end_time_q[CTRL_STAGES];
    end
  end

  for (genvar k = 0; k < TONES; k++) begin : g_result
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        result_valid_q[k] <= 1'b0;
      end else if (result_load[k] || result_valid_q[k]) begin
        result_valid_q[k] <= result_load[k] && !host_seq_abort_i;
      end
    end

    always_ff @(posedge result_clk[k]) begin
      if (result_load[k]) begin
        result_state_q[k]   <= result_state[k];
        result_no_wake_q[k] <= ctrl[CMD_LEAD+RESULT_CYCLE].no_wake;
        result_thread_q[k]  <= ctrl[CMD_LEAD+RESULT_CYCLE].thread;
        result_i_q[k]       <= result_i[k];
        result_q_q[k]       <= result_q[k];
      end
    end

    assign ro_fb_result_o[k].valid      = result_valid_q[k];
    assign ro_fb_result_o[k].state      = result_state_q[k];
    assign ro_fb_result_o[k].no_wake    = result_no_wake_q[k];
    assign ro_fb_result_o[k].thread     = result_thread_q[k];
    assign ro_fb_result_o[k].time_stamp = result_time_q;
    assign ro_fb_result_o[k].i_value    = result_i_q[k];
    assign ro_fb_result_o[k].q_value    = result_q_q[k];
  end

  // sticky faults
  logic fault_late_q;
  logic fault_collision_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_late_q <= 1'b0;
    end else if (frame_late || host_ro_fault_clear_i.late) begin
      fault_late_q <= frame_late || !host_ro_fault_clear_i.late && fault_late_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_collision_q <= 1'b0;
    end else if (frame_collision || host_ro_fault_clear_i.collision) begin
      fault_collision_q <= frame_collision || !host_ro_fault_clear_i.collision && fault_collision_q;
    end
  end

  // the weight lock as it stood in the cycle before
  logic integrating_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      integrating_q <= 1'b0;
    end else begin
      integrating_q <= ro_busy;
    end
  end

  assign ro_host_status_o = '{
          late: fault_late_q,
          collision: fault_collision_q,
          integrating: integrating_q
      };

endmodule
