// One hv_skid_buf against a queue model, with random valid and backpressure
module tb_skid_lane
  import tb_prim_pkg::*;
#(
    parameter int unsigned WIDTH = 16,
    parameter int unsigned PHASE_CYCLES = 500
) (
    input  logic        clk,
    input  logic        rst_n,
    output int unsigned errors,
    output int unsigned transfers
);

  logic in_valid;
  logic in_ready;
  logic [WIDTH-1:0] in_data;
  logic out_valid;
  logic out_ready;
  logic [WIDTH-1:0] out_data;

  hv_skid_buf #(
      .WIDTH(WIDTH)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data)
  );

  // Stimulus: the source holds a beat until it is taken, as AXI-Stream requires
  int unsigned cycle = 0;
  bit streaming;
  bit taken;

  always @(negedge clk) begin
    cycle++;
    streaming = (cycle / PHASE_CYCLES) % 2 == 1;
    if (!rst_n || !in_valid || taken) begin
      in_valid = streaming || chance(60);
      in_data  = WIDTH'(random_bits(WIDTH));
    end
    out_ready = streaming || chance(60);
  end

  // Scoreboard
  logic [WIDTH-1:0] model[$];
  int unsigned streaming_cycles;

  initial begin
    errors = 0;
    transfers = 0;
    streaming_cycles = 0;
    taken = 1'b0;
  end

  always @(posedge clk) begin
    taken = in_valid && in_ready;
    if (!rst_n) begin
      model.delete();
    end else begin
      if (out_valid && out_ready) begin
        if (model.size() == 0) begin
          errors++;
          $display("ERROR %m: output beat with the model empty");
        end else begin
          if (out_data !== model[0]) begin
            errors++;
            $display("ERROR %m: output %h, expected %h", out_data, model[0]);
          end
          void'(model.pop_front());
          transfers++;
        end
      end
      if (taken) begin
        model.push_back(in_data);
      end

      // With the sink always ready, a beat must move every cycle
      if (streaming && !taken) begin
        streaming_cycles++;
        if (streaming_cycles > 2) begin
          errors++;
          $display("ERROR %m: no beat accepted while streaming");
        end
      end else begin
        streaming_cycles = 0;
      end
    end
  end

endmodule
