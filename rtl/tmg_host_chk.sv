// assertions sample the reset that the flops use asynchronously
/* verilator lint_off SYNCASYNCNET */
module tmg_host_chk
  import tmg_pkg::*;
#(
    parameter int unsigned N_OUT = 8
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     host_alive_q,
    input logic [       TIME_W-1:0] host_timebase_o,
    input logic                     tb_load,
    input logic [       TIME_W-1:0] host_tb_value_o,
    input logic [       TIME_W-1:0] host_lane_tb_value_o,
    input logic [  AXIL_ADDR_W-1:0] s_axil_awaddr,
    input logic                     s_axil_awvalid,
    input logic                     s_axil_awready,
    // the lanes of a commit alone
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [  AXIL_DATA_W-1:0] s_axil_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [AXIL_DATA_W/8-1:0] s_axil_wstrb,
    input logic                     s_axil_wvalid,
    input logic                     s_axil_wready,
    input logic [              1:0] s_axil_bresp,
    input logic                     s_axil_bvalid,
    input logic                     s_axil_bready,
    input logic                     s_axil_arvalid,
    input logic                     s_axil_arready,
    input logic [  AXIL_DATA_W-1:0] s_axil_rdata,
    input logic [              1:0] s_axil_rresp,
    input logic                     s_axil_rvalid,
    input logic                     s_axil_rready,
    input logic [        N_OUT-1:0] host_pd_commit_o
);

  localparam logic [1:0] RESP_EXOKAY = 2'b01;
  localparam logic [AXIL_ADDR_W-1:0] REG_PD_COMMIT = 16'h064;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // the load strobe comes one cycle ahead of the loaded value
  // disable iff reads rst_n as it is, so the steps also wait for its sampled value
  a_tb_loaded :
  assert property (tb_load |=> host_timebase_o == $past(host_tb_value_o));
  a_tb_steps :
  assert property (rst_n && !tb_load |=> host_timebase_o == $past(
      host_timebase_o
  ) + TIME_W'(DAC_SAMPLES));
  // output lanes load their own time with the predistorter's lead added
  a_tb_lane_value :
  assert property (host_lane_tb_value_o == host_tb_value_o + TIME_W'(PD_LATENCY * DAC_SAMPLES));
  a_tb_word :
  assert property (host_tb_value_o[WORD_SHIFT-1:0] == '0 && host_timebase_o[WORD_SHIFT-1:0] == '0);

  // handshakes
  logic write_take;
  logic write_done;
  logic read_take;
  logic read_done;

  assign write_take = s_axil_awvalid && s_axil_awready;
  assign write_done = s_axil_bvalid && s_axil_bready;
  assign read_take  = s_axil_arvalid && s_axil_arready;
  assign read_done  = s_axil_rvalid && s_axil_rready;

  // accesses taken and not yet answered
  logic [1:0] write_open_q;
  logic [1:0] read_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_open_q <= '0;
      read_open_q  <= '0;
    end else begin
      write_open_q <= write_open_q + 2'(write_take) - 2'(write_done);
      read_open_q  <= read_open_q + 2'(read_take) - 2'(read_done);
    end
  end

  // address and data of a write are taken in one handshake
  a_write_together :
  assert property (s_axil_awready == s_axil_wready && write_take == (s_axil_wvalid && s_axil_wready));

  // one access at a time on each channel, answered in the next cycle
  a_no_write_while_b :
  assert property (s_axil_bvalid |-> !s_axil_awready);
  a_no_read_while_r :
  assert property (s_axil_rvalid |-> !s_axil_arready);
  a_b_next :
  assert property (write_take |=> s_axil_bvalid);
  a_r_next :
  assert property (read_take |=> s_axil_rvalid);

  // no response without an access
  a_b_taken :
  assert property (s_axil_bvalid |-> write_open_q != '0);
  a_r_taken :
  assert property (s_axil_rvalid |-> read_open_q != '0);

  // a PD_COMMIT write is taken a cycle after another write would be, and the commit pulse to the
  // lanes comes in the cycle of its handshake. both hold for a master that keeps a write stable
  // until it is taken, as AXI requires
  logic write_offer;
  logic commit_take;

  assign write_offer = host_alive_q && s_axil_awvalid && s_axil_wvalid;
  assign commit_take = write_take && s_axil_awaddr == REG_PD_COMMIT;

  a_write_prompt :
  assert property (write_offer && !s_axil_bvalid && s_axil_awaddr != REG_PD_COMMIT |->
      s_axil_awready);
  a_commit_waits :
  assert property (commit_take |-> $past(write_offer));
  a_commit_prompt :
  assert property (write_offer && !s_axil_bvalid && s_axil_awaddr == REG_PD_COMMIT && $past(
      write_offer
  ) |-> s_axil_awready);
  a_commit_pulse :
  assert property (host_pd_commit_o == ((commit_take && s_axil_wstrb == '1) ?
      s_axil_wdata[N_OUT-1:0] : '0));
  a_commit_strobe :
  assert property (commit_take && s_axil_wstrb != '1 |=> s_axil_bresp == AXI_RESP_SLVERR);

  c_commit_after_response :
  cover property (s_axil_bvalid && s_axil_bready && write_offer &&
      s_axil_awaddr == REG_PD_COMMIT ##1 commit_take);

  // responses held until taken
  a_b_held :
  assert property (s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp));
  a_r_held :
  assert property (s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      {s_axil_rresp, s_axil_rdata}
  ));

  // response codes, and an unmapped read returns zero
  a_b_code :
  assert property (s_axil_bvalid |-> s_axil_bresp != RESP_EXOKAY);
  a_r_code :
  assert property (s_axil_rvalid |-> s_axil_rresp == AXI_RESP_OKAY || s_axil_rresp == AXI_RESP_DECERR);
  a_r_decerr_zero :
  assert property (s_axil_rvalid && s_axil_rresp == AXI_RESP_DECERR |-> s_axil_rdata == '0);

endmodule
/* verilator lint_on SYNCASYNCNET */

bind tmg_host tmg_host_chk #(
    .N_OUT(N_OUT)
) u_tmg_host_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .host_alive_q        (host_alive_q),
    .host_timebase_o     (host_timebase_o),
    .tb_load             (tb_load),
    .host_tb_value_o     (host_tb_value_o),
    .host_lane_tb_value_o(host_lane_tb_value_o),
    .s_axil_awaddr       (s_axil_awaddr),
    .s_axil_awvalid      (s_axil_awvalid),
    .s_axil_awready      (s_axil_awready),
    .s_axil_wdata        (s_axil_wdata),
    .s_axil_wstrb        (s_axil_wstrb),
    .s_axil_wvalid       (s_axil_wvalid),
    .s_axil_wready       (s_axil_wready),
    .s_axil_bresp        (s_axil_bresp),
    .s_axil_bvalid       (s_axil_bvalid),
    .s_axil_bready       (s_axil_bready),
    .s_axil_arvalid      (s_axil_arvalid),
    .s_axil_arready      (s_axil_arready),
    .s_axil_rdata        (s_axil_rdata),
    .s_axil_rresp        (s_axil_rresp),
    .s_axil_rvalid       (s_axil_rvalid),
    .s_axil_rready       (s_axil_rready),
    .host_pd_commit_o    (host_pd_commit_o)
);
