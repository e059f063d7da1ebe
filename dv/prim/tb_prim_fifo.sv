// Self-test of the FIFO, RAM and skid buffer primitives
module tb_prim_fifo;

  localparam int unsigned CYCLES = 12000;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Lanes: FIFO in flops, FIFO in RAM tiled in depth, FIFO in RAM tiled in width, skid buffer,
  // RAM in flops, RAM tiled both ways, and codeword RAMs of the narrowest and widest window banks
  int unsigned errors[8];
  int unsigned transfers[8];
  bit saw_full[3];

  tb_fifo_lane #(
      .WIDTH(16),
      .DEPTH(5)
  ) flop_lane (
      .clk      (clk),
      .rst_n    (rst_n),
      .errors   (errors[0]),
      .transfers(transfers[0]),
      .saw_full (saw_full[0])
  );

  tb_fifo_lane #(
      .WIDTH(16),
      .DEPTH(300)
  ) deep_lane (
      .clk      (clk),
      .rst_n    (rst_n),
      .errors   (errors[1]),
      .transfers(transfers[1]),
      .saw_full (saw_full[1])
  );

  tb_fifo_lane #(
      .WIDTH(100),
      .DEPTH(50)
  ) wide_lane (
      .clk      (clk),
      .rst_n    (rst_n),
      .errors   (errors[2]),
      .transfers(transfers[2]),
      .saw_full (saw_full[2])
  );

  tb_skid_lane #(
      .WIDTH(16)
  ) skid_lane (
      .clk      (clk),
      .rst_n    (rst_n),
      .errors   (errors[3]),
      .transfers(transfers[3])
  );

  tb_ram_lane #(
      .DEPTH(24),
      .WIDTH(12)
  ) flop_ram_lane (
      .clk      (clk),
      .rst_n    (rst_n),
      .errors   (errors[4]),
      .transfers(transfers[4])
  );

  tb_ram_lane #(
      .DEPTH(150),
      .WIDTH(70)
  ) macro_ram_lane (
      .clk      (clk),
      .rst_n    (rst_n),
      .errors   (errors[5]),
      .transfers(transfers[5])
  );

  tb_ram_secded_lane #(
      .DEPTH (19),
      .DATA_W(16)
  ) narrow_secded_lane (
      .clk      (clk),
      .rst_n    (rst_n),
      .errors   (errors[6]),
      .transfers(transfers[6])
  );

  tb_ram_secded_lane #(
      .DEPTH (19),
      .DATA_W(48)
  ) wide_secded_lane (
      .clk      (clk),
      .rst_n    (rst_n),
      .errors   (errors[7]),
      .transfers(transfers[7])
  );

  // Reset at the start and once in mid-traffic
  initial begin
    int unsigned total_errors;
    bit ok;

    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES / 2 + $urandom_range(100, 0)) @(posedge clk);
    rst_n <= 1'b0;
    repeat ($urandom_range(3, 1)) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES / 2) @(posedge clk);

    total_errors = 0;
    ok = 1'b1;
    foreach (errors[lane]) begin
      total_errors += errors[lane];
      $display("lane %0d: %0d transfers, %0d errors", lane, transfers[lane], errors[lane]);
      ok &= transfers[lane] > CYCLES / 10;
    end
    foreach (saw_full[lane]) begin
      ok &= saw_full[lane];
    end

    if (ok && total_errors == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL");
      $fatal(1, "%0d errors, or a lane never filled or moved too little", total_errors);
    end
  end

endmodule
