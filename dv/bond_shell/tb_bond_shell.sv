// Unit test of the bonded block's APB bridge, shell registers and lockstep check, with stand-ins
// for the two instances

module tb_bond_shell
  import hv_pkg::*;
  import tb_bond_shell_pkg::*;
#(
    parameter bit STATS_EN = 1'b1
);

  localparam int unsigned LANES = 2;
  localparam int unsigned TIMEOUT_CYCLES = 200000;
  localparam int unsigned RANDOM_TRANSFERS = 3000;
  localparam int unsigned MAX_WAIT_STATES = 3;
  localparam int unsigned COUNTERS = 4;
  localparam int unsigned SOURCES = 5;
  localparam int unsigned GROUPS = 8;
  localparam logic [APB_DATA_W-1:0] COUNTER_MAX = 32'hFFFF_FFFF;

  // Windows of paddr[13:12]
  localparam int BROADCAST = 0;
  localparam int LANE0_WINDOW = 1;
  localparam int LANE1_WINDOW = 2;
  localparam int SHELL = 3;

  // Instance registers that the windows treat apart
  localparam logic [APB_ADDR_W-1:0] INSTANCE_CTRL = 12'h008;
  localparam logic [APB_ADDR_W-1:0] INSTANCE_STATUS = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] INSTANCE_IRQ_STATUS = 12'h010;
  localparam logic [APB_ADDR_W-1:0] INSTANCE_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] INSTANCE_ECC_INJECT = 12'h06C;
  localparam logic [APB_ADDR_W-1:0] INSTANCE_TABLE = 12'h800;
  localparam logic [APB_DATA_W-1:0] CTRL_COMMIT = 32'h1;
  localparam logic [APB_DATA_W-1:0] CTRL_CLEAR_COUNTERS = 32'h2;

  // Shell registers
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_FAULT = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_COUNTER_FIRST = 12'h010;
  localparam logic [SOURCES-1:0] IRQ_ENABLE_RESET = 5'h1F;
  localparam int unsigned IRQ_LOCKSTEP = 0;

  // When lane 1 answers a transfer, against lane 0
  typedef enum int {
    WITH_LANE0,
    AHEAD,
    BEHIND,
    SILENT
  } lane1_timing_e;

  // What a transfer looks like to an instance
  typedef enum int {
    SEES_NOTHING,
    SEES_READ,
    SEES_WRITE
  } sees_e;

  logic clk;
  logic rst_n;
  logic [APB_ADDR_W+1:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_DATA_W-1:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  logic shell_irq;
  logic [LANES-1:0] lane_irq;
  logic [LANES-1:0] refuse_writes;
  logic [LANES-1:0] extra_wait;
  logic [LANES-1:0] ready_held_low;
  hv_bond_pkg::lane_control_t [LANES-1:0] control;
  hv_bond_pkg::lane_control_t shared_control;
  hv_bond_pkg::lane_control_t lane1_flip;
  access_t [LANES-1:0] seen;

  hv_apb_if lane_link[LANES] ();
  hv_apb_if shell_link ();
  hv_bond_event_if events ();

  hv_bond_apb u_apb (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .lane0(lane_link[0]),
      .lane1(lane_link[1]),
      .shell(shell_link),
      .events(events)
  );

  hv_bond_regs #(
      .STATS_EN(STATS_EN)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .apb(shell_link),
      .events(events),
      .lane_irq(lane_irq),
      .irq(shell_irq)
  );

  hv_bond_lockstep u_lockstep (
      .clk(clk),
      .rst_n(rst_n),
      .control(control),
      .events(events)
  );

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    tb_apb_completer #(
        .LANE(l)
    ) u_completer (
        .clk(clk),
        .rst_n(rst_n),
        .apb(lane_link[l]),
        .refuse_writes(refuse_writes[l]),
        .extra_wait(extra_wait[l]),
        .ready_held_low(ready_held_low[l]),
        .seen(seen[l])
    );
  end

  // Both instances show the same control outputs unless a test flips lane 1's
  always_comb begin
    control[0] = shared_control;
    control[0].pready = lane_link[0].pready;
    control[1] = shared_control ^ lane1_flip;
    control[1].pready = lane_link[1].pready ^ lane1_flip.pready;
  end

  int unsigned checks;
  int unsigned failures;
  int unsigned cycle;

  // Accesses that each stand-in completed, and the cycles of them and of clear_counters
  access_t seen_queue[LANES][$];
  int unsigned seen_cycle[LANES][$];
  int unsigned clear_cycle[$];

  // Expected state: the stand-ins' words and the shell registers
  logic [APB_DATA_W-1:0] shadow[LANES][int unsigned];
  logic [SOURCES-1:0] model_irq_status;
  logic [SOURCES-1:0] model_irq_enable;
  logic model_fault;
  logic [GROUPS-1:0] model_groups;
  logic [APB_DATA_W-1:0] model_count[COUNTERS];

  // Coverage of the directed and random cases
  int unsigned refusals_seen;
  int unsigned lane_writes_seen;
  int unsigned broadcast_writes_seen;
  int unsigned shell_errors_seen;
  int unsigned clears_seen;

  event preload_request;
  logic [APB_DATA_W-1:0] preload_value;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  initial begin
    repeat (TIMEOUT_CYCLES) @(posedge clk);
    $fatal(1, "timeout after %0d cycles", TIMEOUT_CYCLES);
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      for (int l = 0; l < LANES; l++) begin
        if (seen[l].valid) begin
          seen_queue[l].push_back(seen[l]);
          seen_cycle[l].push_back(cycle);
        end
      end
      if (events.clear_counters) clear_cycle.push_back(cycle);
    end
  end

  // Equal control outputs, new in every cycle
  always @(negedge clk) begin
    shared_control = hv_bond_pkg::lane_control_t'($urandom);
    shared_control.pready = 1'b0;
  end

  // Counters placed just below their limit. The checker's counter assertions are killed for the
  // edge that takes the forced value, attempts in flight included.
  if (STATS_EN) begin : g_preload
    always @(preload_request) begin
      $assertkill(0, u_regs.u_hv_bond_regs_checker);
      force u_regs.g_counters.count_q = {COUNTERS{preload_value}};
      @(negedge clk);
      release u_regs.g_counters.count_q;
      @(negedge clk);
      $asserton(0, u_regs.u_hv_bond_regs_checker);
    end
  end

  // The testbench's tasks and functions are static methods of a class, because Verilator compiles
  // each of them once there, while it copies a module's task into every call.
  class shell_test;
    // Checks
    static function automatic void check(bit ok, string what);
      checks++;
      if (!ok) begin
        failures++;
        $error("cycle %0d: %s", cycle, what);
      end
    endfunction

    // Expected values
    static function automatic logic [APB_DATA_W-1:0] lane_word(int lane,
                                                               logic [APB_ADDR_W-1:0] offset);
      int unsigned index;
      index = word_index(offset);
      return shadow[lane].exists(index) ? shadow[lane][index] : initial_word(lane, index);
    endfunction

    static function automatic bit shell_mapped(logic [APB_ADDR_W-1:0] offset);
      return offset < REG_COUNTER_FIRST ||
          (STATS_EN && word_index(offset) < word_index(REG_COUNTER_FIRST) + COUNTERS);
    endfunction

    static function automatic logic [APB_DATA_W-1:0] shell_value(logic [APB_ADDR_W-1:0] offset);
      case (offset[APB_ADDR_W-1:2])
        REG_STATUS[APB_ADDR_W-1:2]: return {29'b0, lane_irq, model_fault};
        REG_FAULT[APB_ADDR_W-1:2]: return APB_DATA_W'(model_groups);
        REG_IRQ_STATUS[APB_ADDR_W-1:2]: return APB_DATA_W'(model_irq_status);
        REG_IRQ_ENABLE[APB_ADDR_W-1:2]: return APB_DATA_W'(model_irq_enable);
        default: begin
          if (!shell_mapped(offset)) return '0;
          return model_count[word_index(offset)-word_index(REG_COUNTER_FIRST)];
        end
      endcase
    endfunction

    static function automatic void model_shell_write(
        logic [APB_ADDR_W-1:0] offset, logic [APB_DATA_W-1:0] data, logic [3:0] strobe);
      if (!strobe[0]) return;
      if (offset[APB_ADDR_W-1:2] == REG_IRQ_STATUS[APB_ADDR_W-1:2]) begin
        model_irq_status &= ~data[SOURCES-1:0];
      end
      if (offset[APB_ADDR_W-1:2] == REG_IRQ_ENABLE[APB_ADDR_W-1:2]) begin
        model_irq_enable = data[SOURCES-1:0];
      end
    endfunction

    static function automatic void count_up(int counter);
      if (model_count[counter] != COUNTER_MAX) model_count[counter]++;
    endfunction

    // Framing flags written into the lanes' statuses: counter and source 2l (+1 for missing)
    static function automatic void model_flags(hv_bond_pkg::lane_flags_t [LANES-1:0] flags);
      for (int l = 0; l < LANES; l++) begin
        if (flags[l].early) begin
          model_irq_status[1+2*l] = 1'b1;
          count_up(2 * l);
        end
        if (flags[l].missing) begin
          model_irq_status[2+2*l] = 1'b1;
          count_up(2 * l + 1);
        end
      end
    endfunction

    static function automatic logic [SOURCES-1:0] flag_sources(
        hv_bond_pkg::lane_flags_t [LANES-1:0] flags);
      return {flags, 1'b0};
    endfunction

    static function automatic logic [GROUPS-1:0] groups_of(hv_bond_pkg::lane_control_t flip);
      logic [GROUPS-1:0] groups;
      groups[0] = flip.dec_desc_tready;
      groups[1] = flip.llr_tready;
      groups[2] = flip.dec_out_tvalid || flip.dec_out_tlast;
      groups[3] = flip.soft_out_tvalid || flip.soft_out_tlast;
      groups[4] = flip.enc_desc_tready;
      groups[5] = flip.enc_in_tready;
      groups[6] = flip.enc_out_tvalid || flip.enc_out_tlast;
      groups[7] = flip.pready;
      return groups;
    endfunction

    static function automatic void model_difference(logic [GROUPS-1:0] groups);
      if (model_fault || groups == '0) return;
      model_fault = 1'b1;
      model_groups = groups;
      model_irq_status[IRQ_LOCKSTEP] = 1'b1;
    endfunction

    static function automatic void model_reset();
      model_irq_status = '0;
      model_irq_enable = IRQ_ENABLE_RESET;
      model_fault = 1'b0;
      model_groups = '0;
      for (int c = 0; c < COUNTERS; c++) model_count[c] = '0;
    endfunction

    static function automatic void check_irq();
      check(shell_irq == |(model_irq_status & model_irq_enable), $sformatf(
            "shell irq %0b with status 0x%02h and enable 0x%02h",
            shell_irq,
            model_irq_status,
            model_irq_enable
            ));
      check(events.fault == model_fault && events.fault_groups == model_groups, $sformatf(
            "fault %0b groups 0x%02h, expected %0b 0x%02h",
            events.fault,
            events.fault_groups,
            model_fault,
            model_groups
            ));
    endfunction

    // APB requester. Starts just after a falling edge with the setup phase and returns after the
    // falling edge that follows the completing cycle, with the bus idle.
    static task automatic apb_transfer(input bit write, input logic [APB_ADDR_W+1:0] address,
                                       input logic [APB_DATA_W-1:0] data, input logic [3:0] strobe,
                                       output logic [APB_DATA_W-1:0] read_data, output logic error,
                                       output int unsigned waits);
      psel = 1'b1;
      penable = 1'b0;
      pwrite = write;
      paddr = address;
      pwdata = data;
      pstrb = write ? strobe : 4'h0;
      pprot = 3'($urandom);
      @(negedge clk);
      penable = 1'b1;
      waits   = 0;
      while (!pready) begin
        if (waits == MAX_WAIT_STATES) begin
          check(0, $sformatf("no pready at 0x%04h", address));
          break;
        end
        waits++;
        @(negedge clk);
      end
      read_data = prdata;
      error = pslverr;
      @(negedge clk);
      psel = 1'b0;
      penable = 1'b0;
      pwrite = 1'($urandom);
      paddr = (APB_ADDR_W + 2)'($urandom);
      pwdata = $urandom;
      pstrb = 4'($urandom);
    endtask

    static function automatic logic [APB_ADDR_W+1:0] address_of(int window,
                                                                logic [APB_ADDR_W-1:0] offset);
      return {2'(window), offset};
    endfunction

    // How lane 1 answers against lane 0: apart in some cycle, or not yet when lane 0 does
    static function automatic bit lanes_apart();
      return ready_held_low[1] || extra_wait[1] != extra_wait[0];
    endfunction

    static function automatic bit lane1_behind();
      return ready_held_low[1] || extra_wait[1] > extra_wait[0];
    endfunction

    // One transfer, checked against the address windows: response, wait states, what each instance
    // saw, the clear of the counters, and the lockstep difference of lanes that answer apart
    static task automatic check_transfer(int window, logic [APB_ADDR_W-1:0] offset, bit write,
                                         logic [APB_DATA_W-1:0] data = '0,
                                         logic [3:0] strobe = 4'hF);
      sees_e sees[LANES];
      bit lane_error[LANES];
      bit refused;
      bit clears;
      bit lane1_missing;
      logic [APB_ADDR_W-1:0] word;
      logic [APB_DATA_W-1:0] expected_data;
      logic expected_error;
      int unsigned expected_waits;
      logic [APB_DATA_W-1:0] read_data;
      logic error;
      int unsigned waits;
      access_t access;
      int unsigned access_cycle;
      string where;

      where = $sformatf("%s 0x%04h", write ? "write" : "read", address_of(window, offset));
      word  = {offset[APB_ADDR_W-1:2], 2'b00};

      // Who sees what
      for (int l = 0; l < LANES; l++) begin
        sees[l] = window == SHELL ? SEES_NOTHING : SEES_READ;
        lane_error[l] = 1'b0;
      end
      if (write) begin
        case (window)
          BROADCAST: if (word != INSTANCE_ECC_INJECT) sees = '{SEES_WRITE, SEES_WRITE};
          LANE0_WINDOW, LANE1_WINDOW: begin
            if (word == INSTANCE_ECC_INJECT || word == INSTANCE_IRQ_STATUS) begin
              sees[window-LANE0_WINDOW] = SEES_WRITE;
            end
          end
          default:   ;
        endcase
      end
      refused = write && window != SHELL && sees[0] != SEES_WRITE && sees[1] != SEES_WRITE;
      lane1_missing = (window == BROADCAST || window == LANE1_WINDOW) && lane1_behind();
      clears = window == BROADCAST && write && word == INSTANCE_CTRL && strobe[0] && data[1];

      // Response
      if (window == SHELL) begin
        expected_error = !shell_mapped(offset);
        expected_data  = write || expected_error ? '0 : shell_value(offset);
        expected_waits = 0;
      end else begin
        for (int l = 0; l < LANES; l++) begin
          lane_error[l] = !instance_mapped(offset) || (sees[l] == SEES_WRITE && refuse_writes[l]);
        end
        case (window)
          BROADCAST: begin
            expected_error = lane_error[0] || lane_error[1];
            expected_data  = lane_word(0, offset);
            if (word == INSTANCE_STATUS || word == INSTANCE_IRQ_STATUS) begin
              expected_data |= lane_word(1, offset);
            end
          end
          LANE0_WINDOW: begin
            expected_error = lane_error[0];
            expected_data  = lane_word(0, offset);
          end
          default: begin
            expected_error = lane_error[1];
            expected_data  = lane_word(1, offset);
          end
        endcase
        expected_error = expected_error || refused || lane1_missing;
        if (write || expected_error) expected_data = '0;
        expected_waits = int'(sees[0] == SEES_READ && table_offset(offset)) + int'(extra_wait[0]);
      end

      apb_transfer(write, address_of(window, offset), data, strobe, read_data, error, waits);
      check(waits == expected_waits, $sformatf(
            "%s: %0d wait states, expected %0d", where, waits, expected_waits));
      check(error === expected_error, $sformatf(
            "%s: pslverr %0b, expected %0b", where, error, expected_error));
      check(read_data === expected_data, $sformatf(
            "%s: prdata 0x%08h, expected 0x%08h", where, read_data, expected_data));

      // A lane 1 a wait state behind answers in the cycle after completion, to an idle bus
      if (window != SHELL && lanes_apart()) begin
        if (extra_wait[1] > extra_wait[0]) @(negedge clk);
        model_difference(8'h80);
      end

      // What each instance saw
      access_cycle = 0;
      for (int l = 0; l < LANES; l++) begin
        if (sees[l] == SEES_NOTHING) begin
          check(seen_queue[l].size() == 0, $sformatf("%s: lane %0d saw an access", where, l));
        end else if (seen_queue[l].size() != 1) begin
          check(0, $sformatf("%s: lane %0d saw %0d accesses", where, l, seen_queue[l].size()));
        end else begin
          access = seen_queue[l].pop_front();
          if (l == 0) access_cycle = seen_cycle[l][0];
          check(access.write == (sees[l] == SEES_WRITE), $sformatf(
                "%s: lane %0d saw a %s", where, l, access.write ? "write" : "read"));
          check(access.address == offset, $sformatf(
                "%s: lane %0d saw offset 0x%03h", where, l, access.address));
          if (access.write) begin
            check(access.data == data && access.strobe == strobe, $sformatf(
                  "%s: lane %0d wrote 0x%08h under %b", where, l, access.data, access.strobe));
          end else begin
            check(access.strobe == '0, $sformatf("%s: lane %0d read with strobes", where, l));
          end
        end
        seen_queue[l].delete();
        seen_cycle[l].delete();
      end

      // CLEAR_COUNTERS in the cycle of lane 0's write
      if (clears) begin
        check(clear_cycle.size() == 1 && clear_cycle[0] == access_cycle, $sformatf(
              "%s: %0d counter clears, not one with lane 0's write", where, clear_cycle.size()));
      end else begin
        check(clear_cycle.size() == 0, $sformatf("%s: counters cleared", where));
      end
      clear_cycle.delete();

      // Effects
      for (int l = 0; l < LANES; l++) begin
        if (sees[l] == SEES_WRITE && !lane_error[l]) begin
          for (int b = 0; b < 4; b++) begin
            if (strobe[b]) begin
              shadow[l][word_index(offset)] = lane_word(l, offset);
              shadow[l][word_index(offset)][b*8+:8] = data[b*8+:8];
            end
          end
        end
      end
      if (window == SHELL && write && !expected_error) model_shell_write(offset, data, strobe);
      if (clears) begin
        for (int c = 0; c < COUNTERS; c++) model_count[c] = '0;
      end

      refusals_seen += int'(refused);
      lane_writes_seen += int'(window != BROADCAST && (sees[0] == SEES_WRITE || sees[1] == SEES_WRITE));
      broadcast_writes_seen += int'(window == BROADCAST && sees[0] == SEES_WRITE);
      shell_errors_seen += int'(window == SHELL && expected_error);
      clears_seen += int'(clears);
    endtask

    static task automatic expect_shell(logic [APB_ADDR_W-1:0] offset,
                                       logic [APB_DATA_W-1:0] expected);
      logic [APB_DATA_W-1:0] read_data;
      logic error;
      int unsigned waits;
      apb_transfer(1'b0, address_of(SHELL, offset), '0, '0, read_data, error, waits);
      check(!error && read_data === expected, $sformatf(
            "shell 0x%03h: 0x%08h (error %0b), expected 0x%08h", offset, read_data, error, expected
            ));
    endtask

    static task automatic check_shell_registers();
      for (logic [APB_ADDR_W-1:0] offset = 0; offset < 12'h024; offset += 4) begin
        check_transfer(SHELL, offset, 1'b0);
      end
      check_irq();
    endtask

    static task automatic pulse_flags(hv_bond_pkg::lane_flags_t [LANES-1:0] flags);
      events.written = flags;
      @(negedge clk);
      events.written = '0;
      model_flags(flags);
    endtask

    // A difference on lane 1 for one cycle: the fault and its groups appear in the next cycle
    static task automatic flip_control(hv_bond_pkg::lane_control_t flip);
      bit first;
      first = !model_fault && flip != '0;
      lane1_flip = flip;
      #1;
      check(events.fault == model_fault, "fault in the cycle of the difference");
      check(!first || shell_irq == |(model_irq_status & model_irq_enable),
            "irq in the cycle of the difference");
      @(negedge clk);
      lane1_flip = '0;
      model_difference(groups_of(flip));
      check_irq();
    endtask

    // Reset, and an access in the first cycle after it
    static task automatic reset_block(int first_window, logic [APB_ADDR_W-1:0] first_offset,
                                      bit first_write);
      rst_n = 1'b0;
      #1;
      check(!pready && !pslverr && prdata == '0 && !shell_irq && !events.clear_counters,
            "outputs active in the first reset cycle");
      @(negedge clk);
      psel = 1'b0;
      penable = 1'b0;
      repeat (3) begin
        check(!pready && !shell_irq && !events.fault, "outputs active in reset");
        @(negedge clk);
      end
      for (int l = 0; l < LANES; l++) begin
        check(seen_queue[l].size() == 0, $sformatf("lane %0d completed an access cut by reset", l));
        seen_queue[l].delete();
        seen_cycle[l].delete();
      end
      check(clear_cycle.size() == 0, "counters cleared by an access cut by reset");
      clear_cycle.delete();
      refuse_writes = '0;
      extra_wait = '0;
      ready_held_low = '0;
      model_reset();
      rst_n = 1'b1;
      check_transfer(first_window, first_offset, first_write, $urandom, 4'hF);
    endtask

    // Tests
    static task automatic test_reset_values();
      lane_irq = 2'b00;
      check_shell_registers();
      for (int i = 0; i < 4; i++) begin
        lane_irq = 2'(i);
        check_transfer(SHELL, REG_STATUS, 1'b0);
      end
      check_irq();
    endtask

    static task automatic test_windows();
      // Broadcast: writes to both, reads from lane 0 but STATUS and IRQ_STATUS
      check_transfer(BROADCAST, INSTANCE_CTRL, 1'b1, CTRL_COMMIT);
      check_transfer(BROADCAST, INSTANCE_IRQ_STATUS, 1'b1, 32'h0000_0F0F, 4'b0001);
      for (logic [APB_ADDR_W-1:0] offset = 0; offset < 12'h070; offset += 4) begin
        check_transfer(BROADCAST, offset, 1'b0);
      end
      check_transfer(BROADCAST, INSTANCE_TABLE + 12'h004, 1'b1, 32'hA5A5_5A5A, 4'b0110);
      check_transfer(BROADCAST, INSTANCE_TABLE + 12'h004, 1'b0);
      check_transfer(BROADCAST, 12'hFFC, 1'b0);
      check_transfer(BROADCAST, 12'h070, 1'b0);
      check_transfer(BROADCAST, 12'h7FC, 1'b1, 32'h1);

      // Lane windows: reads of that lane, writes to ECC_INJECT and IRQ_STATUS of that lane alone
      for (int window = LANE0_WINDOW; window <= LANE1_WINDOW; window++) begin
        check_transfer(window, INSTANCE_STATUS, 1'b0);
        check_transfer(window, INSTANCE_IRQ_STATUS, 1'b0);
        check_transfer(window, INSTANCE_ECC_INJECT, 1'b0);
        check_transfer(window, INSTANCE_ECC_INJECT, 1'b1, 32'h0005_0A01 + 32'(window));
        check_transfer(window, INSTANCE_ECC_INJECT, 1'b0);
        check_transfer(window, INSTANCE_IRQ_STATUS, 1'b1, 32'h20, 4'b0001);
        check_transfer(window, INSTANCE_IRQ_STATUS, 1'b0);
        check_transfer(window, INSTANCE_TABLE + 12'h404, 1'b0);
        check_transfer(window, 12'h050, 1'b0);
      end
      check_transfer(BROADCAST, INSTANCE_ECC_INJECT, 1'b0);
      check_transfer(BROADCAST, INSTANCE_IRQ_STATUS, 1'b0);

      // The instances see nothing of the shell window
      check_transfer(SHELL, REG_IRQ_ENABLE, 1'b1, 32'h0000_0015);
      check_transfer(SHELL, REG_IRQ_ENABLE, 1'b0);
      check_transfer(SHELL, REG_IRQ_ENABLE, 1'b1, {27'h7FF_FFFF, IRQ_ENABLE_RESET});
    endtask

    static task automatic test_refusals();
      // Broadcast ECC_INJECT, with every strobe pattern
      for (int s = 0; s < 16; s++) begin
        check_transfer(BROADCAST, INSTANCE_ECC_INJECT, 1'b1, 32'h0005_0A01, 4'(s));
      end

      // Lane-window writes other than ECC_INJECT and IRQ_STATUS, table writes among them
      for (int window = LANE0_WINDOW; window <= LANE1_WINDOW; window++) begin
        check_transfer(window, INSTANCE_CTRL, 1'b1, CTRL_CLEAR_COUNTERS);
        check_transfer(window, INSTANCE_ID, 1'b1, 32'hFFFF_FFFF);
        check_transfer(window, INSTANCE_STATUS, 1'b1, 32'hFFFF_FFFF);
        check_transfer(window, 12'h014, 1'b1, 32'h0);
        check_transfer(window, 12'h06D, 1'b1, 32'hFFFF_FFFF);
        check_transfer(window, INSTANCE_TABLE, 1'b1, 32'h1234_5678);
        check_transfer(window, 12'hC7C, 1'b1, 32'h1234_5678);
        check_transfer(window, 12'h070, 1'b1, 32'h1);
      end

      // Unmapped shell offsets, read and written
      for (logic [APB_ADDR_W-1:0] offset = 12'h010; offset < 12'h040; offset += 4) begin
        check_transfer(SHELL, offset, 1'b0);
        check_transfer(SHELL, offset, 1'b1, 32'hFFFF_FFFF);
      end
      check_transfer(SHELL, 12'hFFC, 1'b1, 32'hFFFF_FFFF);
      check_transfer(SHELL, 12'h800, 1'b0);
      check_shell_registers();
    endtask

    // The instances' own errors: OR of both on broadcast writes, the window's lane otherwise
    static task automatic test_lane_errors();
      for (int refusing = 1; refusing < 4; refusing++) begin
        refuse_writes = 2'(refusing);
        check_transfer(BROADCAST, INSTANCE_CTRL, 1'b1, CTRL_COMMIT);
        check_transfer(BROADCAST, INSTANCE_TABLE + 12'h010, 1'b1, 32'h0F0F_0F0F);
        check_transfer(BROADCAST, INSTANCE_TABLE + 12'h010, 1'b0);
        for (int window = LANE0_WINDOW; window <= LANE1_WINDOW; window++) begin
          check_transfer(window, INSTANCE_ECC_INJECT, 1'b1, 32'h0000_0A01);
          check_transfer(window, INSTANCE_IRQ_STATUS, 1'b1, 32'h0000_0001);
        end
      end
      refuse_writes = '0;
    endtask

    static task automatic test_irq_strobes();
      pulse_flags(4'b1111);
      check_shell_registers();
      for (int s = 0; s < 16; s++) begin
        if (!s[0]) check_transfer(SHELL, REG_IRQ_STATUS, 1'b1, 32'hFFFF_FFFF, 4'(s));
        check_transfer(SHELL, REG_IRQ_ENABLE, 1'b1, 32'(s * 32'h0101_0101 + 32'h1F3), 4'(s));
      end
      check_shell_registers();
      check_transfer(SHELL, REG_IRQ_ENABLE, 1'b1, 32'h0, 4'h1);
      check_irq();
      check_transfer(SHELL, REG_IRQ_ENABLE, 1'b1, 32'h0000_0002, 4'h1);
      check_irq();
      check_transfer(SHELL, REG_IRQ_STATUS, 1'b1, 32'h0000_0010, 4'h1);
      check_transfer(SHELL, REG_IRQ_STATUS, 1'b1, 32'h0000_0002, 4'h1);
      check_irq();
      check_transfer(SHELL, REG_IRQ_ENABLE, 1'b1, 32'h0000_001F, 4'h1);
      check_transfer(SHELL, REG_IRQ_STATUS, 1'b1, 32'h0000_001F, 4'h1);
      check_shell_registers();

      // Writes to the read-only registers are taken without error and change nothing
      for (logic [APB_ADDR_W-1:0] offset = 0; offset < 12'h020; offset += 4) begin
        if (offset != REG_IRQ_STATUS && offset != REG_IRQ_ENABLE) begin
          check_transfer(SHELL, offset, 1'b1, 32'hFFFF_FFFF);
        end
      end
      check_shell_registers();
    endtask

    // A W1C write of `mask`, with framing flags and a lane difference arriving `phase` cycles after
    // the setup phase: 0 in the setup cycle, 1 in the access cycle, in which the write takes
    // effect, 2 in the cycle after
    static task automatic w1c_race(logic [SOURCES-1:0] mask,
                                   hv_bond_pkg::lane_flags_t [LANES-1:0] flags,
                                   hv_bond_pkg::lane_control_t flip, int phase);
      logic [SOURCES-1:0] fired;
      fork
        check_transfer(SHELL, REG_IRQ_STATUS, 1'b1, APB_DATA_W'(mask), 4'h1);
        begin
          repeat (phase) @(negedge clk);
          events.written = flags;
          lane1_flip = flip;
          @(negedge clk);
          events.written = '0;
          lane1_flip = '0;
        end
      join
      fired = flag_sources(flags);
      fired[IRQ_LOCKSTEP] = !model_fault && groups_of(flip) != '0;
      model_flags(flags);
      model_difference(groups_of(flip));
      if (phase == 0) model_irq_status &= ~(fired & mask);
      @(negedge clk);
      check_shell_registers();
    endtask

    static task automatic test_w1c_race();
      for (int phase = 0; phase < 3; phase++) begin
        for (int l = 0; l < LANES; l++) begin
          pulse_flags(4'b1111);
          w1c_race(5'h1F, 4'(1 << (2 * l)), '0, phase);
          w1c_race(5'h1F, 4'(2 << (2 * l)), '0, phase);
          check_transfer(SHELL, REG_IRQ_STATUS, 1'b1, 32'h1F, 4'h1);
        end
        pulse_flags(4'b0101);
        w1c_race(5'h02, 4'b1010, '0, phase);
        check_transfer(SHELL, REG_IRQ_STATUS, 1'b1, 32'h1F, 4'h1);
        check_shell_registers();
      end
    endtask

    // Broadcast CTRL writes with CLEAR_COUNTERS, with flags in the setup cycle, the access cycle
    // and the cycle after. Only the access cycle's flags go uncounted.
    static task automatic clear_race(hv_bond_pkg::lane_flags_t [LANES-1:0] flags, int phase);
      fork
        check_transfer(BROADCAST, INSTANCE_CTRL, 1'b1, CTRL_CLEAR_COUNTERS);
        begin
          repeat (phase) @(negedge clk);
          events.written = flags;
          @(negedge clk);
          events.written = '0;
        end
      join
      model_flags(flags);
      if (phase < 2) begin
        for (int c = 0; c < COUNTERS; c++) model_count[c] = '0;
      end
      @(negedge clk);
      check_shell_registers();
    endtask

    static task automatic test_counters();
      for (int i = 0; i < 20; i++) pulse_flags(4'($urandom));
      pulse_flags(4'b1111);
      @(negedge clk);
      pulse_flags(4'b0110);
      check_shell_registers();

      // Not cleared by lane-window or strobe-less CTRL writes, nor by other CTRL bits
      check_transfer(LANE0_WINDOW, INSTANCE_CTRL, 1'b1, CTRL_CLEAR_COUNTERS);
      check_transfer(LANE1_WINDOW, INSTANCE_CTRL, 1'b1, CTRL_CLEAR_COUNTERS);
      check_transfer(BROADCAST, INSTANCE_CTRL, 1'b1, CTRL_CLEAR_COUNTERS, 4'b1110);
      check_transfer(BROADCAST, INSTANCE_CTRL, 1'b1, ~CTRL_CLEAR_COUNTERS);
      check_transfer(BROADCAST, INSTANCE_CTRL, 1'b0);
      check_transfer(BROADCAST, INSTANCE_CTRL + 12'h004, 1'b1, CTRL_CLEAR_COUNTERS);
      check_shell_registers();

      for (int phase = 0; phase < 3; phase++) begin
        pulse_flags(4'b1111);
        pulse_flags(4'b1001);
        clear_race(4'b1111, phase);
        clear_race(4'b0110, phase);
      end
      check_transfer(BROADCAST, INSTANCE_CTRL, 1'b1, CTRL_CLEAR_COUNTERS | CTRL_COMMIT);
      check_shell_registers();

      // Saturation at 0xFFFFFFFF
      if (STATS_EN) begin
        preload_value = COUNTER_MAX - 32'd1;
        ->preload_request;
        repeat (2) @(negedge clk);
        #1;
        for (int c = 0; c < COUNTERS; c++) model_count[c] = preload_value;
        check_shell_registers();
        pulse_flags(4'b1111);
        check_shell_registers();
        pulse_flags(4'b1111);
        pulse_flags(4'b0110);
        @(negedge clk);
        pulse_flags(4'b1001);
        check_shell_registers();
        for (int c = 0; c < COUNTERS; c++) check(model_count[c] == COUNTER_MAX, "saturation model");
        clear_race(4'b1111, 1);
      end
      check_transfer(SHELL, REG_IRQ_STATUS, 1'b1, 32'h1F, 4'h1);
    endtask

    static function automatic hv_bond_pkg::lane_control_t group_flip(int group, int variant);
      hv_bond_pkg::lane_control_t flip;
      flip = '0;
      case (group)
        0: flip.dec_desc_tready = 1'b1;
        1: flip.llr_tready = 1'b1;
        2: {flip.dec_out_tvalid, flip.dec_out_tlast} = 2'(variant % 3 + 1);
        3: {flip.soft_out_tvalid, flip.soft_out_tlast} = 2'(variant % 3 + 1);
        4: flip.enc_desc_tready = 1'b1;
        5: flip.enc_in_tready = 1'b1;
        6: {flip.enc_out_tvalid, flip.enc_out_tlast} = 2'(variant % 3 + 1);
        default: flip.pready = 1'b1;
      endcase
      return flip;
    endfunction

    // A table read with one lane a wait state behind: the transfer completes with lane 0, with
    // PSLVERR when lane 1 is behind, and the APB group differs
    static task automatic late_lane(int late);
      extra_wait[late] = 1'b1;
      check_transfer(BROADCAST, INSTANCE_TABLE + 12'h100, 1'b0);
      check_irq();
    endtask

    // Each group alone first, then later differences that change nothing
    static task automatic test_lockstep();
      for (int variant = 0; variant < 3; variant++) begin
        for (int group = 0; group < GROUPS; group++) begin
          reset_block((group + variant) % 4, REG_STATUS, 1'b0);
          if (variant == 1) check_transfer(SHELL, REG_IRQ_ENABLE, 1'b1, 32'h0000_001E);
          repeat (group + 2) @(negedge clk);
          flip_control(group_flip(group, variant));
          check_shell_registers();
          flip_control(group_flip((group + 1 + variant) % GROUPS, variant + 1));
          @(negedge clk);
          flip_control(group_flip(group, variant + 1) | group_flip((group + 3) % GROUPS, variant));
          check_shell_registers();

          // Only reset clears the fault: W1C clears the source alone, and writes do nothing
          check_transfer(SHELL, REG_IRQ_STATUS, 1'b1, 32'h1F, 4'h1);
          check_transfer(SHELL, REG_STATUS, 1'b1, 32'h0);
          check_transfer(SHELL, REG_FAULT, 1'b1, 32'h0);
          check_transfer(BROADCAST, INSTANCE_CTRL, 1'b1, CTRL_CLEAR_COUNTERS);
          check_shell_registers();
          check_transfer(BROADCAST, INSTANCE_STATUS, 1'b0);
        end
      end

      // Several groups in the first cycle
      reset_block(SHELL, REG_FAULT, 1'b0);
      flip_control(group_flip(0, 0) | group_flip(5, 0) | group_flip(7, 0));
      check_shell_registers();

      // A first difference in the cycle of a W1C write of its source keeps the source set
      for (int phase = 0; phase < 3; phase++) begin
        reset_block(LANE1_WINDOW, INSTANCE_IRQ_STATUS, 1'b1);
        w1c_race(5'h01, '0, group_flip(phase + 2, phase), phase);
      end

      // An instance that completes late: the bridge follows lane 0, and the APB group differs
      for (int late = 0; late < LANES; late++) begin
        reset_block(BROADCAST, INSTANCE_ID, 1'b0);
        late_lane(late);
      end
      reset_block(SHELL, REG_FAULT, 1'b0);
      check_shell_registers();
    endtask

    static task automatic set_lane1_timing(lane1_timing_e timing);
      extra_wait = '0;
      ready_held_low = '0;
      case (timing)
        AHEAD:   extra_wait[0] = 1'b1;
        BEHIND:  extra_wait[1] = 1'b1;
        SILENT:  ready_held_low[1] = 1'b1;
        default: ;
      endcase
    endtask

    // Lane 1 answering with lane 0, a cycle ahead of it, a cycle behind it and never, in every
    // instance window, reads and writes, with and without its own PSLVERR. Every case but the first
    // breaks lockstep, so each starts from reset.
    static task automatic test_lane1_answers();
      for (int timing = WITH_LANE0; timing <= SILENT; timing++) begin
        reset_block(SHELL, REG_FAULT, 1'b0);
        set_lane1_timing(lane1_timing_e'(timing));
        for (int window = BROADCAST; window <= LANE1_WINDOW; window++) begin
          check_transfer(window, INSTANCE_STATUS, 1'b0);
          check_transfer(window, INSTANCE_ID, 1'b0);
          check_transfer(window, INSTANCE_IRQ_STATUS, 1'b1, 32'h0000_0041, 4'b0001);
          check_transfer(window, INSTANCE_IRQ_STATUS, 1'b0);
          check_transfer(window, INSTANCE_ECC_INJECT, 1'b1, 32'h0003_0A01);
          check_transfer(window, INSTANCE_ECC_INJECT, 1'b0);
          check_transfer(window, INSTANCE_TABLE + 12'h0C0, 1'b1, 32'h5A5A_A5A5);
          check_transfer(window, INSTANCE_TABLE + 12'h0C0, 1'b0);
          check_transfer(window, 12'h050, 1'b0);
          refuse_writes = 2'b10;
          check_transfer(window, INSTANCE_IRQ_STATUS, 1'b1, 32'h0000_0001, 4'b0001);
          check_transfer(window, INSTANCE_TABLE + 12'h0C4, 1'b1, 32'h0000_0001);
          refuse_writes = '0;
        end
        check_transfer(BROADCAST, INSTANCE_CTRL, 1'b1, CTRL_CLEAR_COUNTERS);
        check_shell_registers();
      end
    endtask

    // An answer of lane 1 after completion is dropped, also in the setup phase of the next
    // transfer, which lane 1 then misses, so that transfer ends with PSLVERR too
    static task automatic test_late_answer_dropped();
      logic [APB_DATA_W-1:0] read_data;
      logic error;
      int unsigned waits;
      reset_block(SHELL, REG_FAULT, 1'b0);
      set_lane1_timing(BEHIND);
      apb_transfer(1'b0, address_of(LANE1_WINDOW, INSTANCE_STATUS), '0, '0, read_data, error,
                   waits);
      check(error && read_data == '0, "lane 1 behind: no PSLVERR");
      set_lane1_timing(WITH_LANE0);
      apb_transfer(1'b0, address_of(LANE1_WINDOW, INSTANCE_ID), '0, '0, read_data, error, waits);
      check(error && read_data == '0, "late answer of lane 1 taken by the next transfer");
      check(seen_queue[0].size() == 2 && seen_queue[1].size() == 1, $sformatf(
            "lanes completed %0d and %0d accesses, expected 2 and 1",
            seen_queue[0].size(),
            seen_queue[1].size()
            ));
      for (int l = 0; l < LANES; l++) begin
        seen_queue[l].delete();
        seen_cycle[l].delete();
      end
      model_difference(8'h80);
      check_transfer(LANE1_WINDOW, INSTANCE_ID, 1'b0);
      check_shell_registers();
    endtask

    // Reset while lane 1's early answer is kept and lane 1 deselected: the next lane 1 access is
    // answered as usual
    static task automatic test_reset_after_early_answer();
      reset_block(SHELL, REG_FAULT, 1'b0);
      set_lane1_timing(AHEAD);
      psel = 1'b1;
      penable = 1'b0;
      pwrite = 1'b0;
      paddr = address_of(LANE1_WINDOW, INSTANCE_TABLE + 12'h040);
      pstrb = '0;
      @(negedge clk);
      penable = 1'b1;
      repeat (2) @(negedge clk);
      check(lane_link[0].psel && !lane_link[1].psel,
            "lane 1 not deselected after its early answer");
      check(seen_queue[0].size() == 0 && seen_queue[1].size() == 1, "lane 1 did not answer early");
      seen_queue[1].delete();
      seen_cycle[1].delete();
      reset_block(LANE1_WINDOW, INSTANCE_STATUS, 1'b0);
      check_transfer(LANE1_WINDOW, INSTANCE_TABLE + 12'h040, 1'b0);
      check_shell_registers();
    endtask

    // Reset in the setup or the access phase of a transfer: no instance completes it, no write
    // takes effect, and the outputs drop in the first reset cycle
    static task automatic reset_in_transfer(int window, logic [APB_ADDR_W-1:0] offset, bit write,
                                            logic [APB_DATA_W-1:0] data, int phase);
      psel = 1'b1;
      penable = 1'b0;
      pwrite = write;
      paddr = address_of(window, offset);
      pwdata = data;
      pstrb = write ? 4'hF : 4'h0;
      if (phase == 1) begin
        @(negedge clk);
        penable = 1'b1;
      end
      reset_block(window == SHELL ? BROADCAST : SHELL, REG_IRQ_ENABLE, 1'b0);
      check_transfer(LANE0_WINDOW, offset, 1'b0);
      check_transfer(LANE1_WINDOW, offset, 1'b0);
      check_shell_registers();
    endtask

    static task automatic test_reset_in_transfer();
      for (int phase = 0; phase < 2; phase++) begin
        pulse_flags(4'b1111);
        check_transfer(SHELL, REG_IRQ_ENABLE, 1'b1, 32'h0000_0003);
        flip_control(group_flip(phase, 0));
        reset_in_transfer(SHELL, REG_IRQ_ENABLE, 1'b1, 32'h0000_0000, phase);
        pulse_flags(4'b0011);
        reset_in_transfer(SHELL, REG_IRQ_STATUS, 1'b1, 32'h0000_001F, phase);
        pulse_flags(4'b1100);
        reset_in_transfer(BROADCAST, INSTANCE_CTRL, 1'b1, CTRL_CLEAR_COUNTERS, phase);
        reset_in_transfer(BROADCAST, INSTANCE_TABLE + 12'h020, 1'b1, 32'hDEAD_BEEF, phase);
        reset_in_transfer(LANE1_WINDOW, INSTANCE_ECC_INJECT, 1'b1, 32'h0000_0A01, phase);
        reset_in_transfer(LANE0_WINDOW, INSTANCE_TABLE + 12'h020, 1'b0, 32'h0, phase);
      end
    endtask

    static function automatic logic [APB_ADDR_W-1:0] random_offset(int window);
      logic [APB_ADDR_W-1:0] interesting[14] = '{
          12'h000,
          12'h008,
          12'h00C,
          12'h010,
          12'h014,
          12'h018,
          12'h04C,
          12'h050,
          12'h06C,
          12'h070,
          12'h7FC,
          12'h800,
          12'hC04,
          12'hFFC
      };
      if (window == SHELL && $urandom_range(0, 3) != 0)
        return APB_ADDR_W'($urandom_range(0, 11) * 4);
      if ($urandom_range(0, 1) == 0) return interesting[$urandom_range(0, 13)];
      return APB_ADDR_W'($urandom);
    endfunction

    static task automatic test_random(int unsigned transfers);
      int window;
      for (int unsigned t = 0; t < transfers; t++) begin
        if ($urandom_range(0, 15) == 0)
          refuse_writes = $urandom_range(0, 4) == 0 ? 2'($urandom) : '0;
        if ($urandom_range(0, 7) == 0) lane_irq = 2'($urandom);
        if ($urandom_range(0, 63) == 0) set_lane1_timing(lane1_timing_e'($urandom_range(0, 3)));
        window = $urandom_range(0, 3);
        check_transfer(window, random_offset(window), 1'($urandom), $urandom, 4'($urandom));
        if ($urandom_range(0, 3) == 0) pulse_flags(4'($urandom));
        if ($urandom_range(0, 299) == 0) flip_control(hv_bond_pkg::lane_control_t'($urandom));
        if ($urandom_range(0, 1) == 0) repeat ($urandom_range(1, 3)) @(negedge clk);
        check_irq();
      end
      refuse_writes = '0;
      set_lane1_timing(WITH_LANE0);
      check_shell_registers();
    endtask
  endclass

  initial begin
    cycle = 0;
    checks = 0;
    failures = 0;
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    lane_irq = '0;
    refuse_writes = '0;
    extra_wait = '0;
    ready_held_low = '0;
    lane1_flip = '0;
    events.written = '0;
    shell_test::model_reset();

    @(negedge clk);
    shell_test::reset_block(BROADCAST, INSTANCE_STATUS, 1'b0);
    shell_test::test_reset_values();
    shell_test::test_windows();
    shell_test::test_refusals();
    shell_test::test_lane_errors();
    shell_test::test_irq_strobes();
    shell_test::test_w1c_race();
    shell_test::test_counters();
    shell_test::test_lockstep();
    shell_test::test_lane1_answers();
    shell_test::test_late_answer_dropped();
    shell_test::test_reset_after_early_answer();
    shell_test::test_reset_in_transfer();
    shell_test::reset_block(LANE0_WINDOW, INSTANCE_ECC_INJECT, 1'b1);
    shell_test::test_random(RANDOM_TRANSFERS);

    $display(
        "tb_bond_shell: %0d refused, %0d lane-window and %0d broadcast writes taken, %0d shell errors, %0d counter clears",
        refusals_seen, lane_writes_seen, broadcast_writes_seen, shell_errors_seen, clears_seen);
    $display("tb_bond_shell: %0d checks, %0d failed", checks, failures);
    if (failures != 0) $fatal(1, "tb_bond_shell failed");
    $display("PASS");
    $finish;
  end

endmodule
