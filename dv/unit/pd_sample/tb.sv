module tb;
  import tmg_pkg::*;

  localparam int LATENCY = 2;
  localparam int unsigned MAX_REPORTS = 40;
  localparam int unsigned MAX_SEEDS = 64;
  localparam int unsigned CASES = 16;
  localparam int unsigned VARIANTS = 2;

  typedef logic [PD_TAPS-1:0][SAMPLE_W-1:0] own_t;
  typedef logic [PD_SOURCES-1:0][PD_SOURCE_TAPS-1:0][SAMPLE_W-1:0] source_t;
  typedef logic [PD_TAPS-1:0][PD_COEF_W-1:0] tap_t;
  typedef logic [PD_SOURCES-1:0][PD_SOURCE_TAPS-1:0][PD_COEF_W-1:0] source_tap_t;

  typedef struct {
    int seed;
    int number;
    int case_number;
    logic [SAMPLE_W-1:0] value;
    logic clip;
  } expect_t;

  logic clk;
  own_t own;
  source_t source;
  tap_t tap;
  source_tap_t source_tap;
  logic [VARIANTS-1:0][SAMPLE_W-1:0] value;
  logic [VARIANTS-1:0] clip;

  // both variants take the same operands and must give the same samples
  for (genvar last = 0; last < VARIANTS; last++) begin : g_variant
    tmg_pd_sample #(
        .LAST(last == 1)
    ) u_sample (
        .clk                   (clk),
        .pd_sample_own_i       (own),
        .pd_sample_source_i    (source),
        .pd_sample_tap_i       (tap),
        .pd_sample_source_tap_i(source_tap),
        .pd_sample_value_o     (value[last]),
        .pd_sample_clip_o      (clip[last])
    );
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  int unsigned errors;
  int unsigned checked;
  int unsigned case_vectors[CASES];
  int unsigned case_errors[CASES];
  int seed_number[MAX_SEEDS];
  int unsigned seed_vectors[MAX_SEEDS];
  int unsigned seed_count;
  expect_t pending[$];

  task automatic compare(input expect_t want);
    for (int last = 0; last < VARIANTS; last++) begin
      checked++;
      if (value[last] !== want.value || clip[last] !== want.clip) begin
        errors++;
        case_errors[want.case_number]++;
        if (errors <= MAX_REPORTS) begin
          $display("line %0d (seed %0d, case %0d) LAST %0d: value %0d clip %b, expected value %0d clip %b",
                   want.number, want.seed, want.case_number, last, $signed(value[last]),
                   clip[last], $signed(want.value), want.clip);
        end
      end
    end
  endtask

  string folder;
  int vectors;

  initial begin
    int fields;
    int seed;
    int case_number;
    int clip_value;
    int number;
    int cycle;
    own_t own_next;
    source_t source_next;
    tap_t tap_next;
    source_tap_t source_tap_next;
    logic [SAMPLE_W-1:0] value_next;
    expect_t want;
    bit done;

    if (!$value$plusargs("vectors=%s", folder)) $fatal(1, "no +vectors=<folder> given");
    vectors = $fopen({folder, "/vectors.txt"}, "r");
    if (vectors == 0) $fatal(1, "cannot open %s/vectors.txt", folder);

    errors = 0;
    checked = 0;
    seed_count = 0;
    number = 0;
    cycle = 0;
    done = 1'b0;
    own = '0;
    source = '0;
    tap = '0;
    source_tap = '0;
    for (int i = 0; i < CASES; i++) begin
      case_vectors[i] = 0;
      case_errors[i]  = 0;
    end

    // one vector a cycle, back to back, each compared LATENCY cycles later.
    // the registers start from random values, so nothing is compared before
    while (!done || cycle < number + LATENCY) begin
      @(negedge clk);
      if (!done) begin
        fields = $fscanf(vectors, "%d %d %h %h %h %h %h %d", seed, case_number, own_next,
                         source_next, tap_next, source_tap_next, value_next, clip_value);
        if (fields <= 0) done = 1'b1;
        else if (fields != 8) $fatal(1, "vector line %0d unparsed", number + 1);
      end

      if (!done) begin
        if (case_number < 0 || case_number >= CASES) $fatal(1, "case %0d out of range", case_number);
        if (seed_count == 0 || seed_number[seed_count-1] != seed) begin
          if (seed_count == MAX_SEEDS) $fatal(1, "more than %0d seeds", MAX_SEEDS);
          seed_number[seed_count]  = seed;
          seed_vectors[seed_count] = 0;
          seed_count++;
        end
        want.seed = seed;
        want.number = number + 1;
        want.case_number = case_number;
        want.value = value_next;
        want.clip = clip_value[0];
        pending.push_back(want);
        seed_vectors[seed_count-1]++;
        case_vectors[case_number]++;
        number++;
        own = own_next;
        source = source_next;
        tap = tap_next;
        source_tap = source_tap_next;
      end else begin
        // the drain changes the inputs too, so the last outputs must not follow them
        own = ~own;
        source = ~source;
        tap = ~tap;
        source_tap = ~source_tap;
      end

      #1;
      if (cycle >= LATENCY && cycle - LATENCY < number) begin
        want = pending[cycle-LATENCY];
        compare(want);
      end
      cycle++;
    end

    if (number == 0) $fatal(1, "no vectors in %s", folder);
    for (int i = 0; i < seed_count; i++) begin
      $display("seed %0d: %0d vectors", seed_number[i], seed_vectors[i]);
    end
    for (int i = 0; i < CASES; i++) begin
      if (case_vectors[i] != 0) begin
        $display("case %0d: %0d vectors, %0d mismatches", i, case_vectors[i], case_errors[i]);
      end
    end
    $display("%0d samples compared on %0d variants, %0d mismatches", checked, VARIANTS, errors);
    if (checked != VARIANTS * number) $fatal(1, "%0d of %0d vectors compared", checked / VARIANTS, number);
    if (errors != 0) $fatal(1, "%0d mismatches", errors);
    $display("PASS");
    $finish;
  end

endmodule
