// Encoder, decoder output stage and registers of the BCH codec against the testbench's own models
module tb_bch_encout;
  import hv_pkg::APB_ADDR_W;
  import hv_pkg::APB_DATA_W;
  import hv_bch_pkg::*;

  localparam int unsigned MESSAGES = 120;
  localparam int unsigned CODEWORDS = 120;
  localparam int unsigned TIMEOUT = 200000;
  localparam logic [PARITY_W-1:0] GENERATOR_LOW = hv_bch_code_pkg::GENERATOR[PARITY_W-1:0];

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned seed;

  always #5 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  hv_stream_if #(
      .DATA_W(WORD_W),
      .USER_W(1)
  ) msg_in ();
  hv_stream_if #(
      .DATA_W(WORD_W),
      .USER_W(1)
  ) cw_out ();
  hv_stream_if #(
      .DATA_W(WORD_W),
      .USER_W(USER_W)
  ) msg_out ();
  hv_bch_mask_if masks ();
  hv_bch_credit_if credit ();
  hv_bch_event_if events ();
  hv_apb_if apb ();
  logic dec_out_busy;
  logic irq;

  hv_bch_enc u_enc (
      .clk   (clk),
      .rst_n (rst_n),
      .msg_in(msg_in),
      .cw_out(cw_out),
      .events(events)
  );

  hv_bch_dec_out u_dec_out (
      .clk    (clk),
      .rst_n  (rst_n),
      .masks  (masks),
      .credit (credit),
      .msg_out(msg_out),
      .events (events),
      .busy   (dec_out_busy)
  );

  hv_bch_regs u_regs (
      .clk   (clk),
      .rst_n (rst_n),
      .apb   (apb),
      .events(events),
      .irq   (irq)
  );

  assign msg_in.tuser = '0;
  assign events.dec_active = dec_out_busy;

  task automatic fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  // Field helpers, independent of the generator constant
  function automatic gf_t times_alpha(gf_t value);
    return {value[FIELD_W-2:0], 1'b0} ^ (value[FIELD_W-1] ? FIELD_POLY_LOW : '0);
  endfunction

  // Encoder source: messages of random length, a few past MAX_INFO_WORDS
  word_t expected_words[$];
  logic expected_last[$];
  int unsigned expected_cycle[$];
  bit timed_phase = 1'b0;
  int unsigned cut_messages = 0;
  int unsigned sent_messages = 0;
  int unsigned framing_events = 0;
  bit source_done = 1'b0;

  // Message words in order, each with its tlast, whether it starts the timed phase, and whether the
  // source may leave a gap ahead of it
  word_t source_data[$];
  logic source_last[$];
  bit source_timed_start[$];
  bit source_gaps[$];
  logic [PARITY_W-1:0] remainder = '0;
  int unsigned packet_taken = 0;

  initial begin
    int unsigned length;
    for (int message = 0; message < MESSAGES; message++) begin
      length = ($urandom % 8 == 0) ? 1 + $urandom % 3 : 1 + $urandom % 12;
      if (message % 40 == 7) length = MAX_INFO_WORDS;
      if (message % 40 == 17) length = MAX_INFO_WORDS + 1 + $urandom % 5;
      if (message % 40 == 27) length = MAX_INFO_WORDS + 1;
      for (int word = 0; word < length; word++) begin
        source_data.push_back({$urandom, $urandom, $urandom, $urandom});
        source_last.push_back(word == length - 1);
        source_timed_start.push_back(message == MESSAGES / 2 && word == 0);
        source_gaps.push_back(message < MESSAGES / 2);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      msg_in.tvalid <= 1'b0;
      msg_in.tdata  <= '0;
      msg_in.tlast  <= 1'b0;
    end else begin
      if (msg_in.tvalid && msg_in.tready) begin
        word_t data;
        data = source_data.pop_front();
        void'(source_last.pop_front());
        void'(source_timed_start.pop_front());
        void'(source_gaps.pop_front());
        if (packet_taken < MAX_INFO_WORDS) begin
          // Bit-serial division, highest degree (bit 0) first
          for (int b = 0; b < WORD_W; b++) begin
            logic feedback;
            feedback  = remainder[PARITY_W-1] ^ data[b];
            remainder = {remainder[PARITY_W-2:0], 1'b0} ^ (feedback ? GENERATOR_LOW : '0);
          end
          expected_words.push_back(data);
          expected_last.push_back(1'b0);
          expected_cycle.push_back(cycle + ENCODER_LATENCY);
          packet_taken++;
          if (msg_in.tlast || packet_taken == MAX_INFO_WORDS) begin
            word_t parity;
            for (int b = 0; b < PARITY_W; b++) parity[b] = remainder[PARITY_W-1-b];
            expected_words.push_back(parity);
            expected_last.push_back(1'b1);
            expected_cycle.push_back(cycle + ENCODER_LATENCY + 1);
            remainder = '0;
            if (!msg_in.tlast) cut_messages++;
          end
        end
        if (msg_in.tlast) packet_taken = 0;
      end
      if (!msg_in.tvalid || msg_in.tready) begin
        msg_in.tvalid <= 1'b0;
        if (source_data.size() != 0) begin
          // Drain before the phase with cw_out always ready, so that every word there is on time
          if (source_timed_start[0] && !timed_phase && expected_words.size() == 0) begin
            timed_phase = 1'b1;
          end
          if ((!source_timed_start[0] || timed_phase) && !(source_gaps[0] && $urandom % 4 == 0)) begin
            msg_in.tvalid <= 1'b1;
            msg_in.tdata  <= source_data[0];
            msg_in.tlast  <= source_last[0];
          end
        end else begin
          source_done = 1'b1;
        end
      end
    end
  end

  // Encoder sink: compares words, checks codewords for roots and, with cw_out always ready, timing
  gf_t root1 = '0;
  gf_t root3 = '0;
  int unsigned parity_checked = 0;

  always @(posedge clk) begin
    cw_out.tready <= timed_phase || $urandom % 3 != 0;
    if (rst_n && cw_out.tvalid && cw_out.tready) begin
      if (expected_words.size() == 0) begin
        fail("cw_out word without a message word");
      end else begin
        word_t data;
        int unsigned due;
        data = expected_words.pop_front();
        due  = expected_cycle.pop_front();
        if (cw_out.tdata !== data || cw_out.tlast !== expected_last.pop_front()) begin
          fail($sformatf("cw_out word %h last %b, expected %h", cw_out.tdata, cw_out.tlast, data));
        end
        if (timed_phase && cycle != due) begin
          fail($sformatf("cw_out word in cycle %0d, expected %0d", cycle, due));
        end
      end
      for (int b = 0; b < WORD_W; b++) begin
        root1 = times_alpha(root1) ^ gf_t'(cw_out.tdata[b]);
        root3 = times_alpha(times_alpha(times_alpha(root3))) ^ gf_t'(cw_out.tdata[b]);
      end
      if (cw_out.tlast) begin
        if (root1 != '0 || root3 != '0) begin
          fail($sformatf("codeword without the roots alpha, alpha^3: %h %h", root1, root3));
        end
        root1 = '0;
        root3 = '0;
        parity_checked++;
      end
    end
    if (rst_n && events.message_sent) sent_messages++;
    if (rst_n && events.enc_framing) framing_events++;
  end

  // msg_in ready: exactly one cycle low per message when cw_out is ready
  int unsigned not_ready_cycles = 0;
  always @(posedge clk) begin
    if (rst_n && timed_phase && !msg_in.tready) not_ready_cycles++;
  end

  // Buffer and Chien search stand-in: reads words under credit, masks two cycles later
  typedef struct packed {
    logic valid;
    word_t data;
    word_t mask;
    logic last_info;
    logic last;
    outcome_t outcome;
  } mask_word_t;

  mask_word_t pipe[2];
  mask_word_t next_read;
  int unsigned read_codeword = 0;
  int unsigned read_word = 0;
  int unsigned read_length = 1;
  bit read_all_ready = 1'b0;
  word_t held_expected;
  word_t out_words[$];
  logic out_last[$];
  outcome_t out_user[$];
  int unsigned out_cycle[$];
  int unsigned codewords_out = 0;
  int unsigned corrected_sum = 0;
  int unsigned failed = 0;
  outcome_t read_outcome;
  bit read_pause = 1'b0;
  bit read_gate;
  word_t read_data;
  word_t read_mask;
  bit out_timed[$];
  bit stimulus_on = 1'b1;

  always @(posedge clk) begin
    read_gate <= $urandom % 4 != 0;
    read_data <= {$urandom, $urandom, $urandom, $urandom};
    read_mask <= $urandom % 2 == 0 ? '0 : word_t'(1) << ($urandom % WORD_W);
  end

  // Drain before the phase with msg_out always ready, so that every word there is on time
  initial begin
    wait (rst_n);
    while (read_codeword < CODEWORDS / 2) @(posedge clk);
    read_pause = 1'b1;
    while (out_words.size() != 0 || pipe[0].valid || pipe[1].valid || dec_out_busy) begin
      @(posedge clk);
    end
    read_all_ready = 1'b1;
    repeat (2) @(posedge clk);
    read_pause = 1'b0;
  end

  assign masks.valid = pipe[1].valid;
  assign masks.data = pipe[1].data;
  assign masks.mask = pipe[1].mask;
  assign masks.last_info = pipe[1].last_info;
  assign masks.last = pipe[1].last;
  assign masks.outcome = pipe[1].outcome;

  always_comb begin
    next_read = '0;
    next_read.valid = rst_n && read_codeword < CODEWORDS && credit.room && !read_pause &&
        (read_all_ready || read_gate);
    next_read.data = read_data;
    next_read.mask = read_mask;
    next_read.last_info = read_word == read_length - 1;
    next_read.last = read_word == read_length;
    next_read.outcome = next_read.last ? read_outcome : '0;
  end

  assign credit.take = next_read.valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      pipe[0] <= '0;
      pipe[1] <= '0;
      read_length <= 1 + $urandom % 6;
      read_outcome <= {1'($urandom), 1'($urandom), COUNT_W'($urandom % 9)};
    end else begin
      pipe[0] <= next_read;
      pipe[1] <= pipe[0];
      if (next_read.valid) begin
        if (next_read.last) begin
          read_codeword++;
          read_word = 0;
          read_length  <= ($urandom % 5 == 0) ? 1 : 1 + $urandom % 20;
          read_outcome <= {1'($urandom), 1'($urandom), COUNT_W'($urandom % 9)};
        end else begin
          read_word++;
        end
      end
      // Expected output, two cycles after the word reaches the output stage
      if (masks.valid) begin
        if (masks.last_info) begin
          held_expected = masks.data ^ masks.mask;
        end else if (masks.last) begin
          out_words.push_back(held_expected);
          out_last.push_back(1'b1);
          out_user.push_back(masks.outcome);
          out_cycle.push_back(cycle + 2);
          out_timed.push_back(read_all_ready);
        end else begin
          out_words.push_back(masks.data ^ masks.mask);
          out_last.push_back(1'b0);
          out_user.push_back('0);
          out_cycle.push_back(cycle + 2);
          out_timed.push_back(read_all_ready);
        end
      end
    end
  end

  always @(posedge clk) begin
    msg_out.tready <= read_all_ready || $urandom % 3 != 0;
    if (rst_n && msg_out.tvalid && msg_out.tready) begin
      if (out_words.size() == 0) begin
        fail("msg_out word without a codeword word");
      end else begin
        word_t data;
        logic last;
        outcome_t user;
        int unsigned due;
        bit timed;
        timed = out_timed.pop_front();
        data  = out_words.pop_front();
        last  = out_last.pop_front();
        user  = out_user.pop_front();
        due   = out_cycle.pop_front();
        if (msg_out.tdata !== data || msg_out.tlast !== last || msg_out.tuser !== user) begin
          fail($sformatf(
               "msg_out %h last %b user %h, expected %h %b %h",
               msg_out.tdata,
               msg_out.tlast,
               msg_out.tuser,
               data,
               last,
               user
               ));
        end
        if (timed && cycle != due) begin
          fail($sformatf("msg_out word in cycle %0d, expected %0d", cycle, due));
        end
        if (last) begin
          codewords_out++;
          corrected_sum += 32'(user.count);
          if (user.fail) failed++;
        end
      end
    end
  end

  // Decoder input framing events, driven by the testbench
  int unsigned dec_framing_events = 0;
  always @(posedge clk) begin
    events.dec_framing <= rst_n && stimulus_on && $urandom % 97 == 0;
    if (rst_n && events.dec_framing) dec_framing_events++;
  end

  // APB
  task automatic apb_access(input logic write, input logic [APB_ADDR_W-1:0] address,
                            input logic [APB_DATA_W-1:0] data, input logic [3:0] strobe,
                            output logic [APB_DATA_W-1:0] read_data, output logic error);
    apb.psel <= 1'b1;
    apb.penable <= 1'b0;
    apb.pwrite <= write;
    apb.paddr <= address;
    apb.pwdata <= data;
    apb.pstrb <= write ? strobe : 4'h0;
    @(posedge clk);
    apb.penable <= 1'b1;
    @(posedge clk);
    if (!apb.pready) fail("APB transfer with a wait state");
    read_data = apb.prdata;
    error = apb.pslverr;
    apb.psel <= 1'b0;
    apb.penable <= 1'b0;
  endtask

  task automatic apb_read(input logic [APB_ADDR_W-1:0] address, input logic [APB_DATA_W-1:0] value,
                          input logic error_expected);
    logic [APB_DATA_W-1:0] data;
    logic error;
    apb_access(1'b0, address, '0, 4'h0, data, error);
    if (data !== value || error !== error_expected) begin
      fail($sformatf(
           "read 0x%03h: %h error %b, expected %h error %b",
           address,
           data,
           error,
           value,
           error_expected
           ));
    end
  endtask

  task automatic apb_write(input logic [APB_ADDR_W-1:0] address, input logic [APB_DATA_W-1:0] value,
                           input logic [3:0] strobe, input logic error_expected);
    logic [APB_DATA_W-1:0] data;
    logic error;
    apb_access(1'b1, address, value, strobe, data, error);
    if (error !== error_expected) begin
      fail($sformatf("write 0x%03h: error %b, expected %b", address, error, error_expected));
    end
  endtask

  initial begin
    apb.psel = 1'b0;
    apb.penable = 1'b0;
    apb.pwrite = 1'b0;
    apb.paddr = '0;
    apb.pwdata = '0;
    apb.pstrb = '0;
    apb.pprot = '0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Identification, read-only registers and unmapped addresses
    apb_read(REG_ID, BCH_ID, 1'b0);
    apb_read(REG_BUILD, 32'h0120_08ff, 1'b0);
    apb_write(REG_ID, 32'hffff_ffff, 4'hf, 1'b0);
    apb_read(REG_ID, BCH_ID, 1'b0);
    apb_read(12'h018, '0, 1'b1);
    apb_read(12'h034, '0, 1'b1);
    apb_write(12'h01c, '1, 4'hf, 1'b1);
    apb_read(REG_CONTROL, '0, 1'b0);
    apb_write(REG_IRQ_ENABLE, 32'h3, 4'hf, 1'b0);
    apb_read(REG_IRQ_ENABLE, 32'h3, 1'b0);

    for (
        int wait_cycles = 0;
        !(source_done && expected_words.size() == 0 &&
         read_codeword == CODEWORDS && out_words.size() == 0 && !dec_out_busy);
        wait_cycles++
    ) begin
      if (wait_cycles == TIMEOUT) begin
        fail("timeout");
        break;
      end
      @(posedge clk);
    end
    stimulus_on = 1'b0;
    repeat (20) @(posedge clk);

    // Counters against the testbench's counts
    apb_read(REG_STATUS, '0, 1'b0);
    apb_read(REG_MESSAGES, MESSAGES, 1'b0);
    apb_read(REG_CODEWORDS, CODEWORDS, 1'b0);
    apb_read(REG_CORRECTED, corrected_sum, 1'b0);
    apb_read(REG_FAILED, failed, 1'b0);
    apb_read(REG_FRAMING, framing_events + dec_framing_events, 1'b0);
    if (framing_events != cut_messages) fail("enc_framing count differs from the cut messages");
    if (sent_messages != MESSAGES) fail("message_sent count differs");
    if (codewords_out != CODEWORDS) fail("codeword count differs");
    if (parity_checked != MESSAGES) fail("codewords checked for roots differ");
    if (not_ready_cycles != MESSAGES / 2) begin
      fail($sformatf(
           "msg_in not ready %0d cycles in %0d timed messages", not_ready_cycles, MESSAGES / 2));
    end

    // Interrupts: both status bits set, W1C under the strobe, enables
    apb_read(REG_IRQ_STATUS, 32'h3, 1'b0);
    if (!irq) fail("irq low with both sources set and enabled");
    apb_write(REG_IRQ_STATUS, 32'h1, 4'h0, 1'b0);
    apb_read(REG_IRQ_STATUS, 32'h3, 1'b0);
    apb_write(REG_IRQ_ENABLE, 32'h2, 4'hf, 1'b0);
    apb_write(REG_IRQ_STATUS, 32'h2, 4'h1, 1'b0);
    @(posedge clk);
    if (irq !== 1'b0) fail("irq high with FAIL only, disabled");
    apb_read(REG_IRQ_STATUS, 32'h1, 1'b0);

    // Clear
    apb_write(REG_CONTROL, 32'h1, 4'h0, 1'b0);
    apb_read(REG_MESSAGES, MESSAGES, 1'b0);
    apb_write(REG_CONTROL, 32'h1, 4'h1, 1'b0);
    apb_read(REG_MESSAGES, '0, 1'b0);
    apb_read(REG_CODEWORDS, '0, 1'b0);
    apb_read(REG_CORRECTED, '0, 1'b0);

    $display("%0d messages (%0d cut), %0d codewords, %0d corrected, %0d failed, %0d errors",
             MESSAGES, cut_messages, CODEWORDS, corrected_sum, failed, errors);
    if (errors == 0) $display("PASS");
    $finish;
  end

endmodule
