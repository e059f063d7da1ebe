// Assertions bound to hv_ram_1r1w_secded
module hv_ram_1r1w_secded_checker #(
    parameter int unsigned DEPTH = 19,
    parameter int unsigned CODE_W = 22,
    localparam int unsigned ADDRESS_WIDTH = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     write_enable,
    input logic [ADDRESS_WIDTH-1:0] write_address,
    input logic [       CODE_W-1:0] write_flip,
    input logic                     read_enable,
    input logic [ADDRESS_WIDTH-1:0] read_address,
    input logic                     read_corrected,
    input logic                     read_uncorrectable
);

  default clocking @(posedge clk);
  endclocking

  // The reset is sampled like everything else, so the edge that ends it is not checked
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  // Flipped bits of every word written since reset
  logic [DEPTH-1:0] written;
  logic [1:0] flips[DEPTH];
  int unsigned write_flips;

  assign write_flips = $countones(write_flip);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written <= '0;
    end else if (write_enable && 32'(write_address) < DEPTH) begin
      written[write_address] <= 1'b1;
      flips[write_address]   <= write_flips > 2 ? 2'd3 : 2'(write_flips);
    end
  end

  // What the next read register must say
  logic expect_valid;
  logic [1:0] expect_flips;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expect_valid <= 1'b0;
      expect_flips <= '0;
    end else if (read_enable) begin
      expect_valid <= 32'(read_address) < DEPTH && written[read_address];
      expect_flips <= flips[read_address];
    end
  end

  // A word not written since reset may hold anything, X in a four-state simulator
  flags_known :
  assert property (expect_valid |-> !$isunknown({read_corrected, read_uncorrectable}))
  else $error("unknown flags on a read of a written word");

  flags_exclusive :
  assert property (expect_valid |-> !(read_corrected && read_uncorrectable))
  else $error("read both corrected and uncorrectable");

  clean_word :
  assert property (expect_valid && expect_flips == 2'd0 |-> !read_corrected && !read_uncorrectable)
  else $error("a clean word read with flags %b%b", read_corrected, read_uncorrectable);

  single_flip :
  assert property (expect_valid && expect_flips == 2'd1 |-> read_corrected)
  else $error("a word with one flipped bit was not corrected");

  double_flip :
  assert property (expect_valid && expect_flips == 2'd2 |-> read_uncorrectable)
  else $error("a word with two flipped bits was not found uncorrectable");

endmodule
