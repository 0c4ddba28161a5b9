package tmg_pkg;

  // fixed widths
  localparam int unsigned TIME_W = 48;
  localparam int unsigned FREQ_W = 40;
  localparam int unsigned PHASE_W = 40;
  localparam int unsigned SAMPLE_W = 16;
  localparam int unsigned ADC_W = 14;
  localparam int unsigned REG_W = 32;
  localparam int unsigned NCO_W = 18;
  localparam int unsigned BUNDLE_W = 128;
  localparam int unsigned AMP_W = 16;

  // words and samples
  localparam int unsigned DAC_SAMPLES = 8;
  localparam int unsigned ADC_SAMPLES = 4;
  localparam int unsigned WORD_SHIFT = 3;
  localparam int unsigned OFFSET_W = 3;
  localparam int unsigned DAC_WORD_W = DAC_SAMPLES * SAMPLE_W;
  localparam int unsigned ADC_WORD_W = ADC_SAMPLES * ADC_W;

  // build limits
  localparam int unsigned MAX_THREADS = 8;
  localparam int unsigned THREAD_W = 3;
  localparam int unsigned MAX_OUT_LANES = 8;
  localparam int unsigned MAX_RO_LANES = 2;
  localparam int unsigned LANE_W = 4;
  localparam int unsigned RO_LANE_BASE = 8;
  localparam int unsigned PC_W = 12;

  // threads
  localparam int unsigned NUM_REGS = 16;
  localparam int unsigned REG_IDX_W = 4;
  localparam int unsigned WINDOW_CYCLES = 64;
  localparam int unsigned WINDOW_W = 6;
  localparam int unsigned SHARE_W = 7;
  localparam int unsigned PENDING_W = 4;
  localparam int unsigned OUTSTANDING_W = 3;
  localparam int unsigned FETCH_WINDOW = 4;

  // event sources: 16 result tones, 4 triggers, 1 timer
  localparam int unsigned TONES = 8;
  localparam int unsigned TONE_W = 3;
  localparam int unsigned RESULT_SOURCES = MAX_RO_LANES * TONES;
  localparam int unsigned TRIGGERS = 4;
  localparam int unsigned SRC_TRIGGER_BASE = 16;
  localparam int unsigned SRC_TIMER = 20;
  localparam int unsigned WAKE_W = 21;
  localparam int unsigned EVENT_COUNT_W = 5;

  // lanes
  localparam int unsigned FRAMES = 16;
  localparam int unsigned FRAME_W = 4;
  localparam int unsigned SLOTS = 2;
  localparam int unsigned TQ_DEPTH = 32;
  localparam int unsigned TQ_RESERVED = 2;
  localparam int unsigned TQ_RELEASE = 2;
  localparam int unsigned LOOKAHEAD_CYCLES = 16;
  localparam int unsigned RELEASE_SLACK = 3;
  localparam int unsigned SLOT_SPACING = 32;

  // envelopes
  localparam int unsigned ENV_POINTS_PER_ROW = 16;
  localparam int unsigned ENV_ROW_W = 8;
  localparam int unsigned ENV_POINT_W = 12;
  localparam int unsigned ENV_ROW_BITS = ENV_POINTS_PER_ROW * 2 * SAMPLE_W;
  localparam int unsigned ENV_BANKS = 2;
  localparam int unsigned PULSE_LEN_W = 16;
  localparam int unsigned INTERP_W = 4;
  localparam int unsigned INTERP_WEIGHT_W = 16;

  // readout
  localparam int unsigned WEIGHT_ROWS = 1024;
  localparam int unsigned WEIGHT_ROW_W = 10;
  localparam int unsigned WEIGHT_W = 16;
  localparam int unsigned WEIGHT_ROW_BITS = TONES * 2 * WEIGHT_W;
  localparam int unsigned ACQ_LEN_W = 16;
  localparam int unsigned DEMOD_W = 18;
  localparam int unsigned ACC_W = 52;
  localparam int unsigned RESULT_IQ_W = 32;
  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned DISC_COEF_W = 16;
  localparam int unsigned RESULT_W = 128;
  localparam int unsigned RESULT_FIFO_DEPTH = 64;

  // host buses
  localparam int unsigned AXIL_ADDR_W = 16;
  localparam int unsigned AXIL_DATA_W = 32;
  localparam int unsigned AXI_ADDR_W = 32;
  localparam int unsigned AXI_DATA_W = 128;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned MEM_ADDR_W = 16;

  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;

  // control operations
  typedef enum logic [4:0] {
    CTL_NOP    = 5'd0,
    CTL_ADD    = 5'd1,
    CTL_SUB    = 5'd2,
    CTL_AND    = 5'd3,
    CTL_OR     = 5'd4,
    CTL_XOR    = 5'd5,
    CTL_SLL    = 5'd6,
    CTL_SRL    = 5'd7,
    CTL_SRA    = 5'd8,
    CTL_MOV    = 5'd9,
    CTL_SLT    = 5'd10,
    CTL_SLTU   = 5'd11,
    CTL_SEQ    = 5'd12,
    CTL_BEQ    = 5'd16,
    CTL_BNE    = 5'd17,
    CTL_BLT    = 5'd18,
    CTL_BGE    = 5'd19,
    CTL_BLTU   = 5'd20,
    CTL_BGEU   = 5'd21,
    CTL_JMP    = 5'd22,
    CTL_BRR    = 5'd23,
    CTL_WAIT   = 5'd24,
    CTL_TNOW   = 5'd25,
    CTL_TADD   = 5'd26,
    CTL_TFROMM = 5'd27,
    CTL_TABS   = 5'd28,
    CTL_HALT   = 5'd30,
    CTL_WIDE   = 5'd31
  } ctl_op_e;

  // timed operations
  typedef enum logic [3:0] {
    TOP_NOP     = 4'd0,
    TOP_PLAY    = 4'd1,
    TOP_FRAME   = 4'd2,
    TOP_FREQ    = 4'd3,
    TOP_PHASE   = 4'd4,
    TOP_VZ      = 4'd5,
    TOP_ACQUIRE = 4'd6,
    TOP_TIMER   = 4'd7
  } timed_op_e;

  // bundle [127:80]
  typedef struct packed {
    ctl_op_e          op;
    logic [3:0]       rd;
    logic [3:0]       rs1;
    logic             imm_sel;
    logic [1:0]       reserved;
    logic [REG_W-1:0] imm;
  } ctl_field_t;

  localparam int unsigned CTL_FIELD_W = $bits(ctl_field_t);
  localparam int unsigned BRANCH_TARGET_LSB = 16;
  localparam int unsigned BRANCH_IMM_W = 16;
  localparam int unsigned OFFSET_IMM_W = 18;

  // bundle [79:0]
  typedef struct packed {
    timed_op_e               op;
    logic [LANE_W-1:0]       lane;
    logic                    base_m;
    logic                    off_sel;
    logic [OFFSET_IMM_W-1:0] offset;
    logic [51:0]             payload;
  } timed_field_t;

  localparam int unsigned TIMED_FIELD_W = $bits(timed_field_t);

  typedef struct packed {
    ctl_field_t   ctl;
    timed_field_t timed;
  } bundle_t;

  // payload views
  typedef struct packed {
    logic [FRAME_W-1:0]     frame;
    logic [AMP_W-1:0]       amp;
    logic                   amp_sel;
    logic                   reserved_hi;
    logic [ENV_ROW_W-1:0]   env_row;
    logic [INTERP_W-1:0]    interp_m1;
    logic [1:0]             reserved_lo;
    logic [PULSE_LEN_W-1:0] length;
  } play_payload_t;

  typedef struct packed {
    logic [FRAME_W-1:0] frame;
    logic               val_sel;
    logic [6:0]         reserved;
    logic [FREQ_W-1:0]  value;
  } frame_payload_t;

  typedef struct packed {
    logic [TONES-1:0]        tones;
    logic [WEIGHT_ROW_W-1:0] weight_row;
    logic                    no_wake;
    logic [16:0]             reserved;
    logic [ACQ_LEN_W-1:0]    length;
  } acq_payload_t;

  // queue entry. play and acquire payloads sit zero-extended in the low bits of data, a frame
  // fills it, and freq, phase and vz leave the half they do not set at zero
  localparam int unsigned TQ_DATA_W = FREQ_W + PHASE_W;

  typedef struct packed {
    logic [TIME_W-1:0]    time_stamp;
    logic [THREAD_W-1:0]  thread;
    timed_op_e            op;
    logic [FRAME_W-1:0]   frame;
    logic [TQ_DATA_W-1:0] data;
  } tq_entry_t;

  typedef struct packed {
    logic [AMP_W-1:0]       amp;
    logic [ENV_ROW_W-1:0]   env_row;
    logic [INTERP_W-1:0]    interp_m1;
    logic [PULSE_LEN_W-1:0] length;
  } tq_play_t;

  typedef struct packed {
    logic [PHASE_W-1:0] phase;
    logic [FREQ_W-1:0]  freq;
  } tq_frame_t;

  typedef struct packed {
    logic [TONES-1:0]        tones;
    logic                    no_wake;
    logic [WEIGHT_ROW_W-1:0] weight_row;
    logic [ACQ_LEN_W-1:0]    length;
  } tq_acq_t;

  typedef struct packed {
    logic      valid;
    logic      late;
    tq_entry_t entry;
  } tq_release_t;

  typedef struct packed {
    logic                valid;
    logic [THREAD_W-1:0] thread;
  } tq_free_t;

  // thread pipeline
  typedef enum logic [2:0] {
    THR_IDLE    = 3'd0,
    THR_RUNNING = 3'd1,
    THR_WAITING = 3'd2,
    THR_WOKEN   = 3'd3,
    THR_HALTED  = 3'd4,
    THR_FAULTED = 3'd5
  } thread_state_e;

  typedef struct packed {
    logic                valid;
    logic [PC_W-1:0]     pc;
    logic                pred_taken;
    logic [BUNDLE_W-1:0] bundle;
  } win_head_t;

  typedef struct packed {
    logic                valid;
    logic [THREAD_W-1:0] thread;
    logic [PC_W-1:0]     pc;
    logic                pred_taken;
    logic [BUNDLE_W-1:0] bundle;
  } issue_t;

  typedef struct packed {
    logic                valid;
    logic [THREAD_W-1:0] thread;
    logic [PC_W-1:0]     pc;
  } redirect_t;

  // M load, one per thread
  typedef struct packed {
    logic              valid;
    logic [TIME_W-1:0] time_stamp;
  } mload_t;

  typedef struct packed {
    logic                valid;
    logic [THREAD_W-1:0] thread;
    logic [TIME_W-1:0]   time_stamp;
  } thread_time_t;

  typedef struct packed {
    logic                valid;
    logic [THREAD_W-1:0] thread;
  } thread_pulse_t;

  // readout results
  typedef struct packed {
    logic                   valid;
    logic                   state;
    logic                   no_wake;
    logic [THREAD_W-1:0]    thread;
    logic [TIME_W-1:0]      time_stamp;
    logic [RESULT_IQ_W-1:0] i_value;
    logic [RESULT_IQ_W-1:0] q_value;
  } ro_result_t;

  typedef struct packed {
    logic                valid;
    logic [THREAD_W-1:0] thread;
    logic [TONES-1:0]    tones;
  } ro_drop_t;

  typedef struct packed {
    logic [RESULT_IQ_W-1:0] q_value;
    logic [RESULT_IQ_W-1:0] i_value;
    logic [4:0]             reserved;
    logic [THREAD_W-1:0]    thread;
    logic                   state;
    logic [TONE_W-1:0]      tone;
    logic [3:0]             lane;
    logic [TIME_W-1:0]      time_stamp;
  } result_record_t;

  // host memory port, a request in any cycle, answered with ready in the next
  typedef struct packed {
    logic                  valid;
    logic                  write;
    logic [MEM_ADDR_W-1:0] addr;
    logic [AXI_DATA_W-1:0] wdata;
  } mem_req_t;

  typedef struct packed {
    logic                  ready;
    logic                  error;
    logic [AXI_DATA_W-1:0] rdata;
  } mem_rsp_t;

  // per-thread host configuration
  typedef struct packed {
    logic               enable;
    logic [PC_W-1:0]    start_pc;
    logic [SHARE_W-1:0] share;
    logic [WAKE_W-1:0]  wake_mask;
  } thread_cfg_t;

  // per-tone discriminator
  typedef struct packed {
    logic [DISC_COEF_W-1:0] coef_i;
    logic [DISC_COEF_W-1:0] coef_q;
    logic [REG_W-1:0]       threshold;
  } disc_cfg_t;

  // lane status
  typedef struct packed {
    logic late;
    logic collision;
    logic muted;
    logic bank_active;
  } lane_status_t;

  typedef struct packed {
    logic late;
    logic collision;
    logic integrating;
  } ro_status_t;

  typedef struct packed {
    logic late;
    logic collision;
  } fault_clear_t;

  // one change of a slot inside one word
  typedef struct packed {
    logic                   valid;
    logic                   start;
    logic [OFFSET_W-1:0]    offset;
    logic [PHASE_W-1:0]     phase;
    logic [FREQ_W-1:0]      freq;
    logic [AMP_W-1:0]       amp;
    logic [ENV_ROW_W-1:0]   env_row;
    logic [INTERP_W-1:0]    interp_m1;
    logic [PULSE_LEN_W-1:0] length;
  } slot_change_t;

  // per slot per word, two changes at most, change 0 first. cut marks the first word computed
  // after a timebase load, and the channel drops its running pulse and any prefetched start
  // before it uses that word
  typedef struct packed {
    logic               cut;
    logic               active;
    slot_change_t [1:0] change;
  } slot_word_t;

  // early notice of a pulse start to the envelope fetch
  typedef struct packed {
    logic                 valid;
    logic                 slot;
    logic [ENV_ROW_W-1:0] env_row;
  } env_prefetch_t;

  // readout window, issued with the command of its first word
  typedef struct packed {
    logic                    valid;
    logic [THREAD_W-1:0]     thread;
    logic [TONES-1:0]        tones;
    logic                    no_wake;
    logic [WEIGHT_ROW_W-1:0] weight_row;
    logic [ACQ_LEN_W-1:0]    length;
    logic [TIME_W-1:0]       start_word;
  } acq_window_t;

  // lane timing, in cycles before the word is at the ports
  localparam int unsigned LANE_CMD_LEAD = 8;
  localparam int unsigned ENV_PREFETCH_LEAD = 10;
  localparam int unsigned INSERT_DELAY = 2;
  localparam int unsigned NCO_LAT = 5;
  localparam int unsigned ENV_LAT = 5;
  localparam int unsigned MIX_LAT = 2;

  // predistortion
  localparam int unsigned PD_TAPS = 16;
  localparam int unsigned PD_PRECURSOR = 4;
  localparam int unsigned PD_SOURCES = 2;
  localparam int unsigned PD_SOURCE_TAPS = 4;
  localparam int unsigned PD_SOURCE_PRECURSOR = 1;
  localparam int unsigned PD_COEF_W = 16;
  localparam int unsigned PD_FRAC_W = 14;
  localparam int unsigned PD_LATENCY = 5;
  localparam int unsigned PD_LANE_W = 4;

  typedef struct packed {
    logic                 enable;
    logic [PD_LANE_W-1:0] lane;
  } pd_select_t;

  // tap[k] is g_k, k = 0 the pre-cursor tap
  typedef struct packed {
    pd_select_t                               select;
    logic [PD_SOURCE_TAPS-1:0][PD_COEF_W-1:0] tap;
  } pd_source_t;

  // tap[k] is h_k with h4 the main tap, and source[0] is source 1
  typedef struct packed {
    pd_source_t [PD_SOURCES-1:0]       source;
    logic [PD_TAPS-1:0][PD_COEF_W-1:0] tap;
  } pd_set_t;

  // the set under which every DAC word equals its mixer word, loaded by reset
  function automatic pd_set_t pd_identity_set();
    pd_set_t set;
    set = '0;
    set.tap[PD_PRECURSOR] = PD_COEF_W'(1) << PD_FRAC_W;
    return set;
  endfunction

  // round-robin pick, one-hot, of the first request at or after start
  function automatic logic [MAX_THREADS-1:0] round_robin(input logic [MAX_THREADS-1:0] request,
                                                         input logic [THREAD_W-1:0] start);
    logic [MAX_THREADS-1:0] upper;
    logic [MAX_THREADS-1:0] grant;
    for (int i = 0; i < MAX_THREADS; i++) begin
      upper[i] = request[i] && THREAD_W'(i) >= start;
    end
    grant = '0;
    for (int i = MAX_THREADS - 1; i >= 0; i--) begin
      if (|upper ? upper[i] : request[i]) begin
        grant = '0;
        grant[i] = 1'b1;
      end
    end
    return grant;
  endfunction

  function automatic logic [THREAD_W-1:0] index_of(input logic [MAX_THREADS-1:0] onehot);
    logic [THREAD_W-1:0] index;
    index = '0;
    for (int i = 0; i < MAX_THREADS; i++) begin
      if (onehot[i]) begin
        index = index | THREAD_W'(i);
      end
    end
    return index;
  endfunction

  // a is before b when a - b is negative as a signed number, so a time more than 2^47 samples
  // ahead counts as past. the sign is taken as a[47] ^ b[47] ^ (a[46:0] < b[46:0]) with the
  // compare as a prefix tree, because a 48-bit ripple subtraction takes most of a cycle.
  function automatic logic time_before(input logic [TIME_W-1:0] a, input logic [TIME_W-1:0] b);
    localparam int unsigned TREE_W = 64;
    logic [TREE_W-1:0] less;
    logic [TREE_W-1:0] equal;
    less  = '0;
    equal = '1;
    for (int unsigned i = 0; i < TIME_W - 1; i++) begin
      less[i]  = !a[i] && b[i];
      equal[i] = a[i] == b[i];
    end
    for (int unsigned span = 1; span < TREE_W; span = span * 2) begin
      for (int unsigned i = 0; i + span < TREE_W; i = i + 2 * span) begin
        less[i]  = less[i+span] || (equal[i+span] && less[i]);
        equal[i] = equal[i+span] && equal[i];
      end
    end
    return a[TIME_W-1] ^ b[TIME_W-1] ^ less[0];
  endfunction

  // constant functions
  function automatic logic [TIME_W-1:0] word_of(input logic [TIME_W-1:0] t);
    return (t >> WORD_SHIFT) << WORD_SHIFT;
  endfunction

endpackage
