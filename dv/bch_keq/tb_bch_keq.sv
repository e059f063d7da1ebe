// Key-equation unit test: error patterns and syndrome sets against a textbook Berlekamp-Massey
module tb_bch_keq;
  import hv_bch_pkg::*;

  localparam int ORDER = 65535;
  localparam int POLYNOMIAL = 'h1002d;
  localparam int MAX_ERRORS = 12;
  localparam int LOCATOR_LATENCY = 24;
  localparam int OTHER_POSITIONS = 8;
  localparam longint TIMEOUT = 200000;

  typedef enum int {
    ZERO,
    ERRORS,
    SUBCODE,
    LATE,
    RANDOM
  } kind_e;

  typedef struct {
    kind_e kind;
    int errors;
    int position[MAX_ERRORS];
    int length;
    int lfsr_length;
    int gap;
    gf_t lfsr[SYNDROMES+1];
    syndrome_record_t record;
  } case_t;

  logic clk;
  logic rst_n;
  logic busy;

  hv_bch_syndrome_if syndromes ();
  hv_bch_locator_if locators ();

  hv_bch_keq dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .syndromes(syndromes),
      .locators (locators),
      .busy     (busy)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Field by logarithm tables, apart from the design's arithmetic
  int exp_table[  ORDER];
  int log_table[ORDER+1];

  function automatic void build_tables();
    int value;
    value = 1;
    for (int i = 0; i < ORDER; i++) begin
      exp_table[i] = value;
      log_table[value] = i;
      value = value << 1;
      if (value[FIELD_W] != 1'b0) value = value ^ POLYNOMIAL;
    end
  endfunction

  function automatic gf_t power(longint exponent);
    longint reduced;
    reduced = exponent % longint'(ORDER);
    if (reduced < 0) reduced += longint'(ORDER);
    return gf_t'(exp_table[reduced[FIELD_W-1:0]]);
  endfunction

  function automatic gf_t multiply(gf_t a, gf_t b);
    if (a == '0 || b == '0) return '0;
    return power(longint'(log_table[a]) + longint'(log_table[b]));
  endfunction

  function automatic gf_t inverse(gf_t a);
    return power(-longint'(log_table[a]));
  endfunction

  // Textbook Berlekamp-Massey with inverses over S1 .. S16; returns L and the connection polynomial
  function automatic int massey(input gf_t series[SYNDROMES+1],
                                output gf_t connection[SYNDROMES+1]);
    gf_t current[2*SYNDROMES+2];
    gf_t previous[2*SYNDROMES+2];
    gf_t saved[2*SYNDROMES+2];
    gf_t discrepancy;
    gf_t last;
    gf_t factor;
    int degree;
    int shift;
    current = '{default: '0};
    previous = '{default: '0};
    current[0] = gf_t'(1);
    previous[0] = gf_t'(1);
    degree = 0;
    shift = 1;
    last = gf_t'(1);
    for (int step = 0; step < SYNDROMES; step++) begin
      discrepancy = series[step+1];
      for (int i = 1; i <= degree; i++) begin
        discrepancy ^= multiply(current[i], series[step+1-i]);
      end
      if (discrepancy == '0) begin
        shift++;
      end else begin
        saved  = current;
        factor = multiply(discrepancy, inverse(last));
        for (int i = 0; i + shift < 2 * SYNDROMES + 2; i++) begin
          current[i+shift] ^= multiply(factor, previous[i]);
        end
        if (2 * degree <= step) begin
          degree = step + 1 - degree;
          previous = saved;
          last = discrepancy;
          shift = 1;
        end else begin
          shift++;
        end
      end
    end
    for (int i = 0; i <= SYNDROMES; i++) connection[i] = current[i];
    return degree;
  endfunction

  // Syndromes S1 .. S16 from the error positions, or random odd ones with their squares
  function automatic void finish_case(ref case_t item, input gf_t [SYNDROMES:1] series);
    gf_t full[SYNDROMES+1];
    full[0] = '0;
    for (int m = 1; m <= SYNDROMES; m++) full[m] = series[m];
    for (int i = 0; i < ODD_SYNDROMES; i++) item.record.syndrome[i] = series[2*i+1];
    for (int j = 1; j <= CORRECTABLE; j++) begin
      item.record.offset[j-1] = power(-longint'(j) * (longint'(item.length) - 1));
    end
    item.lfsr_length = massey(full, item.lfsr);
  endfunction

  function automatic case_t new_case(kind_e kind, int errors);
    case_t item;
    gf_t [SYNDROMES:1] series;
    bit unique_position;
    int first;
    item.kind = kind;
    item.errors = errors;
    item.record.info_words = INFO_WORDS_W'($urandom_range(MAX_INFO_WORDS, 1));
    item.record.framing = 1'($urandom_range(1));
    item.length = int'(WORD_W) * (int'(item.record.info_words) + 1);
    series = '0;
    unique case (kind)
      ZERO: ;
      SUBCODE: series[15] = gf_t'($urandom_range(ORDER, 1));
      // S1 .. S_(2k-1) zero and S_(2k+1) not, so that L = 2k + 1 > t
      LATE: begin
        first = 2 * $urandom_range(CORRECTABLE - 1, CORRECTABLE / 2) + 1;
        for (int m = 1; m <= SYNDROMES; m++) begin
          if (m % 2 == 0) series[m] = multiply(series[m/2], series[m/2]);
          else if (m == first) series[m] = gf_t'($urandom_range(ORDER, 1));
          else if (m > first) series[m] = gf_t'($urandom);
        end
      end
      RANDOM: begin
        for (int m = 1; m <= SYNDROMES; m++) begin
          series[m] = m % 2 == 1 ? gf_t'($urandom) : multiply(series[m/2], series[m/2]);
        end
      end
      ERRORS: begin
        for (int i = 0; i < errors; i++) begin
          do begin
            // Mostly inside the shortened codeword, some beyond it
            item.position[i] = $urandom_range(4) == 0 ? $urandom_range(ORDER - 1, item.length) :
                $urandom_range(item.length - 1);
            unique_position = 1'b1;
            for (int k = 0; k < i; k++) begin
              if (item.position[k] == item.position[i]) unique_position = 0;
            end
          end while (!unique_position);
          for (int m = 1; m <= SYNDROMES; m++) begin
            series[m] ^= power(longint'(m) * longint'(item.position[i]));
          end
        end
      end
    endcase
    finish_case(item, series);
    return item;
  endfunction

  // Locator at position e of the codeword, counted from bit 0 of the first word
  function automatic gf_t evaluate(locator_record_t record, int length, int position);
    gf_t value;
    value = record.start[0];
    for (int j = 1; j <= CORRECTABLE; j++) begin
      value ^= multiply(record.start[j],
                        power(longint'(j) * (longint'(length) - 1 - longint'(position))));
    end
    return value;
  endfunction

  // Checks of one locator record
  int failures;
  int checked[kind_e];
  int beyond_seen;
  int max_degree_seen;

  function automatic void fail(string text);
    failures++;
    if (failures <= 10) $error("%s", text);
  endfunction

  function automatic void check(case_t item, locator_record_t record);
    int  expected_degree;
    int  other;
    bit  is_error;
    gf_t factor;
    checked[item.kind]++;
    if (record.framing != item.record.framing || record.info_words != item.record.info_words) begin
      fail($sformatf(
           "%s: framing or info words %0b %0d, expected %0b %0d",
           item.kind.name(),
           record.framing,
           record.info_words,
           item.record.framing,
           item.record.info_words
           ));
    end
    expected_degree = item.lfsr_length;
    if (item.kind == ERRORS && item.errors <= int'(CORRECTABLE) && expected_degree != item.errors) begin
      fail($sformatf("reference L %0d for %0d errors", expected_degree, item.errors));
    end
    if (item.kind == ZERO) expected_degree = 0;
    if (item.kind == SUBCODE) expected_degree = 15;
    if (int'(record.degree) != expected_degree) begin
      fail($sformatf(
           "%s, %0d errors: degree %0d, expected %0d",
           item.kind.name(),
           item.errors,
           record.degree,
           expected_degree
           ));
    end
    if (record.beyond != (expected_degree > int'(CORRECTABLE))) begin
      fail($sformatf("%s: beyond %0b with L %0d", item.kind.name(), record.beyond, expected_degree
           ));
    end
    if (record.beyond) begin
      beyond_seen++;
      return;
    end
    if (expected_degree > max_degree_seen) max_degree_seen = expected_degree;

    // The unique shortest register, scaled by start[0]
    factor = record.start[0];
    if (factor == '0) fail("zero constant term");
    for (int j = 1; j <= CORRECTABLE; j++) begin
      if (record.start[j] != multiply(
              factor, multiply(item.lfsr[j], item.record.offset[j-1])
          )) begin
        fail($sformatf("%s: start[%0d] is not the locator coefficient", item.kind.name(), j));
      end
    end
    if (item.kind == ZERO && record.start[CORRECTABLE:1] != '0)
      fail("zero syndromes: locator not 1");

    // Roots at the errors and not elsewhere
    if (item.kind == ERRORS && item.errors <= int'(CORRECTABLE)) begin
      for (int i = 0; i < item.errors; i++) begin
        if (evaluate(record, item.length, item.position[i]) != '0) begin
          fail($sformatf(
               "no root at error %0d of %0d (position %0d, n %0d)",
               i,
               item.errors,
               item.position[i],
               item.length
               ));
        end
      end
      for (int k = 0; k < OTHER_POSITIONS; k++) begin
        other = $urandom_range(item.length - 1);
        is_error = 1'b0;
        for (int i = 0; i < item.errors; i++) if (item.position[i] == other) is_error = 1'b1;
        if (!is_error && evaluate(record, item.length, other) == '0) begin
          fail($sformatf("root at position %0d without an error", other));
        end
      end
    end
  endfunction

  // Source, sink and scoreboard
  case_t stimulus[$];
  case_t expected[$];
  longint taken_at[$];
  longint cycle;
  longint last_take;
  int min_spacing;
  int max_latency;
  int stalls_in_timed_phase;
  bit timed;
  bit sink_random;
  bit offered_q;
  int waited;

  always @(posedge clk) begin
    if (!rst_n) begin
      offered_q <= 1'b0;
      syndromes.valid <= 1'b0;
      waited = 0;
    end else begin
      cycle <= cycle + 1;

      // Source: each record waits its gap of cycles after the previous one is taken
      if (syndromes.valid && syndromes.ready) begin
        expected.push_back(stimulus.pop_front());
        syndromes.valid <= 1'b0;
        waited = 0;
        taken_at.push_back(cycle);
        if (last_take >= 0 && cycle - last_take < longint'(min_spacing))
          min_spacing = int'(cycle - last_take);
        last_take <= cycle;
      end
      if (timed && syndromes.valid && !syndromes.ready) stalls_in_timed_phase++;
      if (!(syndromes.valid && !syndromes.ready) && stimulus.size() != 0) begin
        if (waited >= stimulus[0].gap) begin
          syndromes.valid  <= 1'b1;
          syndromes.record <= stimulus[0].record;
        end else begin
          waited++;
        end
      end

      // A new record appears on the first cycle of valid or after a transfer
      if (locators.valid && !offered_q) begin
        if (taken_at.size() == 0) begin
          fail("locator record without a syndrome record");
        end else begin
          if (timed && int'(cycle - taken_at[0]) > max_latency)
            max_latency = int'(cycle - taken_at[0]);
          if (timed && cycle - taken_at[0] > longint'(LOCATOR_LATENCY))
            fail("locator latency exceeded");
          void'(taken_at.pop_front());
        end
      end
      offered_q <= locators.valid && !locators.ready;
      if (locators.valid && locators.ready) begin
        if (expected.size() == 0) fail("locator record without a syndrome record");
        else check(expected.pop_front(), locators.record);
      end
    end
  end

  // Output ready
  always @(posedge clk) begin
    locators.ready <= rst_n && (!sink_random || $urandom_range(2) != 0);
  end

  task automatic send(case_t item, int gap);
    item.gap = gap;
    stimulus.push_back(item);
    while (stimulus.size() > 2) @(posedge clk);
  endtask

  task automatic drain();
    longint start;
    start = cycle;
    while ((expected.size() != 0 || stimulus.size() != 0 || busy) && cycle - start < 1000) begin
      @(posedge clk);
    end
    if (expected.size() != 0 || busy) fail("records left inside the unit");
  endtask

  function automatic case_t random_case();
    int choice;
    choice = $urandom_range(19);
    if (choice == 0) return new_case(ZERO, 0);
    if (choice == 1) return new_case(SUBCODE, 0);
    if (choice == 2) return new_case(LATE, 0);
    if (choice <= 5) return new_case(RANDOM, 0);
    if (choice <= 10) return new_case(ERRORS, $urandom_range(CORRECTABLE, 1));
    return new_case(ERRORS, $urandom_range(MAX_ERRORS, 0));
  endfunction

  int seed;
  int records;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("records=%d", records)) records = 400;
    void'($urandom(seed));
    build_tables();
    failures = 0;
    beyond_seen = 0;
    max_degree_seen = 0;
    cycle = 0;
    last_take = -1;
    min_spacing = 1000;
    max_latency = 0;
    stalls_in_timed_phase = 0;
    timed = 1'b0;
    sink_random = 1'b0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Directed: zero syndromes, the t = 7 subcode, one and eight errors, twelve errors
    send(new_case(ZERO, 0), 0);
    send(new_case(SUBCODE, 0), 3);
    send(new_case(ERRORS, 1), 0);
    send(new_case(ERRORS, CORRECTABLE), 0);
    send(new_case(ERRORS, MAX_ERRORS), 0);
    for (int i = 0; i < 4; i++) send(new_case(SUBCODE, 0), 0);
    drain();

    // Back to back, one record every KEQ_SPACING cycles with the output always ready
    timed = 1'b1;
    for (int i = 0; i < records / 4; i++) send(random_case(), i == 0 ? 0 : int'(KEQ_SPACING) - 1);
    drain();
    timed = 1'b0;

    // As fast as the unit takes them, and with gaps
    for (int i = 0; i < records / 4; i++) begin
      send(random_case(), $urandom_range(3) == 0 ? $urandom_range(20) : 0);
    end
    drain();

    // Output backpressure
    sink_random = 1'b1;
    for (int i = 0; i < records / 2; i++) begin
      send(random_case(), $urandom_range(3) == 0 ? $urandom_range(20) : 0);
    end
    drain();
    sink_random = 1'b0;
    repeat (4) @(posedge clk);

    $display(
        "records: %0d zero, %0d subcode, %0d late, %0d random syndromes, %0d error patterns; %0d beyond",
        checked[ZERO], checked[SUBCODE], checked[LATE], checked[RANDOM], checked[ERRORS],
        beyond_seen);
    $display(
        "largest degree within t %0d, spacing at 16 stalled %0d times, latency up to %0d cycles",
        max_degree_seen, stalls_in_timed_phase, max_latency);
    $display("shortest spacing between two records taken: %0d cycles", min_spacing);
    if (stalls_in_timed_phase != 0) fail("input stalled with records every KEQ_SPACING cycles");
    if (checked[ZERO] == 0 || checked[SUBCODE] == 0 || beyond_seen == 0)
      fail("a case was not reached");
    if (failures == 0) $display("PASS");
    else $display("FAIL: %0d mismatches", failures);
    $finish;
  end

  initial begin
    #(2 * TIMEOUT);
    $error("timeout");
    $finish;
  end

endmodule
