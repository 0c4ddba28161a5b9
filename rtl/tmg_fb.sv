module tmg_fb
  import tmg_pkg::*;
#(
    parameter int unsigned N_THR = 8,
    parameter int unsigned N_RO  = 2
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     host_seq_abort_i,
    input logic        [TIME_W-1:0] host_timebase_i,
    input logic                     sync_i,
    input logic                     host_tb_armed_i,
    input logic                     host_tb_load_now_i,
    input logic        [TIME_W-1:0] host_tb_value_i,
    input thread_cfg_t [ N_THR-1:0] host_thread_cfg_i,

    input ro_result_t   [    N_RO-1:0][TONES-1:0] ro_fb_result_i,
    input ro_drop_t     [    N_RO-1:0]            ro_fb_drop_i,
    input logic         [TRIGGERS-1:0]            trig_i,
    input thread_time_t                           exec_fb_timer_i,

    output logic     [         N_THR-1:0][EVENT_COUNT_W-1:0] fb_sched_event_count_o,
    output logic     [         N_THR-1:0][       TIME_W-1:0] fb_sched_event_time_o,
    output tq_free_t [RESULT_SOURCES-1:0]                    fb_sched_result_o,
    output ro_drop_t [  MAX_RO_LANES-1:0]                    fb_sched_drop_o,
    output logic     [RESULT_SOURCES-1:0]                    fb_sched_bit_o,
    output logic     [RESULT_SOURCES-1:0][       TIME_W-1:0] fb_sched_bit_time_o,

    output logic [RESULT_W-1:0] m_axis_tdata,
    output logic                m_axis_tlast,
    output logic                m_axis_tvalid,
    input  logic                m_axis_tready,

    output logic [$clog2(RESULT_FIFO_DEPTH+1)-1:0] fb_host_result_level_o,
    output logic [                      REG_W-1:0] fb_host_result_drops_o,
    output logic                                   fb_host_result_overflow_o,
    input  logic                                   host_fb_overflow_clear_i
);

  localparam int unsigned RECORDS = N_RO * TONES;
  localparam int unsigned SOURCES = WAKE_W;
  localparam int unsigned LEVEL_W = $clog2(RESULT_FIFO_DEPTH + 1);
  localparam int unsigned PTR_W = $clog2(RESULT_FIFO_DEPTH);
  localparam int unsigned BANKS = RESULT_SOURCES;
  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned BANK_ROWS = RESULT_FIFO_DEPTH / BANKS;
  localparam int unsigned BANK_ROW_W = $clog2(BANK_ROWS);
  localparam int unsigned RANK_W = $clog2(RECORDS + 1);
  localparam int unsigned RECORD_PAD_W = 5;

  // timebase load strobe, formed here from sync_i and the host's arm and load registers as the
  // host forms its own, so that no path runs from sync_i through the host into this block
  logic tb_load;

  assign tb_load = host_tb_load_now_i || (host_tb_armed_i && sync_i);

  // result stage 1
  ro_result_t [RECORDS-1:0] result_q1;
  logic [RECORDS-1:0] result_valid_q1;
  logic [RECORDS-1:0] result_valid_in;
  logic [TIME_W-1:0] result_time_in;
  logic [TIME_W-1:0] result_time_q1;

  for (genvar s = 0; s < RECORDS; s++) begin : g_result_in
    assign result_valid_in[s] = ro_fb_result_i[s/TONES][s%TONES].valid;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        result_valid_q1[s] <= 1'b0;
      end else if (result_valid_in[s] || result_valid_q1[s]) begin
        result_valid_q1[s] <= result_valid_in[s] && !host_seq_abort_i;
      end
    end

    always_ff @(posedge clk) begin
      if (result_valid_in[s]) begin
        result_q1[s].state      <= ro_fb_result_i[s/TONES][s%TONES].state;
        result_q1[s].no_wake    <= ro_fb_result_i[s/TONES][s%TONES].no_wake;
        result_q1[s].thread     <= ro_fb_result_i[s/TONES][s%TONES].thread;
        result_q1[s].time_stamp <= ro_fb_result_i[s/TONES][s%TONES].time_stamp;
        result_q1[s].i_value    <= ro_fb_result_i[s/TONES][s%TONES].i_value;
        result_q1[s].q_value    <= ro_fb_result_i[s/TONES][s%TONES].q_value;
      end
    end
  end

  // results of one cycle share their window end, so their times are merged by an OR
  always_comb begin
    result_time_in = '0;
    for (int s = 0; s < RECORDS; s++) begin
      result_time_in = result_time_in |
          (ro_fb_result_i[s/TONES][s%TONES].time_stamp & {TIME_W{result_valid_in[s]}});
    end
  end

  always_ff @(posedge clk) begin
    if (|result_valid_in) begin
      result_time_q1 <= result_time_in;
    end
  end

  // triggers
  logic [TRIGGERS-1:0] trig_sync;
  logic [TRIGGERS-1:0] trig_prev_q;
  logic [TRIGGERS-1:0] trig_rise;
  logic [  TIME_W-1:0] trig_time_q1;

  tmg_sync2 #(
      .WIDTH(TRIGGERS)
  ) u_trig_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (trig_i),
      .q    (trig_sync)
  );

  assign trig_rise = trig_sync & ~trig_prev_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trig_prev_q <= '0;
    end else if (trig_sync != trig_prev_q) begin
      trig_prev_q <= trig_sync;
    end
  end

  always_ff @(posedge clk) begin
    if (|trig_rise) begin
      trig_time_q1 <= host_timebase_i;
    end
  end

  // timers. a timer is decided a cycle before its event is counted, against the next cycle's
  // timebase. to keep the load strobe off the compare, the compare without a load is made a
  // cycle early and registered, and the strobe only picks between it and the load value's.
  logic [TIME_W-1:0] timebase_ahead_q;
  logic [TIME_W-1:0] timer_arm_lead;
  logic [N_THR-1:0] timer_arm;
  logic [N_THR-1:0] timer_armed_q;
  logic [N_THR-1:0] timer_ready_q;
  logic [N_THR-1:0] timer_next_due_q;
  logic [N_THR-1:0] timer_load_due;
  logic [N_THR-1:0] timer_fire;
  logic [N_THR-1:0][TIME_W-1:0] timer_time_q;
  logic [N_THR-1:0][TIME_W-1:0] timer_lead_q;

  // timebase two cycles on, unless a load comes in between
  always_ff @(posedge clk) begin
    timebase_ahead_q <= tb_load ? host_tb_value_i + TIME_W'(2 * DAC_SAMPLES) :
        host_timebase_i + TIME_W'(3 * DAC_SAMPLES);
  end

  // a load now sets the timebase one cycle on, and the one after is a word later. that case
  // compares the load value with the word of t less one word, kept with the time.
  assign timer_arm_lead = word_of(exec_fb_timer_i.time_stamp) - TIME_W'(DAC_SAMPLES);

  for (genvar t = 0; t < N_THR; t++) begin : g_timer
    assign timer_arm[t] = exec_fb_timer_i.valid && (exec_fb_timer_i.thread == THREAD_W'(t));
    assign timer_load_due[t] = !time_before(host_tb_value_i, word_of(timer_time_q[t]));
    assign timer_fire[t] = timer_ready_q[t] && !timer_arm[t] &&
        (tb_load ? timer_load_due[t] : timer_next_due_q[t]);

    // a new time is compared in the cycle after its arm and can fire from the next one
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        timer_armed_q[t] <= 1'b0;
        timer_ready_q[t] <= 1'b0;
      end else if (host_seq_abort_i) begin
        timer_armed_q[t] <= 1'b0;
        timer_ready_q[t] <= 1'b0;
      end else begin
        timer_armed_q[t] <= timer_arm[t] || (timer_armed_q[t] && !timer_fire[t]);
        timer_ready_q[t] <= !timer_arm[t] && timer_armed_q[t] && !timer_fire[t];
      end
    end

    always_ff @(posedge clk) begin
      if (timer_arm[t]) begin
        timer_time_q[t] <= exec_fb_timer_i.time_stamp;
        timer_lead_q[t] <= timer_arm_lead;
      end
    end

    always_ff @(posedge clk) begin
      if (timer_armed_q[t]) begin
        timer_next_due_q[t] <= tb_load ? !time_before(host_tb_value_i, timer_lead_q[t]) :
            !time_before(timebase_ahead_q, word_of(timer_time_q[t]));
      end
    end
  end

  // event time order, compared a cycle ahead of the selection
  logic trig_after_result_q1;
  logic [N_THR-1:0] timer_after_trig_q1;
  logic [N_THR-1:0] timer_after_result_q1;

  always_ff @(posedge clk) begin
    if (|trig_rise && |result_valid_in) begin
      trig_after_result_q1 <= !time_before(host_timebase_i, result_time_in);
    end
  end

  for (genvar t = 0; t < N_THR; t++) begin : g_timer_order
    always_ff @(posedge clk) begin
      if (|trig_rise) begin
        timer_after_trig_q1[t] <= !time_before(timer_time_q[t], host_timebase_i);
      end
    end

    always_ff @(posedge clk) begin
      if (|result_valid_in) begin
        timer_after_result_q1[t] <= !time_before(timer_time_q[t], result_time_in);
      end
    end
  end

  // wake matching
  logic [N_THR-1:0][SOURCES-1:0] event_hit_in;
  logic [N_THR-1:0][SOURCES-1:0] event_hit_q1;
  logic [N_THR-1:0] timer_hit;

  always_comb begin
    for (int t = 0; t < N_THR; t++) begin
      event_hit_in[t] = '0;
      for (int s = 0; s < RECORDS; s++) begin
        event_hit_in[t][s] = result_valid_in[s] && host_thread_cfg_i[t].wake_mask[s] &&
            !(ro_fb_result_i[s/TONES][s%TONES].no_wake &&
              (ro_fb_result_i[s/TONES][s%TONES].thread == THREAD_W'(t)));
      end
      for (int i = 0; i < TRIGGERS; i++) begin
        event_hit_in[t][SRC_TRIGGER_BASE+i] = trig_rise[i] &&
            host_thread_cfg_i[t].wake_mask[SRC_TRIGGER_BASE+i];
      end
      timer_hit[t] = timer_fire[t] && host_thread_cfg_i[t].wake_mask[SRC_TIMER];
    end
  end

  for (genvar t = 0; t < N_THR; t++) begin : g_hit
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        event_hit_q1[t] <= '0;
      end else if ((|event_hit_in[t]) || (|event_hit_q1[t])) begin
        event_hit_q1[t] <= host_seq_abort_i ? '0 : event_hit_in[t];
      end
    end
  end

  // event count and latest time per thread. a timer joins a cycle after the other sources and
  // its hit comes late in the cycle, so it only adds the count's carry and makes the last
  // select of the time.
  logic [N_THR-1:0][EVENT_COUNT_W-1:0] event_count;
  logic [N_THR-1:0][TIME_W-1:0] event_time;
  logic [N_THR-1:0] event_any;
  logic [N_THR-1:0] timer_take;
  logic [N_THR-1:0][EVENT_COUNT_W-1:0] event_count_q;
  logic [N_THR-1:0][TIME_W-1:0] event_time_q;

  always_comb begin
    for (int t = 0; t < N_THR; t++) begin
      logic any_result;
      logic any_trigger;
      logic first_trigger;
      logic timer_later;
      event_count[t] = EVENT_COUNT_W'(timer_hit[t]);
      for (int s = 0; s < SOURCES; s++) begin
        event_count[t] = event_count[t] + EVENT_COUNT_W'(event_hit_q1[t][s]);
      end
      any_result = |event_hit_q1[t][RECORDS-1:0];
      any_trigger = |event_hit_q1[t][SRC_TRIGGER_BASE+:TRIGGERS];
      event_any[t] = |event_hit_q1[t];

      first_trigger = any_trigger && (!any_result || trig_after_result_q1);
      timer_later = first_trigger ? timer_after_trig_q1[t] : timer_after_result_q1[t];
      timer_take[t] = timer_hit[t] && (timer_later || !event_any[t]);

      if (!event_any[t]) begin
        event_time[t] = event_time_q[t];
      end else if (first_trigger) begin
        event_time[t] = trig_time_q1;
      end else begin
        event_time[t] = result_time_q1;
      end
    end
  end

  for (genvar t = 0; t < N_THR; t++) begin : g_event
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        event_count_q[t] <= '0;
      end else begin
        event_count_q[t] <= host_seq_abort_i ? '0 : event_count[t];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        event_time_q[t] <= '0;
      end else if (!host_seq_abort_i) begin
        event_time_q[t] <= timer_take[t] ? timer_time_q[t] : event_time[t];
      end
    end
  end

  assign fb_sched_event_count_o = event_count_q;
  assign fb_sched_event_time_o  = event_time_q;

  // result routing and latest bits
  tq_free_t [RESULT_SOURCES-1:0] sched_result;
  logic [RESULT_SOURCES-1:0] sched_result_valid_q;
  logic [RESULT_SOURCES-1:0][THREAD_W-1:0] sched_result_thread_q;
  logic [RESULT_SOURCES-1:0] sched_bit_q;
  logic [RESULT_SOURCES-1:0][TIME_W-1:0] sched_bit_time_q;

  for (genvar s = 0; s < RESULT_SOURCES; s++) begin : g_route
    if (s < RECORDS) begin : g_used
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sched_result_valid_q[s] <= 1'b0;
        end else if (result_valid_q1[s] || sched_result_valid_q[s]) begin
          sched_result_valid_q[s] <= result_valid_q1[s] && !host_seq_abort_i;
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sched_result_thread_q[s] <= '0;
          sched_bit_q[s]           <= 1'b0;
          sched_bit_time_q[s]      <= '0;
        end else if (result_valid_q1[s] && !host_seq_abort_i) begin
          sched_result_thread_q[s] <= result_q1[s].thread;
          sched_bit_q[s]           <= result_q1[s].state;
          sched_bit_time_q[s]      <= result_q1[s].time_stamp;
        end
      end
    end else begin : g_unused
      assign sched_result_valid_q[s]  = 1'b0;
      assign sched_result_thread_q[s] = '0;
      assign sched_bit_q[s]           = 1'b0;
      assign sched_bit_time_q[s]      = '0;
    end
  end

  for (genvar s = 0; s < RESULT_SOURCES; s++) begin : g_route_out
    assign sched_result[s].valid  = sched_result_valid_q[s];
    assign sched_result[s].thread = sched_result_thread_q[s];
  end

  assign fb_sched_result_o   = sched_result;
  assign fb_sched_bit_o      = sched_bit_q;
  assign fb_sched_bit_time_o = sched_bit_time_q;

  // drops
  ro_drop_t [MAX_RO_LANES-1:0] sched_drop;
  logic [MAX_RO_LANES-1:0] sched_drop_valid_q;
  logic [MAX_RO_LANES-1:0][THREAD_W-1:0] sched_drop_thread_q;
  logic [MAX_RO_LANES-1:0][TONES-1:0] sched_drop_tones_q;

  for (genvar r = 0; r < MAX_RO_LANES; r++) begin : g_drop
    if (r < N_RO) begin : g_used
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sched_drop_valid_q[r] <= 1'b0;
        end else if (ro_fb_drop_i[r].valid || sched_drop_valid_q[r]) begin
          sched_drop_valid_q[r] <= ro_fb_drop_i[r].valid && !host_seq_abort_i;
        end
      end

      always_ff @(posedge clk) begin
        if (ro_fb_drop_i[r].valid) begin
          sched_drop_thread_q[r] <= ro_fb_drop_i[r].thread;
          sched_drop_tones_q[r]  <= ro_fb_drop_i[r].tones;
        end
      end
    end else begin : g_unused
      assign sched_drop_valid_q[r]  = 1'b0;
      assign sched_drop_thread_q[r] = '0;
      assign sched_drop_tones_q[r]  = '0;
    end

    assign sched_drop[r].valid  = sched_drop_valid_q[r];
    assign sched_drop[r].thread = sched_drop_thread_q[r];
    assign sched_drop[r].tones  = sched_drop_tones_q[r];
  end

  assign fb_sched_drop_o = sched_drop;

  // record ranks, counted as the results arrive
  logic [RECORDS-1:0] record_valid;
  logic [RECORDS-1:0][RESULT_W-1:0] record_data;
  logic [RECORDS-1:0][RANK_W-1:0] record_rank_in;
  logic [RANK_W-1:0] record_count_in;
  logic [RECORDS-1:0][RANK_W-1:0] record_rank_q1;
  logic [RANK_W-1:0] record_count_q1;
  logic [RECORDS-1:0] record_accept;
  logic [RANK_W-1:0] record_count;
  logic [RANK_W-1:0] record_accept_count;
  logic [RANK_W-1:0] record_drop_count;
  logic [LEVEL_W-1:0] fifo_level_q;
  logic [LEVEL_W-1:0] fifo_room;
  logic [PTR_W-1:0] fifo_wr_ptr_q;
  logic [PTR_W-1:0] fifo_rd_ptr_q;
  logic fifo_pop;

  assign fifo_room = LEVEL_W'(RESULT_FIFO_DEPTH) - fifo_level_q;

  for (genvar s = 0; s < RECORDS; s++) begin : g_record
    assign record_valid[s] = result_valid_q1[s];
    assign record_data[s] = {
      result_q1[s].q_value,
      result_q1[s].i_value,
      {RECORD_PAD_W{1'b0}},
      result_q1[s].thread,
      result_q1[s].state,
      TONE_W'(s % TONES),
      LANE_W'(s / TONES),
      result_q1[s].time_stamp
    };
  end

  always_comb begin
    record_count_in = '0;
    for (int s = 0; s < RECORDS; s++) begin
      record_rank_in[s] = record_count_in;
      record_count_in   = record_count_in + RANK_W'(result_valid_in[s]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_count_q1 <= '0;
    end else if ((|result_valid_in) || (record_count_q1 != '0)) begin
      record_count_q1 <= host_seq_abort_i ? '0 : record_count_in;
    end
  end

  always_ff @(posedge clk) begin
    if (|result_valid_in) begin
      record_rank_q1 <= record_rank_in;
    end
  end

  assign record_count = record_count_q1;

  for (genvar s = 0; s < RECORDS; s++) begin : g_accept
    assign record_accept[s] = record_valid[s] && (LEVEL_W'(record_rank_q1[s]) < fifo_room);
  end

  always_comb begin
    if (LEVEL_W'(record_count) > fifo_room) begin
      record_accept_count = RANK_W'(fifo_room);
    end else begin
      record_accept_count = record_count;
    end
    record_drop_count = record_count - record_accept_count;
  end

  // banked storage, one bank write per record position
  logic [BANKS-1:0][BANK_ROWS-1:0][RESULT_W-1:0] fifo_bank_q;
  logic [BANKS-1:0] bank_we;
  logic [BANKS-1:0][BANK_ROW_W-1:0] bank_row;
  logic [BANKS-1:0][RESULT_W-1:0] bank_wdata;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      bank_we[b]    = 1'b0;
      bank_row[b]   = '0;
      bank_wdata[b] = '0;
      for (int s = 0; s < RECORDS; s++) begin
        logic [PTR_W-1:0] position;
        position = fifo_wr_ptr_q + PTR_W'(record_rank_q1[s]);
        if (record_accept[s] && (position[BANK_W-1:0] == BANK_W'(b))) begin
          bank_we[b]    = 1'b1;
          bank_row[b]   = bank_row[b] | position[PTR_W-1:BANK_W];
          bank_wdata[b] = bank_wdata[b] | record_data[s];
        end
      end
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    for (genvar row = 0; row < BANK_ROWS; row++) begin : g_row
      always_ff @(posedge clk) begin
        if (bank_we[b] && (bank_row[b] == BANK_ROW_W'(row))) begin
          fifo_bank_q[b][row] <= bank_wdata[b];
        end
      end
    end
  end

  // fifo pointers and level
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr_ptr_q <= '0;
      fifo_rd_ptr_q <= '0;
      fifo_level_q  <= '0;
    end else if (host_seq_abort_i) begin
      fifo_wr_ptr_q <= '0;
      fifo_rd_ptr_q <= '0;
      fifo_level_q  <= '0;
    end else if ((record_count != '0) || fifo_pop) begin
      fifo_wr_ptr_q <= fifo_wr_ptr_q + PTR_W'(record_accept_count);
      fifo_rd_ptr_q <= fifo_rd_ptr_q + PTR_W'(fifo_pop);
      fifo_level_q  <= fifo_level_q + LEVEL_W'(record_accept_count) - LEVEL_W'(fifo_pop);
    end
  end

  // overflow and drop count
  logic result_overflow_q;
  logic [REG_W-1:0] result_drops_q;
  logic [REG_W:0] result_drops_sum;
  logic record_drop_any;
  logic [RANK_W-1:0] record_drop_count_q;

  // drops are counted a cycle later, and records of an abort cycle are discarded, not counted
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_drop_count_q <= '0;
    end else if ((record_drop_count != '0) || (record_drop_count_q != '0)) begin
      record_drop_count_q <= host_seq_abort_i ? '0 : record_drop_count;
    end
  end

  assign record_drop_any = record_drop_count_q != '0;
  assign result_drops_sum = {1'b0, host_fb_overflow_clear_i ? '0 : result_drops_q} +
      (REG_W + 1)'(record_drop_count_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_overflow_q <= 1'b0;
      result_drops_q    <= '0;
    end else if (record_drop_any || host_fb_overflow_clear_i) begin
      result_overflow_q <= (result_overflow_q && !host_fb_overflow_clear_i) || record_drop_any;
      if (!record_drop_any) begin
        result_drops_q <= '0;
      end else if (result_drops_sum[REG_W]) begin
        result_drops_q <= '1;
      end else begin
        result_drops_q <= result_drops_sum[REG_W-1:0];
      end
    end
  end

  assign fb_host_result_level_o    = fifo_level_q;
  assign fb_host_result_drops_o    = result_drops_q;
  assign fb_host_result_overflow_o = result_overflow_q;

  // stream output register, kept through abort while it offers a record
  logic stream_valid_q;
  logic [RESULT_W-1:0] stream_data_q;

  assign fifo_pop = (fifo_level_q != '0) && !host_seq_abort_i && (!stream_valid_q || m_axis_tready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_valid_q <= 1'b0;
    end else if (fifo_pop || m_axis_tready) begin
      stream_valid_q <= fifo_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (fifo_pop) begin
      stream_data_q <= fifo_bank_q[fifo_rd_ptr_q[BANK_W-1:0]][fifo_rd_ptr_q[PTR_W-1:BANK_W]];
    end
  end

  assign m_axis_tvalid = stream_valid_q;
  assign m_axis_tdata  = stream_data_q;
  assign m_axis_tlast  = 1'b1;

endmodule
