// Information packets to slot information, and the walk over each frame's slots.
// The packet sequencer takes the frame records in order and consumes exactly one packet for each.
// An invalid record's packet is discarded, and a valid record's beats are appended to a 256-bit
// accumulator at its fill level. The slot walk takes the k_slot information bits of every slot
// from the bottom of the accumulator, with zero at the forced positions. The accumulator holds one
// frame's bits at a time and is handed to the next packet as soon as the frame's last information
// bits have been taken, so the next packet loads while the tail of the frame is still walked.
module hv_enc_gearbox
  import hv_pkg::*;
  import hv_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Records
    input  logic        record_valid,
    input  enc_record_t record,
    output logic        record_pop,

    // Information beats
    input  logic              in_valid,
    output logic              in_ready,
    input  logic [BEAT_W-1:0] in_data,
    input  logic              in_last,

    // Slots in natural order, zero at the parity columns
    output logic                         slot_valid,
    input  logic                         slot_ready,
    output logic      [SLOT_SYMBOLS-1:0] slot_info,
    output logic      [SLOT_INDEX_W-1:0] slot_index,
    output logic                         slot_last,
    output logic      [       TAG_W-1:0] slot_tag,
    output enc_code_t                    slot_code,

    // Packet events
    output logic desc_invalid,
    output logic tlast_early,
    output logic tlast_missing
);

  typedef enum logic [1:0] {
    PACKET_IDLE,
    PACKET_LOAD,
    PACKET_DISCARD
  } packet_state_e;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [FRAME_LEN_W-1:0] length;
    logic [BITS_W-1:0] bits;
    enc_code_t code;
  } frame_t;

  function automatic logic [INFO_W-1:0] information_bits(ksel_e ksel);
    case (ksel)
      KSEL_6:  information_bits = INFO_W'(info_bits_of(KSEL_6));
      KSEL_12: information_bits = INFO_W'(info_bits_of(KSEL_12));
      KSEL_18: information_bits = INFO_W'(info_bits_of(KSEL_18));
      default: information_bits = INFO_W'(info_bits_of(KSEL_24));
    endcase
  endfunction

  // Registers
  packet_state_e packet_state_q;
  logic [BEAT_INDEX_W-1:0] beat_index_q;
  logic [BEAT_INDEX_W-1:0] last_beat_q;

  logic pending_valid_q;
  frame_t pending_q;

  logic walk_active_q;
  logic [SLOT_INDEX_W-1:0] walk_index_q;
  logic [SLOT_INDEX_W-1:0] walk_last_index_q;
  logic [BITS_W-1:0] walk_remaining_q;
  logic [INFO_W-1:0] walk_info_bits_q;
  logic [TAG_W-1:0] walk_tag_q;
  enc_code_t walk_code_q;

  logic [ACCUMULATOR_W-1:0] accumulator_q;
  logic [FILL_W-1:0] fill_q;
  logic owned_q;
  logic ended_q;

  // Slot walk. A frame whose packet starts while the walk is free goes straight to the walk, so
  // that its first slot is not a cycle late.
  logic [INFO_W-1:0] take;
  logic draws;
  logic data_ready;
  logic emit;
  logic walk_done;
  logic release_data;
  logic start_frame;
  logic walk_free;
  logic load_walk;
  frame_t incoming;
  frame_t walk_source;

  assign take = walk_remaining_q < BITS_W'(walk_info_bits_q)
      ? INFO_W'(walk_remaining_q) : walk_info_bits_q;

  // Slot 0 of a frame without information still waits for its ignored beat
  assign draws = walk_remaining_q != '0 || walk_index_q == '0;
  assign data_ready = ended_q || (fill_q != '0 && fill_q >= FILL_W'(take));

  assign slot_valid = walk_active_q && (!draws || data_ready);
  assign emit = slot_valid && slot_ready;
  assign walk_done = emit && walk_index_q == walk_last_index_q;
  assign release_data = emit && draws && walk_remaining_q <= BITS_W'(walk_info_bits_q);
  assign walk_free = !walk_active_q || walk_done;
  assign load_walk = walk_free && (pending_valid_q || start_frame);

  always_comb begin
    incoming.tag = record.tag;
    incoming.length = record.length;
    incoming.bits = record.bits;
    incoming.code = record.code;
  end

  assign walk_source = pending_valid_q ? pending_q : incoming;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_active_q <= 1'b0;
      walk_index_q <= '0;
      walk_last_index_q <= '0;
      walk_remaining_q <= '0;
      walk_info_bits_q <= '0;
    end else if (load_walk) begin
      walk_active_q <= 1'b1;
      walk_index_q <= '0;
      walk_last_index_q <= SLOT_INDEX_W'(walk_source.length - 1'b1);
      walk_remaining_q <= walk_source.bits;
      walk_info_bits_q <= information_bits(walk_source.code.ksel);
    end else if (emit) begin
      walk_active_q <= !walk_done;
      walk_index_q <= walk_index_q + 1'b1;
      walk_remaining_q <= draws && !release_data
          ? walk_remaining_q - BITS_W'(walk_info_bits_q) : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (load_walk) begin
      walk_tag_q  <= walk_source.tag;
      walk_code_q <= walk_source.code;
    end
  end

  // Packet sequencer
  logic start;
  packet_state_e packet_mode;
  packet_state_e packet_state_next;
  logic [BEAT_INDEX_W-1:0] beat_index;
  logic [BEAT_INDEX_W-1:0] last_beat;
  logic room;
  logic beat;
  logic load_beat;
  logic early;
  logic missing;

  assign start = packet_state_q == PACKET_IDLE && record_valid
      && (record.error || (!owned_q && (!pending_valid_q || walk_free)));
  assign start_frame = start && !record.error;
  assign packet_mode = !start ? packet_state_q : record.error ? PACKET_DISCARD : PACKET_LOAD;
  assign beat_index = start ? '0 : beat_index_q;
  assign last_beat = start ? record.last_beat : last_beat_q;

  assign in_ready = rst_n && (packet_mode == PACKET_DISCARD || (packet_mode == PACKET_LOAD && room));
  assign beat = in_valid && in_ready;
  assign load_beat = beat && packet_mode == PACKET_LOAD;

  always_comb begin
    packet_state_next = packet_mode;
    early = 1'b0;
    missing = 1'b0;
    if (beat && packet_mode == PACKET_DISCARD) begin
      if (in_last) begin
        packet_state_next = PACKET_IDLE;
      end
    end else if (load_beat) begin
      if (beat_index == last_beat) begin
        packet_state_next = in_last ? PACKET_IDLE : PACKET_DISCARD;
        missing = !in_last;
      end else if (in_last) begin
        packet_state_next = PACKET_IDLE;
        early = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      packet_state_q <= PACKET_IDLE;
      beat_index_q <= '0;
      last_beat_q <= '0;
    end else begin
      packet_state_q <= packet_state_next;
      beat_index_q <= beat_index + BEAT_INDEX_W'(load_beat);
      last_beat_q <= last_beat;
    end
  end

  assign record_pop = start;
  assign desc_invalid = start && record.error;
  assign tlast_early = early;
  assign tlast_missing = missing;

  // Frame handed from the packet sequencer to the walk
  logic hold_incoming;

  assign hold_incoming = start_frame && !(load_walk && !pending_valid_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_valid_q <= 1'b0;
    end else if (hold_incoming) begin
      pending_valid_q <= 1'b1;
    end else if (load_walk) begin
      pending_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (hold_incoming) begin
      pending_q <= incoming;
    end
  end

  // Accumulator ownership
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owned_q <= 1'b0;
      ended_q <= 1'b0;
    end else begin
      if (start_frame) begin
        owned_q <= 1'b1;
      end else if (release_data) begin
        owned_q <= 1'b0;
      end
      if (early) begin
        ended_q <= 1'b1;
      end else if (release_data) begin
        ended_q <= 1'b0;
      end
    end
  end

  // Accumulator. Bits at and above the fill level are undefined, so an appended beat is merged
  // under a mask. After an early tlast the fill may fall short of a slot, whose missing bits read
  // as zero.
  logic shift;
  logic [ACCUMULATOR_W-1:0] shifted;
  logic [FILL_W-1:0] fill_after;
  logic [ACCUMULATOR_W-1:0] keep;
  logic [ACCUMULATOR_W-1:0] appended;

  assign shift = emit && draws;

  always_comb begin
    case (walk_code_q.ksel)
      KSEL_6:  shifted = accumulator_q >> info_bits_of(KSEL_6);
      KSEL_12: shifted = accumulator_q >> info_bits_of(KSEL_12);
      KSEL_18: shifted = accumulator_q >> info_bits_of(KSEL_18);
      default: shifted = accumulator_q >> info_bits_of(KSEL_24);
    endcase
    if (!shift) begin
      shifted = accumulator_q;
    end
  end

  assign fill_after = !shift ? fill_q
      : fill_q > FILL_W'(walk_info_bits_q) ? fill_q - FILL_W'(walk_info_bits_q) : '0;
  assign room = fill_after <= FILL_W'(ACCUMULATOR_W - BEAT_W);

  for (genvar bit_index = 0; bit_index < ACCUMULATOR_W; bit_index++) begin : g_keep
    assign keep[bit_index] = FILL_W'(bit_index) < fill_after;
  end

  assign appended = (shifted & keep) | (ACCUMULATOR_W'(in_data) << fill_after);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_q <= '0;
    end else if (release_data) begin
      fill_q <= '0;
    end else if (load_beat) begin
      fill_q <= fill_after + FILL_W'(BEAT_W);
    end else begin
      fill_q <= fill_after;
    end
  end

  always_ff @(posedge clk) begin
    if (load_beat) begin
      accumulator_q <= appended;
    end else if (shift) begin
      accumulator_q <= shifted;
    end
  end

  // Slot information: the bits below both take and the fill level, scattered past the parity
  // columns of the frame's K
  logic [INFO_W-1:0] usable;
  logic [MAX_INFO_BITS-1:0] information;

  assign usable = fill_q < FILL_W'(take) ? INFO_W'(fill_q) : take;

  for (genvar index = 0; index < MAX_INFO_BITS; index++) begin : g_usable
    assign information[index] = accumulator_q[index] && INFO_W'(index) < usable;
  end

  for (genvar symbol = 0; symbol < SLOT_SYMBOLS; symbol++) begin : g_scatter
    logic [KSELS-1:0] candidate;

    for (genvar kind = 0; kind < KSELS; kind++) begin : g_kind
      localparam int Index = information_index(symbol, ksel_e'(kind));

      if (Index < 0) begin : g_parity
        assign candidate[kind] = 1'b0;
      end else begin : g_bit
        assign candidate[kind] = information[Index];
      end
    end

    assign slot_info[symbol] = candidate[walk_code_q.ksel];
  end

  assign slot_index = walk_index_q;
  assign slot_last  = walk_index_q == walk_last_index_q;
  assign slot_tag   = walk_tag_q;
  assign slot_code  = walk_code_q;

endmodule
