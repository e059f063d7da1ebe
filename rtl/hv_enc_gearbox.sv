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

  // Bits that a slot takes with this much information left
  function automatic logic [INFO_W-1:0] take_of(logic [BITS_W-1:0] remaining,
                                                logic [INFO_W-1:0] info_bits);
    take_of = remaining < BITS_W'(info_bits) ? INFO_W'(remaining) : info_bits;
  endfunction

  // A beat merged into the accumulator's bits at the fill level
  function automatic logic [ACCUMULATOR_W-1:0] append(
      logic [ACCUMULATOR_W-1:0] bits, logic [FILL_W-1:0] fill, logic [BEAT_W-1:0] data);
    logic [ACCUMULATOR_W-1:0] keep;
    for (int unsigned bit_index = 0; bit_index < ACCUMULATOR_W; bit_index++) begin
      keep[bit_index] = FILL_W'(bit_index) < fill;
    end
    append = (bits & keep) | (ACCUMULATOR_W'(data) << fill);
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
  logic [INFO_W-1:0] take_q;
  logic draws_q;
  logic takes_rest_q;
  logic [TAG_W-1:0] walk_tag_q;
  enc_code_t walk_code_q;

  logic [ACCUMULATOR_W-1:0] accumulator_q;
  logic [FILL_W-1:0] fill_q;
  logic [FILL_W-1:0] place_q;
  logic owned_q;
  logic ended_q;

  // Slot walk. A frame whose packet starts while the walk is free goes straight to the walk, so
  // that its first slot is not a cycle late.
  logic data_ready;
  logic emit;
  logic walk_done;
  logic release_data;
  logic start_frame;
  logic walk_free;
  logic load_walk;
  frame_t incoming;
  frame_t walk_source;
  logic [INFO_W-1:0] loaded_info_bits;
  logic [SLOT_INDEX_W-1:0] index_after;
  logic [BITS_W-1:0] remaining_after;

  assign data_ready = ended_q || (fill_q != '0 && fill_q >= FILL_W'(take_q));

  assign slot_valid = walk_active_q && (!draws_q || data_ready);
  assign emit = slot_valid && slot_ready;
  assign walk_done = emit && walk_index_q == walk_last_index_q;
  assign release_data = emit && draws_q && takes_rest_q;
  assign walk_free = !walk_active_q || walk_done;
  assign load_walk = walk_free && (pending_valid_q || start_frame);

  always_comb begin
    incoming.tag = record.tag;
    incoming.length = record.length;
    incoming.bits = record.bits;
    incoming.code = record.code;
  end

  assign walk_source = pending_valid_q ? pending_q : incoming;
  assign loaded_info_bits = information_bits(walk_source.code.ksel);
  assign index_after = walk_index_q + 1'b1;
  assign remaining_after = draws_q && !takes_rest_q
      ? walk_remaining_q - BITS_W'(walk_info_bits_q) : '0;

  // The next slot's take and flags are registered with the walk, so that no 19-bit compare lies
  // between the walk registers and emit. Slot 0 of a frame without information still draws, to
  // wait for its ignored beat.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_active_q <= 1'b0;
      walk_index_q <= '0;
      walk_last_index_q <= '0;
      walk_remaining_q <= '0;
      walk_info_bits_q <= '0;
      take_q <= '0;
      draws_q <= 1'b1;
      takes_rest_q <= 1'b1;
    end else if (load_walk) begin
      walk_active_q <= 1'b1;
      walk_index_q <= '0;
      walk_last_index_q <= SLOT_INDEX_W'(walk_source.length - 1'b1);
      walk_remaining_q <= walk_source.bits;
      walk_info_bits_q <= loaded_info_bits;
      take_q <= take_of(walk_source.bits, loaded_info_bits);
      draws_q <= 1'b1;
      takes_rest_q <= walk_source.bits <= BITS_W'(loaded_info_bits);
    end else if (emit) begin
      walk_active_q <= !walk_done;
      walk_index_q <= index_after;
      walk_remaining_q <= remaining_after;
      take_q <= take_of(remaining_after, walk_info_bits_q);
      draws_q <= remaining_after != '0 || index_after == '0;
      takes_rest_q <= remaining_after <= BITS_W'(walk_info_bits_q);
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
      beat_index_q <= load_beat ? beat_index + 1'b1 : beat_index;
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
  // under a mask, and an offered beat is merged even when it is not taken. After an early tlast the
  // fill may fall short of a slot, whose missing bits read as zero. The merge is prepared with and
  // without the slot's draw, so that emit only chooses between finished words. The fill level is
  // kept twice, in fill_q for the readiness and the room and in place_q for the shifters, so that
  // the path from fill_q to in_ready sees few loads.
  logic shift;
  logic [ACCUMULATOR_W-1:0] drawn;
  logic [FILL_W-1:0] fill_after;
  logic [FILL_W-1:0] place_drawn;
  logic [FILL_W-1:0] place_after;
  logic [ACCUMULATOR_W-1:0] appended_held;
  logic [ACCUMULATOR_W-1:0] appended_drawn;

  assign shift = emit && draws_q;

  always_comb begin
    case (walk_code_q.ksel)
      KSEL_6:  drawn = accumulator_q >> info_bits_of(KSEL_6);
      KSEL_12: drawn = accumulator_q >> info_bits_of(KSEL_12);
      KSEL_18: drawn = accumulator_q >> info_bits_of(KSEL_18);
      default: drawn = accumulator_q >> info_bits_of(KSEL_24);
    endcase
  end

  assign fill_after = !shift ? fill_q
      : fill_q > FILL_W'(walk_info_bits_q) ? fill_q - FILL_W'(walk_info_bits_q) : '0;
  assign room = fill_after <= FILL_W'(ACCUMULATOR_W - BEAT_W);

  assign place_drawn = place_q > FILL_W'(walk_info_bits_q)
      ? place_q - FILL_W'(walk_info_bits_q) : '0;
  assign place_after = shift ? place_drawn : place_q;
  assign appended_held = append(accumulator_q, place_q, in_data);
  assign appended_drawn = append(drawn, place_drawn, in_data);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_q  <= '0;
      place_q <= '0;
    end else if (release_data) begin
      fill_q  <= '0;
      place_q <= '0;
    end else if (load_beat) begin
      fill_q  <= fill_after + FILL_W'(BEAT_W);
      place_q <= place_after + FILL_W'(BEAT_W);
    end else begin
      fill_q  <= fill_after;
      place_q <= place_after;
    end
  end

  always_ff @(posedge clk) begin
    if (shift) begin
      accumulator_q <= appended_drawn;
    end else if (in_valid) begin
      accumulator_q <= appended_held;
    end
  end

  // Slot information: the bits below both the take and the fill level, scattered past the parity
  // columns of the frame's K
  logic [INFO_W-1:0] usable;
  logic [MAX_INFO_BITS-1:0] information;

  assign usable = place_q < FILL_W'(take_q) ? INFO_W'(place_q) : take_q;

  for (genvar index = 0; index < MAX_INFO_BITS; index++) begin : g_usable
    assign information[index] = accumulator_q[index] && INFO_W'(index) < usable;
  end

  for (genvar symbol = 0; symbol < SLOT_SYMBOLS; symbol++) begin : g_scatter
    logic [KSELS-1:0] candidate;

    for (genvar kind = 0; kind < KSELS; kind++) begin : g_kind
      localparam int Index = info_index(symbol, ksel_e'(kind));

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
