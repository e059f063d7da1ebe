// SECDED encoder and decoder at every codeword width of the block, run for the formal twin
module tb_secded;

  logic clk;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Window words of 16, 32 and 48 bits, a record part, the control fields
  localparam int unsigned LANES = 5;
  localparam int unsigned DATA_WIDTH[LANES] = '{16, 32, 48, 57, 37};
  localparam int unsigned STORED_WIDTH[LANES] = '{22, 39, 55, 64, 44};

  logic [LANES-1:0] done;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    tb_secded_lane #(
        .DATA_W  (DATA_WIDTH[lane]),
        .STORED_W(STORED_WIDTH[lane])
    ) secded_lane (
        .clk (clk),
        .done(done[lane])
    );
  end

  initial begin
    wait (&done);
    @(posedge clk);
    $display("PASS");
    $finish;
  end

endmodule
