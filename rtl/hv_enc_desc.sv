// Encoder descriptor queue and frame records.
// Each descriptor is stamped with the active table bank as it is accepted and waits in an
// eight-entry queue. A three-step pipeline then copies its profile from the stamped bank, computes
// D = max(N - m_s, 0), B = D * k_slot - S and the last beat of its packet, and validates it, so a
// record can be prepared every cycle. Records wait in a short queue that is issued against with
// credits, because the lookup response cannot be stalled.
module hv_enc_desc
  import hv_pkg::*;
  import hv_enc_pkg::*;
#(
    parameter bit SHORTENING_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,

    input  logic              desc_tvalid,
    output logic              desc_tready,
    input  logic [DESC_W-1:0] desc_tdata,

    hv_table_if.requester profiles,
    hv_bank_if.owner bank,

    output logic        record_valid,
    output enc_record_t record,
    input  logic        record_pop
);

  localparam int unsigned RECORD_DEPTH = 4;
  localparam int unsigned RECORD_COUNT_W = $clog2(RECORD_DEPTH + 1);
  localparam int unsigned CAPACITY_W = BITS_W + 1;

  // Descriptor queue
  stamped_descriptor_t queue_head;
  logic queue_valid;
  logic queue_pop;
  logic lookup_valid_q;
  stamped_descriptor_t lookup_q;

  hv_desc_queue desc_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .desc_tvalid (desc_tvalid),
      .desc_tready (desc_tready),
      .desc_tdata  (desc_tdata),
      .bank        (bank),
      .head_valid  (queue_valid),
      .head        (queue_head),
      .pop         (queue_pop),
      .copied      (lookup_valid_q),
      .copied_stamp(lookup_q.stamp)
  );

  // Record queue credits
  logic measure_valid_q;
  logic check_valid_q;
  logic [RECORD_COUNT_W-1:0] record_count;
  logic [RECORD_COUNT_W:0] committed;

  assign committed = (RECORD_COUNT_W + 1)'(record_count) + (RECORD_COUNT_W + 1)'(lookup_valid_q)
      + (RECORD_COUNT_W + 1)'(measure_valid_q) + (RECORD_COUNT_W + 1)'(check_valid_q);
  assign queue_pop = queue_valid && committed < (RECORD_COUNT_W + 1)'(RECORD_DEPTH);

  // Lookup
  logic unused_lookup_profile;

  assign unused_lookup_profile = ^lookup_q.profile;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookup_valid_q <= 1'b0;
    end else begin
      lookup_valid_q <= queue_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (queue_pop) begin
      lookup_q <= queue_head;
    end
  end

  assign profiles.request = queue_pop && rst_n;
  assign profiles.bank = queue_head.stamp;
  assign profiles.profile = queue_head.profile;

  // Profile copy, data slots and capacity
  logic measure_enabled_q;
  logic measure_length_ok_q;
  logic [TAG_W-1:0] measure_tag_q;
  logic [FRAME_LEN_W-1:0] measure_length_q;
  logic [SHORTEN_W-1:0] measure_shorten_q;
  logic [MODULUS_W-1:0] measure_modulus_q;
  enc_code_t measure_code_q;
  logic unused_offset;

  assign unused_offset = ^{profiles.compiled.offset, profiles.compiled.soft_shift};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      measure_valid_q <= 1'b0;
    end else begin
      measure_valid_q <= lookup_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (profiles.response_valid) begin
      measure_enabled_q <= profiles.enabled;
      measure_length_ok_q <= lookup_q.length >= FRAME_LEN_W'(MIN_FRAME)
          && lookup_q.length <= FRAME_LEN_W'(MAX_FRAME);
      measure_tag_q <= lookup_q.tag;
      measure_length_q <= lookup_q.length;
      measure_shorten_q <= lookup_q.shorten;
      measure_modulus_q <= profiles.compiled.modulus;
      measure_code_q.ksel <= profiles.compiled.ksel;
      measure_code_q.delay <= profiles.compiled.delay;
      measure_code_q.rotation <= profiles.compiled.rotation;
    end
  end

  // D = N - (M - 1), or zero when the tail covers the frame
  logic [  FRAME_LEN_W:0] length_plus_one;
  logic [FRAME_LEN_W-1:0] data_slots;
  logic [ CAPACITY_W-1:0] capacity;

  assign length_plus_one = (FRAME_LEN_W + 1)'(measure_length_q) + 1'b1;
  assign data_slots = length_plus_one > (FRAME_LEN_W + 1)'(measure_modulus_q)
      ? FRAME_LEN_W'(length_plus_one - (FRAME_LEN_W + 1)'(measure_modulus_q)) : '0;
  assign capacity = CAPACITY_W'(data_slots) * CAPACITY_W'(information_bits(measure_code_q.ksel));

  // Validation
  logic check_enabled_q;
  logic check_length_ok_q;
  logic [TAG_W-1:0] check_tag_q;
  logic [FRAME_LEN_W-1:0] check_length_q;
  logic [SHORTEN_W-1:0] check_shorten_q;
  logic [CAPACITY_W-1:0] check_capacity_q;
  enc_code_t check_code_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_valid_q <= 1'b0;
    end else begin
      check_valid_q <= measure_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (measure_valid_q) begin
      check_enabled_q <= measure_enabled_q;
      check_length_ok_q <= measure_length_ok_q;
      check_tag_q <= measure_tag_q;
      check_length_q <= measure_length_q;
      check_shorten_q <= measure_shorten_q;
      check_capacity_q <= capacity;
      check_code_q <= measure_code_q;
    end
  end

  // B = capacity - S, and B - 1 beside it for the packet's last beat
  logic [CAPACITY_W-1:0] user_bits;
  logic [CAPACITY_W-1:0] user_bits_less_one;
  logic shorten_ok;
  logic descriptor_ok;
  enc_record_t prepared;
  logic unused_record_full;
  logic record_empty;

  assign user_bits = check_capacity_q - CAPACITY_W'(check_shorten_q);
  assign user_bits_less_one = check_capacity_q + ~CAPACITY_W'(check_shorten_q);
  assign shorten_ok = CAPACITY_W'(check_shorten_q) <= check_capacity_q
      && (SHORTENING_EN || check_shorten_q == '0);
  assign descriptor_ok = check_enabled_q && check_length_ok_q && shorten_ok;

  always_comb begin
    prepared = '0;
    prepared.error = !descriptor_ok;
    prepared.tag = check_tag_q;
    if (descriptor_ok) begin
      prepared.length = check_length_q;
      prepared.bits   = BITS_W'(user_bits);
      if (user_bits != '0) begin
        prepared.last_beat = BEAT_INDEX_W'(user_bits_less_one >> BEAT_SHIFT);
      end
      prepared.code = check_code_q;
    end
  end

  hv_fifo #(
      .WIDTH($bits(enc_record_t)),
      .DEPTH(RECORD_DEPTH)
  ) record_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (check_valid_q),
      .push_data(prepared),
      .pop      (record_pop),
      .pop_data (record),
      .full     (unused_record_full),
      .empty    (record_empty),
      .count    (record_count)
  );

  assign record_valid = !record_empty;

endmodule
