// Window traffic of the slots that have no tap inside a frame, the twin of the window_skip proof
//
// Only an empty slot and a slot of a skipped frame have no tap inside the frame, because rule 2
// gives every frame slot a delay-0 tap in its parity columns. Such a slot reads only its exit
// word, and its own word is written exactly once before it leaves: WRITEBACK_DELAY advances after
// that read, from the entry line with its posterior unchanged, in an advance in which no other bank
// is written.
module hv_window_mem_formal_checker
  import hv_pkg::*;
  import hv_stage_pkg::*;
#(
    localparam int unsigned ENTRY_STEPS = STEP_WRITE - 2
) (
    input logic clk,
    input logic rst_n,
    input logic advance,

    // Entering slot and its taps, step 0
    input slot_address_t entry_address,
    input posterior_slot_t entry_posterior,
    input logic read_slot_valid,
    input logic [ROWS-1:0][MAX_COLUMNS-1:0] read_in_frame,
    input logic [ROWS-1:0] read_bank_row[RESIDUES][PARTS],

    // Write claims of step STEP_WRITE_TAPS, the entry line and the bank write ports
    input logic [ROWS-1:0] write_bank_row[RESIDUES][PARTS],
    input logic write_bank_slot[RESIDUES][PARTS],
    input posterior_slot_t entry_line,
    input logic write_enable_q[RESIDUES][PARTS],
    input word_t write_word_q[RESIDUES][PARTS]
);

  // Ages of a slot in the advances after the one that took its read claims: its write claims are
  // taken at CLAIM_AGE, the entry line holds it at SELECT_AGE, its word is written at WRITE_AGE,
  // and the next slot at its address is written at WINDOW + WRITE_AGE
  localparam int unsigned CLAIM_AGE = STEP_WRITE_TAPS;
  localparam int unsigned SELECT_AGE = ENTRY_STEPS;
  localparam int unsigned WRITE_AGE = STEP_WRITE - 1;
  localparam int unsigned LAST_AGE = WINDOW + WRITE_AGE - 1;

  default clocking @(posedge clk);
  endclocking

  // The reset is sampled like everything else, so the edge that ends it is not checked
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  // Slots without a tap, by age up to their write
  logic quiet;
  logic quiet_q[1:WRITE_AGE];
  slot_address_t address_q[1:WRITE_AGE];
  posterior_slot_t posterior_q[1:SELECT_AGE];

  assign quiet = read_slot_valid && read_in_frame == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quiet_q <= '{default: '0};
    end else if (advance) begin
      quiet_q[1] <= quiet;
      address_q[1] <= entry_address;
      posterior_q[1] <= entry_posterior;
      for (int age = 2; age <= WRITE_AGE; age++) begin
        quiet_q[age]   <= quiet_q[age-1];
        address_q[age] <= address_q[age-1];
      end
      for (int age = 2; age <= SELECT_AGE; age++) begin
        posterior_q[age] <= posterior_q[age-1];
      end
    end
  end

  // Last two slots at each address: whether they were quiet, and the advance of the last one's
  // read claims
  int unsigned now;
  logic last_quiet[WINDOW];
  logic previous_quiet[WINDOW];
  int unsigned last_start[WINDOW];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now <= 1;
      for (int address = 0; address < WINDOW; address++) begin
        last_quiet[address] <= 1'b0;
        previous_quiet[address] <= 1'b0;
        last_start[address] <= 0;
      end
    end else if (advance) begin
      now <= now + 1;
      if (read_slot_valid) begin
        last_quiet[entry_address] <= quiet;
        previous_quiet[entry_address] <= last_quiet[entry_address];
        last_start[entry_address] <= now;
      end
    end
  end

  // Claims and writes by bank
  logic [RESIDUES-1:0][PARTS-1:0] tap_read;
  logic [RESIDUES-1:0][PARTS-1:0] wrong_claim;
  logic [RESIDUES-1:0][PARTS-1:0] wrong_write;
  logic [RESIDUES-1:0][PARTS-1:0] extra_write;

  always_comb begin
    for (int residue = 0; residue < RESIDUES; residue++) begin
      for (int part = 0; part < PARTS; part++) begin
        int unsigned address;
        int unsigned age;
        logic own;
        tap_read[residue][part] = quiet && read_bank_row[residue][part] != '0;

        own = quiet_q[CLAIM_AGE] && address_q[CLAIM_AGE][RESIDUE_W-1:0] == RESIDUE_W'(residue);
        wrong_claim[residue][part] = quiet_q[CLAIM_AGE] &&
            (write_bank_row[residue][part] != '0 || write_bank_slot[residue][part] != own);

        own = quiet_q[WRITE_AGE] && address_q[WRITE_AGE][RESIDUE_W-1:0] == RESIDUE_W'(residue);
        wrong_write[residue][part] = quiet_q[WRITE_AGE] && (write_enable_q[residue][part] != own ||
            (own && write_word_q[residue][part] != address_q[WRITE_AGE][WINDOW_ADDR_W-1:RESIDUE_W]));

        // A write to the word of a quiet slot that is not its own write
        address = RESIDUES * int'(write_word_q[residue][part]) + residue;
        age = now - last_start[address];
        extra_write[residue][part] = 1'b0;
        if (write_enable_q[residue][part] && address < WINDOW) begin
          if (read_slot_valid && int'(entry_address) == address) begin
            extra_write[residue][part] = quiet || last_quiet[address];
          end else begin
            extra_write[residue][part] = last_quiet[address] && age != WRITE_AGE ||
                previous_quiet[address] && age + WINDOW <= LAST_AGE;
          end
        end
      end
    end
  end

  quiet_reads_exit_only :
  assert property (advance |-> tap_read == '0)
  else
    $error("slot %0d without a tap inside its frame makes tap reads: %h", entry_address, tap_read);

  quiet_claims_own_bank :
  assert property (advance |-> wrong_claim == '0)
  else
    $error(
        "slot %0d without a tap inside its frame claims other writes: %h",
        address_q[CLAIM_AGE],
        wrong_claim
    );

  quiet_entry_unchanged :
  assert property (advance && quiet_q[SELECT_AGE] |-> entry_line == posterior_q[SELECT_AGE])
  else
    $error(
        "slot %0d without a tap inside its frame left the entry line changed", address_q[SELECT_AGE]
    );

  quiet_written_alone :
  assert property (advance |-> wrong_write == '0)
  else
    $error(
        "slot %0d without a tap inside its frame: window writes %h besides its own",
        address_q[WRITE_AGE],
        wrong_write
    );

  quiet_written_once :
  assert property (advance |-> extra_write == '0)
  else
    $error("window word of a slot without a tap inside its frame written again: %h", extra_write);

endmodule
