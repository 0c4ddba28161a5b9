module tb;
  import tmg_pkg::*;

  localparam int unsigned BANK_POINTS = 4096;
  localparam int unsigned POINT_W = $clog2(BANK_POINTS);
  localparam int unsigned BANK_BEATS = BANK_POINTS / 4;
  localparam int unsigned MAX_CYCLES = 200000;
  localparam int unsigned HISTORY = 64;
  localparam int unsigned HISTORY_W = $clog2(HISTORY);
  localparam longint SPACING = longint'(SLOT_SPACING);

  typedef struct {
    int     slot;
    longint t;
    int     len;
    int     row;
    int     lm1;
    int     amp;
    longint prefetch_cycle;
    int     bank;
    longint cut;
  } pulse_t;

  typedef struct {
    longint                not_before;
    bit                    write;
    int                    bank;
    int                    beat;
    logic [AXI_DATA_W-1:0] data;
  } host_op_t;

  typedef struct {
    longint cycle;
    bit     value;
  } sel_event_t;

  // a start announced for a pulse that never plays, held until its last cycle
  typedef struct {
    longint cycle;
    longint last;
    int     slot;
    int     row;
  } notice_t;

  logic clk;
  logic rst_n;
  logic host_seq_abort;
  logic abort_next;
  slot_word_t [SLOTS-1:0] frame_env_word;
  env_prefetch_t [SLOTS-1:0] frame_env_prefetch;
  logic host_lane_bank_sel;
  mem_req_t host_lane_mem;
  mem_rsp_t lane_host_mem;
  logic [SLOTS-1:0][DAC_SAMPLES-1:0][SAMPLE_W-1:0] env_mix_i;
  logic [SLOTS-1:0][DAC_SAMPLES-1:0][SAMPLE_W-1:0] env_mix_q;
  logic [SLOTS-1:0][DAC_SAMPLES-1:0] env_mix_valid;
  logic env_bank_active;

  tmg_env u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .host_seq_abort_i    (host_seq_abort),
      .frame_env_word_i    (frame_env_word),
      .frame_env_prefetch_i(frame_env_prefetch),
      .host_lane_bank_sel_i(host_lane_bank_sel),
      .host_lane_mem_i     (host_lane_mem),
      .lane_host_mem_o     (lane_host_mem),
      .env_mix_i_o         (env_mix_i),
      .env_mix_q_o         (env_mix_q),
      .env_mix_valid_o     (env_mix_valid),
      .env_bank_active_o   (env_bank_active)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // abort comes from a flop in the host unit, so it changes just after the edge and not at the
  // negative edge like the other inputs
  always @(posedge clk) host_seq_abort <= abort_next;

  // model state
  logic [31:0] mem[2][BANK_POINTS];
  pulse_t pulses[$];
  host_op_t host_ops[$];
  sel_event_t sel_events[$];
  notice_t lost_notices[$];
  longint abort_cycles[$];
  longint cut_cycles[$];
  longint reset_cycle;
  longint idle_cut_cycle;
  int model_active;
  int model_sel;
  longint cycle;
  longint end_cycle;
  int errors;
  int checked_samples;
  int refused_count;

  logic [SLOTS-1:0][DAC_SAMPLES-1:0][SAMPLE_W-1:0] expect_i[HISTORY];
  logic [SLOTS-1:0][DAC_SAMPLES-1:0][SAMPLE_W-1:0] expect_q[HISTORY];
  logic [SLOTS-1:0][DAC_SAMPLES-1:0] expect_valid[HISTORY];

  function automatic int recip(input int interp);
    int table_values[16] = '{
        32768,
        16384,
        10923,
        8192,
        6554,
        5461,
        4681,
        4096,
        3641,
        3277,
        2979,
        2731,
        2521,
        2341,
        2185,
        2048
    };
    return table_values[interp-1];
  endfunction

  function automatic int sat16(input longint value);
    if (value > 32767) return 32767;
    if (value < -32768) return -32768;
    return int'(value);
  endfunction

  function automatic longint floor_shift(input longint value, input int shift);
    return value >>> shift;
  endfunction

  // one component of one sample
  function automatic int model_sample(input pulse_t p, input longint s, input bit q_part);
    longint n;
    longint interp;
    longint point;
    longint phase;
    longint e0;
    longint e1;
    longint diff;
    longint weight;
    longint v;
    logic [31:0] word0;
    logic [31:0] word1;
    n = s - p.t;
    interp = longint'(p.lm1) + 1;
    point = n / interp;
    phase = n % interp;
    word0 = mem[p.bank][POINT_W'((16*p.row+point)%64'(BANK_POINTS))];
    word1 = mem[p.bank][POINT_W'((16*p.row+point+1)%64'(BANK_POINTS))];
    e0 = q_part ? longint'($signed(word0[31:16])) : longint'($signed(word0[15:0]));
    e1 = q_part ? longint'($signed(word1[31:16])) : longint'($signed(word1[15:0]));
    diff = e1 - e0;
    weight = phase * recip(int'(interp));
    v = e0 + floor_shift(diff * weight + (1 << 14), 15);
    return sat16(floor_shift(v * longint'($signed(p.amp[15:0])) + (1 << 14), 15));
  endfunction

  // scenario building
  longint slot_last_start[SLOTS];
  longint slot_last_end[SLOTS];
  longint slot_last_start_cycle[SLOTS];

  function automatic void add_pulse(input int slot, input longint t, input int len, input int row,
                                    input int lm1, input int amp, input int lead);
    pulse_t p;
    longint start_cycle;
    if (t <= slot_last_end[slot] || t < slot_last_start[slot] + SPACING) begin
      $fatal(1, "scenario breaks slot rules at %0d", t);
    end
    start_cycle = t / 8;
    p.slot = slot;
    p.t = t;
    p.len = len;
    p.row = row;
    p.lm1 = lm1;
    p.amp = amp;
    p.prefetch_cycle = start_cycle - longint'(lead);
    if (p.prefetch_cycle <= slot_last_start_cycle[slot]) begin
      p.prefetch_cycle = slot_last_start_cycle[slot] + 1;
    end
    if (p.prefetch_cycle > start_cycle - 2) $fatal(1, "prefetch too late at %0d", t);
    p.bank = -1;
    p.cut  = 64'(MAX_CYCLES);
    pulses.push_back(p);
    slot_last_start[slot] = t;
    slot_last_end[slot] = t + longint'(len) - 1;
    slot_last_start_cycle[slot] = start_cycle;
    if (t + longint'(len) + 8 * (64'(ENV_LAT) + 4) > 8 * end_cycle)
      end_cycle = (t + longint'(len)) / 8 + 64'(ENV_LAT) + 4;
  endfunction

  function automatic longint slot_free_from(input int slot);
    longint t;
    t = slot_last_end[slot] + 1;
    if (t < slot_last_start[slot] + SPACING) t = slot_last_start[slot] + SPACING;
    return t;
  endfunction

  function automatic longint all_idle_cycle();
    longint last;
    last = 0;
    for (int s = 0; s < SLOTS; s++) if (slot_last_end[s] > last) last = slot_last_end[s];
    return last / 8 + 10;
  endfunction

  function automatic void add_host(input longint not_before, input bit write, input int bank,
                                   input int beat, input logic [AXI_DATA_W-1:0] data);
    host_op_t op;
    op.not_before = not_before;
    op.write = write;
    op.bank = bank;
    op.beat = beat;
    op.data = data;
    host_ops.push_back(op);
  endfunction

  function automatic logic [31:0] random_point();
    logic [15:0] i_part;
    logic [15:0] q_part;
    int pick;
    pick   = $urandom_range(0, 9);
    i_part = (pick == 0) ? 16'h8000 : (pick == 1) ? 16'h7fff : 16'($urandom);
    pick   = $urandom_range(0, 9);
    q_part = (pick == 0) ? 16'h8000 : (pick == 1) ? 16'h7fff : 16'($urandom);
    return {q_part, i_part};
  endfunction

  function automatic logic [AXI_DATA_W-1:0] random_beat();
    return {random_point(), random_point(), random_point(), random_point()};
  endfunction

  function automatic int random_amp();
    int pick;
    pick = $urandom_range(0, 7);
    case (pick)
      0: return 'h8000;
      1: return 'h7fff;
      2: return 'h4000;
      3: return 'hc000;
      default: return int'(16'($urandom));
    endcase
  endfunction

  function automatic longint pulse_last(input pulse_t p);
    longint last;
    last = p.t + longint'(p.len) - 1;
    if (last > 8 * p.cut - 1) last = 8 * p.cut - 1;
    return last;
  endfunction

  // descriptor of one slot for one word
  pulse_t slot_pulses[SLOTS][$];
  int slot_index[SLOTS];

  task automatic drive_word(input longint c);
    for (int s = 0; s < SLOTS; s++) begin
      slot_word_t word;
      slot_change_t changes[$];
      slot_change_t change;
      longint w0;
      word = '0;
      w0   = 8 * c;
      while (slot_index[s] < slot_pulses[s].size() && pulse_last(
          slot_pulses[s][slot_index[s]]
      ) < w0) begin
        slot_index[s]++;
      end
      for (int k = slot_index[s]; k < slot_pulses[s].size() && k < slot_index[s] + 2; k++) begin
        pulse_t p;
        p = slot_pulses[s][k];
        if (c >= p.cut) continue;
        if (p.t <= w0 + 7 && p.t + longint'(p.len) - 1 >= w0) begin
          word.active = 1'b1;
        end
        if (p.t >= w0 && p.t <= w0 + 7) begin
          if (p.bank < 0) begin
            slot_pulses[s][k].bank = model_active;
          end
          change = slot_change_t
              '($bits(slot_change_t)'({$urandom, $urandom, $urandom, $urandom, $urandom}));
          change.valid = 1'b1;
          change.start = 1'b1;
          change.offset = OFFSET_W'(p.t - w0);
          change.amp = AMP_W'(p.amp);
          change.env_row = ENV_ROW_W'(p.row);
          change.interp_m1 = INTERP_W'(p.lm1);
          change.length = PULSE_LEN_W'(p.len);
          changes.push_back(change);
        end
      end
      // retunes carry junk pulse fields
      if (word.active && changes.size() < 2 && $urandom_range(0, 3) == 0) begin
        change = slot_change_t
            '($bits(slot_change_t)'({$urandom, $urandom, $urandom, $urandom, $urandom}));
        change.valid = 1'b1;
        change.start = 1'b0;
        if (changes.size() == 1 && $urandom_range(0, 1) == 0) begin
          change.offset = OFFSET_W'($urandom_range(int'(changes[0].offset), 7));
          changes.push_back(change);
        end else if (changes.size() == 1) begin
          change.offset = OFFSET_W'($urandom_range(0, int'(changes[0].offset)));
          if (change.offset == changes[0].offset) changes.push_back(change);
          else changes.push_front(change);
        end else begin
          changes.push_back(change);
        end
      end
      foreach (cut_cycles[k]) if (cut_cycles[k] == c) word.cut = 1'b1;
      for (int k = 0; k < changes.size(); k++) word.change[k] = changes[k];
      if (changes.size() < 2) begin
        word.change[1].valid = 1'b0;
        word.change[1].phase = PHASE_W'({$urandom, $urandom});
      end
      frame_env_word[s] = word;
    end
  endtask

  task automatic compute_expect(input longint c);
    logic [HISTORY_W-1:0] slot_expect;
    slot_expect = HISTORY_W'((c + 64'(ENV_LAT)) % 64'(HISTORY));
    expect_i[slot_expect] = '0;
    expect_q[slot_expect] = '0;
    expect_valid[slot_expect] = '0;
    for (int s = 0; s < SLOTS; s++) begin
      for (int k = slot_index[s]; k < slot_pulses[s].size() && k < slot_index[s] + 2; k++) begin
        pulse_t p;
        p = slot_pulses[s][k];
        if (c >= p.cut) continue;
        for (int j = 0; j < DAC_SAMPLES; j++) begin
          longint smp;
          smp = 8 * c + longint'(j);
          if (smp >= p.t && smp <= p.t + longint'(p.len) - 1) begin
            expect_valid[slot_expect][s][j] = 1'b1;
            expect_i[slot_expect][s][j] = 16'(model_sample(p, smp, 1'b0));
            expect_q[slot_expect][s][j] = 16'(model_sample(p, smp, 1'b1));
          end
        end
      end
    end
  endtask

  // a swap waits for both slots idle and no announced pulse
  int next_index[SLOTS];

  function automatic bit announced(input longint c);
    foreach (lost_notices[k]) begin
      if (c >= lost_notices[k].cycle && c <= lost_notices[k].last) return 1'b1;
    end
    for (int s = 0; s < SLOTS; s++) begin
      if (next_index[s] < slot_pulses[s].size() &&
          slot_pulses[s][next_index[s]].prefetch_cycle <= c) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic drive_prefetch(input longint c);
    frame_env_prefetch = '0;
    for (int s = 0; s < SLOTS; s++) begin
      while (next_index[s] < slot_pulses[s].size() && slot_pulses[s][next_index[s]].t / 8 < c) begin
        next_index[s]++;
      end
      if (next_index[s] < slot_pulses[s].size() &&
          slot_pulses[s][next_index[s]].prefetch_cycle == c) begin
        frame_env_prefetch[s].valid = 1'b1;
        frame_env_prefetch[s].slot = 1'(s);
        frame_env_prefetch[s].env_row = ENV_ROW_W'(slot_pulses[s][next_index[s]].row);
      end
    end
    foreach (lost_notices[k]) begin
      if (lost_notices[k].cycle == c) begin
        frame_env_prefetch[lost_notices[k].slot].valid = 1'b1;
        frame_env_prefetch[lost_notices[k].slot].slot = 1'(lost_notices[k].slot);
        frame_env_prefetch[lost_notices[k].slot].env_row = ENV_ROW_W'(lost_notices[k].row);
      end
    end
  endtask

  function automatic bit is_abort(input longint c);
    foreach (abort_cycles[k]) if (abort_cycles[k] == c) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit after_abort(input longint c);
    foreach (abort_cycles[k]) begin
      if (c > abort_cycles[k] && c <= abort_cycles[k] + longint'(ENV_LAT)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void check_outputs(input longint c);
    logic [HISTORY_W-1:0] slot_expect;
    slot_expect = HISTORY_W'(c % 64'(HISTORY));
    // words in the pipeline are lost
    if (after_abort(c) || (c > reset_cycle && c <= reset_cycle + 64'(ENV_LAT))) begin
      expect_i[slot_expect] = '0;
      expect_q[slot_expect] = '0;
      expect_valid[slot_expect] = '0;
    end
    for (int s = 0; s < SLOTS; s++) begin
      for (int j = 0; j < DAC_SAMPLES; j++) begin
        if (env_mix_valid[s][j] !== expect_valid[slot_expect][s][j] ||
            env_mix_i[s][j] !== expect_i[slot_expect][s][j] ||
            env_mix_q[s][j] !== expect_q[slot_expect][s][j]) begin
          errors++;
          if (errors < 20) begin
            $display("cycle %0d slot %0d sample %0d: got v%0b %h %h, expected v%0b %h %h", c, s, j,
                     env_mix_valid[s][j], env_mix_i[s][j], env_mix_q[s][j],
                     expect_valid[slot_expect][s][j], expect_i[slot_expect][s][j],
                     expect_q[slot_expect][s][j]);
            for (int k = 0; k < slot_pulses[s].size(); k++) begin
              if (8 * (c - 64'(ENV_LAT)) + longint'(j) >= slot_pulses[s][k].t &&
                  8 * (c - 64'(ENV_LAT)) + longint'(j) <
                  slot_pulses[s][k].t + longint'(slot_pulses[s][k].len)) begin
                $display("  pulse %0d t %0d len %0d row %0d interp %0d amp %h bank %0d n %0d", k,
                         slot_pulses[s][k].t, slot_pulses[s][k].len, slot_pulses[s][k].row,
                         slot_pulses[s][k].lm1 + 1, slot_pulses[s][k].amp, slot_pulses[s][k].bank,
                         8 * (c - 64'(ENV_LAT)) + longint'(j) - slot_pulses[s][k].t);
              end
            end
          end
        end else if (expect_valid[slot_expect][s][j]) begin
          checked_samples++;
        end
      end
    end
    if (env_bank_active !== 1'(model_active)) begin
      errors++;
      $error("cycle %0d: active bank %0b, expected %0d", c, env_bank_active, model_active);
    end
  endfunction

  // host port driver
  typedef struct {
    bit                    active;
    bit                    error;
    logic [AXI_DATA_W-1:0] rdata;
    host_op_t              op;
  } host_answer_t;

  localparam int unsigned HOST_LATENCY = 2;

  host_answer_t host_pipe[HOST_LATENCY];
  logic [AXI_DATA_W-1:0] host_held_rdata;
  bit host_active;

  task automatic host_step(input longint c);
    host_answer_t answer;
    host_answer_t request;
    // a reset loses the answers in flight and clears the read data, and no request is made in it
    if (!rst_n) begin
      for (int k = 0; k < HOST_LATENCY; k++) host_pipe[k].active = 1'b0;
      host_held_rdata = '0;
      host_lane_mem = '0;
      host_active = 1'b0;
      return;
    end
    // a request is answered in the second cycle after it, one a cycle
    answer = host_pipe[HOST_LATENCY-1];
    if (lane_host_mem.ready !== answer.active) begin
      errors++;
      $error("cycle %0d: host ready %0b, expected %0b", c, lane_host_mem.ready, answer.active);
    end
    if (answer.active && lane_host_mem.ready && lane_host_mem.error !== answer.error) begin
      errors++;
      $error("cycle %0d: host %s bank %0d beat %0d error %0b, expected %0b", c,
             answer.op.write ? "write" : "read", answer.op.bank, answer.op.beat,
             lane_host_mem.error, answer.error);
    end
    // read data holds from the last accepted read, zero from reset
    if (answer.active && !answer.error && !answer.op.write) host_held_rdata = answer.rdata;
    if (lane_host_mem.rdata !== host_held_rdata) begin
      errors++;
      $error("cycle %0d: host read data %h, expected %h (%s)", c, lane_host_mem.rdata,
             host_held_rdata, answer.active && !answer.op.write ? "read" : "held");
    end
    for (int k = HOST_LATENCY - 1; k > 0; k--) host_pipe[k] = host_pipe[k-1];

    request = '{active: 1'b0, error: 1'b0, rdata: '0, op: host_pipe[0].op};
    host_lane_mem = '0;
    if (host_ops.size() > 0 && host_ops[0].not_before <= c) begin
      request.op = host_ops.pop_front();
      request.active = 1'b1;
      host_lane_mem.valid = 1'b1;
      host_lane_mem.write = request.op.write;
      host_lane_mem.addr = MEM_ADDR_W'(request.op.bank * BANK_BEATS + request.op.beat);
      host_lane_mem.wdata = request.op.write ? request.op.data : AXI_DATA_W'({$urandom});
      // the unit judges and accesses in this cycle
      request.error = (request.op.bank == model_active) || (request.op.bank == model_sel);
      if (request.error) refused_count++;
      for (int k = 0; k < 4; k++) begin
        if (!request.error && !request.op.write) begin
          request.rdata[32*k+:32] = mem[request.op.bank][4*request.op.beat+k];
        end
        if (!request.error && request.op.write) begin
          mem[request.op.bank][4*request.op.beat+k] = request.op.data[32*k+:32];
        end
      end
    end
    host_pipe[0] = request;
    host_active = 1'b0;
    for (int k = 0; k < HOST_LATENCY; k++) host_active |= host_pipe[k].active;
  endtask

  // scenario
  longint now;

  function automatic void host_load(input int bank);
    for (int b = 0; b < BANK_BEATS; b++) add_host(0, 1'b1, bank, b, random_beat());
  endfunction

  function automatic int model_sel_after();
    return (sel_events.size() > 0) ? int'(sel_events[sel_events.size()-1].value) : 0;
  endfunction

  function automatic void sel_at(input longint c, input bit value);
    sel_event_t e;
    int k;
    e.cycle = c;
    e.value = value;
    k = sel_events.size();
    while (k > 0 && sel_events[k-1].cycle > c) k--;
    sel_events.insert(k, e);
  endfunction

  function automatic void build_scenario();
    longint t;
    int slot;
    reset_cycle = -100;
    for (int s = 0; s < SLOTS; s++) begin
      slot_last_start[s] = -1000;
      slot_last_end[s] = -1000;
      slot_last_start_cycle[s] = -1000;
    end

    // load both banks, with refused accesses to the active one
    add_host(0, 1'b1, 0, 3, random_beat());
    host_load(1);
    sel_at(2 * BANK_BEATS + 40, 1'b1);
    add_host(2 * BANK_BEATS + 60, 1'b1, 1, 0, random_beat());
    for (int b = 0; b < BANK_BEATS; b++) add_host(2 * BANK_BEATS + 60, 1'b1, 0, b, random_beat());
    for (int b = 0; b < 8; b++) add_host(0, 1'b0, 0, 4 * b + 1, '0);
    add_host(0, 1'b0, 1, 7, '0);
    sel_at(4 * BANK_BEATS + 200, 1'b0);
    add_host(4 * BANK_BEATS + 210, 1'b1, 0, 0, random_beat());
    for (int b = 0; b < 8; b++) add_host(0, 1'b0, 1, 33 * b, '0);
    now = 4 * BANK_BEATS + 300;

    // every interpolation, offsets 0 and 7, both slots
    t   = 8 * now;
    for (int lm1 = 0; lm1 < 16; lm1++) begin
      for (int off = 0; off < 2; off++) begin
        slot = (lm1 + off) % SLOTS;
        t = slot_free_from(slot);
        if (t < 8 * now) t = 8 * now;
        t = ((t + 15) / 8) * 8 + (off != 0 ? 7 : 0);
        add_pulse(slot, t, $urandom_range(1, 260), $urandom_range(0, 255), lm1, random_amp(),
                  $urandom_range(2, 6));
      end
    end
    now = slot_last_end[0] > slot_last_end[1] ? slot_last_end[0] / 8 + 20 : slot_last_end[1] / 8 + 20;

    // back to back at the shortest spacing, one pulse ends and the next starts in one word
    for (int off = 0; off < 8; off += 7) begin
      for (int s = 0; s < SLOTS; s++) begin
        t = 8 * now + longint'(off) + 3 * s;
        for (int k = 0; k < 12; k++) begin
          add_pulse(s, t, 32, $urandom_range(0, 255), (k < 6) ? 0 : $urandom_range(0, 15),
                    random_amp(), 2);
          t += 32;
        end
      end
      now = t / 8 + 10;
    end

    // shortest spacing with the latest announcement, starts 4 or 5 words apart
    for (int s = 0; s < SLOTS; s++) begin
      t = 8 * now + 64'($urandom_range(0, 7));
      for (int k = 0; k < 60; k++) begin
        int gap;
        int lm1;
        gap = $urandom_range(32, 40);
        lm1 = ($urandom_range(0, 3) == 0) ? $urandom_range(1, 3) : 0;
        add_pulse(s, t, $urandom_range(gap - 3, gap), $urandom_range(0, 255), lm1, random_amp(), 2);
        t += longint'(gap);
      end
    end
    now = all_idle_cycle();

    // a long stream still fetching when the next pulse is announced at the last moment
    for (int s = 0; s < SLOTS; s++) begin
      t = 8 * now + 64'($urandom_range(0, 7));
      for (int k = 0; k < 40; k++) begin
        int len;
        len = $urandom_range(90, 300);
        add_pulse(s, t, len, $urandom_range(0, 255), 0, random_amp(), 2);
        t += longint'(len) + 64'($urandom_range(0, 9));
      end
    end
    now = all_idle_cycle();

    // long pulses on both slots with short ones between
    t   = 8 * now;
    add_pulse(0, t, 1500, 250, 0, random_amp(), 2);
    add_pulse(1, t + 5, 700, 17, 0, random_amp(), 3);
    add_pulse(1, t + 5 + 700, 40, 3, 0, random_amp(), 2);
    add_pulse(1, t + 5 + 740, 33, 201, 1, random_amp(), 2);
    add_pulse(1, t + 5 + 800, 600, 99, 2, random_amp(), 2);
    now = t / 8 + 250;

    // swap while busy: the request waits for an idle word
    t   = 8 * now;
    add_pulse(0, t + 1, 300, 10, 0, random_amp(), 4);
    add_pulse(1, t + 100, 400, 20, 3, random_amp(), 4);
    sel_at(now + 10, 1'b1);
    add_host(now + 12, 1'b1, 1, 40, random_beat());
    add_host(now + 12, 1'b0, 0, 40, '0);
    // one idle word, then a pulse announced during it
    t = t + 100 + 400 + 8;
    add_pulse(0, t + 8, 64, 30, 0, random_amp(), 3);
    add_pulse(1, t + 200, 80, 31, 1, random_amp(), 2);
    now = (t + 400) / 8;
    for (int b = 0; b < 16; b++) begin
      add_host(now, 1'b1, 0, $urandom_range(0, BANK_BEATS - 1), random_beat());
    end

    // swap while idle
    sel_at(now + 40, 1'b0);
    now = now + 60;
    t   = 8 * now;
    add_pulse(0, t + 2, 100, 30, 4, random_amp(), 2);
    add_pulse(1, t + 6, 100, 31, 5, random_amp(), 2);
    now = now + 40;

    // random traffic with host writes to the idle bank
    for (int k = 0; k < 400; k++) begin
      int lm1;
      int len;
      slot = $urandom_range(0, 1);
      lm1 = ($urandom_range(0, 2) == 0) ? 0 : $urandom_range(0, 15);
      len = ($urandom_range(0, 3) == 0) ? $urandom_range(1, 40) : $urandom_range(1, 400);
      t = slot_free_from(slot) + (($urandom_range(0, 2) == 0) ? 0 : 64'($urandom_range(0, 60)));
      if (t < 8 * now) t = 8 * now + 64'($urandom_range(0, 7));
      add_pulse(slot, t, len, $urandom_range(0, 255), lm1, random_amp(), $urandom_range(2, 5));
      if (k % 50 == 10) begin
        sel_at(t / 8, 1'(($urandom_range(0, 1))));
      end
      if (k % 3 == 0) begin
        add_host(t / 8, 1'($urandom_range(0, 1)), $urandom_range(0, 1), $urandom_range(
                 0, BANK_BEATS - 1), random_beat());
      end
    end

    // abort in mid-pulse, then new pulses
    now = all_idle_cycle() + 20;
    t   = 8 * now;
    add_pulse(0, t + 3, 900, 40, 0, random_amp(), 2);
    add_pulse(1, t + 6, 700, 41, 4, random_amp(), 3);
    abort_cycles.push_back(now + 30);
    truncate_at(now + 30);
    now = now + 42;
    t   = 8 * now;
    add_pulse(0, t + 7, 200, 42, 0, random_amp(), 2);
    add_pulse(1, t + 1, 300, 43, 1, random_amp(), 5);

    // abort during a long pulse, as the frame unit sends it: its word register still holds an
    // active word in the abort cycle, with a start on slot 1 and a notice on slot 0, and is
    // idle from the next cycle on. host accesses go on through the abort.
    now = all_idle_cycle() + 20;
    t   = 8 * now;
    add_pulse(0, t, 65535, 0, 15, 32'h4000, 2);
    begin
      longint  abort_at;
      notice_t notice;
      abort_at = now + 130;
      add_pulse(1, 8 * abort_at + 2, 500, 7, 0, random_amp(), 3);
      notice.cycle = abort_at;
      notice.last  = abort_at;
      notice.slot  = 0;
      notice.row   = 9;
      lost_notices.push_back(notice);
      for (int k = 0; k < 24; k++) begin
        add_host(abort_at - 6, 1'(k % 3 != 0), k % 2, $urandom_range(0, BANK_BEATS - 1),
                 random_beat());
      end
      abort_cycles.push_back(abort_at);
      truncate_at(abort_at + 1);
      now = abort_at + 3;
    end
    t = 8 * now;
    add_pulse(0, t + 8 * 2 + 5, 400, 60, 3, random_amp(), 2);
    add_pulse(1, t + 8 * 4, 120, 61, 0, random_amp(), 2);

    // timebase load: the first word after it cuts the pulses playing and the starts announced
    // in the two cycles before it, and new pulses start from the fourth word after it
    now = all_idle_cycle() + 20;
    t   = 8 * now;
    add_pulse(0, t + 3, 900, 44, 0, random_amp(), 2);
    add_pulse(1, t + 6, 700, 45, 5, random_amp(), 3);
    begin
      longint  cut_at;
      notice_t notice;
      cut_at = now + 37;
      notice.cycle = cut_at - 2;
      notice.last = cut_at - 1;
      notice.slot = 0;
      notice.row = 11;
      lost_notices.push_back(notice);
      notice.cycle = cut_at - 1;
      notice.last  = cut_at - 1;
      notice.slot  = 1;
      notice.row   = 12;
      lost_notices.push_back(notice);
      cut_cycles.push_back(cut_at);
      truncate_at(cut_at);
      now = cut_at + 4;
    end
    t = 8 * now;
    add_pulse(0, t + 1, 300, 46, 2, random_amp(), 2);
    add_pulse(1, t + 8 + 4, 200, 47, 0, random_amp(), 2);

    // a load while only an announced start waits
    now = all_idle_cycle() + 20;
    begin
      notice_t notice;
      notice.cycle = now - 1;
      notice.last  = now - 1;
      notice.slot  = 1;
      notice.row   = 13;
      lost_notices.push_back(notice);
      cut_cycles.push_back(now);
    end
    now = now + 4;
    t   = 8 * now;
    add_pulse(1, t + 7, 100, 48, 1, random_amp(), 2);

    // a load on the idle lane, with every slot gate closed, and pulses from the earliest word
    now = all_idle_cycle() + 20;
    idle_cut_cycle = now;
    cut_cycles.push_back(now);
    now = now + 4;
    t   = 8 * now;
    add_pulse(0, t, 80, 55, 0, random_amp(), 2);
    add_pulse(1, t + 3, 60, 56, 1, random_amp(), 2);

    // swaps pending across a load. the word before the cut still counts the pulses the load
    // cuts, the cut word counts none of them, so every swap here falls on the cut word. host
    // beats to both banks are issued every cycle around it.
    for (int hold = 0; hold < 3; hold++) begin
      longint  cut_at;
      notice_t notice;
      now = all_idle_cycle() + 20;
      t = 8 * now;
      cut_at = now + 37;
      if (hold == 0) add_pulse(0, t + 3, 900, 52, 0, random_amp(), 2);
      sel_at((hold == 0) ? now + 10 : cut_at - longint'(hold), 1'(model_sel_after() ^ 1));
      notice.cycle = (hold == 1) ? cut_at - 1 : cut_at - 2;
      notice.last  = cut_at - 1;
      notice.slot  = (hold == 1) ? 0 : 1;
      notice.row   = 14;
      lost_notices.push_back(notice);
      cut_cycles.push_back(cut_at);
      truncate_at(cut_at);
      for (int k = 0; k < 12; k++) begin
        add_host(cut_at - 5, 1'((k / 2) % 2), k % 2, $urandom_range(0, BANK_BEATS - 1),
                 random_beat());
      end
      now = cut_at + 4;
      t   = 8 * now;
      add_pulse(0, t + 5, 120, 53, 1, random_amp(), 2);
      add_pulse(1, t + 8 + 2, 90, 54, 0, random_amp(), 2);
    end

    // reset in mid-pulse with a swap pending, host access in the first cycle after it
    now = all_idle_cycle() + 20;
    t   = 8 * now;
    sel_at(now, 1'b1);
    sel_at(now + 5, 1'b0);
    sel_at(now + 10, 1'b1);
    add_pulse(0, t + 5, 600, 50, 0, random_amp(), 2);
    add_pulse(1, t + 2, 400, 51, 2, random_amp(), 2);
    reset_cycle = now + 40;
    truncate_at(reset_cycle);
    sel_at(reset_cycle, 1'b0);
    add_host(reset_cycle + 3, 1'b0, 1, 77, '0);
    add_host(reset_cycle + 3, 1'b1, 0, 78, random_beat());
    add_host(reset_cycle + 3, 1'b1, 1, 79, random_beat());
    add_host(reset_cycle + 3, 1'b0, 1, 79, '0);
    now = reset_cycle + 3;
    t   = 8 * now;
    add_pulse(0, t + 8 * 3, 150, 19, 0, random_amp(), 2);
    add_pulse(1, t + 8 * 3 + 4, 150, 19, 3, random_amp(), 2);
  endfunction

  // the frame unit stops describing pulses at an abort or reset
  function automatic void truncate_at(input longint c);
    foreach (pulses[k]) begin
      if (pulses[k].t < 8 * c && pulse_last(pulses[k]) >= 8 * c) begin
        pulses[k].cut = c;
        slot_last_end[pulses[k].slot] = 8 * c - 1;
      end
      if (pulses[k].prefetch_cycle <= c && pulses[k].t >= 8 * c) begin
        $fatal(1, "pulse announced across cycle %0d", c);
      end
    end
  endfunction

  function automatic void sort_pulses();
    foreach (pulses[k]) slot_pulses[pulses[k].slot].push_back(pulses[k]);
  endfunction

  // The premise of the idle load, every slot gate closed in the cycle before its cut word. It
  // reads the gate enables and is no check of the results. The loop has already counted the
  // cycle whose inputs are on the ports at this edge.
  always @(posedge clk) begin
    if (rst_n && cycle == idle_cut_cycle &&
        (u_dut.g_slot[0].env_clk_en || u_dut.g_slot[1].env_clk_en ||
         u_dut.g_slot[0].ctrl_clk_en || u_dut.g_slot[1].ctrl_clk_en)) begin
      $error("cycle %0d: slot clock gates open before the idle load", cycle - 1);
      errors++;
    end
  end

  // main loop
  int seed;

  initial begin
    // without +seed the simulator's own fixed seed applies
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    rst_n = 1'b0;
    abort_next = 1'b0;
    frame_env_word = '0;
    frame_env_prefetch = '0;
    host_lane_bank_sel = 1'b0;
    host_lane_mem = '0;
    model_active = 0;
    model_sel = 0;
    errors = 0;
    checked_samples = 0;
    refused_count = 0;
    host_active = 1'b0;
    host_held_rdata = '0;
    for (int k = 0; k < HOST_LATENCY; k++) host_pipe[k].active = 1'b0;
    end_cycle = 0;
    for (int b = 0; b < 2; b++) for (int p = 0; p < BANK_POINTS; p++) mem[b][p] = '0;
    for (int h = 0; h < HISTORY; h++) begin
      expect_i[h] = '0;
      expect_q[h] = '0;
      expect_valid[h] = '0;
    end
    build_scenario();
    sort_pulses();
    if ($test$plusargs("dump")) begin
      for (int s = 0; s < SLOTS; s++) begin
        for (int k = 0; k < slot_pulses[s].size(); k++) begin
          $display(
              "slot %0d pulse %0d t %0d (cycle %0d off %0d) len %0d row %0d interp %0d prefetch %0d",
              s, k, slot_pulses[s][k].t, slot_pulses[s][k].t / 8, slot_pulses[s][k].t % 8,
              slot_pulses[s][k].len, slot_pulses[s][k].row, slot_pulses[s][k].lm1 + 1,
              slot_pulses[s][k].prefetch_cycle);
        end
      end
      foreach (sel_events[k]) $display("sel %0d at %0d", sel_events[k].value, sel_events[k].cycle);
    end
    if (end_cycle + 10 >= 64'(MAX_CYCLES)) $fatal(1, "scenario too long");
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    cycle = 0;
    while (cycle < end_cycle + 20 || host_ops.size() > 0 || host_active) begin
      @(negedge clk);
      if (cycle >= 64'(ENV_LAT)) check_outputs(cycle);
      abort_next = is_abort(cycle + 1);
      if (cycle == reset_cycle) begin
        rst_n = 1'b0;
        model_active = 0;
      end
      if (cycle == reset_cycle + 3) rst_n = 1'b1;
      // inputs of this cycle
      while (sel_events.size() > 0 && sel_events[0].cycle <= cycle) begin
        model_sel = int'(sel_events.pop_front().value);
      end
      host_lane_bank_sel = 1'(model_sel);
      drive_word(cycle);
      drive_prefetch(cycle);
      compute_expect(cycle);
      host_step(cycle);
      if (model_sel != model_active && !frame_env_word[0].active && !frame_env_word[1].active &&
          !announced(
              cycle
          )) begin
        model_active = model_sel;
      end
      cycle++;
      if (cycle > 64'(MAX_CYCLES)) $fatal(1, "watchdog: no end after %0d cycles", cycle);
    end
    if (errors != 0) $display("%0d mismatches", errors);
    $display("checked %0d samples, %0d refused host accesses, %0d pulses", checked_samples,
             refused_count, pulses.size());
    if (errors != 0) $fatal(1, "%0d mismatches", errors);
    $display("PASS");
    $finish;
  end

endmodule
