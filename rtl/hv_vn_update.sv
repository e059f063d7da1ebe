// Variable-node side of one check row: v2c messages and posterior update
//
// The v2c step forms D = P - c_old exactly and sends sign (D < 0) and magnitude min(|D|, 31) to
// the check nodes; an edge out of use (absent or outside the frame) sends sign 0 and magnitude 31.
// D waits for the new c2v, and the update step writes sat(D + c_new, 127). Lanes are in check
// order throughout.
module hv_vn_update
  import hv_pkg::*;
  import hv_stage_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic advance,

    // Step STEP_ROTATE
    input ksel_e ksel,
    input logic [MAX_COLUMNS-1:0] in_use,
    input posterior_slot_t posterior,
    input logic [SLOT_SYMBOLS-1:0][MSG_W-1:0] c2v_old,

    // Step STEP_V2C
    output logic [SLOT_SYMBOLS-1:0][MSG_W-1:0] v2c,

    // Step STEP_CHECK
    input logic [SLOT_SYMBOLS-1:0][MSG_W-1:0] c2v_new,

    // Step STEP_UPDATE
    output posterior_slot_t updated
);

  localparam int unsigned DIFFERENCE_W = POST_W + 1;
  localparam int unsigned SUM_W = DIFFERENCE_W + 1;
  localparam logic [MAG_W-1:0] MAG_LIMIT = MAG_W'(MAG_MAX);
  localparam logic [POST_W-1:0] POST_LIMIT = POST_W'(POST_MAX);
  localparam column_table_t COLUMN_OF = column_table();

  typedef logic signed [DIFFERENCE_W-1:0] difference_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  function automatic difference_t message_value(logic [MSG_W-1:0] value);
    difference_t magnitude;
    magnitude = difference_t'(value[MAG_W-1:0]);
    return value[MSG_W-1] ? -magnitude : magnitude;
  endfunction

  // v2c
  difference_t difference[SLOT_SYMBOLS];
  logic [SLOT_SYMBOLS-1:0][MSG_W-1:0] message;

  always_comb begin
    for (int symbol = 0; symbol < SLOT_SYMBOLS; symbol++) begin
      logic [KSELS-1:0] in_use_of;
      difference_t negated;
      for (int kind = 0; kind < KSELS; kind++) begin
        in_use_of[kind] = in_use[COLUMN_OF[kind][symbol]];
      end
      difference[symbol] = difference_t'($signed(posterior[symbol])) -
          message_value(c2v_old[symbol]);
      negated = -difference[symbol];
      if (!in_use_of[ksel]) begin
        message[symbol] = {1'b0, MAG_LIMIT};
      end else if (difference[symbol] < 0) begin
        message[symbol] = {1'b1, negated > difference_t'(MAG_MAX) ? MAG_LIMIT : negated[MAG_W-1:0]};
      end else begin
        message[symbol] = {
          1'b0,
          difference[symbol] > difference_t'(MAG_MAX) ? MAG_LIMIT : difference[symbol][MAG_W-1:0]
        };
      end
    end
  end

  // D waits for the check nodes
  difference_t difference_q[CN_LATENCY+1][SLOT_SYMBOLS];

  // The check nodes see neutral messages until the first slot reaches them
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      v2c <= {SLOT_SYMBOLS{1'b0, MAG_LIMIT}};
    end else if (advance) begin
      v2c <= message;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      difference_q[0] <= difference;
      for (int step = 1; step <= CN_LATENCY; step++) begin
        difference_q[step] <= difference_q[step-1];
      end
    end
  end

  // Update
  posterior_slot_t saturated;

  always_comb begin
    for (int symbol = 0; symbol < SLOT_SYMBOLS; symbol++) begin
      sum_t sum;
      sum = sum_t'(difference_q[CN_LATENCY][symbol]) + sum_t'(message_value(c2v_new[symbol]));
      if (sum > sum_t'(POST_MAX)) begin
        saturated[symbol] = POST_LIMIT;
      end else if (sum < -sum_t'(POST_MAX)) begin
        saturated[symbol] = -POST_LIMIT;
      end else begin
        saturated[symbol] = sum[POST_W-1:0];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      updated <= saturated;
    end
  end

endmodule
