// Framer of one LLR lane, which delivers exactly N slots per pair with tlast on the last.
// Lane slots pass until the lane's tlast or slot N - 1 and zero slots pad an early packet, while
// after a missing tlast, or after the single zero slot of an N out of range, the lane is dropped
// through its next tlast. A pair starts with its first slot, without a bubble, once its N heads the
// length FIFO and the flag FIFO, which only this framer pushes, has room for the pair's flags. A
// wait at the last slot instead would stop the instances inside a frame, and the frames ahead,
// whose tlasts free the FIFO, could then never leave.
module hv_bond_framer
  import hv_pkg::*;
  import hv_bond_pkg::*;
#(
    parameter int unsigned SLOT_W = LLR_SLOT_W
) (
    input logic clk,
    input logic rst_n,

    // Head of the deskew FIFO
    input  logic              slot_valid,
    input  logic [SLOT_W-1:0] slot_data,
    input  logic              slot_last,
    output logic              slot_pop,

    // Head of the length FIFO
    input  logic                   length_valid,
    input  logic [FRAME_LEN_W-1:0] length,
    input  logic                   length_in_range,
    output logic                   length_pop,

    hv_stream_if.source  framed,
    hv_bond_flag_if.lane flags
);

  typedef enum logic [1:0] {
    PHASE_START,
    PHASE_PASS,
    PHASE_PAD,
    PHASE_DROP
  } phase_e;

  phase_e phase_q;
  phase_e phase_next;
  logic [FRAME_LEN_W-1:0] remaining_q;
  logic [FRAME_LEN_W-1:0] remaining_next;

  // Output register
  logic out_valid_q;
  logic out_last_q;
  logic [SLOT_W-1:0] out_data_q;
  logic out_ready;

  assign out_ready = !out_valid_q || framed.tready;

  // Step decision
  logic final_slot;
  logic emit;
  logic emit_zero;
  logic emit_last;
  lane_flags_t pair_flags;

  assign final_slot = remaining_q == FRAME_LEN_W'(1);

  always_comb begin
    phase_next = phase_q;
    remaining_next = remaining_q;
    emit = 1'b0;
    emit_zero = 1'b0;
    emit_last = 1'b0;
    slot_pop = 1'b0;
    length_pop = 1'b0;
    pair_flags = '0;

    case (phase_q)
      PHASE_START: begin
        if (length_valid && !length_in_range) begin
          if (out_ready && flags.room) begin
            emit = 1'b1;
            emit_zero = 1'b1;
            emit_last = 1'b1;
            length_pop = 1'b1;
            phase_next = PHASE_DROP;
          end
        end else if (length_valid && slot_valid && out_ready && flags.room) begin
          emit = 1'b1;
          slot_pop = 1'b1;
          length_pop = 1'b1;
          remaining_next = length - 1'b1;
          phase_next = slot_last ? PHASE_PAD : PHASE_PASS;
        end
      end

      PHASE_PASS: begin
        if (slot_valid && out_ready) begin
          emit = 1'b1;
          emit_last = final_slot;
          slot_pop = 1'b1;
          remaining_next = remaining_q - 1'b1;
          if (final_slot) begin
            pair_flags.missing = !slot_last;
            phase_next = slot_last ? PHASE_START : PHASE_DROP;
          end else if (slot_last) begin
            phase_next = PHASE_PAD;
          end
        end
      end

      PHASE_PAD: begin
        if (out_ready) begin
          emit = 1'b1;
          emit_zero = 1'b1;
          emit_last = final_slot;
          remaining_next = remaining_q - 1'b1;
          if (final_slot) begin
            pair_flags.early = 1'b1;
            phase_next = PHASE_START;
          end
        end
      end

      PHASE_DROP: begin
        if (slot_valid) begin
          slot_pop = 1'b1;
          if (slot_last) begin
            phase_next = PHASE_START;
          end
        end
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_q <= PHASE_START;
      remaining_q <= '0;
    end else begin
      phase_q <= phase_next;
      remaining_q <= remaining_next;
    end
  end

  // Flags of the pair, with its last slot
  assign flags.push  = emit_last;
  assign flags.flags = pair_flags;

  // Slot register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_last_q  <= 1'b0;
    end else if (out_ready) begin
      out_valid_q <= emit;
      out_last_q  <= emit_last;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      out_data_q <= emit_zero ? '0 : slot_data;
    end
  end

  assign framed.tvalid = out_valid_q;
  assign framed.tdata  = out_data_q;
  assign framed.tlast  = out_last_q;
  assign framed.tuser  = '0;

endmodule
