module tb;
  import tmg_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned LEAD = LOOKAHEAD_CYCLES * DAC_SAMPLES;
  localparam int unsigned SLACK = RELEASE_SLACK * DAC_SAMPLES;
  localparam int unsigned GATE_ENTRIES = 8;
  localparam int unsigned GROUPS = TQ_DEPTH / GATE_ENTRIES;

  typedef logic [TIME_W-1:0] stamp_t;

  typedef struct {
    stamp_t          time_stamp;
    int unsigned     thread;
    int unsigned     tag;
    bit              late;
    tq_entry_t       entry;
  } model_entry_t;

  logic clk;
  logic rst_n;
  logic abort;
  logic [TIME_W-1:0] timebase;
  logic load;
  logic [TIME_W-1:0] load_value;
  logic insert;
  tq_entry_t entry;
  tq_release_t [TQ_RELEASE-1:0] release_port;

  tmg_tq #(
      .GATE_ENTRIES(GATE_ENTRIES)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .host_seq_abort_i  (abort),
      .lane_tq_timebase_i(timebase),
      .lane_tq_tb_load_i (load),
      .lane_tq_tb_value_i(load_value),
      .lane_tq_insert_i  (insert),
      .lane_tq_entry_i   (entry),
      .tq_frame_release_o(release_port)
  );

  // model of the queue, in release order
  model_entry_t model_queue[$];
  bit released_tags[int unsigned];
  // copies queued of each tag
  int unsigned live_tags[int unsigned];
  int unsigned next_tag;
  int unsigned cycle;
  int unsigned errors;
  int unsigned released_count;
  int unsigned late_count;
  int unsigned late_insert_count;
  int unsigned same_cycle_count;
  int unsigned full_cycles;
  stamp_t last_key_time;
  int unsigned last_key_thread;
  bit have_last_key;
  bit load_pending;
  stamp_t load_pending_value;
  bit loaded_last_cycle;
  stamp_t previous_timebase;
  int unsigned load_count;
  int unsigned load_release_count;
  int unsigned held_back_count;
  int unsigned pulled_in_count;
  int unsigned wrap_release_count;
  int unsigned blocked_count;
  int unsigned abort_release_count;
  bit reset_ending;
  int unsigned empty_due_count;
  int unsigned boundary_count;
  int unsigned refill_count;
  int unsigned reset_full_count;
  int unsigned abort_full_count;
  int unsigned copy_insert_count;
  int unsigned copy_pair_count;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // the timebase steps one word a cycle, or shows the load value in the cycle after the strobe
  always @(posedge clk) begin
    timebase <= load ? load_value : timebase + TIME_W'(DAC_SAMPLES);
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog expired");
  end

  // a is before b when a - b, as a signed 48-bit number, is negative
  function automatic bit earlier(stamp_t a, stamp_t b);
    stamp_t difference = a - b;
    return difference[TIME_W-1];
  endfunction

  function automatic bit key_less(model_entry_t a, model_entry_t b);
    if (a.time_stamp != b.time_stamp) return earlier(a.time_stamp, b.time_stamp);
    return a.thread < b.thread;
  endfunction

  function automatic stamp_t word_of_time(stamp_t t);
    return t & ~(stamp_t'(DAC_SAMPLES) - 1);
  endfunction

  // release cycle R, in which the timebase equals W - 128
  function automatic stamp_t release_cycle(stamp_t t);
    return word_of_time(t) - stamp_t'(LEAD);
  endfunction

  function automatic bit is_due(stamp_t t, stamp_t now);
    return !earlier(now, release_cycle(t));
  endfunction

  // still queued after R + 3
  function automatic bit is_release_late(stamp_t t, stamp_t now);
    return earlier(release_cycle(t) + stamp_t'(SLACK), now);
  endfunction

  task automatic report(string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
    if (errors > 10) $fatal(1, "too many errors");
  endtask

  // expected releases of this cycle, compared with the port
  task automatic check_release();
    stamp_t now = timebase;
    if (model_queue.size() > 0 && loaded_last_cycle) begin
      stamp_t predicted = previous_timebase + stamp_t'(DAC_SAMPLES);
      bit due_now = is_due(model_queue[0].time_stamp, now);
      bit due_predicted = is_due(model_queue[0].time_stamp, predicted);
      if (due_predicted && !due_now) held_back_count++;
      if (due_now && !due_predicted) pulled_in_count++;
    end
    if (model_queue.size() > 1 && !is_due(model_queue[0].time_stamp, now) &&
        is_due(model_queue[1].time_stamp, now)) begin
      blocked_count++;
    end
    for (int unsigned index = 0; index < TQ_RELEASE; index++) begin
      bit expect_valid = model_queue.size() > 0 && is_due(model_queue[0].time_stamp, now);
      if (index > 0 && !release_port[index-1].valid) expect_valid = 1'b0;
      if (release_port[index].valid !== expect_valid) begin
        report($sformatf(
               "port %0d valid %b, expected %b (queue %0d)",
               index,
               release_port[index].valid,
               expect_valid,
               model_queue.size()
               ));
        continue;
      end
      if (expect_valid) begin
        model_entry_t head = model_queue.pop_front();
        bit expect_late = head.late || is_release_late(head.time_stamp, now);
        int unsigned tag = int'(release_port[index].entry.data[31:0]);
        if (release_port[index].entry !== head.entry) begin
          report($sformatf("port %0d released tag %0d, expected tag %0d", index, tag, head.tag));
        end
        if (release_port[index].late !== expect_late) begin
          report($sformatf(
                 "tag %0d late %b, expected %b", head.tag, release_port[index].late, expect_late));
        end
        if (!is_due(release_port[index].entry.time_stamp, now)) begin
          report($sformatf("tag %0d released early", tag));
        end
        if (!live_tags.exists(tag)) begin
          if (released_tags.exists(tag)) report($sformatf("tag %0d released once too often", tag));
          else report($sformatf("tag %0d was never queued", tag));
        end else begin
          live_tags[tag]--;
          if (live_tags[tag] == 0) live_tags.delete(tag);
        end
        released_tags[tag] = 1'b1;
        if (!head.late) begin
          if (have_last_key && (earlier(head.time_stamp, last_key_time) ||
              (head.time_stamp == last_key_time && head.thread < last_key_thread))) begin
            report($sformatf("tag %0d out of order", head.tag));
          end
        end
        if (!have_last_key || !head.late || earlier(last_key_time, head.time_stamp)) begin
          last_key_time   = head.time_stamp;
          last_key_thread = head.thread;
        end
        have_last_key = 1'b1;
        released_count++;
        if (expect_late) late_count++;
        if (loaded_last_cycle) load_release_count++;
        if (earlier(head.time_stamp, 48'd1 << 47) && !earlier(now, 48'd1 << 47)) begin
          wrap_release_count++;
        end
      end
    end
    if (release_port[1].valid && release_port[1].entry === release_port[0].entry) begin
      copy_pair_count++;
    end
  endtask

  task automatic model_insert(model_entry_t item);
    int position = model_queue.size();
    for (int index = 0; index < model_queue.size(); index++) begin
      if (key_less(item, model_queue[index])) begin
        position = index;
        break;
      end
    end
    model_queue.insert(position, item);
    live_tags[item.tag] = live_tags.exists(item.tag) ? live_tags[item.tag] + 1 : 1;
  endtask

  function automatic model_entry_t make_entry(stamp_t time_stamp, int unsigned thread);
    model_entry_t item;
    item.time_stamp = time_stamp;
    item.thread = thread;
    item.tag = next_tag++;
    item.late = !earlier(timebase, release_cycle(time_stamp));
    item.entry.time_stamp = time_stamp;
    item.entry.thread = THREAD_W'(thread);
    item.entry.op = timed_op_e'($urandom_range(7, 0));
    item.entry.frame = FRAME_W'($urandom);
    item.entry.data = {48'($urandom) << 16 ^ 48'($urandom), item.tag};
    return item;
  endfunction

  // the timebase shows value, word-aligned, from the cycle after the next step
  task automatic request_load(stamp_t value);
    load_pending = 1'b1;
    load_pending_value = word_of_time(value);
  endtask

  // one cycle: check the port, then drive this cycle's abort, load and insert
  task automatic step(bit do_abort, bit do_insert, model_entry_t item);
    @(negedge clk);
    check_release();
    if (reset_ending) rst_n = 1'b1;
    reset_ending = 1'b0;
    loaded_last_cycle = load;
    previous_timebase = timebase;
    if (model_queue.size() >= TQ_DEPTH) full_cycles++;
    if (do_abort && release_port[0].valid) abort_release_count++;
    abort  = do_abort;
    insert = 1'b0;
    load = load_pending;
    load_value = load_pending_value;
    load_pending = 1'b0;
    if (load) begin
      load_count++;
      have_last_key = 1'b0;
    end
    if (do_abort) begin
      foreach (model_queue[index]) live_tags.delete(model_queue[index].tag);
      model_queue.delete();
      have_last_key = 1'b0;
    end
    if (do_insert) begin
      if (model_queue.size() >= TQ_DEPTH) $fatal(1, "test bench overfilled the queue");
      if (live_tags.exists(item.tag)) copy_insert_count++;
      item.late = !earlier(timebase, release_cycle(item.time_stamp));
      if (item.late) late_insert_count++;
      if (model_queue.size() > 0 &&
          is_due(model_queue[0].time_stamp, load ? load_value : timebase + stamp_t'(DAC_SAMPLES)))
        same_cycle_count++;
      insert = 1'b1;
      entry  = item.entry;
      if (!do_abort) model_insert(item);
    end
  endtask

  task automatic idle(int unsigned cycles);
    // an empty step passes no entry, and the step reads its entry only for an insert
    /* verilator lint_off UNDRIVEN */
    model_entry_t none;
    /* verilator lint_on UNDRIVEN */
    repeat (cycles) step(1'b0, 1'b0, none);
  endtask

  function automatic bit has_room();
    return model_queue.size() < TQ_DEPTH;
  endfunction

  // random traffic, times in words ahead of the timebase
  task automatic random_traffic(int unsigned cycles, int unsigned insert_percent,
                                int unsigned min_ahead, int unsigned max_ahead,
                                int unsigned threads, int unsigned copy_percent = 0);
    stamp_t shared_times[4];
    foreach (shared_times[index]) begin
      shared_times[index] = timebase + 8 * $urandom_range(max_ahead, min_ahead) +
          stamp_t'($urandom_range(7, 0));
    end
    repeat (cycles) begin
      model_entry_t item;
      bit do_insert = $urandom_range(99, 0) < insert_percent && has_room();
      stamp_t time_stamp;
      if ($urandom_range(3, 0) == 0) begin
        time_stamp = shared_times[$urandom_range(3, 0)];
      end else begin
        time_stamp = timebase + 8 * $urandom_range(max_ahead, min_ahead) +
            stamp_t'($urandom_range(7, 0));
      end
      if ($urandom_range(15, 0) == 0) begin
        shared_times[$urandom_range(3, 0)] = timebase +
            8 * $urandom_range(max_ahead, min_ahead) + stamp_t'($urandom_range(7, 0));
      end
      item = make_entry(time_stamp, $urandom_range(threads - 1, 0));
      if (model_queue.size() > 0 && $urandom_range(99, 0) < copy_percent) begin
        item = model_queue[$urandom_range(model_queue.size() - 1, 0)];
      end
      step(1'b0, do_insert, item);
    end
  endtask

  // n words with eight entries in the first and two in each other, so every entry
  // leaves exactly at R + 3; an extra entry goes to the last word and must be late
  task automatic burst(int unsigned words, bit extra);
    stamp_t base = word_of_time(timebase) + 8 * (stamp_t'(LOOKAHEAD_CYCLES) + 40);
    int unsigned count = 2 * (words + RELEASE_SLACK);
    int unsigned late_before = late_count;
    model_entry_t items[$];
    for (int unsigned index = 0; index < count + extra; index++) begin
      int unsigned word = index < 8 ? 0 : 1 + (index - 8) / 2;
      if (index == count) word = words - 1;
      items.push_back(make_entry(base + 8 * word + stamp_t'($urandom_range(7, 0)),
                                 $urandom_range(7, 0)));
    end
    items.shuffle();
    foreach (items[index]) step(1'b0, 1'b1, items[index]);
    idle(LOOKAHEAD_CYCLES + 40);
    if (model_queue.size() != 0) report("burst left entries queued");
    if (late_count - late_before != 32'(extra)) begin
      report($sformatf(
             "burst of %0d in %0d words: %0d late, expected %0d",
             count + extra,
             words,
             late_count - late_before,
             extra
             ));
    end
  endtask

  // entries whose release cycle is the next cycle, inserted while heads release
  task automatic same_cycle_traffic(int unsigned cycles);
    repeat (cycles) begin
      model_entry_t item;
      stamp_t next_word = word_of_time(timebase) + stamp_t'(LEAD) + 8;
      int unsigned pick = $urandom_range(3, 0);
      stamp_t time_stamp = pick == 0 ? next_word - 8 : next_word + 8 * (stamp_t'(pick) - 1);
      item = make_entry(time_stamp + stamp_t'($urandom_range(7, 0)), $urandom_range(7, 0));
      step(1'b0, has_room() && $urandom_range(1, 0) == 1, item);
    end
  endtask

  task automatic fill_queue();
    stamp_t base = timebase + 8 * 200;
    while (has_room()) begin
      step(1'b0, 1'b1, make_entry(base + stamp_t'($urandom_range(40, 0)), $urandom_range(7, 0)));
    end
    idle(20);
  endtask

  // random traffic near the release cycles, with loads that move the timebase a few words
  // either way, now and then far
  task automatic load_traffic(int unsigned cycles);
    repeat (cycles) begin
      model_entry_t item;
      bit do_insert = $urandom_range(99, 0) < 60 && has_room();
      stamp_t time_stamp = timebase + 8 * $urandom_range(24, 12) + stamp_t'($urandom_range(7, 0));
      item = make_entry(time_stamp, $urandom_range(7, 0));
      if ($urandom_range(7, 0) == 0) begin
        int shift = $urandom_range(3, 0) == 0 ? $urandom_range(60, 0) - 30 :
            $urandom_range(8, 0) - 4;
        request_load(timebase + 8 * (stamp_t'(shift) + 1));
      end
      step(1'b0, do_insert, item);
    end
  endtask

  // two entries a hundred words apart, then a load that puts the first almost half the
  // range ahead and the second past it: the head waits and blocks the second, which leaves
  // only after a load back
  task automatic blocked_head();
    stamp_t first = word_of_time(timebase) + 8 * 100;
    stamp_t second = first + 8 * 100;
    idle(LOOKAHEAD_CYCLES + 40);
    if (model_queue.size() != 0) report("queue not empty before the blocked head");
    step(1'b0, 1'b1, make_entry(first, 0));
    step(1'b0, 1'b1, make_entry(second, 1));
    request_load(release_cycle(first) - (stamp_t'(1) << (TIME_W - 1)) + 8);
    idle(20);
    if (model_queue.size() != 2) report("blocked entries left the queue");
    request_load(release_cycle(first) - 8 * 5);
    idle(LOOKAHEAD_CYCLES + 120);
  endtask

  // entries on both sides of the wrap, several with one key, inserted in random order
  task automatic equal_across_wrap();
    model_entry_t items[$];
    stamp_t times[3] = '{-stamp_t'(8), '0, stamp_t'(8)};
    idle(LOOKAHEAD_CYCLES + 40);
    request_load(-(8 * (stamp_t'(LOOKAHEAD_CYCLES) + stamp_t'(TQ_DEPTH) + 10)));
    idle(2);
    repeat (TQ_DEPTH - 4) begin
      stamp_t time_stamp = times[$urandom_range(2, 0)] + stamp_t'($urandom_range(1, 0) * 5);
      items.push_back(make_entry(time_stamp, $urandom_range(2, 0)));
    end
    items.shuffle();
    foreach (items[index]) step(1'b0, 1'b1, items[index]);
    idle(LOOKAHEAD_CYCLES + 40);
  endtask

  task automatic abort_now();
    model_entry_t item = make_entry(timebase + 8 * 40, 0);
    step(1'b1, $urandom_range(1, 0) == 1, item);
  endtask

  // Two entries of one word, aborted from two cycles before to two cycles after the cycle in
  // which both are on the release port. The output lane returns their credits a cycle later.
  task automatic abort_near_release();
    // an empty step passes no entry, and the step reads its entry only for an insert
    /* verilator lint_off UNDRIVEN */
    model_entry_t none;
    /* verilator lint_on UNDRIVEN */
    for (int unsigned offset = 0; offset <= 4; offset++) begin
      stamp_t word;
      stamp_t abort_at;
      idle(LOOKAHEAD_CYCLES + 40);
      word = word_of_time(timebase) + 8 * (stamp_t'(LOOKAHEAD_CYCLES) + 20);
      abort_at = release_cycle(word) + stamp_t'(8 * offset) - 8 * 2;
      step(1'b0, 1'b1, make_entry(word + stamp_t'($urandom_range(7, 0)), $urandom_range(7, 0)));
      step(1'b0, 1'b1, make_entry(word + stamp_t'($urandom_range(7, 0)), $urandom_range(7, 0)));
      while (timebase + 8 != abort_at) idle(1);
      step(1'b1, 1'b0, none);
      idle(4);
      if (model_queue.size() != 0) report("entries left after the abort");
    end
  endtask

  // heads of the model that leave in a cycle, given the timebase of the cycle after it
  function automatic int unsigned due_heads(stamp_t next_timebase);
    int unsigned count = 0;
    while (count < TQ_RELEASE && count < model_queue.size() &&
           is_due(model_queue[count].time_stamp, next_timebase)) begin
      count++;
    end
    return count;
  endfunction

  task automatic drain();
    idle(LOOKAHEAD_CYCLES + 40);
    if (model_queue.size() != 0) report("queue not empty after the drain");
  endtask

  // Inserts into an empty queue that the queue releases at once, one on time and one late. A
  // step drives its insert in the cycle after the one in which it is called.
  task automatic insert_empty_due();
    for (int unsigned late = 0; late <= 1; late++) begin
      stamp_t drive_at;
      model_entry_t item;
      drain();
      drive_at = timebase + stamp_t'(DAC_SAMPLES);
      item = make_entry(word_of_time(drive_at) + stamp_t'(LEAD) +
                        DAC_SAMPLES * (1 - stamp_t'(late)) + stamp_t'($urandom_range(7, 0)),
                        $urandom_range(7, 0));
      if (model_queue.size() == 0 &&
          is_due(item.time_stamp, drive_at + stamp_t'(DAC_SAMPLES))) begin
        empty_due_count++;
      end
      step(1'b0, 1'b1, item);
      idle(4);
      if (model_queue.size() != 0) report("an entry due at once stayed queued");
    end
  endtask

  // An insert with exactly held entries in the queue and none leaving, so that the next group
  // opens. The new entry sorts to the tail or to the head.
  task automatic insert_at_boundary(int unsigned held, bit to_head);
    stamp_t base;
    model_entry_t item;
    drain();
    base = word_of_time(timebase) +
        DAC_SAMPLES * (stamp_t'(LOOKAHEAD_CYCLES) + stamp_t'(held) + 20);
    repeat (held) begin
      step(1'b0, 1'b1, make_entry(base + DAC_SAMPLES * $urandom_range(12, 2) +
                                  stamp_t'($urandom_range(7, 0)), $urandom_range(7, 0)));
    end
    item = make_entry(to_head ? base + stamp_t'($urandom_range(7, 0)) : base + DAC_SAMPLES * 20,
                      $urandom_range(7, 0));
    if (model_queue.size() == held && due_heads(timebase + 2 * DAC_SAMPLES) == 0 &&
        (to_head ? key_less(item, model_queue[0]) : key_less(model_queue[held-1], item))) begin
      boundary_count++;
    end
    step(1'b0, 1'b1, item);
    drain();
  endtask

  // The heads leave in the cycle in which an insert to the tail lands in the first place of a
  // group: the last entries of group 0 are released, or those of a higher group move down.
  task automatic release_into_first_place(int unsigned group, int unsigned leaving);
    int unsigned held = group * GATE_ENTRIES + leaving;
    stamp_t head;
    model_entry_t item;
    drain();
    head = word_of_time(timebase) +
        DAC_SAMPLES * (stamp_t'(LOOKAHEAD_CYCLES) + stamp_t'(held) + 10);
    for (int unsigned index = 0; index < held; index++) begin
      stamp_t time_stamp = index < leaving ? head + stamp_t'($urandom_range(7, 0)) :
          head + DAC_SAMPLES * $urandom_range(15, 5) + stamp_t'($urandom_range(7, 0));
      step(1'b0, 1'b1, make_entry(time_stamp, $urandom_range(7, 0)));
    end
    while (timebase + 2 * DAC_SAMPLES != release_cycle(head)) idle(1);
    item = make_entry(head + DAC_SAMPLES * 20, $urandom_range(7, 0));
    if (model_queue.size() == held && due_heads(timebase + 2 * DAC_SAMPLES) == leaving &&
        key_less(model_queue[held-1], item)) begin
      refill_count++;
    end
    step(1'b0, 1'b1, item);
    drain();
  endtask

  // Entries in every group, four of them due in the head word and the next, up to the cycle in
  // which the first pair is released.
  task automatic fill_to_release(input int unsigned held, output stamp_t head, output bit released);
    drain();
    head = word_of_time(timebase) +
        DAC_SAMPLES * (stamp_t'(LOOKAHEAD_CYCLES) + stamp_t'(held) + 10);
    for (int unsigned index = 0; index < held; index++) begin
      stamp_t time_stamp = index < 4 ? head + DAC_SAMPLES * (stamp_t'(index) / 2) :
          head + DAC_SAMPLES * $urandom_range(30, 10);
      step(1'b0, 1'b1, make_entry(time_stamp + stamp_t'($urandom_range(7, 0)),
                                  $urandom_range(7, 0)));
    end
    while (timebase != release_cycle(head)) idle(1);
    released = model_queue.size() == held - TQ_RELEASE;
  endtask

  // Entries in every group and a pair on the release port when rst_n falls between two edges.
  // The insert in the first cycle after the reset is due at once.
  task automatic reset_full_queue();
    // the reset drops the head that the fill returns
    /* verilator lint_off UNUSEDSIGNAL */
    stamp_t head;
    /* verilator lint_on UNUSEDSIGNAL */
    bit released;
    model_entry_t item;
    fill_to_release(TQ_DEPTH - 4, head, released);
    if (released) reset_full_count++;
    #2 rst_n = 1'b0;
    foreach (model_queue[index]) live_tags.delete(model_queue[index].tag);
    model_queue.delete();
    have_last_key = 1'b0;
    idle(3);
    reset_ending = 1'b1;
    item = make_entry(word_of_time(timebase) + stamp_t'(LEAD) + 2 * DAC_SAMPLES +
                      stamp_t'($urandom_range(7, 0)),
                      $urandom_range(7, 0));
    step(1'b0, 1'b1, item);
    random_traffic(200, 70, 0, 30, 8);
    drain();
  endtask

  // An abort with entries in every group and a pair on the release port, an insert in the
  // abort cycle, which is dropped, and one in the next cycle
  task automatic abort_full_queue();
    stamp_t head;
    bit released;
    fill_to_release(TQ_DEPTH - 2, head, released);
    if (released) abort_full_count++;
    step(1'b1, 1'b1, make_entry(head, 0));
    step(1'b0, 1'b1, make_entry(word_of_time(timebase) + stamp_t'(LEAD) + 2 * DAC_SAMPLES, 1));
    random_traffic(200, 70, 0, 30, 8);
    drain();
  endtask

  // Identical entries, with one time, thread and payload. A copy goes into a queue that holds
  // copies of it once the entry ahead of them has left, copies follow an entry into an empty
  // queue, and an entry with the same key and its own payload goes between two copies.
  task automatic identical_entries();
    stamp_t head;
    model_entry_t item;
    model_entry_t other;

    // copies queued behind another entry, and one more after that entry has left
    drain();
    head = word_of_time(timebase) + DAC_SAMPLES * (stamp_t'(LOOKAHEAD_CYCLES) + 10);
    step(1'b0, 1'b1, make_entry(head, 0));
    item = make_entry(head + DAC_SAMPLES * 12 + 3, 1);
    repeat (3) step(1'b0, 1'b1, item);
    while (model_queue.size() == 4) idle(1);
    repeat (2) step(1'b0, 1'b1, item);
    drain();

    // copies of the first entry of an empty queue, leaving in pairs and alone, and a late copy
    // inserted while they leave
    head = word_of_time(timebase) + DAC_SAMPLES * (stamp_t'(LOOKAHEAD_CYCLES) + 10);
    item = make_entry(head + 5, 2);
    repeat (5) step(1'b0, 1'b1, item);
    while (model_queue.size() == 5) idle(1);
    step(1'b0, 1'b1, item);
    drain();

    // the key of a queued entry with another payload, between two copies of that entry, and
    // then between a pair of copies and a third
    for (int unsigned ahead = 1; ahead <= 2; ahead++) begin
      head = word_of_time(timebase) + DAC_SAMPLES * (stamp_t'(LOOKAHEAD_CYCLES) + 10);
      item = make_entry(head + 1, 3);
      other = make_entry(head + 1, 3);
      repeat (ahead) step(1'b0, 1'b1, item);
      step(1'b0, 1'b1, other);
      step(1'b0, 1'b1, item);
      drain();
    end
  endtask

  task automatic reset_dut();
    rst_n  = 1'b0;
    abort  = 1'b0;
    insert = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin
    int unsigned seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    timebase = TIME_W'(64'($urandom_range(1 << 20, 0)) << WORD_SHIFT);
    load = 1'b0;
    load_value = '0;
    load_pending = 1'b0;
    cycle = 0;
    next_tag = 1;
    entry = '0;
    reset_ending = 1'b0;
    reset_dut();

    // mixed traffic
    random_traffic(4000, 60, 0, 60, 8);
    idle(40);
    random_traffic(3000, 80, 14, 24, 3);
    idle(40);

    // full queue
    fill_queue();
    random_traffic(400, 70, 14, 30, 8);
    idle(220);

    // bursts at the limit and one past it
    for (int unsigned words = 1; words <= 4; words++) begin
      burst(words, 1'b0);
      burst(words, 1'b1);
    end

    // insert in the cycle before release
    same_cycle_traffic(3000);
    idle(40);

    // abort in mid-traffic
    repeat (20) begin
      random_traffic($urandom_range(200, 20), 70, 0, 40, 8);
      abort_now();
    end
    abort_near_release();
    random_traffic(500, 50, 10, 40, 8);
    idle(100);

    // loads near release cycles, forwards and backwards
    load_traffic(4000);
    idle(60);
    blocked_head();

    // the wrap of the timebase
    request_load(-stamp_t'(8 * 150));
    idle(2);
    random_traffic(400, 60, 0, 40, 8);
    request_load(-stamp_t'(8 * 100));
    idle(2);
    load_traffic(400);
    idle(60);
    equal_across_wrap();

    // edges of the entry groups' clock gates
    insert_empty_due();
    for (int unsigned held = GATE_ENTRIES; held < TQ_DEPTH; held += GATE_ENTRIES) begin
      insert_at_boundary(held, 1'b0);
      insert_at_boundary(held, 1'b1);
    end
    for (int unsigned group = 0; group < GROUPS; group++) begin
      release_into_first_place(group, 1);
      release_into_first_place(group, 2);
    end
    reset_full_queue();
    abort_full_queue();

    // identical entries
    identical_entries();
    random_traffic(3000, 70, 0, 30, 3, 30);
    drain();

    if (model_queue.size() != 0) report("entries left in the model");
    if (live_tags.num() != 0) report("entries never released");
    if (late_insert_count == 0 || late_count == 0 || full_cycles == 0 || same_cycle_count == 0 ||
        load_release_count == 0 || held_back_count == 0 || pulled_in_count == 0 ||
        wrap_release_count == 0 || blocked_count == 0 || abort_release_count == 0 ||
        copy_insert_count == 0 || copy_pair_count == 0)
      report("a scenario was not reached");
    if (empty_due_count != 2 || boundary_count != 2 * (GROUPS - 1) ||
        refill_count != 2 * GROUPS || reset_full_count != 1 || abort_full_count != 1) begin
      report($sformatf(
             "gate edges reached: empty %0d, boundaries %0d, refills %0d, reset %0d, abort %0d",
             empty_due_count,
             boundary_count,
             refill_count,
             reset_full_count,
             abort_full_count
             ));
    end
    $display("released %0d, late %0d, late inserts %0d, full cycles %0d, busy inserts %0d",
             released_count, late_count, late_insert_count, full_cycles, same_cycle_count);
    $display("loads %0d, releases in a load cycle %0d, heads held back %0d, pulled in %0d",
             load_count, load_release_count, held_back_count, pulled_in_count);
    $display("releases past the wrap %0d, cycles with a blocked head %0d", wrap_release_count,
             blocked_count);
    $display("aborts with an entry on the release port %0d", abort_release_count);
    $display("inserts beside a copy %0d, pairs of copies released %0d", copy_insert_count,
             copy_pair_count);
    $display("gate edges: empty %0d, boundaries %0d, refills %0d, reset %0d, abort %0d",
             empty_due_count, boundary_count, refill_count, reset_full_count, abort_full_count);
    if (errors == 0) $display("PASS");
    $finish;
  end

endmodule
