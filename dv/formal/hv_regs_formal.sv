// Formal harness of hv_regs: bank locks, active bank, commit ownership and the rule report
module hv_regs_formal
  import hv_pkg::*;
#(
    localparam int unsigned BANK_W = $clog2(BANKS),
    localparam int unsigned TABLE_ADDR_W = BANK_W + PROFILE_W + $clog2(PROFILE_WORDS),
    localparam int unsigned RULE_W = 3
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [  APB_ADDR_W-1:0] paddr,
    input logic                    psel,
    input logic                    penable,
    input logic                    pwrite,
    input logic [  APB_DATA_W-1:0] pwdata,
    input logic [APB_DATA_W/8-1:0] pstrb,
    input logic [             2:0] pprot,
    input logic [       BANKS-1:0] dec_in_use,
    input logic [       BANKS-1:0] enc_in_use
);

  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  hv_table_if dec_table ();
  hv_table_if enc_table ();
  hv_bank_if dec_bank ();
  hv_bank_if enc_bank ();
  hv_event_if dec_events ();
  hv_event_if corrected_events ();
  hv_event_if enc_events ();
  hv_ecc_if ecc ();

  // Lookups and events do not reach the properties and stay idle
  assign dec_table.request = 1'b0;
  assign dec_table.bank = '0;
  assign dec_table.profile = '0;
  assign enc_table.request = 1'b0;
  assign enc_table.bank = '0;
  assign enc_table.profile = '0;
  assign dec_events.events = '0;
  assign dec_events.corrected_ones = '0;
  assign dec_events.corrected_zeros = '0;
  assign corrected_events.events = '0;
  assign corrected_events.corrected_ones = '0;
  assign corrected_events.corrected_zeros = '0;
  assign enc_events.events = '0;
  assign enc_events.corrected_ones = '0;
  assign enc_events.corrected_zeros = '0;
  assign ecc.events = '0;
  assign ecc.inject_applied = 1'b0;

  assign dec_bank.in_use = dec_in_use;
  assign enc_bank.in_use = enc_in_use;

  hv_regs dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .paddr           (paddr),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .pwdata          (pwdata),
      .pstrb           (pstrb),
      .pprot           (pprot),
      .prdata          (prdata),
      .pready          (pready),
      .pslverr         (pslverr),
      .irq             (irq),
      .dec_table       (dec_table),
      .enc_table       (enc_table),
      .dec_bank        (dec_bank),
      .enc_bank        (enc_bank),
      .dec_events      (dec_events),
      .corrected_events(corrected_events),
      .enc_events      (enc_events),
      .ecc             (ecc)
  );

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // Stamps are taken from the active bank, so a bank comes into use only in the cycle after it was
  // active. Reset clears the stamps.
  logic [BANK_W-1:0] active;
  logic [ BANKS-1:0] in_use;
  logic [BANK_W-1:0] active_q;
  logic [ BANKS-1:0] in_use_q;
  logic              running_q = 1'b0;

  assign active = dec_bank.active;
  assign in_use = dec_in_use | enc_in_use;

  always_ff @(posedge clk) begin
    running_q <= started_q && rst_n;
    active_q  <= active;
    in_use_q  <= in_use;
  end

  always_comb begin
    if (!running_q) assume (in_use == '0);
    for (int b = 0; b < BANKS; b++) begin
      if (running_q && in_use[b] && !in_use_q[b]) assume (active_q == BANK_W'(b));
    end
  end

  // Commit engine state
  logic              pending;
  logic              walking;
  logic              commit_done;
  logic              commit_success;
  logic [BANK_W-1:0] commit_bank;
  logic              table_write;
  logic [BANK_W-1:0] table_write_bank;
  logic              store_write;
  logic [BANK_W-1:0] store_bank;
  logic [RULE_W-1:0] commit_rule;
  logic              status_error;
  logic [RULE_W-1:0] status_rule;

  assign pending = dut.commit_pending;
  assign walking = dut.u_commit.walking;
  assign commit_done = dut.commit_done;
  assign commit_success = dut.commit_success;
  assign commit_bank = dut.u_commit.bank_q;
  assign table_write = dut.ram_write_enable;
  assign table_write_bank = dut.ram_write_address[TABLE_ADDR_W-1];
  assign store_write = dut.store_write;
  assign store_bank = dut.store_bank;
  assign commit_rule = dut.commit_error_rule;
  assign status_error = dut.commit_error_q;
  assign status_rule = dut.error_rule_q;

  // A bank is locked while active, while its commit is pending, and while a stamp names it
  logic [BANKS-1:0] locked;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      locked[b] = active == BANK_W'(b) || pending && commit_bank == BANK_W'(b) || in_use[b];
    end
  end

  // Commit history: in use in every cycle since the request
  logic held_q;
  logic success_q;

  always_ff @(posedge clk) begin
    if (!rst_n || !pending) held_q <= 1'b1;
    else if (!in_use[commit_bank]) held_q <= 1'b0;
  end

  always_ff @(posedge clk) success_q <= rst_n && commit_done && commit_success;

  // Commit progress, step by step: the walk starts in the cycle after the bank is free, a read is
  // issued at least every other cycle, and the walk ends with the last read
  logic waiting;
  logic walk_reading;
  logic draining;
  logic issued;
  logic free_wait_q;
  logic walk_stall_q;

  assign waiting = pending && !walking;
  assign walk_reading = dut.u_commit.read_enable;
  assign draining = walking && !walk_reading;
  assign issued = dut.u_commit.issued;

  always_ff @(posedge clk) begin
    free_wait_q  <= started_q && rst_n && waiting && !in_use[commit_bank];
    walk_stall_q <= started_q && rst_n && walk_reading && !issued && !commit_done;
  end

  // Properties
  always_comb begin
    if (rst_n) begin
      table_write_unlocked : assert (!table_write || !locked[table_write_bank]);
      store_write_unlocked : assert (!store_write || store_bank != active && !in_use[store_bank]);
      commit_bank_inactive : assert (!pending || commit_bank != active);
      walk_bank_free : assert (!walking || !in_use[commit_bank]);
      held_in_use_blocks_commit : assert (!(commit_done && held_q));
      free_bank_starts_walk : assert (!free_wait_q || walk_reading);
      walk_stalls_one_cycle : assert (!walk_stall_q || !walk_reading || issued || commit_done);
      drain_completes : assert (!draining || commit_done);
      refusal_names_rule : assert (!commit_done || commit_success || commit_rule != '0);
      status_rule_with_error : assert (status_error == (status_rule != '0));
    end
    if (running_q) begin
      active_changes_on_success : assert (active == active_q || success_q);
      success_switches_active : assert (!success_q || active != active_q);
    end
  end

endmodule
