// Settle detector of one stage
//
// The lanes of each processed check slot that count are registered in the advance after its
// update, and in the next one the slot fails when a present edge inside the frame changed its hard
// decision or one of its checks is odd over the hard decisions just written. Forced positions count
// as zeros and never as changed, so the forced mask is rotated into check order with the row's
// rotations. A frame whose slots all passed is named on the stage's mark channel for one advance,
// MARK_STAGE_STEPS advances after its last slot entered.
module hv_settle
  import hv_pkg::*;
  import hv_stage_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic advance,

    // Step STEP_ROTATE, check order
    input logic [ROWS-1:0][SLOT_SYMBOLS-1:0] read_negative,

    // Step STEP_UPDATE; the forced mask is in natural order, the written signs in check order
    input logic slot_valid,
    input logic slot_first,
    input logic slot_last,
    input logic skip,
    input frame_number_t number,
    input ksel_e ksel,
    input logic [ROWS-1:0][MAX_COLUMNS-1:0] in_use,
    input rotation_t [ROWS-1:0][MAX_COLUMNS-1:0] rotation,
    input logic [ROWS-1:0][SLOT_SYMBOLS-1:0] forced,
    input logic [ROWS-1:0][SLOT_SYMBOLS-1:0] written_negative,

    output mark_t settled
);

  localparam int unsigned READ_STEPS = STEP_UPDATE - STEP_ROTATE;
  localparam int unsigned MAX_DELTA = SLOT_SYMBOLS / columns_of(KSEL_6);
  localparam column_table_t COLUMN_OF = column_table();

  if (MARK_STAGE_STEPS != STEP_UPDATE + 2) begin : g_step_check
    $error("hv_settle: the verdict is not registered MARK_STAGE_STEPS advances after entry");
  end

  // A check of degree kind is odd when its lanes k * delta + d hold an odd number of ones
  function automatic logic odd_check(logic [SLOT_SYMBOLS-1:0] hard, ksel_e kind);
    logic [MAX_DELTA-1:0] parity;
    if (!ksel_supported(kind)) return 1'b0;
    parity = '0;
    for (int symbol = 0; symbol < SLOT_SYMBOLS; symbol++) begin
      parity[symbol%delta_of(kind)] ^= hard[symbol];
    end
    return |parity;
  endfunction

  // Read signs until the update
  logic [ROWS-1:0][SLOT_SYMBOLS-1:0] read_negative_q[READ_STEPS];

  always_ff @(posedge clk) begin
    if (advance) begin
      read_negative_q[0] <= read_negative;
      for (int step = 1; step < READ_STEPS; step++) begin
        read_negative_q[step] <= read_negative_q[step-1];
      end
    end
  end

  // Lanes of each row that count, their written decisions and their changes, registered
  logic [ROWS-1:0][SLOT_SYMBOLS-1:0] hard_q;
  logic [ROWS-1:0][SLOT_SYMBOLS-1:0] changed_q;

  for (genvar row = 0; row < ROWS; row++) begin : g_row
    logic [SLOT_SYMBOLS-1:0] forced_check;
    logic [SLOT_SYMBOLS-1:0] counted;

    hv_shift_net #(
        .WIDTH  (1),
        .INVERSE(1'b0)
    ) rotate_forced (
        .ksel(ksel),
        .rotation(rotation[row]),
        .lanes_in(forced[row]),
        .lanes_out(forced_check)
    );

    always_comb begin
      for (int symbol = 0; symbol < SLOT_SYMBOLS; symbol++) begin
        logic [KSELS-1:0] in_use_of;
        for (int kind = 0; kind < KSELS; kind++) begin
          in_use_of[kind] = in_use[row][COLUMN_OF[kind][symbol]];
        end
        counted[symbol] = in_use_of[ksel] && !forced_check[symbol];
      end
    end

    always_ff @(posedge clk) begin
      if (advance) begin
        hard_q[row] <= written_negative[row] & counted;
        changed_q[row] <= (written_negative[row] ^ read_negative_q[READ_STEPS-1][row]) & counted;
      end
    end
  end

  // Judged slot
  logic judged_valid;
  logic judged_first;
  logic judged_last;
  ksel_e judged_ksel;
  frame_number_t judged_number;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      judged_valid  <= 1'b0;
      judged_first  <= 1'b0;
      judged_last   <= 1'b0;
      judged_ksel   <= KSEL_6;
      judged_number <= '0;
    end else if (advance) begin
      judged_valid  <= slot_valid && !skip;
      judged_first  <= slot_first;
      judged_last   <= slot_last;
      judged_ksel   <= ksel;
      judged_number <= number;
    end
  end

  logic judged_failed;

  always_comb begin
    logic [KSELS-1:0] odd;
    judged_failed = |changed_q;
    for (int row = 0; row < ROWS; row++) begin
      for (int kind = 0; kind < KSELS; kind++) begin
        odd[kind] = odd_check(hard_q[row], ksel_e'(kind));
      end
      judged_failed |= odd[judged_ksel];
    end
  end

  // Frame verdict
  logic frame_failed;
  logic failed_so_far;

  assign failed_so_far = (!judged_first && frame_failed) || judged_failed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_failed <= 1'b0;
      settled <= '0;
    end else if (advance) begin
      settled <= '0;
      if (judged_valid) begin
        frame_failed <= failed_so_far;
        settled <= '{valid: judged_last && !failed_so_far, number: judged_number};
      end
    end
  end

endmodule
