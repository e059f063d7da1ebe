// Systematic BCH encoder. Information words go straight to cw_out while the remainder of
// x^128 m(x) modulo g(x) is folded in 128 bits per cycle, r <- M r + M w, with M the map of
// multiplication by x^128 modulo g(x). The product M w of a word taken in one cycle is registered
// and folded in the next, so the parity word is ready one cycle after the last word and goes out
// in the single cycle per message in which msg_in is not ready.
module hv_bch_enc
  import hv_bch_pkg::*;
(
    input logic clk,
    input logic rst_n,

    hv_stream_if.sink   msg_in,
    hv_stream_if.source cw_out,

    hv_bch_event_if.enc events
);

  typedef logic [WORD_W-1:0][WORD_W-1:0] matrix_t;

  // Rows of M. Word bit b holds the coefficient of x^(127-b), so input bit b stands for
  // x^(255-b) modulo g(x), and row i collects bit 127-i of each of those remainders.
  function automatic matrix_t fold_rows();
    matrix_t columns;
    matrix_t rows;
    logic [PARITY_W-1:0] power;
    power = hv_bch_code_pkg::GENERATOR[PARITY_W-1:0];
    for (int degree = 0; degree < WORD_W; degree++) begin
      columns[WORD_W-1-degree] = power;
      power = {power[PARITY_W-2:0], 1'b0} ^
          (power[PARITY_W-1] ? hv_bch_code_pkg::GENERATOR[PARITY_W-1:0] : '0);
    end
    for (int i = 0; i < WORD_W; i++) begin
      for (int b = 0; b < WORD_W; b++) rows[i][b] = columns[b][PARITY_W-1-i];
    end
    return rows;
  endfunction

  localparam matrix_t FOLD_ROWS = fold_rows();

  function automatic word_t fold(word_t value);
    word_t result;
    for (int i = 0; i < WORD_W; i++) result[i] = ^(value & FOLD_ROWS[i]);
    return result;
  endfunction

  typedef enum logic [1:0] {
    ENC_WORDS,
    ENC_PARITY,
    ENC_PARITY_CUT,
    ENC_DROP
  } state_e;

  state_e state_q;
  logic [INFO_WORDS_W-1:0] word_count_q;
  logic taken;
  logic dropped;
  logic closing;
  logic cut;
  logic parity_state;
  logic parity_pushed;

  logic fold_q;
  logic fold_first_q;
  word_t product_q;
  word_t remainder_q;
  word_t remainder_d;

  logic out_in_valid;
  logic out_in_ready;
  logic [WORD_W:0] out_in_data;
  logic [WORD_W:0] out_data;

  logic unused_user;
  assign unused_user = ^msg_in.tuser;

  // Input handshake
  assign parity_state = state_q == ENC_PARITY || state_q == ENC_PARITY_CUT;
  assign msg_in.tready = state_q == ENC_WORDS ? out_in_ready : rst_n && state_q == ENC_DROP;
  assign taken = msg_in.tvalid && msg_in.tready && state_q == ENC_WORDS;
  assign dropped = msg_in.tvalid && msg_in.tready && state_q == ENC_DROP;
  assign cut = word_count_q == INFO_WORDS_W'(MAX_INFO_WORDS - 1) && !msg_in.tlast;
  assign closing = taken && (msg_in.tlast || cut);
  assign parity_pushed = parity_state && out_in_ready;

  // Message framing
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= ENC_WORDS;
      word_count_q <= '0;
    end else begin
      case (state_q)
        ENC_WORDS: begin
          if (closing) begin
            state_q <= cut ? ENC_PARITY_CUT : ENC_PARITY;
            word_count_q <= '0;
          end else if (taken) begin
            word_count_q <= word_count_q + 1'b1;
          end
        end
        ENC_PARITY: begin
          if (parity_pushed) state_q <= ENC_WORDS;
        end
        ENC_PARITY_CUT: begin
          if (parity_pushed) state_q <= ENC_DROP;
        end
        ENC_DROP: begin
          if (dropped && msg_in.tlast) state_q <= ENC_WORDS;
        end
        default: state_q <= ENC_WORDS;
      endcase
    end
  end

  // Division by g(x)
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fold_q <= 1'b0;
      fold_first_q <= 1'b0;
    end else begin
      fold_q <= taken;
      if (taken) fold_first_q <= word_count_q == '0;
    end
  end

  always_ff @(posedge clk) begin
    if (taken) product_q <= fold(msg_in.tdata);
    remainder_q <= remainder_d;
  end

  // The first word of a message starts from a zero remainder, so the register needs no clear.
  always_comb begin
    remainder_d = remainder_q;
    if (fold_q) remainder_d = (fold_first_q ? '0 : fold(remainder_q)) ^ product_q;
  end

  // Output
  assign out_in_valid = parity_state || (state_q == ENC_WORDS && msg_in.tvalid);
  assign out_in_data  = parity_state ? {1'b1, remainder_d} : {1'b0, msg_in.tdata};

  hv_skid_buf #(
      .WIDTH(WORD_W + 1)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_in_valid),
      .in_ready (out_in_ready),
      .in_data  (out_in_data),
      .out_valid(cw_out.tvalid),
      .out_ready(cw_out.tready),
      .out_data (out_data)
  );

  assign cw_out.tlast = out_data[WORD_W];
  assign cw_out.tdata = out_data[WORD_W-1:0];
  assign cw_out.tuser = '0;

  // Events
  assign events.message_sent = cw_out.tvalid && cw_out.tready && cw_out.tlast;
  assign events.enc_framing = closing && cut;
  assign events.enc_active = state_q != ENC_WORDS || word_count_q != '0 || cw_out.tvalid;

endmodule
