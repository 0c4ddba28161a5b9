module tmg_host_mem
  import tmg_pkg::*;
#(
  parameter int unsigned N_OUT      = 8,
  parameter int unsigned N_RO       = 2,
  parameter int unsigned IMEM_DEPTH = 4096
) (
  input  logic                      clk,
  input  logic                      rst_n,
  input  logic                      host_mem_alive_i,

  input  logic [AXI_ID_W-1:0]       s_axi_awid,
  input  logic [AXI_ADDR_W-1:0]     s_axi_awaddr,
  input  logic [7:0]                s_axi_awlen,
  input  logic [2:0]                s_axi_awsize,
  input  logic [1:0]                s_axi_awburst,
  input  logic                      s_axi_awvalid,
  output logic                      s_axi_awready,
  input  logic [AXI_DATA_W-1:0]     s_axi_wdata,
  input  logic [AXI_DATA_W/8-1:0]   s_axi_wstrb,
  input  logic                      s_axi_wlast,
  input  logic                      s_axi_wvalid,
  output logic                      s_axi_wready,
  output logic [AXI_ID_W-1:0]       s_axi_bid,
  output logic [1:0]                s_axi_bresp,
  output logic                      s_axi_bvalid,
  input  logic                      s_axi_bready,
  input  logic [AXI_ID_W-1:0]       s_axi_arid,
  input  logic [AXI_ADDR_W-1:0]     s_axi_araddr,
  input  logic [7:0]                s_axi_arlen,
  input  logic [2:0]                s_axi_arsize,
  input  logic [1:0]                s_axi_arburst,
  input  logic                      s_axi_arvalid,
  output logic                      s_axi_arready,
  output logic [AXI_ID_W-1:0]       s_axi_rid,
  output logic [AXI_DATA_W-1:0]     s_axi_rdata,
  output logic [1:0]                s_axi_rresp,
  output logic                      s_axi_rlast,
  output logic                      s_axi_rvalid,
  input  logic                      s_axi_rready,

  output mem_req_t                  host_fetch_mem_o,
  input  mem_rsp_t                  fetch_host_mem_i,
  output mem_req_t [N_OUT-1:0]      host_lane_mem_o,
  input  mem_rsp_t [N_OUT-1:0]      lane_host_mem_i,
  output mem_req_t [N_RO-1:0]       host_ro_mem_o,
  input  mem_rsp_t [N_RO-1:0]       ro_host_mem_i
);

  localparam logic [AXI_ADDR_W-1:0] WAVE_BASE = 32'h0010_0000;
  localparam logic [AXI_ADDR_W-1:0] WEIGHT_BASE = 32'h0020_0000;
  localparam int unsigned REGION_SHIFT = 15;
  localparam int unsigned BEAT_SHIFT = 4;
  localparam logic [2:0] BEAT_SIZE = 3'd4;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam int unsigned TARGETS = 1 + N_OUT + N_RO;
  localparam int unsigned TARGET_W = $clog2(TARGETS + 1);
  localparam logic [TARGET_W-1:0] TARGET_NONE = TARGET_W'(TARGETS);

  typedef struct packed {
    logic [TARGET_W-1:0]   target;
    logic [MEM_ADDR_W-1:0] beat;
  } decode_t;

  // beat address to memory target
  function automatic decode_t decode(input logic [AXI_ADDR_W-1:0] addr);
    decode_t result;
    result.target = TARGET_NONE;
    result.beat = MEM_ADDR_W'(addr[AXI_ADDR_W-1:BEAT_SHIFT]);
    if (addr < AXI_ADDR_W'(IMEM_DEPTH * 16)) begin
      result.target = '0;
    end else if (addr >= WAVE_BASE && addr < WAVE_BASE + AXI_ADDR_W'(N_OUT << REGION_SHIFT)) begin
      result.target = TARGET_W'(1 + ((addr - WAVE_BASE) >> REGION_SHIFT));
      result.beat = MEM_ADDR_W'(addr[REGION_SHIFT-1:BEAT_SHIFT]);
    end else if (addr >= WEIGHT_BASE && addr < WEIGHT_BASE + AXI_ADDR_W'(N_RO << REGION_SHIFT)) begin
      result.target = TARGET_W'(1 + N_OUT + ((addr - WEIGHT_BASE) >> REGION_SHIFT));
      result.beat = MEM_ADDR_W'(addr[REGION_SHIFT-1:BEAT_SHIFT]);
    end
    return result;
  endfunction

  // shared request, one at a time, writes before reads
  typedef enum logic [1:0] {
    WR_IDLE = 2'd0,
    WR_DATA = 2'd1,
    WR_RESP = 2'd2
  } wr_state_e;

  typedef enum logic [1:0] {
    RD_IDLE = 2'd0,
    RD_ISSUE = 2'd1,
    RD_DATA = 2'd2
  } rd_state_e;

  wr_state_e             wr_state_q;
  logic [AXI_ID_W-1:0]   wr_id_q;
  logic [AXI_ADDR_W-1:0] wr_addr_q;
  logic                  wr_bad_burst_q;
  logic [1:0]            wr_resp_q;

  rd_state_e             rd_state_q;
  logic [AXI_ID_W-1:0]   rd_id_q;
  logic [AXI_ADDR_W-1:0] rd_addr_q;
  logic [7:0]            rd_count_q;
  logic                  rd_bad_burst_q;
  logic [AXI_DATA_W-1:0] rd_data_q;
  logic [1:0]            rd_resp_q;

  decode_t               wr_decode;
  decode_t               rd_decode;
  logic                  wr_beat_refused;
  logic [1:0]            wr_beat_resp;
  logic                  rd_beat_refused;
  logic                  wr_request;
  logic                  rd_request;
  logic                  mem_req_write;
  decode_t               mem_decode;
  logic                  mem_rsp_ready;
  logic                  mem_rsp_error;
  logic [AXI_DATA_W-1:0] mem_rsp_rdata;
  logic                  wr_beat_done;
  logic                  rd_beat_done;
  logic                  rd_owns_mem_q;

  assign wr_decode = decode(wr_addr_q);
  assign rd_decode = decode(rd_addr_q);

  // write beat judged before the memory
  always_comb begin
    wr_beat_refused = 1'b1;
    wr_beat_resp = AXI_RESP_SLVERR;
    if (wr_bad_burst_q || s_axi_wstrb != '1) begin
      wr_beat_resp = AXI_RESP_SLVERR;
    end else if (wr_decode.target == TARGET_NONE) begin
      wr_beat_resp = AXI_RESP_DECERR;
    end else begin
      wr_beat_refused = 1'b0;
      wr_beat_resp = AXI_RESP_OKAY;
    end
  end

  always_comb begin
    rd_beat_refused = rd_bad_burst_q || rd_decode.target == TARGET_NONE;
  end

  // a read, once offered, keeps the memory until it is answered
  assign wr_request = wr_state_q == WR_DATA && s_axi_wvalid && !wr_beat_refused && !rd_owns_mem_q;
  assign rd_request = rd_state_q == RD_ISSUE && !rd_beat_refused && !wr_request;
  assign mem_req_write = wr_request;
  assign mem_decode = wr_request ? wr_decode : rd_decode;

  // fan out to targets
  always_comb begin
    host_fetch_mem_o = '0;
    host_lane_mem_o = '0;
    host_ro_mem_o = '0;
    host_fetch_mem_o.write = mem_req_write;
    host_fetch_mem_o.addr = mem_decode.beat;
    host_fetch_mem_o.wdata = s_axi_wdata;
    for (int lane = 0; lane < N_OUT; lane++) begin
      host_lane_mem_o[lane].write = mem_req_write;
      host_lane_mem_o[lane].addr = mem_decode.beat;
      host_lane_mem_o[lane].wdata = s_axi_wdata;
    end
    for (int ro = 0; ro < N_RO; ro++) begin
      host_ro_mem_o[ro].write = mem_req_write;
      host_ro_mem_o[ro].addr = mem_decode.beat;
      host_ro_mem_o[ro].wdata = s_axi_wdata;
    end
    if (wr_request || rd_request) begin
      if (mem_decode.target == '0) begin
        host_fetch_mem_o.valid = 1'b1;
      end
      for (int lane = 0; lane < N_OUT; lane++) begin
        if (mem_decode.target == TARGET_W'(1 + lane)) begin
          host_lane_mem_o[lane].valid = 1'b1;
        end
      end
      for (int ro = 0; ro < N_RO; ro++) begin
        if (mem_decode.target == TARGET_W'(1 + N_OUT + ro)) begin
          host_ro_mem_o[ro].valid = 1'b1;
        end
      end
    end
  end

  always_comb begin
    mem_rsp_ready = fetch_host_mem_i.ready && mem_decode.target == '0;
    mem_rsp_error = fetch_host_mem_i.error;
    mem_rsp_rdata = fetch_host_mem_i.rdata;
    for (int lane = 0; lane < N_OUT; lane++) begin
      if (mem_decode.target == TARGET_W'(1 + lane)) begin
        mem_rsp_ready = lane_host_mem_i[lane].ready;
        mem_rsp_error = lane_host_mem_i[lane].error;
        mem_rsp_rdata = lane_host_mem_i[lane].rdata;
      end
    end
    for (int ro = 0; ro < N_RO; ro++) begin
      if (mem_decode.target == TARGET_W'(1 + N_OUT + ro)) begin
        mem_rsp_ready = ro_host_mem_i[ro].ready;
        mem_rsp_error = ro_host_mem_i[ro].error;
        mem_rsp_rdata = ro_host_mem_i[ro].rdata;
      end
    end
  end

  assign wr_beat_done = wr_state_q == WR_DATA && s_axi_wvalid
      && (wr_beat_refused || (wr_request && mem_rsp_ready));
  assign rd_beat_done = rd_state_q == RD_ISSUE && (rd_beat_refused || (rd_request && mem_rsp_ready));

  // write channel
  assign s_axi_awready = host_mem_alive_i && wr_state_q == WR_IDLE;
  assign s_axi_wready = host_mem_alive_i && wr_beat_done;
  assign s_axi_bvalid = wr_state_q == WR_RESP;
  assign s_axi_bid = wr_id_q;
  assign s_axi_bresp = wr_resp_q;

  // worst response of the burst
  function automatic logic [1:0] worse(input logic [1:0] held, input logic [1:0] beat);
    if (held == AXI_RESP_DECERR || beat == AXI_RESP_DECERR) begin
      return AXI_RESP_DECERR;
    end
    if (held == AXI_RESP_SLVERR || beat == AXI_RESP_SLVERR) begin
      return AXI_RESP_SLVERR;
    end
    return AXI_RESP_OKAY;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_state_q <= WR_IDLE;
      wr_id_q <= '0;
      wr_addr_q <= '0;
      wr_bad_burst_q <= 1'b0;
      wr_resp_q <= AXI_RESP_OKAY;
    end else begin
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
          if (wr_beat_done) begin
            wr_addr_q <= wr_addr_q + AXI_ADDR_W'(AXI_DATA_W / 8);
            wr_resp_q <= worse(wr_resp_q, (!wr_beat_refused && mem_rsp_error) ? AXI_RESP_SLVERR
                : wr_beat_resp);
            if (s_axi_wlast) begin
              wr_state_q <= WR_RESP;
            end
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
  assign s_axi_rvalid = rd_state_q == RD_DATA;
  assign s_axi_rid = rd_id_q;
  assign s_axi_rdata = rd_data_q;
  assign s_axi_rresp = rd_resp_q;
  assign s_axi_rlast = rd_count_q == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_state_q <= RD_IDLE;
      rd_id_q <= '0;
      rd_addr_q <= '0;
      rd_count_q <= '0;
      rd_bad_burst_q <= 1'b0;
      rd_resp_q <= AXI_RESP_OKAY;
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
          if (rd_beat_done) begin
            rd_state_q <= RD_DATA;
            if (rd_bad_burst_q) begin
              rd_resp_q <= AXI_RESP_SLVERR;
            end else if (rd_decode.target == TARGET_NONE) begin
              rd_resp_q <= AXI_RESP_DECERR;
            end else if (mem_rsp_error) begin
              rd_resp_q <= AXI_RESP_SLVERR;
            end else begin
              rd_resp_q <= AXI_RESP_OKAY;
            end
          end
        end
        RD_DATA: begin
          if (s_axi_rready) begin
            rd_addr_q <= rd_addr_q + AXI_ADDR_W'(AXI_DATA_W / 8);
            rd_count_q <= rd_count_q - 8'd1;
            rd_state_q <= (rd_count_q == '0) ? RD_IDLE : RD_ISSUE;
          end
        end
        default: rd_state_q <= RD_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_owns_mem_q <= 1'b0;
    end else begin
      rd_owns_mem_q <= rd_request && !mem_rsp_ready;
    end
  end

  // read data, zero for refused beats
  always_ff @(posedge clk) begin
    if (rd_beat_done) begin
      rd_data_q <= (rd_beat_refused || mem_rsp_error) ? '0 : mem_rsp_rdata;
    end
  end

endmodule
