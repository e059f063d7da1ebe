// Test sequences of tb_bch_top, selected by +test=NAME

localparam logic [31:0] BUILD_VALUE = 32'h0120_08ff;
localparam logic [11:0] COUNTER_ADDRESS[COUNTERS] = '{
    hv_bch_pkg::REG_MESSAGES,
    hv_bch_pkg::REG_CODEWORDS,
    hv_bch_pkg::REG_CORRECTED,
    hv_bch_pkg::REG_FAILED,
    hv_bch_pkg::REG_FRAMING
};
localparam string COUNTER_NAME[COUNTERS] = '{
    "MESSAGES",
    "CODEWORDS",
    "CORRECTED",
    "FAILED",
    "FRAMING"
};

string test_name;
longint seed = 1;
int count = 0;
int resets_done = 0;

// Jobs
function automatic void push_message(int words);
  jobs[MSG_STREAM].push_back('{KIND_WORDS, words, 0, 0});
endfunction

function automatic void push_codeword(int words, int bit_errors, int pattern);
  jobs[CW_STREAM].push_back('{KIND_RECEIVED, words, bit_errors, pattern});
endfunction

function automatic void push_packet(int words);
  jobs[CW_STREAM].push_back('{KIND_WORDS, words, 0, 0});
endfunction

function automatic int random_length();
  case (tb_bch_random(
      8
  ))
    0: return 1;
    1: return 2;
    2: return 15;
    3: return 16;
    4: return 120;
    5: return MAX_MESSAGE_WORDS;
    default: return 1 + tb_bch_random(MAX_MESSAGE_WORDS);
  endcase
endfunction

// A received codeword of random shape: mostly random positions, some first and last bits, some
// parity word and some bursts of eight
function automatic void push_random_codeword(int words);
  int choice = tb_bch_random(10);
  int bit_errors = tb_bch_random(13);
  if (choice < 6) push_codeword(words, bit_errors, PATTERN_RANDOM);
  else if (choice == 6) push_codeword(words, 8, PATTERN_BURST);
  else if (choice == 7) push_codeword(words, bit_errors < 2 ? 2 : bit_errors, PATTERN_ENDS);
  else if (choice == 8) push_codeword(words, bit_errors, PATTERN_PARITY);
  else push_codeword(words, 0, PATTERN_SUBCODE);
endfunction

function automatic void set_flow(int msg_in_gap, int cw_in_gap, int cw_out_stall,
                                 int msg_out_stall);
  gap_percent[MSG_STREAM] = msg_in_gap;
  gap_percent[CW_STREAM] = cw_in_gap;
  cw_out_stall_percent = cw_out_stall;
  msg_out_stall_percent = msg_out_stall;
  enc_timed = cw_out_stall == 0;
  dec_timed = msg_out_stall == 0;
endfunction

// Waiting
task automatic wait_cycles(int cycles);
  repeat (cycles) @(posedge clk);
endtask

task automatic drain();
  int quiet = 0;
  while (quiet < 40) begin
    @(posedge clk);
    quiet = work_pending() ? 0 : quiet + 1;
  end
endtask

// Registers
task automatic apb_access(bit write, logic [11:0] address, logic [31:0] data, logic [3:0] strobe,
                          output logic [31:0] read_data, output bit error);
  apb_request_write = write;
  apb_request_addr = address;
  apb_request_data = data;
  apb_request_strobe = strobe;
  apb_done = 1'b0;
  apb_request = 1'b1;
  wait (apb_done);
  read_data = apb_response_data;
  error = apb_response_error;
  apb_done = 1'b0;
endtask

task automatic reg_write(logic [11:0] address, logic [31:0] data, logic [3:0] strobe = 4'hf,
                         bit error_expected = 1'b0);
  logic [31:0] read_data;
  bit error;
  apb_access(1'b1, address, data, strobe, read_data, error);
  if (error !== error_expected)
    fail($sformatf(
         "write of %h to %h: PSLVERR %b, expected %b", data, address, error, error_expected));
endtask

task automatic reg_read(logic [11:0] address, output logic [31:0] data);
  bit error;
  apb_access(1'b0, address, '0, '0, data, error);
  if (error !== 1'b0) fail($sformatf("read of %h: PSLVERR", address));
endtask

task automatic reg_expect(logic [11:0] address, logic [31:0] expected, string name);
  logic [31:0] data;
  reg_read(address, data);
  if (data !== expected) fail($sformatf("%s reads %h, expected %h", name, data, expected));
endtask

task automatic check_counters();
  for (int counter = 0; counter < COUNTERS; counter++)
    reg_expect(COUNTER_ADDRESS[counter], 32'(tb_bch_counter(counter)), COUNTER_NAME[counter]);
  reg_expect(hv_bch_pkg::REG_IRQ_STATUS, tb_bch_irq_status(), "IRQ_STATUS");
  cover_hit("counters_checked");
endtask

// A counter read during traffic returns every transfer two or more cycles before the setup phase,
// and may return those after it up to the access phase
task automatic check_counter_live(int counter);
  logic [31:0] data;
  longint latest;
  reg_read(COUNTER_ADDRESS[counter], data);
  latest = tb_bch_counter(counter);
  if (longint'(data) < apb_setup_counters[counter] || longint'(data) > latest)
    fail($sformatf(
         "%s reads %0d during traffic, expected %0d to %0d",
         COUNTER_NAME[counter],
         data,
         apb_setup_counters[counter],
         latest
         ));
endtask

// Tests
task automatic test_random();
  int messages = count > 0 ? count : 100;
  set_flow(5 + tb_bch_random(30), 5 + tb_bch_random(30), 10 + tb_bch_random(40), 10 + tb_bch_random(
           40));
  for (int i = 0; i < messages; i++) begin
    int words = random_length();
    if (tb_bch_random(6) == 0) begin
      push_message(MAX_MESSAGE_WORDS);
      push_message(15);
      push_random_codeword(MAX_MESSAGE_WORDS);
      push_random_codeword(15);
    end
    push_message(random_length());
    push_random_codeword(words);
  end
  drain();
endtask

task automatic test_lengths();
  int lengths[$] = '{
      MAX_MESSAGE_WORDS,
      15,
      1,
      1,
      1,
      1,
      1,
      1,
      1,
      1,
      1,
      1,
      2,
      15,
      16,
      17,
      120,
      MAX_MESSAGE_WORDS,
      MAX_MESSAGE_WORDS,
      1,
      MAX_MESSAGE_WORDS,
      15,
      16,
      120,
      2
  };
  set_flow(0, 0, 0, 0);
  foreach (lengths[i]) begin
    push_message(lengths[i]);
    push_codeword(lengths[i], i == 0 ? 0 : tb_bch_random(13), PATTERN_RANDOM);
  end
  drain();
endtask

task automatic test_errors();
  set_flow(10, 10, 0, 0);
  for (int pattern = 0; pattern < PATTERN_SUBCODE; pattern++)
    for (int bit_errors = pattern == PATTERN_ENDS ? 2 : 0; bit_errors <= 12; bit_errors++) begin
      int words = tb_bch_random(4) == 0 ? random_length() : 1 + tb_bch_random(40);
      push_codeword(words, bit_errors, pattern);
      if (bit_errors % 4 == 0) push_message(words);
    end
  push_codeword(1 + tb_bch_random(40), 0, PATTERN_SUBCODE);
  drain();
endtask

task automatic test_subcode();
  int subcodes = 0;
  int lengths[$] = '{1, 16, 120, MAX_MESSAGE_WORDS, 2};
  set_flow(0, 5, 0, 0);
  push_codeword(1 + tb_bch_random(40), tb_bch_random(9), PATTERN_RANDOM);
  foreach (lengths[i]) begin
    push_codeword(lengths[i], 0, PATTERN_SUBCODE);
    push_codeword(1 + tb_bch_random(40), tb_bch_random(9), PATTERN_RANDOM);
    subcodes++;
  end
  drain();
  if (cover_hits["fail_count_0"] != subcodes)
    fail($sformatf(
         "%0d codewords with FAIL and count 0 at msg_out, expected %0d",
         cover_hits["fail_count_0"],
         subcodes
         ));
endtask

task automatic test_framing();
  longint framing_expected = 7;
  set_flow(0, 0, 0, 0);
  push_codeword(20, 3, PATTERN_RANDOM);
  push_packet(1);
  push_codeword(7, 8, PATTERN_RANDOM);
  push_packet(300);
  push_codeword(1, 5, PATTERN_RANDOM);
  push_codeword(120, 0, PATTERN_RANDOM);
  push_packet(1);
  push_packet(1);
  push_codeword(2, 4, PATTERN_RANDOM);
  push_packet(MAX_PACKET_WORDS + 1);
  push_codeword(MAX_MESSAGE_WORDS, 6, PATTERN_RANDOM);
  push_packet(MAX_PACKET_WORDS);
  push_codeword(16, 2, PATTERN_RANDOM);
  push_codeword(15, 7, PATTERN_RANDOM);

  push_message(30);
  push_message(300);
  push_message(1);
  push_message(MAX_MESSAGE_WORDS + 1);
  push_message(MAX_MESSAGE_WORDS);
  push_message(2);
  drain();
  if (tb_bch_counter(COUNTER_FRAMING) != framing_expected)
    fail($sformatf(
         "the model counts %0d framing events, expected %0d",
         tb_bch_counter(
             COUNTER_FRAMING
         ),
         framing_expected
         ));
  reg_expect(hv_bch_pkg::REG_FRAMING, 32'(framing_expected), "FRAMING");
endtask

task automatic test_regs();
  logic [31:0] data;
  bit error;
  logic [11:0] unmapped[$] = '{
      12'h018,
      12'h01c,
      12'h034,
      12'h038,
      12'h040,
      12'h100,
      12'h800,
      12'hffc
  };
  logic [11:0] read_only[$] = '{
      hv_bch_pkg::REG_ID,
      hv_bch_pkg::REG_BUILD,
      hv_bch_pkg::REG_STATUS,
      hv_bch_pkg::REG_MESSAGES,
      hv_bch_pkg::REG_CODEWORDS,
      hv_bch_pkg::REG_CORRECTED,
      hv_bch_pkg::REG_FAILED,
      hv_bch_pkg::REG_FRAMING
  };
  set_flow(10, 10, 0, 0);
  enc_timed = 1'b0;
  dec_timed = 1'b0;
  wait_cycles(3);

  // Reset values
  reg_expect(hv_bch_pkg::REG_ID, hv_bch_pkg::BCH_ID, "ID");
  reg_expect(hv_bch_pkg::REG_BUILD, BUILD_VALUE, "BUILD");
  reg_expect(hv_bch_pkg::REG_STATUS, 0, "STATUS");
  reg_expect(hv_bch_pkg::REG_CONTROL, 0, "CONTROL");
  reg_expect(hv_bch_pkg::REG_IRQ_STATUS, 0, "IRQ_STATUS");
  reg_expect(hv_bch_pkg::REG_IRQ_ENABLE, 0, "IRQ_ENABLE");
  for (int counter = 0; counter < COUNTERS; counter++)
    reg_expect(COUNTER_ADDRESS[counter], 0, COUNTER_NAME[counter]);

  // Unmapped addresses answer with PSLVERR and read zero
  foreach (unmapped[i]) begin
    apb_access(1'b0, unmapped[i], '0, '0, data, error);
    if (error !== 1'b1 || data !== 0)
      fail($sformatf("read of unmapped %h: PSLVERR %b data %h", unmapped[i], error, data));
    reg_write(unmapped[i], 32'hffff_ffff, 4'hf, 1'b1);
  end

  // Writes to read-only registers are ignored without an error
  foreach (read_only[i]) reg_write(read_only[i], 32'hffff_ffff);
  reg_expect(hv_bch_pkg::REG_ID, hv_bch_pkg::BCH_ID, "ID after a write");
  reg_expect(hv_bch_pkg::REG_BUILD, BUILD_VALUE, "BUILD after a write");
  reg_expect(hv_bch_pkg::REG_STATUS, 0, "STATUS after a write");
  for (int counter = 0; counter < COUNTERS; counter++)
    reg_expect(COUNTER_ADDRESS[counter], 0, COUNTER_NAME[counter]);

  // IRQ_ENABLE and its byte strobes
  reg_write(hv_bch_pkg::REG_IRQ_ENABLE, 32'h3, 4'he);
  reg_expect(hv_bch_pkg::REG_IRQ_ENABLE, 0, "IRQ_ENABLE after a write without byte 0");
  reg_write(hv_bch_pkg::REG_IRQ_ENABLE, 32'hffff_ffff);
  reg_expect(hv_bch_pkg::REG_IRQ_ENABLE, 32'h3, "IRQ_ENABLE");
  reg_write(hv_bch_pkg::REG_IRQ_ENABLE, 32'h0);
  reg_expect(hv_bch_pkg::REG_IRQ_ENABLE, 0, "IRQ_ENABLE");

  // STATUS while both outputs are held back, and after they drain
  cw_out_stall_percent  = 100;
  msg_out_stall_percent = 100;
  push_message(20);
  push_codeword(20, 3, PATTERN_RANDOM);
  wait_cycles(60);
  reg_expect(hv_bch_pkg::REG_STATUS, 32'h3, "STATUS with both outputs stalled");
  cover_hit("status_active_seen");
  cw_out_stall_percent  = 0;
  msg_out_stall_percent = 0;
  drain();
  reg_expect(hv_bch_pkg::REG_STATUS, 0, "STATUS after drain");

  // STATUS inside a message and a packet that have not ended
  jobs[MSG_STREAM].push_back('{KIND_WORDS, 40, 0, 0});
  jobs[CW_STREAM].push_back('{KIND_RECEIVED, 40, 0, 0});
  while (!(driver_active[MSG_STREAM] && driver_index[MSG_STREAM] >= 10 &&
             driver_active[CW_STREAM] && driver_index[CW_STREAM] >= 10))
    @(posedge clk);
  gap_percent[MSG_STREAM] = 100;
  gap_percent[CW_STREAM]  = 100;
  wait_cycles(400);
  reg_expect(hv_bch_pkg::REG_STATUS, 32'h3, "STATUS inside a message and a packet");
  gap_percent[MSG_STREAM] = 10;
  gap_percent[CW_STREAM]  = 10;
  drain();
  reg_expect(hv_bch_pkg::REG_STATUS, 0, "STATUS after drain");

  // FAIL and FRAMING status with the interrupt masked, then enabled; W1C
  push_codeword(30, 0, PATTERN_SUBCODE);
  drain();
  reg_expect(hv_bch_pkg::REG_IRQ_STATUS, 32'h1, "IRQ_STATUS after a failed codeword");
  if (irq !== 1'b0) fail("irq high while masked");
  reg_write(hv_bch_pkg::REG_IRQ_ENABLE, 32'h1);
  wait_cycles(2);
  if (irq !== 1'b1) fail("irq low with FAIL set and enabled");
  reg_write(hv_bch_pkg::REG_IRQ_STATUS, 32'h2);
  reg_expect(hv_bch_pkg::REG_IRQ_STATUS, 32'h1, "IRQ_STATUS after a W1C of FRAMING");
  reg_write(hv_bch_pkg::REG_IRQ_STATUS, 32'h1, 4'h2);
  reg_expect(hv_bch_pkg::REG_IRQ_STATUS, 32'h1, "IRQ_STATUS after a W1C without byte 0");
  reg_write(hv_bch_pkg::REG_IRQ_STATUS, 32'h1);
  reg_expect(hv_bch_pkg::REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after a W1C of FAIL");
  if (irq !== 1'b0) fail("irq high after the status was cleared");
  push_packet(1);
  drain();
  reg_expect(hv_bch_pkg::REG_IRQ_STATUS, 32'h2, "IRQ_STATUS after a one-word packet");
  reg_write(hv_bch_pkg::REG_IRQ_ENABLE, 32'h2);
  wait_cycles(2);
  if (irq !== 1'b1) fail("irq low with FRAMING set and enabled");
  reg_write(hv_bch_pkg::REG_IRQ_ENABLE, 32'h3);
  reg_write(hv_bch_pkg::REG_IRQ_STATUS, 32'h3);
  if (irq !== 1'b0) fail("irq high after the status was cleared");

  // Counters after traffic, CLEAR_COUNTERS with and without byte 0
  for (int i = 0; i < 12; i++) begin
    push_message(random_length());
    push_random_codeword(1 + tb_bch_random(60));
  end
  push_packet(1);
  drain();
  check_counters();
  reg_write(hv_bch_pkg::REG_CONTROL, 32'h1, 4'he);
  check_counters();
  if (tb_bch_counter(COUNTER_MESSAGES) == 0) fail("no message counted before the clear");
  reg_write(hv_bch_pkg::REG_CONTROL, 32'h1);
  reg_expect(hv_bch_pkg::REG_CONTROL, 0, "CONTROL");
  for (int counter = 0; counter < COUNTERS; counter++)
    reg_expect(COUNTER_ADDRESS[counter], 0, COUNTER_NAME[counter]);

  // Clears and W1C in the middle of traffic, with the interrupt pin checked in every cycle
  gap_percent[MSG_STREAM] = 0;
  gap_percent[CW_STREAM]  = 0;
  for (int i = 0; i < 16; i++) begin
    push_message(1 + tb_bch_random(20));
    push_random_codeword(1 + tb_bch_random(20));
    if (i % 3 == 0) push_packet(1);
  end
  while (jobs[CW_STREAM].size() > 0 || driver_active[CW_STREAM] || tb_bch_pending_msg_out() > 0)
    begin
    wait_cycles(tb_bch_random(30));
    case (tb_bch_random(
        3
    ))
      0: reg_write(hv_bch_pkg::REG_CONTROL, 32'h1);
      1: reg_write(hv_bch_pkg::REG_IRQ_STATUS, 1 + tb_bch_random(3));
      default: reg_write(hv_bch_pkg::REG_IRQ_ENABLE, tb_bch_random(4));
    endcase
  end
  drain();
endtask

task automatic test_reset();
  int resets = count > 0 ? count : 10;
  logic [31:0] data;
  bit error;
  set_flow(10 + tb_bch_random(20), 10 + tb_bch_random(20), 10 + tb_bch_random(30),
           10 + tb_bch_random(30));
  for (int round = 0; round < resets; round++) begin
    for (int i = 0; i < 6; i++) begin
      push_message(random_length());
      push_random_codeword(random_length());
    end
    wait_cycles(50 + tb_bch_random(1500));
    if (work_pending()) cover_hit("reset_in_traffic");
    @(posedge clk);
    reset_cycles = 1 + tb_bch_random(5);
    wait (!rst_n);
    if (jobs[MSG_STREAM].size() == 0) push_message(random_length());
    if (jobs[CW_STREAM].size() == 0) push_random_codeword(random_length());
    apb_access(1'b0, hv_bch_pkg::REG_ID, '0, '0, data, error);
    resets_done++;
    if (data !== hv_bch_pkg::BCH_ID || error !== 1'b0)
      fail($sformatf("ID read just after reset: %h, PSLVERR %b", data, error));
    if (apb_setup_cycle != reset_release_cycle)
      fail($sformatf(
           "APB setup in cycle %0d, reset ended in cycle %0d", apb_setup_cycle, reset_release_cycle
           ));
    for (int counter = 0; counter < COUNTERS; counter++) check_counter_live(counter);
    reg_expect(hv_bch_pkg::REG_IRQ_ENABLE, 0, "IRQ_ENABLE after reset");
  end
  drain();
  if (reset_first_transfers != 2 * resets_done)
    fail($sformatf(
         "%0d transfers in the first cycle after %0d resets, expected two each",
         reset_first_transfers,
         resets_done
         ));
endtask

task automatic test_utilization();
  int  codewords = count > 0 ? count : 40;
  real fraction;
  set_flow(0, 0, 0, 0);
  for (int i = 0; i < codewords; i++) push_codeword(120, tb_bch_random(13), PATTERN_RANDOM);
  drain();
  fraction = real'(cw_in_transfers) / real'(cw_in_last - cw_in_first + 1);
  $display("utilization: %0d cw_in transfers in %0d cycles, %0.2f%%", cw_in_transfers,
           cw_in_last - cw_in_first + 1, 100.0 * fraction);
  if (fraction < 0.98) fail("cw_in utilization below 98%");
endtask

task automatic test_short();
  int  codewords = count > 0 ? count : 40;
  real rate;
  set_flow(0, 0, 0, 0);
  cw_in_spacing_watch = 1'b1;
  for (int i = 0; i < codewords; i++)
    push_codeword(1 + tb_bch_random(int'(SPACING) - 2), tb_bch_random(9), PATTERN_RANDOM);
  drain();
  rate = real'(dec_end_last - dec_end_first) / real'(dec_ends - 1);
  $display("short codewords: %0d codewords, one per %0.2f cycles", dec_ends, rate);
  if (rate > real'(SPACING)) fail("short codewords taken at fewer than one per 16 cycles");
endtask

task automatic test_encoder();
  int lengths[$];
  set_flow(0, 0, 0, 0);
  for (int words = 2; words <= MAX_MESSAGE_WORDS; words++) lengths.push_back(words);
  lengths.shuffle();
  foreach (lengths[i]) push_message(lengths[i]);
  drain();
  $display("encoder: %0d messages, msg_in_tready low in %0d cycles", enc_ends, enc_holds);
  if (enc_holds != enc_ends) fail("msg_in_tready not low exactly one cycle per message");
endtask

// Holds of msg_out from the first decoded word of back-to-back codewords, with enough codewords
// queued that cw_in still offers words after the release. Through a hold of LONG_HOLD cycles the
// decoder would take in more words than a buffer of its size holds, so cw_in must stop.
localparam longint LONG_HOLD = 4000;

task automatic hold_once(int words, longint length);
  longint codewords = (length + decoder_latency) / SPACING + 16;
  longint ends_before = dec_ends;
  longint out_before = tb_bch_counter(COUNTER_CODEWORDS);
  longint taken;
  longint delivered;
  hold_length = length;
  hold_start = -1;
  hold_end = -1;
  hold_first_offer = -1;
  hold_stop = -1;
  hold_resume = -1;
  hold_owed_most = 0;
  hold_armed = 1'b1;
  for (int i = 0; i < int'(codewords); i++) push_codeword(words, (7 * i) % 12, PATTERN_RANDOM);
  drain();

  taken = dec_ends - ends_before;
  delivered = tb_bch_counter(COUNTER_CODEWORDS) - out_before;
  $display("hold: %0d codewords owed at most, %0d taken and %0d out", hold_owed_most, taken,
           delivered);
  if (hold_stop >= 0)
    $display(
        "hold: cw_in stopped in cycle %0d after %0d codewords, took words again in cycle %0d",
        hold_stop,
        hold_stop_ends - ends_before,
        hold_resume
    );
  else $display("hold: cw_in never stopped, took words again in cycle %0d", hold_resume);
  if (hold_first_offer != hold_start)
    fail($sformatf(
         "first decoded word of the hold offered in cycle %0d, due in cycle %0d",
         hold_first_offer,
         hold_start
         ));
  if (taken != codewords || delivered != codewords)
    fail($sformatf(
         "%0d codewords on cw_in and %0d on msg_out, expected %0d", taken, delivered, codewords));
  if (hold_stop >= 0) cover_hit("cw_in_hold_stop");
  else if (length >= LONG_HOLD)
    fail($sformatf("cw_in took words through a hold of %0d cycles", length));
  if (hold_resume < 0) fail("cw_in took no word after the hold");
endtask

task automatic test_hold();
  longint holds[$] = '{200, 250, 300, 400, LONG_HOLD};
  int sizes[$] = '{1, 5, 15};
  set_flow(0, 0, 0, 0);
  dec_timed = 1'b0;
  foreach (sizes[s]) foreach (holds[h]) hold_once(sizes[s], holds[h]);
endtask

// Figures and cover points of every run
function automatic void report();
  $display("cycles %0d, cw_out words checked %0d, msg_out words checked %0d", cycle,
           checked_cw_out, checked_msg_out);
  if (dec_latency_min >= 0)
    $display(
        "decoder latency: min %0d max %0d over %0d codewords",
        dec_latency_min,
        dec_latency_max,
        dec_ends
    );
  if (dec_latency_min >= 0 && dec_timed) $display("decoder latency checked, msg_out always ready");
  if (dec_latency_min >= 0 && !dec_timed) $display("decoder data only, msg_out stalls");
  if (enc_word_latency_min >= 0)
    $display(
        "encoder latency: words min %0d max %0d, parity min %0d max %0d over %0d messages",
        enc_word_latency_min,
        enc_word_latency_max,
        enc_parity_latency_min,
        enc_parity_latency_max,
        enc_ends
    );
  if (enc_word_latency_min >= 0 && enc_timed)
    $display("encoder latency checked, cw_out always ready");
  if (enc_word_latency_min >= 0 && !enc_timed) $display("encoder data only, cw_out stalls");
  foreach (cover_names[n]) $display("cover %s %0d", cover_names[n], cover_hits[cover_names[n]]);
endfunction

initial begin
  automatic longint max_cycles = 2_000_000;
  if (!$value$plusargs("test=%s", test_name)) $fatal(1, "no +test=NAME");
  void'($value$plusargs("seed=%d", seed));
  void'($value$plusargs("count=%d", count));
  trace = $test$plusargs("trace");
  void'($value$plusargs("error_limit=%d", error_limit));
  void'($value$plusargs("max_cycles=%d", max_cycles));
  tb_bch_init(seed);
  decoder_latency = longint'(tb_bch_decoder_latency());
  set_flow(0, 0, 0, 0);
  $display("test %s seed %0d", test_name, seed);
  fork
    begin
      wait (cycle > max_cycles);
      $fatal(1, "test did not end within %0d cycles", max_cycles);
    end
  join_none
  wait (rst_n);
  case (test_name)
    "random": test_random();
    "lengths": test_lengths();
    "errors": test_errors();
    "subcode": test_subcode();
    "framing": test_framing();
    "regs": test_regs();
    "reset": test_reset();
    "utilization": test_utilization();
    "short": test_short();
    "encoder": test_encoder();
    "hold": test_hold();
    default: $fatal(1, "unknown test %s", test_name);
  endcase
  check_counters();
  reg_expect(hv_bch_pkg::REG_STATUS, 0, "STATUS at the end");
  report();
  if (checked_cw_out + checked_msg_out == 0) fail("no word was checked");
  if (errors > 0) $fatal(1, "%0d errors", errors);
  $display("PASS");
  $finish;
end
