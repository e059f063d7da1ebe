// Unit test of the bonded block's coded-output FIFOs and forks
module tb_bond_streams;
  import hv_pkg::*;
  import hv_bond_pkg::*;

  localparam int unsigned FRAME_SLOTS = 40;
  localparam int unsigned WARM_CYCLES = 20;
  localparam int unsigned WATCH_CYCLES = 120;
  localparam int unsigned DRAIN_CYCLES = ENC_OUT_DEPTH + 20;
  localparam int unsigned LONG_STALL = 200;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Slot k of a lane, as both encoders would emit it in the same cycle
  function automatic logic [SLOT_SYMBOLS-1:0] slot_symbols(int unsigned lane, int unsigned index);
    return {(SLOT_SYMBOLS / 16) {16'(index) ^ 16'(lane * 16'ha5a5)}};
  endfunction

  function automatic logic slot_last(int unsigned index);
    return index % FRAME_SLOTS == FRAME_SLOTS - 1;
  endfunction

  function automatic logic [ENC_USER_W-1:0] slot_tag(int unsigned index);
    return ENC_USER_W'(index / FRAME_SLOTS);
  endfunction

  // Encoder-like source: one slot per cycle on both lanes while on, each held until taken
  logic source_on;
  logic source_valid_q;
  int unsigned sent;
  logic take;
  logic [LANES-1:0] room;
  logic [LANES-1:0] mapper_ready;
  logic [LANES-1:0] port_valid;

  assign take = &room;

  always @(posedge clk) begin
    if (!rst_n) begin
      source_valid_q <= 1'b0;
      sent <= 0;
    end else begin
      if (source_valid_q && take) begin
        sent <= sent + 1;
      end
      if (!source_valid_q || take) begin
        source_valid_q <= source_on;
      end
    end
  end

  // Lanes, each with its mapper checking every slot in order
  int unsigned errors;
  int unsigned received[LANES];

  initial begin
    errors = 0;
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    hv_stream_if #(
        .DATA_W(SLOT_SYMBOLS),
        .USER_W(ENC_USER_W)
    ) coded ();
    hv_stream_if #(
        .DATA_W(SLOT_SYMBOLS),
        .USER_W(ENC_USER_W)
    ) port ();

    assign coded.tvalid = rst_n && source_valid_q;
    assign coded.tdata  = slot_symbols(lane, sent);
    assign coded.tlast  = slot_last(sent);
    assign coded.tuser  = slot_tag(sent);

    hv_bond_enc_out dut (
        .clk  (clk),
        .rst_n(rst_n),
        .coded(coded),
        .take (take),
        .room (room[lane]),
        .port (port)
    );

    hv_bond_enc_out_checker enc_out_checker (
        .clk         (clk),
        .rst_n       (rst_n),
        .coded_tvalid(coded.tvalid),
        .coded_tready(coded.tready),
        .take        (take),
        .room        (room[lane]),
        .push        (dut.push),
        .full        (dut.full),
        .empty       (dut.empty),
        .port_tvalid (port.tvalid),
        .port_tready (port.tready),
        .port_tdata  (port.tdata),
        .port_tlast  (port.tlast),
        .port_tuser  (port.tuser)
    );

    assign port.tready = mapper_ready[lane];
    assign port_valid[lane] = port.tvalid;

    always @(negedge clk) begin
      if (!rst_n) begin
        received[lane] = 0;
        if (port.tvalid !== 1'b0) begin
          errors++;
          $display("ERROR lane %0d: enc_out tvalid %b in reset", lane, port.tvalid);
        end
      end else if (port.tvalid && port.tready) begin
        if (port.tdata !== slot_symbols(
                lane, received[lane]
            ) || port.tlast !== slot_last(
                received[lane]
            ) || port.tuser !== slot_tag(
                received[lane]
            )) begin
          errors++;
          $display("ERROR lane %0d: slot %0d arrived as %h last %b tag %0d", lane, received[lane],
                   port.tdata, port.tlast, port.tuser);
        end
        received[lane]++;
      end
    end
  end

  // Watch: cycles in which the other lane's mapper saw no slot, and cycles in which the encoders
  // were held
  bit watching;
  int unsigned watched_lane;
  int unsigned other_idle;
  int unsigned held;

  always @(negedge clk) begin
    if (watching) begin
      other_idle += int'(!port_valid[watched_lane]);
      held += int'(source_valid_q && !take);
    end
  end

  // Forks, in lockstep and then after a fault
  logic fault;
  int unsigned fork_errors;
  int unsigned fork_transfers;
  int unsigned fork_fault_transfers;

  tb_bond_fork_lane fork_lane (
      .clk            (clk),
      .rst_n          (rst_n),
      .fault          (fault),
      .errors         (fork_errors),
      .transfers      (fork_transfers),
      .fault_transfers(fork_fault_transfers)
  );

  // One mapper stalls for a number of cycles while the other takes every slot. A stall of up to
  // ENC_OUT_SLACK cycles must not reach the other mapper, a longer one must.
  task automatic stall(int unsigned lane, int unsigned cycles);
    bit reaches;

    source_on <= 1'b1;
    mapper_ready <= '1;
    repeat (WARM_CYCLES) @(posedge clk);

    watched_lane = 1 - lane;
    other_idle = 0;
    held = 0;
    watching = 1'b1;
    mapper_ready[lane] <= 1'b0;
    repeat (cycles) @(posedge clk);
    mapper_ready[lane] <= 1'b1;
    repeat (WATCH_CYCLES) @(posedge clk);
    watching = 1'b0;

    source_on <= 1'b0;
    repeat (DRAIN_CYCLES) @(posedge clk);

    reaches = cycles > ENC_OUT_SLACK;
    $display("lane %0d stalled %0d cycles: lane %0d idle %0d cycles, encoders held %0d cycles",
             lane, cycles, 1 - lane, other_idle, held);
    if (reaches ? other_idle == 0 || held == 0 : other_idle != 0 || held != 0) begin
      errors++;
      $display("ERROR: a stall of %0d cycles %s the other mapper", cycles,
               reaches ? "did not reach" : "reached");
    end
    if (received[0] != sent || received[1] != sent) begin
      errors++;
      $display("ERROR: %0d slots sent, %0d and %0d received", sent, received[0], received[1]);
    end
  endtask

  // Back to back with both mappers ready, every cycle carries a slot on both lanes
  task automatic stream(int unsigned cycles);
    int unsigned start;

    source_on <= 1'b1;
    mapper_ready <= '1;
    repeat (WARM_CYCLES) @(posedge clk);
    start = received[0];
    repeat (cycles) @(posedge clk);
    if (received[0] - start != cycles || received[1] - start != cycles) begin
      errors++;
      $display("ERROR: %0d and %0d slots in %0d cycles back to back", received[0] - start,
               received[1] - start, cycles);
    end
    source_on <= 1'b0;
    @(posedge clk);
    repeat (DRAIN_CYCLES) @(posedge clk);
  endtask

  initial begin
    rst_n = 1'b0;
    source_on = 1'b0;
    mapper_ready = '1;
    fault = 1'b0;
    watching = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    stream(200);
    stall(0, ENC_OUT_SLACK);
    stall(1, ENC_OUT_SLACK);
    fault <= 1'b1;
    stall(0, ENC_OUT_SLACK + 1);
    stall(1, ENC_OUT_SLACK + 1);
    stall(0, LONG_STALL);

    // Reset with one FIFO holding slots; the next stall must find both empty
    source_on <= 1'b1;
    mapper_ready <= 2'b10;
    repeat (40) @(posedge clk);
    rst_n <= 1'b0;
    fault <= 1'b0;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    mapper_ready <= '1;
    @(negedge clk);
    if (port_valid != '0) begin
      errors++;
      $display("ERROR: enc_out tvalid %b in the first cycle after reset", port_valid);
    end
    stall(1, ENC_OUT_SLACK);

    $display("forks: %0d transfers in lockstep, %0d after a fault", fork_transfers,
             fork_fault_transfers);
    if (fork_transfers < 200 || fork_fault_transfers < 200) begin
      errors++;
      $display("ERROR: too few fork transfers");
    end
    if (errors == 0 && fork_errors == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL");
      $fatal(1, "%0d errors, %0d in the fork", errors, fork_errors);
    end
  end

endmodule
