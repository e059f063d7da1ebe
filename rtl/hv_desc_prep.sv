// Frame record preparation for the decoder scheduler.
// We take one queued descriptor at a time, copy its profile from the stamped table bank, validate
// it and compute D, B and the first forced information position, which needs B divided by k_slot by
// a restoring division of one quotient bit per cycle. A record takes at most 20 cycles against at
// least 32 advances per frame, and the finished record waits here until the record queue has room.
module hv_desc_prep
  import hv_pkg::*;
#(
    parameter bit SHORTENING_EN = 1'b1,
    localparam int unsigned BANK_W = $clog2(BANKS)
) (
    input logic clk,
    input logic rst_n,

    // Descriptor queue head
    input  logic                     descriptor_valid,
    input  descriptor_t              descriptor,
    input  logic        [BANK_W-1:0] descriptor_stamp,
    output logic                     descriptor_pop,

    // Profile copy
    hv_table_if.requester profile_table,
    output logic copied,
    output logic [BANK_W-1:0] copied_stamp,

    // Finished record
    output logic                             record_push,
    input  logic                             record_room,
    output frame_record_t                    record,
    output logic          [SLOT_SYMBOLS-1:0] record_boundary,
    output logic          [SLOT_SYMBOLS-1:0] record_information
);

  // One bit over the user bits, so that S above D * k_slot shows in the compare
  localparam int unsigned CAPACITY_W = BITS_W + 1;
  localparam int unsigned STEP_W = $clog2(SLOT_INDEX_W);

  typedef enum logic [2:0] {
    PREP_IDLE,
    PREP_LOOKUP,
    PREP_RESPONSE,
    PREP_MEASURE,
    PREP_PRODUCT,
    PREP_CHECK,
    PREP_DIVIDE,
    PREP_PUSH
  } prep_state_e;

  // Registers
  prep_state_e state_q;
  descriptor_t descriptor_q;
  logic [BANK_W-1:0] stamp_q;
  logic enabled_q;
  profile_t profile_q;
  logic [FRAME_LEN_W-1:0] data_slots_q;
  logic [INFO_W-1:0] info_bits_q;
  logic [CAPACITY_W-1:0] capacity_q;
  logic error_q;
  logic [BITS_W-1:0] bits_q;
  logic [BITS_W-1:0] remainder_q;
  logic [BITS_W-1:0] divisor_q;
  logic [SLOT_INDEX_W-1:0] quotient_q;
  logic [STEP_W-1:0] step_q;

  logic unused_reserved;

  assign unused_reserved = ^descriptor_q.reserved;

  // Validation
  logic length_ok;
  logic shorten_ok;
  logic descriptor_ok;

  assign length_ok = descriptor_q.length >= FRAME_LEN_W'(MIN_FRAME)
      && descriptor_q.length <= FRAME_LEN_W'(MAX_FRAME);
  assign shorten_ok = CAPACITY_W'(descriptor_q.shorten) <= capacity_q
      && (SHORTENING_EN || descriptor_q.shorten == '0);
  assign descriptor_ok = enabled_q && length_ok && shorten_ok;

  // Division step
  logic subtract;

  assign subtract = remainder_q >= divisor_q;

  // Sequencer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= PREP_IDLE;
    end else begin
      case (state_q)
        PREP_IDLE: begin
          if (descriptor_valid) begin
            state_q <= PREP_LOOKUP;
          end
        end
        PREP_LOOKUP: begin
          state_q <= PREP_RESPONSE;
        end
        PREP_RESPONSE: begin
          if (profile_table.response_valid) begin
            state_q <= PREP_MEASURE;
          end
        end
        PREP_MEASURE: begin
          state_q <= PREP_PRODUCT;
        end
        PREP_PRODUCT: begin
          state_q <= PREP_CHECK;
        end
        PREP_CHECK: begin
          if (descriptor_ok && descriptor_q.shorten != '0) begin
            state_q <= PREP_DIVIDE;
          end else begin
            state_q <= PREP_PUSH;
          end
        end
        PREP_DIVIDE: begin
          if (step_q == '0) begin
            state_q <= PREP_PUSH;
          end
        end
        PREP_PUSH: begin
          if (record_room) begin
            state_q <= PREP_IDLE;
          end
        end
        default: begin
          state_q <= PREP_IDLE;
        end
      endcase
    end
  end

  // Descriptor and profile copy
  always_ff @(posedge clk) begin
    if (descriptor_pop) begin
      descriptor_q <= descriptor;
      stamp_q <= descriptor_stamp;
    end
    if (copied) begin
      enabled_q <= profile_table.enabled;
      profile_q <= profile_table.compiled;
    end
  end

  // D = max(N - m_s, 0) and D * k_slot
  always_ff @(posedge clk) begin
    if (state_q == PREP_MEASURE) begin
      if (descriptor_q.length >= FRAME_LEN_W'(profile_q.modulus)) begin
        data_slots_q <= descriptor_q.length - FRAME_LEN_W'(profile_q.modulus) + 1'b1;
      end else begin
        data_slots_q <= '0;
      end
      info_bits_q <= information_bits(profile_q.ksel);
    end
    if (state_q == PREP_PRODUCT) begin
      capacity_q <= CAPACITY_W'(data_slots_q) * CAPACITY_W'(info_bits_q);
    end
  end

  // B and its restoring division by k_slot. Without shortening B is D * k_slot, so the quotient
  // is D and the remainder zero.
  always_ff @(posedge clk) begin
    if (state_q == PREP_CHECK) begin
      error_q <= !descriptor_ok;
      bits_q <= BITS_W'(capacity_q - CAPACITY_W'(descriptor_q.shorten));
      remainder_q <= BITS_W'(capacity_q - CAPACITY_W'(descriptor_q.shorten));
      divisor_q <= BITS_W'(info_bits_q) << (SLOT_INDEX_W - 1);
      quotient_q <= SLOT_INDEX_W'(data_slots_q);
      step_q <= STEP_W'(SLOT_INDEX_W - 1);
      if (descriptor_q.shorten == '0) begin
        remainder_q <= '0;
      end
    end
    if (state_q == PREP_DIVIDE) begin
      if (subtract) begin
        remainder_q <= remainder_q - divisor_q;
      end
      quotient_q <= {quotient_q[SLOT_INDEX_W-2:0], subtract};
      divisor_q <= divisor_q >> 1;
      step_q <= step_q - 1'b1;
    end
  end

  // Forced information positions of the boundary slot
  logic [INFO_W-1:0] forced_info;
  logic [MAX_INFO_BITS-1:0] at_or_above;
  logic [KSELS-1:0][SLOT_SYMBOLS-1:0] boundary_of;
  logic [KSELS-1:0][SLOT_SYMBOLS-1:0] information_of;

  assign forced_info = remainder_q[INFO_W-1:0];

  for (genvar index = 0; index < MAX_INFO_BITS; index++) begin : g_threshold
    assign at_or_above[index] = INFO_W'(index) >= forced_info;
  end

  for (genvar ksel = 0; ksel < KSELS; ksel++) begin : g_ksel
    for (genvar symbol = 0; symbol < SLOT_SYMBOLS; symbol++) begin : g_symbol
      localparam int Index = info_index(symbol, ksel_e'(ksel));
      localparam bit INFORMATION = Index >= 0;
      localparam int unsigned INDEX = INFORMATION ? Index : 0;

      assign information_of[ksel][symbol] = INFORMATION;
      assign boundary_of[ksel][symbol] = INFORMATION && at_or_above[INDEX];
    end
  end

  // Outputs
  assign descriptor_pop = state_q == PREP_IDLE && descriptor_valid;

  assign profile_table.request = state_q == PREP_LOOKUP;
  assign profile_table.bank = stamp_q;
  assign profile_table.profile = descriptor_q.profile;

  assign copied = state_q == PREP_RESPONSE && profile_table.response_valid;
  assign copied_stamp = stamp_q;

  assign record_push = state_q == PREP_PUSH && record_room;

  always_comb begin
    record = '0;
    record.error = error_q;
    record.tag = descriptor_q.tag;
    record_boundary = '0;
    record_information = '0;
    if (!error_q) begin
      record.length = descriptor_q.length;
      record.data_slots = data_slots_q;
      record.bits = bits_q;
      record.forced_slot = quotient_q;
      record.forced_info = forced_info;
      record.profile = profile_q;
      record_boundary = boundary_of[profile_q.ksel];
      record_information = information_of[profile_q.ksel];
    end
  end

endmodule
