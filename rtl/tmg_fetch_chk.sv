// assertions sample the reset that the flops use asynchronously
/* verilator lint_off SYNCASYNCNET */
module tmg_fetch_chk
  import tmg_pkg::*;
#(
    parameter int unsigned N_THR      = 8,
    parameter int unsigned IMEM_DEPTH = 4096,
    parameter int unsigned LEVEL_W    = 3
) (
    input logic                                                        clk,
    input logic                                                        rst_n,
    input logic                                                        host_seq_abort_i,
    input logic                                                        host_req_valid,
    input logic                                                        host_req_write,
    input logic                                                        host_rsp_ready,
    input logic                                                        host_rsp_error,
    input logic [AXI_DATA_W-1:0]                                       host_rsp_rdata,
    input logic                                                        host_read_q,
    input logic                                                        sched_fetch_running_i,
    input logic [     N_THR-1:0]                                       head_valid,
    input logic [     N_THR-1:0]                                       sched_fetch_pop_i,
    input logic [     N_THR-1:0][      FETCH_WINDOW-1:0]               win_valid_q,
    input logic [     N_THR-1:0]                                       flush,
    input logic [     N_THR-1:0]                                       brr_swap,
    input logic                                                        issue,
    input logic                                                        host_go,
    input logic                                                        ram_en,
    input logic [     N_THR-1:0]                                       active_q,
    input logic [     N_THR-1:0]                                       pick,
    input logic                                                        pick_tbuf,
    input logic                                                        issue_kept,
    input logic [     N_THR-1:0]                                       sched_fetch_owed_i,
    input logic [     N_THR-1:0]                                       urgent_q,
    input logic [     N_THR-1:0]                                       want_win,
    input logic [     N_THR-1:0]                                       want_tbuf,
    input logic [     N_THR-1:0][             LEVEL_W:0]               fill_level,
    input logic                                                        rd_valid_q,
    input logic                                                        rd_tbuf_q,
    input logic [  THREAD_W-1:0]                                       rd_thread_q,
    input logic [      PC_W-1:0]                                       rd_pc_q,
    input logic                                                        line_two,
    input logic [     N_THR-1:0][      FETCH_WINDOW-1:0]               win_pred_q,
    input logic [     N_THR-1:0][      FETCH_WINDOW-1:0][    PC_W-1:0] win_pc_q,
    input logic [     N_THR-1:0][      FETCH_WINDOW-1:0][BUNDLE_W-1:0] win_bundle_q,
    input logic [     N_THR-1:0][              PC_W-1:0]               fetch_pc_q,
    input logic [     N_THR-1:0][$clog2(IMEM_DEPTH)-2:0]               fetch_row_q
);

  localparam int unsigned WAIT_W = $clog2(N_THR + 1);
  localparam int unsigned ROW_W = $clog2(IMEM_DEPTH) - 1;
  localparam logic [PC_W-1:0] PC_MASK = PC_W'(IMEM_DEPTH - 1);

  // the bundle that follows an entry on its predicted path
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [PC_W-1:0] successor(input logic [PC_W-1:0] pc, input logic taken,
                                                input bundle_t bundle);
    return taken ? bundle.ctl.imm[BRANCH_TARGET_LSB+:PC_W] & PC_MASK : (pc + PC_W'(1)) & PC_MASK;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // a restarted or redirected thread reads its first line before any other
  // thread reads a line of its window
  logic [N_THR-1:0] restart_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_q <= '0;
    end else if (host_seq_abort_i) begin
      restart_q <= '0;
    end else begin
      for (int t = 0; t < N_THR; t++) begin
        if (flush[t]) begin
          restart_q[t] <= !brr_swap[t];
        end else if (issue_kept && !pick_tbuf && pick[t]) begin
          restart_q[t] <= 1'b0;
        end
      end
    end
  end

  a_redirect_first :
  assert property (@(posedge clk) disable iff (!rst_n || host_seq_abort_i)
      issue_kept && |(restart_q & active_q) |-> |(pick & restart_q & active_q));

  // window reads go to owed threads first, the emptiest of them first
  logic [N_THR-1:0] owed_want;
  logic             owed_order;
  logic             read_fits;

  always_comb begin
    owed_want  = sched_fetch_owed_i & want_win & ~urgent_q & ~want_tbuf;
    owed_order = 1'b1;
    read_fits  = 1'b1;
    for (int t = 0; t < N_THR; t++) begin
      if (pick[t] && owed_want != '0) begin
        owed_order = owed_want[t];
        for (int u = 0; u < N_THR; u++) begin
          if (owed_want[u] && fill_level[u] < fill_level[t]) begin
            owed_order = 1'b0;
          end
        end
      end
      if (pick[t] && !pick_tbuf && !urgent_q[t]) begin
        read_fits = want_win[t] && fill_level[t] < (LEVEL_W + 1)'(FETCH_WINDOW);
      end
    end
  end

  a_owed_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue && (urgent_q & active_q) == '0 && want_tbuf == '0 |-> owed_order);
  a_read_fits :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> read_fits);

  // a window answer starts at the bundle after the window's last one, finds room for its first
  // bundle, and finds room for both when the thread is read again in its cycle, so the read
  // behind it is never made on a wrong path
  logic [N_THR-1:0][PC_W-1:0] last_next;
  logic [N_THR-1:0][     2:0] room;
  logic                       answer;
  logic                       answer_follows;
  logic                       answer_room;
  logic                       answer_whole;

  always_comb begin
    for (int t = 0; t < N_THR; t++) begin
      last_next[t] = '0;
      room[t] = 3'(FETCH_WINDOW) + 3'(sched_fetch_pop_i[t]);
      for (int i = 0; i < FETCH_WINDOW; i++) begin
        if (win_valid_q[t][i]) begin
          last_next[t] = successor(win_pc_q[t][i], win_pred_q[t][i], win_bundle_q[t][i]);
          room[t] = room[t] - 3'(1);
        end
      end
    end
    answer = 1'b0;
    answer_follows = 1'b1;
    answer_room = 1'b1;
    answer_whole = 1'b1;
    for (int t = 0; t < N_THR; t++) begin
      if (rd_valid_q && !rd_tbuf_q && rd_thread_q == THREAD_W'(t) && !flush[t]) begin
        answer = 1'b1;
        answer_follows = win_valid_q[t] == '0 || rd_pc_q == last_next[t];
        answer_room = room[t] != '0;
        answer_whole = !issue || !pick[t] || pick_tbuf || room[t] >= (line_two ? 3'(2) : 3'(1));
      end
    end
  end

  a_answer_follows :
  assert property (@(posedge clk) disable iff (!rst_n || host_seq_abort_i)
      answer |-> answer_follows);
  a_answer_room :
  assert property (@(posedge clk) disable iff (!rst_n || host_seq_abort_i) answer |-> answer_room);
  a_answer_whole :
  assert property (@(posedge clk) disable iff (!rst_n || host_seq_abort_i) answer |-> answer_whole);

  // an owed thread with nothing in its window or in flight waits for at most one window read of
  // each other thread. a restart or taken-path read moves the round-robin pointer, so the count
  // starts again after one.
  logic                         window_read;
  logic [N_THR-1:0][WAIT_W-1:0] owed_wait_q;

  assign window_read = issue && !pick_tbuf && (pick & urgent_q & active_q) == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_wait_q <= '0;
    end else begin
      for (int t = 0; t < N_THR; t++) begin
        if (!owed_want[t] || fill_level[t] != '0 || pick[t] || host_seq_abort_i
            || (issue && !window_read)) begin
          owed_wait_q[t] <= '0;
        end else if (window_read && owed_wait_q[t] != WAIT_W'(N_THR)) begin
          owed_wait_q[t] <= owed_wait_q[t] + WAIT_W'(1);
        end
      end
    end
  end

  // host port, answered from registers in the second cycle after the request
  a_host_error_answers :
  assert property (@(posedge clk) disable iff (!rst_n) host_rsp_error |-> host_rsp_ready);
  a_host_answered :
  assert property (@(posedge clk) disable iff (!rst_n) host_req_valid |-> ##2 host_rsp_ready);
  a_host_asked :
  assert property (@(posedge clk) disable iff (!rst_n) host_rsp_ready |-> $past(host_req_valid, 2));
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
  a_port_shared :
  assert property (@(posedge clk) disable iff (!rst_n) !(issue && host_go));
  a_host_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) host_go |-> !sched_fetch_running_i && ram_en);

  // windows
  for (genvar t = 0; t < N_THR; t++) begin : g_thread
    for (genvar i = 1; i < FETCH_WINDOW; i++) begin : g_entry
      a_packed :
      assert property (@(posedge clk) disable iff (!rst_n) win_valid_q[t][i] |-> win_valid_q[t][i-1]);
      // each entry is the bundle after the one ahead of it on the predicted path
      a_path :
      assert property (@(posedge clk) disable iff (!rst_n) win_valid_q[t][i] |->
          win_pc_q[t][i] == successor(
          win_pc_q[t][i-1], win_pred_q[t][i-1], win_bundle_q[t][i-1]
      ));
    end
    a_pop_head :
    assert property (@(posedge clk) disable iff (!rst_n) sched_fetch_pop_i[t] |-> head_valid[t]);
    a_flush_empties :
    assert property (@(posedge clk) disable iff (!rst_n)
        flush[t] && !brr_swap[t] |=> win_valid_q[t] == '0);
    a_abort_empties :
    assert property (@(posedge clk) disable iff (!rst_n) host_seq_abort_i |=> win_valid_q[t] == '0);
    // bank 0 is read a row after bank 1 exactly when the pair starts on an odd bundle
    a_row_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        fetch_row_q[t] == fetch_pc_q[t][ROW_W:1] + ROW_W'(fetch_pc_q[t][0]));
    a_owed_served :
    assert property (@(posedge clk) disable iff (!rst_n) owed_wait_q[t] < WAIT_W'(N_THR));
  end

endmodule
/* verilator lint_on SYNCASYNCNET */

bind tmg_fetch tmg_fetch_chk #(
    .N_THR     (N_THR),
    .IMEM_DEPTH(IMEM_DEPTH),
    .LEVEL_W   (LEVEL_W)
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
    .issue_kept           (issue_kept),
    .sched_fetch_owed_i   (sched_fetch_owed_i),
    .urgent_q             (urgent_q),
    .want_win             (want_win),
    .want_tbuf            (want_tbuf),
    .fill_level           (fill_level),
    .rd_valid_q           (rd_valid_q),
    .rd_tbuf_q            (rd_tbuf_q),
    .rd_thread_q          (rd_thread_q),
    .rd_pc_q              (rd_pc_q),
    .line_two             (line_two),
    .win_pred_q           (win_pred_q),
    .win_pc_q             (win_pc_q),
    .win_bundle_q         (win_bundle_q),
    .fetch_pc_q           (fetch_pc_q),
    .fetch_row_q          (fetch_row_q)
);
