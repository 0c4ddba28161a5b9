// each test is a task test_<name>, run by +test=<name>

bit background_stop = 1'b0;

task automatic load_bundles(int first, bundle_t bundles[$]);
  foreach (bundles[k]) mem_write_one(IMEM_BASE + 32'(16 * (first + k)), bundles[k], OKAY);
endtask

task automatic start_threads(logic [31:0] mask);
  reg_write(REG_THREAD_EN, mask);
  reg_write(REG_CTRL, CTRL_RUN);
endtask

task automatic abort_sequencer();
  reg_write(REG_CTRL, CTRL_ABORT);
  wait_cycles(2);
endtask

function automatic logic [127:0] pattern(int seed);
  return {32'(seed) ^ 32'hA5A5_0000, 32'(seed * 7), 32'(~seed), 32'(seed + 32'h1234)};
endfunction

// I = 0.5 and Q = 0 in the first rows of bank 1 of lane 0
task automatic load_constant_envelope(int rows);
  for (int row = 0; row < rows; row++) begin
    mem_burst burst = new(wave_addr(0, 1, 16 * row), 4);
    for (int k = 0; k < 4; k++) burst.data[k] = {4{32'h0000_4000}};
    mem_write(burst);
    expect_resp("envelope load", burst.resp[0], OKAY);
  end
endtask

// bank 1 active on lane 0, and lane 0 enabled
task automatic select_bank_one();
  reg_write(REG_BANK_SEL, 32'h1);
  wait_cycles(10);
  reg_check(REG_BANK_STATUS, 32'h1, 32'h0101);
  reg_write(REG_LANE_EN, 32'h1);
endtask

task automatic expect_thread_states(logic [31:0] expected);
  logic [31:0] mask = '0;
  for (int t = 0; t < N_THR; t++) mask |= 32'h7 << (4 * t);
  reg_check(REG_THREAD_STATE, expected, mask);
endtask

// DECERR outside the map and for absent threads and lanes
task automatic test_axi_decerr();
  logic [31:0] value;
  logic [127:0] data;
  logic [15:0] lite_absent[$];
  logic [31:0] mem_absent[$];
  mem_burst burst;
  lite_absent = '{16'h038, 16'h03C, 16'h060, 16'h0FC, 16'h10C, 16'h204, 16'h7FC, 16'hFFFC};
  lite_absent.push_back(reg_thread_start(N_THR));
  lite_absent.push_back(reg_thread_share(N_THR));
  lite_absent.push_back(reg_thread_wake(N_THR));
  // the predistorter registers follow the readout lanes of the largest build
  if (N_RO < tmg_pkg::MAX_RO_LANES) begin
    lite_absent.push_back(reg_ro_shift(N_RO));
    lite_absent.push_back(reg_disc(N_RO, 0, 0));
  end
  lite_absent.push_back(reg_disc(N_RO - 1, 7, 3));
  lite_absent.push_back(16'(REG_PD_TAP + PD_LANE_STRIDE * N_OUT));
  lite_absent.push_back(16'(REG_PD_TAP + PD_GAP_1));
  lite_absent.push_back(16'(REG_PD_TAP + PD_LANE_STRIDE * (N_OUT - 1) + PD_GAP_2));
  foreach (lite_absent[k]) begin
    reg_read(lite_absent[k], value, DECERR);
    expect_value($sformatf("read of absent register %03h", lite_absent[k]), value, '0);
    reg_write(lite_absent[k], 32'hFFFF_FFFF, DECERR);
  end

  mem_absent = '{32'h0030_0000, 32'h000F_FFF0, 32'h0100_0000, 32'hFFFF_FFF0};
  mem_absent.push_back(IMEM_BASE + 32'(16 * IMEM_DEPTH));
  mem_absent.push_back(wave_addr(N_OUT, 0, 0));
  mem_absent.push_back(weight_addr(N_RO, 0));
  foreach (mem_absent[k]) begin
    mem_write_one(mem_absent[k], pattern(k), DECERR);
    mem_read_one(mem_absent[k], data, DECERR);
    if (data !== '0) fail($sformatf("refused read of %08h returned %032h", mem_absent[k], data));
  end

  // judged per beat: the last bundle is written, the beat past the end is not
  burst = new(IMEM_BASE + 32'(16 * (IMEM_DEPTH - 1)), 2);
  burst.data[0] = pattern(100);
  burst.data[1] = pattern(101);
  mem_write(burst);
  expect_resp("burst across the end of the instruction memory", burst.resp[0], DECERR);
  burst = new(IMEM_BASE + 32'(16 * (IMEM_DEPTH - 1)), 2);
  mem_read(burst);
  expect_resp("read beat 0 across the end", burst.resp[0], OKAY);
  expect_resp("read beat 1 across the end", burst.resp[1], DECERR);
  if (burst.data[0] !== pattern(100)) fail("last bundle not written by a burst that ran past it");
  if (burst.data[1] !== '0) fail("refused read beat past the end is not zero");
endtask

// an instruction burst of a fixed or wrapping kind, an 8-byte size or an unaligned address
function automatic mem_burst bad_burst(int kind);
  mem_burst burst = new(IMEM_BASE + 32'h200, 2);
  for (int k = 0; k < 2; k++) burst.data[k] = pattern(kind * 16 + k);
  case (kind)
    0: burst.kind = FIXED;
    1: burst.kind = WRAP;
    2: burst.size = 3'd3;
    default: burst.addr = IMEM_BASE + 32'h208;
  endcase
  return burst;
endfunction

// SLVERR for strobes, read-only registers, bad bursts and range
task automatic test_axi_slverr();
  logic [1:0] resp;
  logic [15:0] read_only[$];
  mem_burst burst;
  int log_depth = $clog2(IMEM_DEPTH);

  reg_check(REG_ID, ID_VALUE);
  reg_check(REG_BUILD, 32'(N_OUT | (N_RO << 4) | (N_THR << 8) | (log_depth << 12)));
  read_only = '{
      REG_ID,
      REG_BUILD,
      REG_STATUS,
      REG_TB_NOW_LO,
      REG_TB_NOW_HI,
      REG_BANK_STATUS,
      REG_THREAD_STATE,
      REG_RESULT_LEVEL,
      REG_RESULT_DROPS,
      REG_SHARE_SUM
  };
  foreach (read_only[k]) reg_write(read_only[k], 32'hFFFF_FFFF, SLVERR);
  reg_check(REG_ID, ID_VALUE);
  reg_check(REG_SHARE_SUM, '0);
  reg_check(REG_CTRL, '0);
  reg_check(REG_TB_CTRL, '0);

  // partial strobes change nothing
  reg_write(REG_LANE_EN, 32'h1);
  for (int strobe = 0; strobe < 15; strobe++) begin
    lite_write(REG_LANE_EN, 32'h0, resp, 4'(strobe));
    expect_resp($sformatf("LANE_EN write with strobe %04b", strobe), resp, SLVERR);
  end
  reg_check(REG_LANE_EN, 32'h1);
  lite_write(REG_CTRL, CTRL_RUN, resp, 4'b0001);
  expect_resp("CTRL with a partial strobe", resp, SLVERR);
  reg_check(REG_STATUS, '0, 32'h1);

  // start address range
  reg_write(reg_thread_start(0), 32'(IMEM_DEPTH - 1));
  reg_write(reg_thread_start(0), 32'(IMEM_DEPTH), SLVERR);
  reg_write(reg_thread_start(0), 32'hFFF, (IMEM_DEPTH > 32'hFFF) ? OKAY : SLVERR);
  reg_check(reg_thread_start(0), 32'(IMEM_DEPTH - 1));

  // memory beats with partial strobes
  burst = new(IMEM_BASE + 32'h100, 3);
  for (int k = 0; k < 3; k++) burst.data[k] = pattern(k + 1);
  mem_write(burst);
  expect_resp("full burst", burst.resp[0], OKAY);
  burst = new(IMEM_BASE + 32'h100, 3);
  for (int k = 0; k < 3; k++) burst.data[k] = pattern(k + 10);
  burst.strobe[1] = 16'h7FFF;
  mem_write(burst);
  expect_resp("burst with one partial beat", burst.resp[0], SLVERR);
  burst = new(IMEM_BASE + 32'h100, 3);
  mem_read(burst);
  foreach (burst.resp[k]) expect_resp($sformatf("read back beat %0d", k), burst.resp[k], OKAY);
  if (burst.data[0] !== pattern(
          10
      ) || burst.data[1] !== pattern(
          2
      ) || burst.data[2] !== pattern(
          12
      ))
    fail("partial-strobe beat written, or a full beat of the burst lost");

  // bad bursts: every beat refused, nothing written
  for (int kind = 0; kind < 4; kind++) begin
    burst = bad_burst(kind);
    mem_write(burst);
    expect_resp($sformatf("bad burst %0d write", kind), burst.resp[0], SLVERR);
    mem_read(burst);
    foreach (burst.resp[k]) begin
      expect_resp($sformatf("bad burst %0d read beat %0d", kind, k), burst.resp[k], SLVERR);
      if (burst.data[k] !== '0) fail($sformatf("bad burst %0d read beat %0d not zero", kind, k));
    end
  end
  burst = new(IMEM_BASE + 32'h200, 2);
  mem_write(burst);
  expect_resp("zeroing burst", burst.resp[0], OKAY);
  for (int kind = 0; kind < 4; kind++) begin
    burst = bad_burst(kind);
    mem_write(burst);
  end
  burst = new(IMEM_BASE + 32'h200, 2);
  mem_read(burst);
  if (burst.data[0] !== '0 || burst.data[1] !== '0) fail("a bad burst wrote the memory");
endtask

// refusals that depend on the sequencer, banks and windows
task automatic test_busy_refusals();
  logic [127:0] data;
  bundle_t bundles[$];

  // instruction memory while running
  bundles = '{jump_to(0)};
  load_bundles(0, bundles);
  reg_write(reg_thread_start(0), 0);
  start_threads(32'h1);
  wait_cycles(20);
  reg_check(REG_STATUS, 32'h1, 32'h1);
  expect_thread_states(ST_RUNNING);
  mem_write_one(IMEM_BASE + 32'h100, pattern(1), SLVERR);
  mem_read_one(IMEM_BASE, data, SLVERR);
  if (data !== '0) fail("instruction read while running returned data");
  abort_sequencer();
  reg_check(REG_STATUS, 32'h0, 32'h1);
  expect_thread_states(ST_IDLE);
  mem_write_one(IMEM_BASE + 32'h100, pattern(1), OKAY);
  mem_read_one(IMEM_BASE + 32'h100, data, OKAY);
  if (data !== pattern(1)) fail("instruction write after abort lost");

  // active bank
  mem_write_one(wave_addr(0, 0, 0), pattern(2), SLVERR);
  mem_read_one(wave_addr(0, 0, 0), data, SLVERR);
  if (data !== '0) fail("read of the active bank returned data");
  mem_write_one(wave_addr(0, 1, 16), pattern(3), OKAY);
  mem_read_one(wave_addr(0, 1, 16), data, OKAY);
  if (data !== pattern(3)) fail("write to the inactive bank lost");

  // pending bank: a long pulse holds the swap
  bundles = '{
      time_now(4000),
      halt_op() | timed_op(TOP_PLAY, 0, 1'b0, 0, play_payload(0, 16384, 0, 16, 65535))
  };
  load_bundles(0, bundles);
  start_threads(32'h1);
  wait_cycles(700);
  reg_write(REG_BANK_SEL, 32'h1);
  wait_cycles(20);
  reg_check(REG_BANK_STATUS, 32'h0100, 32'h0101);
  mem_write_one(wave_addr(0, 1, 0), pattern(4), SLVERR);
  mem_write_one(wave_addr(0, 0, 0), pattern(4), SLVERR);
  if (N_OUT > 1) mem_write_one(wave_addr(1, 1, 0), pattern(4), OKAY);
  abort_sequencer();
  wait_cycles(20);
  reg_check(REG_BANK_STATUS, 32'h0001, 32'h0101);
  mem_write_one(wave_addr(0, 0, 0), pattern(5), OKAY);
  mem_write_one(wave_addr(0, 1, 0), pattern(5), SLVERR);

  // weights during a window
  mem_write_one(weight_addr(0, 3), pattern(6), OKAY);
  stream_mode = 2;
  bundles = '{
      time_now(4000),
      halt_op() | timed_op(TOP_ACQUIRE, 8, 1'b0, 0, acquire_payload('h01, 0, 1'b1, 1000))
  };
  load_bundles(0, bundles);
  start_threads(32'h1);
  wait_cycles(740);
  mem_write_one(weight_addr(0, 3), pattern(7), SLVERR);
  mem_read_one(weight_addr(0, 3), data, SLVERR);
  wait_cycles(1200);
  mem_read_one(weight_addr(0, 3), data, OKAY);
  if (data !== pattern(6)) fail("weights changed by a refused write");
  mem_write_one(weight_addr(0, 3), pattern(7), OKAY);
  if (N_RO > 1) mem_write_one(weight_addr(1, 3), pattern(7), OKAY);
endtask

// the share table sum check
task automatic test_share_sum();
  logic [1:0] resp;
  reg_write(reg_thread_share(0), 32);
  reg_write(reg_thread_share(1), 32);
  reg_check(REG_SHARE_SUM, 64);
  reg_check(REG_MISC_FAULT, 0, 32'h1);
  reg_write(reg_thread_share(2), 1, SLVERR);
  reg_check(reg_thread_share(2), 0);
  reg_check(REG_SHARE_SUM, 64);
  reg_check(REG_MISC_FAULT, 32'h1, 32'h1);
  reg_write(REG_MISC_FAULT, 32'h1);
  reg_check(REG_MISC_FAULT, 0, 32'h1);

  reg_write(reg_thread_share(0), 65, SLVERR);
  reg_check(reg_thread_share(0), 32);
  reg_check(REG_MISC_FAULT, 32'h1, 32'h1);
  reg_write(REG_MISC_FAULT, 32'h1);

  // replacing a share counts the new value only
  reg_write(reg_thread_share(0), 31);
  reg_write(reg_thread_share(2), 1);
  reg_check(REG_SHARE_SUM, 64);
  reg_write(reg_thread_share(1), 33, SLVERR);
  reg_check(reg_thread_share(1), 32);
  reg_check(REG_SHARE_SUM, 64);
  reg_write(reg_thread_share(0), 0);
  reg_write(reg_thread_share(1), 64, SLVERR);
  reg_write(reg_thread_share(1), 63);
  reg_check(REG_SHARE_SUM, 64);
  reg_write(REG_MISC_FAULT, 32'h1);

  // a partial strobe changes nothing, not even the flag
  lite_write(reg_thread_share(2), 60, resp, 4'b0001);
  expect_resp("share write with a partial strobe", resp, SLVERR);
  reg_check(reg_thread_share(2), 1);
  reg_check(REG_MISC_FAULT, 0, 32'h1);

  // one thread alone at 64
  reg_write(reg_thread_share(1), 0);
  reg_write(reg_thread_share(2), 0);
  reg_write(reg_thread_share(N_THR - 1), 64);
  reg_check(REG_SHARE_SUM, 64);
endtask

// rst_n in mid-traffic, then an access in the first cycle
task automatic test_reset_mid();
  logic [31:0] value;
  logic [127:0] data;
  mem_burst burst;
  mem_write_one(IMEM_BASE + 32'h40, pattern(9), OKAY);
  reg_write(REG_LANE_EN, 32'h1);
  reg_write(reg_thread_share(0), 10);
  reg_write(REG_IRQ_EN, 32'hF);

  burst = new(wave_addr(0, 1, 0), 16);
  burst.gap = 3;
  fork
    mem_write(burst);
    begin
      // these reads only load the register port, so their results are dropped
      /* verilator lint_off UNUSEDSIGNAL */
      logic [31:0] status;
      logic [ 1:0] resp;
      /* verilator lint_on UNUSEDSIGNAL */
      while (!traffic_kill) lite_read(REG_STATUS, status, resp);
    end
  join_none
  wait_cycles(25);
  reset_block();
  fork
    begin
      reg_check(REG_ID, ID_VALUE);
    end
    begin
      mem_read_one(IMEM_BASE + 32'h40, data, OKAY);
      if (data !== pattern(9)) fail("memory contents changed by reset");
    end
  join
  reg_check(REG_LANE_EN, 0);
  reg_check(reg_thread_share(0), 0);
  reg_check(REG_SHARE_SUM, 0);
  reg_check(REG_IRQ_EN, 0);
  reg_check(REG_BANK_STATUS, 0);
  reg_read(REG_TB_NOW_LO, value);
  if (value > 8 * 200) fail($sformatf("timebase %0d shortly after reset", value));
  reg_check(REG_TB_NOW_HI, 0);

  // the port works after a burst cut by reset
  burst = new(wave_addr(0, 1, 32), 4);
  for (int k = 0; k < 4; k++) burst.data[k] = pattern(40 + k);
  mem_write(burst);
  expect_resp("burst after reset", burst.resp[0], OKAY);
  burst = new(wave_addr(0, 1, 32), 4);
  mem_read(burst);
  for (int k = 0; k < 4; k++)
    if (burst.data[k] !== pattern(40 + k)) fail("burst after reset reads back wrong");
endtask

// CTRL.ABORT in mid-traffic, then an access in the first cycle
task automatic test_abort_mid();
  logic [127:0] data;
  logic [31:0] tb_before;
  logic [31:0] tb_after;
  bundle_t bundles[$];
  longint unsigned abort_time;
  bit nonzero = 1'b0;

  // constant envelope in bank 1, selected while idle
  load_constant_envelope(4);
  select_bank_one();
  reg_write(reg_thread_share(0), 16);
  bundles = '{
      time_now(4000),
      halt_op() | timed_op(TOP_PLAY, 0, 1'b0, 0, play_payload(0, 16384, 0, 16, 65535)),
      jump_to(2)
  };
  load_bundles(0, bundles);
  reg_write(reg_thread_start(1), 2);
  start_threads(32'h3);
  wait_cycles(600);
  for (int k = 0; k < 20; k++) begin
    @(posedge clk);
    if (dac_data_o[0] !== '0) nonzero = 1'b1;
  end
  if (!nonzero) fail("lane 0 silent while its pulse should play");
  reg_read(REG_TB_NOW_LO, tb_before);

  background_stop = 1'b0;
  fork
    if (N_OUT > 1) begin
      while (!background_stop) begin
        mem_burst load = new(wave_addr(1, 1, 0), 8);
        load.gap = 1;
        mem_write(load);
        if (load.resp[0] !== OKAY) fail("background burst refused");
      end
    end
  join_none
  wait_cycles(7);
  fork
    reg_write(REG_CTRL, CTRL_ABORT);
    begin
      @(lite_write_handshake);
      abort_time = 64'(lite_write_timebase);
      fork
        reg_check(REG_LANE_EN, 32'h1);
        begin
          mem_read_one(IMEM_BASE + 32'h10, data, OKAY);
          if (data !== bundles[1]) fail("instruction read right after abort");
        end
      join
    end
  join
  background_stop = 1'b1;
  wait fork;
  expect_thread_states(ST_IDLE);

  while (timebase_o < TIMEBASE_W'(abort_time + 8 * 16)) @(posedge clk);
  for (int k = 0; k < 200; k++) begin
    @(posedge clk);
    if (dac_data_o[0] !== '0) begin
      fail($sformatf("lane 0 plays after abort: %032h at %012h", dac_data_o[0], timebase_o));
      break;
    end
  end
  reg_check(REG_STATUS, 0, 32'h1);
  reg_check(REG_LANE_EN, 32'h1);
  reg_check(REG_BANK_STATUS, 32'h1, 32'h0101);
  reg_check(reg_thread_share(0), 16);
  reg_check(reg_thread_start(1), 2);
  reg_read(REG_TB_NOW_LO, tb_after);
  if (tb_after <= tb_before) fail("timebase reset by abort");
endtask

// timebase load at once and on sync_i
task automatic test_timebase_load();
  logic [TIMEBASE_W-1:0] seen[4];
  logic [TIMEBASE_W-1:0] load;
  logic [31:0] value;

  load = 48'h00AB_1234_5670;
  reg_write(REG_TB_LOAD_LO, 32'h1234_5677);
  reg_write(REG_TB_LOAD_HI, 32'h0000_00AB);
  reg_check(REG_TB_LOAD_LO, 32'h1234_5677);
  reg_check(REG_TB_LOAD_HI, 32'h0000_00AB);
  fork
    reg_write(REG_TB_CTRL, TB_LOAD_NOW);
    begin
      @(lite_write_handshake);
      for (int k = 0; k < 4; k++) begin
        @(posedge clk);
        seen[k] = timebase_o;
      end
    end
  join
  if (seen[1] !== load || seen[2] !== load + 8 || seen[3] !== load + 16)
    fail($sformatf(
         "LOAD_NOW: timebase %012h %012h %012h after the handshake, want %012h second",
         seen[0],
         seen[1],
         seen[2],
         load
         ));
  if (seen[0] === load) fail("LOAD_NOW acted in the first cycle after the handshake");
  reg_read(REG_TB_NOW_LO, value);
  reg_check(REG_TB_NOW_HI, 32'h00AB);
  if (value < load[31:0] || value > load[31:0] + 8 * 100)
    fail($sformatf("TB_NOW_LO %08h after a load of %012h", value, load));

  // on sync_i
  load = 48'h0000_0000_1000;
  reg_write(REG_TB_LOAD_LO, 32'h0000_1000);
  reg_write(REG_TB_LOAD_HI, 32'h0);
  reg_write(REG_TB_CTRL, TB_ARM_SYNC);
  reg_check(REG_STATUS, 32'h2, 32'h2);
  wait_cycles(10);
  if (timebase_o[31:0] < 32'h1234_0000) fail("armed block loaded without sync_i");
  sync_i <= 1'b1;
  @(posedge clk);
  sync_i <= 1'b0;
  @(posedge clk);
  if (timebase_o !== load) fail($sformatf("ARM_SYNC: timebase %012h after sync_i", timebase_o));
  @(posedge clk);
  if (timebase_o !== load + 8) fail("ARM_SYNC: timebase does not count on from the load");
  reg_check(REG_STATUS, 32'h0, 32'h2);

  // sync_i while not armed, and after disarm
  wait_cycles(3);
  sync_i <= 1'b1;
  @(posedge clk);
  sync_i <= 1'b0;
  seen[0] = timebase_o;
  @(posedge clk);
  if (timebase_o !== seen[0] + 8) fail("sync_i loaded the timebase while not armed");
  reg_write(REG_TB_CTRL, TB_ARM_SYNC);
  reg_check(REG_STATUS, 32'h2, 32'h2);
  reg_write(REG_TB_CTRL, TB_DISARM);
  reg_check(REG_STATUS, 32'h0, 32'h2);
  sync_i <= 1'b1;
  @(posedge clk);
  sync_i <= 1'b0;
  seen[0] = timebase_o;
  @(posedge clk);
  if (timebase_o !== seen[0] + 8) fail("sync_i loaded the timebase after DISARM");
endtask

// an offered record survives an abort while TREADY is low
task automatic test_stream_abort();
  bundle_t bundles[$];
  logic [RECORD_W-1:0] held;
  stream_record record;
  int count;
  stream_mode = 1;
  bundles = '{
      time_now(4000),
      halt_op() | timed_op(TOP_ACQUIRE, 8, 1'b0, 0, acquire_payload('hFF, 0, 1'b1, 2))
  };
  load_bundles(0, bundles);
  start_threads(32'h1);
  while (!m_axis_tvalid) @(posedge clk);
  wait_cycles(4);
  held = m_axis_tdata;
  abort_sequencer();
  wait_cycles(50);
  if (!m_axis_tvalid || m_axis_tdata !== held) fail("offered record lost through abort");
  stream_mode = 2;
  wait_cycles(300);
  count = 0;
  while (stream_box.try_get(record) != 0) begin
    if (count == 0 && record.data !== held) fail("first record after abort is not the held one");
    count++;
  end
  if (count != 1) fail($sformatf("%0d records after abort, want the held one only", count));
  if (held[51:48] !== 4'd0 || held[54:52] !== 3'd0 || held[58:56] !== 3'd0 || held[63:59] !== 5'd0)
    fail($sformatf("held record %032h: lane, tone, thread or zero field wrong", held));
endtask

// handshakes of a burst's data beats, and the cycles from the first to the last
task automatic counted_burst(input bit write, input mem_burst burst, output int beats_seen,
                             output int span);
  bit watch = 1'b1;
  int first_cycle;
  int last_cycle;
  beats_seen = 0;
  fork
    if (write) mem_write(burst);
    else mem_read(burst);
    while (watch) begin
      @(posedge clk);
      if (write ? s_axi_wvalid && s_axi_wready : s_axi_rvalid && s_axi_rready) begin
        if (beats_seen == 0) first_cycle = int'(cycle);
        last_cycle = int'(cycle);
        beats_seen++;
        watch = beats_seen < burst.beats();
      end
    end
  join
  span = last_cycle - first_cycle;
endtask

function automatic void check_rate(string what, int beats, int beats_seen, int span);
  $display("%s: %0d beats in %0d cycles after the first", what, beats, span);
  if (beats_seen != beats || span != beats - 1) fail($sformatf("%s below one beat a cycle", what));
endfunction

// write and read bursts of 256 beats stream at one beat a cycle
task automatic test_mem_rate();
  localparam int BEATS = 256;
  logic [31:0] bases[$];
  string names[$];
  bit watch;
  bases = '{IMEM_BASE, wave_addr(N_OUT - 1, 1, 0), weight_addr(N_RO - 1, 0)};
  names = '{"instruction", "waveform", "weight"};
  foreach (bases[region]) begin
    mem_burst burst;
    mem_burst back;
    int beats_seen;
    int span;

    // write
    burst = new(bases[region], BEATS);
    for (int k = 0; k < BEATS; k++) burst.data[k] = pattern(1000 * region + k);
    counted_burst(1'b1, burst, beats_seen, span);
    expect_resp($sformatf("%s burst write", names[region]), burst.resp[0], OKAY);
    check_rate($sformatf("%s write burst", names[region]), BEATS, beats_seen, span);

    // read with rready held high
    back = new(bases[region], BEATS);
    counted_burst(1'b0, back, beats_seen, span);
    check_rate($sformatf("%s read burst", names[region]), BEATS, beats_seen, span);
    for (int k = 0; k < BEATS; k++) begin
      expect_resp($sformatf("%s read beat %0d", names[region], k), back.resp[k], OKAY);
      if (back.data[k] !== burst.data[k])
        fail($sformatf("%s read beat %0d: %032h, want %032h", names[region], k, back.data[k],
                       burst.data[k]));
    end

    // read again under random rready; a held beat must not change
    back = new(bases[region], BEATS);
    watch = 1'b1;
    fork
      mem_read(back);
      begin
        logic [MEM_DATA_W+2:0] held;
        bit holding = 1'b0;
        while (watch) begin
          @(posedge clk);
          if (holding && (!s_axi_rvalid || {s_axi_rlast, s_axi_rresp, s_axi_rdata} !== held))
            fail($sformatf("%s read beat changed while rready was low", names[region]));
          holding = s_axi_rvalid && !s_axi_rready;
          held = {s_axi_rlast, s_axi_rresp, s_axi_rdata};
          if (s_axi_rvalid && s_axi_rready && s_axi_rlast) watch = 1'b0;
          s_axi_rready <= 1'($urandom_range(0, 2) != 0);
        end
        s_axi_rready <= 1'b1;
      end
    join
    for (int k = 0; k < BEATS; k++) begin
      if (back.resp[k] !== OKAY || back.data[k] !== burst.data[k])
        fail($sformatf("%s read beat %0d under backpressure", names[region], k));
    end
  end
endtask

// write and read bursts at once, with gaps, backpressure and refused beats,
// checked against a copy of what was written
task automatic test_mem_mixed();
  logic [127:0] shadow[logic [31:0]];
  logic [31:0] written[$];
  int imem_beats = int'(IMEM_DEPTH);
  int checked = 0;
  for (int round = 0; round < 60; round++) begin
    mem_burst wburst;
    mem_burst rburst;
    logic [1:0] want;
    int kind;
    int beats;
    int first;
    int bad_beat;
    bit done;

    // write burst, sometimes across the end of the instruction memory or
    // with one partial strobe
    kind = round % 3;
    beats = $urandom_range(1, 32);
    case (kind)
      0: begin
        first = (round % 5 == 4) ? imem_beats - beats / 2 : $urandom_range(0, imem_beats - beats);
        wburst = new(IMEM_BASE + 32'(16 * first), beats);
      end
      1: wburst = new(wave_addr($urandom_range(0, N_OUT - 1), 1, 4 * $urandom_range(0, 1023 - beats)),
                      beats);
      default: wburst = new(WEIGHT_BASE + 32'h8000 * $urandom_range(0, N_RO - 1)
                            + 32'(16 * $urandom_range(0, 2047 - beats)), beats);
    endcase
    for (int k = 0; k < beats; k++) wburst.data[k] = {$urandom, $urandom, $urandom, $urandom};
    bad_beat = (round % 7 == 6) ? $urandom_range(0, beats - 1) : -1;
    if (bad_beat >= 0) wburst.strobe[bad_beat] = 16'hFFF7;
    wburst.gap = $urandom_range(0, 3) == 0 ? 1 : 0;
    wburst.id = 4'(round);

    // read burst over earlier writes to another memory
    rburst = null;
    for (int tries = 0; tries < 8 && rburst == null && written.size() > 0; tries++) begin
      logic [31:0] start = written[$urandom_range(0, written.size() - 1)];
      int start_kind = start < WAVE_BASE ? 0 : (start < WEIGHT_BASE ? 1 : 2);
      int room = 24;
      // waveform and weight reads stay inside their bank or lane
      if (start_kind != 0) room = (32'h8000 - 32'(start[14:0])) / 16;
      if (start_kind != kind) rburst = new(start, $urandom_range(1, room < 24 ? room : 24));
    end
    if (rburst != null) rburst.id = 4'(round + 8);

    done = 1'b0;
    fork
      begin
        fork
          mem_write(wburst);
          if (rburst != null) mem_read(rburst);
        join
        done = 1'b1;
      end
      while (!done) begin
        s_axi_rready <= 1'($urandom_range(0, 3) != 0);
        @(posedge clk);
      end
    join
    s_axi_rready <= 1'b1;

    // write response and the copy
    want = OKAY;
    for (int k = 0; k < beats; k++) begin
      logic [31:0] addr = wburst.addr + 32'(16 * k);
      if (kind == 0 && first + k >= imem_beats) want = DECERR;
      else if (k == bad_beat) begin
        if (want == OKAY) want = SLVERR;
      end else begin
        shadow[addr] = wburst.data[k];
        written.push_back(addr);
      end
    end
    expect_resp($sformatf("mixed round %0d write", round), wburst.resp[0], want);

    // read beats
    if (rburst != null) begin
      for (int k = 0; k < rburst.beats(); k++) begin
        logic [31:0] addr = rburst.addr + 32'(16 * k);
        bit outside = addr < WAVE_BASE && addr >= IMEM_BASE + 32'(16 * imem_beats);
        if (outside) begin
          expect_resp($sformatf("mixed round %0d read beat %0d", round, k), rburst.resp[k], DECERR);
          if (rburst.data[k] !== '0) fail($sformatf("mixed round %0d: refused read not zero", round));
        end else begin
          expect_resp($sformatf("mixed round %0d read beat %0d", round, k), rburst.resp[k], OKAY);
          if (shadow.exists(addr) && rburst.data[k] !== shadow[addr])
            fail($sformatf("mixed round %0d read %08h: %032h, want %032h", round, addr,
                           rburst.data[k], shadow[addr]));
          if (shadow.exists(addr)) checked++;
        end
      end
    end
  end
  $display("mixed: %0d written beats, %0d read beats compared", written.size(), checked);
  if (checked < 100) fail("mixed bursts compared too few read beats");
endtask

// TB_CTRL writes that act in a cycle with sync_i high, and a TB_LOAD write in
// the cycle of an armed sync_i (Where requests meet)
task automatic tb_ctrl_with_sync(input logic [31:0] command, output bit loaded,
                                 input logic [TIMEBASE_W-1:0] load);
  logic [TIMEBASE_W-1:0] acting;
  logic [TIMEBASE_W-1:0] after;
  fork
    reg_write(REG_TB_CTRL, command);
    begin
      @(lite_write_handshake);
      sync_i <= 1'b1;
      @(posedge clk);
      sync_i <= 1'b0;
      acting = timebase_o;
      @(posedge clk);
      after = timebase_o;
    end
  join
  loaded = after === load;
  if (!loaded && after !== acting + 8)
    fail($sformatf("timebase %012h then %012h, neither a step nor the load", acting, after));
endtask

task automatic test_tb_requests();
  logic [TIMEBASE_W-1:0] load;
  logic [TIMEBASE_W-1:0] seen;
  logic [1:0] resp;
  bit loaded;

  load = 48'h0012_3456_7000;
  reg_write(REG_TB_LOAD_LO, load[31:0]);
  reg_write(REG_TB_LOAD_HI, 32'(load[47:32]));

  // ARM_SYNC acting with sync_i high: no load, armed afterwards
  tb_ctrl_with_sync(TB_ARM_SYNC, loaded, load);
  if (loaded) fail("sync_i in the cycle in which ARM_SYNC acts loaded an unarmed block");
  reg_check(REG_STATUS, 32'h2, 32'h2);

  // ARM_SYNC again while armed: the pulse loads and the block stays armed
  tb_ctrl_with_sync(TB_ARM_SYNC, loaded, load);
  if (!loaded) fail("armed block did not load on sync_i while ARM_SYNC acted");
  reg_check(REG_STATUS, 32'h2, 32'h2);

  // DISARM acting with sync_i high while armed: loads, then disarmed
  load = 48'h0000_0000_8000;
  reg_write(REG_TB_LOAD_LO, load[31:0]);
  reg_write(REG_TB_LOAD_HI, 32'(load[47:32]));
  tb_ctrl_with_sync(TB_DISARM, loaded, load);
  if (!loaded) fail("armed block did not load on sync_i while DISARM acted");
  reg_check(REG_STATUS, 32'h0, 32'h2);

  // both bits: armed
  reg_write(REG_TB_CTRL, TB_ARM_SYNC | TB_DISARM);
  reg_check(REG_STATUS, 32'h2, 32'h2);

  // TB_LOAD write in the cycle of an armed sync_i: the old value loads
  @(posedge clk);
  fork
    lite_write(REG_TB_LOAD_LO, 32'h0000_4000, resp);
    begin
      sync_i <= 1'b1;
      @(posedge clk);
      sync_i <= 1'b0;
      @(posedge clk);
      seen = timebase_o;
    end
  join
  expect_resp("TB_LOAD_LO write", resp, OKAY);
  if (lite_write_latency != 0) fail("TB_LOAD_LO handshake not in the cycle of sync_i");
  if (seen !== load)
    fail($sformatf("load in the cycle of a TB_LOAD write gave %012h, want %012h", seen, load));
  reg_check(REG_STATUS, 32'h0, 32'h2);
  reg_check(REG_TB_LOAD_LO, 32'h0000_4000);
endtask

// instruction beats at the cycles in which RUN and ABORT act: a beat whose W
// handshake is in the cycle of the RUN handshake or earlier is written, a
// later one refused, and after ABORT the beats from the next cycle on are
// written
task automatic imem_burst_across(input int first, input logic [31:0] command,
                                 output int write_cycle[32], output int command_cycle);
  mem_burst burst = new(IMEM_BASE + 32'(16 * first), 32);
  int beats_seen = 0;
  for (int k = 0; k < 32; k++) burst.data[k] = pattern(first + k + 1);
  fork
    mem_write(burst);
    while (beats_seen < 32) begin
      @(posedge clk);
      if (s_axi_wvalid && s_axi_wready) begin
        write_cycle[beats_seen] = int'(cycle);
        beats_seen++;
      end
    end
    begin
      wait (beats_seen == 12);
      fork
        reg_write(REG_CTRL, command);
        begin
          @(lite_write_handshake);
          command_cycle = int'(lite_write_cycle);
        end
      join
    end
  join
endtask

task automatic test_imem_edges();
  bundle_t bundles[$];
  mem_burst back;
  int run_cycles[32];
  int abort_cycles[32];
  int run_cycle;
  int abort_cycle;
  bundles = '{jump_to(0)};
  load_bundles(0, bundles);
  back = new(IMEM_BASE + 32'(16 * 64), 64);
  mem_write(back);
  reg_write(reg_thread_start(0), 0);
  reg_write(REG_THREAD_EN, 32'h1);

  imem_burst_across(64, CTRL_RUN, run_cycles, run_cycle);
  reg_check(REG_STATUS, 32'h1, 32'h1);
  imem_burst_across(96, CTRL_ABORT, abort_cycles, abort_cycle);
  wait_cycles(4);
  reg_check(REG_STATUS, 32'h0, 32'h1);
  $display("RUN handshake in cycle %0d, ABORT in cycle %0d", run_cycle, abort_cycle);
  if (run_cycles[0] > run_cycle || run_cycles[31] <= run_cycle + 1
      || abort_cycles[0] > abort_cycle || abort_cycles[31] <= abort_cycle + 1)
    fail("RUN or ABORT did not fall inside its burst");

  back = new(IMEM_BASE + 32'(16 * 64), 64);
  mem_read(back);
  for (int k = 0; k < 32; k++) begin
    bit run_written = run_cycles[k] <= run_cycle;
    bit abort_written = abort_cycles[k] > abort_cycle;
    if (back.data[k] !== (run_written ? pattern(64 + k + 1) : '0))
      fail($sformatf("beat %0d, W handshake in cycle %0d around RUN in %0d: %s", k,
                     run_cycles[k], run_cycle, run_written ? "lost" : "written"));
    if (back.data[32+k] !== (abort_written ? pattern(96 + k + 1) : '0))
      fail($sformatf("beat %0d, W handshake in cycle %0d around ABORT in %0d: %s", k,
                     abort_cycles[k], abort_cycle, abort_written ? "lost" : "written"));
  end
endtask

// read beats read ahead of RREADY keep their data across a BANK_SEL write
// that makes their bank pending, and the later beats are refused
task automatic test_mem_read_ahead();
  mem_burst burst = new(wave_addr(0, 1, 0), 16);
  mem_burst back = new(wave_addr(0, 1, 0), 16);
  int taken = 0;
  for (int k = 0; k < 16; k++) burst.data[k] = pattern(500 + k);
  mem_write(burst);
  expect_resp("bank 1 load", burst.resp[0], OKAY);
  fork
    mem_read(back);
    begin
      while (taken < 2) begin
        @(posedge clk);
        if (s_axi_rvalid && s_axi_rready) taken++;
      end
      s_axi_rready <= 1'b0;
      wait_cycles(8);
      reg_write(REG_BANK_SEL, 32'h1);
      s_axi_rready <= 1'b1;
    end
  join
  for (int k = 0; k < 16; k++) begin
    bit ahead = k < 6;
    expect_resp($sformatf("read-ahead beat %0d", k), back.resp[k], ahead ? OKAY : SLVERR);
    if (back.data[k] !== (ahead ? burst.data[k] : '0))
      fail($sformatf("read-ahead beat %0d: %032h", k, back.data[k]));
  end
  reg_write(REG_BANK_SEL, 32'h0);
endtask

// memory port W handshakes and the beats standing at a fall of rst_n
longint write_beat_cycles[$];
int beats_at_fall = 0;
bit beat_cut_at_fall = 1'b0;

always @(posedge clk)
  if (rst_n && s_axi_wvalid && s_axi_wready) write_beat_cycles.push_back(longint'(cycle));

always @(negedge rst_n) begin
  beats_at_fall = write_beat_cycles.size();
  beat_cut_at_fall = beats_at_fall > 0 && write_beat_cycles[$] == longint'(cycle) - 1;
end

// write burst whose AW goes out at once and whose beats stream from the
// cycle after the one in which timebase_o shows first_time - 8
task automatic timed_burst(mem_burst burst, longint first_time);
  logic [MEM_ID_W+1:0] beat;
  mem_address(1'b1, burst);
  wait_time(first_time - 8);
  for (int k = 0; k < burst.beats(); k++) begin
    s_axi_wdata  <= burst.data[k];
    s_axi_wstrb  <= burst.strobe[k];
    s_axi_wlast  <= (k == burst.beats() - 1);
    s_axi_wvalid <= 1'b1;
    do @(posedge clk); while (!s_axi_wready);
  end
  s_axi_wvalid <= 1'b0;
  s_axi_wlast  <= 1'b0;
  while (mem_b_queue.size() == 0) @(posedge clk);
  beat = mem_b_queue.pop_front();
  burst.resp.push_back(beat[1:0]);
endtask

function automatic logic [127:0] random_beat();
  return {$urandom, $urandom, $urandom, $urandom};
endfunction

// NCO of the interface manual, 18-bit cosine and sine of a 40-bit phase
function automatic longint quarter_sine(int k);
  real value = 131071.0 * $sin(2.0 * 3.141592653589793 * (real'(k) + 0.5) / 2048.0);
  return value >= 0.0 ? longint'($floor(value + 0.5)) : -longint'($floor(0.5 - value));
endfunction

function automatic void nco(input logic [39:0] theta, output longint cosine, output longint sine);
  logic [15:0] distance = {~theta[28], theta[27:13]};
  int index = int'(theta[37:29]);
  longint e = (longint'($signed(distance)) * 51472) >>> 16;
  longint s0 = quarter_sine(index);
  longint c0 = quarter_sine(511 - index);
  longint sinq = s0 + ((c0 * e + (longint'(1) << 23)) >>> 24);
  longint cosq = c0 - ((s0 * e + (longint'(1) << 23)) >>> 24);
  if (sinq > 131071) sinq = 131071;
  if (sinq < -131071) sinq = -131071;
  if (cosq > 131071) cosq = 131071;
  if (cosq < -131071) cosq = -131071;
  case (theta[39:38])
    2'd0: begin
      cosine = cosq;
      sine   = sinq;
    end
    2'd1: begin
      cosine = -sinq;
      sine   = cosq;
    end
    2'd2: begin
      cosine = -cosq;
      sine   = -sinq;
    end
    default: begin
      cosine = sinq;
      sine   = -cosq;
    end
  endcase
endfunction

function automatic longint sat32(longint value);
  if (value > 64'sh7FFF_FFFF) return 64'sh7FFF_FFFF;
  if (value < -64'sh8000_0000) return -64'sh8000_0000;
  return value;
endfunction

// result records of one window on readout lane 0 with every tone frame at
// zero, from the ADC model, the weight rows given and the discriminator
function automatic void window_records(
    longint first_word, int length, int start_row, logic [255:0] rows[int],
    int shift, logic [15:0] ci[8], logic [15:0] cq[8], logic [31:0] threshold[8],
    int thread, output logic [RECORD_W-1:0] records[8]);
  longint cosine;
  longint sine;
  longint result_time = first_word + 8 * (longint'(length) - 1);
  nco('0, cosine, sine);
  for (int tone = 0; tone < 8; tone++) begin
    longint acc_i = 0;
    longint acc_q = 0;
    longint value_i;
    longint value_q;
    longint score;
    for (int n = 0; n < length; n++) begin
      logic [ADC_W-1:0] word = adc_memory[int'((first_word >> 3) + longint'(n))];
      logic [255:0] row = rows[(start_row+n)%1024];
      longint sum_c = 0;
      longint sum_s = 0;
      longint d_i;
      longint d_q;
      longint w_i = longint'($signed(row[32*tone+:16]));
      longint w_q = longint'($signed(row[32*tone+16+:16]));
      for (int j = 0; j < 4; j++) begin
        longint x = longint'($signed(word[14*j+:14]));
        sum_c += x * cosine;
        sum_s -= x * sine;
      end
      d_i = (sum_c + 32768) >>> 16;
      d_q = (sum_s + 32768) >>> 16;
      acc_i += d_i * w_i - d_q * w_q;
      acc_q += d_i * w_q + d_q * w_i;
    end
    value_i = sat32(acc_i >>> shift);
    value_q = sat32(acc_q >>> shift);
    score = longint'($signed(ci[tone])) * value_i + longint'($signed(cq[tone])) * value_q;
    records[tone] = '0;
    records[tone][47:0] = result_time[47:0];
    records[tone][54:52] = 3'(tone);
    records[tone][55] = score >= (longint'($signed(threshold[tone])) <<< 16);
    records[tone][58:56] = 3'(thread);
    records[tone][95:64] = value_i[31:0];
    records[tone][127:96] = value_q[31:0];
  end
endfunction

// window of thread 0 on readout lane 0 at an absolute time
task automatic start_window(longint first_word, int start_row, int length);
  bundle_t bundles[$];
  bundles = '{
      control_op(OP_TABS, 0, 0, 1'b1, 32'(first_word)),
      halt_op() | timed_op(TOP_ACQUIRE, 8, 1'b0, 0, acquire_payload('hFF, start_row, 1'b1, length))
  };
  load_bundles(0, bundles);
  start_threads(32'h1);
endtask

task automatic read_rows(int first_row, int count, logic [255:0] rows[int], string what);
  mem_burst back = new(weight_addr(0, first_row), 2 * count);
  mem_read(back);
  for (int k = 0; k < 2 * count; k++) begin
    logic [127:0] want = rows[first_row+k/2][128*(k%2)+:128];
    expect_resp($sformatf("%s, read beat %0d", what, k), back.resp[k], OKAY);
    if (back.data[k] !== want)
      fail($sformatf("%s, row %0d half %0d: %032h, want %032h", what, first_row + k / 2, k % 2,
                     back.data[k], want));
  end
endtask

// CTRL.ABORT two cycles before the last ADC word of a window, with a weight
// burst on its lane whose first W handshake is three cycles before the abort
// handshake to three after it
task automatic test_abort_weights();
  localparam int WINDOW_WORDS = 40;
  localparam int BEATS = 8;
  logic [255:0] rows[int];
  logic [15:0] ci[8];
  logic [15:0] cq[8];
  logic [31:0] threshold[8];
  logic [RECORD_W-1:0] want[8];
  bit [6:0] offsets_seen = '0;
  stream_record record;
  longint first_word;
  int count;

  for (int k = 0; k < 2 * ADC_DEPTH; k++) adc_memory[k] = '0;
  for (int row = 0; row < 1024; row++) rows[row] = '0;

  for (int offset = -3; offset <= 3; offset++) begin
    int base = 64 + 8 * (offset + 3);
    mem_burst fill = new(weight_addr(0, base - 1), 12);
    mem_burst burst = new(weight_addr(0, base), BEATS);
    longint last_word;
    longint abort_time;
    longint abort_cycle;
    longint lock_end;
    logic [1:0] want_resp = OKAY;
    string what = $sformatf("burst %0d cycles after the abort", offset);

    // old rows, loaded while no window holds the lock
    for (int k = 0; k < 12; k++) begin
      fill.data[k] = random_beat();
      rows[base-1+k/2][128*(k%2)+:128] = fill.data[k];
    end
    mem_write(fill);
    expect_resp("weight fill", fill.resp[0], OKAY);
    for (int k = 0; k < BEATS; k++) burst.data[k] = random_beat();

    first_word = longint'(timebase_o) + 8 * 400;
    last_word = first_word + 8 * (longint'(WINDOW_WORDS) - 1);
    start_window(first_word, 0, WINDOW_WORDS);
    write_beat_cycles.delete();
    fork
      timed_burst(burst, last_word - 16 + 8 * offset);
      begin
        wait_time(last_word - 24);
        fork
          reg_write(REG_CTRL, CTRL_ABORT);
          begin
            @(lite_write_handshake);
            abort_cycle = lite_write_cycle;
            abort_time  = longint'(lite_write_timebase);
          end
        join
      end
    join

    // beats accessing the memory from the cycle after the abort acts are
    // taken, the lock of the window holds before that until C + 11
    lock_end = abort_cycle + longint'((last_word - abort_time) >> 3) + 11;
    if (write_beat_cycles.size() != BEATS) fail($sformatf("%s: %0d W handshakes", what,
                                                          write_beat_cycles.size()));
    else begin
      longint seen = write_beat_cycles[0] - abort_cycle;
      if (seen >= -3 && seen <= 3) offsets_seen[3'(unsigned'(seen + 3))] = 1'b1;
      $display("abort handshake at cycle %0d, first beat at %0d", abort_cycle,
               write_beat_cycles[0]);
      for (int k = 0; k < BEATS; k++) begin
        bit refused = write_beat_cycles[k] <= abort_cycle && write_beat_cycles[k] + 1 <= lock_end;
        if (refused) want_resp = SLVERR;
        else rows[base+k/2][128*(k%2)+:128] = burst.data[k];
      end
    end
    expect_resp(what, burst.resp[0], want_resp);

    // no record of the aborted window
    while (timebase_o < TIMEBASE_W'(last_word + 8 * 60)) @(posedge clk);
    count = 0;
    while (stream_box.try_get(record) != 0) count++;
    if (count != 0) fail($sformatf("%s: %0d records of the aborted window", what, count));
    expect_thread_states(ST_IDLE);
    read_rows(base - 1, 6, rows, what);
  end
  if (offsets_seen != '1)
    fail($sformatf("first beats did not cover every offset from -3 to 3: %07b", offsets_seen));

  // a new window reads the rows as they now stand
  reg_write(reg_ro_shift(0), 3);
  for (int tone = 0; tone < 8; tone++) begin
    ci[tone] = (tone % 2 == 0) ? 16'sd1 : -16'sd1;
    cq[tone] = 16'($urandom_range(0, 64)) - 16'd32;
    threshold[tone] = 32'($urandom_range(0, 2000)) - 32'd1000;
    reg_write(reg_disc(0, tone, 0), 32'(ci[tone]));
    reg_write(reg_disc(0, tone, 1), 32'(cq[tone]));
    reg_write(reg_disc(0, tone, 2), threshold[tone]);
  end
  first_word = longint'(timebase_o) + 8 * 400;
  for (int n = 0; n < 6; n++)
    for (int j = 0; j < 4; j++)
      adc_memory[int'((first_word>>3)+longint'(n))][14*j+:14] = 14'($urandom_range(0, 16383));
  start_window(first_word, 64 + 8 * 2 - 1, 6);
  window_records(first_word, 6, 64 + 8 * 2 - 1, rows, 3, ci, cq, threshold, 0, want);
  while (timebase_o < TIMEBASE_W'(first_word + 8 * 100)) @(posedge clk);
  count = 0;
  while (stream_box.try_get(record) != 0) begin
    if (count < 8 && record.data !== want[count])
      fail($sformatf("window after abort, record %0d: %032h, want %032h", count, record.data,
                     want[count]));
    count++;
  end
  if (count != 8) fail($sformatf("window after abort gave %0d records, want 8", count));
endtask

// rst_n while a write burst streams, then every row read back from the
// first cycle after the reset; the beat whose access cycle the fall cut is
// left out
task automatic reset_burst_case(string what, logic [31:0] base, int beats_before);
  localparam int BEATS = 32;
  localparam int AROUND = 4;
  mem_burst fill = new(base - 16 * AROUND, BEATS + 2 * AROUND);
  mem_burst burst = new(base, BEATS);
  mem_burst back = new(base - 16 * AROUND, BEATS + 2 * AROUND);
  logic [127:0] want[$];
  int written;
  int cut;

  for (int k = 0; k < fill.beats(); k++) fill.data[k] = random_beat();
  mem_write(fill);
  expect_resp({what, " fill"}, fill.resp[0], OKAY);
  for (int k = 0; k < BEATS; k++) burst.data[k] = random_beat();

  write_beat_cycles.delete();
  fork
    mem_write(burst);
  join_none
  while (write_beat_cycles.size() < beats_before) @(posedge clk);
  reset_block();
  fork
    reg_check(REG_ID, ID_VALUE);
    mem_read(back);
  join
  wait fork;

  written = beat_cut_at_fall ? beats_at_fall - 1 : beats_at_fall;
  cut = beat_cut_at_fall ? beats_at_fall - 1 : -1;
  $display("%s: %0d beats written before the reset, beat %0d cut", what, written, cut);
  if (beats_at_fall < beats_before || beats_at_fall >= BEATS)
    fail($sformatf("%s: reset after %0d beats, not inside the burst", what, beats_at_fall));
  for (int k = 0; k < back.beats(); k++) begin
    int beat = k - AROUND;
    logic [127:0] expected = (beat >= 0 && beat < written) ? burst.data[beat] : fill.data[k];
    expect_resp($sformatf("%s read beat %0d", what, k), back.resp[k], OKAY);
    if (beat != cut && back.data[k] !== expected)
      fail($sformatf("%s, beat %0d of the burst: %032h, want %s %032h", what, beat, back.data[k],
                     (beat >= 0 && beat < written) ? "written" : "old", expected));
  end

  // the cut word takes a new write
  if (cut >= 0) begin
    logic [127:0] data;
    mem_write_one(base + 32'(16 * cut), burst.data[cut], OKAY);
    mem_read_one(base + 32'(16 * cut), data, OKAY);
    if (data !== burst.data[cut]) fail($sformatf("%s: cut word not written again", what));
  end
endtask

task automatic test_reset_burst();
  reset_burst_case("waveform bank 1", wave_addr(0, 1, 72), 9);
  reset_burst_case("weights", weight_addr(0, 100) + 32'h10, 14);
  reset_burst_case("instruction memory", IMEM_BASE + 32'(16 * 201), 20);
endtask

// a thread of share 48 in an eight-bundle loop closed by a backward beq beside
// a thread of share 16 in straight-line code, issues counted per aligned window
// at the scheduler's issue port as in the share target
localparam int unsigned LOOP_WINDOWS = 200;
bit loop_count_on = 1'b0;
int loop_issues[2][longint];

always @(posedge clk) begin
  if (loop_count_on && rst_n && dut.u_sched.sched_exec_issue_o.valid
      && dut.u_sched.sched_exec_issue_o.thread < 2)
    loop_issues[1'(dut.u_sched.sched_exec_issue_o.thread)][((longint'(timebase_o)>>3)-1)>>6]++;
end

task automatic test_loop_share();
  localparam int unsigned OP_ADD = 1;
  localparam int unsigned OP_BEQ = 16;
  localparam int LOOP_FIRST = 3;
  localparam int STRAIGHT_FIRST = 64;
  localparam int STRAIGHT_LENGTH = 400;
  int shares[2] = '{48, 16};
  bundle_t bundles[$];
  longint first_window;
  int short_windows[2] = '{0, 0};
  int fewest[2] = '{64, 64};

  // loop at an odd address, so its target is the second bundle of a line
  for (int k = 0; k < 7; k++) bundles.push_back(control_op(OP_ADD, 1 + k, 1 + k, 1'b1, 32'(k + 1)));
  bundles.push_back(control_op(OP_BEQ, 0, 1, 1'b0, (32'(LOOP_FIRST) << 16) | 32'd1));
  load_bundles(LOOP_FIRST, bundles);
  bundles.delete();
  for (int k = 0; k < STRAIGHT_LENGTH; k++)
    bundles.push_back(control_op(OP_ADD, 1 + k % 8, 1 + (k + 3) % 8, 1'b0, 32'(1 + (k + 5) % 8)));
  bundles.push_back(jump_to(STRAIGHT_FIRST));
  load_bundles(STRAIGHT_FIRST, bundles);

  reg_write(reg_thread_start(0), LOOP_FIRST);
  reg_write(reg_thread_start(1), STRAIGHT_FIRST);
  foreach (shares[t]) reg_write(reg_thread_share(t), 32'(shares[t]));
  max_cycles = cycle + 64 * (64'(LOOP_WINDOWS) + 10) + 20_000;
  loop_count_on = 1'b1;
  start_threads(32'h3);
  first_window = (((longint'(timebase_o) >> 3) - 1) >> 6) + 3;
  while ((((longint'(timebase_o) >> 3) - 1) >> 6) < first_window + longint'(LOOP_WINDOWS))
    @(posedge clk);
  loop_count_on = 1'b0;
  reg_check(REG_THREAD_STATE, 32'h11, 32'h77);

  for (longint w = first_window; w < first_window + longint'(LOOP_WINDOWS); w++) begin
    foreach (shares[t]) begin
      int count = loop_issues[t].exists(w) ? loop_issues[t][w] : 0;
      if (count < fewest[t]) fewest[t] = count;
      if (count < shares[t]) short_windows[t]++;
    end
  end
  $display("loop share: thread 0 (loop) fewest %0d of share %0d, %0d of %0d windows short",
           fewest[0], shares[0], short_windows[0], LOOP_WINDOWS);
  $display("loop share: thread 1 (straight) fewest %0d of share %0d, %0d of %0d windows short",
           fewest[1], shares[1], short_windows[1], LOOP_WINDOWS);
  foreach (shares[t])
    if (short_windows[t] != 0)
      fail($sformatf("thread %0d issued fewer than its share of %0d in %0d windows (fewest %0d)",
                     t, shares[t], short_windows[t], fewest[t]));
  abort_sequencer();
endtask

// rst_n while both slots of lane 0 play on retuned frames and a window of
// readout lane 0 integrates, with bursts and register reads in flight. Both
// ports take an access in the first cycle after the reset, every lane stays
// silent, and a pulse pair played afterwards on the reset frames (F = 0,
// P = 0) matches the words of the interface manual's output formulas for a
// constant envelope of 0.5 at amplitude 0.75: 0x3000 while one slot plays
// and 0x6000 while both do
localparam logic [15:0] RESET_ONE_SLOT = 16'h3000;
localparam logic [15:0] RESET_TWO_SLOTS = 16'h6000;

function automatic bundle_t frame_set(int lane, int frame, int offset, logic [39:0] freq,
                                      logic [39:0] phase);
  bundle_t word = timed_op(TOP_FRAME, lane, 1'b0, offset, {4'(frame), 8'h00, freq});
  word[127:123] = 5'(OP_WIDE);
  word[119:80] = phase;
  return word;
endfunction

function automatic bundle_t pulse_pair_program(int part, logic [31:0] start, int amplitude);
  case (part)
    0: return control_op(OP_TABS, 0, 0, 1'b1, start);
    1: return timed_op(TOP_PLAY, 0, 1'b0, 0, play_payload(0, amplitude, 0, 16, 1000));
    2: return timed_op(TOP_PLAY, 0, 1'b0, 8, play_payload(1, amplitude, 0, 16, 1000));
    default: return halt_op();
  endcase
endfunction

task automatic test_reset_playing();
  logic [31:0] now;
  logic [127:0] data;
  logic [47:0] start;
  bundle_t bundles[$];
  bit nonzero = 1'b0;
  int checked = 0;

  // constant envelope in rows 0 to 4 of bank 1, selected while idle
  load_constant_envelope(5);
  select_bank_one();
  reg_write(reg_thread_share(0), 32);

  // pulse pair on retuned frames of lane 0, and an eight-tone window
  reg_read(REG_TB_NOW_LO, now);
  start = 48'(now) + 48'(8 * 300);
  bundles = '{
      control_op(OP_TABS, 0, 0, 1'b1, start[31:0]),
      frame_set(0, 0, -64, 40'h05_5555_5555, 40'h20_0000_0000),
      frame_set(0, 1, -64, 40'hF9_0000_0000, 40'h60_0000_0000),
      pulse_pair_program(1, start[31:0], 'h4000),
      pulse_pair_program(2, start[31:0], 'h4000),
      timed_op(TOP_ACQUIRE, 8, 1'b0, 0, acquire_payload('hFF, 0, 1'b1, 400)),
      halt_op()
  };
  load_bundles(0, bundles);
  start_threads(32'h1);
  while (timebase_o < start + 48'(8 * 60)) @(posedge clk);
  for (int k = 0; k < 8; k++) begin
    @(posedge clk);
    if (dac_data_o[0] !== '0) nonzero = 1'b1;
  end
  if (!nonzero) fail("lane 0 silent while its pulse pair should play");

  // bursts and register reads in flight when rst_n falls
  fork
    begin
      mem_burst load = new(wave_addr(N_OUT - 1, 1, 64), 16);
      load.gap = 2;
      mem_write(load);
    end
    begin
      // these reads only load the register port, so their results are dropped
      /* verilator lint_off UNUSEDSIGNAL */
      logic [31:0] status;
      logic [ 1:0] resp;
      /* verilator lint_on UNUSEDSIGNAL */
      while (!traffic_kill) lite_read(REG_STATUS, status, resp);
    end
  join_none
  wait_cycles(9);
  reset_block(5);

  // an access on each port in the first cycle after the reset
  fork
    reg_check(REG_ID, ID_VALUE);
    begin
      mem_read_one(wave_addr(0, 1, 16), data, OKAY);
      if (data !== {4{32'h0000_4000}}) fail("envelope row changed by the reset");
    end
    begin
      bit sounded = 1'b0;
      for (int k = 0; k < 200 && !sounded; k++) begin
        for (int lane = 0; lane < N_OUT; lane++)
          if (dac_data_o[lane] !== '0) begin
            fail($sformatf("lane %0d sounds after the reset: %032h at %012h", lane,
                           dac_data_o[lane], timebase_o));
            sounded = 1'b1;
          end
        @(posedge clk);
      end
    end
  join
  expect_thread_states(ST_IDLE);
  reg_check(REG_STATUS, 0);
  reg_check(REG_LANE_EN, 0);
  reg_check(REG_BANK_STATUS, 0);
  reg_check(REG_LANE_FAULT, 0);
  reg_check(REG_RO_FAULT, 0);
  reg_check(REG_RESULT_LEVEL, 0);
  if (m_axis_tvalid !== 1'b0) fail("result offered after the reset");

  // the same pair on the reset frames, from a program at bundle 16
  select_bank_one();
  reg_write(reg_thread_share(0), 32);
  reg_write(reg_thread_start(0), 16);
  reg_read(REG_TB_NOW_LO, now);
  start = 48'(now) + 48'(8 * 200);
  bundles.delete();
  for (int part = 0; part < 4; part++)
    bundles.push_back(pulse_pair_program(part, start[31:0], 'h6000));
  load_bundles(16, bundles);
  start_threads(32'h1);
  while (timebase_o < start - 48'(8 * 8)) @(posedge clk);
  for (int k = 0; k < 140; k++) begin
    logic [15:0] want;
    longint word;
    word = timebase_o < start ? -1 : (longint'(timebase_o) - longint'(start)) >> 3;
    want = word < 0 || word > 125 ? 16'h0000 :
           word == 0 || word == 125 ? RESET_ONE_SLOT : RESET_TWO_SLOTS;
    if (dac_data_o[0] !== {8{want}}) begin
      fail($sformatf("pulse after the reset, word %0d of it: expected %032h, seen %032h", word,
                     {8{want}}, dac_data_o[0]));
      break;
    end
    checked++;
    @(posedge clk);
  end
  $display("reset playing: %0d words of the pulse pair after the reset checked", checked);
  abort_sequencer();
endtask

// register port at its full rate

localparam int PD_SOURCE_OFFSETS[2] = '{'h20, 'h30};

function automatic logic [15:0] pd_register(int lane, int offset);
  return 16'(REG_PD_TAP + PD_LANE_STRIDE * lane + offset);
endfunction

// one RW register of the map with the bits that it stores
typedef struct {
  logic [15:0] addr;
  logic [31:0] mask;
} rw_register_t;

function automatic void rw_registers(ref rw_register_t list[$]);
  list.delete();
  list.push_back('{REG_TB_LOAD_LO, 32'hFFFF_FFFF});
  list.push_back('{REG_TB_LOAD_HI, 32'h0000_FFFF});
  list.push_back('{REG_THREAD_EN, (32'd1 << N_THR) - 1});
  list.push_back('{REG_LANE_EN, (32'd1 << N_OUT) - 1});
  list.push_back('{REG_BANK_SEL, (32'd1 << N_OUT) - 1});
  list.push_back('{REG_IRQ_EN, 32'h1F});
  for (int t = 0; t < N_THR; t++) begin
    list.push_back('{reg_thread_start(t), 32'h0FFF});
    list.push_back('{reg_thread_share(t), 32'h7F});
    list.push_back('{reg_thread_wake(t), 32'h1F_FFFF});
  end
  for (int r = 0; r < N_RO; r++) begin
    list.push_back('{reg_ro_shift(r), 32'h1F});
    for (int k = 0; k < 8; k++) begin
      list.push_back('{reg_disc(r, k, 0), 32'h0000_FFFF});
      list.push_back('{reg_disc(r, k, 1), 32'h0000_FFFF});
      list.push_back('{reg_disc(r, k, 2), 32'hFFFF_FFFF});
    end
  end
  for (int lane = 0; lane < N_OUT; lane++) begin
    for (int k = 0; k < 8; k++) list.push_back('{pd_register(lane, 4 * k), 32'hFFFF_FFFF});
    foreach (PD_SOURCE_OFFSETS[s]) begin
      list.push_back('{pd_register(lane, PD_SOURCE_OFFSETS[s]), 32'h0000_010F});
      list.push_back('{pd_register(lane, PD_SOURCE_OFFSETS[s] + 4), 32'hFFFF_FFFF});
      list.push_back('{pd_register(lane, PD_SOURCE_OFFSETS[s] + 8), 32'hFFFF_FFFF});
    end
  end
endfunction

// a value that the register takes: a start inside the memory, shares that
// sum to 64 at most, and a source that names another lane of the build
function automatic logic [31:0] rw_value(rw_register_t register, int thread_count);
  logic [31:0] value = $urandom & register.mask;
  int offset = int'(register.addr) - REG_PD_TAP;
  if (register.addr >= reg_thread_start(0) && register.addr < reg_thread_start(thread_count)) begin
    if (register.addr[3:0] == 4'h0) value = value % IMEM_DEPTH;
    if (register.addr[3:0] == 4'h4) value = value % (64 / thread_count + 1);
  end
  if (offset >= 0 && offset < PD_LANE_STRIDE * N_OUT
      && (offset % PD_LANE_STRIDE == PD_SOURCE_OFFSETS[0]
          || offset % PD_LANE_STRIDE == PD_SOURCE_OFFSETS[1]) && value[8]) begin
    int lane = offset / PD_LANE_STRIDE;
    value[3:0] = 4'((lane + 1 + int'(value[3:0]) % (N_OUT - 1)) % N_OUT);
  end
  return value;
endfunction

// A write to every RW register every second cycle, each read back in the
// cycle after its handshake, then again with each read in the cycle of the
// write, which returns the value from before it. Then every register is
// written and read as fast as the port takes them, with commits among the
// writes, and no handshake may come later than two cycles after the one
// before.
task automatic test_lite_full_rate();
  rw_register_t registers[$];
  logic [31:0] values[$];
  logic [31:0] older[$];
  lite_access writes[$];
  lite_access reads[$];
  longint first;
  rw_registers(registers);
  foreach (registers[k]) values.push_back(rw_value(registers[k], N_THR));

  // each read in the cycle after its write
  first = longint'(cycle) + 4;
  foreach (registers[k]) begin
    writes.push_back(lite_post(1'b1, registers[k].addr, values[k], '1, first + 2 * k));
    reads.push_back(lite_post(1'b0, registers[k].addr, '0, '1, first + 2 * k + 1));
  end
  foreach (registers[k]) begin
    lite_wait(reads[k]);
    expect_resp($sformatf("write of %03h", registers[k].addr), writes[k].resp, OKAY);
    expect_resp($sformatf("read of %03h", registers[k].addr), reads[k].resp, OKAY);
    expect_value($sformatf("%03h read in the cycle after its write", registers[k].addr),
                 reads[k].data, values[k]);
  end

  // each read in the cycle of its write
  older = values;
  foreach (registers[k]) values[k] = rw_value(registers[k], N_THR);
  writes.delete();
  reads.delete();
  first = longint'(cycle) + 4;
  foreach (registers[k]) begin
    writes.push_back(lite_post(1'b1, registers[k].addr, values[k], '1, first + 2 * k));
    reads.push_back(lite_post(1'b0, registers[k].addr, '0, '1, first + 2 * k));
  end
  foreach (registers[k]) begin
    lite_wait(writes[k]);
    lite_wait(reads[k]);
    expect_resp($sformatf("write of %03h", registers[k].addr), writes[k].resp, OKAY);
    expect_value($sformatf("%03h read in the cycle of its write", registers[k].addr),
                 reads[k].data, older[k]);
  end

  // as fast as the port takes them, a commit of some lanes after every ninth
  foreach (registers[k]) values[k] = rw_value(registers[k], N_THR);
  writes.delete();
  reads.delete();
  foreach (registers[k]) begin
    writes.push_back(lite_post(1'b1, registers[k].addr, values[k]));
    if (k % 9 == 8) writes.push_back(lite_post(1'b1, REG_PD_COMMIT, $urandom & ((1 << N_OUT) - 1)));
  end
  foreach (writes[k]) lite_wait(writes[k]);
  foreach (registers[k]) reads.push_back(lite_post(1'b0, registers[k].addr));
  foreach (reads[k]) lite_wait(reads[k]);
  check_rate_two("write", writes);
  check_rate_two("read", reads);
  foreach (writes[k]) expect_resp($sformatf("write %0d of the fast run", k), writes[k].resp, OKAY);
  foreach (registers[k])
    expect_value($sformatf("%03h after the fast run", registers[k].addr), reads[k].data, values[k]);
  $display("full rate: %0d registers, %0d writes and %0d reads at the full rate", registers.size(),
           writes.size(), reads.size());
endtask

function automatic void check_rate_two(string what, lite_access accesses[$]);
  for (int k = 1; k < accesses.size(); k++)
    if (accesses[k].handshake != accesses[k-1].handshake + 2)
      fail($sformatf("%s %0d (%03h) taken in cycle %0d, %0d cycles after the one before", what,
                     k, accesses[k].addr, accesses[k].handshake,
                     accesses[k].handshake - accesses[k-1].handshake));
endfunction

// writes and reads after an abort: a read in the cycle after its handshake,
// a write and a read in the second cycle, a RUN two cycles later, and
// memory port accesses presented in the first cycle after it
function automatic bundle_t spin_bundle();
  return jump_to(0);
endfunction

task automatic wait_cycle_end(longint value);
  while (longint'(cycle) < value) @(posedge clk);
endtask

task automatic abort_round(int round, logic [31:0] lane_enable);
  lite_access writes[$];
  lite_access reads[$];
  logic [127:0] data;
  longint abort;
  mem_burst burst = new(IMEM_BASE + 32'(16 * (40 + round)), 1);
  string what = $sformatf("abort round %0d", round);
  burst.data[0] = pattern(700 + round);

  start_threads(32'h1);
  wait_cycles(30);
  reg_check(REG_STATUS, 32'h1, 32'h1);
  abort = longint'(cycle) + 8;
  writes.push_back(lite_post(1'b1, reg_thread_share(0), 32'(20 + round), '1, abort - 2));
  writes.push_back(lite_post(1'b1, REG_CTRL, CTRL_ABORT, '1, abort));
  writes.push_back(lite_post(1'b1, REG_LANE_EN, lane_enable, '1, abort + 2));
  writes.push_back(lite_post(1'b1, REG_CTRL, CTRL_RUN, '1, abort + 4));
  if (round == 0) begin
    // RUNNING still reads 1 in the cycle after the handshake
    reads.push_back(lite_post(1'b0, REG_STATUS, '0, '1, abort + 1));
    reads.push_back(lite_post(1'b0, REG_THREAD_STATE, '0, '1, abort + 3));
    reads.push_back(lite_post(1'b0, REG_LANE_EN, '0, '1, abort + 5));
  end else begin
    reads.push_back(lite_post(1'b0, REG_STATUS, '0, '1, abort + 2));
    reads.push_back(lite_post(1'b0, REG_LANE_EN, '0, '1, abort + 4));
    reads.push_back(lite_post(1'b0, reg_thread_share(0), '0, '1, abort + 6));
  end

  // the memory port in the first cycle after the abort's handshake
  wait_cycle_end(abort);
  fork
    begin
      mem_write(burst);
      expect_resp({what, ", instruction write after the abort"}, burst.resp[0], OKAY);
    end
    begin
      mem_read_one(IMEM_BASE, data, OKAY);
      if (data !== spin_bundle()) fail({what, ", instruction read after the abort"});
    end
  join
  foreach (writes[k]) begin
    lite_wait(writes[k]);
    expect_resp($sformatf("%s, write %0d", what, k), writes[k].resp, OKAY);
  end
  foreach (reads[k]) lite_wait(reads[k]);
  if (round == 0) begin
    expect_value({what, ", STATUS.RUNNING in the cycle after"}, reads[0].data & 32'h1, 32'h1);
    expect_value({what, ", THREAD_STATE in the third cycle"}, reads[1].data & 32'h7, ST_IDLE);
    expect_value({what, ", LANE_EN after its write"}, reads[2].data, lane_enable);
  end else begin
    expect_value({what, ", STATUS.RUNNING in the second cycle"}, reads[0].data & 32'h1, 32'h0);
    expect_value({what, ", LANE_EN after its write"}, reads[1].data, lane_enable);
    expect_value({what, ", share written before the abort"}, reads[2].data, 32'(20 + round));
  end
  mem_read_one(burst.addr, data, SLVERR);
  wait_cycles(20);
  expect_thread_states(ST_RUNNING);
  abort_sequencer();
  mem_read_one(burst.addr, data, OKAY);
  if (data !== burst.data[0]) fail({what, ", instruction beat after the abort not written"});
endtask

task automatic test_abort_access();
  bundle_t bundles[$];
  bundles = '{spin_bundle()};
  load_bundles(0, bundles);
  reg_write(reg_thread_start(0), 0);
  reg_write(REG_THREAD_EN, 32'h1);
  abort_round(0, 32'h1);
  abort_round(1, 32'h0);
endtask

// the first accesses after rst_n: a register write and read, both taken in
// the first cycle in which the port can take them (the third after the
// release), a memory write and read presented from the cycle after the
// release, and a commit presented from that cycle, which the port takes two
// cycles after the others since the cycle before its handshake must come
// after that first cycle
task automatic first_accesses(string what, bit commit);
  lite_access write;
  lite_access read;
  logic [127:0] data;
  longint first = release_cycle + 3;
  mem_burst burst = new(wave_addr(0, 1, 400), 2);
  burst.data[0] = pattern(800);
  burst.data[1] = pattern(801);
  if (commit) write = lite_post(1'b1, REG_PD_COMMIT, 32'h1);
  else write = lite_post(1'b1, REG_LANE_EN, 32'h1);
  read = lite_post(1'b0, commit ? REG_PD_TAP_H4 : REG_LANE_EN);
  fork
    begin
      mem_write(burst);
      expect_resp({what, ", memory write"}, burst.resp[0], OKAY);
    end
    begin
      mem_read_one(IMEM_BASE + 32'h40, data, OKAY);
      if (data !== pattern(9)) fail({what, ", instruction read"});
    end
  join
  lite_wait(write);
  lite_wait(read);
  expect_resp({what, ", register write"}, write.resp, OKAY);
  expect_resp({what, ", register read"}, read.resp, OKAY);
  if (write.handshake != first + (commit ? 1 : 0))
    fail($sformatf("%s, %s taken in cycle %0d, the port can first take it in %0d", what,
                   commit ? "commit" : "write", write.handshake, first + (commit ? 1 : 0)));
  if (read.handshake != first)
    fail($sformatf("%s, read taken in cycle %0d, the port can first take it in %0d", what,
                   read.handshake, first));
  expect_value({what, ", read in the first cycle"}, read.data, commit ? PD_UNITY : '0);
  reg_check(REG_LANE_EN, commit ? '0 : 32'h1);
  burst = new(wave_addr(0, 1, 400), 2);
  mem_read(burst);
  if (burst.data[0] !== pattern(800) || burst.data[1] !== pattern(801))
    fail({what, ", memory write in the first cycles lost"});
endtask

task automatic test_reset_access();
  mem_write_one(IMEM_BASE + 32'h40, pattern(9), OKAY);
  reset_block();
  first_accesses("reset at rest", 1'b0);
  reset_block(3);
  first_accesses("commit after reset", 1'b1);

  // rst_n while both ports stream
  reg_write(REG_IRQ_EN, 32'h7);
  fork
    begin
      mem_burst load = new(wave_addr(N_OUT - 1, 1, 0), 64);
      mem_write(load);
    end
    while (!traffic_kill) begin
      lite_access writes[$];
      lite_access reads[$];
      for (int k = 0; k < 4; k++) begin
        writes.push_back(lite_post(1'b1, REG_LANE_EN, $urandom | 32'h1));
        reads.push_back(lite_post(1'b0, REG_STATUS));
      end
      foreach (writes[k]) lite_wait(writes[k]);
      foreach (reads[k]) lite_wait(reads[k]);
    end
  join_none
  wait_cycles(31);
  reset_block(5);
  wait fork;
  first_accesses("reset in mid-traffic", 1'b0);
  reg_check(REG_IRQ_EN, '0);
endtask

// predistorter at the register port's rate
// Lanes 0 and 1 play pulses of an envelope with interpolation 1 on frame 0
// in its reset state, so each mixer sample follows from one envelope point
// by the interface manual's output sample, and the DAC words follow from
// them by the sample rule with the set in force in each cycle.
localparam int PD_POINTS = 4096;
localparam int PD_LANES = 2;
localparam int PD_REGISTERS = 14;

// floor[s] is the first sample of source s that the set takes, from the
// history boundary of the commit that changed the source, or -1
typedef struct {
  int h[16];
  bit enable[2];
  int source[2];
  int g[2][4];
  longint floor[2];
} pd_set_t;

typedef struct {
  int lane;
  longint start;
  int length;
  int amplitude;
} pd_pulse_t;

typedef struct {
  int lane;
  longint first;
  pd_set_t set;
} pd_commit_t;

pd_pulse_t pd_pulses[$];
pd_commit_t pd_commits[$];
bit pd_zero[longint];
bit pd_capture = 1'b0;
logic [N_OUT-1:0][DAC_W-1:0] pd_dac[longint];
logic [TIMEBASE_W-1:0] pd_time[longint];

always @(posedge clk)
  if (pd_capture) begin
    pd_dac[longint'(cycle)]  = dac_data_o;
    pd_time[longint'(cycle)] = timebase_o;
  end

function automatic logic [31:0] pd_point(int lane, int n);
  int i = (n * 7919 + lane * 3001) % 24001 - 12000;
  int q = (n * 5417 + lane * 911) % 8001 - 4000;
  return {16'(q), 16'(i)};
endfunction

function automatic longint sat16(longint value);
  if (value > 32767) return 32767;
  if (value < -32768) return -32768;
  return value;
endfunction

// cycle in which timebase_o shows a time, and the reverse, with no load between
function automatic longint cycle_of_time(longint value);
  return longint'(cycle) + (value - longint'(timebase_o)) / 8;
endfunction

function automatic longint time_of_cycle(longint value);
  return longint'(timebase_o) + 8 * (value - longint'(cycle));
endfunction

function automatic longint pd_key(int lane, longint sample);
  return ((sample >>> 3) << 7) | longint'(lane);
endfunction

// mixer words zeroed by a mute or LANE_EN, from the word of one time to that of another
function automatic void pd_zero_span(int lane, longint first, longint last);
  for (longint t = first & ~longint'(7); t <= last; t += 8) pd_zero[pd_key(lane, t)] = 1'b1;
endfunction

function automatic bit pd_zeroed(int lane, longint sample);
  return pd_zero.exists(pd_key(lane, sample));
endfunction

function automatic longint pd_mixer(int lane, longint sample);
  longint cosine;
  longint sine;
  longint sum = 0;
  bit busy = 1'b0;
  if (pd_zeroed(lane, sample)) return 0;
  nco('0, cosine, sine);
  foreach (pd_pulses[k]) begin
    pd_pulse_t pulse = pd_pulses[k];
    if (pulse.lane == lane && sample >= pulse.start
        && sample < pulse.start + longint'(pulse.length)) begin
      logic [31:0] point = pd_point(lane, int'(sample - pulse.start));
      longint u_i = sat16((longint'($signed(point[15:0])) * pulse.amplitude + 16384) >>> 15);
      longint u_q = sat16((longint'($signed(point[31:16])) * pulse.amplitude + 16384) >>> 15);
      sum += u_i * cosine - u_q * sine;
      busy = 1'b1;
    end
  end
  return busy ? sat16((sum + 65536) >>> 17) : 0;
endfunction

function automatic logic [DAC_W-1:0] pd_word(int lane, pd_set_t set, longint first);
  logic [DAC_W-1:0] word = '0;
  if (pd_zeroed(lane, first)) return '0;
  for (int j = 0; j < 8; j++) begin
    longint sample = first + longint'(j);
    longint sum = 0;
    for (int k = 0; k < 16; k++)
      sum += longint'(set.h[k]) * pd_mixer(lane, sample + 4 - longint'(k));
    for (int s = 0; s < 2; s++)
      if (set.enable[s])
        for (int k = 0; k < 4; k++) begin
          longint other = sample + 1 - longint'(k);
          if (!pd_zeroed(lane, other) && other >= set.floor[s])
            sum += longint'(set.g[s][k]) * pd_mixer(set.source[s], other);
        end
    word[16*j+:16] = 16'(sat16((sum + 8192) >>> 14));
  end
  return word;
endfunction

function automatic pd_set_t pd_identity();
  pd_set_t set;
  foreach (set.h[k]) set.h[k] = k == 4 ? 'h4000 : 0;
  for (int s = 0; s < 2; s++) begin
    set.enable[s] = 1'b0;
    set.source[s] = 0;
    set.floor[s] = -1;
    for (int k = 0; k < 4; k++) set.g[s][k] = 0;
  end
  return set;
endfunction

// a main tap of about 0.75, five small taps, and source 1 on another lane
function automatic pd_set_t pd_random_set(int source);
  pd_set_t set = pd_identity();
  set.h[4] = int'($urandom_range('h2C00, 'h3400));
  for (int k = 0; k < 5; k++) begin
    int tap = int'($urandom_range(0, 15));
    set.h[tap] += int'($urandom_range(0, 'h600)) - 'h300;
  end
  set.enable[0] = 1'b1;
  set.source[0] = source;
  for (int k = 0; k < 4; k++) set.g[0][k] = int'($urandom_range(0, 'hC00)) - 'h600;
  return set;
endfunction

// register k of the fourteen of a set, in the order of the map
function automatic int pd_offset(int k);
  return k < 8 ? 4 * k : PD_SOURCE_OFFSETS[(k - 8) / 3] + 4 * ((k - 8) % 3);
endfunction

function automatic logic [31:0] pd_value(pd_set_t set, int k);
  int s = (k - 8) / 3;
  if (k < 8) return {16'(set.h[2*k+1]), 16'(set.h[2*k])};
  case ((k - 8) % 3)
    0: return (32'(set.enable[s]) << 8) | 32'(set.source[s]);
    1: return {16'(set.g[s][1]), 16'(set.g[s][0])};
    default: return {16'(set.g[s][3]), 16'(set.g[s][2])};
  endcase
endfunction

function automatic lite_access pd_post(int lane, pd_set_t set, int k, longint target = -1);
  return lite_post(1'b1, pd_register(lane, pd_offset(k)), pd_value(set, k), '1, target);
endfunction

// the whole shadow set, as fast as the port takes it
task automatic pd_write_set(int lane, pd_set_t set);
  lite_access writes[$];
  for (int k = 0; k < PD_REGISTERS; k++) writes.push_back(pd_post(lane, set, k));
  foreach (writes[k]) begin
    lite_wait(writes[k]);
    expect_resp($sformatf("shadow write %03h", writes[k].addr), writes[k].resp, OKAY);
  end
endtask

// a commit whose handshake has been seen, with no timebase load since it
function automatic void pd_expect_commit(int lane, lite_access commit, pd_set_t set);
  pd_set_t old_set = pd_set_at(lane, commit.handshake + 4);
  pd_set_t new_set = set;
  for (int s = 0; s < 2; s++)
    if (set.enable[s] != old_set.enable[s] || set.source[s] != old_set.source[s])
      new_set.floor[s] = time_of_cycle(commit.handshake + 5);
    else new_set.floor[s] = old_set.floor[s];
  pd_commits.push_back('{lane, commit.handshake + 5, new_set});
endfunction

function automatic pd_set_t pd_set_at(int lane, longint value);
  pd_set_t set = pd_identity();
  longint from = -1;
  foreach (pd_commits[k])
    if (pd_commits[k].lane == lane && pd_commits[k].first <= value && pd_commits[k].first >= from)
    begin
      set  = pd_commits[k].set;
      from = pd_commits[k].first;
    end
  return set;
endfunction

task automatic pd_commit_now(int lane, pd_set_t set);
  lite_access commit;
  pd_write_set(lane, set);
  commit = lite_post(1'b1, REG_PD_COMMIT, 32'd1 << lane);
  lite_wait(commit);
  expect_resp("commit before the pulses", commit.resp, OKAY);
  pd_expect_commit(lane, commit, set);
endtask

// The stimulus must tell a commit's set from the one before it in the
// commit's first word and in the word before, wherever either set gives a
// word that is not zero, so a commit a cycle early or late shows.
function automatic void pd_check_commit(string what, int lane, lite_access commit);
  longint first = commit.handshake + 5;
  pd_set_t new_set = pd_set_at(lane, first);
  pd_set_t old_set = pd_set_at(lane, first - 1);
  bit shown = 1'b0;
  for (longint c = first - 1; c <= first; c++) begin
    longint at = longint'(pd_time[c]);
    logic [DAC_W-1:0] new_word = pd_word(lane, new_set, at);
    logic [DAC_W-1:0] old_word = pd_word(lane, old_set, at);
    if (new_word == old_word && new_word != '0)
      fail($sformatf("%s: the stimulus does not tell the sets of lane %0d apart in cycle %0d",
                     what, lane, c));
    shown |= new_word != old_word;
  end
  if (!shown) fail($sformatf("%s: lane %0d is silent at the commit's first word", what, lane));
endfunction

task automatic pd_start();
  reg_write(REG_BANK_SEL, 32'h3);
  wait_cycles(10);
  reg_check(REG_BANK_STATUS, 32'h3, 32'h0303);
  reg_write(REG_LANE_EN, 32'h3);
  reg_write(reg_thread_share(0), 32);
  pd_pulses.delete();
  pd_commits.delete();
  pd_zero.delete();
  pd_dac.delete();
  pd_time.delete();
  pd_capture = 1'b1;
endtask

task automatic pd_load_envelopes();
  for (int lane = 0; lane < PD_LANES; lane++)
    for (int beat = 0; beat < PD_POINTS / 4; beat += 16) begin
      mem_burst burst = new(wave_addr(lane, 1, 4 * beat), 16);
      for (int k = 0; k < 16; k++)
        for (int j = 0; j < 4; j++) burst.data[k][32*j+:32] = pd_point(lane, 4 * (beat + k) + j);
      mem_write(burst);
      expect_resp("envelope load", burst.resp[0], OKAY);
    end
endtask

// thread 0 plays the pulses from the bundle given, and the one numbered
// dropped is left out of the mixer samples
task automatic pd_program(int first, pd_pulse_t pulses[$], int dropped = -1);
  bundle_t bundles[$];
  longint base = pulses[0].start & ~longint'(7);
  bundles.push_back(control_op(OP_TABS, 0, 0, 1'b1, 32'(base)));
  foreach (pulses[k]) begin
    bundle_t play = timed_op(TOP_PLAY, pulses[k].lane, 1'b0, int'(pulses[k].start - base),
                             play_payload(0, pulses[k].amplitude, 0, 1, pulses[k].length));
    bundles.push_back(k == pulses.size() - 1 ? play | halt_op() : play);
    if (k != dropped) pd_pulses.push_back(pulses[k]);
  end
  load_bundles(first, bundles);
  reg_write(reg_thread_start(0), 32'(first));
  start_threads(32'h1);
endtask

function automatic pd_pulse_t pd_pulse(int lane, longint start, int length, int amplitude);
  pd_pulse_t pulse;
  pulse.lane = lane;
  pulse.start = start;
  pulse.length = length;
  pulse.amplitude = amplitude;
  return pulse;
endfunction

// every word of lanes 0 and 1 in a span of cycles against the sample rule,
// with the time of each word from the timebase seen, or counted on from a
// cycle whose time is given
task automatic pd_compare(string what, longint first, longint last, longint from_cycle = -1,
                          longint from_time = 0);
  int nonzero = 0;
  int wrong = 0;
  for (int lane = 0; lane < PD_LANES; lane++)
    for (longint c = first; c <= last; c++) begin
      longint at = from_cycle < 0 ? longint'(pd_time[c]) : from_time + 8 * (c - from_cycle);
      logic [DAC_W-1:0] want = pd_word(lane, pd_set_at(lane, c), at);
      if (!pd_dac.exists(c)) begin
        fail($sformatf("%s: no DAC word captured in cycle %0d", what, c));
        return;
      end
      if (want != '0) nonzero++;
      if (pd_dac[c][lane] !== want) begin
        wrong++;
        if (wrong <= 6)
          fail($sformatf("%s: lane %0d, cycle %0d, time %0d: expected %032h, seen %032h", what,
                         lane, c, at, want, pd_dac[c][lane]));
      end
    end
  $display("%s: %0d words compared, %0d of them nonzero, %0d wrong", what,
           PD_LANES * (last - first + 1), nonzero, wrong);
  if (nonzero < 8) fail($sformatf("%s: too few nonzero words to judge", what));
endtask

task automatic pd_expect_ok(string what, lite_access accesses[$]);
  foreach (accesses[k]) expect_resp($sformatf("%s, access %0d", what, k), accesses[k].resp, OKAY);
endtask

task automatic pd_wait_all(lite_access accesses[$]);
  foreach (accesses[k]) lite_wait(accesses[k]);
endtask

// The fourteen registers of lane 0's shadow set back to back, its commit in
// the next cycle that the port takes, and at once two more shadow writes,
// each read back in the cycle after its handshake. A second commit copies
// the later writes and a last write is never committed. The DAC words show
// the first commit's set for exactly the six words before the second.
task automatic test_pd_shadow_rate();
  pd_set_t earlier = pd_random_set(1);
  pd_set_t later;
  pd_set_t unused;
  lite_access writes[$];
  lite_access reads[$];
  lite_access commits[2];
  pd_pulse_t pulses[$];
  longint base;
  longint first;
  longint last;
  pd_load_envelopes();
  pd_start();
  pd_commit_now(0, pd_random_set(1));
  base = longint'(timebase_o) + 8 * 300;
  pulses = '{pd_pulse(0, base, 1600, 'h7000), pd_pulse(1, base + 43, 1500, 'h6000)};
  pd_program(0, pulses);
  later = earlier;
  later.h[4] = earlier.h[4] + 'h0800;
  later.h[5] = earlier.h[5] - 'h0400;
  later.g[0][2] = earlier.g[0][2] + 'h0300;
  later.g[0][3] = earlier.g[0][3] - 'h0200;
  unused = later;
  unused.h[0] = later.h[0] + 'h0C00;

  first = cycle_of_time(base + 8 * 60);
  for (int k = 0; k < PD_REGISTERS; k++) begin
    writes.push_back(pd_post(0, earlier, k, first + 2 * k));
    reads.push_back(lite_post(1'b0, writes[k].addr, '0, '1, first + 2 * k + 1));
  end
  commits[0] = lite_post(1'b1, REG_PD_COMMIT, 32'h1, '1, first + 28);
  reads.push_back(lite_post(1'b0, REG_PD_COMMIT, '0, '1, first + 29));
  writes.push_back(pd_post(0, later, 2, first + 30));
  reads.push_back(lite_post(1'b0, writes[$].addr, '0, '1, first + 31));
  writes.push_back(pd_post(0, later, 10, first + 32));
  reads.push_back(lite_post(1'b0, writes[$].addr, '0, '1, first + 33));
  commits[1] = lite_post(1'b1, REG_PD_COMMIT, 32'h1, '1, first + 34);
  writes.push_back(pd_post(0, unused, 0, first + 36));
  reads.push_back(lite_post(1'b0, writes[$].addr, '0, '1, first + 37));
  pd_wait_all(writes);
  pd_wait_all(reads);
  lite_wait(commits[0]);
  lite_wait(commits[1]);
  pd_expect_ok("shadow writes", writes);
  pd_expect_ok("shadow reads", reads);
  expect_resp("first commit", commits[0].resp, OKAY);
  expect_resp("second commit", commits[1].resp, OKAY);
  for (int k = 0; k < PD_REGISTERS; k++)
    expect_value($sformatf("%03h read in the cycle after its write", writes[k].addr),
                 reads[k].data, pd_value(earlier, k));
  expect_value("PD_COMMIT read", reads[PD_REGISTERS].data, '0);
  expect_value("main taps written after the commit", reads[PD_REGISTERS+1].data,
               pd_value(later, 2));
  expect_value("source taps written after the commit", reads[PD_REGISTERS+2].data,
               pd_value(later, 10));
  expect_value("taps written after the second commit", reads[PD_REGISTERS+3].data,
               pd_value(unused, 0));
  pd_expect_commit(0, commits[0], earlier);
  pd_expect_commit(0, commits[1], later);

  last = cycle_of_time(base + 1600 + 8 * 4);
  wait_cycle_end(last + 2);
  pd_check_commit("first commit", 0, commits[0]);
  pd_check_commit("second commit", 0, commits[1]);
  pd_compare("shadow writes at the full rate", first - 40, last);
  reg_check(REG_PD_CLIP, '0);
endtask

// A commit presented to an idle port, which takes it one cycle later, one
// presented while the response to the write before it is offered, which
// loses no cycle, and one right after a commit. Then timed commits at an
// idle port and back to back with a write. Each set shows from the fifth
// cycle after its handshake.
task automatic test_pd_commit_idle();
  pd_set_t sets[6];
  lite_access writes[$];
  lite_access commits[$];
  pd_pulse_t pulses[$];
  longint base;
  longint start;
  longint first;
  longint last;
  pd_set_t mixed;
  int lanes[6] = '{0, 1, 0, 1, 0, 0};
  foreach (sets[k]) sets[k] = pd_random_set(1 - lanes[k]);
  mixed = sets[3];
  mixed.h[0] = sets[5].h[0];
  mixed.h[1] = sets[5].h[1];
  pd_load_envelopes();
  pd_start();
  pd_commit_now(0, sets[0]);
  base = longint'(timebase_o) + 8 * 300;
  pulses = '{pd_pulse(0, base, 3000, 'h7000), pd_pulse(1, base + 5, 3000, 'h6800)};
  pd_program(0, pulses);
  wait_time(base + 8 * 20);
  start = longint'(cycle);

  // at an idle port
  pd_write_set(0, sets[2]);
  wait_cycles(6);
  commits.push_back(lite_post(1'b1, REG_PD_COMMIT, 32'h1));
  lite_wait(commits[0]);
  if (commits[0].handshake != commits[0].presented + 1)
    fail($sformatf("commit presented to an idle port in cycle %0d taken in cycle %0d",
                   commits[0].presented, commits[0].handshake));
  pd_expect_commit(0, commits[0], sets[2]);

  // while the response to a write is offered, and right after a commit
  for (int k = 0; k < PD_REGISTERS; k++) writes.push_back(pd_post(0, sets[4], k));
  for (int k = 0; k < PD_REGISTERS; k++) writes.push_back(pd_post(1, sets[1], k));
  commits.push_back(lite_post(1'b1, REG_PD_COMMIT, 32'h1));
  commits.push_back(lite_post(1'b1, REG_PD_COMMIT, 32'h2));
  pd_wait_all(commits);
  pd_expect_ok("shadow writes", writes);
  if (commits[1].presented != writes[$].handshake + 1
      || commits[1].handshake != writes[$].handshake + 2)
    fail($sformatf("commit after a write in cycle %0d presented in %0d, taken in %0d",
                   writes[$].handshake, commits[1].presented, commits[1].handshake));
  if (commits[2].handshake != commits[1].handshake + 2)
    fail($sformatf("commit after a commit in cycle %0d taken in %0d", commits[1].handshake,
                   commits[2].handshake));
  pd_expect_commit(0, commits[1], sets[4]);
  pd_expect_commit(1, commits[2], sets[1]);

  // timed, at an idle port and back to back
  writes.delete();
  for (int k = 0; k < PD_REGISTERS; k++) writes.push_back(pd_post(0, sets[5], k));
  pd_wait_all(writes);
  commits.push_back(lite_post(1'b1, REG_PD_COMMIT, 32'h1, '1, longint'(cycle) + 12));
  for (int k = 0; k < PD_REGISTERS; k++) writes.push_back(pd_post(1, sets[3], k));
  pd_wait_all(writes);
  first = writes[$].handshake;
  writes.push_back(lite_post(1'b1, pd_register(1, 0), pd_value(sets[5], 0), '1, first + 7));
  commits.push_back(lite_post(1'b1, REG_PD_COMMIT, 32'h2, '1, first + 9));
  pd_wait_all(commits);
  pd_wait_all(writes);
  pd_expect_ok("timed shadow writes", writes);
  pd_expect_ok("commits", commits);
  pd_expect_commit(0, commits[3], sets[5]);
  pd_expect_commit(1, commits[4], mixed);

  last = cycle_of_time(base + 3000 + 8 * 4);
  wait_cycle_end(last + 2);
  foreach (commits[k])
    pd_check_commit($sformatf("commit %0d", k), k == 2 || k == 4 ? 1 : 0, commits[k]);
  pd_compare("commits at an idle port and back to back", start, last);
endtask

// PD_COMMIT with partial strobes, back to back, changes no set, and a
// commit of lanes 0 and 1 in one write changes both at one word
task automatic test_pd_commit_strobe();
  pd_set_t sets[4];
  logic [3:0] strobes[4] = '{4'h1, 4'h0, 4'h7, 4'hE};
  lite_access writes[$];
  lite_access bad[$];
  lite_access good;
  pd_pulse_t pulses[$];
  longint base;
  longint first;
  longint last;
  foreach (sets[k]) sets[k] = pd_random_set(k % 2 == 0 ? 1 : 0);
  pd_load_envelopes();
  pd_start();
  pd_commit_now(0, sets[0]);
  pd_commit_now(1, sets[1]);
  base = longint'(timebase_o) + 8 * 300;
  pulses = '{pd_pulse(0, base, 1600, 'h7000), pd_pulse(1, base + 2, 1600, 'h7000)};
  pd_program(0, pulses);
  pd_write_set(0, sets[2]);
  pd_write_set(1, sets[3]);
  // each run of commits follows a write at once, as the full rate allows
  first = cycle_of_time(base + 8 * 60);
  writes.push_back(pd_post(1, sets[3], PD_REGISTERS - 1, first - 2));
  foreach (strobes[k])
    bad.push_back(lite_post(1'b1, REG_PD_COMMIT, 32'h3, strobes[k], first + 2 * k));
  writes.push_back(pd_post(0, sets[2], PD_REGISTERS - 1, first + 22));
  good = lite_post(1'b1, REG_PD_COMMIT, 32'h3, '1, first + 24);
  lite_wait(good);
  pd_expect_ok("shadow writes before the commits", writes);
  foreach (bad[k])
    expect_resp($sformatf("PD_COMMIT with strobe %04b", strobes[k]), bad[k].resp, SLVERR);
  expect_resp("PD_COMMIT of two lanes", good.resp, OKAY);
  pd_expect_commit(0, good, sets[2]);
  pd_expect_commit(1, good, sets[3]);
  reg_check(REG_PD_COMMIT, '0);

  last = cycle_of_time(base + 1600 + 8 * 4);
  wait_cycle_end(last + 2);
  pd_check_commit("commit of two lanes", 0, good);
  pd_check_commit("commit of two lanes", 1, good);
  pd_compare("commits with bad strobes and of two lanes", first - 20, last);
endtask

// Commits next to mutes of lane 0, whose source 1 is lane 1, each mute in a
// run of its own after a reset:
// * a collision, which mutes from the word of the third play, with a commit
//   that acts in the cycle in which the mute acts, so its first word is the
//   last one before the mute;
// * the LATE fault of a timebase load that cuts both pulses, raised in
//   L + 8 and muting from the mixer word of L + 9, with a commit that acts in
//   L + 9;
// * a LANE_EN write that drops lane 0 for two cycles with a commit two
//   cycles before it, and one that drops it for four cycles with a commit
//   two cycles after it, whose first word is the first gated one.
// After each mute the fault is cleared and new pulses play under the set
// committed last.
task automatic pd_mute_pulses(int first, longint base, int length);
  pd_pulse_t pulses[$];
  pulses = '{pd_pulse(0, base, length, 'h7000), pd_pulse(1, base + 3, length, 'h6000)};
  pd_program(first, pulses);
endtask

task automatic pd_collision_run();
  pd_set_t sets[2];
  pd_pulse_t pulses[$];
  lite_access write;
  lite_access commit;
  longint base;
  longint mute;
  longint last;
  sets[0] = pd_random_set(1);
  sets[1] = pd_random_set(1);
  reset_block();
  pd_start();
  pd_commit_now(0, sets[0]);
  pd_write_set(0, sets[1]);
  base = longint'(timebase_o) + 8 * 300;
  pulses = '{pd_pulse(0, base, 1200, 'h4000), pd_pulse(0, base + 8, 1200, 'h3800),
             pd_pulse(1, base + 3, 1200, 'h6000), pd_pulse(0, base + 8 * 50, 100, 'h7000)};
  pd_program(0, pulses, 3);
  pd_zero_span(0, base + 8 * 50, base + 1208 + 8);
  mute = cycle_of_time(base + 8 * 50);
  write = pd_post(0, sets[1], PD_REGISTERS - 1, mute - 8);
  commit = lite_post(1'b1, REG_PD_COMMIT, 32'h1, '1, mute - 6);
  lite_wait(commit);
  expect_resp("shadow write before the commit", write.resp, OKAY);
  expect_resp("commit at the collision", commit.resp, OKAY);
  pd_expect_commit(0, commit, sets[1]);
  last = cycle_of_time(base + 1210 + 8 * 4);
  wait_cycle_end(last + 2);
  reg_check(REG_LANE_FAULT, 32'h0001_0100, 32'h0001_0101);
  pd_check_commit("commit at the collision", 0, commit);
  pd_compare("commit acting with the mute of a collision", mute - 30, last);

  reg_write(REG_LANE_FAULT, 32'h100);
  wait_cycles(4);
  reg_check(REG_LANE_FAULT, '0, 32'h0001_0101);
  base = longint'(timebase_o) + 8 * 300;
  pd_mute_pulses(16, base, 400);
  last = cycle_of_time(base + 400 + 8 * 4);
  wait_cycle_end(last + 2);
  pd_compare("pulses after the collision", cycle_of_time(base) - 4, last);
endtask

task automatic pd_load_run();
  pd_set_t sets[2];
  lite_access writes[$];
  longint base;
  longint load;
  longint load_time;
  longint last;
  logic [47:0] moved;
  sets[0] = pd_random_set(1);
  sets[1] = pd_random_set(1);
  reset_block();
  pd_start();
  pd_commit_now(0, sets[0]);
  pd_write_set(0, sets[1]);
  base = longint'(timebase_o) + 8 * 300;
  pd_mute_pulses(0, base, 2000);
  load = cycle_of_time(base + 8 * 80);
  load_time = base + 8 * 82;
  moved = 48'(load_time + 8 * 500);
  reg_write(REG_TB_LOAD_LO, moved[31:0]);
  reg_write(REG_TB_LOAD_HI, 32'(moved[47:32]));
  writes.push_back(lite_post(1'b1, REG_TB_CTRL, TB_LOAD_NOW, '1, load));
  writes.push_back(pd_post(0, sets[1], PD_REGISTERS - 1, load + 8));
  writes.push_back(lite_post(1'b1, REG_PD_COMMIT, 32'h1, '1, load + 10));
  pd_wait_all(writes);
  pd_expect_ok("load and commit", writes);
  pd_commits.push_back('{0, writes[2].handshake + 5, sets[1]});
  wait_cycles(60);
  if (timebase_o < moved) fail("the timebase load did not act");
  reg_check(REG_LANE_FAULT, 32'h0003_0003, 32'h0003_0303);
  // the words of L to L + 13 as without the load, and both lanes muted from L + 14
  for (int lane = 0; lane < PD_LANES; lane++)
    pd_zero_span(lane, load_time + 8 * 14, load_time + 8 * 300);
  if (pd_word(0, sets[1], load_time + 8 * 13) == pd_word(0, sets[0], load_time + 8 * 13))
    fail("commit at the load: the stimulus does not tell the sets apart");
  pd_compare("commit acting with the mute of a load", load - 30, load + 40, load, load_time - 16);

  reg_write(REG_LANE_FAULT, 32'h3);
  wait_cycles(4);
  reg_check(REG_LANE_FAULT, '0, 32'h0003_0303);
  base = longint'(timebase_o) + 8 * 300;
  pd_mute_pulses(16, base, 400);
  last = cycle_of_time(base + 400 + 8 * 4);
  wait_cycle_end(last + 2);
  pd_compare("pulses after the load", cycle_of_time(base) - 4, last);
endtask

task automatic pd_lane_enable_run();
  pd_set_t sets[3];
  lite_access writes[$];
  lite_access commits[2];
  longint base;
  longint first;
  longint second;
  longint last;
  foreach (sets[k]) sets[k] = pd_random_set(1);
  reset_block();
  pd_start();
  pd_commit_now(0, sets[0]);
  pd_write_set(0, sets[1]);
  base = longint'(timebase_o) + 8 * 300;
  pd_mute_pulses(0, base, 2400);

  // commit two cycles before LANE_EN drops the lane for two cycles
  first = cycle_of_time(base + 8 * 60);
  writes.push_back(pd_post(0, sets[1], PD_REGISTERS - 1, first - 2));
  writes.push_back(lite_post(1'b1, REG_PD_COMMIT, 32'h1, '1, first));
  writes.push_back(lite_post(1'b1, REG_LANE_EN, 32'h2, '1, first + 2));
  writes.push_back(lite_post(1'b1, REG_LANE_EN, 32'h3, '1, first + 4));
  pd_wait_all(writes);
  pd_expect_ok("commit before LANE_EN", writes);
  pd_expect_commit(0, writes[1], sets[1]);
  commits[0] = writes[1];
  pd_zero_span(0, time_of_cycle(first + 9), time_of_cycle(first + 10));

  // commit two cycles after LANE_EN drops the lane for four cycles
  pd_write_set(0, sets[2]);
  second = cycle_of_time(base + 8 * 140);
  writes.delete();
  writes.push_back(lite_post(1'b1, REG_LANE_EN, 32'h2, '1, second));
  writes.push_back(lite_post(1'b1, REG_PD_COMMIT, 32'h1, '1, second + 2));
  writes.push_back(lite_post(1'b1, REG_LANE_EN, 32'h3, '1, second + 4));
  pd_wait_all(writes);
  pd_expect_ok("commit after LANE_EN", writes);
  pd_expect_commit(0, writes[1], sets[2]);
  commits[1] = writes[1];
  pd_zero_span(0, time_of_cycle(second + 7), time_of_cycle(second + 10));

  last = cycle_of_time(base + 2400 + 8 * 4);
  wait_cycle_end(last + 2);
  pd_check_commit("commit before LANE_EN", 0, commits[0]);
  pd_check_commit("commit after LANE_EN", 0, commits[1]);
  pd_compare("commits next to LANE_EN writes", first - 20, last);
endtask

task automatic test_pd_mute_rate();
  pd_load_envelopes();
  pd_collision_run();
  pd_load_run();
  pd_lane_enable_run();
endtask

// Commits of lane 0 two cycles before an abort's handshake and of lane 1
// two cycles after it, while both lanes play. The words up to the
// handshake keep the old sets and those from the sixteenth cycle after it
// are zero. Pulses after a new RUN play under both new sets, so the abort
// neither undid nor delayed either commit.
task automatic test_pd_abort_rate();
  pd_set_t sets[4];
  lite_access writes[$];
  pd_pulse_t pulses[$];
  longint base;
  longint abort;
  longint last;
  sets[0] = pd_random_set(1);
  sets[1] = pd_random_set(0);
  sets[2] = pd_random_set(1);
  sets[3] = pd_random_set(0);
  pd_load_envelopes();
  pd_start();
  pd_commit_now(0, sets[0]);
  pd_commit_now(1, sets[1]);
  pd_write_set(0, sets[2]);
  pd_write_set(1, sets[3]);
  base = longint'(timebase_o) + 8 * 300;
  pulses = '{pd_pulse(0, base, 1200, 'h7000), pd_pulse(1, base + 6, 1200, 'h6800)};
  pd_program(0, pulses);
  abort = cycle_of_time(base + 8 * 70);
  writes.push_back(pd_post(0, sets[2], PD_REGISTERS - 1, abort - 4));
  writes.push_back(lite_post(1'b1, REG_PD_COMMIT, 32'h1, '1, abort - 2));
  writes.push_back(lite_post(1'b1, REG_CTRL, CTRL_ABORT, '1, abort));
  writes.push_back(lite_post(1'b1, REG_PD_COMMIT, 32'h2, '1, abort + 2));
  pd_wait_all(writes);
  pd_expect_ok("commits around the abort", writes);
  pd_expect_commit(0, writes[1], sets[2]);
  pd_expect_commit(1, writes[3], sets[3]);
  wait_cycles(60);
  expect_thread_states(ST_IDLE);
  pd_compare("commits around an abort, up to its handshake", abort - 40, abort);
  pd_compare_zero("after the abort", abort + 16, longint'(cycle) - 1);

  base = longint'(timebase_o) + 8 * 300;
  pulses = '{pd_pulse(0, base, 800, 'h7000), pd_pulse(1, base + 6, 800, 'h6800)};
  pd_program(16, pulses);
  last = cycle_of_time(base + 800 + 8 * 4);
  wait_cycle_end(last + 2);
  pd_compare("pulses after the abort", cycle_of_time(base) - 4, last);
endtask

task automatic pd_compare_zero(string what, longint first, longint last);
  for (longint c = first; c <= last; c++)
    for (int lane = 0; lane < PD_LANES; lane++)
      if (pd_dac[c][lane] !== '0) begin
        fail($sformatf("%s: lane %0d sounds in cycle %0d: %032h", what, lane, c, pd_dac[c][lane]));
        return;
      end
endtask

task automatic run_directed(string name);
  max_cycles = 100000;
  reset_block();
  stream_mode = 2;
  case (name)
    "axi_decerr": test_axi_decerr();
    "axi_slverr": test_axi_slverr();
    "busy_refusals": test_busy_refusals();
    "share_sum": test_share_sum();
    "reset_mid": test_reset_mid();
    "reset_playing": test_reset_playing();
    "abort_mid": test_abort_mid();
    "timebase_load": test_timebase_load();
    "stream_abort": test_stream_abort();
    "mem_rate": test_mem_rate();
    "mem_mixed": test_mem_mixed();
    "tb_requests": test_tb_requests();
    "imem_edges": test_imem_edges();
    "mem_read_ahead": test_mem_read_ahead();
    "share_target": test_share_target();
    "abort_weights": test_abort_weights();
    "reset_burst": test_reset_burst();
    "loop_share": test_loop_share();
    "lite_full_rate": test_lite_full_rate();
    "abort_access": test_abort_access();
    "reset_access": test_reset_access();
    "pd_shadow_rate": test_pd_shadow_rate();
    "pd_commit_idle": test_pd_commit_idle();
    "pd_commit_strobe": test_pd_commit_strobe();
    "pd_mute_rate": test_pd_mute_rate();
    "pd_abort_rate": test_pd_abort_rate();
    default: $fatal(1, "unknown test %s", name);
  endcase
endtask
