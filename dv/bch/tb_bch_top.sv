// Top-level testbench of the BCH outer codec against the C++ reference model
module tb_bch_top;
  import hv_pkg::APB_ADDR_W;
  import hv_pkg::APB_DATA_W;
  import hv_bch_pkg::WORD_W;
  import hv_bch_pkg::USER_W;

  // Reference model and stimulus
  import "DPI-C" function void tb_bch_init(input longint seed);
  import "DPI-C" function int tb_bch_random(input int range);
  import "DPI-C" function int tb_bch_decoder_latency();
  import "DPI-C" function void tb_bch_reset();
  import "DPI-C" function void tb_bch_msg_in(
    input bit [WORD_W-1:0] data,
    input bit last
  );
  import "DPI-C" function int tb_bch_cw_out(
    output bit [WORD_W-1:0] data,
    output bit last,
    output int user
  );
  import "DPI-C" function void tb_bch_cw_in(
    input bit [WORD_W-1:0] data,
    input bit last
  );
  import "DPI-C" function int tb_bch_msg_out(
    output bit [WORD_W-1:0] data,
    output bit last,
    output int user
  );
  import "DPI-C" function longint tb_bch_counter(input int which);
  import "DPI-C" function void tb_bch_clear_counters();
  import "DPI-C" function int tb_bch_irq_status();
  import "DPI-C" function void tb_bch_irq_clear(input int mask);
  import "DPI-C" function int tb_bch_pending_cw_out();
  import "DPI-C" function int tb_bch_pending_msg_out();
  import "DPI-C" function int tb_bch_build(
    input  int stream,
    input  int kind,
    input  int words,
    input  int errors,
    input  int pattern,
    output int outcome
  );
  import "DPI-C" function void tb_bch_word(
    input int stream,
    input int index,
    output bit [WORD_W-1:0] data
  );

  // Streams, jobs and knobs
  localparam int MSG_STREAM = 0;
  localparam int CW_STREAM = 1;
  localparam int STREAMS = 2;

  localparam int KIND_WORDS = 0;
  localparam int KIND_RECEIVED = 1;

  localparam int PATTERN_RANDOM = 0;
  localparam int PATTERN_BURST = 1;
  localparam int PATTERN_ENDS = 2;
  localparam int PATTERN_PARITY = 3;
  localparam int PATTERN_SUBCODE = 4;

  localparam int COUNTER_MESSAGES = 0;
  localparam int COUNTER_CODEWORDS = 1;
  localparam int COUNTER_FRAMING = 4;
  localparam int COUNTERS = 5;

  localparam int MAX_MESSAGE_WORDS = 255;
  localparam int MAX_PACKET_WORDS = 256;
  localparam longint SPACING = 16;
  localparam longint ENCODER_LATENCY = 1;
  localparam longint WATCHDOG_CYCLES = 5000;

  typedef struct {
    int kind;
    int words;
    int errors;
    int pattern;
  } job_t;

  job_t jobs[STREAMS][$];

  // Percent of cycles with a bubble on each input and a stall on each output
  int gap_percent[STREAMS];
  int cw_out_stall_percent;
  int msg_out_stall_percent;

  // Clock, reset and DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;

  always #5 clk = !clk;

  logic msg_in_tvalid = 1'b0;
  logic msg_in_tready;
  logic [WORD_W-1:0] msg_in_tdata = '0;
  logic msg_in_tlast = 1'b0;
  logic cw_out_tvalid;
  logic cw_out_tready = 1'b0;
  logic [WORD_W-1:0] cw_out_tdata;
  logic cw_out_tlast;
  logic cw_in_tvalid = 1'b0;
  logic cw_in_tready;
  logic [WORD_W-1:0] cw_in_tdata = '0;
  logic cw_in_tlast = 1'b0;
  logic msg_out_tvalid;
  logic msg_out_tready = 1'b0;
  logic [WORD_W-1:0] msg_out_tdata;
  logic msg_out_tlast;
  logic [USER_W-1:0] msg_out_tuser;
  logic [APB_ADDR_W-1:0] paddr = '0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [APB_DATA_W-1:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  hv_bch_top u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .msg_in_tvalid (msg_in_tvalid),
      .msg_in_tready (msg_in_tready),
      .msg_in_tdata  (msg_in_tdata),
      .msg_in_tlast  (msg_in_tlast),
      .cw_out_tvalid (cw_out_tvalid),
      .cw_out_tready (cw_out_tready),
      .cw_out_tdata  (cw_out_tdata),
      .cw_out_tlast  (cw_out_tlast),
      .cw_in_tvalid  (cw_in_tvalid),
      .cw_in_tready  (cw_in_tready),
      .cw_in_tdata   (cw_in_tdata),
      .cw_in_tlast   (cw_in_tlast),
      .msg_out_tvalid(msg_out_tvalid),
      .msg_out_tready(msg_out_tready),
      .msg_out_tdata (msg_out_tdata),
      .msg_out_tlast (msg_out_tlast),
      .msg_out_tuser (msg_out_tuser),
      .paddr         (paddr),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .pprot         (pprot),
      .prdata        (prdata),
      .pready        (pready),
      .pslverr       (pslverr),
      .irq           (irq)
  );

  // Errors and figures
  int errors = 0;
  int error_limit = 20;
  bit trace = 1'b0;
  longint decoder_latency;
  bit dec_timed;
  bit enc_timed;
  longint dec_latency_min = -1;
  longint dec_latency_max = -1;
  longint enc_word_latency_min = -1;
  longint enc_word_latency_max = -1;
  longint enc_parity_latency_min = -1;
  longint enc_parity_latency_max = -1;
  longint enc_holds = 0;
  longint enc_ends = 0;
  longint cw_in_transfers = 0;
  longint cw_in_first = -1;
  longint cw_in_last = -1;
  longint dec_end_first = -1;
  longint dec_end_last = -1;
  longint dec_ends = 0;
  longint checked_cw_out = 0;
  longint checked_msg_out = 0;

  function automatic void fail(string message);
    errors++;
    $display("ERROR: cycle %0d: %s", cycle, message);
    if (errors >= error_limit) $fatal(1, "too many errors");
  endfunction

  function automatic void note_range(longint value, ref longint low, ref longint high);
    if (low < 0 || value < low) low = value;
    if (high < 0 || value > high) high = value;
  endfunction

  // Cover points
  string cover_names[$] = '{
      "corrected_0",
      "corrected_1",
      "corrected_2",
      "corrected_3",
      "corrected_4",
      "corrected_5",
      "corrected_6",
      "corrected_7",
      "corrected_8",
      "fail_count_0",
      "fail_count_nonzero",
      "framing_outcome",
      "framing_one_word_packet",
      "framing_cut_packet",
      "framing_cut_message",
      "enc_words_1",
      "enc_words_255",
      "dec_words_1",
      "dec_words_255",
      "msg_out_stall_inside",
      "cw_in_spacing_hold",
      "cw_in_hold_stop",
      "counters_checked",
      "status_active_seen",
      "irq_raised",
      "reset_in_traffic"
  };
  int cover_hits[string];

  function automatic void cover_hit(string name);
    if (!cover_hits.exists(name)) $fatal(1, "cover point %s is not in the test plan", name);
    cover_hits[name]++;
  endfunction

  initial foreach (cover_names[n]) cover_hits[cover_names[n]] = 0;

  // Stream drivers
  bit driver_active[STREAMS];
  int driver_length[STREAMS];
  int driver_index[STREAMS];
  job_t driver_job[STREAMS];

  // Cycles of reset still to come, starting with the reset at time zero
  int reset_cycles = 4;
  longint reset_release_cycle = -1;
  int reset_first_transfers = 0;

  // APB requests from the tests, served by the cycle process
  bit apb_request = 1'b0;
  bit apb_done = 1'b0;
  bit apb_request_write;
  logic [APB_ADDR_W-1:0] apb_request_addr;
  logic [APB_DATA_W-1:0] apb_request_data;
  logic [3:0] apb_request_strobe;
  logic [APB_DATA_W-1:0] apb_response_data;
  bit apb_response_error;
  longint apb_setup_cycle;
  longint apb_setup_counters[COUNTERS];
  longint apb_earlier_counters[COUNTERS];
  int apb_phase = 0;

  // Monitor state
  bit first_after_reset = 1'b0;
  int msg_in_words = 0;
  int cw_in_words = 0;
  int cw_out_words = 0;
  int msg_out_words = 0;
  bit enc_end_previous = 1'b0;
  longint enc_expected[$];
  bit enc_expected_parity[$];
  longint dec_expected[$];
  longint idle_cycles = 0;
  logic [1:0] irq_enable_shadow = '0;
  bit irq_expected = 1'b0;
  bit irq_expected_valid = 1'b0;
  bit cw_out_held = 1'b0;
  logic [WORD_W-1:0] cw_out_held_data;
  logic cw_out_held_last;
  bit msg_out_held = 1'b0;
  logic [WORD_W-1:0] msg_out_held_data;
  logic msg_out_held_last;
  logic [USER_W-1:0] msg_out_held_user;
  bit cw_in_spacing_watch = 1'b0;
  bit msg_out_early = 1'b0;
  longint cw_in_blocked = 0;

  // A hold of msg_out_tready, armed by a test, starts in the cycle in which the first decoded word
  // of the next codeword on cw_in is due on msg_out
  bit hold_armed = 1'b0;
  longint hold_length = 0;
  longint hold_start = -1;
  longint hold_end = -1;
  longint hold_first_offer = -1;
  longint hold_stop = -1;
  longint hold_stop_ends = 0;
  longint hold_resume = -1;
  int hold_owed_most = 0;

  function automatic bit work_pending();
    return jobs[MSG_STREAM].size() > 0 || jobs[CW_STREAM].size() > 0 || driver_active[MSG_STREAM] ||
        driver_active[CW_STREAM] || tb_bch_pending_cw_out() > 0 || tb_bch_pending_msg_out() > 0 ||
        apb_request;
  endfunction

  // Outputs in reset and unknown values
  function automatic void check_reset_outputs();
    if (msg_in_tready !== 1'b0 || cw_in_tready !== 1'b0 || cw_out_tvalid !== 1'b0 ||
        msg_out_tvalid !== 1'b0 || pready !== 1'b0 || irq !== 1'b0)
      fail($sformatf(
           "in reset: msg_in_tready %b cw_in_tready %b cw_out_tvalid %b msg_out_tvalid %b pready %b irq %b",
           msg_in_tready,
           cw_in_tready,
           cw_out_tvalid,
           msg_out_tvalid,
           pready,
           irq
           ));
  endfunction

  function automatic void check_known();
    if ($isunknown({msg_in_tready, cw_in_tready, cw_out_tvalid, msg_out_tvalid, pready, irq}))
      fail("a control output is unknown");
    if (cw_out_tvalid === 1'b1 && $isunknown({cw_out_tdata, cw_out_tlast}))
      fail("cw_out payload is unknown");
    if (msg_out_tvalid === 1'b1 && $isunknown({msg_out_tdata, msg_out_tlast, msg_out_tuser}))
      fail("msg_out payload is unknown");
    if (psel && penable && pready === 1'b1 && $isunknown({prdata, pslverr}))
      fail("APB response is unknown");
  endfunction

  // AXI-Stream: a word offered and not taken stays, unchanged
  function automatic void check_outputs_held();
    if (cw_out_held && (cw_out_tvalid !== 1'b1 || cw_out_tdata !== cw_out_held_data ||
        cw_out_tlast !== cw_out_held_last))
      fail("cw_out dropped or changed a word that was not taken");
    if (msg_out_held && (msg_out_tvalid !== 1'b1 || msg_out_tdata !== msg_out_held_data ||
        msg_out_tlast !== msg_out_held_last || msg_out_tuser !== msg_out_held_user))
      fail("msg_out dropped or changed a word that was not taken");
    cw_out_held = cw_out_tvalid && !cw_out_tready;
    cw_out_held_data = cw_out_tdata;
    cw_out_held_last = cw_out_tlast;
    msg_out_held = msg_out_tvalid && !msg_out_tready;
    msg_out_held_data = msg_out_tdata;
    msg_out_held_last = msg_out_tlast;
    msg_out_held_user = msg_out_tuser;
  endfunction

  // Encoder side
  function automatic void monitor_msg_in();
    bit ends;
    tb_bch_msg_in(msg_in_tdata, msg_in_tlast);
    msg_in_words++;
    ends = 1'b0;
    if (msg_in_words <= MAX_MESSAGE_WORDS) begin
      enc_expected.push_back(cycle + ENCODER_LATENCY);
      enc_expected_parity.push_back(1'b0);
      if (msg_in_tlast || msg_in_words == MAX_MESSAGE_WORDS) begin
        ends = 1'b1;
        enc_expected.push_back(cycle + ENCODER_LATENCY + 1);
        enc_expected_parity.push_back(1'b1);
        enc_ends++;
        if (!msg_in_tlast) cover_hit("framing_cut_message");
      end
    end
    enc_end_previous = ends;
    if (msg_in_tlast) msg_in_words = 0;
  endfunction

  function automatic void monitor_cw_out();
    logic [WORD_W-1:0] data;
    bit last;
    int user;
    longint offered;
    bit parity;
    if (tb_bch_cw_out(data, last, user) == 0) begin
      fail($sformatf(
           "cw_out word %h last %b that the model does not expect", cw_out_tdata, cw_out_tlast));
      return;
    end
    checked_cw_out++;
    if (cw_out_tdata !== data || cw_out_tlast !== last)
      fail($sformatf(
           "cw_out word %0d: got %h last %b, expected %h last %b",
           cw_out_words,
           cw_out_tdata,
           cw_out_tlast,
           data,
           last
           ));
    if (enc_expected.size() == 0) fail("cw_out word without a msg_in word before it");
    else begin
      offered = enc_expected.pop_front();
      parity  = enc_expected_parity.pop_front();
      if (parity)
        note_range(cycle - offered + ENCODER_LATENCY + 1, enc_parity_latency_min,
                   enc_parity_latency_max);
      else
        note_range(cycle - offered + ENCODER_LATENCY, enc_word_latency_min, enc_word_latency_max);
      if (enc_timed && cycle != offered)
        fail($sformatf(
             "cw_out %s word transferred in cycle %0d, expected in cycle %0d",
             parity ? "parity" : "information",
             cycle,
             offered
             ));
    end
    cw_out_words++;
    if (cw_out_tlast) begin
      if (cw_out_words == 2) cover_hit("enc_words_1");
      if (cw_out_words == MAX_MESSAGE_WORDS + 1) cover_hit("enc_words_255");
      cw_out_words = 0;
    end
  endfunction

  // Decoder side
  function automatic void monitor_cw_in();
    bit ends;
    tb_bch_cw_in(cw_in_tdata, cw_in_tlast);
    cw_in_transfers++;
    if (cw_in_first < 0) cw_in_first = cycle;
    cw_in_last = cycle;
    cw_in_words++;
    ends = 1'b0;
    if (cw_in_words == 1 && cw_in_tlast) cover_hit("framing_one_word_packet");
    else if (cw_in_words <= MAX_PACKET_WORDS && (cw_in_tlast || cw_in_words == MAX_PACKET_WORDS)) begin
      ends = 1'b1;
      if (!cw_in_tlast) cover_hit("framing_cut_packet");
    end
    if (trace)
      $display(
          "trace: cycle %0d cw_in word %0d last %b ends %b", cycle, cw_in_words, cw_in_tlast, ends
      );
    if (ends) begin
      if (dec_end_last >= 0 && cycle - dec_end_last < SPACING)
        fail($sformatf(
             "last words of two codewords taken %0d cycles apart, fewer than %0d",
             cycle - dec_end_last,
             SPACING
             ));
      if (dec_end_first < 0) dec_end_first = cycle;
      dec_end_last = cycle;
      dec_ends++;
      dec_expected.push_back(cycle + decoder_latency);
    end
    if (cw_in_tlast) cw_in_words = 0;
  endfunction

  function automatic void monitor_msg_out();
    logic [WORD_W-1:0] data;
    bit last;
    int user;
    longint expected;
    if (tb_bch_msg_out(data, last, user) == 0) begin
      fail($sformatf(
           "msg_out word %h last %b user %h that the model does not expect",
           msg_out_tdata,
           msg_out_tlast,
           msg_out_tuser
           ));
      return;
    end
    checked_msg_out++;
    if (msg_out_tdata !== data || msg_out_tlast !== last || msg_out_tuser !== USER_W'(user))
      fail($sformatf(
           "msg_out word %0d: got %h last %b user %h, expected %h last %b user %h",
           msg_out_words,
           msg_out_tdata,
           msg_out_tlast,
           msg_out_tuser,
           data,
           last,
           USER_W'(user)
           ));
    msg_out_words++;
    if (trace && msg_out_tlast)
      $display(
          "trace: cycle %0d msg_out last word %0d user %h", cycle, msg_out_words, msg_out_tuser
      );
    if (!msg_out_tlast) return;
    if (dec_expected.size() == 0) fail("msg_out codeword without a codeword on cw_in");
    else begin
      expected = dec_expected.pop_front();
      note_range(cycle - expected + decoder_latency, dec_latency_min, dec_latency_max);
      if (dec_timed && cycle != expected)
        fail($sformatf(
             "msg_out last word transferred in cycle %0d, expected in cycle %0d (parity in %0d)",
             cycle,
             expected,
             expected - decoder_latency
             ));
    end
    if (msg_out_tuser[5]) cover_hit("framing_outcome");
    else if (msg_out_tuser[4])
      cover_hit(msg_out_tuser[3:0] == 0 ? "fail_count_0" : "fail_count_nonzero");
    else if (msg_out_tuser[3:0] <= 8) cover_hit($sformatf("corrected_%0d", msg_out_tuser[3:0]));
    if (msg_out_words == 1) cover_hit("dec_words_1");
    if (msg_out_words == MAX_MESSAGE_WORDS) cover_hit("dec_words_255");
    msg_out_words = 0;
  endfunction

  // Register side effects on the model, at the access phase of a write
  function automatic bit apb_write_to(logic [APB_ADDR_W-1:0] address, int field);
    return psel && penable && pready === 1'b1 && pwrite && paddr == address && pstrb[0] &&
        pwdata[field];
  endfunction

  // Drivers
  function automatic void next_word(int stream, output logic [WORD_W-1:0] data, output logic last);
    tb_bch_word(stream, driver_index[stream], data);
    last = driver_index[stream] == driver_length[stream] - 1;
  endfunction

  function automatic void drive_stream(int stream, bit valid, bit ready, bit reset_next, bit first,
                                       inout logic next_valid, inout logic [WORD_W-1:0] next_data,
                                       inout logic next_last);
    int outcome;
    if (valid && ready) begin
      driver_index[stream]++;
      if (driver_index[stream] == driver_length[stream]) driver_active[stream] = 1'b0;
    end
    if (reset_next) begin
      driver_active[stream] = 1'b0;
      next_valid = 1'b0;
      return;
    end
    if (valid && !ready) return;
    if (!driver_active[stream] && jobs[stream].size() > 0) begin
      driver_job[stream] = jobs[stream].pop_front();
      driver_length[stream] = tb_bch_build(
          stream,
          driver_job[stream].kind,
          driver_job[stream].words,
          driver_job[stream].errors,
          driver_job[stream].pattern,
          outcome
      );
      if (driver_job[stream].kind == KIND_RECEIVED) begin
        if (driver_job[stream].pattern == PATTERN_SUBCODE ? outcome != 'h10 :
            driver_job[stream].errors <= 8 && outcome != driver_job[stream].errors)
          fail($sformatf(
               "model outcome %h for a codeword of %0d words with %0d errors in pattern %0d",
               outcome,
               driver_job[stream].words,
               driver_job[stream].errors,
               driver_job[stream].pattern
               ));
      end
      driver_index[stream]  = 0;
      driver_active[stream] = driver_length[stream] > 0;
    end
    if (driver_active[stream] && (first || tb_bch_random(100) >= gap_percent[stream])) begin
      next_word(stream, next_data, next_last);
      next_valid = 1'b1;
    end else begin
      next_valid = 1'b0;
    end
  endfunction

  // One process per clock edge: it samples every port as it was in the cycle that ends, updates the
  // model in the order of the register rules, and drives the next cycle
  always @(posedge clk) begin
    bit reset_next;
    bit first;
    bit msg_in_valid;
    bit cw_in_valid;
    bit any_transfer;
    bit hold_next;
    logic next_valid;
    logic [WORD_W-1:0] next_data;
    logic next_last;

    cycle++;
    msg_in_valid = msg_in_tvalid;
    cw_in_valid  = cw_in_tvalid;
    any_transfer = 1'b0;

    if (!rst_n) begin
      check_reset_outputs();
      tb_bch_reset();
      msg_in_words = 0;
      cw_in_words = 0;
      cw_out_words = 0;
      msg_out_words = 0;
      enc_end_previous = 1'b0;
      enc_expected.delete();
      enc_expected_parity.delete();
      dec_expected.delete();
      dec_end_last = -1;
      irq_enable_shadow = '0;
      irq_expected = 1'b0;
      irq_expected_valid = 1'b0;
      cw_out_held = 1'b0;
      msg_out_held = 1'b0;
      apb_phase = 0;
    end else begin
      check_known();
      check_outputs_held();

      // Interrupt pin against the model's status of the cycle before
      if (irq_expected_valid && irq !== irq_expected)
        fail($sformatf("irq %b, expected %b", irq, irq_expected));

      // Encoder holds: with cw_out always ready, msg_in_tready is low exactly in the cycle after a
      // message ends
      if (enc_timed && msg_in_tready !== !enc_end_previous)
        fail($sformatf(
             "msg_in_tready %b in the cycle after %s",
             msg_in_tready,
             enc_end_previous ? "a message's last word" : "a cycle that ended no message"
             ));
      if (msg_in_tready === 1'b0) enc_holds++;
      enc_end_previous = 1'b0;
      if (first_after_reset && (msg_in_tready !== 1'b1 || cw_in_tready !== 1'b1))
        fail("msg_in or cw_in not ready in the first cycle after reset");

      if (apb_write_to(
              hv_bch_pkg::REG_IRQ_STATUS, 0
          ) || apb_write_to(
              hv_bch_pkg::REG_IRQ_STATUS, 1
          ))
        tb_bch_irq_clear(int'(pwdata[1:0]));

      if (first_after_reset)
        reset_first_transfers += int'(msg_in_tvalid && msg_in_tready) +
            int'(cw_in_tvalid && cw_in_tready);
      if (msg_in_tvalid && msg_in_tready) begin
        monitor_msg_in();
        any_transfer = 1'b1;
      end
      if (cw_out_tvalid && cw_out_tready) begin
        monitor_cw_out();
        any_transfer = 1'b1;
      end
      if (cw_in_tvalid && cw_in_tready) begin
        monitor_cw_in();
        any_transfer = 1'b1;
      end
      if (cw_in_spacing_watch && cw_in_tvalid && !cw_in_tready) cover_hit("cw_in_spacing_hold");
      if (msg_out_tvalid && msg_out_tready) begin
        monitor_msg_out();
        any_transfer = 1'b1;
      end else if (msg_out_tvalid && msg_out_words > 0) begin
        cover_hit("msg_out_stall_inside");
      end

      // A word may be offered on msg_out only once its codeword has ended on cw_in
      if (msg_out_tvalid === 1'b1 && msg_out_tready !== 1'b1 && tb_bch_pending_msg_out() == 0) begin
        if (!msg_out_early)
          fail($sformatf(
               "msg_out offers word %h last %b of a codeword that has not ended on cw_in",
               msg_out_tdata,
               msg_out_tlast
               ));
        msg_out_early = 1'b1;
      end else begin
        msg_out_early = 1'b0;
      end

      // Held msg_out
      if (hold_armed && cw_in_tvalid && cw_in_tready) begin
        hold_armed = 1'b0;
        hold_start = cycle + decoder_latency + longint'(driver_length[CW_STREAM] == 2);
        hold_end   = hold_start + hold_length;
        $display("hold: W %0d, msg_out held for %0d cycles from cycle %0d",
                 driver_length[CW_STREAM] - 1, hold_length, hold_start);
      end
      if (hold_start >= 0 && hold_first_offer < 0 && msg_out_tvalid) hold_first_offer = cycle;
      cw_in_blocked = cw_in_tvalid && !cw_in_tready ? cw_in_blocked + 1 : 0;
      if (cycle >= hold_start && cycle < hold_end && dec_expected.size() > hold_owed_most)
        hold_owed_most = dec_expected.size();
      if (hold_stop < 0 && cw_in_blocked == SPACING && cycle - SPACING + 1 >= hold_start &&
          cycle - SPACING + 1 < hold_end) begin
        hold_stop = cycle - SPACING + 1;
        hold_stop_ends = dec_ends;
      end
      if (hold_end >= 0 && hold_resume < 0 && cycle >= hold_end && cw_in_tvalid && cw_in_tready)
        hold_resume = cycle;

      if (apb_write_to(hv_bch_pkg::REG_CONTROL, hv_bch_pkg::CONTROL_CLEAR_COUNTERS))
        tb_bch_clear_counters();
      if (psel && penable && pready === 1'b1 && pwrite && paddr == hv_bch_pkg::REG_IRQ_ENABLE &&
          pstrb[0])
        irq_enable_shadow = pwdata[1:0];
      irq_expected = |(2'(tb_bch_irq_status()) & irq_enable_shadow);
      if (trace && irq_expected != irq)
        $display(
            "trace: cycle %0d irq status %0d enable %0d",
            cycle,
            tb_bch_irq_status(),
            irq_enable_shadow
        );
      irq_expected_valid = 1'b1;
      if (irq_expected) cover_hit("irq_raised");
    end

    // APB
    if (psel && penable) begin
      if (!rst_n) begin
        apb_phase <= 0;
      end else if (pready === 1'b1) begin
        if (trace)
          $display(
              "trace: cycle %0d APB %s %h data %h strobe %h error %b",
              cycle,
              pwrite ? "write" : "read",
              paddr,
              pwrite ? pwdata : prdata,
              pstrb,
              pslverr
          );
        apb_response_data = prdata;
        apb_response_error = pslverr;
        apb_request = 1'b0;
        apb_done = 1'b1;
        any_transfer = 1'b1;
      end else begin
        fail("APB access phase with a wait state");
      end
    end

    // Watchdog
    if (any_transfer || !work_pending()) idle_cycles = 0;
    else idle_cycles++;
    if (idle_cycles > WATCHDOG_CYCLES) $fatal(1, "no transfer for %0d cycles", idle_cycles);

    // Next cycle
    hold_next = cycle + 1 >= hold_start && cycle + 1 < hold_end;
    if (reset_cycles > 0) begin
      reset_cycles--;
      reset_next = 1'b1;
    end else begin
      reset_next = 1'b0;
    end
    first = !rst_n && !reset_next;
    first_after_reset = first;
    if (first) reset_release_cycle = cycle + 1;
    rst_n <= !reset_next;

    next_valid = msg_in_tvalid;
    next_data  = msg_in_tdata;
    next_last  = msg_in_tlast;
    drive_stream(MSG_STREAM, msg_in_valid, rst_n && msg_in_tready, reset_next, first, next_valid,
                 next_data, next_last);
    msg_in_tvalid <= next_valid;
    msg_in_tdata  <= next_data;
    msg_in_tlast  <= next_last;
    next_valid = cw_in_tvalid;
    next_data  = cw_in_tdata;
    next_last  = cw_in_tlast;
    drive_stream(CW_STREAM, cw_in_valid, rst_n && cw_in_tready, reset_next, first, next_valid,
                 next_data, next_last);
    cw_in_tvalid <= next_valid;
    cw_in_tdata <= next_data;
    cw_in_tlast <= next_last;
    cw_out_tready <= tb_bch_random(100) >= cw_out_stall_percent;
    msg_out_tready <= tb_bch_random(100) >= msg_out_stall_percent && !hold_next;

    if (reset_next || (psel && penable)) begin
      psel <= 1'b0;
      penable <= 1'b0;
    end else if (psel) begin
      penable <= 1'b1;
    end else if (apb_request && !apb_done) begin
      psel <= 1'b1;
      penable <= 1'b0;
      paddr <= apb_request_addr;
      pwrite <= apb_request_write;
      pwdata <= apb_request_data;
      pstrb <= apb_request_write ? apb_request_strobe : 4'b0000;
      pprot <= 3'(tb_bch_random(8));
      apb_setup_cycle = cycle + 1;
      for (int counter = 0; counter < COUNTERS; counter++)
      apb_setup_counters[counter] = apb_earlier_counters[counter];
    end

    // A counter adds a transfer two cycles after it, so a read counts for sure only the transfers
    // seen one clock edge before its setup
    for (int counter = 0; counter < COUNTERS; counter++)
    apb_earlier_counters[counter] = tb_bch_counter(counter);
  end

  `include "tb_bch_tests.svh"

endmodule
