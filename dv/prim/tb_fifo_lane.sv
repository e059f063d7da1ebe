// One hv_fifo against a queue model, driven through fill, drain, random and streaming phases
module tb_fifo_lane
  import tb_prim_pkg::*;
#(
    parameter int unsigned WIDTH = 16,
    parameter int unsigned DEPTH = 8,
    parameter int unsigned PHASE_CYCLES = 500
) (
    input  logic        clk,
    input  logic        rst_n,
    output int unsigned errors,
    output int unsigned transfers,
    output bit          saw_full
);

  localparam int unsigned COUNT_WIDTH = $clog2(DEPTH + 1);

  logic push;
  logic [WIDTH-1:0] push_data;
  logic pop;
  logic [WIDTH-1:0] pop_data;
  logic full;
  logic empty;
  logic [COUNT_WIDTH-1:0] count;

  hv_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(push_data),
      .pop      (pop),
      .pop_data (pop_data),
      .full     (full),
      .empty    (empty),
      .count    (count)
  );

  // Stimulus, between clock edges
  int unsigned cycle = 0;
  int unsigned push_percent;
  int unsigned pop_percent;

  always @(negedge clk) begin
    cycle++;
    case ((cycle / PHASE_CYCLES) % 4)
      0: begin
        push_percent = 50;
        pop_percent  = 50;
      end
      1: begin
        push_percent = 90;
        pop_percent  = 10;
      end
      2: begin
        push_percent = 10;
        pop_percent  = 90;
      end
      default: begin
        push_percent = 100;
        pop_percent  = 100;
      end
    endcase

    // During reset the inputs are random; the FIFO must ignore them
    if (!rst_n) begin
      push = chance(50);
      pop  = chance(50);
    end else begin
      pop  = !empty && chance(pop_percent);
      push = (!full || pop) && chance(push_percent);
    end
    push_data = WIDTH'(random_bits(WIDTH));
  end

  // Scoreboard
  logic [WIDTH-1:0] model[$];

  initial begin
    errors = 0;
    transfers = 0;
    saw_full = 1'b0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      model.delete();
    end else begin
      if (int'(count) != model.size()) begin
        errors++;
        $display("ERROR %m: count %0d, model holds %0d", count, model.size());
      end
      if (full) begin
        saw_full = 1'b1;
      end
      if (pop && !empty) begin
        if (model.size() == 0) begin
          errors++;
          $display("ERROR %m: pop with the model empty");
        end else begin
          if (pop_data !== model[0]) begin
            errors++;
            $display("ERROR %m: popped %h, expected %h", pop_data, model[0]);
          end
          void'(model.pop_front());
          transfers++;
        end
      end
      if (push && (!full || pop)) begin
        model.push_back(push_data);
      end
    end
  end

endmodule
