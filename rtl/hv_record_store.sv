// Check records and control fields of one stage, from the check step until the slot exits
//
// Each slot's new check record and its control fields (tag, marker and marker tag) are stored at
// the slot's window address and read back as it leaves. With ECC the record is cut into SECDED
// codewords of one macro column each, and the control fields with the slot's ECC flags form one
// codeword of a memory of their own. Both are encoded at the check step, written one advance later
// and read one advance ahead of the exit, so that the corrected words are registered by the read
// step. Without ECC one plain memory holds both and is written and read at the steps themselves.
module hv_record_store
  import hv_pkg::*;
  import hv_stage_pkg::*;
#(
    parameter bit ECC_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,
    input logic advance,

    // Check slot in step STEP_CHECK and its new record
    input logic check_occupied,
    input slot_address_t check_address,
    input slot_tag_t check_tag,
    input logic check_marker,
    input logic [TAG_W-1:0] check_marker_tag,
    input ecc_flags_t check_ecc,
    input check_record_t check_record,

    // The same slot in step STEP_CHECK + 1, where the codewords are written
    input logic code_occupied,
    input slot_address_t code_address,

    // Address of the slot entering step 0 and the slot in step STEP_READ - 1
    input slot_address_t entry_address,
    input slot_address_t exit_address,
    input logic exit_live,

    // The last stage's record data has no reader
    input logic record_has_reader,

    // What leaves with the slot in step STEP_READ
    output slot_tag_t exit_tag,
    output logic exit_marker,
    output logic [TAG_W-1:0] exit_marker_tag,
    output check_record_t exit_check,

    hv_inject_if.record inject,
    hv_record_found_if.store found
);

  // Fields of the plain memory's word
  typedef struct packed {
    slot_tag_t tag;
    logic marker;
    logic [TAG_W-1:0] marker_tag;
    check_record_t check;
  } exit_word_t;

  // The same fields but the record, with the slot's ECC flags, as one codeword
  typedef struct packed {
    ecc_flags_t ecc;
    logic [TAG_W-1:0] marker_tag;
    logic marker;
    slot_tag_t tag;
  } control_word_t;

  exit_word_t exit_word;

  assign exit_tag = exit_word.tag;
  assign exit_marker = exit_word.marker;
  assign exit_marker_tag = exit_word.marker_tag;
  assign exit_check = exit_word.check;

  if (ECC_EN) begin : g_ecc
    localparam int unsigned RecordPaddedW = RECORD_CODEWORDS * RECORD_DATA_W;
    localparam int unsigned RecordStoredW = RECORD_CODEWORDS * RECORD_COLUMN_W;
    localparam int unsigned RecordCodeW = RECORD_DATA_W + hv_prim_pkg::secded_check_bits(
        RECORD_DATA_W
    );
    localparam int unsigned ControlDataW = $bits(control_word_t);
    localparam int unsigned ControlCodeW = ControlDataW + hv_prim_pkg::secded_check_bits(
        ControlDataW
    );

    // The control fields are one codeword, and each record codeword fills one column of the record
    // macros
    if (CONTROL_CODEWORDS != 1) begin : g_control_check
      $error("hv_record_store: the control fields are one codeword, not %0d", CONTROL_CODEWORDS);
    end

    if (RecordCodeW != RECORD_COLUMN_W) begin : g_column_check
      $error(
          "hv_record_store: a record codeword of %0d data bits is not %0d bits",
          RECORD_DATA_W,
          RECORD_COLUMN_W
      );
    end

    // Encode, and flip the armed bits, into the write registers
    logic [RecordPaddedW-1:0] record_padded;
    logic [RECORD_CODEWORDS-1:0][RECORD_COLUMN_W-1:0] record_code;
    logic [RECORD_CODEWORDS-1:0][RECORD_COLUMN_W-1:0] record_write_q;
    control_word_t entry_control;
    logic [ControlCodeW-1:0] control_code;
    logic [ControlCodeW-1:0] control_write_q;
    logic record_inject_q;

    assign record_padded = RecordPaddedW'(check_record);

    for (genvar codeword = 0; codeword < RECORD_CODEWORDS; codeword++) begin : g_encode
      hv_secded_encode #(
          .DATA_W(RECORD_DATA_W)
      ) encode (
          .data(record_padded[RECORD_DATA_W*codeword+:RECORD_DATA_W]),
          .codeword(record_code[codeword])
      );
    end

    assign entry_control = '{
            ecc: check_ecc,
            marker_tag: check_marker_tag,
            marker: check_marker,
            tag: check_tag
        };

    hv_secded_encode #(
        .DATA_W(ControlDataW)
    ) encode_control (
        .data(entry_control),
        .codeword(control_code)
    );

    assign inject.record_taken = advance && inject.pending && check_tag.valid &&
        inject.memory inside {ECC_RECORD, ECC_CONTROL};

    always_ff @(posedge clk) begin
      if (advance) begin
        for (int codeword = 0; codeword < RECORD_CODEWORDS; codeword++) begin
          record_write_q[codeword] <= record_code[codeword] ^ (inject.record_taken &&
              inject.memory == ECC_RECORD && inject.bank == ECC_BANK_W'(codeword) ?
              inject.flip[RECORD_COLUMN_W-1:0] : '0);
        end
        control_write_q <= control_code ^ (inject.record_taken &&
            inject.memory == ECC_CONTROL ? inject.flip[ControlCodeW-1:0] : '0);
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        record_inject_q <= 1'b0;
      end else if (advance) begin
        record_inject_q <= inject.record_taken;
      end
    end

    assign inject.record_written = advance && record_inject_q;

    // Written one step after the check, read one step before the window's read step
    logic [RecordStoredW-1:0] record_read;
    logic [ ControlCodeW-1:0] control_read;

    hv_ram_1r1w #(
        .DEPTH(WINDOW),
        .WIDTH(RecordStoredW),
        .MACRO_COLUMN_W(RECORD_COLUMN_W)
    ) record_memory (
        .clk(clk),
        .rst_n(rst_n),
        .write_enable(advance && code_occupied),
        .write_address(code_address),
        .write_data(record_write_q),
        .read_enable(advance),
        .read_address(entry_address),
        .read_data(record_read)
    );

    hv_ram_1r1w #(
        .DEPTH(WINDOW),
        .WIDTH(ControlCodeW)
    ) control_memory (
        .clk(clk),
        .rst_n(rst_n),
        .write_enable(advance && code_occupied),
        .write_address(code_address),
        .write_data(control_write_q),
        .read_enable(advance),
        .read_address(entry_address),
        .read_data(control_read)
    );

    // Correction of the read data, registered for the read step
    logic [RECORD_CODEWORDS-1:0][RECORD_DATA_W-1:0] record_data;
    logic [RECORD_CODEWORDS-1:0] record_corrected;
    logic [RECORD_CODEWORDS-1:0] record_uncorrectable;
    control_word_t control_data;
    logic control_corrected;
    logic control_uncorrectable;

    for (genvar codeword = 0; codeword < RECORD_CODEWORDS; codeword++) begin : g_decode
      hv_secded_decode #(
          .DATA_W(RECORD_DATA_W)
      ) decode (
          .codeword(record_read[RECORD_COLUMN_W*codeword+:RECORD_COLUMN_W]),
          .data(record_data[codeword]),
          .corrected(record_corrected[codeword]),
          .uncorrectable(record_uncorrectable[codeword])
      );
    end

    hv_secded_decode #(
        .DATA_W(ControlDataW)
    ) decode_control (
        .codeword(control_read),
        .data(control_data),
        .corrected(control_corrected),
        .uncorrectable(control_uncorrectable)
    );

    logic [RecordPaddedW-1:0] record_data_flat;
    check_record_t exit_check_q;
    control_word_t exit_control_q;

    assign record_data_flat = record_data;

    if (RecordPaddedW > $bits(check_record_t)) begin : g_padding
      logic unused_padding;

      assign unused_padding = ^record_data_flat[RecordPaddedW-1:$bits(check_record_t)];
    end
    ecc_flags_t record_flags_q;
    ecc_flags_t control_flags_q;

    always_ff @(posedge clk) begin
      if (advance) begin
        exit_check_q   <= record_data_flat[$bits(check_record_t)-1:0];
        exit_control_q <= control_data;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        record_flags_q  <= '0;
        control_flags_q <= '0;
      end else if (advance) begin
        record_flags_q  <= '{uncorrectable: |record_uncorrectable, corrected: |record_corrected};
        control_flags_q <= '{uncorrectable: control_uncorrectable, corrected: control_corrected};
      end
    end

    assign exit_word = '{
            tag: exit_control_q.tag,
            marker: exit_control_q.marker,
            marker_tag: exit_control_q.marker_tag,
            check: exit_check_q
        };
    assign found.stored = exit_control_q.ecc;
    assign found.record = record_has_reader ? record_flags_q : '0;
    assign found.control = control_flags_q;

    // Counted in the report cycle, which follows the advance that read the slot now in step 1
    logic report;
    logic record_counted;
    logic control_counted;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        report <= 1'b0;
      end else begin
        report <= advance;
      end
    end

    assign found.report = report;
    assign control_counted = report && exit_live;
    assign record_counted = control_counted && record_has_reader;
    assign found.record_corrected = record_counted ? record_corrected : '0;
    assign found.record_uncorrectable = record_counted ? record_uncorrectable : '0;
    assign found.control_corrected = control_counted && control_corrected;
    assign found.control_uncorrectable = control_counted && control_uncorrectable;

    logic unused_plain;

    assign unused_plain = ^{check_occupied, check_address, exit_address};
  end else begin : g_plain
    exit_word_t entry_word;

    assign entry_word = '{
            tag: check_tag,
            marker: check_marker,
            marker_tag: check_marker_tag,
            check: check_record
        };

    hv_ram_1r1w #(
        .DEPTH(WINDOW),
        .WIDTH($bits(exit_word_t))
    ) record_memory (
        .clk(clk),
        .rst_n(rst_n),
        .write_enable(advance && check_occupied),
        .write_address(check_address),
        .write_data(entry_word),
        .read_enable(advance),
        .read_address(exit_address),
        .read_data(exit_word)
    );

    logic unused_ecc;

    assign unused_ecc = ^{
            check_ecc,
            code_occupied,
            code_address,
            entry_address,
            exit_live,
            record_has_reader,
            inject.pending,
            inject.memory,
            inject.bank,
            inject.flip
        };
    assign found.stored = '0;
    assign found.record = '0;
    assign found.control = '0;
    assign found.report = 1'b0;
    assign found.record_corrected = '0;
    assign found.record_uncorrectable = '0;
    assign found.control_corrected = 1'b0;
    assign found.control_uncorrectable = 1'b0;
    assign inject.record_taken = 1'b0;
    assign inject.record_written = 1'b0;
  end

endmodule
