// A queued APB transfer and the response that the test expects of it
class tb_bond_apb_check extends tb_bond_apb_request;
  logic [APB_DATA_W-1:0] expected;
  logic [APB_DATA_W-1:0] mask = '1;
  bit expect_error;
  string when;
endclass

// Register, ECC, lockstep, reset and output stall tests of the bonded block
class tb_bond_reg_tests extends tb_bond_tests;

  // Windows of the 14-bit address
  localparam int BROADCAST = tb_bond_regs_model::BROADCAST;
  localparam int LANE0_WINDOW = tb_bond_regs_model::LANE0_WINDOW;
  localparam int LANE1_WINDOW = tb_bond_regs_model::LANE1_WINDOW;
  localparam int SHELL_WINDOW = tb_bond_regs_model::SHELL_WINDOW;

  // Shell registers and fields
  localparam logic [11:0] SHELL_STATUS_OFFSET = tb_bond_regs_model::SHELL_STATUS_OFFSET;
  localparam logic [11:0] SHELL_FAULT_OFFSET = tb_bond_regs_model::SHELL_FAULT_OFFSET;
  localparam logic [11:0] SHELL_IRQ_STATUS_OFFSET = tb_bond_regs_model::SHELL_IRQ_STATUS_OFFSET;
  localparam logic [11:0] SHELL_IRQ_ENABLE_OFFSET = tb_bond_regs_model::SHELL_IRQ_ENABLE_OFFSET;
  localparam int unsigned SHELL_REGISTERS = 8;
  localparam int unsigned GROUPS = tb_bond_regs_model::GROUPS;
  localparam int unsigned GROUP_DEC_OUT = tb_bond_regs_model::GROUP_DEC_OUT;
  localparam int unsigned GROUP_APB = tb_bond_regs_model::GROUP_APB;

  localparam longint unsigned ARM_LIMIT = 100_000;
  localparam longint unsigned FATAL_LIMIT = 100_000;
  localparam int unsigned FAULT_SETTLE = 16;
  // The stall starts at slot STALL_STEADY and its watch ends before the mapper has produced
  // STALL_STEADY + ENC_OUT_SLACK + 80 slots, inside the first of the two frames
  localparam int unsigned STALL_FRAME = 400;
  localparam int unsigned STALL_STEADY = 200;
  localparam int unsigned STALL_REACH = 8;

  protected bit traffic_stop;
  protected bit traffic_held;

  // ECC_INJECT of each lane as last written, ARM clear
  protected logic [APB_DATA_W-1:0] inject_fields[LANES] = '{default: '0};

  // APB transfers queued back to back
  protected tb_bond_apb_check batch[$];

  function new(virtual tb_fec_if lane0, virtual tb_fec_if lane1, virtual tb_bond_if bond);
    super.new(lane0, lane1, bond);
  endfunction

  virtual task run_more(string test, output bit known);
    known = 1'b1;
    env.regs.has_statistics = has_statistics;
    case (test)
      "registers": test_registers();
      "commit": test_commit();
      "lane_errors": test_lane_errors();
      "lockstep": test_lockstep();
      "lockstep_groups": test_lockstep_groups();
      "lockstep_apb": test_lockstep_apb();
      "apb_reads": test_apb_reads();
      "enc_stall": test_enc_stall();
      "reset": test_reset(12);
      "reset_short": test_reset(1);
      default: known = 1'b0;
    endcase
  endtask

  // Register access

  function logic [BOND_ADDR_W-1:0] at(int window, logic [APB_ADDR_W-1:0] offset);
    return {2'(window), offset};
  endfunction

  // A shell register against the model, with the lanes' irq as they are before the read
  task check_shell(logic [APB_ADDR_W-1:0] offset, string when);
    logic [APB_DATA_W-1:0] data;
    logic [APB_DATA_W-1:0] expected;
    bit error;
    logic [LANES-1:0] lane_irq = bond.lane_irq;
    string name = env.regs.shell_name(offset);
    expected = env.regs.shell_read(offset, lane_irq[0], lane_irq[1], error);
    env.read_at(at(SHELL_WINDOW, offset), data, error);
    if (data !== expected)
      env.shared.error(
          $sformatf(
          "%s (shell 0x%03h) %s: expected 0x%08h seen 0x%08h", name, offset, when, expected, data));
  endtask

  task check_shell_all(string when);
    for (int n = 0; n < SHELL_REGISTERS; n++) check_shell(APB_ADDR_W'(4 * n), when);
  endtask

  // One instance register in both lane windows and the broadcast window
  task check_lanes(logic [APB_ADDR_W-1:0] offset, logic [APB_DATA_W-1:0] lane0_value,
                   logic [APB_DATA_W-1:0] lane1_value, string name,
                   logic [APB_DATA_W-1:0] mask = '1);
    env.check_at(at(LANE0_WINDOW, offset), lane0_value, {"lane 0 ", name}, mask);
    env.check_at(at(LANE1_WINDOW, offset), lane1_value, {"lane 1 ", name}, mask);
    env.check_at(at(BROADCAST, offset), env.regs.window_read(
                 BROADCAST, offset, lane0_value, lane1_value), {"broadcast ", name}, mask);
  endtask

  // irq against both lanes' irq and the shell's sources
  task check_irq(string when);
    logic [LANES-1:0] lane_irq;
    env.cycles(2);
    lane_irq = bond.lane_irq;
    if (lane0.irq !== env.regs.irq(lane_irq[0], lane_irq[1]))
      env.shared.error($sformatf(
                       "irq %s: %b with lane irqs %b, SHELL_IRQ_STATUS 0x%02h and SHELL_IRQ_ENABLE 0x%02h",
                       when,
                       lane0.irq,
                       lane_irq,
                       env.regs.irq_status,
                       env.regs.irq_enable
                       ));
  endtask

  // A write through an instance window, refused or taken as the window's rules say
  task write_window(int window, logic [APB_ADDR_W-1:0] offset, logic [APB_DATA_W-1:0] data,
                    logic [3:0] strobe = 4'hf);
    env.write_at(at(window, offset), data, strobe, env.regs.write_refused(window, offset));
  endtask

  task write_shell(logic [APB_ADDR_W-1:0] offset, logic [APB_DATA_W-1:0] data,
                   logic [3:0] strobe = 4'hf);
    bit error = env.regs.shell_write(offset, data, strobe);
    env.write_at(at(SHELL_WINDOW, offset), data, strobe, error);
  endtask

  // Counters and interrupts of both lanes and of the shell, then every source cleared
  task check_all();
    env.check_counters();
    env.regs.irq_status = '0;
    check_shell_all("after the counters were checked");
  endtask

  // A broadcast CLEAR_COUNTERS clears the counters of both lanes and of the shell
  task clear_counters();
    env.write_register(ADDR_CTRL, 32'h1 << CTRL_CLEAR_COUNTERS);
    env.regs.clear_counters();
    foreach (env.lane_board[lane]) begin
      foreach (env.lane_board[lane].counters[n]) env.lane_board[lane].counters[n] = 0;
      env.lane_board[lane].ecc_corrected = 0;
      env.lane_board[lane].ecc_uncorrect = 0;
    end
    foreach (env.pairs.shell_counters[n]) env.pairs.shell_counters[n] = 0;
  endtask

  // ECC_INJECT of a place
  function logic [APB_DATA_W-1:0] inject_word(int memory, int stage, int bank, int bit0, int bit1,
                                              bit double_flip, bit arm = 1'b1);
    logic [APB_DATA_W-1:0] value = '0;
    value[INJECT_ARM] = arm;
    value[INJECT_DOUBLE] = double_flip;
    value[INJECT_MEMORY+:2] = 2'(memory);
    value[INJECT_STAGE+:4] = 4'(stage);
    value[INJECT_BANK+:8] = 8'(bank);
    value[INJECT_BIT0+:6] = 6'(bit0);
    value[INJECT_BIT1+:6] = 6'(bit1);
    return value;
  endfunction

  function int stored_bits(int data_bits);
    int checks = 1;
    while ((1 << checks) < data_bits + checks + 1) checks++;
    return data_bits + checks + 1;
  endfunction

  // Waits until the lane's injection has been applied
  task wait_disarmed(int lane);
    logic [APB_DATA_W-1:0] data;
    longint unsigned start = bond.cycle;
    forever begin
      env.read_at(env.lane_address(lane, ADDR_ECC_INJECT), data);
      if (data[INJECT_ARM] !== 1'b1) break;
      if (bond.cycle - start > ARM_LIMIT) begin
        env.shared.error($sformatf(
                         "lane %0d: ECC_INJECT still armed after %0d cycles", lane, ARM_LIMIT));
        break;
      end
      env.cycles(16);
    end
  endtask

  // Frames of one lane that carried the status bit of an injection
  function int flagged(int lane, int status_bit);
    int count = 0;
    foreach (env.lane_board[lane].ecc_candidates[n])
    if (env.lane_board[lane].ecc_candidates[n].ecc_seen[status_bit] === 1'b1) count++;
    return count;
  endfunction

  // Pairs

  // Noiseless pairs of one-beat or longer frames
  function tb_bond_pair clean_pair(int profile = -1, size_e size = SIZE_BEATS);
    int length;
    int shorten;
    if (profile < 0) profile = enabled_profile();
    env.frame_size(profile, size, length, shorten);
    return env.make_pair(profile, length, shorten, CHANNEL_NOISELESS);
  endfunction

  // A pair whose lanes have channels of their own
  function tb_bond_pair split_pair(int profile, int length, int shorten, channel_e channel0,
                                   real ebn0_0, channel_e channel1, real ebn0_1);
    tb_bond_pair pair = new();
    channel_e channels[LANES] = '{channel0, channel1};
    real ebn0[LANES] = '{ebn0_0, ebn0_1};
    int tag = env.next_tag;
    for (int lane = 0; lane < LANES; lane++) begin
      env.next_tag = tag;
      pair.shape[lane] = SHAPE_NORMAL;
      pair.arg[lane] = 0;
      pair.dec[lane] = env.make_dec(profile, length, shorten, channels[lane], ebn0[lane]);
    end
    env.finish_pair(pair);
    return pair;
  endfunction

  // Random pairs on both directions until stopped
  task traffic(int error_percent);
    tb_bond_pair pair;
    while (!traffic_stop) begin
      while (!traffic_stop && (traffic_held || env.lane_llr[0].waiting() >= 4 ||
                               env.lane_llr[1].waiting() >= 4 || env.lane_info[0].waiting() >= 4))
      env.cycles(1);
      if (traffic_stop) break;
      if (random.chance(50)) begin
        pair = env.random_pair(env.random_size(), error_percent);
        if (pair != null) env.submit_pair(pair);
      end else begin
        pair = env.random_enc_pair(env.random_size(), error_percent);
        if (pair != null) env.submit_enc_pair(pair);
      end
      env.cycles(pair == null ? 8 : random.below(150));
    end
  endtask

  // Lockstep

  // The shell's record of a lockstep fault against the differences seen at the instances' outputs
  task check_lockstep_state(string when);
    logic [APB_DATA_W-1:0] status;
    logic [APB_DATA_W-1:0] groups;
    bit seen;
    env.cycles(2);
    seen = env.points.difference_seen;
    env.read_at(at(SHELL_WINDOW, SHELL_STATUS_OFFSET), status);
    env.read_at(at(SHELL_WINDOW, SHELL_FAULT_OFFSET), groups);
    if (status[tb_bond_regs_model::FIELD_LOCKSTEP_FAULT] !== seen)
      env.shared.error($sformatf(
                       "SHELL_STATUS %s: LOCKSTEP_FAULT %b, while the instances' outputs %s",
                       when,
                       status[tb_bond_regs_model::FIELD_LOCKSTEP_FAULT],
                       seen ? $sformatf(
                           "differed first in cycle %0d", env.points.first_difference
                       ) : "never differed"
                       ));
    if (groups !== (seen ? APB_DATA_W'(env.points.first_groups) : '0))
      env.shared.error($sformatf(
                       "SHELL_FAULT %s: 0x%08h, the instances' outputs differed first in groups 0x%02h",
                       when,
                       groups,
                       seen ? env.points.first_groups : '0
                       ));
    if (seen) env.regs.lockstep_difference(env.points.first_groups);
  endtask

  task check_in_lockstep(string when);
    if (env.points.difference_seen)
      env.shared.error($sformatf(
                       "%s: the instances' outputs differed in cycle %0d (groups 0x%02h)",
                       when,
                       env.points.first_difference,
                       env.points.first_groups
                       ));
    check_lockstep_state(when);
  endtask

  // A fault made by the test: the shell's registers and interrupt, with the interrupt source set
  // in the cycle after the first difference
  task check_fault(string when, logic [GROUPS-1:0] expected_groups = '0);
    env.cycles(FAULT_SETTLE);
    if (!env.points.difference_seen) begin
      env.shared.error($sformatf("%s: the instances' compared outputs never differed", when));
      return;
    end
    if (expected_groups != '0 && env.points.first_groups !== expected_groups)
      env.shared.error($sformatf(
                       "%s: the instances differed first in groups 0x%02h, the test made 0x%02h",
                       when,
                       env.points.first_groups,
                       expected_groups
                       ));
    $display("cycle %0d: %s: outputs differed first in cycle %0d, groups 0x%02h", bond.cycle, when,
             env.points.first_difference, env.points.first_groups);
    if (env.points.irq_in_first !== 1'b0 || env.points.irq_after_first !== 1'b1)
      env.shared.error($sformatf(
                       "%s: irq %b in the cycle of the first difference and %b in the next, expected 0 then 1",
                       when,
                       env.points.irq_in_first,
                       env.points.irq_after_first
                       ));
    check_lockstep_state(when);
    check_shell(SHELL_IRQ_STATUS_OFFSET, when);
    check_irq(when);

    // APB keeps working
    env.check_at(at(BROADCAST, ADDR_ID), ID_VALUE, {"ID ", when});
    env.check_at(at(SHELL_WINDOW, SHELL_IRQ_ENABLE_OFFSET), 32'h1F, {"SHELL_IRQ_ENABLE ", when});
  endtask

  // Forces one of lane 1's compared outputs to the inverse of lane 0's for one cycle
  task force_group(int group);
    @(negedge lane0.clk);
    case (group)
      0: force tb_bond_top.dut.u_lane1.dec_desc_tready = !tb_bond_top.dut.u_lane0.dec_desc_tready;
      1: force tb_bond_top.dut.u_lane1.llr_tready = !tb_bond_top.dut.u_lane0.llr_tready;
      2: force tb_bond_top.dut.u_lane1.dec_out_tvalid = !tb_bond_top.dut.u_lane0.dec_out_tvalid;
      3: force tb_bond_top.dut.u_lane1.soft_out_tvalid = !tb_bond_top.dut.u_lane0.soft_out_tvalid;
      4: force tb_bond_top.dut.u_lane1.enc_desc_tready = !tb_bond_top.dut.u_lane0.enc_desc_tready;
      5: force tb_bond_top.dut.u_lane1.enc_in_tready = !tb_bond_top.dut.u_lane0.enc_in_tready;
      6: force tb_bond_top.dut.u_lane1.enc_out_tvalid = !tb_bond_top.dut.u_lane0.enc_out_tvalid;
      default: force tb_bond_top.dut.u_lane1.pready = !tb_bond_top.dut.u_lane0.pready;
    endcase
    @(negedge lane0.clk);
    case (group)
      0: release tb_bond_top.dut.u_lane1.dec_desc_tready;
      1: release tb_bond_top.dut.u_lane1.llr_tready;
      2: release tb_bond_top.dut.u_lane1.dec_out_tvalid;
      3: release tb_bond_top.dut.u_lane1.soft_out_tvalid;
      4: release tb_bond_top.dut.u_lane1.enc_desc_tready;
      5: release tb_bond_top.dut.u_lane1.enc_in_tready;
      6: release tb_bond_top.dut.u_lane1.enc_out_tvalid;
      default: release tb_bond_top.dut.u_lane1.pready;
    endcase
  endtask

  // Lane 1 alone takes a descriptor for one cycle
  task force_lane1_descriptor();
    @(negedge lane0.clk);
    force tb_bond_top.dut.u_lane1.dec_desc_tvalid = 1'b1;
    @(negedge lane0.clk);
    release tb_bond_top.dut.u_lane1.dec_desc_tvalid;
  endtask

  // From a fault on, outputs are undefined until reset. The shell then follows lane 0's handshakes
  // alone, so lane 1's inputs may break the stream rules that its own checkers assert, and a
  // forced output of lane 1 upsets its own buffers. The merged outputs then need not hold their
  // payload or carry known data, so the shell's checkers and the port rules on payloads are off
  // as well until the reset. Verilator ignores the scope named and turns every assertion off.
  task begin_fault();
    env.points.fault_allowed = 1'b1;
    env.stop_checking();
    $assertoff(0, tb_bond_top.dut);
    $assertoff(0, tb_bond_top.dec_out_held);
    $assertoff(0, tb_bond_top.soft_out_held);
    $assertoff(0, tb_bond_top.enc_out0_held);
    $assertoff(0, tb_bond_top.enc_out1_held);
    $assertoff(0, tb_bond_top.payload_known);
  endtask

  // The register file's checker reports an active bank change after a reset of one cycle while
  // bank 1 is active, which this reset is not about, so it lasts two cycles or more.
  task end_fault();
    int length = random.between(2, 12);
    $display("cycle %0d: reset of %0d cycles", bond.cycle, length);
    fork
      env.reset(length, 1'b0);
      begin
        while (lane0.rst_n !== 1'b0) @(negedge lane0.clk);
        $asserton(0, tb_bond_top);
      end
    join
    env.points.fault_allowed = 1'b0;
    inject_fields = '{default: '0};
  endtask

  // Reset after a fault, then both lanes exact again
  task reset_and_recover(string when);
    end_fault();
    check_shell_all({"after the reset that ends ", when});
    env.setup_tables(PROFILES - 1);
    random_stalls(20, 4);
    for (int n = 0; n < 4; n++) begin
      env.submit_pair(good_pair(-1, env.random_size()));
      env.submit_enc_pair(env.random_enc_pair(env.random_size()));
    end
    env.drain();
    check_all();
    check_in_lockstep({"pairs after ", when});
  endtask

  // Registers

  // Shell registers, the windows' rules, lane-window injections and CLEAR_COUNTERS
  task test_registers();
    logic [APB_DATA_W-1:0] data;
    logic [APB_ADDR_W-1:0] word;
    logic [APB_ADDR_W-1:0] shared_registers[$] = '{
        ADDR_ID,
        ADDR_BUILD,
        ADDR_CTRL,
        ADDR_STATUS,
        ADDR_IRQ_STATUS,
        ADDR_IRQ_ENABLE
    };
    logic [APB_ADDR_W-1:0] unmapped[$] = '{
        12'h020,
        12'h024,
        12'h03C,
        12'h100,
        12'h7FC,
        12'h800,
        12'hFFC
    };

    // Reset values
    check_shell_all("after reset");
    check_irq("after reset");

    // Unmapped shell offsets, and read-only registers that ignore writes
    foreach (unmapped[n]) begin
      env.read_at(at(SHELL_WINDOW, unmapped[n]), data, 1'b1);
      write_shell(unmapped[n], APB_DATA_W'(random.next()));
    end
    for (int n = 0; n < SHELL_REGISTERS; n++) begin
      word = APB_ADDR_W'(4 * n);
      if (word == SHELL_IRQ_STATUS_OFFSET || word == SHELL_IRQ_ENABLE_OFFSET) continue;
      write_shell(word, '1);
    end
    check_shell_all("after writes to read-only and unmapped offsets");

    // SHELL_IRQ_ENABLE byte strobes; address bits 1:0 are ignored
    write_shell(SHELL_IRQ_ENABLE_OFFSET, 32'h0, 4'b1110);
    check_shell(SHELL_IRQ_ENABLE_OFFSET, "after a write without byte 0");
    write_shell(SHELL_IRQ_ENABLE_OFFSET, 32'hFFFF_FF00, 4'b0001);
    check_shell(SHELL_IRQ_ENABLE_OFFSET, "after a write of byte 0");
    write_shell(SHELL_IRQ_ENABLE_OFFSET, 32'hFFFF_FFF5);
    check_shell(SHELL_IRQ_ENABLE_OFFSET, "after a write of every byte");
    write_shell(SHELL_IRQ_ENABLE_OFFSET | 12'h3, 32'h0000_001F);
    check_shell(SHELL_IRQ_ENABLE_OFFSET, "after a write at an unaligned address");
    check_shell(SHELL_IRQ_ENABLE_OFFSET | 12'h2, "read at an unaligned address");

    // Registers that both lanes share read alike in every window
    foreach (shared_registers[n])
      check_lanes(shared_registers[n], lane_value(shared_registers[n]), lane_value(
                  shared_registers[n]), $sformatf("register 0x%03h", shared_registers[n]));
    for (int n = 0; n < COUNTERS; n++) begin
      word = APB_ADDR_W'(ADDR_COUNTERS + 4 * n);
      if (has_statistics) check_lanes(word, '0, '0, env.counter_name(n));
      else
        for (int window = BROADCAST; window < SHELL_WINDOW; window++)
        env.read_at(at(window, word), data, 1'b1);
    end

    // Tables, then a lane window refuses every write but IRQ_STATUS and ECC_INJECT
    env.setup_tables(PROFILES - 1);
    refused_writes();

    // A broadcast write of ECC_INJECT is refused, and both lanes see a read
    write_window(BROADCAST, ADDR_ECC_INJECT, inject_word(MEMORY_WINDOW, 0, 10, 5, 0, 1'b0));
    check_lanes(ADDR_ECC_INJECT, '0, '0, "ECC_INJECT after a broadcast write");

    // IRQ_STATUS of one lane: the commit raised COMMIT_DONE in both, and the broadcast window ORs
    lane_irq_status();

    // Framing flags set the shell's sources and counters; W1C with byte strobes, enables, irq
    shell_sources();

    // Injections through a lane's window reach that lane alone
    if (has_ecc) begin
      lane_injection(1, MEMORY_WINDOW, 1'b0);
      lane_injection(0, MEMORY_WINDOW, 1'b1);
    end else begin
      absent_injection();
    end

    // CLEAR_COUNTERS: refused through a lane's window, ignored without byte 0, then broadcast
    clear_counters_cases();
    check_in_lockstep("register test");
  endtask

  function logic [APB_DATA_W-1:0] lane_value(logic [APB_ADDR_W-1:0] offset);
    case (offset)
      ADDR_ID: return ID_VALUE;
      ADDR_BUILD: return env.build_value();
      ADDR_IRQ_ENABLE: return env.irq_enable;
      default: return '0;
    endcase
  endfunction

  // Writes of a lane window other than IRQ_STATUS and ECC_INJECT: PSLVERR and no effect on
  // either lane
  task refused_writes();
    logic [APB_DATA_W-1:0] value;
    logic [APB_ADDR_W-1:0] address;
    int bank;
    int profile;
    int word;
    bank = 1 - env.shared.active_bank;
    env.wait_inactive_free();
    for (int lane = 0; lane < LANES; lane++) begin
      write_window(LANE0_WINDOW + lane, ADDR_IRQ_ENABLE, ~env.irq_enable);
      check_lanes(ADDR_IRQ_ENABLE, env.irq_enable, env.irq_enable, $sformatf(
                  "IRQ_ENABLE after a write through lane %0d's window", lane));

      // A table word of the inactive bank, which a broadcast write may change
      profile = random.below(PROFILES);
      word = random.below(PROFILE_WORDS);
      address = env.table_address(bank, profile, word);
      value = APB_DATA_W'(random.next());
      env.write_register(address, value);
      tb_table_write(bank, profile, word, value, 'hf);
      write_window(LANE0_WINDOW + lane, address, ~value);
      check_lanes(address, value, value, $sformatf(
                  "table word after a write through lane %0d's window", lane));

      // A commit and a write of a read-only register through a lane's window are refused
      write_window(LANE0_WINDOW + lane, ADDR_CTRL, 32'h1 << CTRL_COMMIT);
      write_window(LANE0_WINDOW + lane, ADDR_ID, '0);
      env.cycles(64);
      check_lanes(ADDR_STATUS, APB_DATA_W'(env.shared.active_bank),
                  APB_DATA_W'(env.shared.active_bank), $sformatf(
                  "STATUS after a commit through lane %0d's window", lane));
    end
  endtask

  task lane_irq_status();
    logic [APB_DATA_W-1:0] done = 32'h1 << IRQ_COMMIT_DONE;
    check_lanes(ADDR_IRQ_STATUS, done, done, "IRQ_STATUS after a commit");
    write_window(LANE0_WINDOW, ADDR_IRQ_STATUS, done);
    check_lanes(ADDR_IRQ_STATUS, '0, done, "IRQ_STATUS after lane 0's COMMIT_DONE was cleared");
    write_window(LANE1_WINDOW, ADDR_IRQ_STATUS, done, 4'b1110);
    check_lanes(ADDR_IRQ_STATUS, '0, done, "IRQ_STATUS after a write to lane 1 without byte 0");
    write_window(LANE1_WINDOW, ADDR_IRQ_STATUS, done);
    check_lanes(ADDR_IRQ_STATUS, '0, '0, "IRQ_STATUS after lane 1's COMMIT_DONE was cleared");
    foreach (env.lane_board[lane]) env.lane_board[lane].irq_expected[IRQ_COMMIT_DONE] = 1'b0;
  endtask

  // Framing flags on each lane raise the shell's sources and counters on the pair's last beat
  task shell_sources();
    int length;
    int shorten;
    int profile = enabled_profile();
    env.frame_size(profile, SIZE_BEATS, length, shorten);
    env.submit_pair(
        env.make_pair(
        profile, length, shorten, CHANNEL_NOISELESS, 0.0, SHAPE_EARLY, length / 2, SHAPE_NORMAL, 0
        ));
    env.submit_pair(
        env.make_pair(
        profile, length, shorten, CHANNEL_NOISELESS, 0.0, SHAPE_NORMAL, 0, SHAPE_MISSING, 2));
    env.submit_pair(
        env.make_pair(
        profile, length, shorten, CHANNEL_NOISELESS, 0.0, SHAPE_MISSING, 1, SHAPE_EARLY, 3));
    env.submit_pair(clean_pair(profile));
    env.drain();
    check_shell_all("after framing errors on both lanes");
    check_irq("with every shell source set");

    // W1C: a write without byte 0 clears nothing, then one source and then two more
    write_shell(SHELL_IRQ_STATUS_OFFSET, 32'h1F, 4'b1110);
    check_shell(SHELL_IRQ_STATUS_OFFSET, "after a W1C without byte 0");
    write_shell(SHELL_IRQ_STATUS_OFFSET, 32'h2);
    check_shell(SHELL_IRQ_STATUS_OFFSET, "after clearing LANE0_EARLY");
    write_shell(SHELL_IRQ_STATUS_OFFSET, 32'hFFFF_FF0C);
    check_shell(SHELL_IRQ_STATUS_OFFSET, "after clearing LANE0_MISSING and LANE1_EARLY");
    check_irq("with LANE1_MISSING set");

    // irq follows the enables
    write_shell(SHELL_IRQ_ENABLE_OFFSET, 32'h0F);
    check_irq("with LANE1_MISSING disabled");
    write_shell(SHELL_IRQ_ENABLE_OFFSET, 32'h10);
    check_irq("with LANE1_MISSING alone enabled");
    write_shell(SHELL_IRQ_STATUS_OFFSET, 32'h10);
    check_shell(SHELL_IRQ_STATUS_OFFSET, "after clearing LANE1_MISSING");
    check_irq("with every shell source clear");
    write_shell(SHELL_IRQ_ENABLE_OFFSET, 32'h1F);
    env.pairs.shell_irq_expected = '0;
    check_shell_all("after every shell source was cleared");
  endtask

  // Injections through a lane's window: a single flip into lane 1 and a double flip in the check
  // bits of a window word of lane 0, so that the data stays whole and every pair stays exact.
  // Only the lane named moves its counter, its capture and its interrupt.
  task lane_injection(int lane, int memory, bit double_flip);
    logic [APB_DATA_W-1:0] value;
    logic [APB_DATA_W-1:0] capture;
    logic [DEC_USER_W-1:0] allowed;
    int stage;
    int bank;
    int bit0;
    int bit1;
    int width;
    int status_bit = double_flip ? USER_ECC_UNCORRECTABLE : USER_ECC_CORRECTED;
    stage = random.below(ECC_STAGES);
    bank  = random.below(ECC_WINDOW_BANKS);
    width = stored_bits(PART_LANES[(bank/4)%ECC_GROUP_PARTS] * POSTERIOR_BITS);
    if (double_flip) begin
      bit0 = random.between(width - 6, width - 1);
      bit1 = random.between(width - 6, width - 2);
      if (bit1 >= bit0) bit1++;
    end else begin
      bit0 = random.below(width);
      bit1 = 0;
    end
    value = inject_word(memory, stage, bank, bit0, bit1, double_flip);
    $display("cycle %0d: %s flip through lane %0d's window: stage %0d bank %0d bits %0d, %0d",
             bond.cycle, double_flip ? "double" : "single", lane, stage, bank, bit0, bit1);
    write_window(LANE0_WINDOW + lane, ADDR_ECC_INJECT, value);
    if (lane == 0)
      check_lanes(ADDR_ECC_INJECT, value, inject_fields[1], "ECC_INJECT armed in lane 0");
    else check_lanes(ADDR_ECC_INJECT, inject_fields[0], value, "ECC_INJECT armed in lane 1");

    allowed = DEC_USER_W'(1) << status_bit;
    env.lane_board[lane].ecc_open_candidates(allowed, 1'b0);
    for (int n = 0; n < 3; n++) env.submit_pair(clean_pair(-1, SIZE_BEATS));
    wait_disarmed(lane);
    inject_fields[lane] = value & INJECT_FIELDS & ~(32'h1 << INJECT_ARM);
    env.lane_board[lane].ecc_close_candidates();
    env.drain();
    if (flagged(lane, status_bit) != 1)
      env.shared.error($sformatf(
                       "lane %0d: %0d frames carry status bit %0d after one injection",
                       lane,
                       flagged(
                           lane, status_bit
                       ),
                       status_bit
                       ));

    // Counters, capture and interrupts of the lane named, nothing in the other
    if (double_flip) begin
      env.lane_board[lane].ecc_uncorrect++;
      env.lane_board[lane].irq_expected[IRQ_ECC_UNCORRECTABLE] = 1'b1;
      capture = '0;
      capture[CAPTURE_VALID] = 1'b1;
      capture[CAPTURE_MEMORY+:2] = 2'(memory);
      capture[CAPTURE_STAGE+:4] = 4'(stage);
      capture[CAPTURE_BANK+:8] = 8'(bank);
    end else begin
      env.lane_board[lane].ecc_corrected++;
      env.lane_board[lane].irq_expected[IRQ_ECC_CORRECTED] = 1'b1;
      capture = '0;
    end
    if (lane == 0) check_lanes(ADDR_ECC_CAPTURE, capture, '0, "ECC_CAPTURE", 32'h0000_FFFF);
    else check_lanes(ADDR_ECC_CAPTURE, '0, capture, "ECC_CAPTURE", 32'h0000_FFFF);
    check_lanes(ADDR_ECC_CORRECTED, APB_DATA_W'(env.lane_board[0].ecc_corrected),
                APB_DATA_W'(env.lane_board[1].ecc_corrected), "ECC_CORRECTED");
    check_lanes(ADDR_ECC_UNCORRECT, APB_DATA_W'(env.lane_board[0].ecc_uncorrect),
                APB_DATA_W'(env.lane_board[1].ecc_uncorrect), "ECC_UNCORRECT");
    check_lanes(ADDR_ECC_INJECT, inject_fields[0], inject_fields[1],
                "ECC_INJECT after the injection");
    check_all();
    if (double_flip) begin
      env.write_register(ADDR_CTRL, 32'h1 << CTRL_CLEAR_ECC_CAPTURE);
      check_lanes(ADDR_ECC_CAPTURE, '0, '0, "ECC_CAPTURE after a broadcast CLEAR_ECC_CAPTURE");
    end
  endtask

  // Without ECC an armed write through a lane's window is taken and does nothing
  task absent_injection();
    logic [APB_DATA_W-1:0] value = inject_word(MEMORY_WINDOW, 0, 10, 5, 0, 1'b0);
    for (int lane = 0; lane < LANES; lane++) begin
      write_window(LANE0_WINDOW + lane, ADDR_ECC_INJECT, value);
      check_lanes(ADDR_ECC_INJECT, '0, '0, "ECC_INJECT without ECC");
    end
    for (int n = 0; n < 2; n++) env.submit_pair(clean_pair());
    env.drain();
    check_all();
  endtask

  task clear_counters_cases();
    int length;
    int shorten;
    int profile = enabled_profile();
    env.frame_size(profile, SIZE_BEATS, length, shorten);
    env.submit_pair(env.make_pair(
                    profile, length, shorten, CHANNEL_AWGN, 3.0, SHAPE_EARLY, 1, SHAPE_MISSING, 1));
    env.submit_pair(clean_pair(profile));
    env.drain();
    write_window(LANE0_WINDOW, ADDR_CTRL, 32'h1 << CTRL_CLEAR_COUNTERS);
    write_window(LANE1_WINDOW, ADDR_CTRL, 32'h1 << CTRL_CLEAR_COUNTERS);
    env.write_register(ADDR_CTRL, 32'h1 << CTRL_CLEAR_COUNTERS, 4'b1110);
    check_shell_all("after CLEAR_COUNTERS refused or without byte 0");
    check_all();
    clear_counters();
    check_shell_all("after a broadcast CLEAR_COUNTERS");
    check_all();
  endtask

  // A commit with pairs in flight

  // Pairs of profiles that change between the banks are accepted before the commit request and
  // right after COMMIT_PENDING clears, so that both lanes must use the old and then the new bank
  // on the same pairs. A table word of the bank being committed is read through each lane's
  // window while the commit is pending.
  task test_commit();
    int rounds = frames == 0 ? 3 : frames;
    int entries[PROFILES];
    int bank;
    int profile;
    int word;
    logic [APB_DATA_W-1:0] status;
    env.setup_tables(PROFILES - 1);
    for (int round = 0; round < rounds; round++) begin
      random_stalls(20, 4);
      traffic_stop = 1'b0;
      fork
        traffic(5);
      join_none
      env.cycles(random.between(200, 2000));
      new_entries(entries);
      env.load_bank(entries);
      for (int n = 0; n < 3; n++) env.submit_pair(good_pair(-1, env.random_size()));

      bank = 1 - env.shared.active_bank;
      profile = random.below(PROFILES);
      word = random.below(PROFILE_WORDS);
      // The commit is requested once every descriptor made before it has been accepted
      traffic_held = 1'b1;
      while (!env.dec_desc.idle() || !env.enc_desc.idle()) env.cycles(1);
      env.commit_start();
      traffic_held = 1'b0;
      for (int lane = 0; lane < LANES; lane++)
      env.check_at(env.lane_address(lane, env.table_address(bank, profile, word)), tb_table_word(
                   bank, profile, word), $sformatf("lane %0d table word during the commit", lane));
      write_window(LANE1_WINDOW, env.table_address(bank, profile, word), '0);
      env.read_at(at(BROADCAST, ADDR_STATUS), status);
      if (status[STATUS_COMMIT_PENDING] !== 1'b1)
        env.shared.error(
            $sformatf(
            "commit: STATUS 0x%08h after the table reads, which came after the commit", status));
      env.commit_finish();
      for (int n = 0; n < 3; n++) env.submit_pair(good_pair(-1, env.random_size()));
      check_lanes(ADDR_STATUS, APB_DATA_W'(env.shared.active_bank),
                  APB_DATA_W'(env.shared.active_bank), "STATUS after the commit", 32'h0000_000B);
      env.cycles(random.between(500, 3000));
      traffic_stop = 1'b1;
      env.drain();
      check_all();
    end
    check_in_lockstep("commit test");
  endtask

  // Each enabled entry keeps its image, takes another image or gets another SHIFT
  function void new_entries(output int entries[PROFILES]);
    int bank = env.shared.active_bank;
    int image;
    int shift;
    for (int p = 0; p < PROFILES; p++) begin
      image = env.committed_image[bank][p];
      entries[p] = image;
      if (image < 0) continue;
      case (random.below(
          3
      ))
        0: entries[p] = env.usable[random.below(env.usable.size())];
        1: begin
          shift = (env.image_shift(image) + random.between(1, SOFT_SHIFTS - 1)) % SOFT_SHIFTS;
          entries[p] = tb_image_reshift(image, shift);
        end
        default: ;
      endcase
    end
  endfunction

  // Errors of one lane

  // An uncorrectable frame on each lane alone, seen through the broadcast window, SHELL_STATUS
  // and the lane's window; then ECC_FATAL in lane 1 alone
  task test_lane_errors();
    env.setup_tables(PROFILES - 1);
    env.irq_enable |= 32'h1 << IRQ_DEC_UNCORRECTABLE;
    env.write_register(ADDR_IRQ_ENABLE, env.irq_enable);
    check_all();
    random_stalls(20, 4);
    lane_uncorrectable(1);
    lane_uncorrectable(0);
    check_in_lockstep("uncorrectable frames of one lane");
    if (has_ecc) lane_fatal();
  endtask

  // A pair whose frame is uncorrectable on the lane named and noiseless on the other
  function tb_bond_pair uncorrectable_pair(int lane);
    tb_bond_pair pair;
    int length;
    int shorten;
    int profile;
    for (int tries = 0; tries < 20; tries++) begin
      profile = enabled_profile();
      env.frame_size(profile, SIZE_BEATS, length, shorten);
      pair = split_pair(
          profile,
          length,
          shorten,
          lane == 0 ? CHANNEL_AWGN : CHANNEL_NOISELESS,
          0.5,
          lane == 1 ? CHANNEL_AWGN : CHANNEL_NOISELESS,
          0.5
      );
      if (pair.dec[lane].uncorrectable()) return pair;
    end
    env.shared.error($sformatf("testbench: no uncorrectable frame for lane %0d", lane));
    return null;
  endfunction

  task lane_uncorrectable(int lane);
    tb_bond_pair pair;
    logic [APB_DATA_W-1:0] raised = 32'h1 << IRQ_DEC_UNCORRECTABLE;
    logic [APB_DATA_W-1:0] lane_status[LANES];
    pair = uncorrectable_pair(lane);
    if (pair == null) return;
    env.submit_pair(pair);
    env.submit_pair(clean_pair());
    env.drain();

    // The lane's source shows in the broadcast OR, in its own window and in SHELL_STATUS
    foreach (lane_status[l]) lane_status[l] = l == lane ? raised : '0;
    check_lanes(ADDR_IRQ_STATUS, lane_status[0], lane_status[1], $sformatf(
                "IRQ_STATUS after an uncorrectable frame in lane %0d", lane));
    check_shell(SHELL_STATUS_OFFSET, $sformatf("after an uncorrectable frame in lane %0d", lane));
    if (bond.lane_irq !== LANES'(1) << lane)
      env.shared.error(
          $sformatf("lane irqs %b after an uncorrectable frame in lane %0d", bond.lane_irq, lane));
    check_irq($sformatf("after an uncorrectable frame in lane %0d", lane));

    // The handler clears the source in that lane's window
    write_window(LANE0_WINDOW + lane, ADDR_IRQ_STATUS, 32'h20);
    env.lane_board[lane].irq_expected[IRQ_DEC_UNCORRECTABLE] = 1'b0;
    check_lanes(ADDR_IRQ_STATUS, '0, '0, "IRQ_STATUS after the handler's clear");
    check_shell(SHELL_STATUS_OFFSET, "after the handler's clear");
    check_irq("after the handler's clear");
    check_all();
  endtask

  // A double flip in the check bits of a control codeword through lane 1's window: ECC_FATAL in
  // lane 1 alone. Lockstep may break; whatever the shell records must match what the instances'
  // outputs did. Outputs are unchecked until the reset.
  task lane_fatal();
    logic [APB_DATA_W-1:0] value;
    logic [APB_DATA_W-1:0] data;
    logic [APB_DATA_W-1:0] capture;
    int stage = random.below(ECC_STAGES);
    int width = stored_bits(CONTROL_DATA_BITS);
    int bit0 = random.between(CONTROL_DATA_BITS, width - 1);
    int bit1 = random.between(CONTROL_DATA_BITS, width - 2);
    longint unsigned start;
    if (bit1 >= bit0) bit1++;
    value = inject_word(MEMORY_CONTROL, stage, 0, bit0, bit1, 1'b1);
    write_window(LANE1_WINDOW, ADDR_ECC_INJECT, value);
    check_lanes(ADDR_ECC_INJECT, inject_fields[0], value,
                "ECC_INJECT armed for a fatal flip in lane 1");
    begin_fault();
    $display(
        "cycle %0d: double flip armed in lane 1's stage %0d control word, outputs unchecked until reset",
        bond.cycle, stage);
    for (int n = 0; n < 3; n++) env.submit_pair(clean_pair(-1, SIZE_BEATS));

    // ECC_FATAL raises lane 1's irq. A lane 1 window read is lost once lockstep has broken, so
    // that lane's registers are read only while the outputs have never differed.
    start = bond.cycle;
    while (bond.lane_irq[1] !== 1'b1 && bond.cycle - start < FATAL_LIMIT) env.cycles(1);
    $display("cycle %0d: lane 1's irq rose %0d cycles after the arm", bond.cycle,
             bond.cycle - start);
    env.cycles(16);
    if (bond.lane_irq !== 2'b10)
      env.shared.error($sformatf(
                       "lane irqs %b %0d cycles after a fatal flip was armed in lane 1",
                       bond.lane_irq,
                       bond.cycle - start
                       ));
    env.check_at(env.lane_address(0, ADDR_STATUS), APB_DATA_W'(env.shared.active_bank),
                 "lane 0 STATUS after ECC_FATAL in lane 1", 32'h0000_001F);
    env.check_at(env.lane_address(0, ADDR_IRQ_STATUS), '0,
                 "lane 0 IRQ_STATUS after ECC_FATAL in lane 1", 32'h7 << IRQ_ECC_CORRECTED);
    env.check_at(env.lane_address(0, ADDR_ECC_CAPTURE), '0, "lane 0 ECC_CAPTURE");
    env.check_at(env.lane_address(0, ADDR_ECC_UNCORRECT), '0, "lane 0 ECC_UNCORRECT");
    if (env.points.difference_seen) begin
      $display("cycle %0d: lockstep broke in cycle %0d, lane 1's window is not read", bond.cycle,
               env.points.first_difference);
    end else begin
      check_lanes(ADDR_STATUS, APB_DATA_W'(env.shared.active_bank),
                  APB_DATA_W'(env.shared.active_bank) | (32'h1 << STATUS_ECC_FATAL),
                  "STATUS after ECC_FATAL", 32'h0000_001F);
      check_lanes(ADDR_IRQ_STATUS, '0, (32'h1 << IRQ_ECC_FATAL) | (32'h1 << IRQ_ECC_UNCORRECTABLE),
                  "IRQ_STATUS after ECC_FATAL", 32'h7 << IRQ_ECC_CORRECTED);
      capture = '0;
      capture[CAPTURE_VALID] = 1'b1;
      capture[CAPTURE_MEMORY+:2] = 2'(MEMORY_CONTROL);
      capture[CAPTURE_STAGE+:4] = 4'(stage);
      check_lanes(ADDR_ECC_CAPTURE, '0, capture, "ECC_CAPTURE after ECC_FATAL", 32'h0000_FFFF);
      env.read_at(env.lane_address(1, ADDR_ECC_UNCORRECT), data);
      if (data == '0) env.shared.error("lane 1: ECC_UNCORRECT 0 after ECC_FATAL");
    end
    check_shell(SHELL_STATUS_OFFSET, "after ECC_FATAL in lane 1");
    check_lockstep_state("after ECC_FATAL in lane 1");
    env.check_at(at(BROADCAST, ADDR_ID), ID_VALUE, "ID after ECC_FATAL");
    reset_and_recover("ECC_FATAL in lane 1");
  endtask

  // Lockstep faults

  // Faults made by testbench forces on lane 1's inputs: dec_out_tready held low while lane 0
  // takes the last beat in flight, psel held low for a broadcast table read, and a descriptor that
  // lane 1 alone takes or an LLR slot that it alone misses, which need not cause a difference
  task test_lockstep();
    tb_bond_pair pair;
    logic [APB_DATA_W-1:0] data;
    env.setup_tables(PROFILES - 1);

    // dec_out_tready: lane 0 takes the last beat, lane 1 keeps it
    env.all_stalls(0, 1);
    pair = clean_pair(-1, SIZE_ONE_BEAT);
    env.submit_pair(pair);
    while (!(bond.dec_out_tvalid === 1'b1 && bond.dec_out_tlast === 1'b1)) @(negedge lane0.clk);
    begin_fault();
    bond.force_lane1_dec_out_tready = 1'b1;
    @(negedge lane0.clk);
    bond.force_lane1_dec_out_tready = 1'b0;
    check_fault("dec_out_tready of lane 1 held low", GROUPS'(1) << GROUP_DEC_OUT);

    // Source 0 clears on a write of 1 and stays clear; the fault and its groups stay
    write_shell(SHELL_IRQ_STATUS_OFFSET, 32'h1);
    check_shell(SHELL_IRQ_STATUS_OFFSET, "after clearing LOCKSTEP");
    env.cycles(64);
    check_shell_all("after clearing LOCKSTEP");
    check_irq("after clearing LOCKSTEP");

    // A later difference changes neither SHELL_FAULT nor LOCKSTEP_FAULT. Lane 1 never answers the
    // broadcast read, which therefore ends with PSLVERR.
    bond.force_lane1_psel = 1'b1;
    env.read_at(at(BROADCAST, ADDR_ID), data, 1'b1);
    bond.force_lane1_psel = 1'b0;
    check_shell(SHELL_STATUS_OFFSET, "after a second difference");
    check_shell(SHELL_FAULT_OFFSET, "after a second difference");
    reset_and_recover("a fault on dec_out_tready");

    // psel: lane 1 sees no access, so the broadcast read ends with PSLVERR and zero data
    begin_fault();
    bond.force_lane1_psel = 1'b1;
    env.check_at(at(BROADCAST, env.table_address(env.shared.active_bank, 0, 0)), '0,
                 "table word read with lane 1's psel low", '1, 1'b1);
    bond.force_lane1_psel = 1'b0;
    check_fault("psel of lane 1 held low", GROUPS'(1) << GROUP_APB);
    reset_and_recover("a fault on psel");

    // Forces that need not cause a difference: whatever the outputs do, the shell must agree
    input_force(1'b0);
    input_force(1'b1);
  endtask

  // Lane 1 alone takes a descriptor, or misses one LLR slot, with pairs in flight
  task input_force(bit descriptor);
    string what = descriptor ? "a descriptor taken by lane 1 alone" :
        "an LLR slot missed by lane 1 alone";
    random_stalls(10, 4);
    traffic_stop = 1'b0;
    fork
      traffic(0);
    join_none
    env.cycles(random.between(500, 1500));
    begin_fault();
    if (descriptor) begin
      force_lane1_descriptor();
    end else begin
      while (!(lane1.llr_tvalid === 1'b1 && bond.lane_llr_tvalid[1] === 1'b1)) @(negedge lane0.clk);
      bond.force_lane1_llr_tvalid = 1'b1;
      @(negedge lane0.clk);
      bond.force_lane1_llr_tvalid = 1'b0;
    end
    env.cycles(3000);
    traffic_stop = 1'b1;
    env.cycles(100);
    $display("cycle %0d: %s: the instances' outputs %s", bond.cycle, what,
             env.points.difference_seen ? $sformatf("differed first in cycle %0d, groups 0x%02h",
                                                    env.points.first_difference,
                                                    env.points.first_groups) : "never differed");
    check_lockstep_state({"after ", what});
    reset_and_recover(what);
  endtask

  // Each compared group differs alone: one of lane 1's outputs is the inverse of lane 0's for one
  // cycle, with a reset between groups. The pair in flight needs one enabled profile, so before
  // each group we write the CFG word of every profile and that profile's words, which is all that
  // a commit reads, rather than a whole bank.
  task test_lockstep_groups();
    int entries[PROFILES];
    int bank;
    logic [APB_DATA_W-1:0] value;
    for (int group = 0; group < GROUPS; group++) begin
      env.choose_entries(1, entries);
      bank = 1 - env.shared.active_bank;
      env.wait_inactive_free();
      for (int p = 0; p < PROFILES; p++) begin
        for (int w = 0; w < (entries[p] < 0 ? 1 : PROFILE_WORDS - 1); w++) begin
          value = entries[p] < 0 ? '0 : tb_image_word(entries[p], w);
          env.write_register(env.table_address(bank, p, w), value);
          tb_table_write(bank, p, w, value, 'hf);
        end
        env.written_image[bank][p] = entries[p];
      end
      env.commit();
      env.submit_pair(clean_pair());
      env.cycles(random.between(0, 400));
      begin_fault();
      force_group(group);
      check_fault($sformatf("group %0d forced", group), GROUPS'(1) << group);

      // A difference in another group later leaves SHELL_FAULT as it was
      force_group((group + 1) % GROUPS);
      check_shell(SHELL_FAULT_OFFSET, "after a later difference in another group");
      end_fault();
      check_shell_all($sformatf("after the reset that ends the fault of group %0d", group));
    end
    reset_and_recover("the group faults");
  endtask

  // APB after a fault

  // The fault comes from lane 1's psel held low for one broadcast read, with ECC_INJECT and
  // IRQ_STATUS set apart in the two lanes and the shell counters raised beforehand. With lane 1
  // answering, its window returns lane 1's own values and takes its writes, and the other windows
  // work as before. With lane 1's pready held low, every access of the broadcast window and lane
  // 1's window ends with PSLVERR and zero data when lane 0 answers, and lane 0's window is
  // unaffected. A broadcast write still reaches lane 0 then, and a CLEAR_COUNTERS in it clears the
  // shell counters.
  task test_lockstep_apb();
    logic [APB_DATA_W-1:0] inject[LANES];
    logic [APB_DATA_W-1:0] done = 32'h1 << IRQ_COMMIT_DONE;
    logic [APB_DATA_W-1:0] value;
    logic [APB_DATA_W-1:0] table_value;
    logic [APB_ADDR_W-1:0] table_word;
    int profile;
    int word;
    env.setup_tables(PROFILES - 1);
    profile = random.below(PROFILES);
    word = random.below(PROFILE_WORDS);
    table_word = env.table_address(env.shared.active_bank, profile, word);
    table_value = tb_table_word(env.shared.active_bank, profile, word);
    foreach (inject[lane]) inject[lane] = has_ecc ? unarmed_inject() : '0;
    if (inject[1] == inject[0]) inject[1][INJECT_BIT0+:6] = ~inject[0][INJECT_BIT0+:6];
    raise_shell_counters();

    // Lane values apart: each lane's own ECC_INJECT, and COMMIT_DONE cleared in lane 0 alone
    write_window(LANE0_WINDOW, ADDR_ECC_INJECT, inject[0]);
    write_window(LANE1_WINDOW, ADDR_ECC_INJECT, inject[1]);
    write_window(LANE0_WINDOW, ADDR_IRQ_STATUS, done);
    foreach (env.lane_board[lane]) env.lane_board[lane].irq_expected[IRQ_COMMIT_DONE] = lane == 1;
    check_lanes(ADDR_ECC_INJECT, inject[0], inject[1], "ECC_INJECT before the fault");
    check_lanes(ADDR_IRQ_STATUS, '0, done, "IRQ_STATUS before the fault", done);

    // Lane 1 never answers the read that makes the fault, which therefore ends with PSLVERR
    begin_fault();
    bond.force_lane1_psel = 1'b1;
    env.check_at(at(BROADCAST, ADDR_ID), '0, "ID read with lane 1's psel low", '1, 1'b1);
    bond.force_lane1_psel = 1'b0;
    check_fault("psel of lane 1 held low", GROUPS'(1) << GROUP_APB);

    // Lane 1 answering
    logged_read(BROADCAST, ADDR_ID, ID_VALUE, 1'b0, "after the fault with lane 1 answering");
    logged_read(LANE1_WINDOW, ADDR_ECC_INJECT, inject[1], 1'b0,
                "after the fault with lane 1 answering");
    check_lanes(ADDR_ECC_INJECT, inject[0], inject[1], "ECC_INJECT after the fault");
    check_lanes(ADDR_IRQ_STATUS, '0, done, "IRQ_STATUS after the fault", done);
    check_lanes(ADDR_ID, ID_VALUE, ID_VALUE, "ID after the fault");
    check_lanes(table_word, table_value, table_value, "table word after the fault");
    if (has_ecc) begin
      inject[1] = unarmed_inject();
      write_window(LANE1_WINDOW, ADDR_ECC_INJECT, inject[1]);
      check_lanes(ADDR_ECC_INJECT, inject[0], inject[1], "ECC_INJECT after a lane 1 write");
    end
    write_window(LANE1_WINDOW, ADDR_IRQ_STATUS, done);
    env.lane_board[1].irq_expected[IRQ_COMMIT_DONE] = 1'b0;
    check_lanes(ADDR_IRQ_STATUS, '0, '0, "IRQ_STATUS after a lane 1 W1C", done);
    write_window(LANE1_WINDOW, ADDR_CTRL, 32'h1 << CTRL_COMMIT);
    value = env.irq_enable ^ (32'h1 << IRQ_DEC_UNCORRECTABLE);
    write_window(BROADCAST, ADDR_IRQ_ENABLE, value);
    check_lanes(ADDR_IRQ_ENABLE, value, value, "IRQ_ENABLE after a broadcast write");
    write_window(BROADCAST, ADDR_IRQ_ENABLE, env.irq_enable);
    check_lanes(ADDR_IRQ_ENABLE, env.irq_enable, env.irq_enable, "IRQ_ENABLE written back");

    // Lane 1 silent: accesses that reach lane 1 fail and lane 0's window works. The driver fails
    // any transfer with more than two wait states.
    $display("cycle %0d: lane 1's pready held low", bond.cycle);
    bond.force_lane1_pready = 1'b1;
    lane1_silent(LANE1_WINDOW, table_word);
    lane1_silent(BROADCAST, table_word);
    check_shell(SHELL_STATUS_OFFSET, "with lane 1's pready low");
    check_shell(SHELL_FAULT_OFFSET, "with lane 1's pready low");
    env.check_at(at(LANE0_WINDOW, ADDR_ID), ID_VALUE, "lane 0 ID with lane 1's pready low");
    env.check_at(at(LANE0_WINDOW, ADDR_ECC_INJECT), inject[0],
                 "lane 0 ECC_INJECT with lane 1's pready low");
    env.check_at(at(LANE0_WINDOW, ADDR_IRQ_ENABLE), env.irq_enable,
                 "lane 0 IRQ_ENABLE with lane 1's pready low");
    env.check_at(at(LANE0_WINDOW, table_word), table_value,
                 "lane 0 table word with lane 1's pready low");
    if (has_ecc) begin
      inject[0] = unarmed_inject();
      write_window(LANE0_WINDOW, ADDR_ECC_INJECT, inject[0]);
      env.check_at(at(LANE0_WINDOW, ADDR_ECC_INJECT), inject[0],
                   "lane 0 ECC_INJECT after a lane 0 write with lane 1's pready low");
    end
    write_window(LANE0_WINDOW, ADDR_IRQ_STATUS, done);
    write_window(LANE0_WINDOW, ADDR_CTRL, 32'h1 << CTRL_COMMIT);
    env.check_at(at(LANE0_WINDOW, ADDR_IRQ_STATUS), '0,
                 "lane 0 IRQ_STATUS with lane 1's pready low", done);
    lane1_silent_writes();
    bond.force_lane1_pready = 1'b0;
    reset_and_recover("lane 1's pready held low after a fault");
  endtask

  // ECC_INJECT fields of a window word, with ARM clear so that nothing is injected
  function logic [APB_DATA_W-1:0] unarmed_inject();
    int stage = random.below(ECC_STAGES);
    int bank = random.below(ECC_WINDOW_BANKS);
    int bit0 = random.below(64);
    int bit1 = random.below(64);
    return inject_word(MEMORY_WINDOW, stage, bank, bit0, bit1, random.chance(50), 1'b0);
  endfunction

  // Reads and writes through a window that reaches lane 1, while lane 1 never answers: each ends
  // with PSLVERR and zero read data. A broadcast write of IRQ_ENABLE writes the value it holds, so
  // that lane 0's register is known whether or not lane 0 took it.
  task lane1_silent(int window, logic [APB_ADDR_W-1:0] table_word);
    logic [APB_ADDR_W-1:0] reads[4] = '{ADDR_ID, ADDR_STATUS, ADDR_IRQ_STATUS, table_word};
    foreach (reads[n]) logged_read(window, reads[n], '0, 1'b1, "with lane 1 silent");
    logged_write(window, ADDR_ECC_INJECT, unarmed_inject(), 1'b1, "with lane 1 silent");
    logged_write(window, ADDR_IRQ_STATUS, '0, 1'b1, "with lane 1 silent");
    logged_write(window, ADDR_CTRL, '0, 1'b1, "with lane 1 silent");
    if (window == BROADCAST)
      logged_write(window, ADDR_IRQ_ENABLE, env.irq_enable, 1'b1, "with lane 1 silent");
  endtask

  // Broadcast writes that change lane 0 while lane 1 never answers: each ends with PSLVERR, lane 0
  // takes it, and CLEAR_COUNTERS clears the shell counters and lane 0's
  task lane1_silent_writes();
    logic [ APB_DATA_W-1:0] value = env.irq_enable ^ (32'h1 << IRQ_DEC_UNCORRECTABLE);
    logic [ APB_DATA_W-1:0] clear = 32'h1 << CTRL_CLEAR_COUNTERS;
    logic [BOND_ADDR_W-1:0] address;
    logged_write(BROADCAST, ADDR_IRQ_ENABLE, value, 1'b1, "with lane 1 silent");
    logged_read(LANE0_WINDOW, ADDR_IRQ_ENABLE, value, 1'b0,
                "after a broadcast write with lane 1 silent");

    log_shell_counters("before a broadcast CLEAR_COUNTERS with lane 1 silent");
    check_shell_all("before a broadcast CLEAR_COUNTERS with lane 1 silent");
    logged_write(BROADCAST, ADDR_CTRL, clear, 1'b1, "with lane 1 silent");
    env.regs.clear_counters();
    foreach (env.pairs.shell_counters[n]) env.pairs.shell_counters[n] = 0;
    log_shell_counters("after a broadcast CLEAR_COUNTERS with lane 1 silent");
    check_shell_all("after a broadcast CLEAR_COUNTERS with lane 1 silent");
    if (!has_statistics) return;
    for (int n = 0; n < COUNTERS; n++) begin
      address = at(LANE0_WINDOW, APB_ADDR_W'(ADDR_COUNTERS + 4 * n));
      env.check_at(address, '0, {"lane 0 ", env.counter_name(n), " after the CLEAR_COUNTERS"});
    end
  endtask

  // Framing flags on both lanes, so that every shell counter holds a count before the fault. The
  // shell's sources are cleared, and the lanes' interrupt status is left as it was.
  task raise_shell_counters();
    int length;
    int shorten;
    int profile = enabled_profile();
    env.frame_size(profile, SIZE_BEATS, length, shorten);
    env.submit_pair(
        env.make_pair(
        profile, length, shorten, CHANNEL_NOISELESS, 0.0, SHAPE_EARLY, length / 2, SHAPE_MISSING, 2
        ));
    env.submit_pair(
        env.make_pair(
        profile, length, shorten, CHANNEL_NOISELESS, 0.0, SHAPE_MISSING, 1, SHAPE_EARLY, 3));
    env.submit_pair(clean_pair(profile));
    env.drain();
    check_shell_all("after framing errors on both lanes");
    foreach (env.regs.counters[n]) begin
      if (has_statistics && env.regs.counters[n] == 0)
        env.shared.error($sformatf("testbench: shell counter %0d is zero before the fault", n));
    end
    write_shell(SHELL_IRQ_STATUS_OFFSET, 32'h1F);
    env.pairs.shell_irq_expected = '0;
    check_shell(SHELL_IRQ_STATUS_OFFSET, "after the framing sources were cleared");
  endtask

  function string window_name(int window);
    case (window)
      BROADCAST: return "broadcast";
      LANE0_WINDOW: return "lane 0";
      LANE1_WINDOW: return "lane 1";
      default: return "shell";
    endcase
  endfunction

  // Accesses whose response goes into the log
  task logged_read(int window, logic [APB_ADDR_W-1:0] offset, logic [APB_DATA_W-1:0] expected,
                   bit expect_error, string when);
    logic [APB_DATA_W-1:0] data;
    bit error;
    string name = window_name(window);
    env.bond_apb.read_at(at(window, offset), data, error);
    $display("cycle %0d: %s read of 0x%03h %s: PSLVERR %b, data 0x%08h", bond.cycle, name, offset,
             when, error, data);
    if (error !== expect_error || data !== expected)
      env.shared.error($sformatf(
                       "%s read of 0x%03h %s: expected PSLVERR %b and 0x%08h, seen %b and 0x%08h",
                       name,
                       offset,
                       when,
                       expect_error,
                       expected,
                       error,
                       data
                       ));
  endtask

  task logged_write(int window, logic [APB_ADDR_W-1:0] offset, logic [APB_DATA_W-1:0] data,
                    bit expect_error, string when);
    bit error;
    string name = window_name(window);
    env.bond_apb.write_at(at(window, offset), data, 4'hf, error);
    $display("cycle %0d: %s write of 0x%08h to 0x%03h %s: PSLVERR %b", bond.cycle, name, data,
             offset, when, error);
    if (error !== expect_error)
      env.shared.error($sformatf(
                       "%s write of 0x%08h to 0x%03h %s: PSLVERR expected %b seen %b",
                       name,
                       data,
                       offset,
                       when,
                       expect_error,
                       error
                       ));
  endtask

  // The four shell counters as read, for the log
  task log_shell_counters(string when);
    logic [APB_DATA_W-1:0] data[tb_bond_regs_model::COUNTER_REGISTERS];
    logic [APB_ADDR_W-1:0] offset;
    bit error;
    foreach (data[n]) begin
      offset = tb_bond_regs_model::SHELL_COUNTER_OFFSET + APB_ADDR_W'(4 * n);
      env.bond_apb.read_at(at(SHELL_WINDOW, offset), data[n], error);
    end
    $display("cycle %0d: shell counters %s: %0d %0d %0d %0d", bond.cycle, when, data[0], data[1],
             data[2], data[3]);
  endtask

  // APB reads with a changing pwdata

  // Reads of every window whose pwdata changes in each cycle of the transfer, which a read leaves
  // undefined. They take ID after idle cycles, every register after reset, table words with their
  // wait state, back to back with writes that must land, during a commit, and in the first cycle
  // after reset.
  task test_apb_reads();
    int entries[PROFILES];
    string name;
    env.bond_apb.vary_read_pwdata = 1'b1;

    // ID, or SHELL_STATUS in the shell window, each after ten idle cycles
    for (int window = BROADCAST; window <= SHELL_WINDOW; window++) begin
      if (window == SHELL_WINDOW) name = "shell SHELL_STATUS";
      else name = {window_name(window), " ID"};
      env.cycles(10);
      $display("cycle %0d: %s read after ten idle cycles", bond.cycle, name);
      if (window == SHELL_WINDOW) check_shell(SHELL_STATUS_OFFSET, "after ten idle cycles");
      else env.check_at(at(window, ADDR_ID), ID_VALUE, {name, " after ten idle cycles"});
    end

    register_reads();

    // Table words of the active bank, then writes of the inactive bank read back
    env.setup_tables(PROFILES - 1);
    lane_irq_status();
    table_reads(8);
    written_reads(6);

    // Table words of both banks while the inactive one is committed
    env.choose_entries(PROFILES - 1, entries);
    env.load_bank(entries);
    env.commit_start();
    commit_reads();
    env.commit_finish();

    // The first read of each round starts in the first cycle after reset
    for (int window = BROADCAST; window <= SHELL_WINDOW; window++) first_cycle_reads(window, 1'b0);
    first_cycle_reads(BROADCAST + random.below(SHELL_WINDOW), 1'b1);

    $display("APB: %0d reads with pwdata changed in every cycle, %0d wait states among them",
             env.bond_apb.varied_reads, env.bond_apb.varied_wait_states);
    if (env.bond_apb.varied_wait_states == 0)
      env.shared.error("testbench: no read with a changing pwdata had a wait state");
    check_in_lockstep("APB read test");
  endtask

  // Every instance register in the three instance windows, every shell register, and unmapped
  // offsets of each window, all back to back
  task register_reads();
    logic [APB_ADDR_W-1:0] registers[$] = '{
        ADDR_ID,
        ADDR_BUILD,
        ADDR_CTRL,
        ADDR_STATUS,
        ADDR_IRQ_STATUS,
        ADDR_IRQ_ENABLE,
        ADDR_ECC_CORRECTED,
        ADDR_ECC_UNCORRECT,
        ADDR_ECC_CAPTURE,
        ADDR_ECC_INJECT
    };
    logic [APB_ADDR_W-1:0] unmapped[$] = '{12'h018, 12'h050, 12'h7FC};
    logic [APB_ADDR_W-1:0] offset;
    logic [APB_DATA_W-1:0] value;
    bit error;
    for (int n = 0; n < COUNTERS; n++) registers.push_back(APB_ADDR_W'(ADDR_COUNTERS + 4 * n));
    for (int window = BROADCAST; window < SHELL_WINDOW; window++) begin
      foreach (registers[n]) begin
        offset = registers[n];
        value  = lane_value(offset);
        error  = offset >= ADDR_COUNTERS && offset < ADDR_ECC_CORRECTED && !has_statistics;
        queue_read(window, offset, env.regs.window_read(window, offset, value, value),
                   "after reset", '1, error);
      end
      foreach (unmapped[n]) queue_read(window, unmapped[n], '0, "unmapped", '1, 1'b1);
    end
    for (int n = 0; n < SHELL_REGISTERS + 2; n++) begin
      offset = APB_ADDR_W'(4 * n);
      value  = env.regs.shell_read(offset, 1'b0, 1'b0, error);
      queue_read(SHELL_WINDOW, offset, value, "after reset", '1, error);
    end
    queue_read(SHELL_WINDOW, ADDR_TABLE, '0, "unmapped", '1, 1'b1);
    run_batch();
  endtask

  // Words of the active bank through each instance window, as single reads and back to back
  task table_reads(int count);
    int bank = env.shared.active_bank;
    int profile;
    int word;
    logic [APB_ADDR_W-1:0] address;
    logic [APB_DATA_W-1:0] value;
    repeat (count) begin
      profile = random.below(PROFILES);
      word = random.below(PROFILE_WORDS);
      address = env.table_address(bank, profile, word);
      value = tb_table_word(bank, profile, word);
      check_lanes(address, value, value, $sformatf("table word %0d of profile %0d", word, profile));
      for (int window = BROADCAST; window < SHELL_WINDOW; window++)
      queue_read(window, address, value, "table word");
      queue_read(SHELL_WINDOW, SHELL_IRQ_ENABLE_OFFSET, APB_DATA_W'(env.regs.irq_enable),
                 "between table words");
    end
    run_batch();
  endtask

  // Writes between reads: words of the inactive bank, whole and then under random strobes,
  // IRQ_ENABLE, SHELL_IRQ_ENABLE and each lane's ECC_INJECT, each read back in every window
  task written_reads(int count);
    int bank = 1 - env.shared.active_bank;
    int profile;
    int word;
    logic [APB_ADDR_W-1:0] address;
    logic [APB_DATA_W-1:0] value;
    logic [3:0] strobe;
    string when;
    env.wait_inactive_free();
    repeat (count) begin
      profile = random.below(PROFILES);
      word = random.below(PROFILE_WORDS);
      address = env.table_address(bank, profile, word);
      value = APB_DATA_W'(random.next());
      queue_write(BROADCAST, address, value, 4'hf, 1'b0, "table word");
      tb_table_write(bank, profile, word, value, 'hf);
      value = tb_table_word(bank, profile, word);
      queue_read(BROADCAST + random.below(SHELL_WINDOW), address, value,
                 "table word after a write");
      value  = APB_DATA_W'(random.next());
      strobe = 4'(random.next());
      queue_write(BROADCAST, address, value, strobe, 1'b0, "table word under strobes");
      tb_table_write(bank, profile, word, value, int'(strobe));
      for (int window = BROADCAST; window < SHELL_WINDOW; window++)
      queue_read(window, address, tb_table_word(bank, profile, word),
                 "table word after a write under strobes");
    end

    value = APB_DATA_W'(random.next()) & env.irq_sources();
    queue_write(BROADCAST, ADDR_IRQ_ENABLE, value, 4'hf, 1'b0, "IRQ_ENABLE");
    for (int window = BROADCAST; window < SHELL_WINDOW; window++)
      queue_read(window, ADDR_IRQ_ENABLE, value, "IRQ_ENABLE after a write");
    queue_write(BROADCAST, ADDR_IRQ_ENABLE, env.irq_enable, 4'hf, 1'b0, "IRQ_ENABLE back");
    queue_read(LANE1_WINDOW, ADDR_IRQ_ENABLE, env.irq_enable, "IRQ_ENABLE written back");

    queue_shell_write(SHELL_IRQ_ENABLE_OFFSET, APB_DATA_W'(random.next()));
    queue_read(SHELL_WINDOW, SHELL_IRQ_ENABLE_OFFSET, APB_DATA_W'(env.regs.irq_enable),
               "SHELL_IRQ_ENABLE after a write");
    queue_shell_write(SHELL_IRQ_ENABLE_OFFSET, tb_bond_regs_model::SHELL_IRQ_ENABLE_RESET_VALUE);
    queue_read(SHELL_WINDOW, SHELL_IRQ_ENABLE_OFFSET, APB_DATA_W'(env.regs.irq_enable),
               "SHELL_IRQ_ENABLE written back");

    if (has_ecc)
      for (int lane = 0; lane < LANES; lane++) begin
        value = unarmed_inject();
        queue_write(LANE0_WINDOW + lane, ADDR_ECC_INJECT, value, 4'hf, 1'b0, "ECC_INJECT");
        inject_fields[lane] = value;
        when = $sformatf("ECC_INJECT after a write through lane %0d's window", lane);
        for (int window = BROADCAST; window < SHELL_WINDOW; window++) begin
          value = env.regs.window_read(window, ADDR_ECC_INJECT, inject_fields[0], inject_fields[1]);
          queue_read(window, ADDR_ECC_INJECT, value, when);
        end
      end
    run_batch();
  endtask

  // While a commit is pending, words of the bank being committed and of the active bank through
  // each instance window
  task commit_reads();
    int bank;
    int profile;
    int word;
    logic [APB_ADDR_W-1:0] address;
    for (int n = 0; n < 6; n++) begin
      bank = n % 2 == 0 ? 1 - env.shared.active_bank : env.shared.active_bank;
      profile = random.below(PROFILES);
      word = n < 2 ? 0 : random.below(PROFILE_WORDS);
      address = env.table_address(bank, profile, word);
      for (int window = BROADCAST; window < SHELL_WINDOW; window++)
      queue_read(window, address, tb_table_word(bank, profile, word), "table word during a commit");
    end
    run_batch();
  endtask

  // A reset with transfers queued behind it, so that the first read starts in the first cycle in
  // which rst_n is high: ID (SHELL_STATUS in the shell window) or a table word, whose contents
  // reset leaves undefined, then writes of IRQ_ENABLE and SHELL_IRQ_ENABLE read back and their
  // reset values written back. The expected values are reset values, because the environment
  // resets its models while the transfers wait.
  task first_cycle_reads(int window, bit table_word);
    tb_bond_regs_model fresh = new(has_statistics);
    logic [APB_DATA_W-1:0] enable_reset = env.irq_enable_reset();
    logic [APB_DATA_W-1:0] value;
    logic [APB_ADDR_W-1:0] address;
    bit error;
    int length = random.between(1, 12);
    string when = $sformatf("in the first cycle after a reset of %0d cycles", length);
    string name;
    if (table_word) begin
      address = env.table_address(random.below(BANKS), random.below(PROFILES),
                                  random.below(PROFILE_WORDS));
      queue_read(window, address, '0, when, '0);
    end else if (window == SHELL_WINDOW) queue_read(window, SHELL_STATUS_OFFSET, '0, when);
    else queue_read(window, ADDR_ID, ID_VALUE, when);

    value = APB_DATA_W'(random.next()) & env.irq_sources();
    queue_write(BROADCAST, ADDR_IRQ_ENABLE, value, 4'hf, 1'b0, "IRQ_ENABLE after reset");
    for (int lane_window = BROADCAST; lane_window < SHELL_WINDOW; lane_window++)
      queue_read(lane_window, ADDR_IRQ_ENABLE, value, "IRQ_ENABLE written after reset");
    queue_write(BROADCAST, ADDR_IRQ_ENABLE, enable_reset, 4'hf, 1'b0, "IRQ_ENABLE back");
    value = APB_DATA_W'(random.next());
    error = fresh.shell_write(SHELL_IRQ_ENABLE_OFFSET, value, 4'hf);
    queue_write(SHELL_WINDOW, SHELL_IRQ_ENABLE_OFFSET, value, 4'hf, error,
                "SHELL_IRQ_ENABLE after reset");
    queue_read(SHELL_WINDOW, SHELL_IRQ_ENABLE_OFFSET, APB_DATA_W'(fresh.irq_enable),
               "SHELL_IRQ_ENABLE written after reset");
    queue_write(SHELL_WINDOW, SHELL_IRQ_ENABLE_OFFSET,
                tb_bond_regs_model::SHELL_IRQ_ENABLE_RESET_VALUE, 4'hf, 1'b0,
                "SHELL_IRQ_ENABLE back");
    queue_read(window == SHELL_WINDOW ? BROADCAST : window, ADDR_ID, ID_VALUE,
               "after writes that followed reset");

    if (table_word) name = "a table word";
    else if (window == SHELL_WINDOW) name = "SHELL_STATUS";
    else name = "ID";
    $display("cycle %0d: reset of %0d cycles, then a %s read of %s", bond.cycle, length,
             window_name(window), name);
    fork
      env.reset(length, 1'b0);
      // The environment raises hold at a falling edge and starts reset at the next rising one.
      // The transfers are queued at that rising edge, which no length of reset can race.
      begin
        while (!env.shared.hold) @(posedge lane0.clk);
        foreach (batch[n]) env.apb.request(batch[n]);
      end
    join
    inject_fields = '{default: '0};
    finish_batch();
  endtask

  // Transfers queued together, each starting in the cycle after the one before completes

  function void queue_read(int window, logic [APB_ADDR_W-1:0] offset,
                           logic [APB_DATA_W-1:0] expected, string when,
                           logic [APB_DATA_W-1:0] mask = '1, bit expect_error = 1'b0);
    tb_bond_apb_check item = new();
    item.write = 1'b0;
    item.window = 2'(window);
    item.address = offset;
    item.expected = expected;
    item.mask = mask;
    item.expect_error = expect_error;
    item.when = when;
    batch.push_back(item);
  endfunction

  function void queue_write(int window, logic [APB_ADDR_W-1:0] offset, logic [APB_DATA_W-1:0] data,
                            logic [3:0] strobe, bit expect_error, string when);
    tb_bond_apb_check item = new();
    item.write = 1'b1;
    item.window = 2'(window);
    item.address = offset;
    item.data = data;
    item.strobe = strobe;
    item.expect_error = expect_error;
    item.when = when;
    batch.push_back(item);
  endfunction

  // A shell write, and the model follows it
  function void queue_shell_write(logic [APB_ADDR_W-1:0] offset, logic [APB_DATA_W-1:0] data);
    bit error = env.regs.shell_write(offset, data, 4'hf);
    queue_write(SHELL_WINDOW, offset, data, 4'hf, error, env.regs.shell_name(offset));
  endfunction

  task run_batch();
    foreach (batch[n]) env.apb.request(batch[n]);
    finish_batch();
  endtask

  // Waits for every queued transfer and checks its response
  task finish_batch();
    tb_bond_apb_check item;
    string kind;
    string access;
    while (batch.size() > 0) begin
      item = batch.pop_front();
      while (!item.done) env.cycles(1);
      kind = item.write ? "write" : "read";
      access = $sformatf("%s %s of 0x%03h %s", window_name(int'(item.window)), kind, item.address,
                         item.when);
      if (item.error !== item.expect_error)
        env.shared.error($sformatf(
                         "%s: PSLVERR expected %b seen %b", access, item.expect_error, item.error));
      if (item.write) continue;
      if (item.error && item.read_data !== '0)
        env.shared.error($sformatf("%s: PSLVERR with data 0x%08h", access, item.read_data));
      if ((item.read_data & item.mask) !== (item.expected & item.mask))
        env.shared.error($sformatf(
                         "%s: expected 0x%08h seen 0x%08h (mask 0x%08h)",
                         access,
                         item.expected,
                         item.read_data,
                         item.mask
                         ));
    end
  endtask

  // Coded lane stalls

  // With the encoders running back to back, each mapper holds its tready low for 64 cycles, which
  // the other mapper must not see, and for 65, which must reach it
  task test_enc_stall();
    if (!has_encoder) return;
    env.setup_tables(PROFILES - 1);
    env.all_stalls(0, 1);
    for (int lane = 0; lane < LANES; lane++) begin
      stall_round(lane, ENC_OUT_SLACK);
      stall_round(lane, ENC_OUT_SLACK + 1);
    end
    check_all();
    check_in_lockstep("coded lane stalls");
  endtask

  task stall_round(int lane, int length);
    int other = 1 - lane;
    int profile = enabled_profile();
    int taken = 0;
    int low = 0;
    int longest_low = 0;
    bit lane_empty = 1'b0;
    bit other_dropped = 1'b0;
    bit instances_held = 1'b0;
    bit encoder_idle = 1'b0;
    logic [LANES-1:0] instance_ready;
    logic [LANES-1:0] instance_valid;
    string encoders;

    for (int n = 0; n < 2; n++)
      env.submit_enc_pair(env.make_enc_pair(profile, STALL_FRAME, 0, SHAPE_NORMAL, 0));
    while (taken < STALL_STEADY) begin
      @(posedge lane0.clk);
      if (env.lane_bus[lane].enc_out_tvalid === 1'b1 && env.lane_bus[lane].enc_out_tready === 1'b1)
        taken++;
    end
    @(negedge lane0.clk);
    env.lane_enc_out[lane].stall.paused = 1'b1;
    fork
      begin
        env.cycles(length);
        env.lane_enc_out[lane].stall.paused = 1'b0;
      end
      for (int n = 0; n < length + 1 + STALL_REACH; n++) begin
        @(posedge lane0.clk);
        if (env.lane_bus[lane].enc_out_tready !== 1'b1) begin
          low++;
          if (env.lane_bus[lane].enc_out_tvalid !== 1'b1) lane_empty = 1'b1;
        end else begin
          if (low > longest_low) longest_low = low;
          low = 0;
        end
        if (env.lane_bus[other].enc_out_tvalid !== 1'b1) other_dropped = 1'b1;
        instance_ready = {
          tb_bond_top.dut.u_lane1.enc_out_tready, tb_bond_top.dut.u_lane0.enc_out_tready
        };
        instance_valid = {
          tb_bond_top.dut.u_lane1.enc_out_tvalid, tb_bond_top.dut.u_lane0.enc_out_tvalid
        };
        if (instance_ready !== 2'b11) instances_held = 1'b1;
        else if (instance_valid !== 2'b11) encoder_idle = 1'b1;
      end
    join
    if (low > longest_low) longest_low = low;
    encoders = encoder_idle ? "paused" : "ran";
    $display(
        "cycle %0d: enc_out%0d tready low for %0d cycles: enc_out%0d tvalid %s, instances' tready %s",
        bond.cycle, lane, longest_low, other, outcome(other_dropped), outcome(instances_held));
    if (longest_low != length || lane_empty || encoder_idle)
      env.shared.error($sformatf(
                       "testbench: the stall of enc_out%0d lasted %0d cycles (%0d made), its tvalid %s, the encoders %s",
                       lane,
                       longest_low,
                       length,
                       outcome(
                           lane_empty
                       ),
                       encoder_idle ? "paused" : "ran"
                       ));
    if (length <= ENC_OUT_SLACK && other_dropped)
      env.shared.error(
          $sformatf("enc_out%0d stalled for %0d cycles: enc_out%0d tvalid fell", lane, length, other
          ));
    if (length > ENC_OUT_SLACK && !other_dropped)
      env.shared.error($sformatf(
                       "enc_out%0d stalled for %0d cycles: the stall never reached enc_out%0d",
                       lane,
                       length,
                       other
                       ));
    env.drain();
  endtask

  function string outcome(bit fell);
    string text = fell ? "fell" : "stayed high";
    return text;
  endfunction

  // Reset in mid-traffic

  // Resets of up to the given cycles while pairs are in flight on both directions with skew
  // between the lanes, an APB access and a transfer on every input port in the first cycle after
  // each reset (in the shell window every second round), then exact pairs
  task test_reset(int longest);
    int rounds = frames == 0 ? 3 : frames;
    int length;
    tb_bond_apb_request shell_read;
    tb_bond_pair pair;
    env.setup_tables(PROFILES - 1);
    for (int round = 0; round < rounds; round++) begin
      random_stalls(30, 8);
      env.pause_lanes(1'b1);
      traffic_stop = 1'b0;
      fork
        traffic(5);
      join_none
      env.cycles(random.below(100));
      env.skew_lanes(random.below(LANES), random.between(0, 2 * DESKEW_SLACK));

      // The first pairs leave about L_bond plus a frame after the start, so from 1,000 cycles on
      // a reset finds pairs in flight in both directions and output beats leaving
      env.cycles(random.between(1000, 1600));
      traffic_stop = 1'b1;

      length = random.between(1, longest);
      $display("cycle %0d: reset of %0d cycles with %0d pairs outstanding", bond.cycle, length,
               env.pairs.pairs.size());
      shell_read = null;
      fork
        env.reset(length, 1'b1);
        if (round % 2 == 1) begin
          while (!(env.shared.hold && lane0.rst_n === 1'b0)) @(negedge lane0.clk);
          shell_read = new();
          shell_read.write = 1'b0;
          shell_read.window = 2'(SHELL_WINDOW);
          shell_read.address = SHELL_STATUS_OFFSET;
          env.apb.request(shell_read);
        end
      join
      while (!env.first_read.done || (shell_read != null && !shell_read.done)) env.cycles(1);
      if (env.first_read.error || env.first_read.read_data !== '0)
        env.shared.error($sformatf(
                         "STATUS read right after reset: 0x%08h, PSLVERR %b",
                         env.first_read.read_data,
                         env.first_read.error
                         ));
      if (shell_read != null && (shell_read.error || shell_read.read_data !== '0))
        env.shared.error($sformatf(
                         "SHELL_STATUS read in the first cycle after reset: 0x%08h, PSLVERR %b",
                         shell_read.read_data,
                         shell_read.error
                         ));
      env.drain();
      check_all();
      check_shell_all("after a reset in mid-traffic");

      // Exact pairs with skew and stalls
      env.setup_tables(PROFILES - 1);
      env.pause_lanes(1'b1);
      for (int n = 0; n < 4; n++) begin
        env.submit_pair(good_pair(-1, env.random_size()));
        env.submit_enc_pair(env.random_enc_pair(env.random_size()));
      end

      // An uncorrectable frame on each lane alone, which the traffic meets only by chance
      if (round == rounds - 1)
        for (int lane = 0; lane < LANES; lane++) begin
          pair = uncorrectable_pair(lane);
          if (pair != null) env.submit_pair(pair);
        end
      env.cycles(random.below(50));
      env.skew_lanes(random.below(LANES), random.between(0, DESKEW_SLACK));
      env.drain();
      check_all();
    end
    check_in_lockstep("reset test");
  endtask
endclass
