module tmg_fetch
  import tmg_pkg::*;
#(
    parameter int unsigned N_THR      = 8,
    parameter int unsigned IMEM_DEPTH = 4096
) (
    input logic clk,
    input logic rst_n,

    // host
    input  logic                    host_seq_abort_i,
    // only the shares are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  thread_cfg_t [N_THR-1:0] host_thread_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  mem_req_t                host_fetch_mem_i,
    output mem_rsp_t                fetch_host_mem_o,
    input  logic                    sched_fetch_running_i,

    // scheduler and exec
    output win_head_t [N_THR-1:0] fetch_sched_head_o,
    input  logic      [N_THR-1:0] sched_fetch_pop_i,
    input  logic      [N_THR-1:0] sched_fetch_owed_i,
    input  redirect_t             sched_fetch_start_i,
    input  logic      [N_THR-1:0] sched_fetch_brr_i,
    input  redirect_t             exec_fetch_redirect_i
);

  localparam int unsigned THR_IDX_W = (N_THR > 1) ? $clog2(N_THR) : 1;

  localparam int unsigned ROWS = IMEM_DEPTH / 2;
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned ADDR_W = $clog2(IMEM_DEPTH);
  localparam int unsigned LEVEL_W = $clog2(FETCH_WINDOW + 1);
  localparam logic [PC_W-1:0] PC_MASK = PC_W'(IMEM_DEPTH - 1);
  localparam int unsigned GROUPS = 2 + 3 * FETCH_WINDOW;

  // windows
  logic [   N_THR-1:0][FETCH_WINDOW-1:0]               win_valid_q;
  logic [   N_THR-1:0][FETCH_WINDOW-1:0][    PC_W-1:0] win_pc_q;
  logic [   N_THR-1:0][FETCH_WINDOW-1:0]               win_pred_q;
  logic [   N_THR-1:0][FETCH_WINDOW-1:0][BUNDLE_W-1:0] win_bundle_q;
  logic [   N_THR-1:0][FETCH_WINDOW-1:0]               win_valid_next;
  logic [   N_THR-1:0][FETCH_WINDOW-1:0][    PC_W-1:0] win_pc_next;
  logic [   N_THR-1:0][FETCH_WINDOW-1:0]               win_pred_next;
  logic [   N_THR-1:0][FETCH_WINDOW-1:0][BUNDLE_W-1:0] win_bundle_next;
  logic [   N_THR-1:0][     LEVEL_W-1:0]               level;
  logic [   N_THR-1:0]                                 head_valid;

  // taken-path buffers
  logic [   N_THR-1:0]                                 tbuf_valid_q;
  logic [   N_THR-1:0][        PC_W-1:0]               tbuf_pc_q;
  logic [   N_THR-1:0]                                 tbuf_two_q;
  logic [   N_THR-1:0][             1:0]               tbuf_pred_q;
  logic [   N_THR-1:0][             1:0][BUNDLE_W-1:0] tbuf_bundle_q;
  logic [   N_THR-1:0][        PC_W-1:0]               tbuf_next_pc_q;
  logic [   N_THR-1:0]                                 tbuf_want;
  logic [   N_THR-1:0][        PC_W-1:0]               tbuf_want_pc;
  logic [   N_THR-1:0][             1:0][   ROW_W-1:0] tbuf_want_row;

  // fetch state
  logic [   N_THR-1:0]                                 active_q;
  logic [   N_THR-1:0]                                 urgent_q;
  logic [   N_THR-1:0][        PC_W-1:0]               fetch_pc_q;
  logic [   N_THR-1:0][       ROW_W-1:0]               fetch_row_q;
  logic [   N_THR-1:0]                                 fetch_again_q;
  logic [   N_THR-1:0]                                 follow;
  logic [   N_THR-1:0][        PC_W-1:0]               read_pc;
  logic [   N_THR-1:0][             1:0][   ROW_W-1:0] read_row;
  logic [   N_THR-1:0]                                 read_again;
  logic [   N_THR-1:0]                                 flush;
  logic [   N_THR-1:0][        PC_W-1:0]               flush_pc;
  logic [   N_THR-1:0][       ROW_W-1:0]               flush_row;
  logic [   N_THR-1:0]                                 brr_swap;

  // read pipeline
  logic                                                rd_valid_q;
  logic                                                rd_tbuf_q;
  logic [THREAD_W-1:0]                                 rd_thread_q;
  logic [    PC_W-1:0]                                 rd_pc_q;
  logic                                                rd_again_q;
  logic                                                host_answer_q;
  logic                                                host_error_q;
  logic                                                host_read_q;
  logic                                                host_odd_q;

  // line decode
  logic [         1:0][    BUNDLE_W-1:0]               line;
  logic [         1:0][    BUNDLE_W-1:0]               line_bundle;
  logic [         1:0][        PC_W-1:0]               line_pc;
  logic [         1:0]                                 line_pred;
  logic [         1:0][        PC_W-1:0]               line_target;
  logic [         1:0][       ROW_W-1:0]               line_target_row;
  logic [         1:0]                                 line_self;
  logic                                                line_two;
  logic                                                line_half;
  logic                                                line_first_jump;
  logic [BUNDLE_W-1:0]                                 line_second_bundle;
  logic [    PC_W-1:0]                                 line_second_pc;
  logic                                                line_second_pred;
  logic [    PC_W-1:0]                                 line_next_pc;
  logic [   ROW_W-1:0]                                 line_next_row;
  logic                                                line_next_again;
  logic [   ROW_W-1:0]                                 line_second_row;
  logic                                                resp_win;
  logic                                                resp_tbuf;
  logic [   N_THR-1:0]                                 resp_mine;
  logic [   N_THR-1:0][        PC_W-1:0]               resp_pc;
  logic [   N_THR-1:0][       ROW_W-1:0]               resp_row;
  logic [   N_THR-1:0]                                 resp_again;

  // arbitration
  logic [   N_THR-1:0]                                 want_win;
  logic [   N_THR-1:0]                                 want_tbuf;
  logic [   N_THR-1:0][       LEVEL_W:0]               fill_level;
  logic [  GROUPS-1:0][       N_THR-1:0]               group;
  logic [   N_THR-1:0]                                 request;
  logic [   N_THR-1:0]                                 pick;
  logic [THREAD_W-1:0]                                 pick_thread;
  logic                                                pick_tbuf;
  logic [    PC_W-1:0]                                 pick_pc;
  logic [         1:0][       ROW_W-1:0]               pick_row;
  logic                                                issue;
  logic                                                issue_kept;
  logic [THREAD_W-1:0]                                 rr_q;

  // memory
  logic                                                host_go;
  logic                                                ram_en;
  logic [         1:0]                                 ram_we;
  logic [         1:0][       ROW_W-1:0]               ram_row;
  logic [  ADDR_W-1:0]                                 host_addr;

  // field extractors take the whole bundle, in the package's layout
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [PC_W-1:0] target_of(input bundle_t bundle);
    return bundle.ctl.imm[BRANCH_TARGET_LSB+:PC_W] & PC_MASK;
  endfunction

  function automatic ctl_op_e op_of(input bundle_t bundle);
    return bundle.ctl.op;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // jmp and backward branches are taken, brr never
  function automatic logic predict(input logic [BUNDLE_W-1:0] bundle, input logic [PC_W-1:0] pc);
    if (op_of(bundle) == CTL_JMP) begin
      return 1'b1;
    end
    if (op_of(bundle) inside {CTL_BEQ, CTL_BNE, CTL_BLT, CTL_BGE, CTL_BLTU, CTL_BGEU}) begin
      return target_of(bundle) <= pc;
    end
    return 1'b0;
  endfunction

  function automatic logic is_brr(input logic [BUNDLE_W-1:0] bundle);
    return op_of(bundle) == CTL_BRR;
  endfunction

  // bank 0 holds the even bundles, so a pair that starts on an odd bundle reads it a row later
  function automatic logic [ROW_W-1:0] second_row(input logic [ADDR_W-1:0] address);
    return address[ADDR_W-1:1] + ROW_W'(address[0]);
  endfunction

  // flushes
  always_comb begin
    for (int t = 0; t < N_THR; t++) begin
      brr_swap[t] = sched_fetch_brr_i[t];
      flush[t] = brr_swap[t];
      flush_pc[t] = tbuf_next_pc_q[t];
      if (exec_fetch_redirect_i.valid && exec_fetch_redirect_i.thread == THREAD_W'(t)) begin
        flush[t] = 1'b1;
        flush_pc[t] = exec_fetch_redirect_i.pc & PC_MASK;
      end
      if (sched_fetch_start_i.valid && sched_fetch_start_i.thread == THREAD_W'(t)) begin
        flush[t] = 1'b1;
        flush_pc[t] = sched_fetch_start_i.pc & PC_MASK;
      end
      flush_row[t] = second_row(flush_pc[t][ADDR_W-1:0]);
    end
  end

  // levels and the first brr of each window
  always_comb begin
    for (int t = 0; t < N_THR; t++) begin
      level[t] = '0;
      tbuf_want[t] = 1'b0;
      tbuf_want_pc[t] = '0;
      for (int i = FETCH_WINDOW - 1; i >= 0; i--) begin
        if (win_valid_q[t][i]) begin
          level[t] = level[t] + LEVEL_W'(1);
          if (is_brr(win_bundle_q[t][i])) begin
            tbuf_want[t] = 1'b1;
            tbuf_want_pc[t] = target_of(win_bundle_q[t][i]);
          end
        end
      end
      tbuf_want_row[t] = {2{tbuf_want_pc[t][ADDR_W-1:1]}};
    end
  end

  // next read of each thread. a thread read in the cycle its last read answers goes on where
  // that answer says, so no taken branch costs a read. the select is made per thread, ahead of
  // the pick, to keep the line's decode off the arbitration path.
  always_comb begin
    for (int t = 0; t < N_THR; t++) begin
      follow[t] = resp_win && rd_thread_q == THREAD_W'(t);
      if (follow[t]) begin
        read_pc[t] = line_next_pc;
        read_row[t] = {line_next_pc[ADDR_W-1:1], line_next_row};
        read_again[t] = line_next_again;
      end else begin
        read_pc[t] = fetch_pc_q[t];
        read_row[t] = {fetch_pc_q[t][ADDR_W-1:1], fetch_row_q[t]};
        read_again[t] = fetch_again_q[t];
      end
    end
  end

  // head, a brr waits for its taken path
  always_comb begin
    for (int t = 0; t < N_THR; t++) begin
      head_valid[t] = win_valid_q[t][0] &&
          (!is_brr(win_bundle_q[t][0]) ||
           (tbuf_valid_q[t] && tbuf_pc_q[t] == target_of(win_bundle_q[t][0])));
      fetch_sched_head_o[t].valid = head_valid[t];
      fetch_sched_head_o[t].pc = win_pc_q[t][0];
      fetch_sched_head_o[t].pred_taken = win_pred_q[t][0];
      fetch_sched_head_o[t].bundle = win_bundle_q[t][0];
    end
  end

  // arbitration: restarts, taken paths, owed threads by level, then the rest by level with
  // shared threads first. a window read in flight counts two bundles, so that the read behind it
  // finds room at least for its first.
  always_comb begin
    for (int t = 0; t < N_THR; t++) begin
      logic in_flight;
      in_flight = rd_valid_q && rd_thread_q == THREAD_W'(t);
      fill_level[t] = (LEVEL_W + 1)'(level[t]) + ((in_flight && !rd_tbuf_q) ? (LEVEL_W + 1)'(2) : '0);
      want_win[t] = active_q[t] && fill_level[t] < (LEVEL_W + 1)'(FETCH_WINDOW);
      want_tbuf[t] = active_q[t] && tbuf_want[t] && !in_flight && !urgent_q[t]
          && !(tbuf_valid_q[t] && tbuf_pc_q[t] == tbuf_want_pc[t]);
    end
    group = '0;
    group[0] = active_q & urgent_q;
    group[1] = want_tbuf;
    for (int t = 0; t < N_THR; t++) begin
      for (int l = 0; l < FETCH_WINDOW; l++) begin
        if (want_win[t] && !urgent_q[t] && !want_tbuf[t] && fill_level[t] == (LEVEL_W + 1)'(l)) begin
          if (sched_fetch_owed_i[t]) begin
            group[2+l][t] = 1'b1;
          end else begin
            group[2+FETCH_WINDOW+2*l+int'(host_thread_cfg_i[t].share=='0)][t] = 1'b1;
          end
        end
      end
    end
    request   = '0;
    pick_tbuf = 1'b0;
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (|group[g]) begin
        request   = group[g];
        pick_tbuf = g == 1;
      end
    end
  end

  assign host_go = host_fetch_mem_i.valid && !sched_fetch_running_i;
  assign pick = N_THR'(round_robin(MAX_THREADS'(request), rr_q));
  assign pick_thread = index_of(MAX_THREADS'(pick));
  assign pick_pc = pick_tbuf ? tbuf_want_pc[pick_thread[THR_IDX_W-1:0]]
      : read_pc[pick_thread[THR_IDX_W-1:0]];
  assign pick_row = pick_tbuf ? tbuf_want_row[pick_thread[THR_IDX_W-1:0]]
      : read_row[pick_thread[THR_IDX_W-1:0]];
  assign issue = |pick && !host_go;
  assign issue_kept = issue && !flush[pick_thread[THR_IDX_W-1:0]] && !host_seq_abort_i;

  // memory port, the host only while stopped
  assign host_addr = host_fetch_mem_i.addr[ADDR_W-1:0];
  // combinational request, latched by the memory clock gate at the rising edge
  assign ram_en = issue || host_go;
  assign ram_row[0] = host_go ? host_addr[ADDR_W-1:1] : pick_row[0];
  assign ram_row[1] = host_go ? host_addr[ADDR_W-1:1] : pick_row[1];
  assign ram_we[0] = host_go && host_fetch_mem_i.write && !host_addr[0];
  assign ram_we[1] = host_go && host_fetch_mem_i.write && host_addr[0];

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    tmg_ram_sp #(
        .DEPTH  (ROWS),
        .WIDTH  (BUNDLE_W),
        .SLICE_W(BUNDLE_W)
    ) u_ram (
        .clk  (clk),
        .en   (ram_en),
        .we   (ram_we[bank]),
        .addr (ram_row[bank]),
        .wdata(host_fetch_mem_i.wdata),
        .rdata(line[bank])
    );
  end

  // line decode, the bundle at rd_pc_q and the one after it
  always_comb begin
    line_pc[0] = rd_pc_q;
    line_pc[1] = (rd_pc_q + PC_W'(1)) & PC_MASK;
    line_bundle[0] = rd_pc_q[0] ? line[1] : line[0];
    line_bundle[1] = rd_pc_q[0] ? line[0] : line[1];
    for (int i = 0; i < 2; i++) begin
      line_pred[i] = predict(line_bundle[i], line_pc[i]);
      line_target[i] = target_of(line_bundle[i]);
      line_target_row[i] = second_row(line_target[i][ADDR_W-1:0]);
      line_self[i] = line_pred[i] && line_target[i] == line_pc[i];
    end

    // a read at a known branch to itself takes that bundle twice, so a one-bundle loop fills two
    // entries. the register, not the line, selects the second bundle, to keep the line's decode
    // off the data path. a taken-path read keeps both banks on one row, which keeps an add off
    // its address, so at an odd target it brings one bundle.
    line_half = rd_tbuf_q && rd_pc_q[0];
    line_two = rd_again_q ? line_self[0]
        : (!line_pred[0] || line_target[0] == line_pc[1]) && !line_half;
    line_second_bundle = rd_again_q ? line_bundle[0] : line_bundle[1];
    line_second_pc = rd_again_q ? line_pc[0] : line_pc[1];
    line_second_pred = rd_again_q ? line_pred[0] : line_pred[1];
    line_second_row = rd_again_q ? second_row(line_pc[0][ADDR_W-1:0]) :
        second_row(line_pc[1][ADDR_W-1:0]);

    // where the read goes on, with its bank 0 row and whether that bundle branches to itself.
    // each target's row is added ahead of the late selects.
    line_first_jump = line_two ? rd_again_q : line_pred[0];
    if (line_first_jump) begin
      line_next_pc = line_target[0];
      line_next_row = line_target_row[0];
      line_next_again = line_self[0];
    end else if (!line_two) begin
      line_next_pc = line_pc[1];
      line_next_row = second_row(line_pc[1][ADDR_W-1:0]);
      line_next_again = 1'b0;
    end else if (line_pred[1]) begin
      line_next_pc = line_target[1];
      line_next_row = line_target_row[1];
      line_next_again = line_self[1];
    end else begin
      line_next_pc = (rd_pc_q + PC_W'(2)) & PC_MASK;
      line_next_row = second_row(line_next_pc[ADDR_W-1:0]);
      line_next_again = 1'b0;
    end
  end

  assign resp_win  = rd_valid_q && !rd_tbuf_q;
  assign resp_tbuf = rd_valid_q && rd_tbuf_q;

  // window update
  always_comb begin
    for (int t = 0; t < N_THR; t++) begin
      logic [LEVEL_W-1:0] fill;
      win_valid_next[t] = '0;
      win_pc_next[t] = win_pc_q[t];
      win_pred_next[t] = win_pred_q[t];
      win_bundle_next[t] = win_bundle_q[t];
      resp_pc[t] = line_next_pc;
      resp_row[t] = line_next_row;
      resp_again[t] = line_next_again;
      resp_mine[t] = resp_win && rd_thread_q == THREAD_W'(t) && !flush[t];

      // pop
      for (int i = 0; i < FETCH_WINDOW; i++) begin
        if (sched_fetch_pop_i[t]) begin
          if (i < FETCH_WINDOW - 1) begin
            win_valid_next[t][i] = win_valid_q[t][i+1];
            win_pc_next[t][i] = win_pc_q[t][i+1];
            win_pred_next[t][i] = win_pred_q[t][i+1];
            win_bundle_next[t][i] = win_bundle_q[t][i+1];
          end
        end else begin
          win_valid_next[t][i] = win_valid_q[t][i];
        end
      end
      fill = level[t] - LEVEL_W'(sched_fetch_pop_i[t]);

      // fill from the line. a read is made only while its first bundle will fit, but a second
      // bundle may find the window full, and the thread then goes on from that bundle.
      if (resp_mine[t]) begin
        for (int i = 0; i < FETCH_WINDOW; i++) begin
          if (LEVEL_W'(i) == fill) begin
            win_valid_next[t][i] = 1'b1;
            win_pc_next[t][i] = line_pc[0];
            win_pred_next[t][i] = line_pred[0];
            win_bundle_next[t][i] = line_bundle[0];
          end
          if (line_two && LEVEL_W'(i) == fill + LEVEL_W'(1)) begin
            win_valid_next[t][i] = 1'b1;
            win_pc_next[t][i] = line_second_pc;
            win_pred_next[t][i] = line_second_pred;
            win_bundle_next[t][i] = line_second_bundle;
          end
        end
        if (line_two && fill == LEVEL_W'(FETCH_WINDOW - 1)) begin
          resp_pc[t] = line_second_pc;
          resp_row[t] = line_second_row;
          resp_again[t] = 1'b0;
        end
      end

      // restart, or swap to the taken path
      if (flush[t]) begin
        win_valid_next[t] = '0;
        if (brr_swap[t]) begin
          win_valid_next[t][0] = 1'b1;
          win_valid_next[t][1] = tbuf_two_q[t];
          win_pc_next[t][0] = tbuf_pc_q[t];
          win_pc_next[t][1] = (tbuf_pc_q[t] + PC_W'(1)) & PC_MASK;
          win_pred_next[t][0] = tbuf_pred_q[t][0];
          win_pred_next[t][1] = tbuf_pred_q[t][1];
          win_bundle_next[t][0] = tbuf_bundle_q[t][0];
          win_bundle_next[t][1] = tbuf_bundle_q[t][1];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_valid_q   <= '0;
      tbuf_valid_q  <= '0;
      active_q      <= '0;
      urgent_q      <= '0;
      fetch_pc_q    <= '0;
      fetch_row_q   <= '0;
      fetch_again_q <= '0;
      rd_valid_q    <= 1'b0;
      rr_q          <= '0;
    end else if (host_seq_abort_i) begin
      win_valid_q  <= '0;
      tbuf_valid_q <= '0;
      active_q     <= '0;
      urgent_q     <= '0;
      rd_valid_q   <= 1'b0;
    end else begin
      win_valid_q <= win_valid_next;
      rd_valid_q  <= issue_kept;
      if (issue) begin
        rr_q <= (pick_thread == THREAD_W'(N_THR - 1)) ? '0 : pick_thread + THREAD_W'(1);
      end
      for (int t = 0; t < N_THR; t++) begin
        if (sched_fetch_start_i.valid && sched_fetch_start_i.thread == THREAD_W'(t)) begin
          active_q[t] <= 1'b1;
        end
        if (flush[t]) begin
          urgent_q[t] <= !brr_swap[t];
          fetch_pc_q[t] <= flush_pc[t];
          fetch_row_q[t] <= flush_row[t];
          fetch_again_q[t] <= 1'b0;
          tbuf_valid_q[t] <= 1'b0;
        end else begin
          // every window answer sets where the thread goes on. a read made in the answer's own
          // cycle went there already, and its answer sets the place after it.
          if (resp_mine[t]) begin
            fetch_pc_q[t]    <= resp_pc[t];
            fetch_row_q[t]   <= resp_row[t];
            fetch_again_q[t] <= resp_again[t];
          end
          if (issue_kept && !pick_tbuf && pick[t]) begin
            urgent_q[t] <= 1'b0;
          end
          if (resp_tbuf && rd_thread_q == THREAD_W'(t)) begin
            tbuf_valid_q[t] <= 1'b1;
          end
        end
      end
    end
  end

  // datapath registers
  always_ff @(posedge clk) begin
    if (issue) begin
      rd_thread_q <= pick_thread;
      rd_pc_q     <= pick_pc;
      rd_tbuf_q   <= pick_tbuf;
      rd_again_q  <= read_again[pick_thread[THR_IDX_W-1:0]] && !pick_tbuf;
    end
    for (int t = 0; t < N_THR; t++) begin
      for (int i = 0; i < FETCH_WINDOW; i++) begin
        if (win_valid_next[t][i]) begin
          win_pc_q[t][i]     <= win_pc_next[t][i];
          win_pred_q[t][i]   <= win_pred_next[t][i];
          win_bundle_q[t][i] <= win_bundle_next[t][i];
        end
      end
      if (resp_tbuf && rd_thread_q == THREAD_W'(t)) begin
        tbuf_pc_q[t]      <= rd_pc_q;
        tbuf_two_q[t]     <= line_two;
        tbuf_pred_q[t]    <= {line_second_pred, line_pred[0]};
        tbuf_bundle_q[t]  <= {line_second_bundle, line_bundle[0]};
        tbuf_next_pc_q[t] <= line_next_pc;
      end
    end
  end

  // host port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_answer_q <= 1'b0;
      host_error_q  <= 1'b0;
      host_read_q   <= 1'b0;
    end else begin
      host_answer_q <= host_fetch_mem_i.valid;
      host_error_q  <= host_fetch_mem_i.valid && sched_fetch_running_i;
      host_read_q   <= host_go && !host_fetch_mem_i.write;
    end
  end

  always_ff @(posedge clk) begin
    if (host_go) begin
      host_odd_q <= host_addr[0];
    end
  end

  // host answer registers
  tmg_mem_answer #(
      .DATA_W(AXI_DATA_W)
  ) u_host_answer (
      .clk     (clk),
      .rst_n   (rst_n),
      .answer_i(host_answer_q),
      .error_i (host_error_q),
      .read_i  (host_read_q),
      .rdata_i (line[host_odd_q]),
      .ready_o (fetch_host_mem_o.ready),
      .error_o (fetch_host_mem_o.error),
      .rdata_o (fetch_host_mem_o.rdata)
  );

endmodule
