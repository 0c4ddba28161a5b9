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
    input logic                    s_axi_wready,
    input logic                    s_axi_bvalid,
    input logic                    s_axi_bready,
    input logic [             1:0] s_axi_bresp,
    input logic [    AXI_ID_W-1:0] s_axi_bid,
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
    .s_axi_wready  (s_axi_wready),
    .s_axi_bvalid  (s_axi_bvalid),
    .s_axi_bready  (s_axi_bready),
    .s_axi_bresp   (s_axi_bresp),
    .s_axi_bid     (s_axi_bid),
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
