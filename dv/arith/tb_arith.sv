// Unit test of the shift network, the record expansion and the check-node array
module tb_arith;
  import hv_pkg::*;

  localparam int unsigned WIDTH = POST_W;
  localparam int unsigned SHIFT_TRIALS = 300;
  localparam int unsigned EXPAND_TRIALS = 300;
  localparam int unsigned CN_CYCLES = 6000;
  localparam int unsigned REPORT_LIMIT = 20;
  localparam int unsigned CN_LATENCY = 2;

  typedef logic [SLOT_SYMBOLS-1:0][WIDTH-1:0] lanes_t;
  typedef logic [SLOT_SYMBOLS-1:0][MSG_W-1:0] messages_t;
  typedef check_summary_t [GROUP_LANES-1:0] summaries_t;
  typedef rotation_t [MAX_COLUMNS-1:0] rotations_t;
  typedef logic [MAX_COLUMNS-1:0] columns_t;

  typedef struct {
    ksel_e ksel;
    logic [OFFSET_W-1:0] offset;
    columns_t in_use;
    messages_t v2c;
  } cn_input_t;

  // Check record as the specification defines it
  typedef struct {
    int min1;
    int min2;
    int position;
    bit parity;
  } reference_check_t;

  int   errors = 0;
  int   seed;
  logic clk;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  task automatic fail(string message);
    errors++;
    if (errors <= REPORT_LIMIT) $display("ERROR %0t: %s", $time, message);
  endtask

  function automatic int magnitude_of(logic [MSG_W-1:0] message);
    return int'(message) % (MAG_MAX + 1);
  endfunction

  // Column k of check d: the message at k*delta + d
  function automatic reference_check_t reference_check(ksel_e ksel, messages_t messages, int check);
    reference_check_t result;
    int columns;
    int delta;
    columns = int'(columns_of(ksel));
    delta = int'(delta_of(ksel));
    result.min1 = MAG_MAX + 1;
    result.position = 0;
    result.parity = 1'b0;
    for (int column = 0; column < columns; column++) begin
      if (magnitude_of(messages[column*delta+check]) < result.min1) begin
        result.min1 = magnitude_of(messages[column*delta+check]);
        result.position = column;
      end
      result.parity ^= messages[column*delta+check][MSG_W-1];
    end
    result.min2 = MAG_MAX + 1;
    for (int column = 0; column < columns; column++) begin
      if (column != result.position && magnitude_of(messages[column*delta+check]) < result.min2)
        result.min2 = magnitude_of(messages[column*delta+check]);
    end
    return result;
  endfunction

  // New c2v of the edge of one column from a check's record
  function automatic logic [MSG_W-1:0] reference_c2v(int min1, int min2, int position, bit parity,
                                                     bit edge_sign, int column, int offset);
    int minimum;
    logic [MAG_W-1:0] magnitude;
    minimum   = column == position ? min2 : min1;
    magnitude = minimum > offset ? MAG_W'(minimum - offset) : '0;
    return {parity ^ edge_sign, magnitude};
  endfunction

  // A column out of use keeps the sign and gets magnitude 0
  function automatic logic [MSG_W-1:0] unused_c2v(logic [MSG_W-1:0] message);
    return {message[MSG_W-1], MAG_W'(0)};
  endfunction

  // A quarter of the columns absent
  function automatic rotations_t random_rotations(ksel_e ksel);
    rotations_t rotation;
    for (int column = 0; column < MAX_COLUMNS; column++) begin
      if (ksel_supported(ksel) && column < int'(columns_of(ksel)))
        rotation[column] = $urandom_range(
            3
        ) == 0 ? ABSENT_ROTATION : ROT_W'($urandom_range(
            delta_of(ksel) - 1
        ));
      else rotation[column] = ROT_W'($urandom);
    end
    return rotation;
  endfunction

  // Every column in use, or each out of use with odds of one in four
  function automatic columns_t random_in_use();
    columns_t in_use = '1;
    if ($urandom_range(1) == 0) begin
      for (int column = 0; column < MAX_COLUMNS; column++) in_use[column] = $urandom_range(3) != 0;
    end
    return in_use;
  endfunction

  // Tie-heavy, uniform, mostly saturated or all-equal magnitudes
  function automatic messages_t random_messages();
    messages_t messages;
    int mode;
    logic [MAG_W-1:0] level;
    mode  = $urandom_range(3);
    level = MAG_W'($urandom);
    for (int symbol = 0; symbol < SLOT_SYMBOLS; symbol++) begin
      messages[symbol][MSG_W-1] = 1'($urandom);
      case (mode)
        0: messages[symbol][MAG_W-1:0] = MAG_W'($urandom_range(3));
        1: messages[symbol][MAG_W-1:0] = MAG_W'($urandom_range(MAG_MAX));
        2:
        messages[symbol][MAG_W-1:0] = $urandom_range(7) == 0 ? MAG_W'($urandom_range(MAG_MAX)) :
            MAG_W'(MAG_MAX);
        default: messages[symbol][MAG_W-1:0] = level;
      endcase
    end
    return messages;
  endfunction

  // Shift network
  ksel_e shift_ksel;
  rotations_t shift_rotation;
  lanes_t natural;
  lanes_t checked;
  lanes_t restored;
  lanes_t unrotated;

  hv_shift_net #(
      .WIDTH  (WIDTH),
      .INVERSE(1'b0)
  ) forward_net (
      .ksel(shift_ksel),
      .rotation(shift_rotation),
      .lanes_in(natural),
      .lanes_out(checked)
  );

  hv_shift_net #(
      .WIDTH  (WIDTH),
      .INVERSE(1'b1)
  ) return_net (
      .ksel(shift_ksel),
      .rotation(shift_rotation),
      .lanes_in(checked),
      .lanes_out(restored)
  );

  hv_shift_net #(
      .WIDTH  (WIDTH),
      .INVERSE(1'b1)
  ) inverse_net (
      .ksel(shift_ksel),
      .rotation(shift_rotation),
      .lanes_in(natural),
      .lanes_out(unrotated)
  );

  task automatic test_shift(ksel_e ksel);
    int delta;
    int checked_lanes;
    lanes_t expected_forward;
    lanes_t expected_inverse;
    int absent_lanes;
    checked_lanes = 0;
    absent_lanes  = 0;
    for (int trial = 0; trial < SHIFT_TRIALS; trial++) begin
      shift_ksel = ksel;
      shift_rotation = random_rotations(ksel);
      for (int symbol = 0; symbol < SLOT_SYMBOLS; symbol++) natural[symbol] = WIDTH'($urandom);
      #1;
      if (!ksel_supported(ksel)) begin
        if ($isunknown({checked, restored, unrotated})) fail("shift network X on unsupported K");
        checked_lanes++;
        continue;
      end
      delta = int'(delta_of(ksel));
      for (int column = 0; column < int'(columns_of(ksel)); column++) begin
        for (int lane = 0; lane < delta; lane++) begin
          expected_forward[column*delta+lane] =
              natural[column*delta+(lane+int'(shift_rotation[column]))%delta];
          expected_inverse[column*delta+(lane+int'(shift_rotation[column]))%delta] =
              natural[column*delta+lane];
        end
      end

      // An absent column only has to come back to its own lanes
      for (int symbol = 0; symbol < SLOT_SYMBOLS; symbol++) begin
        if (!entry_present(shift_rotation[symbol/delta])) begin
          expected_forward[symbol] = checked[symbol];
          expected_inverse[symbol] = unrotated[symbol];
          absent_lanes++;
        end
      end
      for (int symbol = 0; symbol < SLOT_SYMBOLS; symbol++) begin
        if (checked[symbol] !== expected_forward[symbol])
          fail($sformatf(
               "forward K=%0d symbol %0d: %0h, expected %0h",
               columns_of(
                   ksel
               ),
               symbol,
               checked[symbol],
               expected_forward[symbol]
               ));
        if (unrotated[symbol] !== expected_inverse[symbol])
          fail($sformatf(
               "inverse K=%0d symbol %0d: %0h, expected %0h",
               columns_of(
                   ksel
               ),
               symbol,
               unrotated[symbol],
               expected_inverse[symbol]
               ));
        if (restored[symbol] !== natural[symbol])
          fail($sformatf(
               "round trip K=%0d symbol %0d: %0h, expected %0h",
               columns_of(
                   ksel
               ),
               symbol,
               restored[symbol],
               natural[symbol]
               ));
        checked_lanes++;
      end
    end
    if (ksel_supported(ksel))
      $display(
          "shift network K=%0d: %0d lanes checked, %0d of them absent",
          columns_of(
              ksel
          ),
          checked_lanes,
          absent_lanes
      );
    else
      $display(
          "shift network K=%0d: unsupported, %0d rows free of X", columns_of(ksel), checked_lanes
      );
  endtask

  // Record expansion
  ksel_e expand_ksel;
  logic [OFFSET_W-1:0] expand_offset;
  columns_t expand_in_use;
  summaries_t expand_summary;
  logic [SLOT_SYMBOLS-1:0] expand_sign;
  messages_t expand_c2v;

  hv_check_expand expand (
      .ksel(expand_ksel),
      .offset(expand_offset),
      .in_use(expand_in_use),
      .summary(expand_summary),
      .sign(expand_sign),
      .c2v(expand_c2v)
  );

  task automatic test_expand(ksel_e ksel);
    int delta;
    int column;
    int check;
    logic [MSG_W-1:0] expected;
    for (int trial = 0; trial < EXPAND_TRIALS; trial++) begin
      expand_ksel   = ksel;
      expand_offset = OFFSET_W'($urandom);
      expand_in_use = random_in_use();
      for (int entry = 0; entry < GROUP_LANES; entry++) begin
        expand_summary[entry].min1 = MAG_W'($urandom);
        expand_summary[entry].min2 = MAG_W'($urandom);
        expand_summary[entry].parity = 1'($urandom);
        expand_summary[entry].position = ksel_supported(ksel) ?
            COLUMN_W'($urandom_range(columns_of(ksel) - 1)) : COLUMN_W'($urandom);
      end
      expand_sign = {SLOT_SYMBOLS{1'b0}};
      for (int symbol = 0; symbol < SLOT_SYMBOLS; symbol++) expand_sign[symbol] = 1'($urandom);
      #1;
      if (!ksel_supported(ksel)) begin
        if ($isunknown(expand_c2v)) fail("record expansion X on unsupported K");
        continue;
      end
      delta = int'(delta_of(ksel));
      for (int symbol = 0; symbol < SLOT_SYMBOLS; symbol++) begin
        column = symbol / delta;
        check = symbol % delta;
        expected = reference_c2v(
            int'(expand_summary[check].min1),
            int'(expand_summary[check].min2),
            int'(expand_summary[check].position),
            expand_summary[check].parity,
            expand_sign[symbol],
            column,
            int'(expand_offset)
        );
        if (!expand_in_use[column]) expected = unused_c2v(expected);
        if (expand_c2v[symbol] !== expected)
          fail($sformatf(
               "expand K=%0d symbol %0d: %0h, expected %0h",
               columns_of(
                   ksel
               ),
               symbol,
               expand_c2v[symbol],
               expected
               ));
      end
    end
    if (ksel_supported(ksel))
      $display("record expansion K=%0d: %0d rows checked", columns_of(ksel), EXPAND_TRIALS);
    else
      $display(
          "record expansion K=%0d: unsupported, %0d rows free of X", columns_of(ksel), EXPAND_TRIALS
      );
  endtask

  // Check-node array
  logic rst_n;
  logic advance;
  ksel_e cn_ksel;
  logic [OFFSET_W-1:0] cn_offset;
  columns_t cn_in_use;
  messages_t v2c;
  summaries_t summary;
  logic [SLOT_SYMBOLS-1:0] sign;
  messages_t c2v;

  hv_cn_array cn_array (
      .clk(clk),
      .rst_n(rst_n),
      .advance(advance),
      .ksel(cn_ksel),
      .offset(cn_offset),
      .in_use(cn_in_use),
      .v2c(v2c),
      .summary(summary),
      .sign(sign),
      .c2v(c2v)
  );

  int rows_per_ksel[KSELS];
  int tied_checks;
  int unused_edges;

  task automatic check_row(cn_input_t row);
    reference_check_t expected;
    int delta;
    int position;
    logic [MSG_W-1:0] expected_c2v;
    if (!ksel_supported(row.ksel)) begin
      if ($isunknown({summary, sign, c2v})) fail("check-node array X on unsupported K");
      rows_per_ksel[int'(row.ksel)]++;
      return;
    end
    delta = int'(delta_of(row.ksel));
    for (int check = 0; check < delta; check++) begin
      expected = reference_check(row.ksel, row.v2c, check);
      position = int'(summary[check].position);
      if (expected.min1 == expected.min2) tied_checks++;
      if (int'(summary[check].min1) != expected.min1 || int'(summary[check].min2) != expected.min2
          || summary[check].parity !== expected.parity)
        fail($sformatf(
             "check K=%0d d=%0d: min1 %0d min2 %0d parity %0b, expected %0d %0d %0b",
             columns_of(
                 row.ksel
             ),
             check,
             summary[check].min1,
             summary[check].min2,
             summary[check].parity,
             expected.min1,
             expected.min2,
             expected.parity
             ));
      if (position >= int'(columns_of(row.ksel)))
        fail($sformatf("check K=%0d d=%0d: position %0d", columns_of(row.ksel), check, position));
      else if (magnitude_of(row.v2c[position*delta+check]) != expected.min1)
        fail($sformatf(
             "check K=%0d d=%0d: position %0d holds %0d, min1 %0d",
             columns_of(
                 row.ksel
             ),
             check,
             position,
             magnitude_of(
                 row.v2c[position*delta+check]
             ),
             expected.min1
             ));
    end
    for (int symbol = 0; symbol < SLOT_SYMBOLS; symbol++) begin
      expected = reference_check(row.ksel, row.v2c, symbol % delta);
      expected_c2v = reference_c2v(
          expected.min1,
          expected.min2,
          expected.position,
          expected.parity,
          row.v2c[symbol][MSG_W-1],
          symbol / delta,
          int'(row.offset)
      );
      if (!row.in_use[symbol/delta]) begin
        expected_c2v = unused_c2v(expected_c2v);
        unused_edges++;
      end
      if (sign[symbol] !== row.v2c[symbol][MSG_W-1])
        fail($sformatf("sign K=%0d symbol %0d", columns_of(row.ksel), symbol));
      if (c2v[symbol] !== expected_c2v)
        fail($sformatf(
             "c2v K=%0d symbol %0d: %0h, expected %0h",
             columns_of(
                 row.ksel
             ),
             symbol,
             c2v[symbol],
             expected_c2v
             ));
    end
    rows_per_ksel[int'(row.ksel)]++;
  endtask

  task automatic test_cn_array();
    cn_input_t history[CN_LATENCY];
    int advances;
    int gap;
    cn_ksel = KSEL_6;
    cn_offset = '0;
    cn_in_use = '0;
    v2c = {SLOT_SYMBOLS{1'b0, MAG_W'(MAG_MAX)}};
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    advances = 0;
    gap = 0;
    for (int cycle = 0; cycle < CN_CYCLES; cycle++) begin
      @(negedge clk);
      if (advances >= CN_LATENCY) check_row(history[CN_LATENCY-1]);

      // Advance with random gaps, inputs changing every cycle
      if (gap > 0) begin
        advance = 1'b0;
        gap--;
      end else begin
        advance = 1'b1;
        if ($urandom_range(3) == 0) gap = $urandom_range(5);
      end
      cn_ksel = ksel_e'($urandom_range(KSELS - 1));
      cn_offset = OFFSET_W'($urandom);
      cn_in_use = random_in_use();
      v2c = random_messages();

      // Columns out of use send neutral messages
      if (ksel_supported(cn_ksel)) begin
        for (int symbol = 0; symbol < SLOT_SYMBOLS; symbol++) begin
          if (!cn_in_use[column_of(symbol, cn_ksel)]) v2c[symbol] = {1'b0, MAG_W'(MAG_MAX)};
        end
      end

      @(posedge clk);
      if (advance) begin
        for (int stage = CN_LATENCY - 1; stage > 0; stage--) history[stage] = history[stage-1];
        history[0] = '{ksel: cn_ksel, offset: cn_offset, in_use: cn_in_use, v2c: v2c};
        advances++;
      end
    end
    for (int kind = 0; kind < KSELS; kind++) begin
      if (ksel_supported(ksel_e'(kind)))
        $display(
            "check-node array K=%0d: %0d rows checked",
            columns_of(
                ksel_e'(kind)
            ),
            rows_per_ksel[kind]
        );
      else
        $display(
            "check-node array K=%0d: unsupported, %0d rows free of X",
            columns_of(
                ksel_e'(kind)
            ),
            rows_per_ksel[kind]
        );
    end
    $display("check-node array: %0d checks with min1 = min2, %0d edges out of use", tied_checks,
             unused_edges);
  endtask

  initial begin
    rst_n   = 1'b0;
    advance = 1'b0;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    $display("tb_arith: Z=%0d in %0d lane groups", SLOT_SYMBOLS, LANE_GROUPS);

    for (int kind = 0; kind < KSELS; kind++) test_shift(ksel_e'(kind));
    for (int kind = 0; kind < KSELS; kind++) test_expand(ksel_e'(kind));
    test_cn_array();

    for (int kind = 0; kind < KSELS; kind++) begin
      if (ksel_supported(ksel_e'(kind)) && rows_per_ksel[kind] == 0)
        fail($sformatf("no check-node rows for K=%0d", columns_of(ksel_e'(kind))));
    end

    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
