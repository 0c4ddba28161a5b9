// assertions sample the reset that the flops use asynchronously
/* verilator lint_off SYNCASYNCNET */
module tmg_fetch_chk
  import tmg_pkg::*;
#(
    parameter int unsigned N_THR = 8
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               host_seq_abort_i,
    input logic                               host_req_valid,
    input logic                               host_req_write,
    input logic                               host_rsp_ready,
    input logic                               host_rsp_error,
    input logic [             AXI_DATA_W-1:0] host_rsp_rdata,
    input logic                               host_read_q,
    input logic                               host_rsp_clk_en,
    input logic                               sched_fetch_running_i,
    input logic [N_THR-1:0]                   head_valid,
    input logic [N_THR-1:0]                   sched_fetch_pop_i,
    input logic [N_THR-1:0][FETCH_WINDOW-1:0] win_valid_q,
    input logic [N_THR-1:0]                   flush,
    input logic [N_THR-1:0]                   brr_swap,
    input logic                               issue,
    input logic                               host_go,
    input logic                               ram_en,
    input logic [N_THR-1:0]                   active_q,
    input logic [N_THR-1:0]                   pick,
    input logic                               pick_tbuf,
    input logic                               issue_kept
);

  // a restarted or redirected thread reads its first line before any other
  // thread reads a line of its window
  logic [N_THR-1:0] owed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else if (host_seq_abort_i) begin
      owed_q <= '0;
    end else begin
      for (int t = 0; t < N_THR; t++) begin
        if (flush[t]) begin
          owed_q[t] <= !brr_swap[t];
        end else if (issue_kept && !pick_tbuf && pick[t]) begin
          owed_q[t] <= 1'b0;
        end
      end
    end
  end

  a_redirect_first :
  assert property (@(posedge clk) disable iff (!rst_n || host_seq_abort_i)
      issue_kept && |(owed_q & active_q) |-> |(pick & owed_q & active_q));

  // host port, answered from registers in the second cycle after the request
  a_host_error_answers :
  assert property (@(posedge clk) disable iff (!rst_n) host_rsp_error |-> host_rsp_ready);
  a_host_answered :
  assert property (@(posedge clk) disable iff (!rst_n) host_req_valid |-> ##2 host_rsp_ready);
  a_host_asked :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_rsp_ready |-> $past(host_req_valid, 2));
  a_host_refused_running :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_req_valid && sched_fetch_running_i |-> ##2 host_rsp_error);
  a_host_read_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_go && !host_req_write |-> ##2 host_rsp_ready && !host_rsp_error);

  // read data changes only in the cycle after an accepted read, and reads zero from reset
  a_host_rdata_held :
  assert property (@(posedge clk) disable iff (!rst_n) !host_read_q |=> $stable(host_rsp_rdata));
  a_host_rdata_reset :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(rst_n) |-> host_rsp_rdata == '0);

  tmg_gate_chk #(
      .WIDTH(AXI_DATA_W)
  ) u_host_rsp_gate_chk (
      .clk         (clk),
      .rst_n       (rst_n),
      .gate_en_i   (host_rsp_clk_en),
      .bank_write_i(host_read_q),
      .bank_i      (host_rsp_rdata)
  );
  a_port_shared :
  assert property (@(posedge clk) disable iff (!rst_n) !(issue && host_go));
  a_host_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) host_go |-> !sched_fetch_running_i && ram_en);

  // windows
  for (genvar t = 0; t < N_THR; t++) begin : g_thread
    for (genvar i = 1; i < FETCH_WINDOW; i++) begin : g_entry
      a_packed :
      assert property (@(posedge clk) disable iff (!rst_n) win_valid_q[t][i] |-> win_valid_q[t][i-1]);
    end
    a_pop_head :
    assert property (@(posedge clk) disable iff (!rst_n) sched_fetch_pop_i[t] |-> head_valid[t]);
    a_flush_empties :
    assert property (@(posedge clk) disable iff (!rst_n)
        flush[t] && !brr_swap[t] |=> win_valid_q[t] == '0);
    a_abort_empties :
    assert property (@(posedge clk) disable iff (!rst_n) host_seq_abort_i |=> win_valid_q[t] == '0);
  end

endmodule
/* verilator lint_on SYNCASYNCNET */

bind tmg_fetch tmg_fetch_chk #(
    .N_THR(N_THR)
) u_tmg_fetch_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .host_seq_abort_i     (host_seq_abort_i),
    .host_req_valid       (host_fetch_mem_i.valid),
    .host_req_write       (host_fetch_mem_i.write),
    .host_rsp_ready       (fetch_host_mem_o.ready),
    .host_rsp_error       (fetch_host_mem_o.error),
    .host_rsp_rdata       (fetch_host_mem_o.rdata),
    .host_read_q          (host_read_q),
    .host_rsp_clk_en      (host_rsp_clk_en),
    .sched_fetch_running_i(sched_fetch_running_i),
    .head_valid           (head_valid),
    .sched_fetch_pop_i    (sched_fetch_pop_i),
    .win_valid_q          (win_valid_q),
    .flush                (flush),
    .brr_swap             (brr_swap),
    .issue                (issue),
    .host_go              (host_go),
    .ram_en               (ram_en),
    .active_q             (active_q),
    .pick                 (pick),
    .pick_tbuf            (pick_tbuf),
    .issue_kept           (issue_kept)
);
