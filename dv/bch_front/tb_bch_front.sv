// Unit test of the BCH decoder's syndrome unit and fixed-delay buffer
module tb_bch_front;
  import hv_bch_pkg::*;

  localparam int unsigned TIMEOUT = 2_000_000;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Design: syndrome unit, record queue and buffer, wired as in the top
  hv_stream_if #(
      .DATA_W(WORD_W),
      .USER_W(1)
  ) cw_in ();
  hv_bch_word_if words ();
  hv_bch_syndrome_if syndromes ();
  hv_bch_syndrome_if queued_syndromes ();
  hv_bch_event_if events ();
  hv_bch_search_if search ();
  hv_bch_credit_if credit ();

  logic syndrome_busy;
  logic buffer_busy;
  logic queue_full;
  logic queue_empty;
  logic [$clog2(SYNDROME_QUEUE_DEPTH+1)-1:0] queue_count;

  hv_bch_syndrome u_syndrome (
      .clk      (clk),
      .rst_n    (rst_n),
      .cw_in    (cw_in),
      .words    (words),
      .syndromes(syndromes),
      .events   (events),
      .busy     (syndrome_busy)
  );

  hv_fifo #(
      .WIDTH($bits(syndrome_record_t)),
      .DEPTH(SYNDROME_QUEUE_DEPTH)
  ) u_syndrome_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (syndromes.valid),
      .push_data(syndromes.record),
      .pop      (queued_syndromes.ready),
      .pop_data (queued_syndromes.record),
      .full     (queue_full),
      .empty    (queue_empty),
      .count    (queue_count)
  );

  assign syndromes.ready = !queue_full;
  assign queued_syndromes.valid = !queue_empty;

  hv_bch_buffer u_buffer (
      .clk   (clk),
      .rst_n (rst_n),
      .words (words),
      .search(search),
      .credit(credit),
      .busy  (buffer_busy)
  );

  // Field table, alpha^i for every i, checked against alpha_power
  gf_t powers[FIELD_ORDER];

  function automatic gf_t power_of(int unsigned exponent);
    return powers[16'(exponent%FIELD_ORDER)];
  endfunction

  // Stimulus and expectations. Each beat knows what the unit should do with it.
  typedef enum logic [1:0] {
    BEAT_PUSH,
    BEAT_SINGLE,
    BEAT_DROP
  } beat_kind_e;

  typedef struct {
    word_t data;
    logic last;
    beat_kind_e kind;
    logic closes;
    logic cut;
    syndrome_record_t record;
    int unsigned sent;
  } beat_t;

  typedef struct {
    word_t data;
    logic last;
    int unsigned pushed;
  } stored_t;

  beat_t to_send[$];
  beat_t in_flight[$];
  stored_t stored[$];
  syndrome_record_t expected_records[$];

  // Settings of the running phase, in percent
  int unsigned gap_chance;
  int unsigned room_chance;
  int unsigned start_chance;
  int unsigned pop_chance;
  bit strict;

  int unsigned cycle;
  int unsigned errors;
  int unsigned framing_expected;
  int unsigned framing_seen;
  int unsigned last_close;
  bit closed_once;
  int unsigned closes;
  int unsigned closes_at_spacing;
  int unsigned reads;
  int unsigned reads_on_time;
  int unsigned records_checked;
  int unsigned longest_push_latency;
  bit first_pending;

  task automatic fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  // A codeword's record from its bits, each bit's degree taken directly
  function automatic syndrome_record_t expected_record(input word_t codeword[$], input bit cut);
    syndrome_record_t record;
    int unsigned n;
    n = WORD_W * codeword.size();
    record.framing = cut;
    record.info_words = INFO_WORDS_W'(codeword.size() - 1);
    record.syndrome = '0;
    for (int unsigned k = 0; k < codeword.size(); k++) begin
      for (int unsigned b = 0; b < WORD_W; b++) begin
        if (codeword[k][b]) begin
          int unsigned degree = n - 1 - WORD_W * k - b;
          for (int unsigned s = 0; s < ODD_SYNDROMES; s++) begin
            record.syndrome[s] ^= power_of((2 * s + 1) * degree);
          end
        end
      end
    end
    for (int unsigned j = 1; j <= CORRECTABLE; j++) begin
      record.offset[j-1] = power_of(FIELD_ORDER - (j * (n - 1)) % FIELD_ORDER);
    end
    return record;
  endfunction

  function automatic word_t random_word();
    word_t word;
    for (int i = 0; i < WORD_W / 32; i++) begin
      word[32*i+:32] = $urandom;
    end
    // Some words are sparse so that a few syndromes come from single bits
    if ($urandom_range(0, 9) == 0) begin
      word = '0;
      word[$urandom_range(0, WORD_W-1)] = 1'b1;
    end
    return word;
  endfunction

  // Queue one packet of the given number of words
  task automatic add_packet(int unsigned length);
    word_t codeword[$];
    beat_t beat;
    for (int unsigned index = 0; index < length; index++) begin
      beat.data = random_word();
      beat.last = index == length - 1;
      beat.cut = length > MAX_WORDS && index == MAX_WORDS - 1;
      beat.closes = length > 1 && index == (length > MAX_WORDS ? MAX_WORDS : length) - 1;
      beat.kind = length == 1 ? BEAT_SINGLE : index < MAX_WORDS ? BEAT_PUSH : BEAT_DROP;
      beat.sent = 0;
      if (beat.kind == BEAT_PUSH) codeword.push_back(beat.data);
      beat.record = '0;
      if (beat.closes) beat.record = expected_record(codeword, beat.cut);
      to_send.push_back(beat);
    end
  endtask

  // Driver. It runs in the same clocked block as the push check, after it, because a word goes into
  // the buffer in the cycle of its transfer.
  task automatic take_transfer();
    if (cw_in.tvalid && cw_in.tready) begin
      beat_t beat;
      beat = to_send.pop_front();
      beat.sent = cycle;
      in_flight.push_back(beat);
      if (beat.kind == BEAT_SINGLE || beat.cut) framing_expected++;
    end
  endtask

  task automatic drive();
    if (to_send.size() != 0 && ($urandom_range(
            0, 99
        ) >= gap_chance || (cw_in.tvalid && !cw_in.tready))) begin
      cw_in.tvalid <= 1'b1;
      cw_in.tdata  <= to_send[0].data;
      cw_in.tlast  <= to_send[0].last;
    end else begin
      cw_in.tvalid <= 1'b0;
      cw_in.tdata  <= 'x;
      cw_in.tlast  <= 1'bx;
    end
  endtask

  assign cw_in.tuser = '0;

  // Stand-ins for the key-equation unit and for Chien search and the output
  logic pop_grant;

  assign queued_syndromes.ready = queued_syndromes.valid && pop_grant;

  always @(posedge clk) begin
    pop_grant <= $urandom_range(0, 99) < pop_chance;
    search.start_ready <= $urandom_range(0, 99) < start_chance;
    credit.room <= $urandom_range(0, 99) < room_chance;
  end

  // Pushes into the buffer and records
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      cw_in.tvalid <= 1'b0;
    end else begin
      take_transfer();
      drive();
    end
    if (rst_n) begin
      if (events.dec_framing) framing_seen++;

      if (words.valid && words.ready) begin
        beat_t beat;
        while (in_flight.size() != 0 && in_flight[0].kind != BEAT_PUSH) begin
          void'(in_flight.pop_front());
        end
        if (in_flight.size() == 0) begin
          fail("push of a word that was never sent");
        end else begin
          beat = in_flight.pop_front();
          if (words.data !== beat.data || words.last !== beat.closes) begin
            fail($sformatf(
                 "pushed word or end bit wrong (last %0b, expected %0b)", words.last, beat.closes));
          end
          if (events.dec_framing !== beat.cut) fail("framing event on the wrong push");
          if (cycle - beat.sent > longest_push_latency) longest_push_latency = cycle - beat.sent;
          if (cycle != beat.sent) begin
            fail($sformatf("word pushed %0d cycles after its transfer", cycle - beat.sent));
          end
          if (beat.closes) begin
            if (closed_once && cycle - last_close < KEQ_SPACING) begin
              fail($sformatf("codewords closed %0d cycles apart", cycle - last_close));
            end
            if (closed_once && cycle - last_close == KEQ_SPACING) closes_at_spacing++;
            closed_once = 1'b1;
            last_close  = cycle;
            closes++;
            expected_records.push_back(beat.record);
          end
          stored.push_back('{data: beat.data, last: beat.closes, pushed: cycle});
        end
      end

      if (syndromes.valid && syndromes.ready && cycle - last_close > 3) begin
        fail($sformatf("record offered %0d cycles after its last word", cycle - last_close));
      end

      if (queued_syndromes.valid && queued_syndromes.ready) begin
        if (expected_records.size() == 0) begin
          fail("record without a codeword");
        end else begin
          syndrome_record_t expected;
          expected = expected_records.pop_front();
          records_checked++;
          if (queued_syndromes.record !== expected) begin
            fail($sformatf(
                 "record %0d wrong: W %0d framing %0b, expected W %0d framing %0b",
                 records_checked,
                 queued_syndromes.record.info_words,
                 queued_syndromes.record.framing,
                 expected.info_words,
                 expected.framing
                 ));
          end
        end
      end
    end
  end

  // Reads: the head must leave in exactly the cycle it is ripe, with room and, for a first word,
  // a locator
  always @(posedge clk) begin
    if (rst_n) begin
      bit eligible;
      eligible = stored.size() != 0 && cycle >= stored[0].pushed + BUFFER_DELAY &&
          credit.room && (!first_pending || search.start_ready);
      if (search.valid !== eligible) begin
        fail($sformatf("read %0b where %0b was due", search.valid, eligible));
      end
      if (credit.take !== search.valid) fail("take differs from the read");
      if (search.valid && stored.size() != 0) begin
        stored_t word;
        word = stored.pop_front();
        if (search.data !== word.data || search.last !== word.last) fail("read word wrong");
        if (cycle == word.pushed + BUFFER_DELAY) reads_on_time++;
        reads++;
        first_pending = word.last;
      end
    end
  end

  // Phases
  task automatic settle(int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic drain();
    int unsigned start;
    start = cycle;
    while (to_send.size() != 0 || stored.size() != 0 || expected_records.size() != 0 ||
           syndrome_busy || buffer_busy || !queue_empty) begin
      @(posedge clk);
      if (cycle - start > TIMEOUT) begin
        fail("no progress");
        $fatal(1, "FAIL");
      end
    end
    settle(2);
    if (framing_seen != framing_expected) begin
      fail($sformatf("%0d framing events, expected %0d", framing_seen, framing_expected));
    end
  endtask

  task automatic reset_design(int unsigned cycles);
    rst_n <= 1'b0;
    settle(cycles);
    to_send.delete();
    in_flight.delete();
    stored.delete();
    expected_records.delete();
    framing_expected = 0;
    framing_seen = 0;
    closed_once = 1'b0;
    first_pending = 1'b1;
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic set_phase(int unsigned gap, int unsigned room, int unsigned start,
                           int unsigned pop, bit exact);
    gap_chance = gap;
    room_chance = room;
    start_chance = start;
    pop_chance = pop;
    strict = exact;
  endtask

  function automatic int unsigned mixed_length();
    int unsigned pick;
    pick = $urandom_range(0, 99);
    if (pick < 5) return 1;
    if (pick < 10) return MAX_WORDS;
    if (pick < 12) return 300;
    if (pick < 60) return $urandom_range(2, 16);
    return $urandom_range(17, 120);
  endfunction

  int unsigned packets;
  int unsigned seed;

  initial begin
    if (!$value$plusargs("packets=%d", packets)) packets = 40;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));

    powers[0] = gf_t'(1);
    for (int unsigned i = 1; i < FIELD_ORDER; i++) powers[i] = gf_multiply(powers[i-1], gf_t'(2));
    for (int i = 0; i < 64; i++) begin
      int unsigned exponent;
      exponent = $urandom_range(0, FIELD_ORDER - 1);
      if (powers[exponent] !== alpha_power(exponent)) fail("field table disagrees");
    end

    cycle  = 0;
    errors = 0;
    set_phase(0, 100, 100, 100, 1'b0);
    cw_in.tvalid = 1'b0;
    rst_n = 1'b0;
    reset_design(4);

    // Long packets with gaps: every word is pushed in the cycle of its transfer
    set_phase(20, 100, 100, 100, 1'b1);
    for (int i = 0; i < packets / 4; i++) add_packet($urandom_range(16, 200));
    add_packet(300);
    add_packet(MAX_WORDS);
    drain();
    $display("strict phase: longest push latency %0d, %0d of %0d reads on time",
             longest_push_latency, reads_on_time, reads);
    if (reads_on_time != reads) fail("a read was late with nothing holding it");

    // Short packets back to back: one close per KEQ_SPACING cycles
    set_phase(0, 100, 100, 100, 1'b0);
    closes = 0;
    closes_at_spacing = 0;
    for (int i = 0; i < packets; i++) add_packet(i % 7 == 3 ? 1 : $urandom_range(2, 12));
    drain();
    $display("short phase: %0d closes, %0d at the spacing", closes, closes_at_spacing);
    if (closes_at_spacing < closes / 2) fail("short codewords not taken at one per spacing");

    // Backpressure everywhere
    set_phase(30, 70, 60, 40, 1'b0);
    for (int i = 0; i < packets; i++) add_packet(mixed_length());
    drain();

    set_phase(10, 15, 30, 20, 1'b0);
    for (int i = 0; i < packets / 2; i++) add_packet(mixed_length());
    drain();

    // Reset in mid-packet, with words in the buffer and a record pending
    for (int round = 0; round < 3; round++) begin
      set_phase(10, 80, 80, 60, 1'b0);
      for (int i = 0; i < 8; i++) add_packet(mixed_length());
      add_packet(200);
      settle($urandom_range(50, 400));
      reset_design($urandom_range(1, 4));
      for (int i = 0; i < 6; i++) add_packet(mixed_length());
      drain();
    end

    $display("%0d records checked, %0d words read, %0d on time", records_checked, reads,
             reads_on_time);
    if (errors == 0 && records_checked > 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
