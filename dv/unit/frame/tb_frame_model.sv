package tb_frame_model_pkg;
  import tmg_pkg::*;

  localparam int unsigned MAX_CHANNELS = TONES;
  localparam int unsigned MAX_CHANGES = 2;
  // a readout tone's changes of a word, one for each ADC sample and one for the phase after the
  // word, sent in three channel words
  localparam int unsigned CLASSES = ADC_SAMPLES + 1;
  localparam int unsigned TONE_WORDS = (CLASSES + 1) / 2;

  typedef struct packed {
    logic [TIME_W-1:0]    time_stamp;
    logic [THREAD_W-1:0]  thread;
    logic [3:0]           op;
    logic [FRAME_W-1:0]   frame;
    logic [TQ_DATA_W-1:0] data;
    logic                 force_late;
  } stim_t;

  typedef struct packed {
    logic [FRAME_W-1:0] frame;
    logic [TIME_W-1:0]  start;
    logic [TIME_W-1:0]  stop;
  } pulse_t;

  typedef struct packed {
    logic [TIME_W-1:0]    word;
    logic [ENV_ROW_W-1:0] env_row;
  } prefetch_exp_t;

  typedef struct packed {
    logic [THREAD_W-1:0] thread;
    logic [TONES-1:0]    tones;
    logic [TIME_W-1:0]   start;
    logic [TIME_W-1:0]   stop;
  } window_t;

  typedef struct packed {
    logic [CLASSES-1:0]              valid;
    logic                            start;
    logic [CLASSES-1:0][PHASE_W-1:0] phase;
    logic [CLASSES-1:0][FREQ_W-1:0]  freq;
  } tone_changes_t;

  // a is before b by the signed difference
  function automatic bit earlier(logic [TIME_W-1:0] a, logic [TIME_W-1:0] b);
    logic [TIME_W-1:0] difference;
    difference = a - b;
    return difference[TIME_W-1];
  endfunction

  function automatic bit between(logic [TIME_W-1:0] low, logic [TIME_W-1:0] s,
                                 logic [TIME_W-1:0] high);
    return !earlier(s, low) && !earlier(high, s);
  endfunction

  // reference behaviour of one output lane's frames and slots
  class frame_model;
    logic [FREQ_W-1:0] freq[FRAMES];
    logic [PHASE_W-1:0] phase[FRAMES];
    logic [TIME_W-1:0] tref[FRAMES];
    bit readout;
    int channels;
    pulse_t pulses[MAX_CHANNELS][$];
    window_t windows[$];
    acq_window_t notices[longint unsigned];
    ro_drop_t drops[$];
    int drop_cycle[$];
    int now;
    bit collision_words[longint unsigned];
    slot_word_t words[longint unsigned];
    tone_changes_t tone_words[longint unsigned];
    // state of each tone before the operations of the latest word in which it had one on time
    bit base_valid[TONES];
    logic [TIME_W-1:0] base_word[TONES];
    logic [FREQ_W-1:0] base_freq[TONES];
    logic [PHASE_W-1:0] base_phase[TONES];
    logic [TIME_W-1:0] base_tref[TONES];
    prefetch_exp_t prefetch[MAX_CHANNELS][$];
    int collisions;
    int accepted;
    int retunes;
    int cuts;

    function new(bit readout_mode);
      readout  = readout_mode;
      channels = readout_mode ? TONES : SLOTS;
      for (int f = 0; f < FRAMES; f++) begin
        freq[f]  = '0;
        phase[f] = '0;
        tref[f]  = '0;
      end
      for (int k = 0; k < TONES; k++) base_valid[k] = 1'b0;
      collisions = 0;
      accepted = 0;
      retunes = 0;
      cuts = 0;
      now = 0;
    endfunction

    function automatic void push_drop(ro_drop_t drop);
      drops.push_back(drop);
      drop_cycle.push_back(now);
    endfunction

    // a drop seen at the output, in any order
    function automatic bit take_drop(ro_drop_t drop);
      foreach (drops[i]) begin
        if (drops[i] === drop) begin
          drops.delete(i);
          drop_cycle.delete(i);
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // Timebase load with T the old count in the load cycle. Every word from T + 72 on is cut,
    // and the words before it have been checked, so every command and pulse is forgotten. A
    // window that ends from T + 72 on is dropped.
    // Returns 1 when the load cuts something: a pulse or window that reaches the cut word, or
    // a collision that would have been raised from it on.
    function automatic bit load(logic [TIME_W-1:0] old_count);
      logic [TIME_W-1:0] cut_word;
      bit cut;
      cut = 1'b0;
      cut_word = old_count + (TIME_W'(LANE_CMD_LEAD) + 1) * TIME_W'(DAC_SAMPLES);
      foreach (collision_words[word_index]) begin
        if (!earlier(TIME_W'(word_index) << WORD_SHIFT, cut_word)) cut = 1'b1;
      end
      foreach (windows[i]) begin
        if (!earlier(windows[i].stop, cut_word)) begin
          ro_drop_t drop;
          drop.valid  = 1'b1;
          drop.thread = windows[i].thread;
          drop.tones  = windows[i].tones;
          // counted with the entries released before the load, for the time bound
          drops.push_back(drop);
          drop_cycle.push_back(now - 1);
          cuts++;
          cut = 1'b1;
        end
      end
      for (int c = 0; c < MAX_CHANNELS; c++) begin
        foreach (pulses[c][i]) begin
          if (!earlier(pulses[c][i].stop, cut_word)) cut = 1'b1;
        end
        cuts += pulses[c].size() > 0 && !earlier(pulses[c][$].stop, cut_word);
        pulses[c].delete();
        prefetch[c].delete();
      end
      windows.delete();
      notices.delete();
      words.delete();
      tone_words.delete();
      collision_words.delete();
      for (int k = 0; k < TONES; k++) base_valid[k] = 1'b0;
      return cut;
    endfunction

    function automatic logic [PHASE_W-1:0] phi_of(logic [FREQ_W-1:0] f, logic [PHASE_W-1:0] p,
                                                  logic [TIME_W-1:0] t_ref, logic [TIME_W-1:0] s);
      logic [TIME_W-1:0] delta;
      logic [FREQ_W+TIME_W-1:0] product;
      delta   = s - t_ref;
      product = (FREQ_W + TIME_W)'(f) * (FREQ_W + TIME_W)'(delta);
      return p + product[PHASE_W-1:0];
    endfunction

    function automatic logic [PHASE_W-1:0] phi(int f, logic [TIME_W-1:0] s);
      return phi_of(freq[f], phase[f], tref[f], s);
    endfunction

    // A change of a readout tone at sample offset o reaches the ADC samples at 2j >= o, so the
    // last change of a class is the one sent. A window start takes class 0 unless an operation
    // at the word's first sample holds it.
    function automatic void add_tone_change(logic [TIME_W-1:0] word, int tone, int class_index,
                                            bit start, logic [PHASE_W-1:0] p, logic [FREQ_W-1:0] f);
      tone_changes_t w;
      w = tone_words.exists(key(word, tone)) ? tone_words[key(word, tone)] : '0;
      if (start && w.valid[0] && !w.start) return;
      w.valid[class_index] = 1'b1;
      w.phase[class_index] = p;
      w.freq[class_index]  = f;
      if (class_index == 0) w.start = start;
      tone_words[key(word, tone)] = w;
    endfunction

    function automatic longint unsigned key(logic [TIME_W-1:0] word, int slot);
      return (longint'(word) >> WORD_SHIFT) * MAX_CHANNELS + 64'(slot);
    endfunction

    function automatic int changes_in(logic [TIME_W-1:0] word, int slot);
      slot_word_t w;
      if (!words.exists(key(word, slot))) return 0;
      w = words[key(word, slot)];
      return int'(w.change[0].valid) + int'(w.change[1].valid);
    endfunction

    function automatic void add_change(logic [TIME_W-1:0] word, int slot, slot_change_t change);
      slot_word_t w;
      int n;
      n = changes_in(word, slot);
      w = words.exists(key(word, slot)) ? words[key(word, slot)] : '0;
      w.change[n] = change;
      words[key(word, slot)] = w;
    endfunction

    // sequencer abort: frames, slots, windows and commands restart
    function automatic void abort();
      for (int f = 0; f < FRAMES; f++) begin
        freq[f]  = '0;
        phase[f] = '0;
        tref[f]  = '0;
      end
      for (int c = 0; c < MAX_CHANNELS; c++) begin
        pulses[c].delete();
        prefetch[c].delete();
      end
      windows.delete();
      notices.delete();
      words.delete();
      tone_words.delete();
      drops.delete();
      drop_cycle.delete();
      collision_words.delete();
      for (int k = 0; k < TONES; k++) base_valid[k] = 1'b0;
    endfunction

    // reset: the unit keeps no state that an abort leaves
    function automatic void reset();
      abort();
    endfunction

    // frame of the pulse playing at sample s, or -1
    function automatic int playing(int slot, logic [TIME_W-1:0] s);
      if (readout) begin
        foreach (windows[i]) begin
          if (windows[i].tones[slot] && between(windows[i].start, s, windows[i].stop)) begin
            return slot;
          end
        end
        return -1;
      end
      foreach (pulses[slot][i]) begin
        if (between(pulses[slot][i].start, s, pulses[slot][i].stop)) begin
          return int'(pulses[slot][i].frame);
        end
      end
      return -1;
    endfunction

    // one released entry; returns 1 on a collision
    function automatic bit apply(stim_t e, bit late);
      logic [TIME_W-1:0] t;
      logic [TIME_W-1:0] word;
      tq_frame_t value;
      tq_play_t play;
      int f;
      bit collision;
      bit frame_op;

      t = e.time_stamp;
      word = word_of(t);
      value = tq_frame_t'(e.data);
      play = tq_play_t'(e.data[$bits(tq_play_t)-1:0]);
      f = int'(e.frame);
      collision = 1'b0;
      frame_op = e.op inside {TOP_FRAME, TOP_FREQ, TOP_PHASE, TOP_VZ};

      // the state before a tone's first operation of a word on time
      if (readout && frame_op && !late && !(base_valid[f] && base_word[f] == word)) begin
        base_valid[f] = 1'b1;
        base_word[f]  = word;
        base_freq[f]  = freq[f];
        base_phase[f] = phase[f];
        base_tref[f]  = tref[f];
      end

      case (e.op)
        TOP_FRAME: begin
          freq[f]  = value.freq;
          phase[f] = value.phase;
          tref[f]  = t;
        end
        TOP_FREQ: begin
          phase[f] = phi(f, t);
          tref[f]  = t;
          freq[f]  = value.freq;
        end
        TOP_PHASE: begin
          phase[f] = value.phase;
          tref[f]  = t;
        end
        TOP_VZ: begin
          phase[f] = phase[f] + value.phase;
        end
        default: ;
      endcase

      // every operation on time reaches its tone's word, which shows it when a window covers it
      if (readout && frame_op && !late) begin
        add_tone_change(word, f, (int'(t[OFFSET_W-1:0]) + 1) / 2, 1'b0, phi(f, word), freq[f]);
        retunes++;
      end

      if (!readout && frame_op && !late) begin
        for (int s = 0; s < channels; s++) begin
          if (playing(s, t) == f) begin
            if (changes_in(word, s) == MAX_CHANGES) begin
              collision = 1'b1;
            end else begin
              slot_change_t c;
              c = '0;
              c.valid = 1'b1;
              c.offset = t[OFFSET_W-1:0];
              c.phase = phi(f, word);
              c.freq = freq[f];
              add_change(word, s, c);
              retunes++;
            end
          end
        end
      end

      if (readout && e.op == TOP_ACQUIRE) begin
        tq_acq_t  acq;
        ro_drop_t drop;
        acq = tq_acq_t'(e.data[$bits(tq_acq_t)-1:0]);
        drop.valid = 1'b1;
        drop.thread = e.thread;
        drop.tones = acq.tones;
        if (late) begin
          push_drop(drop);
        end else if (windows.size() > 0 && !earlier(windows[$].stop, word)) begin
          push_drop(drop);
          collision = 1'b1;
        end else begin
          window_t w;
          acq_window_t notice;
          w.thread = e.thread;
          w.tones  = acq.tones;
          w.start  = word;
          w.stop   = word + (TIME_W'(acq.length) << WORD_SHIFT) - 1;
          windows.push_back(w);
          // each tone starts from its state before the operations of the first word
          for (int k = 0; k < TONES; k++) begin
            if (acq.tones[k]) begin
              if (base_valid[k] && base_word[k] == word) begin
                add_tone_change(word, k, 0, 1'b1, phi_of(
                                base_freq[k], base_phase[k], base_tref[k], word), base_freq[k]);
              end else begin
                add_tone_change(word, k, 0, 1'b1, phi(k, word), freq[k]);
              end
            end
          end
          notice.valid = 1'b1;
          notice.thread = e.thread;
          notice.tones = acq.tones;
          notice.no_wake = acq.no_wake;
          notice.weight_row = acq.weight_row;
          notice.length = acq.length;
          notice.start_word = word;
          notices[longint'(word)>>WORD_SHIFT] = notice;
          accepted++;
        end
      end

      if (!readout && e.op == TOP_PLAY && !late) begin
        int chosen;
        chosen = -1;
        for (int s = SLOTS - 1; s >= 0; s--) begin
          if (playing(s, t) < 0) chosen = s;
        end
        if (chosen < 0) begin
          collision = 1'b1;
        end else if (pulses[chosen].size() > 0 &&
                     t - pulses[chosen][$].start < TIME_W'(SLOT_SPACING)) begin
          collision = 1'b1;
        end else if (changes_in(word, chosen) == MAX_CHANGES) begin
          collision = 1'b1;
        end else begin
          slot_change_t c;
          pulse_t p;
          prefetch_exp_t pf;
          c = '0;
          c.valid = 1'b1;
          c.start = 1'b1;
          c.offset = t[OFFSET_W-1:0];
          c.phase = phi(f, word);
          c.freq = freq[f];
          c.amp = play.amp;
          c.env_row = play.env_row;
          c.interp_m1 = play.interp_m1;
          c.length = play.length;
          add_change(word, chosen, c);
          p.frame = e.frame;
          p.start = t;
          p.stop  = t + TIME_W'(play.length) - 1;
          pulses[chosen].push_back(p);
          pf.word = word;
          pf.env_row = play.env_row;
          prefetch[chosen].push_back(pf);
          accepted++;
        end
      end
      if (collision) begin
        collisions++;
        collision_words[longint'(word)>>WORD_SHIFT] = 1'b1;
      end
      return collision;
    endfunction

    // expected channel word m of a readout tone for one word
    function automatic slot_word_t expect_tone_word(logic [TIME_W-1:0] word, int tone, int m);
      slot_word_t w;
      tone_changes_t c;
      w = '0;
      w.active = playing(tone, word) == tone;
      if (!w.active) return w;
      c = tone_words.exists(key(word, tone)) ? tone_words[key(word, tone)] : '0;
      for (int p = 0; p < 2; p++) begin
        int class_index;
        class_index = 2 * m + p;
        if (class_index < CLASSES && c.valid[class_index]) begin
          w.change[p].valid  = 1'b1;
          w.change[p].start  = class_index == 0 && c.start;
          w.change[p].offset = (class_index == CLASSES - 1) ? '1 : OFFSET_W'(2 * class_index);
          w.change[p].phase  = c.phase[class_index];
          w.change[p].freq   = c.freq[class_index];
        end
      end
      return w;
    endfunction

    // expected command of one slot for one word
    function automatic slot_word_t expect_word(logic [TIME_W-1:0] word, int slot);
      slot_word_t w;
      w = words.exists(key(word, slot)) ? words[key(word, slot)] : '0;
      w.active = 1'b0;
      foreach (pulses[slot][i]) begin
        if (!earlier(word + 7, pulses[slot][i].start) && !earlier(pulses[slot][i].stop, word)) begin
          w.active = 1'b1;
        end
      end
      return w;
    endfunction
    function automatic acq_window_t expect_notice(logic [TIME_W-1:0] word);
      if (notices.exists(longint'(word) >> WORD_SHIFT)) begin
        return notices[longint'(word)>>WORD_SHIFT];
      end
      return '0;
    endfunction
    function automatic bit expect_collision(logic [TIME_W-1:0] word);
      return collision_words.exists(longint'(word) >> WORD_SHIFT);
    endfunction
  endclass

endpackage
