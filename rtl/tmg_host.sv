module tmg_host
  import tmg_pkg::*;
#(
    parameter int unsigned N_OUT      = 8,
    parameter int unsigned N_RO       = 2,
    parameter int unsigned N_THR      = 8,
    parameter int unsigned IMEM_DEPTH = 4096
) (
    input logic clk,
    input logic rst_n,

    input  logic [  AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [              2:0] s_axil_awprot,
    input  logic                     s_axil_awvalid,
    output logic                     s_axil_awready,
    input  logic [  AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [AXIL_DATA_W/8-1:0] s_axil_wstrb,
    input  logic                     s_axil_wvalid,
    output logic                     s_axil_wready,
    output logic [              1:0] s_axil_bresp,
    output logic                     s_axil_bvalid,
    input  logic                     s_axil_bready,
    input  logic [  AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [              2:0] s_axil_arprot,
    input  logic                     s_axil_arvalid,
    output logic                     s_axil_arready,
    output logic [  AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [              1:0] s_axil_rresp,
    output logic                     s_axil_rvalid,
    input  logic                     s_axil_rready,

    input  logic [    AXI_ID_W-1:0] s_axi_awid,
    input  logic [  AXI_ADDR_W-1:0] s_axi_awaddr,
    input  logic [             7:0] s_axi_awlen,
    input  logic [             2:0] s_axi_awsize,
    input  logic [             1:0] s_axi_awburst,
    input  logic                    s_axi_awvalid,
    output logic                    s_axi_awready,
    input  logic [  AXI_DATA_W-1:0] s_axi_wdata,
    input  logic [AXI_DATA_W/8-1:0] s_axi_wstrb,
    input  logic                    s_axi_wlast,
    input  logic                    s_axi_wvalid,
    output logic                    s_axi_wready,
    output logic [    AXI_ID_W-1:0] s_axi_bid,
    output logic [             1:0] s_axi_bresp,
    output logic                    s_axi_bvalid,
    input  logic                    s_axi_bready,
    input  logic [    AXI_ID_W-1:0] s_axi_arid,
    input  logic [  AXI_ADDR_W-1:0] s_axi_araddr,
    input  logic [             7:0] s_axi_arlen,
    input  logic [             2:0] s_axi_arsize,
    input  logic [             1:0] s_axi_arburst,
    input  logic                    s_axi_arvalid,
    output logic                    s_axi_arready,
    output logic [    AXI_ID_W-1:0] s_axi_rid,
    output logic [  AXI_DATA_W-1:0] s_axi_rdata,
    output logic [             1:0] s_axi_rresp,
    output logic                    s_axi_rlast,
    output logic                    s_axi_rvalid,
    input  logic                    s_axi_rready,

    input  logic sync_i,
    output logic irq_o,

    output logic         [TIME_W-1:0]              host_timebase_o,
    output logic                                   host_tb_armed_o,
    output logic                                   host_tb_load_now_o,
    output logic         [TIME_W-1:0]              host_tb_value_o,
    output logic         [TIME_W-1:0]              host_lane_tb_value_o,
    output logic                                   host_seq_run_o,
    output logic                                   host_seq_abort_o,
    output thread_cfg_t  [ N_THR-1:0]              host_thread_cfg_o,
    output logic         [ N_OUT-1:0]              host_lane_enable_o,
    output logic         [ N_OUT-1:0]              host_lane_bank_sel_o,
    output fault_clear_t [ N_OUT-1:0]              host_lane_fault_clear_o,
    output fault_clear_t [  N_RO-1:0]              host_ro_fault_clear_o,
    output logic         [  N_RO-1:0][SHIFT_W-1:0] host_ro_shift_o,
    output disc_cfg_t    [  N_RO-1:0][  TONES-1:0] host_ro_disc_o,
    output logic                                   host_fb_overflow_clear_o,
    output pd_set_t      [ N_OUT-1:0]              host_pd_set_o,
    output logic         [ N_OUT-1:0]              host_pd_commit_o,
    input  logic         [ N_OUT-1:0]              lane_host_clip_i,

    output mem_req_t             host_fetch_mem_o,
    input  mem_rsp_t             fetch_host_mem_i,
    output mem_req_t [N_OUT-1:0] host_lane_mem_o,
    input  mem_rsp_t [N_OUT-1:0] lane_host_mem_i,
    output mem_req_t [ N_RO-1:0] host_ro_mem_o,
    input  mem_rsp_t [ N_RO-1:0] ro_host_mem_i,

    input lane_status_t  [                      N_OUT-1:0] lane_host_status_i,
    input ro_status_t    [                       N_RO-1:0] ro_host_status_i,
    input thread_state_e [                      N_THR-1:0] sched_host_state_i,
    input logic                                            sched_host_running_i,
    input logic          [                      N_THR-1:0] sched_host_illegal_i,
    input logic          [                      N_THR-1:0] sched_host_overflow_i,
    input logic          [$clog2(RESULT_FIFO_DEPTH+1)-1:0] fb_host_result_level_i,
    input logic          [                      REG_W-1:0] fb_host_result_drops_i,
    input logic                                            fb_host_result_overflow_i
);

  // register map
  localparam logic [AXIL_ADDR_W-1:0] REG_ID = 16'h000;
  localparam logic [AXIL_ADDR_W-1:0] REG_BUILD = 16'h004;
  localparam logic [AXIL_ADDR_W-1:0] REG_CTRL = 16'h008;
  localparam logic [AXIL_ADDR_W-1:0] REG_STATUS = 16'h00C;
  localparam logic [AXIL_ADDR_W-1:0] REG_TB_LOAD_LO = 16'h010;
  localparam logic [AXIL_ADDR_W-1:0] REG_TB_LOAD_HI = 16'h014;
  localparam logic [AXIL_ADDR_W-1:0] REG_TB_CTRL = 16'h018;
  localparam logic [AXIL_ADDR_W-1:0] REG_TB_NOW_LO = 16'h01C;
  localparam logic [AXIL_ADDR_W-1:0] REG_TB_NOW_HI = 16'h020;
  localparam logic [AXIL_ADDR_W-1:0] REG_THREAD_EN = 16'h024;
  localparam logic [AXIL_ADDR_W-1:0] REG_LANE_EN = 16'h028;
  localparam logic [AXIL_ADDR_W-1:0] REG_BANK_SEL = 16'h02C;
  localparam logic [AXIL_ADDR_W-1:0] REG_BANK_STATUS = 16'h030;
  localparam logic [AXIL_ADDR_W-1:0] REG_THREAD_STATE = 16'h034;
  localparam logic [AXIL_ADDR_W-1:0] REG_LANE_FAULT = 16'h040;
  localparam logic [AXIL_ADDR_W-1:0] REG_RO_FAULT = 16'h044;
  localparam logic [AXIL_ADDR_W-1:0] REG_THREAD_FAULT = 16'h048;
  localparam logic [AXIL_ADDR_W-1:0] REG_MISC_FAULT = 16'h04C;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_EN = 16'h050;
  localparam logic [AXIL_ADDR_W-1:0] REG_RESULT_LEVEL = 16'h054;
  localparam logic [AXIL_ADDR_W-1:0] REG_RESULT_DROPS = 16'h058;
  localparam logic [AXIL_ADDR_W-1:0] REG_SHARE_SUM = 16'h05C;
  localparam logic [AXIL_ADDR_W-1:0] THREAD_BASE = 16'h100;
  localparam logic [AXIL_ADDR_W-1:0] RO_BASE = 16'h200;
  localparam int unsigned THREAD_STRIDE_SHIFT = 4;
  localparam int unsigned RO_STRIDE_SHIFT = 8;
  localparam int unsigned TONE_BASE = 'h10;
  localparam logic [31:0] ID_VALUE = 32'h544D_4701;
  localparam int unsigned IMEM_LOG2 = $clog2(IMEM_DEPTH);
  localparam int unsigned SHARE_SUM_W = SHARE_W + 3;
  localparam logic [SHARE_SUM_W-1:0] SHARE_LIMIT = SHARE_SUM_W'(WINDOW_CYCLES);
  localparam int unsigned TB_STEP = DAC_SAMPLES;
  localparam int unsigned LANE_TIME_AHEAD = PD_LATENCY * DAC_SAMPLES;
  localparam int unsigned THR_IDX_W = (N_THR > 1) ? $clog2(N_THR) : 1;

  // field positions
  localparam int unsigned CTRL_RUN = 0;
  localparam int unsigned CTRL_ABORT = 1;
  localparam int unsigned TB_LOAD_NOW = 0;
  localparam int unsigned TB_ARM_SYNC = 1;
  localparam int unsigned TB_DISARM = 2;
  localparam int unsigned FAULT_HI = 8;
  localparam int unsigned MUTED_LSB = 16;
  localparam int unsigned IRQ_LANE = 0;
  localparam int unsigned IRQ_RO = 1;
  localparam int unsigned IRQ_THREAD = 2;
  localparam int unsigned IRQ_MISC = 3;
  localparam int unsigned IRQ_PD = 4;
  localparam int unsigned IRQ_W = 5;
  localparam int unsigned MISC_SHARE = 0;
  localparam int unsigned MISC_RESULT = 1;

  typedef enum logic [1:0] {
    ACC_OK = 2'd0,
    ACC_SLVERR = 2'd1,
    ACC_DECERR = 2'd2
  } access_e;

  logic                                         host_alive_q;

  logic         [      TIME_W-1:0]              timebase_q;
  logic         [      TIME_W-1:0]              tb_load_q;
  logic         [      TIME_W-1:0]              tb_load_next;
  logic         [      TIME_W-1:0]              tb_lane_load_q;
  logic                                         tb_armed_q;
  logic                                         tb_load_now_q;
  logic                                         tb_load;
  logic                                         tb_arm_q;
  logic                                         tb_disarm_q;
  logic         [TIME_W-1-REG_W:0]              tb_now_hi_q;

  logic                                         ctrl_run_q;
  logic                                         ctrl_abort_q;
  logic         [       N_THR-1:0]              thread_en_q;
  logic         [       N_THR-1:0][   PC_W-1:0] thread_start_q;
  logic         [       N_THR-1:0][SHARE_W-1:0] thread_share_q;
  logic         [       N_THR-1:0][ WAKE_W-1:0] thread_wake_q;
  logic         [ SHARE_SUM_W-1:0]              share_sum_q;
  logic         [       N_OUT-1:0]              lane_en_q;
  logic         [       N_OUT-1:0]              bank_sel_q;
  logic         [        N_RO-1:0][SHIFT_W-1:0] ro_shift_q;
  disc_cfg_t    [        N_RO-1:0][  TONES-1:0] ro_disc_q;
  logic         [       N_THR-1:0]              thread_illegal_q;
  logic         [       N_THR-1:0]              thread_overflow_q;
  logic                                         share_refused_q;
  logic         [       IRQ_W-1:0]              irq_en_q;
  logic                                         irq_q;
  fault_clear_t [       N_OUT-1:0]              lane_clear_q;
  fault_clear_t [        N_RO-1:0]              ro_clear_q;
  logic                                         result_clear_q;

  logic                                         wr_offer;
  logic                                         wr_free;
  logic                                         wr_fire;
  logic         [ AXIL_ADDR_W-1:0]              wr_addr;
  access_e                                      wr_access;
  logic                                         wr_do;
  logic                                         bvalid_q;
  logic         [             1:0]              bresp_q;
  logic                                         rd_fire;
  logic         [ AXIL_ADDR_W-1:0]              rd_addr;
  access_e                                      rd_access;
  logic         [ AXIL_DATA_W-1:0]              rd_value;
  logic                                         rvalid_q;
  logic         [             1:0]              rresp_q;
  logic         [ AXIL_DATA_W-1:0]              rdata_q;
  logic         [ SHARE_SUM_W-1:0]              share_sum_next;
  logic                                         pd_wr_hit;
  logic                                         pd_wr_refuse;
  logic                                         pd_wr_hold;
  logic                                         pd_rd_hit;
  logic         [ AXIL_DATA_W-1:0]              pd_rd_data;
  logic                                         pd_clip_any;

  // ports stay closed in the first cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_alive_q <= 1'b0;
    end else begin
      host_alive_q <= 1'b1;
    end
  end

  // address classes
  typedef enum logic [1:0] {
    CLASS_FIXED = 2'd0,
    CLASS_THREAD = 2'd1,
    CLASS_RO_SHIFT = 2'd2,
    CLASS_TONE = 2'd3
  } reg_class_e;

  typedef struct packed {
    reg_class_e          kind;
    logic [THREAD_W-1:0] thread;
    logic [1:0]          field;
    logic                ro;
    logic [TONE_W-1:0]   tone;
  } reg_decode_t;

  function automatic reg_decode_t decode(input logic [AXIL_ADDR_W-1:0] addr);
    reg_decode_t result;
    logic [AXIL_ADDR_W-1:0] thread_offset;
    logic [AXIL_ADDR_W-1:0] ro_offset;
    logic [RO_STRIDE_SHIFT-1:0] lane_offset;
    result = '0;
    thread_offset = addr - THREAD_BASE;
    ro_offset = addr - RO_BASE;
    lane_offset = addr[RO_STRIDE_SHIFT-1:0];
    if (addr >= THREAD_BASE && addr < THREAD_BASE + AXIL_ADDR_W'(N_THR << THREAD_STRIDE_SHIFT)
        && addr[THREAD_STRIDE_SHIFT-1:2] != 2'd3) begin
      result.kind   = CLASS_THREAD;
      result.thread = THREAD_W'(thread_offset >> THREAD_STRIDE_SHIFT);
      result.field  = addr[THREAD_STRIDE_SHIFT-1:2];
    end else if (addr >= RO_BASE && addr < RO_BASE + AXIL_ADDR_W'(N_RO << RO_STRIDE_SHIFT)) begin
      result.ro = ro_offset[RO_STRIDE_SHIFT];
      result.field = addr[THREAD_STRIDE_SHIFT-1:2];
      result.tone = TONE_W'((lane_offset - RO_STRIDE_SHIFT'(TONE_BASE)) >> THREAD_STRIDE_SHIFT);
      if (lane_offset == '0) begin
        result.kind = CLASS_RO_SHIFT;
      end else if (lane_offset >= RO_STRIDE_SHIFT'(TONE_BASE)
          && lane_offset < RO_STRIDE_SHIFT'(TONE_BASE + (TONES << THREAD_STRIDE_SHIFT))
          && result.field != 2'd3) begin
        result.kind = CLASS_TONE;
      end
    end
    return result;
  endfunction

  reg_decode_t wr_dec;
  reg_decode_t rd_dec;

  assign wr_dec = decode(wr_addr);
  assign rd_dec = decode(rd_addr);

  // write access class
  always_comb begin
    wr_access = ACC_DECERR;
    if (wr_addr[1:0] != 2'b00) begin
      wr_access = ACC_DECERR;
    end else if (wr_dec.kind != CLASS_FIXED || pd_wr_hit) begin
      wr_access = ACC_OK;
    end else begin
      unique case (wr_addr)
        REG_CTRL, REG_TB_LOAD_LO, REG_TB_LOAD_HI, REG_TB_CTRL, REG_THREAD_EN, REG_LANE_EN,
        REG_BANK_SEL, REG_LANE_FAULT, REG_RO_FAULT, REG_THREAD_FAULT, REG_MISC_FAULT,
        REG_IRQ_EN:
        wr_access = ACC_OK;
        REG_ID, REG_BUILD, REG_STATUS, REG_TB_NOW_LO, REG_TB_NOW_HI, REG_BANK_STATUS,
        REG_THREAD_STATE, REG_RESULT_LEVEL, REG_RESULT_DROPS, REG_SHARE_SUM:
        wr_access = ACC_SLVERR;
        default: wr_access = ACC_DECERR;
      endcase
    end
    if (wr_access == ACC_OK && s_axil_wstrb != '1) begin
      wr_access = ACC_SLVERR;
    end
  end

  // write handshake, address and data together. a commit is held for one cycle
  assign wr_offer = host_alive_q && s_axil_awvalid && s_axil_wvalid;
  assign wr_free = !bvalid_q || s_axil_bready;
  assign wr_fire = wr_offer && !bvalid_q && !pd_wr_hold;
  assign s_axil_awready = wr_fire;
  assign s_axil_wready = wr_fire;
  assign wr_addr = s_axil_awaddr;
  assign s_axil_bvalid = bvalid_q;
  assign s_axil_bresp = bresp_q;

  // share sum check
  logic wr_share;
  logic wr_share_bad;

  assign wr_share = wr_dec.kind == CLASS_THREAD && wr_dec.field == 2'd1;

  always_comb begin
    share_sum_next = share_sum_q - SHARE_SUM_W'(thread_share_q[wr_dec.thread[THR_IDX_W-1:0]])
        + SHARE_SUM_W'(s_axil_wdata[SHARE_W-1:0]);
    wr_share_bad = s_axil_wdata > WINDOW_CYCLES || share_sum_next > SHARE_LIMIT;
  end

  // refusals that depend on the value
  always_comb begin
    wr_do = wr_fire && wr_access == ACC_OK;
    if (wr_dec.kind == CLASS_THREAD && wr_dec.field == 2'd0 && s_axil_wdata >= IMEM_DEPTH) begin
      wr_do = 1'b0;
    end
    if (wr_share && wr_share_bad) begin
      wr_do = 1'b0;
    end
    if (pd_wr_refuse) begin
      wr_do = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bvalid_q <= 1'b0;
      bresp_q  <= AXI_RESP_OKAY;
    end else if (wr_fire) begin
      bvalid_q <= 1'b1;
      bresp_q <= (wr_access == ACC_DECERR) ? AXI_RESP_DECERR
          : (wr_do ? AXI_RESP_OKAY : AXI_RESP_SLVERR);
    end else if (s_axil_bready) begin
      bvalid_q <= 1'b0;
    end
  end

  // register writes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_run_q <= 1'b0;
      ctrl_abort_q <= 1'b0;
      tb_load_now_q <= 1'b0;
      tb_arm_q <= 1'b0;
      tb_disarm_q <= 1'b0;
      tb_load_q <= '0;
      tb_lane_load_q <= TIME_W'(LANE_TIME_AHEAD);
      thread_en_q <= '0;
      thread_start_q <= '0;
      thread_share_q <= '0;
      thread_wake_q <= '0;
      share_sum_q <= '0;
      lane_en_q <= '0;
      bank_sel_q <= '0;
      ro_shift_q <= '0;
      ro_disc_q <= '0;
      irq_en_q <= '0;
      lane_clear_q <= '0;
      ro_clear_q <= '0;
      result_clear_q <= 1'b0;
    end else begin
      ctrl_run_q <= 1'b0;
      ctrl_abort_q <= 1'b0;
      tb_load_now_q <= 1'b0;
      tb_arm_q <= 1'b0;
      tb_disarm_q <= 1'b0;
      lane_clear_q <= '0;
      ro_clear_q <= '0;
      result_clear_q <= 1'b0;
      if (wr_do) begin
        if (wr_dec.kind == CLASS_THREAD) begin
          unique case (wr_dec.field)
            2'd0: thread_start_q[wr_dec.thread[THR_IDX_W-1:0]] <= s_axil_wdata[PC_W-1:0];
            2'd1: begin
              thread_share_q[wr_dec.thread[THR_IDX_W-1:0]] <= s_axil_wdata[SHARE_W-1:0];
              share_sum_q <= share_sum_next;
            end
            default: thread_wake_q[wr_dec.thread[THR_IDX_W-1:0]] <= s_axil_wdata[WAKE_W-1:0];
          endcase
        end else if (wr_dec.kind == CLASS_RO_SHIFT) begin
          ro_shift_q[(N_RO>1)?int'(wr_dec.ro) : 0] <= s_axil_wdata[SHIFT_W-1:0];
        end else if (wr_dec.kind == CLASS_TONE) begin
          unique case (wr_dec.field)
            2'd0:
            ro_disc_q[(N_RO > 1) ? int'(wr_dec.ro) : 0][wr_dec.tone].coef_i <= s_axil_wdata[DISC_COEF_W-1:0];
            2'd1:
            ro_disc_q[(N_RO > 1) ? int'(wr_dec.ro) : 0][wr_dec.tone].coef_q <= s_axil_wdata[DISC_COEF_W-1:0];
            default: ro_disc_q[(N_RO>1)?int'(wr_dec.ro) : 0][wr_dec.tone].threshold <= s_axil_wdata;
          endcase
        end else begin
          unique case (wr_addr)
            REG_CTRL: begin
              ctrl_run_q   <= s_axil_wdata[CTRL_RUN];
              ctrl_abort_q <= s_axil_wdata[CTRL_ABORT];
            end
            REG_TB_LOAD_LO, REG_TB_LOAD_HI: begin
              tb_load_q <= tb_load_next;
              tb_lane_load_q <= word_of(tb_load_next) + TIME_W'(LANE_TIME_AHEAD);
            end
            REG_TB_CTRL: begin
              tb_load_now_q <= s_axil_wdata[TB_LOAD_NOW];
              tb_arm_q <= s_axil_wdata[TB_ARM_SYNC];
              tb_disarm_q <= s_axil_wdata[TB_DISARM];
            end
            REG_THREAD_EN: thread_en_q <= s_axil_wdata[N_THR-1:0];
            REG_LANE_EN: lane_en_q <= s_axil_wdata[N_OUT-1:0];
            REG_BANK_SEL: bank_sel_q <= s_axil_wdata[N_OUT-1:0];
            REG_LANE_FAULT: begin
              for (int lane = 0; lane < N_OUT; lane++) begin
                lane_clear_q[lane].late <= s_axil_wdata[lane];
                lane_clear_q[lane].collision <= s_axil_wdata[FAULT_HI+lane];
              end
            end
            REG_RO_FAULT: begin
              for (int ro_lane = 0; ro_lane < N_RO; ro_lane++) begin
                ro_clear_q[ro_lane].late <= s_axil_wdata[ro_lane];
                ro_clear_q[ro_lane].collision <= s_axil_wdata[FAULT_HI+ro_lane];
              end
            end
            REG_MISC_FAULT: result_clear_q <= s_axil_wdata[MISC_RESULT];
            REG_IRQ_EN: irq_en_q <= s_axil_wdata[IRQ_W-1:0];
            default: ;
          endcase
        end
      end
    end
  end

  // sticky thread and share faults
  logic [N_THR-1:0] thread_illegal_clear;
  logic [N_THR-1:0] thread_overflow_clear;
  logic             share_clear;
  logic             share_refuse;
  logic             wr_fixed;

  assign wr_fixed = wr_do && wr_dec.kind == CLASS_FIXED;
  assign thread_illegal_clear = (wr_fixed && wr_addr == REG_THREAD_FAULT)
      ? s_axil_wdata[N_THR-1:0] : '0;
  assign thread_overflow_clear = (wr_fixed && wr_addr == REG_THREAD_FAULT)
      ? s_axil_wdata[FAULT_HI+:N_THR] : '0;
  assign share_clear = wr_fixed && wr_addr == REG_MISC_FAULT && s_axil_wdata[MISC_SHARE];
  assign share_refuse = wr_fire && wr_access == ACC_OK && wr_share && wr_share_bad;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      thread_illegal_q  <= '0;
      thread_overflow_q <= '0;
      share_refused_q   <= 1'b0;
    end else begin
      thread_illegal_q  <= (thread_illegal_q & ~thread_illegal_clear) | sched_host_illegal_i;
      thread_overflow_q <= (thread_overflow_q & ~thread_overflow_clear) | sched_host_overflow_i;
      share_refused_q   <= (share_refused_q && !share_clear) || share_refuse;
    end
  end

  // timebase. the output lanes take a load value with their lead added, registered from the
  // same write so that it is ready for a sync in the next cycle. the units that follow the
  // timebase form the same strobe from sync_i and the two registers, so no path runs from
  // sync_i through the host.
  assign tb_load = tb_load_now_q || (tb_armed_q && sync_i);

  always_comb begin
    tb_load_next = tb_load_q;
    if (wr_addr == REG_TB_LOAD_LO) begin
      tb_load_next[REG_W-1:0] = s_axil_wdata;
    end else begin
      tb_load_next[TIME_W-1:REG_W] = s_axil_wdata[TIME_W-REG_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timebase_q <= '0;
      tb_armed_q <= 1'b0;
    end else begin
      if (tb_load) begin
        timebase_q <= word_of(tb_load_q);
      end else begin
        timebase_q <= timebase_q + TIME_W'(TB_STEP);
      end
      if (tb_arm_q) begin
        tb_armed_q <= 1'b1;
      end else if (tb_disarm_q || sync_i) begin
        tb_armed_q <= 1'b0;
      end
    end
  end

  // read access
  assign rd_fire = host_alive_q && s_axil_arvalid && !rvalid_q;
  assign s_axil_arready = rd_fire;
  assign rd_addr = s_axil_araddr;
  assign s_axil_rvalid = rvalid_q;
  assign s_axil_rresp = rresp_q;
  assign s_axil_rdata = rdata_q;

  always_comb begin
    rd_value  = '0;
    rd_access = ACC_OK;
    if (rd_addr[1:0] != 2'b00) begin
      rd_access = ACC_DECERR;
    end else if (pd_rd_hit) begin
      rd_value = pd_rd_data;
    end else if (rd_dec.kind == CLASS_THREAD) begin
      unique case (rd_dec.field)
        2'd0: rd_value = AXIL_DATA_W'(thread_start_q[rd_dec.thread[THR_IDX_W-1:0]]);
        2'd1: rd_value = AXIL_DATA_W'(thread_share_q[rd_dec.thread[THR_IDX_W-1:0]]);
        default: rd_value = AXIL_DATA_W'(thread_wake_q[rd_dec.thread[THR_IDX_W-1:0]]);
      endcase
    end else if (rd_dec.kind == CLASS_RO_SHIFT) begin
      rd_value = AXIL_DATA_W'(ro_shift_q[(N_RO>1)?int'(rd_dec.ro) : 0]);
    end else if (rd_dec.kind == CLASS_TONE) begin
      unique case (rd_dec.field)
        2'd0: rd_value = AXIL_DATA_W'(ro_disc_q[(N_RO>1)?int'(rd_dec.ro) : 0][rd_dec.tone].coef_i);
        2'd1: rd_value = AXIL_DATA_W'(ro_disc_q[(N_RO>1)?int'(rd_dec.ro) : 0][rd_dec.tone].coef_q);
        default: rd_value = ro_disc_q[(N_RO>1)?int'(rd_dec.ro) : 0][rd_dec.tone].threshold;
      endcase
    end else begin
      unique case (rd_addr)
        REG_ID: rd_value = ID_VALUE;
        REG_BUILD: rd_value = {16'd0, 4'(IMEM_LOG2), 4'(N_THR), 4'(N_RO), 4'(N_OUT)};
        REG_CTRL, REG_TB_CTRL: rd_value = '0;
        REG_STATUS: rd_value = {30'd0, tb_armed_q, sched_host_running_i};
        REG_TB_LOAD_LO: rd_value = tb_load_q[REG_W-1:0];
        REG_TB_LOAD_HI: rd_value = AXIL_DATA_W'(tb_load_q[TIME_W-1:REG_W]);
        REG_TB_NOW_LO: rd_value = timebase_q[REG_W-1:0];
        REG_TB_NOW_HI: rd_value = AXIL_DATA_W'(tb_now_hi_q);
        REG_THREAD_EN: rd_value = AXIL_DATA_W'(thread_en_q);
        REG_LANE_EN: rd_value = AXIL_DATA_W'(lane_en_q);
        REG_BANK_SEL: rd_value = AXIL_DATA_W'(bank_sel_q);
        REG_BANK_STATUS: begin
          for (int lane = 0; lane < N_OUT; lane++) begin
            rd_value[lane] = lane_host_status_i[lane].bank_active;
            rd_value[FAULT_HI+lane] = bank_sel_q[lane] != lane_host_status_i[lane].bank_active;
          end
        end
        REG_THREAD_STATE: begin
          for (int thr = 0; thr < N_THR; thr++) begin
            rd_value[4*thr+:3] = sched_host_state_i[thr];
          end
        end
        REG_LANE_FAULT: begin
          for (int lane = 0; lane < N_OUT; lane++) begin
            rd_value[lane] = lane_host_status_i[lane].late;
            rd_value[FAULT_HI+lane] = lane_host_status_i[lane].collision;
            rd_value[MUTED_LSB+lane] = lane_host_status_i[lane].muted;
          end
        end
        REG_RO_FAULT: begin
          for (int ro_lane = 0; ro_lane < N_RO; ro_lane++) begin
            rd_value[ro_lane] = ro_host_status_i[ro_lane].late;
            rd_value[FAULT_HI+ro_lane] = ro_host_status_i[ro_lane].collision;
          end
        end
        REG_THREAD_FAULT: begin
          rd_value[N_THR-1:0] = thread_illegal_q;
          rd_value[FAULT_HI+:N_THR] = thread_overflow_q;
        end
        REG_MISC_FAULT: rd_value = {30'd0, fb_host_result_overflow_i, share_refused_q};
        REG_IRQ_EN: rd_value = AXIL_DATA_W'(irq_en_q);
        REG_RESULT_LEVEL: rd_value = AXIL_DATA_W'(fb_host_result_level_i);
        REG_RESULT_DROPS: rd_value = fb_host_result_drops_i;
        REG_SHARE_SUM: rd_value = AXIL_DATA_W'(share_sum_q);
        default: rd_access = ACC_DECERR;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rvalid_q <= 1'b0;
      rresp_q <= AXI_RESP_OKAY;
      rdata_q <= '0;
      tb_now_hi_q <= '0;
    end else if (rd_fire) begin
      rvalid_q <= 1'b1;
      rresp_q  <= (rd_access == ACC_DECERR) ? AXI_RESP_DECERR : AXI_RESP_OKAY;
      rdata_q  <= (rd_access == ACC_DECERR) ? '0 : rd_value;
      if (rd_addr == REG_TB_NOW_LO) begin
        tb_now_hi_q <= timebase_q[TIME_W-1:REG_W];
      end
    end else if (s_axil_rready) begin
      rvalid_q <= 1'b0;
    end
  end

  // interrupt
  logic lane_fault_any;
  logic ro_fault_any;

  always_comb begin
    lane_fault_any = 1'b0;
    ro_fault_any   = 1'b0;
    for (int lane = 0; lane < N_OUT; lane++) begin
      lane_fault_any |= lane_host_status_i[lane].late | lane_host_status_i[lane].collision;
    end
    for (int ro_lane = 0; ro_lane < N_RO; ro_lane++) begin
      ro_fault_any |= ro_host_status_i[ro_lane].late | ro_host_status_i[ro_lane].collision;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= (irq_en_q[IRQ_LANE] && lane_fault_any) || (irq_en_q[IRQ_RO] && ro_fault_any)
          || (irq_en_q[IRQ_THREAD] && (|thread_illegal_q || |thread_overflow_q))
          || (irq_en_q[IRQ_MISC] && (share_refused_q || fb_host_result_overflow_i))
          || (irq_en_q[IRQ_PD] && pd_clip_any);
    end
  end

  // outputs
  assign irq_o = irq_q;
  assign host_timebase_o = timebase_q;
  assign host_tb_armed_o = tb_armed_q;
  assign host_tb_load_now_o = tb_load_now_q;
  assign host_tb_value_o = word_of(tb_load_q);
  assign host_lane_tb_value_o = tb_lane_load_q;
  assign host_seq_run_o = ctrl_run_q;
  assign host_seq_abort_o = ctrl_abort_q;
  assign host_lane_enable_o = lane_en_q;
  assign host_lane_bank_sel_o = bank_sel_q;
  assign host_lane_fault_clear_o = lane_clear_q;
  assign host_ro_fault_clear_o = ro_clear_q;
  assign host_ro_shift_o = ro_shift_q;
  assign host_ro_disc_o = ro_disc_q;
  assign host_fb_overflow_clear_o = result_clear_q;

  always_comb begin
    for (int thr = 0; thr < N_THR; thr++) begin
      host_thread_cfg_o[thr].enable = thread_en_q[thr];
      host_thread_cfg_o[thr].start_pc = thread_start_q[thr];
      host_thread_cfg_o[thr].share = thread_share_q[thr];
      host_thread_cfg_o[thr].wake_mask = thread_wake_q[thr];
    end
  end

  tmg_host_pd #(
      .N_OUT(N_OUT)
  ) u_pd (
      .clk                (clk),
      .rst_n              (rst_n),
      .host_pd_wr_addr_i  (wr_addr),
      .host_pd_wr_data_i  (s_axil_wdata),
      .host_pd_wr_i       (wr_do),
      .pd_host_wr_hit_o   (pd_wr_hit),
      .pd_host_wr_refuse_o(pd_wr_refuse),
      .host_pd_wr_offer_i (wr_offer),
      .host_pd_wr_free_i  (wr_free),
      .host_pd_wr_ok_i    (wr_access == ACC_OK),
      .pd_host_wr_hold_o  (pd_wr_hold),
      .host_pd_rd_addr_i  (rd_addr),
      .pd_host_rd_hit_o   (pd_rd_hit),
      .pd_host_rd_data_o  (pd_rd_data),
      .lane_host_clip_i   (lane_host_clip_i),
      .pd_host_clip_o     (pd_clip_any),
      .host_pd_set_o      (host_pd_set_o),
      .host_pd_commit_o   (host_pd_commit_o)
  );

  tmg_host_mem #(
      .N_OUT     (N_OUT),
      .N_RO      (N_RO),
      .IMEM_DEPTH(IMEM_DEPTH)
  ) u_mem (
      .clk             (clk),
      .rst_n           (rst_n),
      .host_mem_alive_i(host_alive_q),
      .s_axi_awid      (s_axi_awid),
      .s_axi_awaddr    (s_axi_awaddr),
      .s_axi_awlen     (s_axi_awlen),
      .s_axi_awsize    (s_axi_awsize),
      .s_axi_awburst   (s_axi_awburst),
      .s_axi_awvalid   (s_axi_awvalid),
      .s_axi_awready   (s_axi_awready),
      .s_axi_wdata     (s_axi_wdata),
      .s_axi_wstrb     (s_axi_wstrb),
      .s_axi_wlast     (s_axi_wlast),
      .s_axi_wvalid    (s_axi_wvalid),
      .s_axi_wready    (s_axi_wready),
      .s_axi_bid       (s_axi_bid),
      .s_axi_bresp     (s_axi_bresp),
      .s_axi_bvalid    (s_axi_bvalid),
      .s_axi_bready    (s_axi_bready),
      .s_axi_arid      (s_axi_arid),
      .s_axi_araddr    (s_axi_araddr),
      .s_axi_arlen     (s_axi_arlen),
      .s_axi_arsize    (s_axi_arsize),
      .s_axi_arburst   (s_axi_arburst),
      .s_axi_arvalid   (s_axi_arvalid),
      .s_axi_arready   (s_axi_arready),
      .s_axi_rid       (s_axi_rid),
      .s_axi_rdata     (s_axi_rdata),
      .s_axi_rresp     (s_axi_rresp),
      .s_axi_rlast     (s_axi_rlast),
      .s_axi_rvalid    (s_axi_rvalid),
      .s_axi_rready    (s_axi_rready),
      .host_fetch_mem_o(host_fetch_mem_o),
      .fetch_host_mem_i(fetch_host_mem_i),
      .host_lane_mem_o (host_lane_mem_o),
      .lane_host_mem_i (lane_host_mem_i),
      .host_ro_mem_o   (host_ro_mem_o),
      .ro_host_mem_i   (ro_host_mem_i)
  );

endmodule
