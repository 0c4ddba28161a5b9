module tmg_exec
  import tmg_pkg::*;
#(
    parameter int unsigned N_THR      = 8,
    parameter int unsigned N_OUT      = 8,
    parameter int unsigned N_RO       = 2,
    parameter int unsigned IMEM_DEPTH = 4096
) (
    input logic              clk,
    input logic              rst_n,
    input logic              host_seq_abort_i,
    input logic [TIME_W-1:0] host_timebase_i,

    input issue_t                    sched_exec_issue_i,
    input mload_t        [N_THR-1:0] sched_exec_mload_i,
    input thread_pulse_t             sched_exec_start_i,

    output redirect_t     exec_redirect_o,
    output thread_pulse_t exec_sched_halt_o,
    output thread_pulse_t exec_sched_illegal_o,

    output tq_entry_t                exec_tq_entry_o,
    output logic         [N_OUT-1:0] exec_lane_insert_o,
    output logic         [ N_RO-1:0] exec_ro_insert_o,
    output thread_time_t             exec_fb_timer_o
);

  localparam int unsigned THREAD_SEL_W = (N_THR > 1) ? $clog2(N_THR) : 1;
  localparam int unsigned IMEM_PC_W = $clog2(IMEM_DEPTH);

  // register read ports
  localparam int unsigned READ_PORTS = 4;
  localparam int unsigned READ_RS1 = 0;
  localparam int unsigned READ_RS2 = 1;
  localparam int unsigned READ_OFFSET = 2;
  localparam int unsigned READ_VALUE = 3;

  // vz from a register lands in phase bits [39:8]
  localparam int unsigned VZ_REG_SHIFT = PHASE_W - REG_W;

  // X1 fields, reserved bits are ignored
  issue_t                                           x1_issue;
  bundle_t                                          x1_bundle;
  /* verilator lint_off UNUSEDSIGNAL */
  ctl_field_t                                       x1_ctl;
  timed_field_t                                     x1_timed;
  play_payload_t                                    x1_play;
  frame_payload_t                                   x1_frame;
  acq_payload_t                                     x1_acq;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [THREAD_SEL_W-1:0]                x1_thread_sel;
  logic           [        PC_W-1:0]                x1_target;
  logic           [     PHASE_W-1:0]                x1_wide_phase;

  // X1 kill and commit
  logic                                             x2_flush;
  logic                                             x1_kill;
  logic                                             x1_live;
  logic                                             x1_illegal;
  logic                                             x1_commit;

  // control decode
  logic                                             ctl_alu;
  logic                                             ctl_branch;
  logic                                             ctl_jump;
  logic                                             ctl_result_branch;
  logic                                             ctl_sched_only;
  logic                                             ctl_time;
  logic                                             ctl_halt;
  logic                                             ctl_wide;
  logic                                             ctl_reserved;

  // timed decode
  logic                                             timed_reserved;
  logic                                             timed_nop;
  logic                                             timed_play;
  logic                                             timed_frame;
  logic                                             timed_frame_op;
  logic                                             timed_acquire;
  logic                                             timed_timer;
  logic                                             timed_queued;
  logic                                             lane_is_out;
  logic                                             lane_is_ro;

  // operands
  logic           [  READ_PORTS-1:0][REG_IDX_W-1:0] read_index;
  logic           [  READ_PORTS-1:0][    REG_W-1:0] read_data;
  logic           [       REG_W-1:0]                operand_a;
  logic           [       REG_W-1:0]                operand_src2;
  logic           [       REG_W-1:0]                operand_b;
  logic                                             compare_eq;
  logic                                             compare_lt;
  logic                                             compare_ltu;
  logic           [       REG_W-1:0]                alu_result;
  logic                                             branch_taken;
  logic                                             branch_mispredict;
  logic           [   IMEM_PC_W-1:0]                branch_next_index;
  logic           [        PC_W-1:0]                branch_next_pc;
  logic           [        PC_W-1:0]                redirect_pc;

  // time
  logic           [      TIME_W-1:0]                timebase_q1;
  logic           [       N_THR-1:0][   TIME_W-1:0] time_t_q;
  logic           [       N_THR-1:0][   TIME_W-1:0] time_m_q;
  logic           [      TIME_W-1:0]                time_t_x1;
  logic           [      TIME_W-1:0]                time_m_x1;
  logic           [      TIME_W-1:0]                time_ctl_base;
  logic           [      TIME_W-1:0]                time_ctl_addend;
  logic           [      TIME_W-1:0]                time_ctl_next;
  logic           [      TIME_W-1:0]                stamp_base;
  logic           [      TIME_W-1:0]                stamp_offset;
  logic           [      TIME_W-1:0]                stamp_time;

  // queue entry
  logic           [     FRAME_W-1:0]                entry_frame_x1;
  logic           [   TQ_DATA_W-1:0]                entry_data_x1;
  tq_play_t                                         entry_play_x1;
  tq_frame_t                                        entry_frame_data_x1;
  tq_acq_t                                          entry_acq_x1;
  logic           [       N_OUT-1:0]                lane_insert_x1;
  logic           [        N_RO-1:0]                ro_insert_x1;

  // X2 registers
  logic                                             redirect_valid_q2;
  logic                                             halt_valid_q2;
  logic                                             illegal_valid_q2;
  logic                                             timer_valid_q2;
  logic           [       N_OUT-1:0]                lane_insert_q2;
  logic           [        N_RO-1:0]                ro_insert_q2;
  logic           [    THREAD_W-1:0]                thread_q2;
  logic           [        PC_W-1:0]                redirect_pc_q2;
  logic           [      TIME_W-1:0]                entry_time_q2;
  timed_op_e                                        entry_op_q2;
  logic           [     FRAME_W-1:0]                entry_frame_q2;
  logic           [   TQ_DATA_W-1:0]                entry_data_q2;

  // fields
  assign x1_issue = sched_exec_issue_i;
  assign x1_bundle = bundle_t'(x1_issue.bundle);
  assign x1_ctl = x1_bundle.ctl;
  assign x1_timed = x1_bundle.timed;
  assign x1_play = play_payload_t'(x1_timed.payload);
  assign x1_frame = frame_payload_t'(x1_timed.payload);
  assign x1_acq = acq_payload_t'(x1_timed.payload);
  assign x1_thread_sel = x1_issue.thread[THREAD_SEL_W-1:0];
  assign x1_target = x1_ctl.imm[BRANCH_TARGET_LSB+:PC_W];
  assign x1_wide_phase = x1_issue.bundle[TIMED_FIELD_W+:PHASE_W];

  // control decode
  always_comb begin
    ctl_alu = 1'b0;
    ctl_branch = 1'b0;
    ctl_jump = 1'b0;
    ctl_result_branch = 1'b0;
    ctl_sched_only = 1'b0;
    ctl_time = 1'b0;
    ctl_halt = 1'b0;
    ctl_wide = 1'b0;
    ctl_reserved = 1'b0;
    case (x1_ctl.op)
      CTL_NOP: ;
      CTL_ADD, CTL_SUB, CTL_AND, CTL_OR, CTL_XOR, CTL_SLL, CTL_SRL, CTL_SRA, CTL_MOV, CTL_SLT,
      CTL_SLTU, CTL_SEQ:
      ctl_alu = 1'b1;
      CTL_BEQ, CTL_BNE, CTL_BLT, CTL_BGE, CTL_BLTU, CTL_BGEU: ctl_branch = 1'b1;
      CTL_JMP: ctl_jump = 1'b1;
      CTL_BRR: begin
        ctl_result_branch = 1'b1;
        ctl_sched_only = 1'b1;
      end
      CTL_WAIT: ctl_sched_only = 1'b1;
      CTL_TNOW, CTL_TADD, CTL_TFROMM, CTL_TABS: ctl_time = 1'b1;
      CTL_HALT: ctl_halt = 1'b1;
      CTL_WIDE: ctl_wide = 1'b1;
      default: ctl_reserved = 1'b1;
    endcase
  end

  // timed decode
  always_comb begin
    timed_reserved = 1'b0;
    timed_nop = 1'b0;
    timed_play = 1'b0;
    timed_frame = 1'b0;
    timed_frame_op = 1'b0;
    timed_acquire = 1'b0;
    timed_timer = 1'b0;
    case (x1_timed.op)
      TOP_NOP: timed_nop = 1'b1;
      TOP_PLAY: timed_play = 1'b1;
      TOP_FRAME: begin
        timed_frame = 1'b1;
        timed_frame_op = 1'b1;
      end
      TOP_FREQ, TOP_PHASE, TOP_VZ: timed_frame_op = 1'b1;
      TOP_ACQUIRE: timed_acquire = 1'b1;
      TOP_TIMER: timed_timer = 1'b1;
      default: timed_reserved = 1'b1;
    endcase
  end

  assign timed_queued = timed_play || timed_frame_op || timed_acquire;
  assign lane_is_out = 32'(x1_timed.lane) < N_OUT;
  assign lane_is_ro = (32'(x1_timed.lane) >= RO_LANE_BASE) &&
                      (32'(x1_timed.lane) < RO_LANE_BASE + N_RO);

  // illegal bundle
  always_comb begin
    x1_illegal = 1'b0;
    if (ctl_reserved || timed_reserved) begin
      x1_illegal = 1'b1;
    end
    if (ctl_wide != timed_frame) begin
      x1_illegal = 1'b1;
    end
    if (timed_play && (!lane_is_out || (x1_play.length == '0))) begin
      x1_illegal = 1'b1;
    end
    if (timed_frame_op && !lane_is_out && !(lane_is_ro && (32'(x1_frame.frame) < TONES))) begin
      x1_illegal = 1'b1;
    end
    if (timed_acquire && (!lane_is_ro || (x1_acq.tones == '0) || (x1_acq.length == '0))) begin
      x1_illegal = 1'b1;
    end
    if ((ctl_branch || ctl_jump || ctl_result_branch) && (32'(x1_target) >= IMEM_DEPTH)) begin
      x1_illegal = 1'b1;
    end
    if (ctl_result_branch && (32'(x1_ctl.rs1[TONE_W]) >= N_RO)) begin
      x1_illegal = 1'b1;
    end
    if (ctl_sched_only && !timed_nop) begin
      x1_illegal = 1'b1;
    end
  end

  // a thread flagged in X2 loses the younger bundle now in X1
  assign x2_flush = redirect_valid_q2 || halt_valid_q2 || illegal_valid_q2;
  assign x1_kill = host_seq_abort_i || (x2_flush && (thread_q2 == x1_issue.thread));
  assign x1_live = x1_issue.valid && !x1_kill;
  assign x1_commit = x1_live && !x1_illegal;

  // register file
  assign read_index[READ_RS1] = x1_ctl.rs1;
  assign read_index[READ_RS2] = x1_ctl.imm[REG_IDX_W-1:0];
  assign read_index[READ_OFFSET] = x1_timed.offset[REG_IDX_W-1:0];
  assign read_index[READ_VALUE] = timed_play ? x1_play.amp[REG_IDX_W-1:0] :
                                               x1_frame.value[REG_IDX_W-1:0];

  tmg_exec_regs #(
      .N_THR     (N_THR),
      .READ_PORTS(READ_PORTS)
  ) u_regs (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .host_seq_abort_i        (host_seq_abort_i),
      .exec_regs_start_i       (sched_exec_start_i),
      .exec_regs_read_thread_i (x1_issue.thread),
      .exec_regs_read_index_i  (read_index),
      .regs_exec_read_data_o   (read_data),
      .exec_regs_write_valid_i (x1_commit && ctl_alu),
      .exec_regs_write_thread_i(x1_issue.thread),
      .exec_regs_write_index_i (x1_ctl.rd),
      .exec_regs_write_data_i  (alu_result)
  );

  // operands
  assign operand_a = read_data[READ_RS1];
  assign operand_src2 = x1_ctl.imm_sel ? x1_ctl.imm : read_data[READ_RS2];

  always_comb begin
    operand_b = operand_src2;
    if (ctl_branch && x1_ctl.imm_sel) begin
      operand_b = REG_W'($signed(x1_ctl.imm[BRANCH_IMM_W-1:0]));
    end
  end

  assign compare_eq  = operand_a == operand_b;
  assign compare_lt  = $signed(operand_a) < $signed(operand_b);
  assign compare_ltu = operand_a < operand_b;

  // alu
  always_comb begin
    case (x1_ctl.op)
      CTL_ADD:  alu_result = operand_a + operand_b;
      CTL_SUB:  alu_result = operand_a - operand_b;
      CTL_AND:  alu_result = operand_a & operand_b;
      CTL_OR:   alu_result = operand_a | operand_b;
      CTL_XOR:  alu_result = operand_a ^ operand_b;
      CTL_SLL:  alu_result = operand_a << operand_b[4:0];
      CTL_SRL:  alu_result = operand_a >> operand_b[4:0];
      CTL_SRA:  alu_result = REG_W'($signed(operand_a) >>> operand_b[4:0]);
      CTL_MOV:  alu_result = operand_b;
      CTL_SLT:  alu_result = REG_W'(compare_lt);
      CTL_SLTU: alu_result = REG_W'(compare_ltu);
      CTL_SEQ:  alu_result = REG_W'(compare_eq);
      default:  alu_result = operand_b;
    endcase
  end

  // branch resolve
  always_comb begin
    case (x1_ctl.op)
      CTL_BEQ:  branch_taken = compare_eq;
      CTL_BNE:  branch_taken = !compare_eq;
      CTL_BLT:  branch_taken = compare_lt;
      CTL_BGE:  branch_taken = !compare_lt;
      CTL_BLTU: branch_taken = compare_ltu;
      CTL_BGEU: branch_taken = !compare_ltu;
      default:  branch_taken = 1'b1;
    endcase
  end

  // fall-through wraps at the end of the instruction memory
  assign branch_next_index = x1_issue.pc[IMEM_PC_W-1:0] + 1'b1;
  assign branch_next_pc = PC_W'(branch_next_index);
  assign branch_mispredict = (ctl_branch || ctl_jump) && (branch_taken != x1_issue.pred_taken);
  assign redirect_pc = branch_taken ? x1_target : branch_next_pc;

  // timebase of the dispatch cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timebase_q1 <= '0;
    end else begin
      timebase_q1 <= host_timebase_i;
    end
  end

  // T and M, with M forwarded from a load in this cycle
  assign time_t_x1 = time_t_q[x1_thread_sel];
  assign time_m_x1 = sched_exec_mload_i[x1_thread_sel].valid ?
      sched_exec_mload_i[x1_thread_sel].time_stamp : time_m_q[x1_thread_sel];

  always_comb begin
    case (x1_ctl.op)
      CTL_TNOW: time_ctl_base = timebase_q1;
      CTL_TADD: time_ctl_base = time_t_x1;
      CTL_TFROMM: time_ctl_base = time_m_x1;
      default: time_ctl_base = '0;
    endcase
  end

  assign time_ctl_addend = (x1_ctl.op == CTL_TABS) ? TIME_W'(operand_src2) : TIME_W'($signed(
      operand_src2
  ));
  assign time_ctl_next = time_ctl_base + time_ctl_addend;

  for (genvar thread = 0; thread < N_THR; thread++) begin : g_time
    logic thread_start;
    logic thread_t_write;
    logic thread_m_load;

    assign thread_start = sched_exec_start_i.valid &&
                          (sched_exec_start_i.thread == THREAD_W'(thread));
    assign thread_t_write = x1_commit && ctl_time && (x1_issue.thread == THREAD_W'(thread));
    assign thread_m_load = sched_exec_mload_i[thread].valid;

    always_ff @(posedge clk) begin
      if (thread_start) begin
        time_t_q[thread] <= '0;
      end else if (thread_t_write) begin
        time_t_q[thread] <= time_ctl_next;
      end
    end

    always_ff @(posedge clk) begin
      if (thread_start) begin
        time_m_q[thread] <= '0;
      end else if (thread_m_load) begin
        time_m_q[thread] <= sched_exec_mload_i[thread].time_stamp;
      end
    end
  end

  // timestamp, from T or M before this bundle's own control operation
  assign stamp_base = x1_timed.base_m ? time_m_x1 : time_t_x1;
  assign stamp_offset = x1_timed.off_sel ? TIME_W'($signed(
      read_data[READ_OFFSET]
  )) : TIME_W'($signed(
      x1_timed.offset
  ));
  assign stamp_time = stamp_base + stamp_offset;

  // queue entry
  assign entry_play_x1 = '{
          amp: x1_play.amp_sel ? read_data[READ_VALUE][AMP_W-1:0] : x1_play.amp,
          env_row: x1_play.env_row,
          interp_m1: x1_play.interp_m1,
          length: x1_play.length
      };

  assign entry_acq_x1 = '{
          tones: x1_acq.tones,
          no_wake: x1_acq.no_wake,
          weight_row: x1_acq.weight_row,
          length: x1_acq.length
      };

  always_comb begin
    entry_frame_data_x1 = '0;
    case (x1_timed.op)
      TOP_FRAME: begin
        entry_frame_data_x1.phase = x1_wide_phase;
        entry_frame_data_x1.freq  = x1_frame.value;
      end
      TOP_FREQ:  entry_frame_data_x1.freq = x1_frame.value;
      TOP_PHASE: entry_frame_data_x1.phase = x1_frame.value;
      TOP_VZ: begin
        if (x1_frame.val_sel) begin
          entry_frame_data_x1.phase = {read_data[READ_VALUE], {VZ_REG_SHIFT{1'b0}}};
        end else begin
          entry_frame_data_x1.phase = x1_frame.value;
        end
      end
      default:   ;
    endcase
  end

  always_comb begin
    entry_frame_x1 = '0;
    entry_data_x1  = '0;
    if (timed_play) begin
      entry_frame_x1 = x1_play.frame;
      entry_data_x1  = TQ_DATA_W'(entry_play_x1);
    end else if (timed_frame_op) begin
      entry_frame_x1 = x1_frame.frame;
      entry_data_x1  = entry_frame_data_x1;
    end else if (timed_acquire) begin
      entry_data_x1 = TQ_DATA_W'(entry_acq_x1);
    end
  end

  for (genvar lane = 0; lane < N_OUT; lane++) begin : g_lane_insert
    assign lane_insert_x1[lane] = x1_commit && timed_queued && (x1_timed.lane == LANE_W'(lane));
  end

  for (genvar ro = 0; ro < N_RO; ro++) begin : g_ro_insert
    assign ro_insert_x1[ro] = x1_commit && timed_queued &&
                              (x1_timed.lane == LANE_W'(RO_LANE_BASE + ro));
  end

  // X2 control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      redirect_valid_q2 <= 1'b0;
      halt_valid_q2 <= 1'b0;
      illegal_valid_q2 <= 1'b0;
      timer_valid_q2 <= 1'b0;
      lane_insert_q2 <= '0;
      ro_insert_q2 <= '0;
    end else if (host_seq_abort_i) begin
      redirect_valid_q2 <= 1'b0;
      halt_valid_q2 <= 1'b0;
      illegal_valid_q2 <= 1'b0;
      timer_valid_q2 <= 1'b0;
      lane_insert_q2 <= '0;
      ro_insert_q2 <= '0;
    end else begin
      redirect_valid_q2 <= x1_commit && branch_mispredict;
      halt_valid_q2 <= x1_commit && ctl_halt;
      illegal_valid_q2 <= x1_live && x1_illegal;
      timer_valid_q2 <= x1_commit && timed_timer;
      lane_insert_q2 <= lane_insert_x1;
      ro_insert_q2 <= ro_insert_x1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      thread_q2 <= '0;
      redirect_pc_q2 <= '0;
    end else if (host_seq_abort_i) begin
      thread_q2 <= '0;
      redirect_pc_q2 <= '0;
    end else begin
      if (x1_live) begin
        thread_q2 <= x1_issue.thread;
      end
      if (x1_commit && branch_mispredict) begin
        redirect_pc_q2 <= redirect_pc;
      end
    end
  end

  // X2 entry
  always_ff @(posedge clk) begin
    if (x1_commit && (timed_queued || timed_timer)) begin
      entry_time_q2  <= stamp_time;
      entry_op_q2    <= x1_timed.op;
      entry_frame_q2 <= entry_frame_x1;
      entry_data_q2  <= entry_data_x1;
    end
  end

  // outputs
  assign exec_redirect_o = '{valid: redirect_valid_q2, thread: thread_q2, pc: redirect_pc_q2};
  assign exec_sched_halt_o = '{valid: halt_valid_q2, thread: thread_q2};
  assign exec_sched_illegal_o = '{valid: illegal_valid_q2, thread: thread_q2};
  assign exec_lane_insert_o = lane_insert_q2;
  assign exec_ro_insert_o = ro_insert_q2;
  assign exec_fb_timer_o = '{
          valid: timer_valid_q2,
          thread: thread_q2,
          time_stamp: entry_time_q2
      };
  assign exec_tq_entry_o = '{
          time_stamp: entry_time_q2,
          thread: thread_q2,
          op: entry_op_q2,
          frame: entry_frame_q2,
          data: entry_data_q2
      };

endmodule
