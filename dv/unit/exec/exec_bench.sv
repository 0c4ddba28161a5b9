module exec_bench
  import tmg_pkg::*;
#(
    parameter int unsigned N_THR      = 8,
    parameter int unsigned N_OUT      = 8,
    parameter int unsigned N_RO       = 2,
    parameter int unsigned IMEM_DEPTH = 4096
) (
    input  logic clk,
    output logic done
);

  localparam int unsigned RANDOM_PHASES = 24;
  localparam int unsigned PHASE_CYCLES = 1500;
  localparam int unsigned REASONS = 14;
  localparam int unsigned LANES = 16;

  // bundle fields, from the interface manual
  localparam int unsigned OP_NOP = 0;
  localparam int unsigned OP_ADD = 1;
  localparam int unsigned OP_SEQ = 12;
  localparam int unsigned OP_BEQ = 16;
  // the branches from BEQ to JMP are drawn as one range, so BGEU is not named
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned OP_BGEU = 21;
  /* verilator lint_on UNUSEDPARAM */
  localparam int unsigned OP_JMP = 22;
  localparam int unsigned OP_BRR = 23;
  localparam int unsigned OP_WAIT = 24;
  localparam int unsigned OP_TNOW = 25;
  localparam int unsigned OP_TADD = 26;
  localparam int unsigned OP_TFROMM = 27;
  localparam int unsigned OP_TABS = 28;
  localparam int unsigned OP_HALT = 30;
  localparam int unsigned OP_WIDE = 31;

  localparam int unsigned T_NOP = 0;
  localparam int unsigned T_PLAY = 1;
  localparam int unsigned T_FRAME = 2;
  localparam int unsigned T_FREQ = 3;
  localparam int unsigned T_PHASE = 4;
  localparam int unsigned T_VZ = 5;
  localparam int unsigned T_ACQUIRE = 6;
  localparam int unsigned T_TIMER = 7;

  typedef struct packed {
    logic                redirect;
    logic                halt;
    logic                illegal;
    logic                timer;
    logic [THREAD_W-1:0] thread;
    logic [PC_W-1:0]     pc;
    logic [N_OUT-1:0]    lane_insert;
    logic [N_RO-1:0]     ro_insert;
    tq_entry_t           entry;
  } expect_t;

  logic rst_n;
  logic host_seq_abort;
  logic [TIME_W-1:0] host_timebase;
  issue_t sched_exec_issue;
  mload_t [N_THR-1:0] sched_exec_mload;
  thread_pulse_t sched_exec_start;
  redirect_t exec_redirect;
  thread_pulse_t exec_sched_halt;
  thread_pulse_t exec_sched_illegal;
  tq_entry_t exec_tq_entry;
  logic [N_OUT-1:0] exec_lane_insert;
  logic [N_RO-1:0] exec_ro_insert;
  thread_time_t exec_fb_timer;

  tmg_exec #(
      .N_THR     (N_THR),
      .N_OUT     (N_OUT),
      .N_RO      (N_RO),
      .IMEM_DEPTH(IMEM_DEPTH)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .host_seq_abort_i    (host_seq_abort),
      .host_timebase_i     (host_timebase),
      .sched_exec_issue_i  (sched_exec_issue),
      .sched_exec_mload_i  (sched_exec_mload),
      .sched_exec_start_i  (sched_exec_start),
      .exec_redirect_o     (exec_redirect),
      .exec_sched_halt_o   (exec_sched_halt),
      .exec_sched_illegal_o(exec_sched_illegal),
      .exec_tq_entry_o     (exec_tq_entry),
      .exec_lane_insert_o  (exec_lane_insert),
      .exec_ro_insert_o    (exec_ro_insert),
      .exec_fb_timer_o     (exec_fb_timer)
  );

  // random numbers
  logic [63:0] rng_state;

  function automatic logic [31:0] rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state[63:32];
  endfunction

  function automatic int unsigned below(int unsigned n);
    return rnd() % n;
  endfunction

  function automatic bit chance(int unsigned percent);
    return below(100) < percent;
  endfunction

  // model state
  logic [31:0] model_regs[N_THR][NUM_REGS];
  logic [TIME_W-1:0] model_t[N_THR];
  logic [TIME_W-1:0] model_m[N_THR];

  // scheduler side
  bit thread_running[N_THR];
  int thread_run_from[N_THR];
  int thread_last_issue[N_THR];
  int thread_blocked[N_THR];
  int thread_flag_cycle[N_THR];
  logic [PC_W-1:0] thread_pc[N_THR];
  int thread_last_rd[N_THR];

  int cycle;
  int errors;
  expect_t expect_now;
  expect_t expect_next;
  logic [TIME_W-1:0] timebase_prev;

  // stimulus control
  localparam int GEN_NONE = 0;
  localparam int GEN_BUNDLE = 1;
  localparam int GEN_QUIET = 2;
  localparam int GEN_ILLEGAL = 3;

  bit started;
  int reset_cycles;
  bit abort_request;
  int force_kind;
  int force_thread;
  int force_reason;
  bit random_issue;
  bit start_always;
  bit single_mode;
  int single_thread;

  // counts
  int count_issue;
  int count_kill;
  int count_redirect_taken;
  int count_redirect_not_taken;
  int count_halt;
  int count_timer;
  int count_mload;
  int count_mload_forward;
  int count_mload_multi;
  int count_start;
  int count_abort;
  int count_back_to_back;
  int count_tnow_jump;
  int count_reason[REASONS];
  int count_lane[LANES];

  // encoding functions
  function automatic logic [BUNDLE_W-1:0] put_ctl(logic [BUNDLE_W-1:0] b, int unsigned op,
                                                  int unsigned rd, int unsigned rs1, bit imm_sel,
                                                  logic [31:0] imm);
    b[127:123] = op[4:0];
    b[122:119] = rd[3:0];
    b[118:115] = rs1[3:0];
    b[114] = imm_sel;
    b[111:80] = imm;
    return b;
  endfunction

  function automatic logic [BUNDLE_W-1:0] put_timed(logic [BUNDLE_W-1:0] b, int unsigned op,
                                                    int unsigned lane, bit base_m, bit off_sel,
                                                    logic [17:0] offset);
    b[79:76] = op[3:0];
    b[75:72] = lane[3:0];
    b[71] = base_m;
    b[70] = off_sel;
    b[69:52] = offset;
    return b;
  endfunction

  function automatic logic [BUNDLE_W-1:0] put_play(
      logic [BUNDLE_W-1:0] b, int unsigned frame, logic [15:0] amp, bit amp_reg,
      int unsigned env_row, int unsigned interp_m1, logic [15:0] length);
    b[51:48] = frame[3:0];
    b[47:32] = amp;
    b[31] = amp_reg;
    b[29:22] = env_row[7:0];
    b[21:18] = interp_m1[3:0];
    b[15:0] = length;
    return b;
  endfunction

  function automatic logic [BUNDLE_W-1:0] put_frame(logic [BUNDLE_W-1:0] b, int unsigned frame,
                                                    bit from_reg, logic [39:0] value);
    b[51:48] = frame[3:0];
    b[47] = from_reg;
    b[39:0] = value;
    return b;
  endfunction

  function automatic logic [BUNDLE_W-1:0] put_acquire(logic [BUNDLE_W-1:0] b, logic [7:0] tones,
                                                      int unsigned row, bit no_wake,
                                                      logic [15:0] length);
    b[51:44] = tones;
    b[43:34] = row[9:0];
    b[33] = no_wake;
    b[15:0] = length;
    return b;
  endfunction

  function automatic int unsigned ctl_op(logic [BUNDLE_W-1:0] b);
    return 32'(b[127:123]);
  endfunction

  function automatic logic [31:0] sext16(logic [15:0] value);
    return {{16{value[15]}}, value};
  endfunction

  function automatic logic [TIME_W-1:0] sext32(logic [31:0] value);
    return {{(TIME_W - 32) {value[31]}}, value};
  endfunction

  // illegal list, first reason found
  function automatic int illegal_reason(logic [BUNDLE_W-1:0] b);
    int unsigned op = 32'(b[127:123]);
    int unsigned top = 32'(b[79:76]);
    int unsigned lane = 32'(b[75:72]);
    bit out_lane = lane < N_OUT;
    bit ro_lane = (lane >= 8) && (lane < 8 + N_RO);
    if (op inside {13, 14, 15, 29}) return 1;
    if (top >= 8) return 2;
    if ((op == OP_WIDE) != (top == T_FRAME)) return 3;
    if ((top == T_PLAY) && !out_lane) return 4;
    if ((top inside {T_FRAME, T_FREQ, T_PHASE, T_VZ}) && !out_lane && !ro_lane) return 5;
    if ((top inside {T_FRAME, T_FREQ, T_PHASE, T_VZ}) && ro_lane && (b[51:48] >= 8)) return 6;
    if ((top == T_ACQUIRE) && !ro_lane) return 7;
    if ((top == T_ACQUIRE) && (b[51:44] == 0)) return 8;
    if ((top == T_ACQUIRE) && (b[15:0] == 0)) return 9;
    if ((top == T_PLAY) && (b[15:0] == 0)) return 10;
    if ((op >= OP_BEQ) && (op <= OP_BRR) && (int'(b[107:96]) >= IMEM_DEPTH)) return 11;
    if ((op == OP_BRR) && (int'(b[118]) >= N_RO)) return 12;
    if ((op inside {OP_BRR, OP_WAIT}) && (top != T_NOP)) return 13;
    return 0;
  endfunction

  function automatic bit reason_possible(int reason);
    case (reason)
      4: return N_OUT < 16;
      11: return IMEM_DEPTH < 4096;
      12: return N_RO < 2;
      default: return (reason >= 1) && (reason < REASONS);
    endcase
  endfunction

  // model of one bundle in X1
  task automatic model_bundle(input int th, input logic [PC_W-1:0] pc, input bit pred,
                              input logic [BUNDLE_W-1:0] b,
                              input logic [TIME_W-1:0] timebase_dispatch, output expect_t e);
    int unsigned op = 32'(b[127:123]);
    int unsigned rd = 32'(b[122:119]);
    int unsigned rs1 = 32'(b[118:115]);
    bit imm_sel = b[114];
    logic [31:0] imm = b[111:80];
    int unsigned top = 32'(b[79:76]);
    int unsigned lane = 32'(b[75:72]);
    bit base_m = b[71];
    bit off_sel = b[70];
    logic [17:0] offset = b[69:52];
    logic [31:0] a;
    logic [31:0] src2;
    logic [31:0] src2_branch;
    logic [31:0] result;
    logic [TIME_W-1:0] base;
    logic [TIME_W-1:0] stamp;
    logic [PC_W-1:0] target;
    bit taken;
    bit queued;
    int reason;
    tq_play_t play;
    tq_frame_t frame;
    tq_acq_t acq;
    e = '0;
    e.thread = th[THREAD_W-1:0];
    reason = illegal_reason(b);
    if (reason != 0) begin
      e.illegal = 1'b1;
      count_reason[reason]++;
      return;
    end

    // operands before any write of this bundle
    a = model_regs[th][rs1];
    src2 = imm_sel ? imm : model_regs[th][imm[3:0]];
    src2_branch = imm_sel ? sext16(imm[15:0]) : model_regs[th][imm[3:0]];
    base = base_m ? model_m[th] : model_t[th];
    stamp = base +
        (off_sel ? sext32(model_regs[th][offset[3:0]]) : {{(TIME_W - 18) {offset[17]}}, offset});

    // timed operation
    queued = 1'b0;
    e.entry.time_stamp = stamp;
    e.entry.thread = th[THREAD_W-1:0];
    e.entry.op = timed_op_e'(top[3:0]);
    e.entry.frame = '0;
    e.entry.data = '0;
    play = '0;
    frame = '0;
    acq = '0;
    case (top)
      T_PLAY: begin
        play.amp = b[31] ? model_regs[th][b[35:32]][15:0] : b[47:32];
        play.env_row = b[29:22];
        play.interp_m1 = b[21:18];
        play.length = b[15:0];
        e.entry.frame = b[51:48];
        e.entry.data = TQ_DATA_W'(play);
        queued = 1'b1;
      end
      T_FRAME, T_FREQ, T_PHASE, T_VZ: begin
        if (top == T_FRAME) begin
          frame.freq  = b[39:0];
          frame.phase = b[119:80];
        end else if (top == T_FREQ) begin
          frame.freq = b[39:0];
        end else if (top == T_PHASE) begin
          frame.phase = b[39:0];
        end else begin
          frame.phase = b[47] ? {model_regs[th][b[3:0]], 8'h00} : b[39:0];
        end
        e.entry.frame = b[51:48];
        e.entry.data = frame;
        queued = 1'b1;
      end
      T_ACQUIRE: begin
        acq.tones = b[51:44];
        acq.weight_row = b[43:34];
        acq.no_wake = b[33];
        acq.length = b[15:0];
        e.entry.data = TQ_DATA_W'(acq);
        queued = 1'b1;
      end
      T_TIMER: begin
        e.timer = 1'b1;
        count_timer++;
      end
      default: ;
    endcase
    if (queued) begin
      if (lane < 8) e.lane_insert[lane] = 1'b1;
      else e.ro_insert[lane-8] = 1'b1;
      count_lane[lane]++;
    end
    if (!queued && !e.timer) e.entry = '0;

    // control operation
    target = b[107:96];
    taken  = 1'b0;
    case (op)
      1: result = a + src2;
      2: result = a - src2;
      3: result = a & src2;
      4: result = a | src2;
      5: result = a ^ src2;
      6: result = a << src2[4:0];
      7: result = a >> src2[4:0];
      8: result = $unsigned($signed(a) >>> src2[4:0]);
      9: result = src2;
      10: result = {31'd0, $signed(a) < $signed(src2)};
      11: result = {31'd0, a < src2};
      12: result = {31'd0, a == src2};
      16: taken = a == src2_branch;
      17: taken = a != src2_branch;
      18: taken = $signed(a) < $signed(src2_branch);
      19: taken = $signed(a) >= $signed(src2_branch);
      20: taken = a < src2_branch;
      21: taken = a >= src2_branch;
      22: taken = 1'b1;
      OP_TNOW: model_t[th] = timebase_dispatch + sext32(src2);
      OP_TADD: model_t[th] = model_t[th] + sext32(src2);
      OP_TFROMM: model_t[th] = model_m[th] + sext32(src2);
      OP_TABS: model_t[th] = {{(TIME_W - 32) {1'b0}}, src2};
      OP_HALT: begin
        e.halt = 1'b1;
        count_halt++;
      end
      default: ;
    endcase
    if ((op >= OP_ADD) && (op <= OP_SEQ)) begin
      model_regs[th][rd] = result;
    end
    if ((op >= OP_BEQ) && (op <= OP_JMP) && (taken != pred)) begin
      e.redirect = 1'b1;
      e.pc = taken ? target : PC_W'((int'(pc) + 1) % IMEM_DEPTH);
      if (taken) count_redirect_taken++;
      else count_redirect_not_taken++;
    end
  endtask

  task automatic model_start(input int th);
    for (int r = 0; r < NUM_REGS; r++) model_regs[th][r] = '0;
    model_t[th] = '0;
    model_m[th] = '0;
  endtask

  // bundle generation
  function automatic int unsigned pick_reg(int th);
    if (chance(40) && (thread_last_rd[th] >= 0)) return thread_last_rd[th];
    if (chance(80)) return below(4);
    return below(NUM_REGS);
  endfunction

  function automatic logic [31:0] pick_value();
    case (below(
        6
    ))
      0: return 32'(below(64)) - 32'd32;
      1: return 32'(below(32));
      2: begin
        case (below(
            6
        ))
          0: return 32'h0000_0000;
          1: return 32'h0000_0001;
          2: return 32'h7fff_ffff;
          3: return 32'h8000_0000;
          4: return 32'hffff_ffff;
          default: return 32'h0000_0020;
        endcase
      end
      3: return sext16(16'(rnd()));
      default: return rnd();
    endcase
  endfunction

  function automatic logic [BUNDLE_W-1:0] legal_timed(logic [BUNDLE_W-1:0] b, int th,
                                                      int unsigned top);
    int unsigned lane;
    bit on_ro;
    logic [17:0] offset;
    offset = chance(50) ? 18'(below(4096)) : 18'(rnd());
    if (chance(30)) offset[3:0] = 4'(pick_reg(th));
    on_ro = (top != T_PLAY) && (chance(30) || (top == T_ACQUIRE));
    lane  = on_ro ? 8 + below(N_RO) : below(N_OUT);
    if (top inside {T_NOP, T_TIMER}) lane = below(16);
    b = put_timed(b, top, lane, chance(30), chance(30), offset);
    case (top)
      T_PLAY: begin
        b = put_play(b, below(16), 16'(rnd()), chance(40), below(256), below(16),
                     16'(1 + below(65535)));
        if (b[31] && chance(50)) b[35:32] = 4'(pick_reg(th));
      end
      T_FRAME, T_FREQ, T_PHASE, T_VZ: begin
        b = put_frame(b, on_ro ? below(8) : below(16), chance(40), {8'(rnd()), rnd()});
        if (b[47] && chance(50)) b[3:0] = 4'(pick_reg(th));
      end
      T_ACQUIRE: begin
        b = put_acquire(b, 8'(1 + below(255)), below(1024), chance(50), 16'(1 + below(65535)));
      end
      default: ;
    endcase
    return b;
  endfunction

  function automatic logic [BUNDLE_W-1:0] legal_ctl(logic [BUNDLE_W-1:0] b, int th,
                                                    logic [PC_W-1:0] pc, output bit pred);
    int unsigned choice = below(100);
    int unsigned op;
    int unsigned rd = pick_reg(th);
    logic [31:0] imm = pick_value();
    bit imm_sel = chance(50);
    pred = 1'b0;
    if (!imm_sel) imm[3:0] = 4'(pick_reg(th));
    if (choice < 48) op = 1 + below(12);
    else if (choice < 58) op = OP_TNOW + below(4);
    else if (choice < 74) op = OP_BEQ + below(6);
    else if (choice < 77) op = OP_JMP;
    else if (choice < 78) op = OP_HALT;
    else op = OP_NOP;
    if ((op >= OP_BEQ) && (op <= OP_JMP)) begin
      imm[27:16] = 12'(below(IMEM_DEPTH));
      pred = (op == OP_JMP) || (imm[27:16] <= pc);
      if (chance(10)) pred = !pred;
    end
    b = put_ctl(b, op, rd, pick_reg(th), imm_sel, imm);
    return b;
  endfunction

  task automatic gen_bundle(input int th, input logic [PC_W-1:0] pc, output logic [BUNDLE_W-1:0] b,
                            output bit pred);
    int unsigned choice = below(100);
    int unsigned top;
    b = {rnd(), rnd(), rnd(), rnd()};
    if (choice < 30) top = T_NOP;
    else if (choice < 50) top = T_PLAY;
    else if (choice < 57) top = T_FRAME;
    else if (choice < 72) top = T_FREQ + below(3);
    else if (choice < 82) top = T_ACQUIRE;
    else if (choice < 89) top = T_TIMER;
    else top = T_NOP;
    b = legal_ctl(b, th, pc, pred);
    b = legal_timed(b, th, top);
    if (top == T_FRAME) begin
      b[127:123] = 5'(OP_WIDE);
      pred = 1'b0;
    end
    if ((ctl_op(b) >= OP_ADD) && (ctl_op(b) <= OP_SEQ)) thread_last_rd[th] = 32'(b[122:119]);
  endtask

  // a bundle that is illegal for one reason only
  task automatic gen_illegal(input int th, input int reason, output logic [BUNDLE_W-1:0] b);
    // an illegal bundle is never predicted, so the prediction is dropped
    /* verilator lint_off UNUSEDSIGNAL */
    bit pred;
    /* verilator lint_on UNUSEDSIGNAL */
    int unsigned top;
    b = {rnd(), rnd(), rnd(), rnd()};
    b = legal_ctl(b, th, '0, pred);
    if (ctl_op(b) inside {[OP_BEQ : OP_JMP]}) b[127:123] = 5'(OP_ADD);
    case (reason)
      2, 11, 12: top = T_NOP;
      3: top = chance(50) ? T_PLAY : T_FRAME;
      5, 6: top = T_FREQ + below(3);
      7, 8, 9: top = T_ACQUIRE;
      default: top = T_PLAY;
    endcase
    b = legal_timed(b, th, top);
    case (reason)
      1: begin
        b[127:123] = 5'(chance(75) ? 13 + below(3) : 29);
      end
      2: begin
        b[79:76] = 4'(8 + below(8));
      end
      3: begin
        if (top == T_PLAY) b[127:123] = 5'(OP_WIDE);
      end
      4: begin
        b[75:72] = 4'(N_OUT + below(16 - N_OUT));
      end
      5: begin
        b[75:72] = chance(50) && (N_OUT < 8) ? 4'(N_OUT + below(8 - N_OUT)) :
            4'(8 + N_RO + below(8 - N_RO));
      end
      6: begin
        b[75:72] = 4'(8 + below(N_RO));
        b[51:48] = 4'(8 + below(8));
      end
      7: begin
        b[75:72] = chance(50) ? 4'(below(8)) : 4'(8 + N_RO + below(8 - N_RO));
      end
      8: begin
        b[51:44] = '0;
      end
      9: begin
        b[15:0] = '0;
      end
      10: begin
        b[15:0] = '0;
      end
      11: begin
        b[127:123] = 5'(OP_BEQ + below(8));
        b[107:96]  = 12'(IMEM_DEPTH + below(4096 - IMEM_DEPTH));
      end
      12: begin
        b[127:123] = 5'(OP_BRR);
        b[118] = 1'b1;
        b[107:96] = 12'(below(IMEM_DEPTH));
      end
      default: begin
        b[127:123] = 5'(chance(50) ? OP_BRR : OP_WAIT);
        b[118] = 1'b0;
        b[107:96] = 12'(below(IMEM_DEPTH));
      end
    endcase
  endtask

  // output check against the model
  task automatic check_outputs();
    bit any_insert;
    any_insert = (expect_now.lane_insert != 0) || (expect_now.ro_insert != 0);
    if (exec_lane_insert !== expect_now.lane_insert || exec_ro_insert !== expect_now.ro_insert) begin
      $error("cycle %0d: insert lanes %b/%b, expected %b/%b", cycle, exec_lane_insert,
             exec_ro_insert, expect_now.lane_insert, expect_now.ro_insert);
      errors++;
    end else if (any_insert && (exec_tq_entry !== expect_now.entry)) begin
      $error("cycle %0d: entry %h, expected %h", cycle, exec_tq_entry, expect_now.entry);
      errors++;
    end
    if (exec_fb_timer.valid !== expect_now.timer) begin
      $error("cycle %0d: timer valid %b, expected %b", cycle, exec_fb_timer.valid,
             expect_now.timer);
      errors++;
    end else if (expect_now.timer && ((exec_fb_timer.thread !== expect_now.thread) ||
                                      (exec_fb_timer.time_stamp !== expect_now.entry.time_stamp))) begin
      $error("cycle %0d: timer %0d/%h, expected %0d/%h", cycle, exec_fb_timer.thread,
             exec_fb_timer.time_stamp, expect_now.thread, expect_now.entry.time_stamp);
      errors++;
    end
    if (exec_redirect.valid !== expect_now.redirect) begin
      $error("cycle %0d: redirect valid %b, expected %b", cycle, exec_redirect.valid,
             expect_now.redirect);
      errors++;
    end else if (expect_now.redirect && ((exec_redirect.thread !== expect_now.thread) ||
                                         (exec_redirect.pc !== expect_now.pc))) begin
      $error("cycle %0d: redirect %0d/%0d, expected %0d/%0d", cycle, exec_redirect.thread,
             exec_redirect.pc, expect_now.thread, expect_now.pc);
      errors++;
    end
    if ((exec_sched_halt.valid !== expect_now.halt) ||
        (expect_now.halt && (exec_sched_halt.thread !== expect_now.thread))) begin
      $error("cycle %0d: halt %b/%0d, expected %b/%0d", cycle, exec_sched_halt.valid,
             exec_sched_halt.thread, expect_now.halt, expect_now.thread);
      errors++;
    end
    if ((exec_sched_illegal.valid !== expect_now.illegal) ||
        (expect_now.illegal && (exec_sched_illegal.thread !== expect_now.thread))) begin
      $error("cycle %0d: illegal %b/%0d, expected %b/%0d", cycle, exec_sched_illegal.valid,
             exec_sched_illegal.thread, expect_now.illegal, expect_now.thread);
      errors++;
    end
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  function automatic bit flagged(expect_t e, int th);
    return (e.redirect || e.halt || e.illegal) && (int'(e.thread) == th);
  endfunction

  function automatic bit quiet(int th);
    return (thread_last_issue[th] < cycle - 2) && (thread_flag_cycle[th] != cycle - 1);
  endfunction

  // one cycle, driven between clock edges
  task automatic step();
    bit abort;
    int gen_kind;
    int reason;
    int th;
    int start_th;
    bit start_free;
    int loads;
    logic [BUNDLE_W-1:0] b;
    bit pred;
    bit issue;
    issue_t next_issue;
    mload_t [N_THR-1:0] next_mload;
    thread_pulse_t next_start;
    expect_t e;

    @(negedge clk);
    if (reset_cycles > 0) begin
      rst_n = 1'b0;
      sched_exec_issue = '0;
      sched_exec_mload = '0;
      sched_exec_start = '0;
      host_seq_abort = 1'b0;
      expect_next = '0;
      for (int t = 0; t < N_THR; t++) begin
        thread_running[t] = 1'b0;
        thread_last_issue[t] = -100;
        thread_flag_cycle[t] = -100;
        for (int r = 0; r < NUM_REGS; r++) model_regs[t][r] = '0;
      end
      reset_cycles--;
      return;
    end
    rst_n = 1'b1;
    abort = abort_request;
    abort_request = 1'b0;
    cycle++;
    expect_now = expect_next;
    if (rst_n) check_outputs();

    // timebase, with an occasional load
    timebase_prev = host_timebase;
    if (chance(1) && random_issue) host_timebase = {16'(rnd()), 29'(rnd() >> 3), 3'b000};
    else host_timebase = host_timebase + TIME_W'(8);

    // start one stopped thread
    next_start = '0;
    start_th   = (force_kind != GEN_NONE) ? force_thread : below(N_THR);
    start_free = !abort && !thread_running[start_th] && quiet(start_th);
    if (start_free && chance(((force_kind != GEN_NONE) || start_always) ? 100 : 40)) begin
      next_start = '{valid: 1'b1, thread: start_th[THREAD_W-1:0]};
    end
    start_always = 1'b0;

    // issue, blind to this cycle's flags as a real dispatch is
    next_issue = '0;
    issue = 1'b0;
    gen_kind = GEN_BUNDLE;
    reason = 1 + below(REASONS - 1);
    if (force_kind != GEN_NONE) begin
      th = force_thread;
      gen_kind = force_kind;
      reason = force_reason;
      issue = thread_running[th] && (thread_run_from[th] <= cycle) && (thread_blocked[th] != cycle);
      if (issue) force_kind = GEN_NONE;
    end else if (random_issue) begin
      th = single_mode ? (chance(90) ? single_thread : below(N_THR)) : below(N_THR);
      issue = thread_running[th] && (thread_run_from[th] <= cycle) && (thread_blocked[th] != cycle) &&
              chance(single_mode ? 95 : 85);
      if (chance(1)) gen_kind = GEN_ILLEGAL;
    end
    pred = 1'b0;
    b = '0;
    if (issue) begin
      if (gen_kind == GEN_ILLEGAL) gen_illegal(th, reason, b);
      else gen_bundle(th, thread_pc[th], b, pred);
      if ((gen_kind == GEN_QUIET) && (ctl_op(b) inside {[OP_BEQ : OP_JMP], OP_HALT}))
        b[127:123] = 5'(OP_NOP);
    end
    if (issue && !(ctl_op(b) inside {[OP_BEQ : OP_JMP]})) pred = 1'b0;
    if (issue && next_start.valid && (int'(next_start.thread) == th)) issue = 1'b0;

    // m loads for quiet running threads, any number per cycle
    next_mload = '0;
    for (int t = 0; t < N_THR; t++) begin
      bit loadable;
      loadable = !abort && thread_running[t] && quiet(t) && (thread_run_from[t] < cycle);
      if (loadable && chance(6)) next_mload[t] = '{valid: 1'b1, time_stamp: {16'(rnd()), rnd()}};
    end

    if (issue) begin
      next_issue = '{
          valid: 1'b1,
          thread: th[THREAD_W-1:0],
          pc: thread_pc[th],
          pred_taken: pred,
          bundle: b
      };
      if (thread_last_issue[th] == cycle - 1) count_back_to_back++;
      thread_last_issue[th] = cycle;
      thread_pc[th] = pred ? b[107:96] : PC_W'((int'(thread_pc[th]) + 1) % IMEM_DEPTH);
      count_issue++;
    end

    // flags now valid, seen by the scheduler
    if (expect_now.redirect || expect_now.halt || expect_now.illegal) begin
      th = int'(expect_now.thread);
      thread_flag_cycle[th] = cycle;
      thread_blocked[th] = cycle + 1;
      if (expect_now.redirect) thread_pc[th] = expect_now.pc;
      else thread_running[th] = 1'b0;
    end

    // model
    loads = 0;
    for (int t = 0; t < N_THR; t++) begin
      if (!next_mload[t].valid) continue;
      model_m[t] = next_mload[t].time_stamp;
      count_mload++;
      loads++;
      if (issue && (t == int'(next_issue.thread))) count_mload_forward++;
    end
    if (loads > 1) count_mload_multi++;
    expect_next = '0;
    if (issue) begin
      if (abort || flagged(expect_now, int'(next_issue.thread))) begin
        count_kill++;
      end else begin
        if ((ctl_op(b) == OP_TNOW) && (timebase_prev != host_timebase - TIME_W'(8)))
          count_tnow_jump++;
        model_bundle(int'(next_issue.thread), next_issue.pc, pred, b, timebase_prev, e);
        expect_next = e;
      end
    end
    if (next_start.valid) begin
      model_start(start_th);
      thread_running[start_th] = 1'b1;
      thread_run_from[start_th] = cycle + 1;
      thread_pc[start_th] = PC_W'(below(IMEM_DEPTH));
      thread_last_rd[start_th] = -1;
      count_start++;
    end
    if (abort) begin
      expect_next = '0;
      for (int t = 0; t < N_THR; t++) thread_running[t] = 1'b0;
      count_abort++;
    end

    // drive
    sched_exec_issue = next_issue;
    sched_exec_mload = next_mload;
    sched_exec_start = next_start;
    host_seq_abort   = abort;
  endtask

  task automatic run_forced(input int th, input int kind, input int reason);
    force_thread = th;
    force_reason = reason;
    force_kind   = kind;
    wait (force_kind == GEN_NONE);
  endtask

  initial begin
    wait (started);
    forever step();
  end

  initial begin
    int seed;
    bit missing;

    done = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 64'h9e37_79b9_7f4a_7c15 ^ 64'(seed) ^ 64'(N_THR * 1000 + N_OUT);
    void'(rnd());
    errors = 0;
    cycle = 0;
    force_kind = GEN_NONE;
    force_thread = 0;
    force_reason = 0;
    abort_request = 1'b0;
    reset_cycles = 0;
    random_issue = 1'b0;
    start_always = 1'b0;
    single_mode = 1'b0;
    single_thread = 0;
    count_issue = 0;
    count_kill = 0;
    count_redirect_taken = 0;
    count_redirect_not_taken = 0;
    count_halt = 0;
    count_timer = 0;
    count_mload = 0;
    count_mload_forward = 0;
    count_mload_multi = 0;
    count_start = 0;
    count_abort = 0;
    count_back_to_back = 0;
    count_tnow_jump = 0;
    for (int r = 0; r < REASONS; r++) count_reason[r] = 0;
    for (int l = 0; l < LANES; l++) count_lane[l] = 0;
    for (int t = 0; t < N_THR; t++) begin
      thread_running[t] = 1'b0;
      thread_run_from[t] = 0;
      thread_last_issue[t] = -100;
      thread_blocked[t] = -1;
      thread_flag_cycle[t] = -100;
      thread_pc[t] = '0;
      thread_last_rd[t] = -1;
    end
    expect_next = '0;
    host_timebase = '0;
    sched_exec_issue = '0;
    sched_exec_mload = '0;
    sched_exec_start = '0;
    host_seq_abort = 1'b0;
    rst_n = 1'b0;
    reset_cycles = 3;
    started = 1'b1;

    // every illegal case, each followed by a younger bundle that must die
    for (int reason = 1; reason < REASONS; reason++) begin
      if (reason_possible(reason)) begin
        automatic int th = below(N_THR);
        run_forced(th, GEN_QUIET, 0);
        run_forced(th, GEN_ILLEGAL, reason);
        run_forced(th, GEN_BUNDLE, 0);
        repeat (3) @(posedge clk);
      end
    end

    // random traffic, one abort every fourth phase and one reset
    random_issue = 1'b1;
    for (int phase = 0; phase < RANDOM_PHASES; phase++) begin
      single_mode   = (phase % 2) == 0;
      single_thread = below(N_THR);
      for (int c = 0; c < PHASE_CYCLES; c++) begin
        @(posedge clk);
        if ((c == PHASE_CYCLES / 2) && (phase % 4 == 1)) abort_request = 1'b1;
      end
      if (phase == RANDOM_PHASES / 2) begin
        reset_cycles = 2;
        wait (reset_cycles == 0);
        start_always = 1'b1;
        @(posedge clk);
      end
    end
    random_issue = 1'b0;
    repeat (4) @(posedge clk);

    // coverage of the cases that matter
    missing = 1'b0;
    for (int reason = 1; reason < REASONS; reason++) begin
      if (reason_possible(reason) && (count_reason[reason] == 0)) begin
        $error("illegal case %0d never seen", reason);
        missing = 1'b1;
      end
    end
    for (int l = 0; l < N_OUT; l++) if (count_lane[l] == 0) missing = 1'b1;
    for (int r = 0; r < N_RO; r++) if (count_lane[8+r] == 0) missing = 1'b1;
    if ((count_kill < 10) || (count_redirect_taken == 0) || (count_redirect_not_taken == 0) ||
        (count_halt == 0) || (count_timer == 0) || (count_mload_forward == 0) || (count_mload_multi == 0) ||
        (count_abort == 0) ||
        (count_back_to_back < 1000) || (count_tnow_jump == 0)) begin
      missing = 1'b1;
    end
    $display("build %0d threads, %0d lanes, %0d readout lanes", N_THR, N_OUT, N_RO);
    $display("issued %0d, back to back %0d, killed %0d, redirects %0d/%0d, halts %0d, timers %0d",
             count_issue, count_back_to_back, count_kill, count_redirect_taken,
             count_redirect_not_taken, count_halt, count_timer);
    $display("m loads %0d (%0d forwarded, %0d cycles with several), starts %0d, aborts %0d",
             count_mload, count_mload_forward, count_mload_multi, count_start, count_abort);
    $display("tnow after load %0d", count_tnow_jump);
    if (missing) $error("coverage goal missed");
    if (errors != 0 || missing) $fatal(1, "%0d errors", errors);
    done = 1'b1;
  end

endmodule
