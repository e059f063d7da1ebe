// One hv_ram_1r1w_secded against an array model, with none, one or two stored bits flipped
module tb_ram_secded_lane
  import tb_prim_pkg::*;
  import hv_prim_pkg::*;
#(
    parameter int unsigned DEPTH  = 19,
    parameter int unsigned DATA_W = 16
) (
    input  logic        clk,
    input  logic        rst_n,
    output int unsigned errors,
    output int unsigned transfers
);

  localparam int unsigned CODE_W = DATA_W + secded_check_bits(DATA_W);
  localparam int unsigned ADDRESS_WIDTH = $clog2(DEPTH);

  logic write_enable;
  logic [ADDRESS_WIDTH-1:0] write_address;
  logic [DATA_W-1:0] write_data;
  logic [CODE_W-1:0] write_codeword;
  logic [CODE_W-1:0] write_flip;
  logic read_enable;
  logic [ADDRESS_WIDTH-1:0] read_address;
  logic [DATA_W-1:0] read_data;
  logic read_corrected;
  logic read_uncorrectable;

  hv_secded_encode #(
      .DATA_W(DATA_W)
  ) encode (
      .data(write_data),
      .codeword(write_codeword)
  );

  hv_ram_1r1w_secded #(
      .DEPTH (DEPTH),
      .DATA_W(DATA_W)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .write_enable      (write_enable),
      .write_address     (write_address),
      .write_codeword    (write_codeword),
      .write_flip        (write_flip),
      .read_enable       (read_enable),
      .read_address      (read_address),
      .read_data         (read_data),
      .read_corrected    (read_corrected),
      .read_uncorrectable(read_uncorrectable)
  );

  // Stimulus: reads never take the address being written, as in the window banks
  always @(negedge clk) begin
    int unsigned first_bit;
    int unsigned second_bit;
    write_enable  = rst_n && chance(60);
    read_enable   = rst_n && chance(60);
    write_address = ADDRESS_WIDTH'($urandom_range(DEPTH - 1, 0));
    read_address  = ADDRESS_WIDTH'($urandom_range(DEPTH - 1, 0));
    if (write_enable && read_address == write_address) read_enable = 1'b0;
    write_data = DATA_W'(random_bits(DATA_W));
    first_bit  = $urandom_range(CODE_W - 1, 0);
    second_bit = (first_bit + $urandom_range(CODE_W - 1, 1)) % CODE_W;
    write_flip = '0;
    if (chance(30)) write_flip[first_bit] = 1'b1;
    if (chance(30) && write_flip != '0) write_flip[second_bit] = 1'b1;
  end

  // Scoreboard of the data as read and the flags
  logic [DATA_W-1:0] model[DEPTH];
  int unsigned flips[DEPTH];
  bit written[DEPTH];
  logic [DATA_W-1:0] expected;
  int unsigned expected_flips;
  bit expected_known;

  initial begin
    errors = 0;
    transfers = 0;
    expected_known = 1'b0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      expected_known = 1'b0;
    end else if (expected_known) begin
      if (read_data !== expected || read_corrected !== (expected_flips == 1) ||
          read_uncorrectable !== (expected_flips == 2)) begin
        errors++;
        $display("ERROR %m at %0t: read %h with flags %b%b, expected %h after %0d flips", $time,
                 read_data, read_corrected, read_uncorrectable, expected, expected_flips);
      end
    end
    if (read_enable) begin
      expected = model[read_address];
      expected_flips = flips[read_address];
      expected_known = written[read_address];
      transfers++;
    end
    if (write_enable) begin
      // One flip is corrected, and two leave the data as stored. The stimulus starts from random
      // values in Verilator, so the first write may flip more.
      model[write_address] = $countones(write_flip) == 2 ? write_data ^ write_flip[DATA_W-1:0] :
          write_data;
      flips[write_address] = $countones(write_flip);
      written[write_address] = $countones(write_flip) <= 2;
    end
  end

endmodule
