// Chien search against locators built from chosen error positions and evaluated position by
// position
module tb_bch_chien;
  import hv_bch_pkg::*;

  localparam int unsigned REPORT_LIMIT = 10;
  localparam int unsigned WORD_BITS = WORD_W;
  localparam int unsigned DRAIN_CYCLES = 20;

  // Kinds of codeword
  typedef enum int {
    KIND_ROOTS,
    KIND_OUTSIDE,
    KIND_DEGREE_HIGH,
    KIND_RANDOM_LOCATOR,
    KIND_BEYOND
  } kind_e;

  class codeword_t;
    int unsigned info_words;
    kind_e kind;
    int unsigned positions[$];
    gf_t lambda[CORRECTABLE+1];
    locator_record_t record;
    word_t data[];
    word_t mask[];
    int unsigned found;
    outcome_t outcome;
    int unsigned lookahead;
    bit record_late;
    bit gaps;
  endclass

  class expected_t;
    longint unsigned due;
    word_t data;
    word_t mask;
    logic last_info;
    logic last;
    outcome_t outcome;
  endclass

  logic clk;
  logic rst_n;
  logic busy;
  int errors = 0;
  int seed = 1;
  int codewords = 300;
  longint unsigned cycle = 0;
  int consuming = 0;

  codeword_t jobs[$];
  locator_record_t record_queue[$];
  expected_t expected_queue[$];

  // Cover counts
  int unsigned found_seen[CORRECTABLE+1];
  int unsigned beyond_seen;
  int unsigned framing_seen;
  int unsigned first_bit_roots;
  int unsigned last_bit_roots;
  int unsigned parity_roots;
  int unsigned outside_roots;
  int unsigned degree_high_seen;
  int unsigned short_seen[3];
  int unsigned longest_seen;
  int unsigned first_after_last;
  int unsigned read_gaps;
  int unsigned queued_records;
  int unsigned words_checked;

  hv_bch_locator_if locators ();
  hv_bch_search_if search ();
  hv_bch_mask_if masks ();

  hv_bch_chien u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .locators(locators),
      .search  (search),
      .masks   (masks),
      .busy    (busy)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  function automatic void fail(string message);
    errors++;
    if (errors <= REPORT_LIMIT) $display("ERROR %0t: %s", $time, message);
  endfunction

  // Reference arithmetic
  function automatic gf_t random_nonzero();
    gf_t value;
    do value = gf_t'($urandom); while (value == '0);
    return value;
  endfunction

  function automatic gf_t evaluate(const ref gf_t lambda[CORRECTABLE+1], gf_t x);
    gf_t sum;
    sum = '0;
    for (int power = CORRECTABLE; power >= 0; power--) sum = gf_multiply(sum, x) ^ lambda[power];
    return sum;
  endfunction

  // Lambda(x) = c * prod (1 + alpha^e x)
  function automatic void build_lambda(codeword_t job);
    gf_t scale;
    foreach (job.lambda[power]) job.lambda[power] = '0;
    job.lambda[0] = gf_t'(1);
    foreach (job.positions[index]) begin
      gf_t root_factor;
      root_factor = alpha_power(job.positions[index]);
      for (int power = CORRECTABLE; power >= 1; power--) begin
        job.lambda[power] ^= gf_multiply(root_factor, job.lambda[power-1]);
      end
    end
    scale = random_nonzero();
    foreach (job.lambda[power]) job.lambda[power] = gf_multiply(scale, job.lambda[power]);
  endfunction

  function automatic bit has_error(codeword_t job, int unsigned position);
    foreach (job.positions[index]) if (job.positions[index] == position) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int unsigned pick_position(codeword_t job, int unsigned length);
    int unsigned position;
    do begin
      case ($urandom_range(
          9
      ))
        0: position = length - 1;
        1: position = 0;
        2: position = $urandom_range(WORD_BITS - 1);
        default: position = $urandom_range(length - 1);
      endcase
    end while (has_error(
        job, position
    ));
    return position;
  endfunction

  function automatic int unsigned pick_outside(codeword_t job, int unsigned length);
    int unsigned position;
    do position = $urandom_range(FIELD_ORDER - 1, length); while (has_error(job, position));
    return position;
  endfunction

  // Start values, expected masks and outcome of one codeword
  function automatic void finish_job(codeword_t job, bit framing, int unsigned degree, bit beyond);
    int unsigned length;
    int unsigned in_codeword;
    gf_t x;
    length = WORD_BITS * (job.info_words + 1);
    job.record.framing = framing;
    job.record.info_words = INFO_WORDS_W'(job.info_words);
    job.record.beyond = beyond;
    job.record.degree = DEGREE_W'(degree);
    job.record.start[0] = job.lambda[0];
    for (int unsigned power = 1; power <= CORRECTABLE; power++) begin
      job.record.start[power] =
          gf_multiply(job.lambda[power], alpha_inverse_power(power * (length - 1)));
    end

    job.data = new[job.info_words + 1];
    job.mask = new[job.info_words + 1];
    job.found = 0;
    x = alpha_inverse_power(length - 1);
    for (int unsigned word = 0; word <= job.info_words; word++) begin
      job.data[word] = {$urandom, $urandom, $urandom, $urandom};
      job.mask[word] = '0;
      for (int unsigned bit_index = 0; bit_index < WORD_BITS; bit_index++) begin
        if (evaluate(job.lambda, x) == '0) begin
          job.mask[word][bit_index] = 1'b1;
          job.found++;
        end
        x = gf_multiply(x, gf_t'(2));
      end
    end

    // The roots of a locator built from positions are those positions
    if (job.kind != KIND_RANDOM_LOCATOR && job.kind != KIND_BEYOND) begin
      in_codeword = 0;
      foreach (job.positions[index]) if (job.positions[index] < length) in_codeword++;
      if (in_codeword != job.found) begin
        fail($sformatf("reference found %0d roots for %0d positions", job.found, in_codeword));
      end
    end

    job.outcome.framing = framing;
    job.outcome.fail = beyond || job.found != degree || framing;
    job.outcome.count = beyond ? '0 : COUNT_W'(job.found);
    if (beyond) foreach (job.mask[word]) job.mask[word] = '0;
  endfunction

  function automatic int unsigned pick_info_words();
    case ($urandom_range(
        19
    ))
      0: return 1;
      1: return 2;
      2: return MAX_INFO_WORDS;
      3, 4: return $urandom_range(MAX_INFO_WORDS, 1);
      default: return $urandom_range(20, 1);
    endcase
  endfunction

  function automatic codeword_t make_job(int unsigned info_words, kind_e kind, int unsigned roots,
                                         bit framing);
    codeword_t   job;
    int unsigned length;
    int unsigned degree;
    job = new();
    job.info_words = info_words;
    job.kind = kind;
    length = WORD_BITS * (info_words + 1);
    degree = roots;
    case (kind)
      KIND_ROOTS: begin
        repeat (roots) job.positions.push_back(pick_position(job, length));
        build_lambda(job);
      end
      KIND_OUTSIDE: begin
        repeat (roots - 1) job.positions.push_back(pick_position(job, length));
        job.positions.push_back(pick_outside(job, length));
        build_lambda(job);
      end
      KIND_DEGREE_HIGH: begin
        repeat (roots) job.positions.push_back(pick_position(job, length));
        build_lambda(job);
        degree = $urandom_range(CORRECTABLE, roots + 1);
      end
      KIND_RANDOM_LOCATOR: begin
        foreach (job.lambda[power]) job.lambda[power] = gf_t'($urandom);
        job.lambda[0] = random_nonzero();
        degree = CORRECTABLE;
      end
      default: begin
        foreach (job.lambda[power]) job.lambda[power] = gf_t'($urandom);
        repeat ($urandom_range(2)) job.positions.push_back(pick_position(job, length));
        if (job.positions.size() != 0) build_lambda(job);
        degree = $urandom_range(SYNDROMES, CORRECTABLE + 1);
      end
    endcase
    finish_job(job, framing, degree, kind == KIND_BEYOND);
    return job;
  endfunction

  function automatic codeword_t random_job();
    kind_e kind;
    int unsigned roots;
    case ($urandom_range(
        19
    ))
      0, 1: kind = KIND_OUTSIDE;
      2, 3: kind = KIND_DEGREE_HIGH;
      4: kind = KIND_RANDOM_LOCATOR;
      5, 6: kind = KIND_BEYOND;
      default: kind = KIND_ROOTS;
    endcase
    case (kind)
      KIND_OUTSIDE: roots = $urandom_range(CORRECTABLE, 1);
      KIND_DEGREE_HIGH: roots = $urandom_range(CORRECTABLE - 1);
      default: roots = $urandom_range(CORRECTABLE);
    endcase
    return make_job(pick_info_words(), kind, roots, $urandom_range(9) == 0);
  endfunction

  // Named cases first, then random ones
  task automatic plan();
    codeword_t job;
    jobs.push_back(make_job(1, KIND_ROOTS, 0, 1'b0));
    jobs.push_back(make_job(2, KIND_ROOTS, CORRECTABLE, 1'b0));
    jobs.push_back(make_job(MAX_INFO_WORDS, KIND_ROOTS, CORRECTABLE, 1'b0));
    jobs.push_back(make_job(MAX_INFO_WORDS, KIND_BEYOND, 0, 1'b0));
    jobs.push_back(make_job(3, KIND_DEGREE_HIGH, 2, 1'b0));
    jobs.push_back(make_job(4, KIND_OUTSIDE, 3, 1'b0));
    jobs.push_back(make_job(5, KIND_ROOTS, 1, 1'b1));

    // Both ends of the codeword
    job = new();
    job.info_words = 1;
    job.kind = KIND_ROOTS;
    job.positions = '{WORD_BITS * 2 - 1, 0};
    build_lambda(job);
    finish_job(job, 1'b0, 2, 1'b0);
    jobs.push_back(job);

    while (jobs.size() < codewords) jobs.push_back(random_job());
    foreach (jobs[index]) begin
      jobs[index].gaps = $urandom_range(2) == 0;
      jobs[index].record_late = $urandom_range(4) == 0;
      jobs[index].lookahead = $urandom_range(4) == 0 ? 0 : $urandom_range(LOCATOR_QUEUE_DEPTH);
    end
  endtask

  // Queue head as the locator FIFO shows it
  function automatic void show_head();
    locators.valid  = record_queue.size() != 0;
    locators.record = record_queue.size() != 0 ? record_queue[0] : 'x;
  endfunction

  // Records enter the queue ahead of their words, some late
  task automatic produce();
    foreach (jobs[index]) begin
      while (index > consuming + int'(jobs[index].lookahead)) @(negedge clk);
      if (jobs[index].record_late) repeat ($urandom_range(6, 1)) @(negedge clk);
      while (record_queue.size() >= LOCATOR_QUEUE_DEPTH) @(negedge clk);
      record_queue.push_back(jobs[index].record);
      show_head();
      @(negedge clk);
    end
  endtask

  // Words are read as the buffer would, a first word only with the record present
  task automatic consume();
    bit after_last;
    after_last = 1'b0;
    foreach (jobs[index]) begin
      codeword_t job;
      job = jobs[index];
      consuming = index;
      for (int unsigned word = 0; word <= job.info_words; word++) begin
        if (job.gaps && $urandom_range(3) == 0) begin
          search.valid = 1'b0;
          search.data  = 'x;
          search.last  = 1'b0;
          read_gaps++;
          after_last = 1'b0;
          repeat ($urandom_range(3, 1)) @(negedge clk);
        end
        while (word == 0 && record_queue.size() == 0) begin
          search.valid = 1'b0;
          search.last  = 1'b0;
          after_last   = 1'b0;
          @(negedge clk);
        end
        if (word == 0) begin
          if (after_last) first_after_last++;
          if (record_queue.size() > 1) queued_records++;
        end
        search.valid = 1'b1;
        search.data  = job.data[word];
        search.last  = word == job.info_words;
        expect_word(job, word);
        @(negedge clk);
        if (word == 0) begin
          void'(record_queue.pop_front());
          show_head();
        end
        after_last = word == job.info_words;
      end
      count_job(job);
    end
    search.valid = 1'b0;
    search.data  = 'x;
    search.last  = 1'b0;
  endtask

  function automatic void expect_word(codeword_t job, int unsigned word);
    expected_t item;
    item = new();
    item.due = cycle + longint'(CHIEN_LATENCY);
    item.data = job.data[word];
    item.mask = job.mask[word];
    item.last_info = word == job.info_words - 1;
    item.last = word == job.info_words;
    item.outcome = item.last ? job.outcome : '0;
    expected_queue.push_back(item);
  endfunction

  function automatic void count_job(codeword_t job);
    int unsigned length;
    length = WORD_BITS * (job.info_words + 1);
    if (job.record.beyond) beyond_seen++;
    else if (job.found <= CORRECTABLE) found_seen[job.found]++;
    if (job.record.framing) framing_seen++;
    if (job.kind == KIND_DEGREE_HIGH) degree_high_seen++;
    if (job.info_words <= 2) short_seen[job.info_words]++;
    if (job.info_words == MAX_INFO_WORDS) longest_seen++;
    if (job.kind == KIND_RANDOM_LOCATOR || job.kind == KIND_BEYOND) return;
    foreach (job.positions[index]) begin
      if (job.positions[index] == length - 1) first_bit_roots++;
      if (job.positions[index] == 0) last_bit_roots++;
      if (job.positions[index] < WORD_BITS) parity_roots++;
      if (job.positions[index] >= length) outside_roots++;
    end
  endfunction

  // Masks against the expected words, each exactly CHIEN_LATENCY cycles after its read
  always @(posedge clk) begin
    if (rst_n && masks.valid) begin
      if (expected_queue.size() == 0) begin
        fail("mask without a word read");
      end else begin
        expected_t item;
        item = expected_queue.pop_front();
        words_checked++;
        if (item.due != cycle) fail($sformatf("mask in cycle %0d, expected %0d", cycle, item.due));
        if (masks.data !== item.data) fail("data differs");
        if (masks.mask !== item.mask) begin
          fail($sformatf("mask %h, expected %h", masks.mask, item.mask));
        end
        if (masks.last_info !== item.last_info || masks.last !== item.last) begin
          fail($sformatf(
               "last_info %b last %b, expected %b %b",
               masks.last_info,
               masks.last,
               item.last_info,
               item.last
               ));
        end
        if (masks.outcome !== item.outcome) begin
          fail($sformatf("outcome %b, expected %b", masks.outcome, item.outcome));
        end
      end
    end
    if (expected_queue.size() != 0 && expected_queue[0].due < cycle) begin
      fail($sformatf("no mask for the word due in cycle %0d", expected_queue[0].due));
      void'(expected_queue.pop_front());
    end
    cycle <= cycle + 1;
  end

  task automatic require(string name, int unsigned count);
    $display("cover %s: %0d", name, count);
    if (count == 0) fail($sformatf("%s never seen", name));
  endtask

  initial begin
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    void'($value$plusargs("codewords=%d", codewords));

    rst_n = 1'b0;
    search.valid = 1'b0;
    search.data = 'x;
    search.last = 1'b0;
    show_head();
    plan();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    fork
      produce();
      consume();
    join
    repeat (DRAIN_CYCLES) @(negedge clk);

    if (expected_queue.size() != 0) fail($sformatf("%0d masks missing", expected_queue.size()));
    if (busy !== 1'b0) fail("busy after the last codeword");
    if (locators.valid !== 1'b0) fail("records left in the queue");

    for (int unsigned found = 0; found <= CORRECTABLE; found++) begin
      require($sformatf("roots found %0d", found), found_seen[found]);
    end
    require("beyond t", beyond_seen);
    require("framing", framing_seen);
    require("degree above roots", degree_high_seen);
    require("root outside codeword", outside_roots);
    require("root at word 0 bit 0", first_bit_roots);
    require("root at last bit", last_bit_roots);
    require("root in parity word", parity_roots);
    require("W = 1", short_seen[1]);
    require("W = 2", short_seen[2]);
    require("W = 255", longest_seen);
    require("first word after last", first_after_last);
    require("gap between reads", read_gaps);
    require("records queued", queued_records);
    $display("seed %0d: %0d codewords, %0d words checked, %0d cycles", seed, jobs.size(),
             words_checked, cycle);
    if (errors == 0) $display("PASS");
    else $error("%0d errors", errors);
    $finish;
  end

endmodule
