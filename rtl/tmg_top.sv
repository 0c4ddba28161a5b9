module tmg_top
  import tmg_pkg::*;
#(
    parameter int unsigned N_OUT      = 8,
    parameter int unsigned N_RO       = 2,
    parameter int unsigned N_THR      = 8,
    parameter int unsigned IMEM_DEPTH = 4096
) (
    input logic clk,
    input logic rst_n,

    // register slave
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

    // memory slave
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

    // result stream
    output logic [RESULT_W-1:0] m_axis_tdata,
    output logic                m_axis_tlast,
    output logic                m_axis_tvalid,
    input  logic                m_axis_tready,

    // converters
    output logic [N_OUT-1:0][DAC_WORD_W-1:0] dac_data_o,
    input  logic [ N_RO-1:0][ADC_WORD_W-1:0] adc_data_i,

    // timing and events
    input  logic [TRIGGERS-1:0] trig_i,
    input  logic                sync_i,
    output logic [  TIME_W-1:0] timebase_o,
    output logic                irq_o
);

  logic rst_sync_n;

  // host side
  logic [TIME_W-1:0] host_timebase;
  logic host_tb_armed;
  logic host_tb_load_now;
  logic [TIME_W-1:0] host_tb_value;
  logic [TIME_W-1:0] host_lane_tb_value;
  logic host_seq_run;
  logic host_seq_abort;
  thread_cfg_t [N_THR-1:0] host_thread_cfg;
  logic [N_OUT-1:0] host_lane_enable;
  logic [N_OUT-1:0] host_lane_bank_sel;
  fault_clear_t [N_OUT-1:0] host_lane_fault_clear;
  fault_clear_t [N_RO-1:0] host_ro_fault_clear;
  logic [N_RO-1:0][SHIFT_W-1:0] host_ro_shift;
  disc_cfg_t [N_RO-1:0][TONES-1:0] host_ro_disc;
  logic host_fb_overflow_clear;
  mem_req_t host_fetch_mem;
  mem_rsp_t fetch_host_mem;
  mem_req_t [N_OUT-1:0] host_lane_mem;
  mem_rsp_t [N_OUT-1:0] lane_host_mem;
  mem_req_t [N_RO-1:0] host_ro_mem;
  mem_rsp_t [N_RO-1:0] ro_host_mem;
  lane_status_t [N_OUT-1:0] lane_host_status;
  ro_status_t [N_RO-1:0] ro_host_status;

  // predistorters and their crossbar
  pd_set_t [N_OUT-1:0] host_pd_set;
  logic [N_OUT-1:0] host_pd_commit;
  logic [N_OUT-1:0] lane_host_clip;
  logic [N_OUT-1:0][DAC_WORD_W-1:0] lane_xt_word;
  pd_select_t [N_OUT-1:0][PD_SOURCES-1:0] lane_xt_select;
  pd_select_t [N_OUT-1:0][PD_SOURCES-1:0] lane_xt_source;
  logic [N_OUT-1:0][PD_SOURCES-1:0][DAC_WORD_W-1:0] xt_lane_word;
  logic [N_OUT-1:0][PD_SOURCES-1:0] xt_lane_nonzero;
  logic [N_OUT-1:0][PD_SOURCES-1:0] xt_lane_source_nonzero;
  logic [N_OUT-1:0][PD_SOURCES-1:0][SAMPLE_W-1:0] xt_lane_precursor;

  // thread pipeline
  win_head_t [N_THR-1:0] fetch_sched_head;
  logic [N_THR-1:0] sched_fetch_pop;
  redirect_t sched_fetch_start;
  logic [N_THR-1:0] sched_fetch_brr;
  logic [N_THR-1:0] sched_fetch_owed;
  issue_t sched_exec_issue;
  mload_t [N_THR-1:0] sched_exec_mload;
  thread_pulse_t sched_exec_start;
  redirect_t exec_redirect;
  thread_pulse_t exec_sched_halt;
  thread_pulse_t exec_sched_illegal;
  thread_state_e [N_THR-1:0] sched_host_state;
  logic sched_host_running;
  logic [N_THR-1:0] sched_host_illegal;
  logic [N_THR-1:0] sched_host_overflow;

  // timed inserts and credits
  tq_entry_t exec_tq_entry;
  logic [N_OUT-1:0] exec_lane_insert;
  logic [N_RO-1:0] exec_ro_insert;
  tq_free_t [N_OUT-1:0][TQ_RELEASE-1:0] lane_sched_free;
  tq_free_t [N_RO-1:0][TQ_RELEASE-1:0] ro_sched_free;
  thread_time_t exec_fb_timer;

  // results and events
  ro_result_t [N_RO-1:0][TONES-1:0] ro_fb_result;
  ro_drop_t [N_RO-1:0] ro_fb_drop;
  logic [N_THR-1:0][EVENT_COUNT_W-1:0] fb_sched_event_count;
  logic [N_THR-1:0][TIME_W-1:0] fb_sched_event_time;
  tq_free_t [RESULT_SOURCES-1:0] fb_sched_result;
  ro_drop_t [MAX_RO_LANES-1:0] fb_sched_drop;
  logic [RESULT_SOURCES-1:0] fb_sched_bit;
  logic [RESULT_SOURCES-1:0][TIME_W-1:0] fb_sched_bit_time;
  logic [$clog2(RESULT_FIFO_DEPTH+1)-1:0] fb_host_result_level;
  logic [REG_W-1:0] fb_host_result_drops;
  logic fb_host_result_overflow;

  assign timebase_o = host_timebase;

  tmg_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  tmg_host #(
      .N_OUT     (N_OUT),
      .N_RO      (N_RO),
      .N_THR     (N_THR),
      .IMEM_DEPTH(IMEM_DEPTH)
  ) u_host (
      .clk                      (clk),
      .rst_n                    (rst_sync_n),
      .s_axil_awaddr            (s_axil_awaddr),
      .s_axil_awprot            (s_axil_awprot),
      .s_axil_awvalid           (s_axil_awvalid),
      .s_axil_awready           (s_axil_awready),
      .s_axil_wdata             (s_axil_wdata),
      .s_axil_wstrb             (s_axil_wstrb),
      .s_axil_wvalid            (s_axil_wvalid),
      .s_axil_wready            (s_axil_wready),
      .s_axil_bresp             (s_axil_bresp),
      .s_axil_bvalid            (s_axil_bvalid),
      .s_axil_bready            (s_axil_bready),
      .s_axil_araddr            (s_axil_araddr),
      .s_axil_arprot            (s_axil_arprot),
      .s_axil_arvalid           (s_axil_arvalid),
      .s_axil_arready           (s_axil_arready),
      .s_axil_rdata             (s_axil_rdata),
      .s_axil_rresp             (s_axil_rresp),
      .s_axil_rvalid            (s_axil_rvalid),
      .s_axil_rready            (s_axil_rready),
      .s_axi_awid               (s_axi_awid),
      .s_axi_awaddr             (s_axi_awaddr),
      .s_axi_awlen              (s_axi_awlen),
      .s_axi_awsize             (s_axi_awsize),
      .s_axi_awburst            (s_axi_awburst),
      .s_axi_awvalid            (s_axi_awvalid),
      .s_axi_awready            (s_axi_awready),
      .s_axi_wdata              (s_axi_wdata),
      .s_axi_wstrb              (s_axi_wstrb),
      .s_axi_wlast              (s_axi_wlast),
      .s_axi_wvalid             (s_axi_wvalid),
      .s_axi_wready             (s_axi_wready),
      .s_axi_bid                (s_axi_bid),
      .s_axi_bresp              (s_axi_bresp),
      .s_axi_bvalid             (s_axi_bvalid),
      .s_axi_bready             (s_axi_bready),
      .s_axi_arid               (s_axi_arid),
      .s_axi_araddr             (s_axi_araddr),
      .s_axi_arlen              (s_axi_arlen),
      .s_axi_arsize             (s_axi_arsize),
      .s_axi_arburst            (s_axi_arburst),
      .s_axi_arvalid            (s_axi_arvalid),
      .s_axi_arready            (s_axi_arready),
      .s_axi_rid                (s_axi_rid),
      .s_axi_rdata              (s_axi_rdata),
      .s_axi_rresp              (s_axi_rresp),
      .s_axi_rlast              (s_axi_rlast),
      .s_axi_rvalid             (s_axi_rvalid),
      .s_axi_rready             (s_axi_rready),
      .sync_i                   (sync_i),
      .irq_o                    (irq_o),
      .host_timebase_o          (host_timebase),
      .host_tb_armed_o          (host_tb_armed),
      .host_tb_load_now_o       (host_tb_load_now),
      .host_tb_value_o          (host_tb_value),
      .host_lane_tb_value_o     (host_lane_tb_value),
      .host_seq_run_o           (host_seq_run),
      .host_seq_abort_o         (host_seq_abort),
      .host_thread_cfg_o        (host_thread_cfg),
      .host_lane_enable_o       (host_lane_enable),
      .host_lane_bank_sel_o     (host_lane_bank_sel),
      .host_lane_fault_clear_o  (host_lane_fault_clear),
      .host_ro_fault_clear_o    (host_ro_fault_clear),
      .host_ro_shift_o          (host_ro_shift),
      .host_ro_disc_o           (host_ro_disc),
      .host_fb_overflow_clear_o (host_fb_overflow_clear),
      .host_pd_set_o            (host_pd_set),
      .host_pd_commit_o         (host_pd_commit),
      .lane_host_clip_i         (lane_host_clip),
      .host_fetch_mem_o         (host_fetch_mem),
      .fetch_host_mem_i         (fetch_host_mem),
      .host_lane_mem_o          (host_lane_mem),
      .lane_host_mem_i          (lane_host_mem),
      .host_ro_mem_o            (host_ro_mem),
      .ro_host_mem_i            (ro_host_mem),
      .lane_host_status_i       (lane_host_status),
      .ro_host_status_i         (ro_host_status),
      .sched_host_state_i       (sched_host_state),
      .sched_host_running_i     (sched_host_running),
      .sched_host_illegal_i     (sched_host_illegal),
      .sched_host_overflow_i    (sched_host_overflow),
      .fb_host_result_level_i   (fb_host_result_level),
      .fb_host_result_drops_i   (fb_host_result_drops),
      .fb_host_result_overflow_i(fb_host_result_overflow)
  );

  tmg_fetch #(
      .N_THR     (N_THR),
      .IMEM_DEPTH(IMEM_DEPTH)
  ) u_fetch (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .host_seq_abort_i     (host_seq_abort),
      .host_thread_cfg_i    (host_thread_cfg),
      .host_fetch_mem_i     (host_fetch_mem),
      .fetch_host_mem_o     (fetch_host_mem),
      .sched_fetch_running_i(sched_host_running),
      .fetch_sched_head_o   (fetch_sched_head),
      .sched_fetch_pop_i    (sched_fetch_pop),
      .sched_fetch_owed_i   (sched_fetch_owed),
      .sched_fetch_start_i  (sched_fetch_start),
      .sched_fetch_brr_i    (sched_fetch_brr),
      .exec_fetch_redirect_i(exec_redirect)
  );

  tmg_sched #(
      .N_THR(N_THR),
      .N_OUT(N_OUT),
      .N_RO(N_RO),
      .IMEM_DEPTH(IMEM_DEPTH)
  ) u_sched (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .host_seq_abort_i      (host_seq_abort),
      .host_sched_run_i      (host_seq_run),
      .host_thread_cfg_i     (host_thread_cfg),
      .fetch_sched_head_i    (fetch_sched_head),
      .sched_fetch_pop_o     (sched_fetch_pop),
      .sched_fetch_start_o   (sched_fetch_start),
      .sched_fetch_brr_o     (sched_fetch_brr),
      .sched_fetch_owed_o    (sched_fetch_owed),
      .sched_exec_issue_o    (sched_exec_issue),
      .sched_exec_mload_o    (sched_exec_mload),
      .sched_exec_start_o    (sched_exec_start),
      .exec_sched_redirect_i (exec_redirect),
      .exec_sched_halt_i     (exec_sched_halt),
      .exec_sched_illegal_i  (exec_sched_illegal),
      .lane_sched_free_i     (lane_sched_free),
      .ro_sched_free_i       (ro_sched_free),
      .fb_sched_event_count_i(fb_sched_event_count),
      .fb_sched_event_time_i (fb_sched_event_time),
      .fb_sched_result_i     (fb_sched_result),
      .fb_sched_drop_i       (fb_sched_drop),
      .fb_sched_bit_i        (fb_sched_bit),
      .fb_sched_bit_time_i   (fb_sched_bit_time),
      .sched_host_state_o    (sched_host_state),
      .sched_host_running_o  (sched_host_running),
      .sched_host_illegal_o  (sched_host_illegal),
      .sched_host_overflow_o (sched_host_overflow)
  );

  tmg_exec #(
      .N_THR     (N_THR),
      .N_OUT     (N_OUT),
      .N_RO      (N_RO),
      .IMEM_DEPTH(IMEM_DEPTH)
  ) u_exec (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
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

  for (genvar lane = 0; lane < N_OUT; lane++) begin : g_lane
    tmg_lane u_lane (
        .clk                     (clk),
        .rst_n                   (rst_sync_n),
        .host_seq_abort_i        (host_seq_abort),
        .host_timebase_i         (host_timebase),
        .sync_i                  (sync_i),
        .host_tb_armed_i         (host_tb_armed),
        .host_tb_load_now_i      (host_tb_load_now),
        .host_tb_value_i         (host_lane_tb_value),
        .exec_lane_insert_i      (exec_lane_insert[lane]),
        .exec_tq_entry_i         (exec_tq_entry),
        .lane_sched_free_o       (lane_sched_free[lane]),
        .host_lane_enable_i      (host_lane_enable[lane]),
        .host_lane_bank_sel_i    (host_lane_bank_sel[lane]),
        .host_lane_fault_clear_i (host_lane_fault_clear[lane]),
        .host_lane_mem_i         (host_lane_mem[lane]),
        .lane_host_mem_o         (lane_host_mem[lane]),
        .lane_host_status_o      (lane_host_status[lane]),
        .host_pd_set_i           (host_pd_set[lane]),
        .host_pd_commit_i        (host_pd_commit[lane]),
        .lane_host_clip_o        (lane_host_clip[lane]),
        .lane_xt_word_o          (lane_xt_word[lane]),
        .lane_xt_select_o        (lane_xt_select[lane]),
        .lane_xt_source_o        (lane_xt_source[lane]),
        .xt_lane_word_i          (xt_lane_word[lane]),
        .xt_lane_nonzero_i       (xt_lane_nonzero[lane]),
        .xt_lane_source_nonzero_i(xt_lane_source_nonzero[lane]),
        .xt_lane_precursor_i     (xt_lane_precursor[lane]),
        .lane_dac_data_o         (dac_data_o[lane])
    );
  end

  tmg_xt #(
      .N_OUT(N_OUT)
  ) u_xt (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .lane_xt_word_i        (lane_xt_word),
      .pd_xt_select_i        (lane_xt_select),
      .pd_xt_source_i        (lane_xt_source),
      .xt_pd_word_o          (xt_lane_word),
      .xt_pd_nonzero_o       (xt_lane_nonzero),
      .xt_pd_source_nonzero_o(xt_lane_source_nonzero),
      .xt_pd_precursor_o     (xt_lane_precursor)
  );

  for (genvar ro = 0; ro < N_RO; ro++) begin : g_ro
    tmg_ro u_ro (
        .clk                  (clk),
        .rst_n                (rst_sync_n),
        .host_seq_abort_i     (host_seq_abort),
        .host_timebase_i      (host_timebase),
        .sync_i               (sync_i),
        .host_tb_armed_i      (host_tb_armed),
        .host_tb_load_now_i   (host_tb_load_now),
        .host_tb_value_i      (host_tb_value),
        .exec_ro_insert_i     (exec_ro_insert[ro]),
        .exec_tq_entry_i      (exec_tq_entry),
        .ro_sched_free_o      (ro_sched_free[ro]),
        .adc_ro_data_i        (adc_data_i[ro]),
        .host_ro_shift_i      (host_ro_shift[ro]),
        .host_ro_disc_i       (host_ro_disc[ro]),
        .host_ro_fault_clear_i(host_ro_fault_clear[ro]),
        .host_ro_mem_i        (host_ro_mem[ro]),
        .ro_host_mem_o        (ro_host_mem[ro]),
        .ro_host_status_o     (ro_host_status[ro]),
        .ro_fb_result_o       (ro_fb_result[ro]),
        .ro_fb_drop_o         (ro_fb_drop[ro])
    );
  end

  tmg_fb #(
      .N_THR(N_THR),
      .N_RO (N_RO)
  ) u_fb (
      .clk                      (clk),
      .rst_n                    (rst_sync_n),
      .host_seq_abort_i         (host_seq_abort),
      .host_timebase_i          (host_timebase),
      .sync_i                   (sync_i),
      .host_tb_armed_i          (host_tb_armed),
      .host_tb_load_now_i       (host_tb_load_now),
      .host_tb_value_i          (host_tb_value),
      .host_thread_cfg_i        (host_thread_cfg),
      .ro_fb_result_i           (ro_fb_result),
      .ro_fb_drop_i             (ro_fb_drop),
      .trig_i                   (trig_i),
      .exec_fb_timer_i          (exec_fb_timer),
      .fb_sched_event_count_o   (fb_sched_event_count),
      .fb_sched_event_time_o    (fb_sched_event_time),
      .fb_sched_result_o        (fb_sched_result),
      .fb_sched_drop_o          (fb_sched_drop),
      .fb_sched_bit_o           (fb_sched_bit),
      .fb_sched_bit_time_o      (fb_sched_bit_time),
      .m_axis_tdata             (m_axis_tdata),
      .m_axis_tlast             (m_axis_tlast),
      .m_axis_tvalid            (m_axis_tvalid),
      .m_axis_tready            (m_axis_tready),
      .fb_host_result_level_o   (fb_host_result_level),
      .fb_host_result_drops_o   (fb_host_result_drops),
      .fb_host_result_overflow_o(fb_host_result_overflow),
      .host_fb_overflow_clear_i (host_fb_overflow_clear)
  );

endmodule
