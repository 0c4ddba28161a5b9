// No port shows dispatch, so the share check logs the scheduler's issue
// port by hierarchical name. The port is registered and shows a bundle in
// the cycle after its dispatch, so the log names the cycle before.

integer issue_fd = 0;

always @(posedge clk) begin
  if (issue_fd != 0 && rst_n && dut.u_sched.sched_exec_issue_o.valid)
    $fwrite(
        issue_fd,
        "%0d %0d %0d\n",
        (timebase_o >> 3) - 1,
        dut.u_sched.sched_exec_issue_o.thread,
        dut.u_sched.sched_exec_issue_o.pc
    );
end

function automatic bundle_t alu_op(int op, int rd, int rs1, bit imm_sel, int src);
  return control_op(op, rd, rs1, imm_sel, 32'(src));
endfunction

// four bundles, always ready
function automatic void alu_loop(int first, ref bundle_t bundles[$]);
  bundles.push_back(alu_op(1, 1, 1, 1'b1, 1));
  bundles.push_back(alu_op(1, 2, 2, 1'b0, 1));
  bundles.push_back(alu_op(5, 3, 3, 1'b0, 2));
  bundles.push_back(jump_to(first));
endfunction

// timer at T, wait, then T += step; the bundle after the wait is the first
// issue after each wake
localparam int unsigned TOP_TIMER = 7;

function automatic void timer_loop(int first, longint start, int step, bit timed_first,
                                   ref bundle_t bundles[$]);
  bundles.push_back(control_op(OP_TABS, 0, 0, 1'b1, 32'(start)));
  bundles.push_back(timed_op(TOP_TIMER, 0, 1'b0, 0, '0));
  bundles.push_back(control_op(OP_WAIT, 0, 0, 1'b0, '0));
  if (timed_first) begin
    bundles.push_back(control_op(OP_TADD, 0, 0, 1'b1, 32'(step)) | timed_op(
                      TOP_TIMER, 0, 1'b0, step, '0));
    bundles.push_back(jump_to(first + 2));
  end else begin
    bundles.push_back(control_op(OP_TADD, 0, 0, 1'b1, 32'(step)));
    bundles.push_back(jump_to(first + 1));
  end
endfunction

// +share_config=A: eight loops, shares summing to 64
// +share_config=B: eight loops, shares summing to 50
// +share_config=C: six loops and two timer threads, shares summing to 64
// +share_config=D: as C, with the timer armed by the first bundle after the wait
// +share_config=E: eight timer threads as in D, all woken by timers of one cycle
task automatic test_share_target();
  string config_name;
  string out;
  int shares[8];
  bit timer_thread[8];
  int steps[8];
  int starts[8];
  bundle_t bundles[$];
  longint first_event;
  longint log_cycles = 100_032 + 256;
  int share_sum = 0;

  if (!$value$plusargs("share_config=%s", config_name)) config_name = "A";
  if (!$value$plusargs("out=%s", out)) out = ".";
  if (N_THR != 8) $fatal(1, "share target needs the large build");
  case (config_name)
    "A": shares = '{1, 2, 3, 5, 7, 10, 16, 20};
    "B": shares = '{0, 1, 4, 6, 9, 12, 15, 3};
    "C", "D": shares = '{4, 6, 8, 10, 12, 16, 4, 4};
    "E": shares = '{8, 8, 8, 8, 8, 8, 8, 8};
    default: $fatal(1, "unknown share config %s", config_name);
  endcase
  foreach (timer_thread[t])
    timer_thread[t] = ((config_name inside {"C", "D"}) && t >= 6) || config_name == "E";
  foreach (steps[t]) steps[t] = 128;
  if (config_name != "E") steps[6] = 96;
  first_event = (longint'(timebase_o) >> 3) + 4000;

  foreach (shares[t]) begin
    starts[t] = bundles.size();
    if (timer_thread[t])
      timer_loop(starts[t], 8 * first_event, 8 * steps[t], config_name inside {"D", "E"},
                 bundles);
    else alu_loop(starts[t], bundles);
  end
  load_bundles(0, bundles);
  foreach (shares[t]) begin
    reg_write(reg_thread_start(t), 32'(starts[t]));
    reg_write(reg_thread_share(t), 32'(shares[t]));
    reg_write(reg_thread_wake(t), timer_thread[t] ? 32'h10_0000 : 32'h0);
    share_sum += shares[t];
  end
  reg_check(REG_SHARE_SUM, 32'(share_sum));
  max_cycles = cycle + log_cycles + 20_000;

  issue_fd   = $fopen({out, "/issue_", config_name, ".txt"}, "w");
  foreach (shares[t]) begin
    if (timer_thread[t])
      $fwrite(issue_fd, "# timer %0d %0d %0d %0d\n", t, first_event, steps[t], starts[t] + 3);
    else $fwrite(issue_fd, "# loop %0d %0d\n", t, shares[t]);
  end
  start_threads(32'hFF);
  $fwrite(issue_fd, "# start %0d\n", timebase_o >> 3);
  wait_cycles(int'(log_cycles));
  $fwrite(issue_fd, "# end %0d\n", timebase_o >> 3);
  $fclose(issue_fd);
  issue_fd = 0;
  if (config_name != "E") reg_check(REG_THREAD_STATE, 32'h0011_1111, 32'h0077_7777);
  abort_sequencer();
endtask
