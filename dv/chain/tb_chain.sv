// Chained testbench: BCH encoder, FEC encoder, AWGN channel, FEC decoder and BCH decoder
module tb_chain;
  import hv_pkg::*;

  import "DPI-C" function int chain_init(
    string profile_path,
    longint seed,
    int frame_length,
    int frame_total,
    int words,
    real ebn0_db
  );
  import "DPI-C" function int chain_messages();
  import "DPI-C" function int unsigned chain_profile_word(int word);
  import "DPI-C" function int chain_draw(int percent);
  import "DPI-C" function void chain_message_word(
    int message,
    int word,
    output bit [BEAT_W-1:0] data
  );
  import "DPI-C" function void chain_cw_out(
    input bit [BEAT_W-1:0] data,
    int last
  );
  import "DPI-C" function int chain_frame_ready(int frame);
  import "DPI-C" function int chain_frame_beats();
  import "DPI-C" function void chain_enc_beat(
    int frame,
    int beat,
    output bit [BEAT_W-1:0] data
  );
  import "DPI-C" function void chain_enc_out(
    input bit [SLOT_SYMBOLS-1:0] data,
    int last,
    int tag
  );
  import "DPI-C" function int chain_llr_ready(int frame);
  import "DPI-C" function void chain_llr_slot(
    int frame,
    int slot,
    output bit [LLR_SLOT_W-1:0] data
  );
  import "DPI-C" function void chain_dec_out(
    input bit [BEAT_W-1:0] data,
    int last,
    input bit [DEC_USER_W-1:0] user
  );
  import "DPI-C" function int chain_inner_uncorrectable();
  import "DPI-C" function int chain_dec_out_frames();
  import "DPI-C" function int chain_codeword_ready(int codeword);
  import "DPI-C" function void chain_cw_in_word(
    int codeword,
    int word,
    output bit [BEAT_W-1:0] data
  );
  import "DPI-C" function void chain_cw_in(
    int codeword,
    input bit [BEAT_W-1:0] data,
    int last
  );
  import "DPI-C" function void chain_msg_out(
    input bit [BEAT_W-1:0] data,
    int last,
    int user
  );
  import "DPI-C" function int chain_msg_out_codewords();
  import "DPI-C" function int chain_outer_flipped();
  import "DPI-C" function int chain_outer_failed();
  import "DPI-C" function int chain_errors();
  import "DPI-C" function int chain_summary();

  // FEC registers and the profile entry in use
  localparam logic [APB_ADDR_W-1:0] FEC_CTRL = 12'h008;
  localparam logic [APB_ADDR_W-1:0] FEC_STATUS = 12'h00c;
  localparam logic [APB_ADDR_W-1:0] FEC_DEC_FRAMES = 12'h020;
  localparam logic [APB_ADDR_W-1:0] FEC_DEC_UNCORRECT = 12'h024;
  localparam logic [APB_ADDR_W-1:0] FEC_ENC_FRAMES = 12'h034;
  localparam logic [APB_ADDR_W-1:0] FEC_TABLE = 12'h800;
  localparam int unsigned BANK_BYTES = 'h400;
  localparam int unsigned PROFILE_BYTES = 'h80;
  localparam int unsigned COMMIT_POLLS = 600;

  // BCH registers
  localparam logic [APB_ADDR_W-1:0] BCH_MESSAGES = 12'h020;
  localparam logic [APB_ADDR_W-1:0] BCH_CODEWORDS = 12'h024;
  localparam logic [APB_ADDR_W-1:0] BCH_CORRECTED = 12'h028;
  localparam logic [APB_ADDR_W-1:0] BCH_FAILED = 12'h02c;
  localparam logic [APB_ADDR_W-1:0] BCH_FRAMING = 12'h030;

  localparam longint unsigned CYCLE_LIMIT = 400_000;
  localparam longint unsigned QUIET_LIMIT = 20_000;

  logic clk;
  logic rst_n;

  // Shared APB wires, one select per block
  logic [APB_ADDR_W-1:0] paddr;
  logic penable;
  logic pwrite;
  logic [APB_DATA_W-1:0] pwdata;
  logic [3:0] pstrb;
  logic fec_psel;
  logic [APB_DATA_W-1:0] fec_prdata;
  logic fec_pready;
  logic fec_pslverr;
  logic fec_irq;
  logic bch_psel;
  logic [APB_DATA_W-1:0] bch_prdata;
  logic bch_pready;
  logic bch_pslverr;
  logic bch_irq;

  // BCH streams
  logic msg_in_tvalid;
  logic msg_in_tready;
  logic [BEAT_W-1:0] msg_in_tdata;
  logic msg_in_tlast;
  logic cw_out_tvalid;
  logic cw_out_tready;
  logic [BEAT_W-1:0] cw_out_tdata;
  logic cw_out_tlast;
  logic cw_in_tvalid;
  logic cw_in_tready;
  logic [BEAT_W-1:0] cw_in_tdata;
  logic cw_in_tlast;
  logic msg_out_tvalid;
  logic msg_out_tready;
  logic [BEAT_W-1:0] msg_out_tdata;
  logic msg_out_tlast;
  logic [hv_bch_pkg::USER_W-1:0] msg_out_tuser;

  // FEC streams
  logic dec_desc_tvalid;
  logic dec_desc_tready;
  logic [DESC_W-1:0] dec_desc_tdata;
  logic llr_tvalid;
  logic llr_tready;
  logic [LLR_SLOT_W-1:0] llr_tdata;
  logic llr_tlast;
  logic dec_out_tvalid;
  logic dec_out_tready;
  logic [BEAT_W-1:0] dec_out_tdata;
  logic dec_out_tlast;
  logic [DEC_USER_W-1:0] dec_out_tuser;
  logic soft_out_tvalid;
  logic [SOFT_BEAT_W-1:0] soft_out_tdata;
  logic soft_out_tlast;
  logic enc_desc_tvalid;
  logic enc_desc_tready;
  logic [DESC_W-1:0] enc_desc_tdata;
  logic enc_in_tvalid;
  logic enc_in_tready;
  logic [BEAT_W-1:0] enc_in_tdata;
  logic enc_in_tlast;
  logic enc_out_tvalid;
  logic enc_out_tready;
  logic [SLOT_SYMBOLS-1:0] enc_out_tdata;
  logic enc_out_tlast;
  logic [ENC_USER_W-1:0] enc_out_tuser;

  hv_bch_top outer (
      .clk(clk),
      .rst_n(rst_n),
      .msg_in_tvalid(msg_in_tvalid),
      .msg_in_tready(msg_in_tready),
      .msg_in_tdata(msg_in_tdata),
      .msg_in_tlast(msg_in_tlast),
      .cw_out_tvalid(cw_out_tvalid),
      .cw_out_tready(cw_out_tready),
      .cw_out_tdata(cw_out_tdata),
      .cw_out_tlast(cw_out_tlast),
      .cw_in_tvalid(cw_in_tvalid),
      .cw_in_tready(cw_in_tready),
      .cw_in_tdata(cw_in_tdata),
      .cw_in_tlast(cw_in_tlast),
      .msg_out_tvalid(msg_out_tvalid),
      .msg_out_tready(msg_out_tready),
      .msg_out_tdata(msg_out_tdata),
      .msg_out_tlast(msg_out_tlast),
      .msg_out_tuser(msg_out_tuser),
      .paddr(paddr),
      .psel(bch_psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(3'b000),
      .prdata(bch_prdata),
      .pready(bch_pready),
      .pslverr(bch_pslverr),
      .irq(bch_irq)
  );

  hv_fec_top inner (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(paddr),
      .psel(fec_psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(3'b000),
      .prdata(fec_prdata),
      .pready(fec_pready),
      .pslverr(fec_pslverr),
      .irq(fec_irq),
      .dec_desc_tvalid(dec_desc_tvalid),
      .dec_desc_tready(dec_desc_tready),
      .dec_desc_tdata(dec_desc_tdata),
      .llr_tvalid(llr_tvalid),
      .llr_tready(llr_tready),
      .llr_tdata(llr_tdata),
      .llr_tlast(llr_tlast),
      .dec_out_tvalid(dec_out_tvalid),
      .dec_out_tready(dec_out_tready),
      .dec_out_tdata(dec_out_tdata),
      .dec_out_tlast(dec_out_tlast),
      .dec_out_tuser(dec_out_tuser),
      .soft_out_tvalid(soft_out_tvalid),
      .soft_out_tready(1'b1),
      .soft_out_tdata(soft_out_tdata),
      .soft_out_tlast(soft_out_tlast),
      .enc_desc_tvalid(enc_desc_tvalid),
      .enc_desc_tready(enc_desc_tready),
      .enc_desc_tdata(enc_desc_tdata),
      .enc_in_tvalid(enc_in_tvalid),
      .enc_in_tready(enc_in_tready),
      .enc_in_tdata(enc_in_tdata),
      .enc_in_tlast(enc_in_tlast),
      .enc_out_tvalid(enc_out_tvalid),
      .enc_out_tready(enc_out_tready),
      .enc_out_tdata(enc_out_tdata),
      .enc_out_tlast(enc_out_tlast),
      .enc_out_tuser(enc_out_tuser)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Run settings
  string profile_path;
  longint seed;
  int frame_length;
  int frame_total;
  int info_words;
  real ebn0;
  int stall_percent;
  int user_bits;
  int messages;
  int beats;
  int failures;
  bit running;

  // Progress of every stream, in frames or codewords and words within them
  int msg_in_message;
  int msg_in_word;
  int enc_desc_frame;
  int enc_in_frame;
  int enc_in_beat;
  int dec_desc_frame;
  int llr_frame;
  int llr_slot;
  int cw_in_codeword;
  int cw_in_word;
  longint unsigned cycle;
  longint unsigned last_transfer;

  function automatic logic [DESC_W-1:0] descriptor(int frame);
    logic [DESC_W-1:0] value = '0;
    value[15:0]  = 16'(frame);
    value[44:32] = 13'(frame_length);
    return value;
  endfunction

  function automatic void failed(string message);
    failures++;
    $display("ERROR time %0t: %s", $time, message);
  endfunction

  // Output streams hold their payload until it is taken

  // verilog_format: off
  default disable iff (!rst_n);
  // verilog_format: on

  cw_out_held :
  assert property (@(posedge clk) cw_out_tvalid && !cw_out_tready |=> cw_out_tvalid && $stable(
      {cw_out_tdata, cw_out_tlast}
  ))
  else failed("cw_out changed before its transfer");

  msg_out_held :
  assert property (@(posedge clk) msg_out_tvalid && !msg_out_tready |=> msg_out_tvalid && $stable(
      {msg_out_tdata, msg_out_tlast, msg_out_tuser}
  ))
  else failed("msg_out changed before its transfer");

  enc_out_held :
  assert property (@(posedge clk) enc_out_tvalid && !enc_out_tready |=> enc_out_tvalid && $stable(
      {enc_out_tdata, enc_out_tlast, enc_out_tuser}
  ))
  else failed("enc_out changed before its transfer");

  dec_out_held :
  assert property (@(posedge clk) dec_out_tvalid && !dec_out_tready |=> dec_out_tvalid && $stable(
      {dec_out_tdata, dec_out_tlast, dec_out_tuser}
  ))
  else failed("dec_out changed before its transfer");

  outputs_known :
  assert property (@(posedge clk) !$isunknown(
      {
        msg_in_tready,
        cw_out_tvalid,
        cw_in_tready,
        msg_out_tvalid,
        enc_desc_tready,
        enc_in_tready,
        enc_out_tvalid,
        dec_desc_tready,
        llr_tready,
        dec_out_tvalid
      }
  ))
  else failed("a handshake output is unknown");

  // APB transfer on the shared wires
  task automatic apb(input bit bch, input bit write, input logic [APB_ADDR_W-1:0] address,
                     input logic [APB_DATA_W-1:0] data, output logic [APB_DATA_W-1:0] read_data);
    @(posedge clk);
    fec_psel <= !bch;
    bch_psel <= bch;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= address;
    pwdata <= data;
    pstrb <= write ? 4'hf : 4'h0;
    @(posedge clk);
    penable <= 1'b1;
    forever begin
      @(posedge clk);
      if (bch ? bch_pready : fec_pready) break;
    end
    read_data = bch ? bch_prdata : fec_prdata;
    if (bch ? bch_pslverr : fec_pslverr)
      failed($sformatf("APB %s of 0x%03h answered with an error", write ? "write" : "read", address
             ));
    fec_psel <= 1'b0;
    bch_psel <= 1'b0;
    penable  <= 1'b0;
  endtask

  task automatic apb_write(input bit bch, input logic [APB_ADDR_W-1:0] address,
                           input logic [APB_DATA_W-1:0] data);
    logic [APB_DATA_W-1:0] ignored;
    apb(bch, 1'b1, address, data, ignored);
  endtask

  task automatic check_register(input bit bch, input logic [APB_ADDR_W-1:0] address,
                                input logic [APB_DATA_W-1:0] expected, input string name);
    logic [APB_DATA_W-1:0] value;
    apb(bch, 1'b0, address, '0, value);
    if (value !== expected)
      failed($sformatf("%s reads 0x%08h, expected 0x%08h", name, value, expected));
  endtask

  // Profile 0 of bank 1 gets the image, the other entries stay disabled, then bank 1 is committed
  task automatic load_profile();
    logic [APB_DATA_W-1:0] status;
    for (int p = 0; p < PROFILES; p++) begin
      for (int w = 0; w < (p == 0 ? PROFILE_WORDS : 1); w++) begin
        apb_write(1'b0, APB_ADDR_W'(FEC_TABLE + BANK_BYTES + p * PROFILE_BYTES + 4 * w),
                  p == 0 ? chain_profile_word(w) : '0);
      end
    end
    apb_write(1'b0, FEC_CTRL, 32'h1);
    for (int poll = 0; poll < COMMIT_POLLS; poll++) begin
      apb(1'b0, 1'b0, FEC_STATUS, '0, status);
      if (!status[1]) break;
    end
    apb(1'b0, 1'b0, FEC_STATUS, '0, status);
    if (status[1:0] !== 2'b01 || status[3] !== 1'b0)
      failed($sformatf("commit of the profile: STATUS 0x%08h", status));
  endtask

  // BCH encoder input: messages of W words, with random gaps
  always @(posedge clk) begin
    if (!rst_n || !running) begin
      msg_in_tvalid <= 1'b0;
    end else begin
      logic [BEAT_W-1:0] data;
      if (msg_in_tvalid && msg_in_tready) begin
        last_transfer = cycle;
        msg_in_word++;
        if (msg_in_word == info_words) begin
          msg_in_word = 0;
          msg_in_message++;
        end
      end
      if (!msg_in_tvalid || msg_in_tready) begin
        if (msg_in_message < messages && !chain_draw(stall_percent)) begin
          chain_message_word(msg_in_message, msg_in_word, data);
          msg_in_tvalid <= 1'b1;
          msg_in_tdata  <= data;
          msg_in_tlast  <= msg_in_word == info_words - 1;
        end else begin
          msg_in_tvalid <= 1'b0;
        end
      end
    end
  end

  // BCH encoder output, checked and packed into the outer stream
  always @(posedge clk) begin
    if (!rst_n || !running) begin
      cw_out_tready <= 1'b0;
    end else begin
      if (cw_out_tvalid && cw_out_tready) begin
        last_transfer = cycle;
        chain_cw_out(cw_out_tdata, int'(cw_out_tlast));
      end
      cw_out_tready <= !chain_draw(stall_percent);
    end
  end

  // FEC encoder descriptors, one per frame once the outer stream has filled it
  always @(posedge clk) begin
    if (!rst_n || !running) begin
      enc_desc_tvalid <= 1'b0;
    end else begin
      if (enc_desc_tvalid && enc_desc_tready) enc_desc_frame++;
      if (!enc_desc_tvalid || enc_desc_tready) begin
        enc_desc_tvalid <= chain_frame_ready(enc_desc_frame) != 0;
        enc_desc_tdata  <= descriptor(enc_desc_frame);
      end
    end
  end

  // FEC encoder information
  always @(posedge clk) begin
    if (!rst_n || !running) begin
      enc_in_tvalid <= 1'b0;
    end else begin
      logic [BEAT_W-1:0] data;
      if (enc_in_tvalid && enc_in_tready) begin
        last_transfer = cycle;
        enc_in_beat++;
        if (enc_in_beat == beats) begin
          enc_in_beat = 0;
          enc_in_frame++;
        end
      end
      if (!enc_in_tvalid || enc_in_tready) begin
        if (chain_frame_ready(enc_in_frame) != 0 && !chain_draw(stall_percent)) begin
          chain_enc_beat(enc_in_frame, enc_in_beat, data);
          enc_in_tvalid <= 1'b1;
          enc_in_tdata  <= data;
          enc_in_tlast  <= enc_in_beat == beats - 1;
        end else begin
          enc_in_tvalid <= 1'b0;
        end
      end
    end
  end

  // FEC encoder output, checked; each whole frame goes through the channel
  always @(posedge clk) begin
    if (!rst_n || !running) begin
      enc_out_tready <= 1'b0;
    end else begin
      if (enc_out_tvalid && enc_out_tready) begin
        last_transfer = cycle;
        chain_enc_out(enc_out_tdata, int'(enc_out_tlast), int'(enc_out_tuser));
      end
      enc_out_tready <= !chain_draw(stall_percent);
    end
  end

  // FEC decoder descriptors
  always @(posedge clk) begin
    if (!rst_n || !running) begin
      dec_desc_tvalid <= 1'b0;
    end else begin
      if (dec_desc_tvalid && dec_desc_tready) dec_desc_frame++;
      if (!dec_desc_tvalid || dec_desc_tready) begin
        dec_desc_tvalid <= chain_llr_ready(dec_desc_frame) != 0;
        dec_desc_tdata  <= descriptor(dec_desc_frame);
      end
    end
  end

  // Channel LLRs
  always @(posedge clk) begin
    if (!rst_n || !running) begin
      llr_tvalid <= 1'b0;
    end else begin
      logic [LLR_SLOT_W-1:0] data;
      if (llr_tvalid && llr_tready) begin
        last_transfer = cycle;
        llr_slot++;
        if (llr_slot == frame_length) begin
          llr_slot = 0;
          llr_frame++;
        end
      end
      if (!llr_tvalid || llr_tready) begin
        if (chain_llr_ready(llr_frame) != 0 && !chain_draw(stall_percent)) begin
          chain_llr_slot(llr_frame, llr_slot, data);
          llr_tvalid <= 1'b1;
          llr_tdata  <= data;
          llr_tlast  <= llr_slot == frame_length - 1;
        end else begin
          llr_tvalid <= 1'b0;
        end
      end
    end
  end

  // FEC decoder output, checked and unpacked into the received outer stream
  always @(posedge clk) begin
    if (!rst_n || !running) begin
      dec_out_tready <= 1'b0;
    end else begin
      if (dec_out_tvalid && dec_out_tready) begin
        last_transfer = cycle;
        chain_dec_out(dec_out_tdata, int'(dec_out_tlast), dec_out_tuser);
      end
      dec_out_tready <= !chain_draw(stall_percent);
    end
  end

  // BCH decoder input: each codeword once the received stream holds all of it
  always @(posedge clk) begin
    if (!rst_n || !running) begin
      cw_in_tvalid <= 1'b0;
    end else begin
      logic [BEAT_W-1:0] data;
      if (cw_in_tvalid && cw_in_tready) begin
        last_transfer = cycle;
        chain_cw_in(cw_in_codeword, cw_in_tdata, int'(cw_in_tlast));
        cw_in_word++;
        if (cw_in_word == info_words + 1) begin
          cw_in_word = 0;
          cw_in_codeword++;
        end
      end
      if (!cw_in_tvalid || cw_in_tready) begin
        if (chain_codeword_ready(cw_in_codeword) != 0 && !chain_draw(stall_percent)) begin
          chain_cw_in_word(cw_in_codeword, cw_in_word, data);
          cw_in_tvalid <= 1'b1;
          cw_in_tdata  <= data;
          cw_in_tlast  <= cw_in_word == info_words;
        end else begin
          cw_in_tvalid <= 1'b0;
        end
      end
    end
  end

  // BCH decoder output, checked
  always @(posedge clk) begin
    if (!rst_n || !running) begin
      msg_out_tready <= 1'b0;
    end else begin
      if (msg_out_tvalid && msg_out_tready) begin
        last_transfer = cycle;
        chain_msg_out(msg_out_tdata, int'(msg_out_tlast), int'(msg_out_tuser));
      end
      msg_out_tready <= !chain_draw(stall_percent);
    end
  end

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    if (!$value$plusargs("profile=%s", profile_path)) profile_path = "";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("length=%d", frame_length)) frame_length = 128;
    if (!$value$plusargs("frames=%d", frame_total)) frame_total = 40;
    if (!$value$plusargs("words=%d", info_words)) info_words = 30;
    if (!$value$plusargs("ebn0=%f", ebn0)) ebn0 = 4.0;
    if (!$value$plusargs("stall=%d", stall_percent)) stall_percent = 10;

    cycle = 0;
    last_transfer = 0;
    running = 1'b0;
    rst_n = 1'b0;
    fec_psel = 1'b0;
    bch_psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;

    user_bits = chain_init(profile_path, seed, frame_length, frame_total, info_words, ebn0);
    messages = chain_messages();
    beats = chain_frame_beats();
    if (user_bits == 0 || messages == 0) begin
      $display("FAIL");
      $finish;
    end
    $display("%0d frames of %0d slots and %0d bits carry %0d codewords of %0d words", frame_total,
             frame_length, user_bits, messages, info_words + 1);

    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    load_profile();
    running <= 1'b1;

    // Until every codeword is out, or the run stands still
    while (chain_msg_out_codewords() < messages || chain_dec_out_frames() < frame_total) begin
      @(posedge clk);
      if (cycle > CYCLE_LIMIT || cycle - last_transfer > QUIET_LIMIT) begin
        failed($sformatf(
               "stopped at cycle %0d with %0d of %0d frames and %0d of %0d codewords out",
               cycle,
               chain_dec_out_frames(),
               frame_total,
               chain_msg_out_codewords(),
               messages
               ));
        break;
      end
    end
    repeat (16) @(posedge clk);
    $display("cycle %0d: all streams ended", cycle);

    // Counters of both blocks
    check_register(1'b0, FEC_ENC_FRAMES, frame_total, "FEC ENC_FRAMES");
    check_register(1'b0, FEC_DEC_FRAMES, frame_total, "FEC DEC_FRAMES");
    check_register(1'b0, FEC_DEC_UNCORRECT, chain_inner_uncorrectable(), "FEC DEC_UNCORRECT");
    check_register(1'b1, BCH_MESSAGES, messages, "BCH MESSAGES");
    check_register(1'b1, BCH_CODEWORDS, messages, "BCH CODEWORDS");
    check_register(1'b1, BCH_CORRECTED, chain_outer_flipped(), "BCH CORRECTED");
    check_register(1'b1, BCH_FAILED, chain_outer_failed(), "BCH FAILED");
    check_register(1'b1, BCH_FRAMING, '0, "BCH FRAMING");

    if (chain_summary() == 0 && failures == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end
endmodule
