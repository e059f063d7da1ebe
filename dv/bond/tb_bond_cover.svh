// Cover points of the bonded block, sampled at its ports and at the compared outputs of its
// instances
class tb_bond_cover;
  protected tb_bond_env env;
  protected virtual tb_fec_if lane_bus[2];
  protected virtual tb_bond_if bond;

  localparam int unsigned GROUPS = 8;
  localparam int unsigned MIN_LENGTH = 32;
  localparam int unsigned MAX_LENGTH = 4096;
  localparam int unsigned SKEW = 64;
  localparam int unsigned STALL_ALONE = 64;
  localparam int unsigned STALL_REACHING = 65;
  localparam int REACH_CYCLES = 8;

  // Compared outputs of one instance, one bit per signal, in the order of the lockstep groups
  typedef struct packed {
    logic pready;
    logic enc_out_tlast;
    logic enc_out_tvalid;
    logic enc_in_tready;
    logic enc_desc_tready;
    logic soft_out_tlast;
    logic soft_out_tvalid;
    logic dec_out_tlast;
    logic dec_out_tvalid;
    logic llr_tready;
    logic dec_desc_tready;
  } control_t;

  // Framing of one LLR lane: the N of every descriptor taken, the slots of the open frame, and
  // whether the lane is dropping slots up to its next tlast
  typedef struct {
    int lengths[$];
    bit waiting[$];
    int slot;
    bit dropping;
    bit out_of_range;
    longint unsigned accepted;
    longint unsigned done;
  } framing_t;

  // Lockstep: first cycle of difference since reset and its groups, with irq in that cycle and
  // the next. A difference that no test caused is an error.
  longint unsigned first_difference;
  logic [GROUPS-1:0] first_groups;
  bit difference_seen;
  logic irq_in_first;
  logic irq_after_first;
  bit fault_allowed;
  protected bit after_first;

  protected int unsigned hits[string];
  protected string points[$];
  protected bit in_reset;
  protected framing_t framing[2];
  protected bit dec_in_flight;
  protected int enc_in_flight;
  protected int stall_length[2];
  protected bit stall_other_valid[2];
  protected int reach_watch[2];
  protected int owed_before[2];
  protected longint unsigned frames_left;
  protected bit behind_before[2];
  protected bit full_before[2];

  function new(tb_bond_env environment);
    string cases[4] = '{"exact", "early", "missing", "out_of_range"};
    env = environment;
    lane_bus = env.lane_bus;
    bond = env.bond;
    for (int g = 0; g < GROUPS; g++)
      add_point({"lockstep_differ_", tb_bond_regs_model::group_name(g)});
    for (int lane = 0; lane < 2; lane++) begin
      foreach (cases[c]) add_point($sformatf("framing_lane%0d_%s", lane, cases[c]));
      add_point($sformatf("skew_lane%0d_ahead", lane));
      add_point($sformatf("deskew_full_lane%0d", lane));
      add_point($sformatf("enc_out%0d_stall_alone", lane));
      add_point($sformatf("enc_out%0d_stall_reaches_other", lane));
      add_point($sformatf("shell_status_lane%0d_irq_alone", lane));
      add_point($sformatf("uncorrectable_lane%0d_alone", lane));
      add_point($sformatf("window_lane%0d_inject", lane));
      add_point($sformatf("status_owed_lane%0d", lane));
      add_point($sformatf("error_frames_ahead_lane%0d", lane));
      add_point($sformatf("flag_fifo_full_lane%0d", lane));
    end
    add_point("window_broadcast_inject_refused");
    add_point("window_lane_write_refused");
    add_point("window_broadcast_status_or");
    add_point("shell_unmapped");
    add_point("reset_in_flight");
    add_point("reset_first_apb");
    add_point("reset_first_dec_desc");
    add_point("reset_first_llr0");
    add_point("reset_first_llr1");
    add_point("reset_first_enc_desc");
    add_point("reset_first_enc_in");
  endfunction

  protected function void add_point(string name);
    points.push_back(name);
    hits[name] = 0;
  endfunction

  protected function void hit(string name);
    if (!hits.exists(name)) $fatal(1, "cover point %s is not in the test plan", name);
    hits[name]++;
  endfunction

  function int unsigned count(string name);
    return hits.exists(name) ? hits[name] : 0;
  endfunction

  function void report();
    if (difference_seen)
      $display(
          "lockstep: first difference in cycle %0d, groups 0x%02h", first_difference, first_groups
      );
    foreach (points[n]) $display("cover %s %0d", points[n], hits[points[n]]);
  endfunction

  // Called at every rising edge, before the edge's updates
  function void sample ();
    if (lane_bus[0].rst_n !== 1'b1) begin
      if (!in_reset) reset_start();
      in_reset = 1'b1;
      return;
    end
    if (in_reset) first_cycle();
    in_reset = 1'b0;

    lockstep();
    apb();
    descriptors();
    for (int lane = 0; lane < 2; lane++) begin
      llr_lane(lane);
      enc_out_lane(lane);
      owed(lane);
      behind(lane);
      flags_full(lane);
    end
    pairs();
  endfunction

  // Reset

  protected function void reset_start();
    bit llr_open = framing[0].slot > 0 || framing[1].slot > 0 || framing[0].lengths.size() > 0 ||
        framing[1].lengths.size() > 0 || framing[0].waiting.size() > 0 ||
        framing[1].waiting.size() > 0;
    if ((dec_in_flight || llr_open) && enc_in_flight > 0) hit("reset_in_flight");
    foreach (framing[lane]) begin
      framing[lane].lengths.delete();
      framing[lane].waiting.delete();
      framing[lane].slot = 0;
      framing[lane].dropping = 1'b0;
      framing[lane].out_of_range = 1'b0;
      framing[lane].accepted = 0;
      framing[lane].done = 0;
      stall_length[lane] = 0;
      reach_watch[lane] = 0;
      owed_before[lane] = 0;
      behind_before[lane] = 1'b0;
      full_before[lane] = 1'b0;
    end
    frames_left = 0;
    dec_in_flight = 1'b0;
    enc_in_flight = 0;
    difference_seen = 1'b0;
    after_first = 1'b0;
    first_groups = '0;
  endfunction

  // An offer counts, because a tready may wait for a descriptor
  protected function void first_cycle();
    if (lane_bus[0].psel === 1'b1) hit("reset_first_apb");
    if (lane_bus[0].dec_desc_tvalid === 1'b1) hit("reset_first_dec_desc");
    if (lane_bus[0].llr_tvalid === 1'b1) hit("reset_first_llr0");
    if (lane_bus[1].llr_tvalid === 1'b1) hit("reset_first_llr1");
    if (lane_bus[0].enc_desc_tvalid === 1'b1) hit("reset_first_enc_desc");
    if (lane_bus[0].enc_in_tvalid === 1'b1) hit("reset_first_enc_in");
  endfunction

  // Lockstep

  function control_t lane_control(int lane);
    control_t value = '0;
    if (lane == 0) begin
      value.dec_desc_tready = tb_bond_top.dut.u_lane0.dec_desc_tready;
      value.llr_tready = tb_bond_top.dut.u_lane0.llr_tready;
      value.dec_out_tvalid = tb_bond_top.dut.u_lane0.dec_out_tvalid;
      value.dec_out_tlast = tb_bond_top.dut.u_lane0.dec_out_tlast;
      value.soft_out_tvalid = tb_bond_top.dut.u_lane0.soft_out_tvalid;
      value.soft_out_tlast = tb_bond_top.dut.u_lane0.soft_out_tlast;
      value.enc_desc_tready = tb_bond_top.dut.u_lane0.enc_desc_tready;
      value.enc_in_tready = tb_bond_top.dut.u_lane0.enc_in_tready;
      value.enc_out_tvalid = tb_bond_top.dut.u_lane0.enc_out_tvalid;
      value.enc_out_tlast = tb_bond_top.dut.u_lane0.enc_out_tlast;
      value.pready = tb_bond_top.dut.u_lane0.pready;
    end else begin
      value.dec_desc_tready = tb_bond_top.dut.u_lane1.dec_desc_tready;
      value.llr_tready = tb_bond_top.dut.u_lane1.llr_tready;
      value.dec_out_tvalid = tb_bond_top.dut.u_lane1.dec_out_tvalid;
      value.dec_out_tlast = tb_bond_top.dut.u_lane1.dec_out_tlast;
      value.soft_out_tvalid = tb_bond_top.dut.u_lane1.soft_out_tvalid;
      value.soft_out_tlast = tb_bond_top.dut.u_lane1.soft_out_tlast;
      value.enc_desc_tready = tb_bond_top.dut.u_lane1.enc_desc_tready;
      value.enc_in_tready = tb_bond_top.dut.u_lane1.enc_in_tready;
      value.enc_out_tvalid = tb_bond_top.dut.u_lane1.enc_out_tvalid;
      value.enc_out_tlast = tb_bond_top.dut.u_lane1.enc_out_tlast;
      value.pready = tb_bond_top.dut.u_lane1.pready;
    end
    return value;
  endfunction

  // Groups whose signals differ between the instances in this cycle
  function logic [GROUPS-1:0] differing_groups();
    control_t a = lane_control(0);
    control_t b = lane_control(1);
    control_t differ = a ^ b;
    logic [GROUPS-1:0] groups;
    groups[0] = differ.dec_desc_tready;
    groups[1] = differ.llr_tready;
    groups[2] = differ.dec_out_tvalid || differ.dec_out_tlast;
    groups[3] = differ.soft_out_tvalid || differ.soft_out_tlast;
    groups[4] = differ.enc_desc_tready;
    groups[5] = differ.enc_in_tready;
    groups[6] = differ.enc_out_tvalid || differ.enc_out_tlast;
    groups[7] = differ.pready;
    return groups;
  endfunction

  protected function void lockstep();
    logic [GROUPS-1:0] groups;
    if (after_first) begin
      irq_after_first = lane_bus[0].irq;
      after_first = 1'b0;
    end
    if (difference_seen) return;
    groups = differing_groups();
    if (groups == '0) return;
    difference_seen = 1'b1;
    first_difference = bond.cycle;
    first_groups = groups;
    irq_in_first = lane_bus[0].irq;
    after_first = 1'b1;
    for (int g = 0; g < GROUPS; g++)
    if (groups == GROUPS'(1) << g) hit({"lockstep_differ_", tb_bond_regs_model::group_name(g)});
    if (!fault_allowed)
      env.shared.error($sformatf(
                       "lockstep: the instances' compared outputs differ (groups 0x%02h) with no fault made",
                       groups
                       ));
  endfunction

  // Registers

  protected function void apb();
    logic [13:0] address;
    logic [31:0] data;
    if (lane_bus[0].psel !== 1'b1 || lane_bus[0].penable !== 1'b1 || lane_bus[0].pready !== 1'b1)
      return;
    address = {bond.window, lane_bus[0].paddr};
    data = lane_bus[0].prdata;
    if (lane_bus[0].pwrite === 1'b1) begin
      if (address[11:2] == 10'h01B) begin
        if (address[13:12] == 2'd0 && lane_bus[0].pslverr === 1'b1)
          hit("window_broadcast_inject_refused");
        if (address[13:12] == 2'd1 && lane_bus[0].pslverr !== 1'b1) hit("window_lane0_inject");
        if (address[13:12] == 2'd2 && lane_bus[0].pslverr !== 1'b1) hit("window_lane1_inject");
      end else if (address[13:12] inside {2'd1, 2'd2} && address[11:2] != 10'h004 &&
                   lane_bus[0].pslverr === 1'b1) begin
        hit("window_lane_write_refused");
      end
    end
    if (address[13:12] == 2'd3 && address[11:2] > 10'h007 && lane_bus[0].pslverr === 1'b1)
      hit("shell_unmapped");
    if (lane_bus[0].pwrite !== 1'b0 || lane_bus[0].pslverr === 1'b1) return;

    // Interrupts of one lane alone, and a broadcast STATUS that only one lane's bits explain
    if (address == 14'h3000) begin
      if (data[2:1] == 2'b01) hit("shell_status_lane0_irq_alone");
      if (data[2:1] == 2'b10) hit("shell_status_lane1_irq_alone");
    end
    if (address[13:12] == 2'd0 && address[11:2] inside {10'h003, 10'h004} &&
        tb_bond_top.dut.u_lane0.prdata != tb_bond_top.dut.u_lane1.prdata)
      hit("window_broadcast_status_or");
  endfunction

  // Streams

  protected function void descriptors();
    int length;
    if (lane_bus[0].dec_desc_tvalid === 1'b1 && lane_bus[0].dec_desc_tready === 1'b1) begin
      length = int'(lane_bus[0].dec_desc_tdata[44:32]);
      foreach (framing[lane]) begin
        framing[lane].lengths.push_back(length);
        classify(lane);
      end
      dec_in_flight = 1'b1;
    end
    if (lane_bus[0].enc_desc_tvalid === 1'b1 && lane_bus[0].enc_desc_tready === 1'b1)
      enc_in_flight++;
    if (lane_bus[0].enc_out_tvalid === 1'b1 && lane_bus[0].enc_out_tready === 1'b1 &&
        lane_bus[0].enc_out_tlast === 1'b1 && enc_in_flight > 0)
      enc_in_flight--;
  endfunction

  protected function void pairs();
    logic [95:0] user;
    if (bond.dec_out_tvalid !== 1'b1 || lane_bus[0].dec_out_tready !== 1'b1 ||
        bond.dec_out_tlast !== 1'b1)
      return;
    frames_left++;
    user = bond.dec_out_tuser;
    if (user[16] === 1'b1 && user[48+16] === 1'b0) hit("uncorrectable_lane0_alone");
    if (user[16] === 1'b0 && user[48+16] === 1'b1) hit("uncorrectable_lane1_alone");
    if (framing[0].lengths.size() == 0 && framing[1].lengths.size() == 0 && framing[0].slot == 0 &&
        framing[1].slot == 0)
      dec_in_flight = 1'b0;
  endfunction

  // One lane's slots against the framer's cases, the skew between the lanes and a full deskew
  // FIFO. Slots that come before their descriptor wait until its N is known.
  protected function void llr_lane(int lane);
    longint signed ahead;
    if (lane_bus[lane].llr_tvalid === 1'b1 && lane_bus[lane].llr_tready !== 1'b1)
      hit($sformatf("deskew_full_lane%0d", lane));
    if (lane_bus[lane].llr_tvalid !== 1'b1 || lane_bus[lane].llr_tready !== 1'b1) return;
    framing[lane].accepted++;
    ahead = longint'(framing[lane].accepted) - longint'(framing[1-lane].accepted);
    if (ahead >= longint'(SKEW)) hit($sformatf("skew_lane%0d_ahead", lane));
    framing[lane].waiting.push_back(lane_bus[lane].llr_tlast === 1'b1);
    classify(lane);
  endfunction

  protected function void classify(int lane);
    while (framing[lane].waiting.size() > 0 &&
           (framing[lane].dropping || framing[lane].lengths.size() > 0))
    framing_slot(lane, framing[lane].waiting.pop_front());
  endfunction

  protected function void framing_slot(int lane, bit last);
    int length;
    if (framing[lane].dropping) begin
      if (!last) return;
      framing[lane].dropping = 1'b0;
      if (framing[lane].out_of_range) begin
        framing[lane].out_of_range = 1'b0;
        hit($sformatf("framing_lane%0d_out_of_range", lane));
        next_frame(lane);
      end
      return;
    end
    length = framing[lane].lengths[0];
    if (length < MIN_LENGTH || length > MAX_LENGTH) begin
      if (last) begin
        hit($sformatf("framing_lane%0d_out_of_range", lane));
        next_frame(lane);
      end else begin
        framing[lane].out_of_range = 1'b1;
        framing[lane].dropping = 1'b1;
      end
      return;
    end
    if (last && framing[lane].slot < length - 1) begin
      hit($sformatf("framing_lane%0d_early", lane));
      next_frame(lane);
    end else if (framing[lane].slot == length - 1) begin
      if (last) hit($sformatf("framing_lane%0d_exact", lane));
      else begin
        hit($sformatf("framing_lane%0d_missing", lane));
        framing[lane].dropping = 1'b1;
      end
      next_frame(lane);
    end else begin
      framing[lane].slot++;
    end
  endfunction

  protected function void next_frame(int lane);
    void'(framing[lane].lengths.pop_front());
    framing[lane].slot = 0;
    framing[lane].done++;
  endfunction

  // The status merge owing a lane a pair, counted once each time the count leaves zero
  protected function void owed(int lane);
    int count = int'(bond.owed_pairs[lane]);
    if (count > 0 && owed_before[lane] == 0) hit($sformatf("status_owed_lane%0d", lane));
    owed_before[lane] = count;
  endfunction

  // Two frames, error frames necessarily, left on dec_out before the lane had sent all of the
  // first one's packet
  protected function void behind(int lane);
    bit now = frames_left >= framing[lane].done + 2;
    if (now && !behind_before[lane]) hit($sformatf("error_frames_ahead_lane%0d", lane));
    behind_before[lane] = now;
  endfunction

  // A lane's flag FIFO holding FLAG_FIFO_DEPTH pairs, counted once each time it fills
  protected function void flags_full(int lane);
    bit now = int'(bond.flag_pairs[lane]) == FLAG_FIFO_DEPTH;
    if (now && !full_before[lane]) hit($sformatf("flag_fifo_full_lane%0d", lane));
    full_before[lane] = now;
  endfunction

  // One coded lane holding its tready low while it has a slot: for 64 cycles while the other
  // lane's tvalid stays high, or for 65 or more with the other lane's tvalid falling during the
  // stall or within REACH_CYCLES after it
  protected function void enc_out_lane(int lane);
    bit held = lane_bus[lane].enc_out_tvalid === 1'b1 && lane_bus[lane].enc_out_tready !== 1'b1;
    bit other_valid = lane_bus[1-lane].enc_out_tvalid === 1'b1;
    if (held) begin
      if (stall_length[lane] == 0) stall_other_valid[lane] = 1'b1;
      stall_length[lane]++;
      if (!other_valid) stall_other_valid[lane] = 1'b0;
      if (stall_length[lane] == STALL_ALONE && stall_other_valid[lane])
        hit($sformatf("enc_out%0d_stall_alone", lane));
      if (stall_length[lane] == STALL_REACHING) reach_watch[lane] = REACH_CYCLES;
    end else begin
      stall_length[lane] = 0;
      if (reach_watch[lane] > 0) reach_watch[lane]--;
    end
    if (reach_watch[lane] > 0 && !other_valid) begin
      hit($sformatf("enc_out%0d_stall_reaches_other", lane));
      reach_watch[lane] = 0;
    end
  endfunction
endclass
