package tmg_tb_pkg;

  // port widths
  localparam int unsigned LITE_ADDR_W = 16;
  localparam int unsigned LITE_DATA_W = 32;
  localparam int unsigned MEM_ADDR_W = 32;
  localparam int unsigned MEM_DATA_W = 128;
  localparam int unsigned MEM_ID_W = 4;
  localparam int unsigned RECORD_W = 128;
  localparam int unsigned DAC_W = 128;
  localparam int unsigned ADC_W = 56;
  localparam int unsigned TRIG_W = 4;
  localparam int unsigned TIMEBASE_W = 48;

  // responses
  localparam logic [1:0] OKAY = 2'd0;
  localparam logic [1:0] SLVERR = 2'd2;
  localparam logic [1:0] DECERR = 2'd3;

  // burst types
  localparam logic [1:0] FIXED = 2'd0;
  localparam logic [1:0] INCR = 2'd1;
  localparam logic [1:0] WRAP = 2'd2;
  localparam logic [2:0] BEAT_SIZE = 3'd4;

  // registers
  localparam logic [15:0] REG_ID = 16'h000;
  localparam logic [15:0] REG_BUILD = 16'h004;
  localparam logic [15:0] REG_CTRL = 16'h008;
  localparam logic [15:0] REG_STATUS = 16'h00C;
  localparam logic [15:0] REG_TB_LOAD_LO = 16'h010;
  localparam logic [15:0] REG_TB_LOAD_HI = 16'h014;
  localparam logic [15:0] REG_TB_CTRL = 16'h018;
  localparam logic [15:0] REG_TB_NOW_LO = 16'h01C;
  localparam logic [15:0] REG_TB_NOW_HI = 16'h020;
  localparam logic [15:0] REG_THREAD_EN = 16'h024;
  localparam logic [15:0] REG_LANE_EN = 16'h028;
  localparam logic [15:0] REG_BANK_SEL = 16'h02C;
  localparam logic [15:0] REG_BANK_STATUS = 16'h030;
  localparam logic [15:0] REG_THREAD_STATE = 16'h034;
  localparam logic [15:0] REG_LANE_FAULT = 16'h040;
  localparam logic [15:0] REG_RO_FAULT = 16'h044;
  localparam logic [15:0] REG_THREAD_FAULT = 16'h048;
  localparam logic [15:0] REG_MISC_FAULT = 16'h04C;
  localparam logic [15:0] REG_IRQ_EN = 16'h050;
  localparam logic [15:0] REG_RESULT_LEVEL = 16'h054;
  localparam logic [15:0] REG_RESULT_DROPS = 16'h058;
  localparam logic [15:0] REG_SHARE_SUM = 16'h05C;
  localparam logic [15:0] REG_PD_COMMIT = 16'h064;
  localparam logic [15:0] REG_PD_CLIP = 16'h068;
  localparam logic [15:0] REG_PD_TAP_H4 = 16'h408;
  localparam int REG_PD_TAP = 'h400;
  localparam int PD_LANE_STRIDE = 64;
  localparam int PD_MAIN_TAP = 'h08;
  localparam int PD_GAP_1 = 'h2C;
  localparam int PD_GAP_2 = 'h3C;
  localparam logic [31:0] PD_UNITY = 32'h0000_4000;
  localparam logic [31:0] ID_VALUE = 32'h544D_4701;

  localparam logic [31:0] CTRL_RUN = 32'h1;
  localparam logic [31:0] CTRL_ABORT = 32'h2;
  localparam logic [31:0] TB_LOAD_NOW = 32'h1;
  localparam logic [31:0] TB_ARM_SYNC = 32'h2;
  localparam logic [31:0] TB_DISARM = 32'h4;

  function automatic logic [15:0] reg_thread_start(int t);
    return 16'(32'h100 + 16 * t);
  endfunction

  function automatic logic [15:0] reg_thread_share(int t);
    return 16'(32'h104 + 16 * t);
  endfunction

  function automatic logic [15:0] reg_thread_wake(int t);
    return 16'(32'h108 + 16 * t);
  endfunction

  function automatic logic [15:0] reg_ro_shift(int r);
    return 16'(32'h200 + 256 * r);
  endfunction

  function automatic logic [15:0] reg_disc(int r, int k, int field);
    return 16'(32'h210 + 256 * r + 16 * k + 4 * field);
  endfunction

  // memory map
  localparam logic [31:0] IMEM_BASE = 32'h0000_0000;
  localparam logic [31:0] WAVE_BASE = 32'h0010_0000;
  localparam logic [31:0] WEIGHT_BASE = 32'h0020_0000;

  function automatic logic [31:0] wave_addr(int lane, int bank, int point);
    return WAVE_BASE + 32'(32'h8000 * lane + 32'h4000 * bank + 4 * point);
  endfunction

  function automatic logic [31:0] weight_addr(int lane, int row);
    return WEIGHT_BASE + 32'(32'h8000 * lane + 32 * row);
  endfunction

  // thread states
  localparam int unsigned ST_IDLE = 0;
  localparam int unsigned ST_RUNNING = 1;
  localparam int unsigned ST_WAITING = 2;
  localparam int unsigned ST_WOKEN = 3;
  localparam int unsigned ST_HALTED = 4;
  localparam int unsigned ST_FAULTED = 5;

  // control opcodes
  localparam int unsigned OP_NOP = 0;
  localparam int unsigned OP_MOV = 9;
  localparam int unsigned OP_JMP = 22;
  localparam int unsigned OP_WAIT = 24;
  localparam int unsigned OP_TNOW = 25;
  localparam int unsigned OP_TADD = 26;
  localparam int unsigned OP_TABS = 28;
  localparam int unsigned OP_HALT = 30;
  localparam int unsigned OP_WIDE = 31;

  // timed opcodes
  localparam int unsigned TOP_NOP = 0;
  localparam int unsigned TOP_PLAY = 1;
  localparam int unsigned TOP_FRAME = 2;
  localparam int unsigned TOP_ACQUIRE = 6;

  typedef logic [127:0] bundle_t;

  function automatic bundle_t control_op(int op, int rd, int rs1, bit imm_sel, logic [31:0] imm);
    bundle_t word;
    word = '0;
    word[127:123] = 5'(op);
    word[122:119] = 4'(rd);
    word[118:115] = 4'(rs1);
    word[114] = imm_sel;
    word[111:80] = imm;
    return word;
  endfunction

  function automatic bundle_t timed_op(int op, int lane, bit base_m, int offset,
                                       logic [51:0] payload);
    bundle_t word;
    word = '0;
    word[79:76] = 4'(op);
    word[75:72] = 4'(lane);
    word[71] = base_m;
    word[69:52] = 18'(offset);
    word[51:0] = payload;
    return word;
  endfunction

  function automatic bundle_t jump_to(int target);
    return control_op(OP_JMP, 0, 0, 1'b1, 32'(target) << 16);
  endfunction

  function automatic bundle_t halt_op();
    return control_op(OP_HALT, 0, 0, 1'b0, '0);
  endfunction

  function automatic bundle_t time_now(int offset);
    return control_op(OP_TNOW, 0, 0, 1'b1, 32'(offset));
  endfunction

  function automatic logic [51:0] play_payload(int frame, int amplitude, int row, int interp,
                                               int length);
    logic [51:0] payload;
    payload = '0;
    payload[51:48] = 4'(frame);
    payload[47:32] = 16'(amplitude);
    payload[29:22] = 8'(row);
    payload[21:18] = 4'(interp - 1);
    payload[15:0] = 16'(length);
    return payload;
  endfunction

  function automatic logic [51:0] acquire_payload(int mask, int row, bit no_wake, int length);
    logic [51:0] payload;
    payload = '0;
    payload[51:44] = 8'(mask);
    payload[43:34] = 10'(row);
    payload[33] = no_wake;
    payload[15:0] = 16'(length);
    return payload;
  endfunction

  // features of random programs, marked by the program generator
  typedef enum int {
    MARK_PAIR,
    MARK_RETUNE,
    MARK_EQUAL_TIME,
    MARK_OFFSET7,
    MARK_INTERP16,
    MARK_LATE,
    MARK_COLLISION,
    MARK_ADJACENT_WINDOWS,
    MARK_OVERLAP_WINDOW,
    MARK_BRR_TAKEN,
    MARK_BRR_NOT_TAKEN,
    MARK_WAIT_WAKE,
    MARK_TIMER,
    MARK_TRIGGER,
    MARK_REACTION,
    MARK_EVENT_OVERFLOW,
    MARK_LOAD_FORWARD,
    MARK_LOAD_BACKWARD,
    MARK_LOAD_SYNC,
    MARK_LOAD_CUT,
    MARK_HOST_WAVE_DONE,
    MARK_HOST_WAVE_REFUSED,
    MARK_HOST_WEIGHT_DONE,
    MARK_HOST_WEIGHT_REFUSED,
    MARK_RESULT_OVERFLOW,
    MARK_ILLEGAL,
    MARK_HOST_IMEM_REFUSED,
    MARK_HOST_RUN_EDGE,
    MARK_HOST_ABORT_EDGE,
    MARK_HOST_BANK_SEL_EDGE,
    MARK_LOAD_MUTE,
    MARK_PD_COMMIT_MID,
    MARK_PD_SOURCE_MOVE,
    MARK_PD_CLIP,
    MARK_PD_SHADOW_NEXT,
    MARK_PD_COMMIT_COLLISION,
    MARK_PD_COMMIT_LANE_EN,
    MARK_PD_COMMIT_CLEAR,
    MARK_PD_COMMIT_ABORT,
    MARK_KINDS
  } mark_kind_t;

  // the members of these classes are read through handles, which the unused check does not follow
  /* verilator lint_off UNUSEDSIGNAL */

  // one AXI4 burst
  class mem_burst;
    logic [MEM_ID_W-1:0] id;
    logic [MEM_ADDR_W-1:0] addr;
    logic [1:0] kind;
    logic [2:0] size;
    logic [MEM_DATA_W-1:0] data[$];
    logic [MEM_DATA_W/8-1:0] strobe[$];
    logic [1:0] resp[$];
    int gap;
    // case cycles of the address handshake and of each W or R handshake
    longint address_cycle;
    longint beat_cycle[$];

    function new(logic [MEM_ADDR_W-1:0] start, int length);
      this.id   = '0;
      this.addr = start;
      this.kind = INCR;
      this.size = BEAT_SIZE;
      this.gap  = 0;
      for (int k = 0; k < length; k++) begin
        data.push_back('0);
        strobe.push_back('1);
      end
    endfunction

    function int beats();
      return data.size();
    endfunction
  endclass

  // one AXI4-Lite access, queued on its channel until its response. Its
  // cycles are those of the testbench's cycle counter, -1 where none.
  class lite_access;
    bit write;
    logic [LITE_ADDR_W-1:0] addr;
    logic [LITE_DATA_W-1:0] data;
    logic [LITE_DATA_W/8-1:0] strobe;
    logic [1:0] resp;
    longint target;
    longint presented;
    longint handshake;
    bit done;
    bit killed;

    function new(bit is_write, logic [LITE_ADDR_W-1:0] address,
                 logic [LITE_DATA_W-1:0] value = '0, logic [LITE_DATA_W/8-1:0] strobes = '1,
                 longint aim = -1);
      this.write = is_write;
      this.addr = address;
      this.data = value;
      this.strobe = strobes;
      this.resp = 2'bxx;
      this.target = aim;
      this.presented = -1;
      this.handshake = -1;
      this.done = 1'b0;
      this.killed = 1'b0;
    endfunction
  endclass

  // one result record seen on the stream
  class stream_record;
    logic [  RECORD_W-1:0] data;
    logic [TIMEBASE_W-1:0] time_seen;

    function new(logic [RECORD_W-1:0] record_data, logic [TIMEBASE_W-1:0] seen_at);
      this.data = record_data;
      this.time_seen = seen_at;
    endfunction
  endclass

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
