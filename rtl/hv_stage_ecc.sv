// ECC injection and events of one stage
//
// An injection is latched on the arm pulse and offered to the window and to the record store until
// the memory that took it has written the flipped word, so the flip mask stays put, and the applied
// pulse then follows. The counted reads of an advance become one event, registered three cycles
// after the advance, and each leaving slot takes its stored flags with what its exit reads found.
module hv_stage_ecc
  import hv_pkg::*;
  import hv_stage_pkg::*;
#(
    parameter bit ECC_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,
    input logic advance,

    // Injection from the register file, and the memories that take it
    input logic inject_arm,
    input ecc_inject_t inject,
    output logic inject_applied,
    hv_inject_if.latch memories,

    // Window reads: the exit slot's flags in step STEP_READ, and the counted reads two cycles after
    // an advance with the first uncorrectable bank word
    input ecc_flags_t window_exit_flags,
    input logic window_corrected,
    input logic window_uncorrectable,
    input logic [ECC_BANK_W-1:0] window_bank,
    input word_t window_word,

    hv_record_found_if.events record_found,

    // Slots in step STEP_READ and STEP_READ - 1
    input logic exit_live,
    input slot_address_t report_address,

    output ecc_flags_t out_ecc,
    output ecc_event_t ecc_event
);

  localparam int unsigned FLIP_W = 2 ** ECC_BIT_W;

  if (ECC_EN) begin : g_ecc
    logic inject_armed;
    logic inject_claimed;
    ecc_inject_t inject_q;

    // Latched on the arm pulse until the write that took it is done, so the flip mask stays put
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        inject_armed <= 1'b0;
        inject_claimed <= 1'b0;
        inject_applied <= 1'b0;
        inject_q <= '0;
      end else begin
        inject_applied <= memories.window_written || memories.record_written;
        if (memories.window_taken || memories.record_taken) begin
          inject_claimed <= 1'b1;
        end
        if (inject_applied) begin
          inject_armed   <= 1'b0;
          inject_claimed <= 1'b0;
        end
        if (inject_arm && (!inject_armed || inject_applied)) begin
          inject_armed <= 1'b1;
          inject_q <= inject;
        end
      end
    end

    assign memories.pending = inject_armed && !inject_claimed;
    assign memories.memory = inject_q.memory;
    assign memories.bank = inject_q.bank;

    // The chain has already picked the stage
    logic unused_stage;

    assign unused_stage = ^inject_q.stage;

    always_comb begin
      for (int position = 0; position < FLIP_W; position++) begin
        memories.flip[position] = inject_q.first_bit == ECC_BIT_W'(position) ||
            (inject_q.double_flip && inject_q.second_bit == ECC_BIT_W'(position));
      end
    end

    // Record and control reads of the report cycle, one cycle behind the window's
    logic record_corrected_q;
    logic [RECORD_CODEWORDS-1:0] record_uncorrectable_q;
    logic control_corrected_q;
    logic control_uncorrectable_q;
    slot_address_t report_address_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        record_corrected_q <= 1'b0;
        record_uncorrectable_q <= '0;
        control_corrected_q <= 1'b0;
        control_uncorrectable_q <= 1'b0;
        report_address_q <= '0;
      end else begin
        record_corrected_q <= |record_found.record_corrected;
        record_uncorrectable_q <= record_found.record_uncorrectable;
        control_corrected_q <= record_found.control_corrected;
        control_uncorrectable_q <= record_found.control_uncorrectable;
        report_address_q <= record_found.report ? report_address : '0;
      end
    end

    // One event per advance, placed at the control word, else the lowest record codeword, else
    // the lowest window bank
    ecc_event_t event_next;

    always_comb begin
      event_next = '0;
      event_next.corrected = window_corrected || record_corrected_q || control_corrected_q;
      event_next.uncorrectable = window_uncorrectable || |record_uncorrectable_q ||
          control_uncorrectable_q;
      event_next.fatal = control_uncorrectable_q;
      if (control_uncorrectable_q) begin
        event_next.memory  = ECC_CONTROL;
        event_next.address = ECC_ADDRESS_W'(report_address_q);
      end else if (|record_uncorrectable_q) begin
        event_next.memory = ECC_RECORD;
        for (int codeword = RECORD_CODEWORDS - 1; codeword >= 0; codeword--) begin
          if (record_uncorrectable_q[codeword]) begin
            event_next.bank = ECC_BANK_W'(codeword);
          end
        end
        event_next.address = ECC_ADDRESS_W'(report_address_q);
      end else if (window_uncorrectable) begin
        event_next.memory  = ECC_WINDOW;
        event_next.bank    = window_bank;
        event_next.address = ECC_ADDRESS_W'(window_word);
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        ecc_event <= '0;
      end else begin
        ecc_event <= event_next;
      end
    end

    // The slot leaves with its stored flags and what its exit reads found
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        out_ecc <= '0;
      end else if (advance) begin
        out_ecc <= exit_live ? record_found.stored | record_found.control | record_found.record |
            window_exit_flags : '0;
      end
    end
  end else begin : g_plain
    logic unused_ecc;

    assign unused_ecc = ^{
            clk,
            rst_n,
            advance,
            inject_arm,
            inject,
            memories.window_taken,
            memories.window_written,
            memories.record_taken,
            memories.record_written,
            window_exit_flags,
            window_corrected,
            window_uncorrectable,
            window_bank,
            window_word,
            record_found.stored,
            record_found.record,
            record_found.control,
            record_found.report,
            record_found.record_corrected,
            record_found.record_uncorrectable,
            record_found.control_corrected,
            record_found.control_uncorrectable,
            exit_live,
            report_address
        };
    assign memories.pending = 1'b0;
    assign memories.memory = ECC_WINDOW;
    assign memories.bank = '0;
    assign memories.flip = '0;
    assign out_ecc = '0;
    assign inject_applied = 1'b0;
    assign ecc_event = '0;
  end

endmodule
