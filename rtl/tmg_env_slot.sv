module tmg_env_slot
  import tmg_pkg::*;
#(
    localparam int unsigned PAIR_W = 2 * ENV_ROW_BITS
) (
    input  logic clk,
    input  logic data_clk,
    input  logic rst_n,
    input  logic host_seq_abort_i,
    output logic slot_env_data_clk_en_o,
    output logic slot_env_ctrl_clk_en_o,

    // activity, phase and frequency are used elsewhere
    /* verilator lint_off UNUSEDSIGNAL */
    input slot_word_t    env_slot_word_i,
    input env_prefetch_t env_slot_prefetch_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // waveform reads, one per turn
    input  logic                 env_slot_turn_i,
    output logic                 slot_env_read_o,
    output logic [ENV_ROW_W-1:0] slot_env_read_row_o,
    input  logic                 env_slot_return_i,
    input  logic [   PAIR_W-1:0] env_slot_pair_i,
    output logic                 slot_env_announced_o,

    // interpolation operands, registered
    output logic [DAC_SAMPLES-1:0]                      slot_interp_valid_o,
    output logic [DAC_SAMPLES-1:0]                      slot_interp_new_o,
    output logic [DAC_SAMPLES-1:0][       SAMPLE_W-1:0] slot_interp_base_i_o,
    output logic [DAC_SAMPLES-1:0][       SAMPLE_W-1:0] slot_interp_base_q_o,
    output logic [DAC_SAMPLES-1:0][         SAMPLE_W:0] slot_interp_diff_i_o,
    output logic [DAC_SAMPLES-1:0][         SAMPLE_W:0] slot_interp_diff_q_o,
    output logic [DAC_SAMPLES-1:0][INTERP_WEIGHT_W-1:0] slot_interp_weight_o,
    output logic [      AMP_W-1:0]                      slot_interp_amp_old_o,
    output logic [      AMP_W-1:0]                      slot_interp_amp_new_o
);

  localparam int unsigned PAIR_POINTS = 2 * ENV_POINTS_PER_ROW;
  localparam int unsigned WINDOW_POINTS = 2 * PAIR_POINTS;
  localparam int unsigned POINT_W = 2 * SAMPLE_W;
  localparam int unsigned PAIR_OFFSET_W = $clog2(WINDOW_POINTS);
  localparam int unsigned PAIR_SHIFT = $clog2(PAIR_POINTS);
  localparam int unsigned SECOND_PAIR_SLOPE = PAIR_POINTS - 1;
  localparam int unsigned RING_ENTRIES = 3;
  localparam int unsigned RING_IDX_W = 2;
  localparam int unsigned RING_COUNT_W = 2;
  localparam int unsigned FETCH_N_W = PULSE_LEN_W + 2;
  localparam int unsigned ROWS_PER_READ = 2;
  localparam int unsigned DATA_TRAIL = 4;
  localparam int unsigned CTRL_TRAIL = ENV_LAT;
  localparam logic [RING_IDX_W-1:0] RING_LAST = RING_IDX_W'(RING_ENTRIES - 1);
  localparam logic [RING_COUNT_W-1:0] RING_FULL = RING_COUNT_W'(RING_ENTRIES);
  localparam logic [PAIR_OFFSET_W-1:0] PAIR_POINTS_OFFSET = PAIR_OFFSET_W'(PAIR_POINTS);
  localparam logic [PULSE_LEN_W-1:0] WORD_SAMPLES = PULSE_LEN_W'(DAC_SAMPLES);

  typedef enum logic [1:0] {
    NEXT_EMPTY,
    NEXT_WAIT,
    NEXT_FLIGHT,
    NEXT_FULL
  } next_state_e;

  function automatic logic [RING_IDX_W-1:0] ring_inc(input logic [RING_IDX_W-1:0] index);
    return (index == RING_LAST) ? '0 : index + 1'b1;
  endfunction

  // running pulse state
  logic                               busy_q;
  logic         [    PULSE_LEN_W-1:0] remain_q;
  logic         [  PAIR_OFFSET_W-1:0] point_q;
  logic         [       INTERP_W-1:0] residue_q;
  logic         [INTERP_WEIGHT_W-1:0] recip_q;
  logic         [          AMP_W-1:0] amp_q;
  logic                               gen_q;

  // stream ring and fetch
  logic         [     RING_IDX_W-1:0] ring_head_q;
  logic         [   RING_COUNT_W-1:0] ring_count_q;
  logic         [      ENV_ROW_W-1:0] fetch_row_q;
  logic         [      FETCH_N_W-1:0] fetch_need_q;
  logic         [      FETCH_N_W-1:0] fetch_limit_q;
  logic         [      FETCH_N_W-1:0] fetch_step_q;
  logic         [         PAIR_W-1:0] ring_q              [RING_ENTRIES];

  // next pulse
  next_state_e                        next_state_q;
  logic         [      ENV_ROW_W-1:0] next_row_q;
  logic         [         PAIR_W-1:0] next_pair_q;

  // read in flight
  logic                               flight_next_q;
  logic                               flight_gen_q;
  logic         [     RING_IDX_W-1:0] flight_entry_q;

  // start in this word
  logic                               start;
  /* verilator lint_off UNUSEDSIGNAL */
  slot_change_t                       start_change;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [INTERP_WEIGHT_W-1:0] start_recip;
  logic         [    PULSE_LEN_W-1:0] start_first_samples;

  always_comb begin
    start = 1'b0;
    start_change = env_slot_word_i.change[0];
    if (env_slot_word_i.change[0].valid && env_slot_word_i.change[0].start) begin
      start = 1'b1;
    end else if (env_slot_word_i.change[1].valid && env_slot_word_i.change[1].start) begin
      start = 1'b1;
      start_change = env_slot_word_i.change[1];
    end
  end

  assign start_first_samples = WORD_SAMPLES - PULSE_LEN_W'(start_change.offset);

  // a cut drops the running pulse and the announced start before the word is used
  logic cut;
  logic running;

  assign cut = env_slot_word_i.cut;
  assign running = busy_q && !cut;

  tmg_env_recip u_recip (
      .interp_m1_i(start_change.interp_m1),
      .recip_o    (start_recip)
  );

  // per-sample point and residue, from the first multiples of L instead of a chain of steps
  localparam int unsigned SPAN_W = 5;
  localparam int unsigned WRAP_W = 4;
  localparam logic [SPAN_W-1:0] SPAN_MAX = '1;

  typedef logic [DAC_SAMPLES:1][SPAN_W-1:0] multiples_t;

  function automatic multiples_t multiples_of(input logic [INTERP_W-1:0] interp_m1);
    multiples_t multiples;
    for (int factor = 1; factor <= DAC_SAMPLES; factor++) begin
      logic [SPAN_W+INTERP_W-1:0] multiple;
      multiple = (SPAN_W + INTERP_W)'(factor) * ((SPAN_W + INTERP_W)'(interp_m1) + 1'b1);
      multiples[factor] = (multiple > (SPAN_W + INTERP_W)'(SPAN_MAX)) ? SPAN_MAX :
          SPAN_W'(multiple);
    end
    return multiples;
  endfunction

  // span of samples from the last point, split into whole points and a residue
  function automatic logic [WRAP_W+INTERP_W-1:0] split(input logic [SPAN_W-1:0] span,
                                                       input multiples_t multiples);
    logic [WRAP_W-1:0] wraps;
    logic [SPAN_W-1:0] base;
    wraps = '0;
    base  = '0;
    for (int count = 1; count <= DAC_SAMPLES; count++) begin
      if (span >= multiples[count]) begin
        wraps = WRAP_W'(count);
        base  = multiples[count];
      end
    end
    // the residue is below L
    return {wraps, INTERP_W'(span - base)};
  endfunction

  multiples_t                                        multiples_q;
  multiples_t                                        start_multiples;
  logic       [  DAC_SAMPLES-1:0]                    sample_valid;
  logic       [  DAC_SAMPLES-1:0]                    sample_new;
  logic       [  DAC_SAMPLES-1:0][PAIR_OFFSET_W-1:0] sample_point;
  logic       [  DAC_SAMPLES-1:0][PAIR_OFFSET_W-1:0] sample_neighbour;
  logic       [  DAC_SAMPLES-1:0][     INTERP_W-1:0] sample_residue;
  logic       [PAIR_OFFSET_W-1:0]                    end_point;
  logic       [     INTERP_W-1:0]                    end_residue;

  assign start_multiples = multiples_of(start_change.interp_m1);

  always_comb begin
    for (int j = 0; j <= DAC_SAMPLES; j++) begin
      logic [WRAP_W-1:0] wraps;
      logic [INTERP_W-1:0] residue;
      logic [PAIR_OFFSET_W-1:0] point;
      logic is_new;
      is_new = start && (OFFSET_W'(j) >= start_change.offset) && (j < DAC_SAMPLES);
      if (start && (j == DAC_SAMPLES)) begin
        {wraps, residue} =
            split(SPAN_W'(DAC_SAMPLES) - SPAN_W'(start_change.offset), start_multiples);
        point = PAIR_OFFSET_W'(wraps);
      end else if (is_new) begin
        {wraps, residue} = split(SPAN_W'(j) - SPAN_W'(start_change.offset), start_multiples);
        point = PAIR_OFFSET_W'(wraps);
      end else begin
        {wraps, residue} = split(SPAN_W'(residue_q) + SPAN_W'(j), multiples_q);
        point = point_q + PAIR_OFFSET_W'(wraps);
      end
      if (j < DAC_SAMPLES) begin
        sample_point[j] = point;
        // residue 0 has weight 0, so the neighbour may be past the loaded rows
        sample_neighbour[j] = (residue == '0) ? point : point + 1'b1;
        sample_residue[j] = residue;
        sample_new[j] = is_new;
        if (is_new) begin
          sample_valid[j] = PULSE_LEN_W'(j - int'(start_change.offset)) < start_change.length;
        end else begin
          sample_valid[j] = running && (PULSE_LEN_W'(j) < remain_q);
        end
      end else begin
        end_point   = point;
        end_residue = residue;
      end
    end
  end

  // a pulse fetches pair i only if some sample uses it, which is when 32 i L <= N + L - 2. a new
  // pulse asks for its second pair in its start word, so the first pair of the next pulse on the
  // slot still arrives in time when starts are 32 samples apart.
  logic                    read_stream;
  logic                    read_next_in;
  logic                    read_next_wait;
  logic                    stream_ok;
  logic                    stream_urgent;
  logic [   ENV_ROW_W-1:0] stream_row;
  logic [   FETCH_N_W-1:0] stream_need;
  logic [   FETCH_N_W-1:0] stream_limit;
  logic [   FETCH_N_W-1:0] stream_step;
  logic [  RING_IDX_W-1:0] stream_head;
  logic [RING_COUNT_W-1:0] stream_count;
  logic [  RING_IDX_W-1:0] stream_entry;
  logic                    stream_gen;

  always_comb begin
    if (start) begin
      stream_row = start_change.env_row + ENV_ROW_W'(ROWS_PER_READ);
      stream_step = (FETCH_N_W'(start_change.interp_m1) + 1'b1) << PAIR_SHIFT;
      stream_need = stream_step;
      stream_limit = FETCH_N_W'(start_change.length) + FETCH_N_W'(start_change.interp_m1)
          - FETCH_N_W'(1);
      stream_head = '0;
      stream_count = RING_COUNT_W'(1);
      stream_gen = !gen_q;
    end else begin
      stream_row   = fetch_row_q;
      stream_step  = fetch_step_q;
      stream_need  = fetch_need_q;
      stream_limit = fetch_limit_q;
      stream_head  = ring_head_q;
      stream_count = ring_count_q;
      stream_gen   = gen_q;
    end
  end

  // a new pulse uses its second pair when N >= 31 L + 2
  logic stream_more;
  logic start_more;

  assign start_more = start_change.length >= PULSE_LEN_W'(SECOND_PAIR_SLOPE * start_change.interp_m1)
      + PULSE_LEN_W'(SECOND_PAIR_SLOPE + 2);
  assign stream_more = start ? start_more : (fetch_need_q <= fetch_limit_q);
  assign stream_ok = (start || running) && stream_more && (stream_count != RING_FULL);
  assign stream_urgent = stream_ok && (stream_count < RING_COUNT_W'(2));
  always_comb begin
    unique case (stream_count)
      RING_COUNT_W'(0): stream_entry = stream_head;
      RING_COUNT_W'(1): stream_entry = ring_inc(stream_head);
      default:          stream_entry = ring_inc(ring_inc(stream_head));
    endcase
  end

  always_comb begin
    read_stream = 1'b0;
    read_next_in = 1'b0;
    read_next_wait = 1'b0;
    if (env_slot_turn_i) begin
      if (stream_urgent) begin
        read_stream = 1'b1;
      end else if (env_slot_prefetch_i.valid) begin
        read_next_in = 1'b1;
      end else if (next_state_q == NEXT_WAIT && !cut) begin
        read_next_wait = 1'b1;
      end else if (stream_ok) begin
        read_stream = 1'b1;
      end
    end
  end

  assign slot_env_read_o = read_stream || read_next_in || read_next_wait;
  assign slot_env_read_row_o = read_next_in ? env_slot_prefetch_i.env_row :
                               read_next_wait ? next_row_q : stream_row;
  // a start dropped by the cut word no longer holds a bank swap in that word
  assign slot_env_announced_o = env_slot_prefetch_i.valid || (next_state_q != NEXT_EMPTY && !cut);

  // pulse state update
  logic ring_pop;
  logic pulse_ends;

  assign pulse_ends = running && !(remain_q > WORD_SAMPLES);
  assign ring_pop   = !start && running && !pulse_ends && (end_point >= PAIR_POINTS_OFFSET);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      remain_q <= '0;
      point_q <= '0;
      residue_q <= '0;
      gen_q <= 1'b0;
    end else if (host_seq_abort_i) begin
      busy_q <= 1'b0;
    end else if (start) begin
      busy_q <= start_change.length > start_first_samples;
      remain_q <= start_change.length - start_first_samples;
      point_q <= end_point;
      residue_q <= end_residue;
      gen_q <= !gen_q;
    end else if (cut) begin
      // reads still in flight for the dropped pulse return to an old generation
      busy_q <= 1'b0;
      gen_q  <= !gen_q;
    end else if (busy_q) begin
      if (pulse_ends) begin
        busy_q <= 1'b0;
      end else begin
        remain_q  <= remain_q - WORD_SAMPLES;
        point_q   <= ring_pop ? end_point - PAIR_POINTS_OFFSET : end_point;
        residue_q <= end_residue;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_head_q   <= '0;
      ring_count_q  <= '0;
      fetch_row_q   <= '0;
      fetch_need_q  <= '0;
      fetch_limit_q <= '0;
      fetch_step_q  <= '0;
    end else if (host_seq_abort_i) begin
      ring_count_q <= '0;
    end else if (start || busy_q || cut) begin
      ring_head_q <= ring_pop ? ring_inc(stream_head) : stream_head;
      if ((pulse_ends || cut) && !start) begin
        ring_count_q <= '0;
      end else begin
        ring_count_q <= stream_count + RING_COUNT_W'(read_stream) - RING_COUNT_W'(ring_pop);
      end
      fetch_row_q   <= read_stream ? stream_row + ENV_ROW_W'(ROWS_PER_READ) : stream_row;
      fetch_need_q  <= read_stream ? stream_need + stream_step : stream_need;
      fetch_limit_q <= stream_limit;
      fetch_step_q  <= stream_step;
    end
  end

  always_ff @(posedge data_clk) begin
    if (start) begin
      recip_q <= start_recip;
      amp_q <= start_change.amp;
      multiples_q <= start_multiples;
    end
  end

  // next pulse and reads in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_state_q <= NEXT_EMPTY;
      next_row_q <= '0;
      flight_next_q <= 1'b0;
      flight_gen_q <= 1'b0;
      flight_entry_q <= '0;
    end else if (host_seq_abort_i) begin
      next_state_q  <= NEXT_EMPTY;
      flight_next_q <= 1'b0;
    end else begin
      if (slot_env_read_o) begin
        flight_next_q  <= read_next_in || read_next_wait;
        flight_gen_q   <= stream_gen;
        flight_entry_q <= stream_entry;
      end
      if (env_slot_prefetch_i.valid) begin
        next_row_q   <= env_slot_prefetch_i.env_row;
        next_state_q <= read_next_in ? NEXT_FLIGHT : NEXT_WAIT;
      end else if (cut) begin
        next_state_q <= NEXT_EMPTY;
      end else if (read_next_wait) begin
        next_state_q <= NEXT_FLIGHT;
      end else if (start) begin
        next_state_q <= NEXT_EMPTY;
      end else if (env_slot_return_i && flight_next_q && next_state_q == NEXT_FLIGHT) begin
        next_state_q <= NEXT_FULL;
      end
    end
  end

  // data clock while the slot plays, for the four cycles after and when a read returns. every
  // data register loads only then, because a sample is valid only in a word that is active or
  // continues a pulse.
  logic                  data_run;
  logic [CTRL_TRAIL-1:0] data_run_q;

  assign data_run = env_slot_word_i.active || busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_run_q <= '0;
    end else if (data_run || (data_run_q != '0)) begin
      data_run_q <= {data_run_q[CTRL_TRAIL-2:0], data_run};
    end
  end

  assign slot_env_data_clk_en_o = data_run || (data_run_q[DATA_TRAIL-1:0] != '0) ||
      env_slot_return_i;

  // clock of the control registers and the valid bits down to the interpolator output. reset
  // opens the gate because a simulation that starts in reset gives the asynchronous clear no
  // edge, and the clock must clear them instead.
  assign slot_env_ctrl_clk_en_o = !rst_n || host_seq_abort_i || data_run || (data_run_q != '0) ||
      env_slot_return_i || env_slot_prefetch_i.valid || (next_state_q == NEXT_WAIT) || cut;

  // stage 2 controls
  logic [    DAC_SAMPLES-1:0]                    s2_valid_q;
  logic [    DAC_SAMPLES-1:0]                    s2_new_q;
  logic [    DAC_SAMPLES-1:0][PAIR_OFFSET_W-1:0] s2_point_q;
  logic [    DAC_SAMPLES-1:0][PAIR_OFFSET_W-1:0] s2_neighbour_q;
  logic [    DAC_SAMPLES-1:0][     INTERP_W-1:0] s2_residue_q;
  logic                                          s2_start_q;
  logic [     RING_IDX_W-1:0]                    s2_entry_lo_q;
  logic [     RING_IDX_W-1:0]                    s2_entry_hi_q;
  logic [INTERP_WEIGHT_W-1:0]                    s2_recip_old_q;
  logic [INTERP_WEIGHT_W-1:0]                    s2_recip_new_q;
  logic [          AMP_W-1:0]                    s2_amp_old_q;
  logic [          AMP_W-1:0]                    s2_amp_new_q;
  logic                                          s2_enable;

  assign s2_enable = |sample_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= '0;
      s2_start_q <= 1'b0;
    end else if (host_seq_abort_i) begin
      s2_valid_q <= '0;
      s2_start_q <= 1'b0;
    end else if ((sample_valid != '0) || (s2_valid_q != '0) || start || s2_start_q) begin
      s2_valid_q <= sample_valid;
      s2_start_q <= start;
    end
  end

  always_ff @(posedge data_clk) begin
    if (s2_enable) begin
      s2_new_q <= sample_new;
      s2_point_q <= sample_point;
      s2_neighbour_q <= sample_neighbour;
      s2_residue_q <= sample_residue;
      s2_entry_lo_q <= ring_head_q;
      s2_entry_hi_q <= ring_inc(ring_head_q);
      s2_recip_old_q <= recip_q;
      s2_recip_new_q <= start_recip;
      s2_amp_old_q <= amp_q;
      s2_amp_new_q <= start_change.amp;
    end
  end

  // buffer writes
  logic stream_return;
  assign stream_return = env_slot_return_i && !flight_next_q && (flight_gen_q == gen_q);

  for (genvar entry = 0; entry < RING_ENTRIES; entry++) begin : g_ring
    always_ff @(posedge data_clk) begin
      if (s2_start_q && (entry == 0)) begin
        ring_q[entry] <= next_pair_q;
      end else if (stream_return && (flight_entry_q == RING_IDX_W'(entry))) begin
        ring_q[entry] <= env_slot_pair_i;
      end
    end
  end

  always_ff @(posedge data_clk) begin
    if (env_slot_return_i && flight_next_q) begin
      next_pair_q <= env_slot_pair_i;
    end
  end

  // point select
  logic [WINDOW_POINTS-1:0][POINT_W-1:0] window_points;
  logic [PAIR_POINTS-1:0][POINT_W-1:0] next_points;

  logic [PAIR_W-1:0] window_lo;
  logic [PAIR_W-1:0] window_hi;

  always_comb begin
    unique case (s2_entry_lo_q)
      RING_IDX_W'(0): window_lo = ring_q[0];
      RING_IDX_W'(1): window_lo = ring_q[1];
      default:        window_lo = ring_q[2];
    endcase
    unique case (s2_entry_hi_q)
      RING_IDX_W'(0): window_hi = ring_q[0];
      RING_IDX_W'(1): window_hi = ring_q[1];
      default:        window_hi = ring_q[2];
    endcase
  end

  assign window_points = {window_hi, window_lo};
  assign next_points   = next_pair_q;

  logic [DAC_SAMPLES-1:0][POINT_W-1:0] point_a;
  logic [DAC_SAMPLES-1:0][POINT_W-1:0] point_b;
  logic [DAC_SAMPLES-1:0][INTERP_WEIGHT_W-1:0] weight;

  always_comb begin
    for (int j = 0; j < DAC_SAMPLES; j++) begin
      // weights stay below 2^15
      /* verilator lint_off UNUSEDSIGNAL */
      logic [INTERP_WEIGHT_W+INTERP_W-1:0] product;
      /* verilator lint_on UNUSEDSIGNAL */
      if (s2_new_q[j]) begin
        point_a[j] = next_points[s2_point_q[j][PAIR_OFFSET_W-2:0]];
        point_b[j] = next_points[s2_neighbour_q[j][PAIR_OFFSET_W-2:0]];
        product = s2_residue_q[j] * s2_recip_new_q;
      end else begin
        point_a[j] = window_points[s2_point_q[j]];
        point_b[j] = window_points[s2_neighbour_q[j]];
        product = s2_residue_q[j] * s2_recip_old_q;
      end
      weight[j] = product[INTERP_WEIGHT_W-1:0];
    end
  end

  // stage 3 operands
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_interp_valid_o <= '0;
    end else if (host_seq_abort_i) begin
      slot_interp_valid_o <= '0;
    end else if ((s2_valid_q != '0) || (slot_interp_valid_o != '0)) begin
      slot_interp_valid_o <= s2_valid_q;
    end
  end

  for (genvar j = 0; j < DAC_SAMPLES; j++) begin : g_operand
    logic [SAMPLE_W-1:0] a_i;
    logic [SAMPLE_W-1:0] a_q;
    logic [SAMPLE_W-1:0] b_i;
    logic [SAMPLE_W-1:0] b_q;

    assign a_i = point_a[j][SAMPLE_W-1:0];
    assign a_q = point_a[j][POINT_W-1:SAMPLE_W];
    assign b_i = point_b[j][SAMPLE_W-1:0];
    assign b_q = point_b[j][POINT_W-1:SAMPLE_W];

    always_ff @(posedge data_clk) begin
      if (s2_valid_q[j]) begin
        slot_interp_new_o[j] <= s2_new_q[j];
        slot_interp_base_i_o[j] <= a_i;
        slot_interp_base_q_o[j] <= a_q;
        slot_interp_diff_i_o[j] <= {b_i[SAMPLE_W-1], b_i} - {a_i[SAMPLE_W-1], a_i};
        slot_interp_diff_q_o[j] <= {b_q[SAMPLE_W-1], b_q} - {a_q[SAMPLE_W-1], a_q};
        slot_interp_weight_o[j] <= weight[j];
      end
    end
  end

  always_ff @(posedge data_clk) begin
    if (|s2_valid_q) begin
      slot_interp_amp_old_o <= s2_amp_old_q;
      slot_interp_amp_new_o <= s2_amp_new_q;
    end
  end

endmodule
