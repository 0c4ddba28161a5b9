// assertions sample the reset that the flops use asynchronously
/* verilator lint_off SYNCASYNCNET */
module tmg_host_mem_chk
  import tmg_pkg::*;
#(
    parameter int unsigned TARGETS      = 11,
    parameter int unsigned READ_SLOTS   = 4,
    parameter int unsigned SLOT_COUNT_W = 3
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [    AXI_ID_W-1:0] s_axi_awid,
    input logic                    s_axi_awvalid,
    input logic                    s_axi_awready,
    input logic                    s_axi_wlast,
    input logic                    s_axi_wvalid,
    input logic                    s_axi_wready,
    input logic                    s_axi_bvalid,
    input logic                    s_axi_bready,
    input logic [             1:0] s_axi_bresp,
    input logic [    AXI_ID_W-1:0] s_axi_bid,
    input logic [    AXI_ID_W-1:0] s_axi_arid,
    input logic [             7:0] s_axi_arlen,
    input logic                    s_axi_arvalid,
    input logic                    s_axi_arready,
    input logic                    s_axi_rvalid,
    input logic                    s_axi_rready,
    input logic [  AXI_DATA_W-1:0] s_axi_rdata,
    input logic [             1:0] s_axi_rresp,
    input logic                    s_axi_rlast,
    input logic [    AXI_ID_W-1:0] s_axi_rid,
    input logic [     TARGETS-1:0] request_hit,
    input logic                    answer_valid,
    input logic                    answer_write,
    input logic                    answer_ready,
    input logic [     TARGETS-1:0] answer_hit,
    input logic [SLOT_COUNT_W-1:0] slot_used_q,
    input logic [SLOT_COUNT_W-1:0] slot_claimed_q
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  localparam logic [1:0] RESP_EXOKAY = 2'b01;
  localparam int unsigned BEAT_COUNT_W = 9;
  localparam int unsigned RESPONSE_CYCLES = 8;

  // handshakes
  logic aw_take;
  logic w_take;
  logic b_take;
  logic ar_take;
  logic r_take;

  assign aw_take = s_axi_awvalid && s_axi_awready;
  assign w_take  = s_axi_wvalid && s_axi_wready;
  assign b_take  = s_axi_bvalid && s_axi_bready;
  assign ar_take = s_axi_arvalid && s_axi_arready;
  assign r_take  = s_axi_rvalid && s_axi_rready;

  // accepted write burst, until its response is taken
  logic                write_open_q;
  logic                write_ended_q;
  logic [AXI_ID_W-1:0] write_id_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_open_q  <= 1'b0;
      write_ended_q <= 1'b0;
      write_id_q    <= '0;
    end else begin
      if (aw_take) begin
        write_open_q  <= 1'b1;
        write_ended_q <= w_take && s_axi_wlast;
        write_id_q    <= s_axi_awid;
      end else begin
        if (b_take) begin
          write_open_q  <= 1'b0;
          write_ended_q <= 1'b0;
        end
        if (w_take && s_axi_wlast) begin
          write_ended_q <= 1'b1;
        end
      end
    end
  end

  // accepted read burst, beats not yet taken
  logic [BEAT_COUNT_W-1:0] read_left_q;
  logic [    AXI_ID_W-1:0] read_id_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_left_q <= '0;
      read_id_q   <= '0;
    end else begin
      if (ar_take) begin
        read_left_q <= BEAT_COUNT_W'(s_axi_arlen) + 1'b1;
        read_id_q   <= s_axi_arid;
      end else if (r_take) begin
        read_left_q <= read_left_q - 1'b1;
      end
    end
  end

  // one write burst at a time, its beats up to wlast, then one response with its id
  // awlen is not used, so the beats are counted by wlast alone
  a_aw_one :
  assert property (aw_take |-> !write_open_q || b_take);
  a_w_in_burst :
  assert property (w_take |-> aw_take || (write_open_q && !write_ended_q));
  a_w_streams :
  assert property (write_open_q && !write_ended_q && s_axi_wvalid |-> s_axi_wready);
  a_b_after_last :
  assert property (s_axi_bvalid |-> write_open_q && write_ended_q);
  a_b_id :
  assert property (s_axi_bvalid |-> s_axi_bid == write_id_q);
  a_b_given :
  assert property (w_take && s_axi_wlast |-> ##[1:RESPONSE_CYCLES] s_axi_bvalid);

  // one read burst at a time, arlen + 1 beats with its id, rlast on the last
  a_ar_one :
  assert property (ar_take |-> read_left_q == '0 || (read_left_q == BEAT_COUNT_W'(1) && r_take));
  a_r_in_burst :
  assert property (s_axi_rvalid |-> read_left_q != '0);
  a_r_last :
  assert property (s_axi_rvalid |-> s_axi_rlast == (read_left_q == BEAT_COUNT_W'(1)));
  a_r_id :
  assert property (s_axi_rvalid |-> s_axi_rid == read_id_q);

  // response codes, and a refused read beat returns zero
  a_b_code :
  assert property (s_axi_bvalid |-> s_axi_bresp != RESP_EXOKAY);
  a_r_code :
  assert property (s_axi_rvalid |-> s_axi_rresp != RESP_EXOKAY);
  a_r_refused_zero :
  assert property (s_axi_rvalid && s_axi_rresp != AXI_RESP_OKAY |-> s_axi_rdata == '0);

  // axi channels hold until taken
  a_b_held :
  assert property (s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable(
      {s_axi_bresp, s_axi_bid}
  ));
  a_r_held :
  assert property (s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid && $stable(
      {s_axi_rdata, s_axi_rresp, s_axi_rlast, s_axi_rid}
  ));

  // one target a request, and every request answered
  a_one_target :
  assert property ($onehot0(request_hit));
  a_answered :
  assert property (answer_valid && answer_hit != '0 |-> answer_ready);

  // a read answer always finds a slot
  a_slots_claimed :
  assert property (slot_used_q <= slot_claimed_q && slot_claimed_q <= SLOT_COUNT_W'(READ_SLOTS));
  a_slot_free :
  assert property (answer_valid && !answer_write |-> slot_used_q < slot_claimed_q);

  // the write channel closes while a burst drains
  a_no_write_in_drain :
  assert property (s_axi_bvalid |-> !s_axi_wready);

endmodule
/* verilator lint_on SYNCASYNCNET */

bind tmg_host_mem tmg_host_mem_chk #(
    .TARGETS     (TARGETS),
    .READ_SLOTS  (READ_SLOTS),
    .SLOT_COUNT_W(SLOT_COUNT_W)
) u_tmg_host_mem_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axi_awid    (s_axi_awid),
    .s_axi_awvalid (s_axi_awvalid),
    .s_axi_awready (s_axi_awready),
    .s_axi_wlast   (s_axi_wlast),
    .s_axi_wvalid  (s_axi_wvalid),
    .s_axi_wready  (s_axi_wready),
    .s_axi_bvalid  (s_axi_bvalid),
    .s_axi_bready  (s_axi_bready),
    .s_axi_bresp   (s_axi_bresp),
    .s_axi_bid     (s_axi_bid),
    .s_axi_arid    (s_axi_arid),
    .s_axi_arlen   (s_axi_arlen),
    .s_axi_arvalid (s_axi_arvalid),
    .s_axi_arready (s_axi_arready),
    .s_axi_rvalid  (s_axi_rvalid),
    .s_axi_rready  (s_axi_rready),
    .s_axi_rdata   (s_axi_rdata),
    .s_axi_rresp   (s_axi_rresp),
    .s_axi_rlast   (s_axi_rlast),
    .s_axi_rid     (s_axi_rid),
    .request_hit   (req_q.hit),
    .answer_valid  (answer_q.valid),
    .answer_write  (answer_q.write),
    .answer_ready  (answer_ready),
    .answer_hit    (answer_q.hit),
    .slot_used_q   (slot_used_q),
    .slot_claimed_q(slot_claimed_q)
);
