module tb;
  import tmg_pkg::*;

  localparam int unsigned LATENCY = 2;
  localparam int unsigned HISTORY = 8;
  localparam int unsigned RANDOM_CYCLES = 20000;
  localparam int unsigned RESET_CYCLES = 3;
  localparam int unsigned WATCHDOG_CYCLES = 100000;
  localparam int NCO_MAX = 131071;
  localparam int U_MAX = 32767;
  localparam int U_MIN = -32768;
  localparam longint ROUND = 64'sd65536;
  localparam int SHIFT = 17;

  typedef logic [SLOTS-1:0][DAC_SAMPLES-1:0][SAMPLE_W-1:0] env_t;
  typedef logic [SLOTS-1:0][DAC_SAMPLES-1:0][NCO_W-1:0] nco_t;
  typedef logic [DAC_SAMPLES-1:0][SAMPLE_W-1:0] word_t;

  typedef struct packed {
    logic [SLOTS-1:0][DAC_SAMPLES-1:0] valid;
    env_t u_i;
    env_t u_q;
    nco_t cos_v;
    nco_t sin_v;
  } stim_t;

  typedef struct {
    stim_t stim;
    bit    in_reset;
  } step_t;

  typedef struct {
    bit    active;
    bit    lost;
    word_t data;
  } expect_t;

  logic clk;
  logic rst_n;
  env_t env_i;
  env_t env_q;
  logic [SLOTS-1:0][DAC_SAMPLES-1:0] env_valid;
  nco_t nco_cos;
  nco_t nco_sin;
  logic [DAC_WORD_W-1:0] mix_data;

  tmg_mix u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .env_mix_i_i    (env_i),
      .env_mix_q_i    (env_q),
      .env_mix_valid_i(env_valid),
      .nco_mix_cos_i  (nco_cos),
      .nco_mix_sin_i  (nco_sin),
      .mix_lane_data_o(mix_data)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  int unsigned cycle;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no end after %0d cycles", cycle);
  end

  // operand values
  function automatic logic [SAMPLE_W-1:0] pick_u(input bit extreme);
    if (extreme || $urandom_range(0, 3) == 0) begin
      case ($urandom_range(
          0, 6
      ))
        0: return SAMPLE_W'(U_MAX);
        1: return SAMPLE_W'(U_MIN);
        2: return SAMPLE_W'(U_MIN + 1);
        3: return SAMPLE_W'(1);
        4: return SAMPLE_W'(-1);
        5: return '0;
        default: return SAMPLE_W'(U_MAX - 1);
      endcase
    end
    return SAMPLE_W'($urandom);
  endfunction

  function automatic logic [NCO_W-1:0] pick_nco(input bit extreme);
    if (extreme || $urandom_range(0, 3) == 0) begin
      case ($urandom_range(
          0, 5
      ))
        0: return NCO_W'(NCO_MAX);
        1: return NCO_W'(-NCO_MAX);
        2: return NCO_W'(1);
        3: return NCO_W'(-1);
        4: return '0;
        default: return NCO_W'(NCO_MAX - 1);
      endcase
    end
    return NCO_W'($urandom_range(0, 2 * NCO_MAX) - NCO_MAX);
  endfunction

  // silent samples carry junk, which must not reach the sum
  function automatic stim_t junk();
    stim_t s;
    s.valid = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int j = 0; j < DAC_SAMPLES; j++) begin
        s.u_i[slot][j]   = pick_u(1'b0);
        s.u_q[slot][j]   = pick_u(1'b0);
        s.cos_v[slot][j] = pick_nco(1'b0);
        s.sin_v[slot][j] = pick_nco(1'b0);
      end
    end
    return s;
  endfunction

  function automatic void fill_slot(inout stim_t s, input int slot,
                                    input logic [DAC_SAMPLES-1:0] mask, input bit extreme);
    s.valid[slot] = mask;
    for (int j = 0; j < DAC_SAMPLES; j++) begin
      s.u_i[slot][j]   = pick_u(extreme);
      s.u_q[slot][j]   = pick_u(extreme);
      s.cos_v[slot][j] = pick_nco(extreme);
      s.sin_v[slot][j] = pick_nco(extreme);
    end
  endfunction

  function automatic void set_sample(inout stim_t s, input int slot, input int j, input int u_i,
                                     input int u_q, input int cos_value, input int sin_value);
    s.valid[slot][j] = 1'b1;
    s.u_i[slot][j]   = SAMPLE_W'(u_i);
    s.u_q[slot][j]   = SAMPLE_W'(u_q);
    s.cos_v[slot][j] = NCO_W'(cos_value);
    s.sin_v[slot][j] = NCO_W'(sin_value);
  endfunction

  // output sample model
  int unsigned saturated_high;
  int unsigned saturated_low;
  int unsigned ties;

  function automatic word_t model_word(input stim_t s, output bit active);
    word_t y;
    active = 1'b0;
    for (int j = 0; j < DAC_SAMPLES; j++) begin
      longint sum;
      longint scaled;
      bit busy;
      sum  = 0;
      busy = 1'b0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (s.valid[slot][j]) begin
          busy = 1'b1;
          sum += longint'($signed(s.u_i[slot][j])) * longint'($signed(s.cos_v[slot][j]));
          sum -= longint'($signed(s.u_q[slot][j])) * longint'($signed(s.sin_v[slot][j]));
        end
      end
      scaled = (sum + ROUND) >>> SHIFT;
      if (!busy) begin
        y[j] = '0;
      end else if (scaled > longint'(U_MAX)) begin
        y[j] = SAMPLE_W'(U_MAX);
        saturated_high++;
      end else if (scaled < longint'(U_MIN)) begin
        y[j] = SAMPLE_W'(U_MIN);
        saturated_low++;
      end else begin
        y[j] = SAMPLE_W'(scaled);
        if (sum % (ROUND * 2) == ROUND || sum % (ROUND * 2) == -ROUND) ties++;
      end
      active |= busy;
    end
    return y;
  endfunction

  // plan
  step_t plan[$];

  function automatic void add(input stim_t s);
    step_t step;
    step.stim = s;
    step.in_reset = 1'b0;
    plan.push_back(step);
  endfunction

  function automatic void add_idle(input int count);
    for (int k = 0; k < count; k++) add(junk());
  endfunction

  function automatic void add_reset();
    step_t step;
    for (int k = 0; k < RESET_CYCLES; k++) begin
      step.stim = junk();
      step.in_reset = 1'b1;
      plan.push_back(step);
    end
  endfunction

  function automatic void build_directed();
    stim_t s;
    int tie_u[4] = '{1, -1, 3, -3};

    add_idle(3);

    // rounding ties, through the cosine and the sine term
    for (int k = 0; k < 4; k++) begin
      s = junk();
      for (int j = 0; j < DAC_SAMPLES; j++) begin
        if (j % 2 == 0)
          set_sample(s, k % SLOTS, j, tie_u[(j/2+k)%4], 0, 65536, int'($signed(pick_nco(1'b0))));
        else
          set_sample(s, k % SLOTS, j, 0, tie_u[(j/2+k)%4], int'($signed(pick_nco(1'b0))), -65536);
      end
      add(s);
    end
    s = junk();
    for (int j = 0; j < DAC_SAMPLES; j++) begin
      set_sample(s, 0, j, 1, 0, 65535 + j % 3, 0);
      set_sample(s, 1, j, -1, 0, 65536 + j % 2, 0);
    end
    add(s);

    // both slots at full scale in phase, both ways, with one cycle of silence after each
    for (int sign = 0; sign < 2; sign++) begin
      for (int nco_sign = 0; nco_sign < 2; nco_sign++) begin
        s = junk();
        for (int slot = 0; slot < SLOTS; slot++) begin
          for (int j = 0; j < DAC_SAMPLES; j++) begin
            int nco_value;
            nco_value = (nco_sign != 0) ? -NCO_MAX : NCO_MAX;
            if (sign == nco_sign) set_sample(s, slot, j, U_MAX, U_MIN, nco_value, nco_value);
            else set_sample(s, slot, j, U_MIN, U_MAX, nco_value, nco_value);
          end
        end
        add(s);
        add_idle(1);
      end
    end

    // largest sums, one slot alone and both slots
    for (int slot = 0; slot <= SLOTS; slot++) begin
      s = junk();
      for (int j = 0; j < DAC_SAMPLES; j++) begin
        for (int other = 0; other < SLOTS; other++) begin
          if (slot == SLOTS || other == slot) begin
            if (j % 2 == 0) set_sample(s, other, j, U_MIN, U_MIN, -NCO_MAX, NCO_MAX);
            else set_sample(s, other, j, U_MIN, U_MIN, NCO_MAX, -NCO_MAX);
          end
        end
      end
      add(s);
    end

    // full scale against each other, which cancels
    s = junk();
    for (int j = 0; j < DAC_SAMPLES; j++) begin
      set_sample(s, 0, j, U_MAX, U_MIN, NCO_MAX, NCO_MAX);
      set_sample(s, 1, j, -U_MAX, U_MAX, NCO_MAX, NCO_MAX);
    end
    add(s);

    // one valid sample at a time, per slot
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int j = 0; j < DAC_SAMPLES; j++) begin
        s = junk();
        fill_slot(s, slot, DAC_SAMPLES'(1) << j, 1'b1);
        add(s);
      end
    end

    // pulse ends and starts inside a word, slots overlapping
    for (int k = 1; k < DAC_SAMPLES; k++) begin
      s = junk();
      fill_slot(s, 0, {DAC_SAMPLES{1'b1}} >> k, 1'b0);
      fill_slot(s, 1, {DAC_SAMPLES{1'b1}} << (DAC_SAMPLES - k), 1'b0);
      add(s);
    end

    // one slot silent for a while, then the other, then both
    for (int silent = 0; silent < SLOTS; silent++) begin
      for (int k = 0; k < 6; k++) begin
        s = junk();
        fill_slot(s, 1 - silent, '1, 1'b0);
        add(s);
      end
    end
    add_idle(5);
  endfunction

  // random traffic: each slot plays or rests for random spans
  function automatic void build_random();
    int remain[SLOTS];
    bit playing[SLOTS];
    logic [DAC_SAMPLES-1:0] first_mask[SLOTS];
    for (int slot = 0; slot < SLOTS; slot++) begin
      remain[slot]  = 0;
      playing[slot] = 1'b0;
    end
    for (int c = 0; c < RANDOM_CYCLES; c++) begin
      stim_t s;
      bit extreme;
      s = junk();
      extreme = ($urandom_range(0, 4) == 0);
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (remain[slot] == 0) begin
          playing[slot] = !playing[slot];
          remain[slot] = playing[slot] ? $urandom_range(1, 40) : $urandom_range(1, 12);
          first_mask[slot] = {DAC_SAMPLES{1'b1}} << $urandom_range(0, DAC_SAMPLES - 1);
        end
        if (playing[slot]) begin
          logic [DAC_SAMPLES-1:0] mask;
          mask = '1;
          if ($urandom_range(0, 9) == 0) mask = DAC_SAMPLES'($urandom);
          if (remain[slot] == 1) mask &= {DAC_SAMPLES{1'b1}} >> $urandom_range(0, DAC_SAMPLES - 1);
          mask &= first_mask[slot];
          first_mask[slot] = '1;
          fill_slot(s, slot, mask, extreme);
        end
        remain[slot]--;
      end
      add(s);
      // reset in mid-traffic, twice
      if (c == RANDOM_CYCLES / 3 || c == 2 * RANDOM_CYCLES / 3) add_reset();
    end
    add_idle(LATENCY + 3);
  endfunction

  // checks
  expect_t expected[HISTORY];
  word_t last_output;
  logic [SLOTS-1:0][DAC_SAMPLES-1:0][SAMPLE_W+NCO_W:0] last_terms;
  bit output_known;
  int unsigned errors;
  int unsigned checked_samples;
  int unsigned held_words;
  int unsigned held_operands;

  task automatic check_cycle(input int c);
    expect_t e;
    bit idle_before;
    if (c >= LATENCY) begin
      e = expected[(c-LATENCY)%HISTORY];
      idle_before = 1'b0;
      if (c > LATENCY) idle_before = !e.active && !expected[(c-LATENCY-1)%HISTORY].active;

      // output word of the input two cycles back
      if (e.lost) begin
        output_known = 1'b0;
      end else if (e.active || output_known) begin
        for (int j = 0; j < DAC_SAMPLES; j++) begin
          if (mix_data[j*SAMPLE_W+:SAMPLE_W] !== e.data[j]) begin
            errors++;
            if (errors < 20) begin
              $display("cycle %0d sample %0d: got %h, expected %h", c, j,
                       mix_data[j*SAMPLE_W+:SAMPLE_W], e.data[j]);
            end
          end else if (e.active) begin
            checked_samples++;
          end
        end
        output_known = 1'b1;
      end

      // the output register holds through silence
      if (idle_before) begin
        if (mix_data !== last_output) begin
          errors++;
          $display("cycle %0d: output changed in silence", c);
        end else begin
          held_words++;
        end
      end
    end

    // operand registers of a silent slot hold
    if (c > 0) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (plan[c-1].stim.valid[slot] == '0) begin
          if (u_dut.mix_term_q1[slot] !== last_terms[slot]) begin
            errors++;
            $display("cycle %0d: slot %0d operands changed while silent", c, slot);
          end else begin
            held_operands++;
          end
        end
      end
    end
    last_output = mix_data;
    last_terms  = u_dut.mix_term_q1;
  endtask

  task automatic drive(input int c);
    stim_t s;
    bit active;
    expect_t e;
    s = plan[c].stim;
    rst_n = !plan[c].in_reset;
    env_valid = s.valid;
    env_i = s.u_i;
    env_q = s.u_q;
    nco_cos = s.cos_v;
    nco_sin = s.sin_v;
    e.data = model_word(s, active);
    e.active = active;
    // a reset before the word reaches the output loses it
    e.lost = plan[c].in_reset || (c + 1 < plan.size() && plan[c+1].in_reset);
    expected[c%HISTORY] = e;
  endtask

  int seed;

  initial begin
    // without +seed the simulator's own fixed seed applies
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (MIX_LAT != LATENCY)
      $fatal(1, "MIX_LAT is %0d, the specification gives %0d", MIX_LAT, LATENCY);
    errors = 0;
    checked_samples = 0;
    held_words = 0;
    held_operands = 0;
    saturated_high = 0;
    saturated_low = 0;
    ties = 0;
    output_known = 1'b0;
    rst_n = 1'b0;
    env_valid = '0;
    env_i = '0;
    env_q = '0;
    nco_cos = '0;
    nco_sin = '0;
    build_directed();
    build_random();
    repeat (3) @(posedge clk);
    for (int c = 0; c < plan.size(); c++) begin
      @(negedge clk);
      check_cycle(c);
      drive(c);
    end
    if (saturated_high == 0 || saturated_low == 0 || ties == 0) begin
      $fatal(1, "stimulus missed a corner: %0d high and %0d low saturations, %0d ties",
             saturated_high, saturated_low, ties);
    end
    $display("checked %0d samples, %0d saturated high, %0d low, %0d ties", checked_samples,
             saturated_high, saturated_low, ties);
    $display("%0d silent output words and %0d silent slot cycles held", held_words, held_operands);
    if (errors != 0) $fatal(1, "%0d mismatches", errors);
    $display("PASS");
    $finish;
  end

endmodule
