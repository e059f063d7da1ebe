// Assertions bound to hv_window_mem
module hv_window_mem_checker
  import hv_pkg::*;
  import hv_stage_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic advance,

    // Bank claims of the read and write taps
    input logic [ROWS-1:0] read_bank_row[RESIDUES][PARTS],
    input logic read_bank_slot[RESIDUES][PARTS],
    input logic [ROWS-1:0] write_bank_row[RESIDUES][PARTS],
    input logic write_bank_slot[RESIDUES][PARTS],

    // Bank ports
    input logic read_enable_q[RESIDUES][PARTS],
    input word_t read_word_q[RESIDUES][PARTS],
    input logic write_enable_q[RESIDUES][PARTS],
    input word_t write_word_q[RESIDUES][PARTS],

    // Injected flips of the next write
    input logic [ECC_WINDOW_BANKS-1:0] bank_flip
);

  default clocking @(posedge clk);
  endclocking

  // The reset is sampled like everything else, so the edge that ends it is not checked
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  // Advance in which each bank word's last write is due. Every read schedules one write of the
  // same word WRITEBACK_DELAY advances later: a tap its write-back, the exit the entry write.
  int unsigned now;
  int unsigned write_due[RESIDUES][PARTS][WINDOW_WORDS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now <= 1;
      for (int residue = 0; residue < RESIDUES; residue++) begin
        for (int part = 0; part < PARTS; part++) begin
          for (int word = 0; word < WINDOW_WORDS; word++) begin
            write_due[residue][part][word] <= 0;
          end
        end
      end
    end else if (advance) begin
      now <= now + 1;
      for (int residue = 0; residue < RESIDUES; residue++) begin
        for (int part = 0; part < PARTS; part++) begin
          if (read_enable_q[residue][part]) begin
            write_due[residue][part][read_word_q[residue][part]] <= now + WRITEBACK_DELAY;
          end
        end
      end
    end
  end

  // Violations per bank
  logic [RESIDUES-1:0][PARTS-1:0] read_conflict;
  logic [RESIDUES-1:0][PARTS-1:0] write_conflict;
  logic [RESIDUES-1:0][PARTS-1:0] read_before_write;
  logic [RESIDUES-1:0][PARTS-1:0] write_unscheduled;

  always_comb begin
    for (int residue = 0; residue < RESIDUES; residue++) begin
      for (int part = 0; part < PARTS; part++) begin
        read_conflict[residue][part] =
            !$onehot0({read_bank_row[residue][part], read_bank_slot[residue][part]});
        write_conflict[residue][part] =
            !$onehot0({write_bank_row[residue][part], write_bank_slot[residue][part]});
        read_before_write[residue][part] = read_enable_q[residue][part] &&
            write_due[residue][part][read_word_q[residue][part]] >= now;
        write_unscheduled[residue][part] = write_enable_q[residue][part] &&
            write_due[residue][part][write_word_q[residue][part]] != now;
      end
    end
  end

  one_read_per_bank :
  assert property (advance |-> read_conflict == '0)
  else $error("window banks with two read claims: %h", read_conflict);

  one_write_per_bank :
  assert property (advance |-> write_conflict == '0)
  else $error("window banks with two write claims: %h", write_conflict);

  read_after_write_back :
  assert property (advance |-> read_before_write == '0)
  else $error("window banks read with a write-back pending: %h", read_before_write);

  write_after_read :
  assert property (advance |-> write_unscheduled == '0)
  else
    $error(
        "window banks written without their read %0d advances before: %h",
        WRITEBACK_DELAY,
        write_unscheduled
    );

  // An injection flips bits of one bank, and only in a write
  logic [ECC_WINDOW_BANKS-1:0] flip_without_write;

  always_comb begin
    for (int residue = 0; residue < RESIDUES; residue++) begin
      for (int part = 0; part < PARTS; part++) begin
        flip_without_write[RESIDUES*part+residue] = bank_flip[RESIDUES*part+residue] &&
            !write_enable_q[residue][part];
      end
    end
  end

  one_flipped_bank :
  assert property ($onehot0(bank_flip))
  else $error("injection into several window banks: %h", bank_flip);

  flip_with_write :
  assert property (flip_without_write == '0)
  else $error("injection into window banks that do not write: %h", flip_without_write);

endmodule
