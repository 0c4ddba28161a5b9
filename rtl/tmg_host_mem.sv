module tmg_host_mem
  import tmg_pkg::*;
#(
    parameter int unsigned N_OUT      = 8,
    parameter int unsigned N_RO       = 2,
    parameter int unsigned IMEM_DEPTH = 4096
) (
    input logic clk,
    input logic rst_n,
    input logic host_mem_alive_i,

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

    output mem_req_t             host_fetch_mem_o,
    input  mem_rsp_t             fetch_host_mem_i,
    output mem_req_t [N_OUT-1:0] host_lane_mem_o,
    input  mem_rsp_t [N_OUT-1:0] lane_host_mem_i,
    output mem_req_t [ N_RO-1:0] host_ro_mem_o,
    input  mem_rsp_t [ N_RO-1:0] ro_host_mem_i
);

  localparam logic [AXI_ADDR_W-1:0] WAVE_BASE = 32'h0010_0000;
  localparam logic [AXI_ADDR_W-1:0] WEIGHT_BASE = 32'h0020_0000;
  localparam int unsigned REGION_SHIFT = 15;
  localparam int unsigned BEAT_SHIFT = 4;
  localparam logic [2:0] BEAT_SIZE = 3'd4;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [AXI_ADDR_W-1:0] BEAT_BYTES = AXI_ADDR_W'(AXI_DATA_W / 8);
  localparam int unsigned TARGETS = 1 + N_OUT + N_RO;
  localparam int unsigned TARGET_W = $clog2(TARGETS + 1);
  localparam logic [TARGET_W-1:0] TARGET_NONE = TARGET_W'(TARGETS);
  localparam int unsigned READ_SLOTS = 4;
  localparam int unsigned SLOT_W = $clog2(READ_SLOTS);
  localparam int unsigned SLOT_COUNT_W = $clog2(READ_SLOTS + 1);

  typedef struct packed {
    logic [TARGET_W-1:0]   target;
    logic [MEM_ADDR_W-1:0] beat;
  } decode_t;

  // a beat on its way through the request and answer stages
  typedef struct packed {
    logic               valid;
    logic               write;
    logic               last;
    logic [1:0]         resp;
    logic [TARGETS-1:0] hit;
  } beat_t;

  typedef struct packed {
    logic [1:0] resp;
    logic       last;
  } slot_tag_t;

  // beat address to memory target
  function automatic decode_t decode(input logic [AXI_ADDR_W-1:0] addr);
    decode_t result;
    result.target = TARGET_NONE;
    result.beat   = MEM_ADDR_W'(addr[AXI_ADDR_W-1:BEAT_SHIFT]);
    if (addr < AXI_ADDR_W'(IMEM_DEPTH * 16)) begin
      result.target = '0;
    end else if (addr >= WAVE_BASE && addr < WAVE_BASE + AXI_ADDR_W'(N_OUT << REGION_SHIFT)) begin
      result.target = TARGET_W'(1 + ((addr - WAVE_BASE) >> REGION_SHIFT));
      result.beat   = MEM_ADDR_W'(addr[REGION_SHIFT-1:BEAT_SHIFT]);
    end else if (addr >= WEIGHT_BASE && addr < WEIGHT_BASE + AXI_ADDR_W'(N_RO << REGION_SHIFT)) begin
      result.target = TARGET_W'(1 + N_OUT + ((addr - WEIGHT_BASE) >> REGION_SHIFT));
      result.beat   = MEM_ADDR_W'(addr[REGION_SHIFT-1:BEAT_SHIFT]);
    end
    return result;
  endfunction

  // beat judged before the memory
  function automatic beat_t judge(input logic [TARGET_W-1:0] target, input logic bad_burst,
                                  input logic bad_strobe);
    beat_t beat;
    beat = '0;
    beat.valid = 1'b1;
    if (bad_burst || bad_strobe) begin
      beat.resp = AXI_RESP_SLVERR;
    end else if (target == TARGET_NONE) begin
      beat.resp = AXI_RESP_DECERR;
    end else begin
      beat.resp = AXI_RESP_OKAY;
      beat.hit  = TARGETS'(1) << target;
    end
    return beat;
  endfunction

  // worst response of a burst
  function automatic logic [1:0] worse(input logic [1:0] held, input logic [1:0] beat);
    if (held == AXI_RESP_DECERR || beat == AXI_RESP_DECERR) begin
      return AXI_RESP_DECERR;
    end
    if (held == AXI_RESP_SLVERR || beat == AXI_RESP_SLVERR) begin
      return AXI_RESP_SLVERR;
    end
    return AXI_RESP_OKAY;
  endfunction

  typedef enum logic [1:0] {
    WR_IDLE  = 2'd0,
    WR_DATA  = 2'd1,
    WR_DRAIN = 2'd2,
    WR_RESP  = 2'd3
  } wr_state_e;

  typedef enum logic [1:0] {
    RD_IDLE  = 2'd0,
    RD_ISSUE = 2'd1,
    RD_DRAIN = 2'd2
  } rd_state_e;

  wr_state_e                                    wr_state_q;
  logic      [    AXI_ID_W-1:0]                 wr_id_q;
  logic      [  AXI_ADDR_W-1:0]                 wr_addr_q;
  logic                                         wr_bad_burst_q;
  logic      [             1:0]                 wr_resp_q;
  logic                                         wr_take;

  rd_state_e                                    rd_state_q;
  logic      [    AXI_ID_W-1:0]                 rd_id_q;
  logic      [  AXI_ADDR_W-1:0]                 rd_addr_q;
  logic      [             7:0]                 rd_count_q;
  logic                                         rd_bad_burst_q;
  logic                                         rd_issue;
  logic                                         rd_pop;

  decode_t                                      wr_decode;
  decode_t                                      rd_decode;
  beat_t                                        req_next;
  beat_t                                        req_q;
  beat_t                                        memory_q;
  logic      [  MEM_ADDR_W-1:0]                 req_addr_q;
  logic      [  AXI_DATA_W-1:0]                 req_wdata_q;
  beat_t                                        answer_q;
  logic                                         answer_ready;
  logic                                         answer_error;
  logic      [  AXI_DATA_W-1:0]                 answer_rdata;
  logic      [             1:0]                 answer_resp;

  logic      [  READ_SLOTS-1:0][AXI_DATA_W-1:0] slot_data_q;
  slot_tag_t [  READ_SLOTS-1:0]                 slot_tag_q;
  logic      [      SLOT_W-1:0]                 slot_head_q;
  logic      [      SLOT_W-1:0]                 slot_tail_q;
  logic      [SLOT_COUNT_W-1:0]                 slot_used_q;
  logic      [SLOT_COUNT_W-1:0]                 slot_claimed_q;
  logic                                         slot_push;

  // writes go first, reads take the cycles between write beats. a slot freed by an R handshake
  // is claimed again in the same cycle, or a burst could not stream at the memories' latency.
  assign wr_take = s_axi_wvalid && s_axi_wready;
  assign rd_issue = rd_state_q == RD_ISSUE
      && (slot_claimed_q < SLOT_COUNT_W'(READ_SLOTS) || rd_pop) && !wr_take;

  assign wr_decode = decode(wr_addr_q);
  assign rd_decode = decode(rd_addr_q);

  always_comb begin
    req_next = '0;
    if (wr_take) begin
      req_next = judge(wr_decode.target, wr_bad_burst_q, s_axi_wstrb != '1);
      req_next.write = 1'b1;
      req_next.last = s_axi_wlast;
    end else if (rd_issue) begin
      req_next = judge(rd_decode.target, rd_bad_burst_q, 1'b0);
      req_next.last = rd_count_q == '0;
    end
  end

  // request stage, one beat a cycle to the targets, answered from their registers two cycles
  // later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q <= '0;
      memory_q <= '0;
      answer_q <= '0;
    end else begin
      req_q <= req_next;
      memory_q <= req_q;
      answer_q <= memory_q;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_take || rd_issue) begin
      req_addr_q <= wr_take ? wr_decode.beat : rd_decode.beat;
    end
    if (wr_take) begin
      req_wdata_q <= s_axi_wdata;
    end
  end

  always_comb begin
    host_fetch_mem_o = '0;
    host_lane_mem_o = '0;
    host_ro_mem_o = '0;
    host_fetch_mem_o.valid = req_q.hit[0];
    host_fetch_mem_o.write = req_q.write;
    host_fetch_mem_o.addr = req_addr_q;
    host_fetch_mem_o.wdata = req_wdata_q;
    for (int lane = 0; lane < N_OUT; lane++) begin
      host_lane_mem_o[lane].valid = req_q.hit[1+lane];
      host_lane_mem_o[lane].write = req_q.write;
      host_lane_mem_o[lane].addr  = req_addr_q;
      host_lane_mem_o[lane].wdata = req_wdata_q;
    end
    for (int ro = 0; ro < N_RO; ro++) begin
      host_ro_mem_o[ro].valid = req_q.hit[1+N_OUT+ro];
      host_ro_mem_o[ro].write = req_q.write;
      host_ro_mem_o[ro].addr  = req_addr_q;
      host_ro_mem_o[ro].wdata = req_wdata_q;
    end
  end

  // answer stage, the target of the beat answers
  // a beat that its target leaves unanswered gets SLVERR, so that the burst still ends
  always_comb begin
    answer_ready = answer_q.hit[0] && fetch_host_mem_i.ready;
    answer_error = answer_q.hit[0] && fetch_host_mem_i.error;
    answer_rdata = answer_q.hit[0] ? fetch_host_mem_i.rdata : '0;
    for (int lane = 0; lane < N_OUT; lane++) begin
      answer_ready |= answer_q.hit[1+lane] && lane_host_mem_i[lane].ready;
      answer_error |= answer_q.hit[1+lane] && lane_host_mem_i[lane].error;
      answer_rdata |= answer_q.hit[1+lane] ? lane_host_mem_i[lane].rdata : '0;
    end
    for (int ro = 0; ro < N_RO; ro++) begin
      answer_ready |= answer_q.hit[1+N_OUT+ro] && ro_host_mem_i[ro].ready;
      answer_error |= answer_q.hit[1+N_OUT+ro] && ro_host_mem_i[ro].error;
      answer_rdata |= answer_q.hit[1+N_OUT+ro] ? ro_host_mem_i[ro].rdata : '0;
    end
    answer_resp = answer_q.resp;
    if (answer_q.resp == AXI_RESP_OKAY && (answer_error || !answer_ready)) begin
      answer_resp = AXI_RESP_SLVERR;
    end
  end

  // write channel
  assign s_axi_awready = host_mem_alive_i && wr_state_q == WR_IDLE;
  assign s_axi_wready = host_mem_alive_i && wr_state_q == WR_DATA;
  assign s_axi_bvalid = wr_state_q == WR_RESP;
  assign s_axi_bid = wr_id_q;
  assign s_axi_bresp = wr_resp_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_state_q <= WR_IDLE;
      wr_id_q <= '0;
      wr_addr_q <= '0;
      wr_bad_burst_q <= 1'b0;
      wr_resp_q <= AXI_RESP_OKAY;
    end else begin
      if (answer_q.valid && answer_q.write) begin
        wr_resp_q <= worse(wr_resp_q, answer_resp);
      end
      unique case (wr_state_q)
        WR_IDLE: begin
          if (s_axi_awvalid && s_axi_awready) begin
            wr_state_q <= WR_DATA;
            wr_id_q <= s_axi_awid;
            wr_addr_q <= s_axi_awaddr;
            wr_bad_burst_q <= s_axi_awburst != BURST_INCR || s_axi_awsize != BEAT_SIZE
                || s_axi_awaddr[BEAT_SHIFT-1:0] != '0;
            wr_resp_q <= AXI_RESP_OKAY;
          end
        end
        WR_DATA: begin
          if (wr_take) begin
            wr_addr_q <= wr_addr_q + BEAT_BYTES;
            if (s_axi_wlast) begin
              wr_state_q <= WR_DRAIN;
            end
          end
        end
        WR_DRAIN: begin
          if (answer_q.valid && answer_q.write && answer_q.last) begin
            wr_state_q <= WR_RESP;
          end
        end
        WR_RESP: begin
          if (s_axi_bready) begin
            wr_state_q <= WR_IDLE;
          end
        end
        default: wr_state_q <= WR_IDLE;
      endcase
    end
  end

  // read channel
  assign s_axi_arready = host_mem_alive_i && rd_state_q == RD_IDLE;
  assign s_axi_rvalid = slot_used_q != '0;
  assign s_axi_rid = rd_id_q;
  assign s_axi_rdata = slot_data_q[slot_head_q];
  assign s_axi_rresp = slot_tag_q[slot_head_q].resp;
  assign s_axi_rlast = slot_tag_q[slot_head_q].last;
  assign rd_pop = s_axi_rvalid && s_axi_rready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_state_q <= RD_IDLE;
      rd_id_q <= '0;
      rd_addr_q <= '0;
      rd_count_q <= '0;
      rd_bad_burst_q <= 1'b0;
    end else begin
      unique case (rd_state_q)
        RD_IDLE: begin
          if (s_axi_arvalid && s_axi_arready) begin
            rd_state_q <= RD_ISSUE;
            rd_id_q <= s_axi_arid;
            rd_addr_q <= s_axi_araddr;
            rd_count_q <= s_axi_arlen;
            rd_bad_burst_q <= s_axi_arburst != BURST_INCR || s_axi_arsize != BEAT_SIZE
                || s_axi_araddr[BEAT_SHIFT-1:0] != '0;
          end
        end
        RD_ISSUE: begin
          if (rd_issue) begin
            rd_addr_q  <= rd_addr_q + BEAT_BYTES;
            rd_count_q <= rd_count_q - 8'd1;
            if (rd_count_q == '0) begin
              rd_state_q <= RD_DRAIN;
            end
          end
        end
        RD_DRAIN: begin
          if (rd_pop && s_axi_rlast) begin
            rd_state_q <= RD_IDLE;
          end
        end
        default: rd_state_q <= RD_IDLE;
      endcase
    end
  end

  // read beats wait in slots claimed at issue, so that an answer always has room
  assign slot_push = answer_q.valid && !answer_q.write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_head_q <= '0;
      slot_tail_q <= '0;
      slot_used_q <= '0;
      slot_claimed_q <= '0;
      slot_tag_q <= '0;
    end else begin
      if (slot_push) begin
        slot_tail_q <= slot_tail_q + SLOT_W'(1);
        slot_tag_q[slot_tail_q].resp <= answer_resp;
        slot_tag_q[slot_tail_q].last <= answer_q.last;
      end
      if (rd_pop) begin
        slot_head_q <= slot_head_q + SLOT_W'(1);
      end
      slot_used_q <= slot_used_q + SLOT_COUNT_W'(slot_push) - SLOT_COUNT_W'(rd_pop);
      slot_claimed_q <= slot_claimed_q + SLOT_COUNT_W'(rd_issue) - SLOT_COUNT_W'(rd_pop);
    end
  end

  // read data, zero for refused beats
  always_ff @(posedge clk) begin
    if (slot_push) begin
      slot_data_q[slot_tail_q] <= (answer_resp == AXI_RESP_OKAY) ? answer_rdata : '0;
    end
  end

endmodule
