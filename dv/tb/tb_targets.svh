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

// +test=share_target with +programs=<file> runs the programs that file
// lists, one line "<program> <log>" each, every one from a reset. A program
// file holds lines "bundle <address> <hex>" and "reg <address> <value>" (both
// in hex) and "cycles <count>". The log takes every dispatch of the run, then
// the thread states, the faults and every result record.
task automatic share_program(string path, string out);
  string kind;
  integer fd;
  integer log_fd;
  int address;
  bundle_t word;
  logic [31:0] register_address;
  logic [31:0] value;
  longint run_cycles = 0;
  stream_record record;

  fd = $fopen(path, "r");
  if (fd == 0) $fatal(1, "cannot open %s", path);
  while ($fscanf(fd, "%s", kind) == 1) begin
    case (kind)
      "bundle": begin
        if ($fscanf(fd, "%h %h", address, word) != 2) $fatal(1, "%s: bad bundle line", path);
        mem_write_one(IMEM_BASE + 32'(16 * address), word, OKAY);
      end
      "reg": begin
        if ($fscanf(fd, "%h %h", register_address, value) != 2)
          $fatal(1, "%s: bad reg line", path);
        reg_write(16'(register_address), value);
      end
      "cycles": if ($fscanf(fd, "%d", run_cycles) != 1) $fatal(1, "%s: bad cycles line", path);
      default: $fatal(1, "%s: unknown line %s", path, kind);
    endcase
  end
  $fclose(fd);
  if (run_cycles <= 0) $fatal(1, "%s: no cycles line", path);
  max_cycles = cycle + longint'(run_cycles) + 20_000;
  while (stream_box.num() > 0) void'(stream_box.try_get(record));

  log_fd = $fopen(out, "w");
  if (log_fd == 0) $fatal(1, "cannot open %s", out);
  issue_fd = log_fd;
  reg_write(REG_CTRL, CTRL_RUN);
  $fwrite(log_fd, "# start %0d\n", timebase_o >> 3);
  wait_cycles(int'(run_cycles));
  $fwrite(log_fd, "# end %0d\n", timebase_o >> 3);
  issue_fd = 0;

  reg_read(REG_THREAD_STATE, value);
  $fwrite(log_fd, "# state %08h\n", value);
  reg_read(REG_THREAD_FAULT, value);
  $fwrite(log_fd, "# thread_fault %08h\n", value);
  reg_read(REG_RO_FAULT, value);
  $fwrite(log_fd, "# ro_fault %08h\n", value);
  while (stream_box.try_get(record) != 0)
    $fwrite(log_fd, "# record %032h %0d\n", record.data, record.time_seen >> 3);
  $fclose(log_fd);
  abort_sequencer();
endtask

task automatic share_programs(string list);
  string path;
  string out;
  integer fd = $fopen(list, "r");
  if (fd == 0) $fatal(1, "cannot open %s", list);
  while ($fscanf(fd, "%s %s", path, out) == 2) begin
    reset_block();
    share_program(path, out);
  end
  $fclose(fd);
endtask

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
  string programs;

  if ($value$plusargs("programs=%s", programs)) begin
    share_programs(programs);
    return;
  end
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
