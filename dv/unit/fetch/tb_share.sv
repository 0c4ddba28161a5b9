`timescale 1ns / 1ps

module tb_share
  import tmg_pkg::*;
#(
    parameter int    N_THR      = 8,
    parameter int    IMEM_DEPTH = 4096,
    parameter string BUILD      = "large"
) (
    input  logic        clk,
    output bit          done,
    output int unsigned errors
);

  localparam int WINDOW = 64;
  localparam int WARM_WINDOWS = 3;
  localparam int WINDOWS = 160;
  localparam int MAX_REPORTS = 10;

  // program places, each loop ends in a backward bne or a jmp to its first bundle
  localparam int BLOCKS_EVEN = 20;
  localparam int BLOCKS_ODD = 31;
  localparam int LOOP2_EVEN = 100;
  localparam int LOOP2_ODD = 201;
  localparam int LOOP3_EVEN = 300;
  localparam int LOOP3_ODD = 401;
  localparam int LOOP4_EVEN = 500;
  localparam int LOOP4_ODD = 601;
  localparam int SELF_BASE = 700;
  localparam int THREE_BASE = 800;
  localparam int MIXED_BASE = 900;
  localparam int JUMP_EVEN = 650;
  localparam int JUMP_ODD = 661;
  localparam int CHAINS_BASE = 725;

  // paths of blocks, each block closed by a jmp to the next and the last by a bne to the first,
  // every block in a row of its own. a block of one bundle is a jump to a jump.
  localparam int PATHS = 7;
  localparam int PATH_BLOCKS = 12;
  localparam string PATH_NAME[PATHS] = '{
      "three taken branches from even bundles",
      "three taken branches from odd bundles",
      "five jumps to jumps at even bundles",
      "six jumps to jumps at odd bundles",
      "seven taken branches at either alignment",
      "twelve jumps to jumps at either alignment",
      "four taken branches at either alignment"
  };
  localparam int PATH_START[PATHS][PATH_BLOCKS] = '{
      '{110, 120, 130, 0, 0, 0, 0, 0, 0, 0, 0, 0},
      '{151, 161, 171, 0, 0, 0, 0, 0, 0, 0, 0, 0},
      '{210, 214, 218, 222, 226, 0, 0, 0, 0, 0, 0, 0},
      '{241, 245, 249, 253, 257, 261, 0, 0, 0, 0, 0, 0},
      '{310, 321, 333, 342, 356, 367, 380, 0, 0, 0, 0, 0},
      '{406, 413, 420, 427, 434, 441, 448, 455, 462, 469, 476, 483},
      '{850, 861, 870, 883, 0, 0, 0, 0, 0, 0, 0, 0}
  };
  localparam int PATH_LENGTH[PATHS][PATH_BLOCKS] = '{
      '{2, 1, 2, 0, 0, 0, 0, 0, 0, 0, 0, 0},
      '{2, 1, 2, 0, 0, 0, 0, 0, 0, 0, 0, 0},
      '{1, 1, 1, 1, 1, 0, 0, 0, 0, 0, 0, 0},
      '{1, 1, 1, 1, 1, 1, 0, 0, 0, 0, 0, 0},
      '{3, 1, 2, 1, 2, 1, 1, 0, 0, 0, 0, 0},
      '{1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1},
      '{1, 3, 1, 2, 0, 0, 0, 0, 0, 0, 0, 0}
  };

  logic                    rst_n = 1'b0;
  logic                    host_seq_abort = 1'b0;
  thread_cfg_t [N_THR-1:0] host_thread_cfg = '0;
  mem_req_t                host_fetch_mem = '0;
  mem_rsp_t                fetch_host_mem;
  logic                    sched_fetch_running = 1'b0;
  win_head_t   [N_THR-1:0] fetch_sched_head;
  logic        [N_THR-1:0] sched_fetch_pop = '0;
  logic        [N_THR-1:0] sched_fetch_owed = '0;
  redirect_t               sched_fetch_start = '0;
  logic        [N_THR-1:0] sched_fetch_brr = '0;
  redirect_t               exec_fetch_redirect = '0;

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

  logic [BUNDLE_W-1:0] program_mem[IMEM_DEPTH];

  // one configuration: start address and share of each thread, -1 for a halted thread
  typedef struct {
    string name;
    int    start[N_THR];
    int    share[N_THR];
  } config_t;

  config_t configs [$];
  int      reports;

  task automatic fail(input string message);
    errors++;
    if (reports < MAX_REPORTS) $error("%s share: %s", BUILD, message);
    reports++;
  endtask

  function automatic logic [BUNDLE_W-1:0] control(input ctl_op_e op, input int target);
    bundle_t b;
    b = '0;
    b.ctl.op = op;
    b.ctl.rd = 4'd1;
    b.ctl.rs1 = 4'd1;
    b.ctl.imm = 32'd1;
    if (op inside {CTL_BNE, CTL_JMP}) begin
      b.ctl.imm[BRANCH_TARGET_LSB+:PC_W] = PC_W'(target);
    end
    return b;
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

  function automatic bit predicted(input int pc);
    if (op_of(program_mem[pc]) == CTL_JMP) return 1'b1;
    if (op_of(program_mem[pc]) == CTL_BNE) return target_of(program_mem[pc]) <= pc;
    return 1'b0;
  endfunction

  // mov r1 ahead of a loop of alu bundles closed by a backward bne, as a counted loop
  task automatic place_loop(input int first, input int length);
    program_mem[first-1] = control(CTL_MOV, 0);
    for (int i = 0; i < length - 1; i++) begin
      program_mem[first+i] = control((i % 2 == 0) ? CTL_SUB : CTL_ADD, 0);
    end
    program_mem[first+length-1] = control(CTL_BNE, first);
  endtask

  // a loop with a jump over one bundle in it, so that it takes two branches a pass
  task automatic place_jump_loop(input int first);
    program_mem[first-1] = control(CTL_MOV, 0);
    program_mem[first]   = control(CTL_SUB, 0);
    program_mem[first+1] = control(CTL_JMP, first + 3);
    program_mem[first+3] = control(CTL_ADD, 0);
    program_mem[first+4] = control(CTL_BNE, first);
  endtask

  // two blocks of three bundles, each closed by a jmp to the other, so that each jmp is taken
  // right after the other
  task automatic place_blocks(input int first);
    program_mem[first] = control(CTL_ADD, 0);
    program_mem[first+1] = control(CTL_XOR, 0);
    program_mem[first+2] = control(CTL_JMP, first + 30);
    program_mem[first+30] = control(CTL_SUB, 0);
    program_mem[first+31] = control(CTL_ADD, 0);
    program_mem[first+32] = control(CTL_JMP, first);
  endtask

  task automatic place_path(input int path);
    int blocks;
    blocks = 0;
    while (blocks < PATH_BLOCKS && PATH_LENGTH[path][blocks] != 0) blocks++;
    for (int b = 0; b < blocks; b++) begin
      int first;
      int last;
      first = PATH_START[path][b];
      last  = first + PATH_LENGTH[path][b] - 1;
      for (int n = first; n < last; n++) program_mem[n] = control((n % 2 == 0) ? CTL_SUB : CTL_ADD, 0);
      program_mem[last] = (b == blocks - 1) ? control(CTL_BNE, PATH_START[path][0])
          : control(CTL_JMP, PATH_START[path][b+1]);
    end
  endtask

  // three jumps to jumps of each thread, each in a row of its own, at alignments that differ
  // from thread to thread
  task automatic place_chain(input int first);
    program_mem[first]   = control(CTL_JMP, first + 3);
    program_mem[first+3] = control(CTL_JMP, first + 6);
    program_mem[first+6] = control(CTL_JMP, first);
  endtask

  // add, xor, jmp, as an idle loop of a thread without share
  task automatic place_three(input int first);
    program_mem[first]   = control(CTL_ADD, 0);
    program_mem[first+1] = control(CTL_XOR, 0);
    program_mem[first+2] = control(CTL_JMP, first);
  endtask

  task automatic make_program();
    for (int n = 0; n < IMEM_DEPTH; n++) program_mem[n] = control(CTL_ADD, 0);
    place_loop(LOOP2_EVEN, 2);
    place_loop(LOOP2_ODD, 2);
    place_loop(LOOP3_EVEN, 3);
    place_loop(LOOP3_ODD, 3);
    place_loop(LOOP4_EVEN, 4);
    place_loop(LOOP4_ODD, 4);
    for (int t = 0; t < N_THR; t++) begin
      program_mem[SELF_BASE+3*t] = control(CTL_JMP, SELF_BASE + 3 * t);
      place_three(THREE_BASE + 5 * t);
    end
    // loops of one to five bundles at either alignment
    for (int t = 0; t < N_THR; t++) begin
      place_loop(MIXED_BASE + 16 * t + 1 + t % 2, t % 5 + 1);
    end
    place_jump_loop(JUMP_EVEN);
    place_jump_loop(JUMP_ODD);
    place_blocks(BLOCKS_EVEN);
    place_blocks(BLOCKS_ODD);
    for (int path = 0; path < PATHS; path++) place_path(path);
    for (int t = 0; t < N_THR; t++) place_chain(CHAINS_BASE + 9 * t);
  endtask

  function automatic config_t blank(input string name);
    config_t c;
    c.name = name;
    foreach (c.start[t]) begin
      c.start[t] = -1;
      c.share[t] = 0;
    end
    return c;
  endfunction

  task automatic make_configs();
    config_t c;
    int      spread[$];
    // a counted two-bundle loop beside threads in one-bundle idle loops of share 2 each
    configs.delete();
    for (int odd = 0; odd < 2; odd++) begin
      c = blank(
          $sformatf(
              "two-bundle loop at %s bundle beside one-bundle loops",
              (odd != 0) ? "an odd" : "an even")
      );
      c.start[0] = ((odd != 0) ? LOOP2_ODD : LOOP2_EVEN) - 1;
      c.share[0] = WINDOW - 2 * (N_THR - 1);
      for (int t = 1; t < N_THR; t++) begin
        c.start[t] = SELF_BASE + 3 * t;
        c.share[t] = 2;
      end
      configs.push_back(c);
    end
    // the same with a jump inside the loop
    for (int odd = 0; odd < 2; odd++) begin
      c = blank(
          $sformatf(
              "loop with a jump at %s bundle beside one-bundle loops",
              (odd != 0) ? "an odd" : "an even")
      );
      c.start[0] = ((odd != 0) ? JUMP_ODD : JUMP_EVEN) - 1;
      c.share[0] = WINDOW - 2 * (N_THR - 1);
      for (int t = 1; t < N_THR; t++) begin
        c.start[t] = SELF_BASE + 3 * t;
        c.share[t] = 2;
      end
      configs.push_back(c);
    end
    // a thread alone with the whole window, in loops of two to four bundles
    spread = '{LOOP2_EVEN, LOOP2_ODD, LOOP3_EVEN, LOOP3_ODD, LOOP4_EVEN, LOOP4_ODD};
    foreach (spread[i]) begin
      c = blank(
          $sformatf(
              "alone in a %0d-bundle loop at %s bundle",
              i / 2 + 2,
              (spread[i] % 2 == 1) ? "an odd" : "an even")
      );
      c.start[0] = spread[i] - 1;
      c.share[0] = WINDOW;
      configs.push_back(c);
    end
    // alone in two blocks that jump to each other
    for (int odd = 0; odd < 2; odd++) begin
      c = blank(
          $sformatf(
              "alone in two blocks that jump to each other from %s bundle",
              (odd != 0) ? "an odd" : "an even")
      );
      c.start[0] = (odd != 0) ? BLOCKS_ODD : BLOCKS_EVEN;
      c.share[0] = WINDOW;
      configs.push_back(c);
    end
    // alone in paths of many taken branches
    for (int path = 0; path < PATHS; path++) begin
      c = blank($sformatf("alone in a path of %s", PATH_NAME[path]));
      c.start[0] = PATH_START[path][0];
      c.share[0] = WINDOW;
      configs.push_back(c);
    end
    // a path of three taken branches beside one-bundle loops of share 2 each
    for (int odd = 0; odd < 2; odd++) begin
      c = blank($sformatf("%s beside one-bundle loops", PATH_NAME[odd]));
      c.start[0] = PATH_START[odd][0];
      c.share[0] = WINDOW - 2 * (N_THR - 1);
      for (int t = 1; t < N_THR; t++) begin
        c.start[t] = SELF_BASE + 3 * t;
        c.share[t] = 2;
      end
      configs.push_back(c);
    end
    // every thread in jumps to jumps, shares summing to 64
    c = blank("jumps to jumps, shares summing to 64");
    for (int t = 0; t < N_THR; t++) begin
      c.start[t] = CHAINS_BASE + 9 * t;
      c.share[t] = WINDOW / N_THR;
    end
    configs.push_back(c);
    // a path of seven taken branches beside jumps to jumps, shares summing to 64
    c = blank("seven taken branches beside jumps to jumps, shares summing to 64");
    c.start[0] = PATH_START[4][0];
    c.share[0] = WINDOW - 4 * (N_THR - 1);
    for (int t = 1; t < N_THR; t++) begin
      c.start[t] = CHAINS_BASE + 9 * t;
      c.share[t] = 4;
    end
    configs.push_back(c);
    // paths beside one another, shares summing to 64
    c = blank("paths of many taken branches beside one another, shares summing to 64");
    for (int t = 0; t < N_THR; t++) begin
      c.start[t] = PATH_START[t%PATHS][0];
      c.share[t] = WINDOW / N_THR;
    end
    configs.push_back(c);
    // beside threads without share in three-bundle loops
    c = blank("two-bundle loop beside three-bundle loops without share");
    c.start[0] = LOOP2_EVEN - 1;
    c.share[0] = WINDOW;
    for (int t = 1; t < N_THR; t++) c.start[t] = THREE_BASE + 5 * t;
    configs.push_back(c);
    // every thread in a one-bundle loop, shares summing to 64
    c = blank("one-bundle loops, shares summing to 64");
    for (int t = 0; t < N_THR; t++) begin
      c.start[t] = SELF_BASE + 3 * t;
      c.share[t] = WINDOW / N_THR;
    end
    configs.push_back(c);
    // every thread in a loop of its own, shares summing to 64
    c = blank("loops of one to five bundles, shares summing to 64");
    for (int t = 0; t < N_THR; t++) begin
      c.start[t] = MIXED_BASE + 16 * t + t % 2;
      c.share[t] = (t == 0) ? WINDOW - 8 * (N_THR - 1) : 8;
    end
    configs.push_back(c);
  endtask

  task automatic host_write(input int index, input logic [BUNDLE_W-1:0] data);
    @(posedge clk);
    host_fetch_mem.valid <= 1'b1;
    host_fetch_mem.write <= 1'b1;
    host_fetch_mem.addr  <= MEM_ADDR_W'(index);
    host_fetch_mem.wdata <= data;
    @(posedge clk);
    host_fetch_mem.valid <= 1'b0;
    do @(posedge clk); while (!fetch_host_mem.ready);
    if (fetch_host_mem.error) fail($sformatf("write of bundle %0d refused", index));
  endtask

  // a scheduler after the interface manual, without events: owed threads, then threads below
  // their share, then any, each in round-robin order from one pointer
  task automatic run_config(input config_t c);
    int                expect_pc[N_THR];
    int                charge   [N_THR];
    int                issued   [N_THR];
    int                fewest   [N_THR];
    int                short    [N_THR];
    int                rr;
    int                k;
    int                window;
    logic  [N_THR-1:0] owed;
    logic  [N_THR-1:0] eligible;
    logic  [N_THR-1:0] mask;
    logic  [N_THR-1:0] pop;
    string             line;

    host_seq_abort <= 1'b1;
    @(posedge clk);
    host_seq_abort <= 1'b0;
    for (int t = 0; t < N_THR; t++) host_thread_cfg[t].share <= SHARE_W'(c.share[t]);
    for (int t = 0; t < N_THR; t++) begin
      if (c.start[t] < 0) continue;
      expect_pc[t] = c.start[t];
      sched_fetch_start <= '{valid: 1'b1, thread: THREAD_W'(t), pc: PC_W'(c.start[t])};
      @(posedge clk);
    end
    sched_fetch_start <= '0;
    foreach (charge[t]) begin
      charge[t] = 0;
      issued[t] = 0;
      fewest[t] = WINDOW;
      short[t]  = 0;
    end
    rr = 0;

    for (int cycle = 0; cycle < WINDOW * (WARM_WINDOWS + WINDOWS); cycle++) begin
      @(negedge clk);
      k = cycle % WINDOW;
      window = cycle / WINDOW;
      for (int t = 0; t < N_THR; t++) begin
        owed[t] = charge[t] * WINDOW < c.share[t] * (k + 1);
        eligible[t] = c.start[t] >= 0 && fetch_sched_head[t].valid;
        if (eligible[t] && (int'(fetch_sched_head[t].pc) != expect_pc[t]
            || fetch_sched_head[t].bundle !== program_mem[expect_pc[t]])) begin
          fail($sformatf(
               "%s: thread %0d head pc %0d, expected %0d",
               c.name,
               t,
               fetch_sched_head[t].pc,
               expect_pc[t]
               ));
          expect_pc[t] = int'(fetch_sched_head[t].pc);
        end
      end

      pop = '0;
      if ((eligible & owed) != '0) mask = eligible & owed;
      else begin
        mask = '0;
        for (int t = 0; t < N_THR; t++) mask[t] = eligible[t] && charge[t] < c.share[t];
        if (mask == '0) mask = eligible;
      end
      for (int i = 0; i < N_THR; i++) begin
        int t;
        t = (rr + i) % N_THR;
        if (mask[t]) begin
          pop[t] = 1'b1;
          rr = (t + 1) % N_THR;
          if (charge[t] < c.share[t]) charge[t]++;
          issued[t]++;
          expect_pc[t] = predicted(expect_pc[t]) ?
              target_of(program_mem[expect_pc[t]]) : (expect_pc[t] + 1) % IMEM_DEPTH;
          break;
        end
      end
      sched_fetch_owed <= owed;
      sched_fetch_pop  <= pop;

      if (k == WINDOW - 1) begin
        for (int t = 0; t < N_THR; t++) begin
          if (window >= WARM_WINDOWS && c.start[t] >= 0) begin
            if (issued[t] < fewest[t]) fewest[t] = issued[t];
            if (issued[t] < c.share[t]) begin
              short[t]++;
              fail($sformatf(
                   "%s: thread %0d issued %0d in window %0d, share %0d",
                   c.name,
                   t,
                   issued[t],
                   window,
                   c.share[t]
                   ));
            end
          end
          charge[t] = 0;
          issued[t] = 0;
        end
      end
      @(posedge clk);
      sched_fetch_pop <= '0;
    end

    line = "";
    for (int t = 0; t < N_THR; t++) begin
      if (c.start[t] < 0) continue;
      line = {line, $sformatf(" t%0d %0d/%0d", t, c.share[t], fewest[t])};
      if (short[t] != 0) line = {line, $sformatf(" (%0d short)", short[t])};
    end
    $display("share %s, %s: share/fewest issues in %0d windows:%s", BUILD, c.name, WINDOWS, line);
  endtask

  initial begin
    errors = 0;
    reports = 0;
    done = 1'b0;
    make_program();
    make_configs();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int n = 0; n < IMEM_DEPTH; n++) host_write(n, program_mem[n]);
    sched_fetch_running <= 1'b1;
    foreach (configs[i]) run_config(configs[i]);
    if (reports > MAX_REPORTS)
      $display("%s share: %0d more failures", BUILD, reports - MAX_REPORTS);
    done = 1'b1;
  end

endmodule
