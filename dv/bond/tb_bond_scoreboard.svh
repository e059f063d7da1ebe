// Pairs in descriptor order: the pair structure of dec_out, the shell's flag counters and
// interrupt sources, and the pair latency. Each lane's frames are compared by its own
// single-instance scoreboard.
class tb_bond_scoreboard;
  protected virtual tb_fec_if bus;
  protected virtual tb_bond_if bond;
  protected tb_shared shared;
  protected tb_scoreboard lane_board[LANES];
  protected tb_bond_regs_model regs;

  tb_bond_pair pairs[$];

  // Edges at which u_lane0 took a slot with tlast, one for each pair
  protected longint unsigned instance_last[$];

  // Shell counters in register order (lane 0 early and missing, then lane 1), and the shell's
  // interrupt sources that the pairs raise
  longint unsigned shell_counters[SHELL_COUNTERS];
  bit [SHELL_IRQ_SOURCES-1:0] shell_irq_expected;

  // After a lockstep fault every pair in flight is taken unchecked until reset
  bit lenient;
  int lenient_pairs;

  // Latency of pairs with both lanes continuous and no framing error
  bit latency_check;
  int latency_expected;
  int latency_checked;
  int latency_failed;
  longint unsigned latency_min;
  longint unsigned latency_max;

  // Results
  int decoded_pairs;
  int error_pairs;
  int flagged_lanes[LANES];
  int framing_alone[LANES];
  int framing_both;

  function new(virtual tb_fec_if bus, virtual tb_bond_if bond, tb_shared shared,
               tb_scoreboard lane_board[LANES], tb_bond_regs_model regs);
    this.bus = bus;
    this.bond = bond;
    this.shared = shared;
    this.lane_board = lane_board;
    this.regs = regs;
    latency_min = '1;
  endfunction

  function bit idle();
    return pairs.size() == 0;
  endfunction

  function void flush();
    pairs.delete();
    instance_last.delete();
    foreach (shell_counters[n]) shell_counters[n] = 0;
    shell_irq_expected = '0;
    lenient = 1'b0;
  endfunction

  // Shell counter of one lane's flag: LANE0_EARLY, LANE0_MISSING, LANE1_EARLY, LANE1_MISSING
  static function int counter_index(int lane, bit missing);
    return 2 * lane + int'(missing);
  endfunction

  function void expect_pair(tb_bond_pair pair);
    pairs.push_back(pair);
    for (int lane = 0; lane < LANES; lane++) begin
      if (!pair.flags_written(lane)) continue;
      flagged_lanes[lane]++;
      if ((pair.flags[lane] & LANE_EARLY) != 0) count_flag(lane, 1'b0);
      if ((pair.flags[lane] & LANE_MISSING) != 0) count_flag(lane, 1'b1);
    end
  endfunction

  // Source 1 + n goes with counter n
  protected function void count_flag(int lane, bit missing);
    int index = counter_index(lane, missing);
    shell_counters[index]++;
    shell_irq_expected[1+index] = 1'b1;
  endfunction

  // Every lane's frames in flight are taken unchecked until reset
  function void stop_checking();
    lenient = 1'b1;
    foreach (pairs[n]) pairs[n].unchecked = 1'b1;
    foreach (lane_board[lane]) lane_board[lane].lenient = 1'b1;
  endfunction

  task run();
    bit last;
    forever begin
      @(posedge bus.clk);
      if (bond.lane_llr_tvalid[0] === 1'b1 && bond.lane_llr_tready[0] === 1'b1 &&
          bond.lane_llr_tlast[0] === 1'b1 && !shared.hold)
        instance_last.push_back(bus.cycle);
      if (shared.hold || bus.dec_out_tvalid !== 1'b1 || bus.dec_out_tready !== 1'b1) continue;
      last = bus.dec_out_tlast === 1'b1;

      // The lane scoreboards take the beat at this edge
      @(negedge bus.clk);
      beat(last);
    end
  endtask

  protected function void beat(bit last);
    tb_bond_pair pair;
    if (pairs.size() == 0) return;
    pair = pairs[0];
    pair.beats_seen++;
    if (!last) return;
    void'(pairs.pop_front());
    if (instance_last.size() > 0) pair.instance_last = instance_last.pop_front();
    if (lenient || pair.unchecked) begin
      lenient_pairs++;
      return;
    end

    // Both lanes' frames end with the pair's tlast beat
    for (int lane = 0; lane < LANES; lane++)
    if (!pair.dec[lane].checked)
      shared.error($sformatf(
                   "dec_out: %s: lane %0d's frame is still open after the pair's tlast beat %0d",
                   pair.describe(),
                   lane,
                   pair.beats_seen
                   ));
    if (pair.dec[0].valid()) begin
      decoded_pairs++;
      count_framing(pair);
    end else begin
      error_pairs++;
    end
    check_latency(pair);
    regs.pair_done(pair);
  endfunction

  // Checked pairs of a valid descriptor with an early or missing tlast on one lane or both
  protected function void count_framing(tb_bond_pair pair);
    bit [LANES-1:0] framed;
    foreach (framed[lane]) framed[lane] = pair.shape[lane] != SHAPE_NORMAL;
    if (framed == '1) framing_both++;
    else foreach (framed[lane]) if (framed[lane]) framing_alone[lane]++;
  endfunction

  // From slot N - 1 accepted on the later lane to the first cycle of the tlast beat
  protected function void check_latency(tb_bond_pair pair);
    longint unsigned later;
    longint unsigned latency;
    if (!latency_check || !pair.dec[0].valid()) return;
    for (int lane = 0; lane < LANES; lane++)
    if (pair.flags[lane] != 0 || pair.shape[lane] != SHAPE_NORMAL || !pair.dec[lane].continuous)
      return;
    later = pair.dec[0].last_cycle;
    if (pair.dec[1].last_cycle > later) later = pair.dec[1].last_cycle;
    latency = pair.dec[0].last_beat_valid - later;
    latency_checked++;
    if (latency < latency_min) latency_min = latency;
    if (latency > latency_max) latency_max = latency;
    if (latency == longint'(latency_expected)) return;
    latency_failed++;
    shared.error($sformatf(
                 "latency: %s: slot N-1 accepted in cycles %0d and %0d and taken by u_lane0 in cycle %0d, tlast beat valid in cycle %0d, %0d cycles, expected %0d",
                 pair.describe(),
                 pair.dec[0].last_cycle,
                 pair.dec[1].last_cycle,
                 pair.instance_last,
                 pair.dec[0].last_beat_valid,
                 latency,
                 latency_expected
                 ));
  endfunction
endclass
