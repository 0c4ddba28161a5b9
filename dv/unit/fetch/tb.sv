`timescale 1ns / 1ps

module tb;
  import tmg_pkg::*;

  localparam int N_THR = 4;
  localparam int IMEM_DEPTH = 1024;
  localparam int CYCLES = 20000;
  localparam int WATCHDOG = 200000;
  localparam int NUM_SEEDS = 3;
  localparam int unsigned SEEDS[NUM_SEEDS] = '{32'd3, 32'd17, 32'd2024};

  logic                    clk = 1'b0;
  logic                    rst_n = 1'b0;

  logic                    host_seq_abort;
  thread_cfg_t [N_THR-1:0] host_thread_cfg;
  mem_req_t                host_fetch_mem;
  mem_rsp_t                fetch_host_mem;
  logic                    sched_fetch_running;
  win_head_t   [N_THR-1:0] fetch_sched_head;
  logic        [N_THR-1:0] sched_fetch_pop;
  logic        [N_THR-1:0] sched_fetch_owed;
  redirect_t               sched_fetch_start;
  logic        [N_THR-1:0] sched_fetch_brr;
  redirect_t               exec_fetch_redirect;

  always #1.5625 clk = ~clk;

  tmg_fetch #(
      .N_THR     (N_THR),
      .IMEM_DEPTH(IMEM_DEPTH)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .host_seq_abort_i     (host_seq_abort),
      .host_thread_cfg_i    (host_thread_cfg),
      .host_fetch_mem_i     (host_fetch_mem),
      .fetch_host_mem_o     (fetch_host_mem),
      .sched_fetch_running_i(sched_fetch_running),
      .fetch_sched_head_o   (fetch_sched_head),
      .sched_fetch_pop_i    (sched_fetch_pop),
      .sched_fetch_owed_i   (sched_fetch_owed),
      .sched_fetch_start_i  (sched_fetch_start),
      .sched_fetch_brr_i    (sched_fetch_brr),
      .exec_fetch_redirect_i(exec_fetch_redirect)
  );

  // issue shares of threads in loops, in both builds, on instances of their own
  bit          share_done_large;
  bit          share_done_small;
  int unsigned share_errors_large;
  int unsigned share_errors_small;

  tb_share #(
      .N_THR     (8),
      .IMEM_DEPTH(4096),
      .BUILD     ("large")
  ) u_share_large (
      .clk   (clk),
      .done  (share_done_large),
      .errors(share_errors_large)
  );

  tb_share #(
      .N_THR     (4),
      .IMEM_DEPTH(1024),
      .BUILD     ("small")
  ) u_share_small (
      .clk   (clk),
      .done  (share_done_small),
      .errors(share_errors_small)
  );

  logic        [BUNDLE_W-1:0] program_mem [IMEM_DEPTH];
  int unsigned                errors;
  int                         expect_pc   [     N_THR];
  bit                         started     [     N_THR];
  int                         pops;
  int                         busy_cycles;
  int                         head_cycles;
  int                         multi_swaps;
  bit                         favour_zero;
  bit                         gather;

  task automatic fail(input string message);
    errors++;
    $error("%s", message);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  function automatic int rand_range(input int low, input int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic ctl_op_e op_of(input logic [BUNDLE_W-1:0] raw);
    bundle_t b;
    b = raw;
    return b.ctl.op;
  endfunction

  function automatic int target_of(input logic [BUNDLE_W-1:0] raw);
    bundle_t b;
    b = raw;
    return int'(b.ctl.imm[BRANCH_TARGET_LSB+:PC_W]) % IMEM_DEPTH;
  endfunction

  // static prediction from the specification
  function automatic bit predicted(input int pc);
    ctl_op_e op;
    op = op_of(program_mem[pc]);
    if (op == CTL_JMP) return 1'b1;
    if (op inside {CTL_BEQ, CTL_BNE, CTL_BLT, CTL_BGE, CTL_BLTU, CTL_BGEU}) begin
      return target_of(program_mem[pc]) <= pc;
    end
    return 1'b0;
  endfunction

  // straight code with short backward loops, forward branches and result branches
  task automatic make_program();
    for (int n = 0; n < IMEM_DEPTH; n++) begin
      bundle_t b;
      int pick;
      b = '0;
      b.ctl.imm = $urandom;
      b.timed.payload = 52'({$urandom, $urandom});
      b.ctl.op = CTL_ADD;
      pick = rand_range(0, 99);
      if (pick < 8) begin
        b.ctl.op = CTL_BNE;
        b.ctl.imm[BRANCH_TARGET_LSB+:PC_W] = PC_W'((n >= 6) ? n - rand_range(2, 6) : n);
      end else if (pick < 12) begin
        b.ctl.op = CTL_BEQ;
        b.ctl.imm[BRANCH_TARGET_LSB+:PC_W] = PC_W'((n + rand_range(1, 9)) % IMEM_DEPTH);
      end else if (pick < 14) begin
        b.ctl.op = CTL_JMP;
        b.ctl.imm[BRANCH_TARGET_LSB+:PC_W] = PC_W'(rand_range(0, IMEM_DEPTH - 1));
      end else if (pick < 18) begin
        b.ctl.op = CTL_BRR;
        b.ctl.imm[BRANCH_TARGET_LSB+:PC_W] = PC_W'(rand_range(0, IMEM_DEPTH - 1));
      end
      program_mem[n] = b;
    end
  endtask

  task automatic host_access(input bit write, input int index, input logic [BUNDLE_W-1:0] data,
                             output logic [BUNDLE_W-1:0] rdata, output bit error);
    @(posedge clk);
    host_fetch_mem.valid <= 1'b1;
    host_fetch_mem.write <= write;
    host_fetch_mem.addr  <= MEM_ADDR_W'(index);
    host_fetch_mem.wdata <= data;
    @(posedge clk);
    host_fetch_mem.valid <= 1'b0;
    do @(posedge clk); while (!fetch_host_mem.ready);
    rdata = fetch_host_mem.rdata;
    error = fetch_host_mem.error;
  endtask

  // one read a cycle, each answered in the second cycle after it
  task automatic host_stream_read(input int first, input int count);
    int answered = 0;
    @(posedge clk);
    for (int k = 0; k <= count + 1; k++) begin
      host_fetch_mem.valid <= k < count;
      host_fetch_mem.write <= 1'b0;
      host_fetch_mem.addr  <= MEM_ADDR_W'((first + k) % IMEM_DEPTH);
      @(posedge clk);
      if (k > 1) begin
        if (!fetch_host_mem.ready || fetch_host_mem.error
            || fetch_host_mem.rdata !== program_mem[(first + k - 2) % IMEM_DEPTH])
          fail($sformatf("streamed read of bundle %0d", (first + k - 2) % IMEM_DEPTH));
        answered++;
      end
    end
    host_fetch_mem.valid <= 1'b0;
    if (answered != count) fail("streamed reads not all answered");
  endtask

  task automatic run_seed(input int unsigned seed);
    logic [BUNDLE_W-1:0] rdata;
    bit                  error;
    void'($urandom(seed));
    // thread 0 first in odd seeds, so its window runs back to back
    favour_zero = seed % 2 == 1;
    rst_n = 1'b0;
    host_seq_abort = 1'b0;
    host_thread_cfg = '0;
    host_fetch_mem = '0;
    sched_fetch_running = 1'b0;
    sched_fetch_pop = '0;
    sched_fetch_owed = '0;
    sched_fetch_start = '0;
    sched_fetch_brr = '0;
    exec_fetch_redirect = '0;
    foreach (started[t]) started[t] = 1'b0;
    foreach (host_thread_cfg[t])
      host_thread_cfg[t].share = SHARE_W'(rand_range(0, 1) * rand_range(1, 16));
    make_program();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // load and read back while stopped
    for (int n = 0; n < IMEM_DEPTH; n++) begin
      host_access(1'b1, n, program_mem[n], rdata, error);
      if (error) fail("write refused while stopped");
    end
    for (int i = 0; i < 64; i++) begin
      int n;
      n = rand_range(0, IMEM_DEPTH - 1);
      host_access(1'b0, n, '0, rdata, error);
      if (error || rdata !== program_mem[n]) fail($sformatf("read back of bundle %0d", n));
    end
    host_stream_read(rand_range(0, IMEM_DEPTH - 1), 64);

    // refused while running
    sched_fetch_running <= 1'b1;
    host_access(1'b1, 5, '1, rdata, error);
    if (!error) fail("write accepted while running");

    // start every thread, one per cycle
    for (int t = 0; t < N_THR; t++) begin
      @(posedge clk);
      expect_pc[t] = rand_range(0, IMEM_DEPTH - 1);
      started[t]   = 1'b1;
      sched_fetch_start <= '{valid: 1'b1, thread: THREAD_W'(t), pc: PC_W'(expect_pc[t])};
    end
    @(posedge clk);
    sched_fetch_start <= '0;

    for (int c = 0; c < CYCLES; c++) begin
      @(negedge clk);
      gather = c >= CYCLES / 2;
      check_and_drive();
    end
    // refused read while the threads have read lines of their own
    host_access(1'b0, 6, '0, rdata, error);
    if (!error) fail("read accepted while running");
    sched_fetch_running <= 1'b0;
    host_seq_abort <= 1'b1;
    @(posedge clk);
    host_seq_abort <= 1'b0;
    @(negedge clk);
    for (int t = 0; t < N_THR; t++) begin
      if (fetch_sched_head[t].valid) fail("window kept through abort");
    end
  endtask

  // the consumer pops like a scheduler, one dispatch per cycle plus result branches
  task automatic check_and_drive();
    logic      [N_THR-1:0] pop;
    logic      [N_THR-1:0] brr;
    redirect_t             redirect;
    int                    dispatcher;
    int                    brr_heads;
    pop = '0;
    brr = '0;
    redirect = '0;
    if (sched_fetch_start.valid) begin
      expect_pc[int'(sched_fetch_start.thread)] = int'(sched_fetch_start.pc);
      started[int'(sched_fetch_start.thread)]   = 1'b1;
    end
    if (exec_fetch_redirect.valid) begin
      expect_pc[int'(exec_fetch_redirect.thread)] = int'(exec_fetch_redirect.pc);
    end
    dispatcher = rand_range(favour_zero ? 1 : 0, N_THR - 1);
    brr_heads  = 0;
    for (int t = 0; t < N_THR; t++) begin
      if (started[t] && fetch_sched_head[t].valid && op_of(fetch_sched_head[t].bundle) == CTL_BRR)
        brr_heads++;
    end
    for (int t = 0; t < N_THR; t++) begin
      int pc;
      bit flushed;
      flushed = (sched_fetch_start.valid && int'(sched_fetch_start.thread) == t)
          || (exec_fetch_redirect.valid && int'(exec_fetch_redirect.thread) == t);
      if (!started[t] || flushed) continue;
      if (t == 0) busy_cycles++;
      if (!fetch_sched_head[t].valid) continue;
      if (t == 0) head_cycles++;
      pc = expect_pc[t];
      if (int'(fetch_sched_head[t].pc) != pc || fetch_sched_head[t].bundle !== program_mem[pc]
          || fetch_sched_head[t].pred_taken != predicted(
              pc
          )) begin
        fail($sformatf("thread %0d head pc %0d, expected %0d", t, fetch_sched_head[t].pc, pc));
        expect_pc[t] = int'(fetch_sched_head[t].pc);
        continue;
      end
      if (op_of(program_mem[pc]) == CTL_BRR) begin
        // in the second half result branches are held until several can resolve together
        if (gather ? brr_heads < 2 : rand_range(0, 3) != 0) continue;
        pop[t] = 1'b1;
        // taken result branches of any number of threads swap in one cycle
        if (rand_range(0, 3) != 0) begin
          brr[t] = 1'b1;
          expect_pc[t] = target_of(program_mem[pc]);
        end else begin
          expect_pc[t] = (pc + 1) % IMEM_DEPTH;
        end
      end else if ((favour_zero && t == 0) || (t == dispatcher && !pop[0])) begin
        // one dispatch per cycle
        pop[t] = 1'b1;
        pops++;
        expect_pc[t] = predicted(pc) ? target_of(program_mem[pc]) : (pc + 1) % IMEM_DEPTH;
        if (t != 0 && rand_range(0, 99) < 3) begin
          redirect = '{
              valid: 1'b1,
              thread: THREAD_W'(t),
              pc: PC_W'(rand_range(0, IMEM_DEPTH - 1))
          };
        end
      end
    end
    if ($countones(brr) > 1) multi_swaps++;
    // owed threads change now and then, as the share counters would move them
    if (rand_range(0, 7) == 0) sched_fetch_owed <= N_THR'($urandom);
    sched_fetch_pop <= pop;
    sched_fetch_brr <= brr;
    exec_fetch_redirect <= redirect;
    sched_fetch_start <= '0;
    // now and then a restart meets a redirect, so two threads wait for their first line
    if (redirect.valid && rand_range(0, 1) == 0) begin
      int other;
      other = (int'(redirect.thread) + rand_range(1, N_THR - 1)) % N_THR;
      if (started[other] && !pop[other]) begin
        sched_fetch_start <= '{
            valid: 1'b1,
            thread: THREAD_W'(other),
            pc: PC_W'(rand_range(0, IMEM_DEPTH - 1))
        };
      end
    end
    // pops and swaps act in the cycle they are presented
    @(posedge clk);
    sched_fetch_pop <= '0;
    sched_fetch_brr <= '0;
  endtask

  // every request answered in the second cycle after it, and none without one. read data holds
  // from the last accepted read, zero from reset.
  typedef struct packed {
    logic                  valid;
    logic                  write;
    logic                  refused;
    logic [MEM_ADDR_W-1:0] addr;
  } host_seen_t;

  host_seen_t [1:0] host_seen;
  logic [BUNDLE_W-1:0] host_held;

  always @(negedge clk) begin
    if (!rst_n) begin
      host_seen = '0;
      host_held = '0;
    end else begin
      if (fetch_host_mem.ready !== host_seen[1].valid
          || fetch_host_mem.error !== (host_seen[1].valid && host_seen[1].refused))
        fail($sformatf("host answer ready %0b error %0b, expected %0b %0b", fetch_host_mem.ready,
                       fetch_host_mem.error, host_seen[1].valid,
                       host_seen[1].valid && host_seen[1].refused));
      if (host_seen[1].valid && !host_seen[1].refused && !host_seen[1].write)
        host_held = program_mem[int'(host_seen[1].addr)%IMEM_DEPTH];
      if (fetch_host_mem.rdata !== host_held) fail("host read data not held from the last read");
      host_seen[1] = host_seen[0];
      host_seen[0] = '{
          valid: host_fetch_mem.valid,
          write: host_fetch_mem.write,
          refused: sched_fetch_running,
          addr: host_fetch_mem.addr
      };
    end
  end

  initial begin
    repeat (WATCHDOG * NUM_SEEDS) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

  initial begin
    int seed;
    // +seed=n moves every seed below by n - 1, so seed 1 keeps the fixed ones
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    errors = 0;
    pops = 0;
    busy_cycles = 0;
    head_cycles = 0;
    multi_swaps = 0;
    foreach (SEEDS[i]) begin
      run_seed(SEEDS[i] + seed - 1);
      $display("seed %0d done, thread 0 head ready in %0d of %0d cycles, %0d multiple swaps",
               SEEDS[i] + seed - 1, head_cycles, busy_cycles, multi_swaps);
    end
    wait (share_done_large && share_done_small);
    errors += share_errors_large + share_errors_small;
    if (errors == 0 && pops > 0 && multi_swaps > 0) $display("PASS");
    else $error("FAIL with %0d errors", errors);
    $finish;
  end

endmodule
