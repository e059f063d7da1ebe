// One SECDED width with its formal twin: every ordered pair of flipped bits, data drawn each cycle
module tb_secded_lane
  import tb_prim_pkg::*;
#(
    parameter int unsigned DATA_W   = 16,
    parameter int unsigned STORED_W = 22,
    parameter int unsigned PASSES   = 3
) (
    input  logic clk,
    output logic done
);

  localparam int unsigned INDEX_W = $clog2(STORED_W);

  logic [  DATA_W-1:0] data;
  logic [ INDEX_W-1:0] first;
  logic [ INDEX_W-1:0] second;
  logic [STORED_W-1:0] codeword;
  logic [STORED_W-1:0] single_word;
  logic [STORED_W-1:0] double_word;

  hv_secded_encode #(
      .DATA_W(DATA_W)
  ) encode (
      .data    (data),
      .codeword(codeword)
  );

  assign single_word = codeword ^ (STORED_W'(1) << first);
  assign double_word = single_word ^ (STORED_W'(1) << second);

  logic [DATA_W-1:0] clean_data;
  logic              clean_corrected;
  logic              clean_uncorrectable;
  logic [DATA_W-1:0] single_data;
  logic              single_corrected;
  logic              single_uncorrectable;
  logic [DATA_W-1:0] double_data;
  logic              double_corrected;
  logic              double_uncorrectable;

  hv_secded_decode #(
      .DATA_W(DATA_W)
  ) clean_decode (
      .codeword     (codeword),
      .data         (clean_data),
      .corrected    (clean_corrected),
      .uncorrectable(clean_uncorrectable)
  );

  hv_secded_decode #(
      .DATA_W(DATA_W)
  ) single_decode (
      .codeword     (single_word),
      .data         (single_data),
      .corrected    (single_corrected),
      .uncorrectable(single_uncorrectable)
  );

  hv_secded_decode #(
      .DATA_W(DATA_W)
  ) double_decode (
      .codeword     (double_word),
      .data         (double_data),
      .corrected    (double_corrected),
      .uncorrectable(double_uncorrectable)
  );

  hv_secded_formal_checker #(
      .DATA_W  (DATA_W),
      .STORED_W(STORED_W)
  ) secded_formal_checker (
      .clk                 (clk),
      .data                (data),
      .codeword            (codeword),
      .first               (first),
      .second              (second),
      .single_word         (single_word),
      .double_word         (double_word),
      .clean_data          (clean_data),
      .clean_corrected     (clean_corrected),
      .clean_uncorrectable (clean_uncorrectable),
      .single_data         (single_data),
      .single_corrected    (single_corrected),
      .single_uncorrectable(single_uncorrectable),
      .double_data         (double_data),
      .double_corrected    (double_corrected),
      .double_uncorrectable(double_uncorrectable)
  );

  // Stimulus: a new word and pair between clock edges, zero and all ones among the data
  initial begin
    done = 1'b0;
    for (int unsigned pass = 0; pass < PASSES; pass++) begin
      for (int unsigned first_bit = 0; first_bit < STORED_W; first_bit++) begin
        for (int unsigned second_bit = 0; second_bit < STORED_W; second_bit++) begin
          if (second_bit == first_bit) continue;
          if (chance(5)) data = '0;
          else if (chance(5)) data = '1;
          else data = DATA_W'(random_bits(DATA_W));
          first  = INDEX_W'(first_bit);
          second = INDEX_W'(second_bit);
          @(negedge clk);
        end
      end
    end
    done = 1'b1;
  end

endmodule
