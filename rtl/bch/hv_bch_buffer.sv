// Fixed-delay buffer of the BCH decoder: holds each codeword word for BUFFER_DELAY cycles while its
// locator is solved, then hands it to Chien search. A word becomes ripe when its push strobe leaves
// a delay line of that length, and the head is read as soon as it is ripe, the output has room and,
// for a codeword's first word, Chien search holds the codeword's locator. The data sit in a
// RAM-backed FIFO and the end bits in a flop FIFO that moves in step with it.
module hv_bch_buffer
  import hv_bch_pkg::*;
(
    input logic clk,
    input logic rst_n,
    hv_bch_word_if.sink words,
    hv_bch_search_if.buffer search,
    hv_bch_credit_if.buffer credit,
    output logic busy
);

  localparam int unsigned STORED_W = $clog2(BUFFER_DEPTH + 1);
  localparam int unsigned RIPENING = BUFFER_DELAY - 1;

  logic push;
  logic read;

  assign push = words.valid && words.ready;

  // Storage
  logic data_full;
  logic data_empty;
  logic [STORED_W-1:0] data_count;
  logic end_full;
  logic end_empty;
  logic [STORED_W-1:0] end_count;

  hv_fifo #(
      .WIDTH(WORD_W),
      .DEPTH(BUFFER_DEPTH)
  ) u_data (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(words.data),
      .pop      (read),
      .pop_data (search.data),
      .full     (data_full),
      .empty    (data_empty),
      .count    (data_count)
  );

  hv_fifo #(
      .WIDTH(1),
      .DEPTH(BUFFER_DEPTH)
  ) u_end (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(words.last),
      .pop      (read),
      .pop_data (search.last),
      .full     (end_full),
      .empty    (end_empty),
      .count    (end_count)
  );

  // Room for the next push, registered
  logic ready_q;
  logic [STORED_W-1:0] count_next;

  assign count_next = data_count + STORED_W'(push) - STORED_W'(read);

  // An empty buffer has room, so the decoder takes a word in the first cycle after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q <= 1'b1;
    end else begin
      ready_q <= count_next < STORED_W'(BUFFER_DEPTH);
    end
  end

  assign words.ready = ready_q;

  // Ripeness: the push strobe delayed so that a word counts as ripe from BUFFER_DELAY cycles after
  // its push
  logic [RIPENING-1:0] ripening_q;
  logic [STORED_W-1:0] ripe_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ripening_q <= '0;
      ripe_q <= '0;
    end else begin
      ripening_q <= {ripening_q[RIPENING-2:0], push};
      ripe_q <= ripe_q + STORED_W'(ripening_q[RIPENING-1]) - STORED_W'(read);
    end
  end

  // Read
  logic first_pending_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_pending_q <= 1'b1;
    end else if (read) begin
      first_pending_q <= search.last;
    end
  end

  assign read = ripe_q != '0 && credit.room && (!first_pending_q || search.start_ready);
  assign search.valid = read;
  assign credit.take = read;

  assign busy = !data_empty;

  logic unused_state;
  assign unused_state = ^{data_full, end_full, end_empty, end_count};

endmodule
