// Shell rules of the bonded block
#include "hv_bond.h"

#include "hv_code.h"

#include <algorithm>
#include <cstring>

namespace hv {
namespace bond {

namespace {

// Pipeline terms of the decoder latency besides the stages
constexpr int kIngressLatency = 4;
constexpr int kSyndromeLatency = 6;
constexpr int kEgressLatency = 6;

constexpr int kTagBits = 16;
constexpr int kUncorrectableBit = 16;
constexpr int kWeightBit = 24;
constexpr int kWeightBits = 19;
constexpr int kStagesBit = 44;
constexpr int kStagesBits = 4;

uint64_t field(long value, int position, int width) {
  return (uint64_t(value) & ((uint64_t(1) << width) - 1)) << position;
}

void copy_slot(const LaneInput &input, int slot, int symbols, int8_t *to) {
  std::copy(input.llr.begin() + long(slot) * symbols, input.llr.begin() + long(slot + 1) * symbols, to);
}

// Input slots from first up to and including the next tlast, or every slot left when none has it
int through_tlast(const LaneInput &input, int first, bool *found) {
  for (int i = first; i < input.slots(); i++) {
    if (input.last[size_t(i)]) {
      *found = true;
      return i - first + 1;
    }
  }
  *found = false;
  return input.slots() - first;
}

}  // namespace

LaneFrame frame_lane(const hv_build &build, int length, const LaneInput &input, int first) {
  const int symbols = build.symbols;
  LaneFrame frame;

  // N out of range: the lane's packet is dropped and one zero slot stands for it
  if (length < kMinFrame || length > kMaxFrame) {
    frame.slots = 1;
    frame.llr.assign(size_t(symbols), 0);
    frame.consumed = through_tlast(input, first, &frame.complete);
    return frame;
  }

  frame.slots = length;
  frame.llr.assign(size_t(length) * symbols, 0);
  for (int t = 0; t < length; t++) {
    int slot = first + t;
    if (slot >= input.slots()) {
      frame.consumed = t;
      return frame;
    }
    copy_slot(input, slot, symbols, frame.llr.data() + long(t) * symbols);

    // Early tlast: the rest of the frame stays zero
    if (input.last[size_t(slot)]) {
      if (t < length - 1) frame.flags = kLaneEarly;
      frame.consumed = t + 1;
      frame.complete = true;
      return frame;
    }
  }

  // Slot N - 1 came without tlast: the lane drops its slots up to its next tlast
  frame.flags = kLaneMissing;
  frame.consumed = length + through_tlast(input, first + length, &frame.complete);
  return frame;
}

LaneResult decode_lane(const hv_build &build, const hv_profile &profile, int tag, int length, int shorten,
                       const LaneFrame &frame) {
  LaneResult result;
  int user_bits = 0;
  bool valid = hv_frame_geometry(&build, &profile, length, shorten, nullptr, nullptr, &user_bits) == 0;
  result.user_bits = valid ? user_bits : 0;
  result.beats = std::max((result.user_bits + kBeatBits - 1) / kBeatBits, 1);
  result.info.assign(size_t(result.beats) * kBeatBits / 8, 0);
  result.soft.assign(size_t(result.beats) * kBeatBits, 0);

  // The instances discard the framed packet of an invalid descriptor
  if (!valid || frame.slots != length) {
    result.status = hv_frame_status{};
    result.status.desc_invalid = 1;
    result.status.settled_stage = -1;
  } else {
    hv_decode_soft(&build, &profile, length, shorten, frame.llr.data(), result.info.data(), nullptr,
                   result.soft.data(), &result.status);
  }
  result.status.tag = tag;
  result.status.tlast_early = 0;
  result.status.tlast_missing = 0;
  return result;
}

uint64_t instance_status(const hv_frame_status &status) {
  return field(status.tag, 0, kTagBits) | field(status.uncorrectable, kUncorrectableBit, 1) |
         field(status.desc_invalid, kDescInvalidBit, 1) | field(status.tlast_early, kTlastEarlyBit, 1) |
         field(status.tlast_missing, kTlastMissingBit, 1) |
         field(status.syndrome_weight, kWeightBit, kWeightBits) | field(status.stages, kStagesBit, kStagesBits);
}

// The error frame of an invalid descriptor drops the lane's flags
uint64_t lane_status(uint64_t instance, int flags) {
  if ((instance >> kDescInvalidBit) & 1) return instance;
  return instance | field((flags & kLaneEarly) != 0, kTlastEarlyBit, 1) |
         field((flags & kLaneMissing) != 0, kTlastMissingBit, 1);
}

// Both frames of a pair have the same B, so the same number of beats; -1 when they differ
int pair_beats(const LaneResult lanes[kLanes]) {
  for (int lane = 1; lane < kLanes; lane++)
    if (lanes[lane].beats != lanes[0].beats) return -1;
  return lanes[0].beats;
}

void pair_beat(const LaneResult lanes[kLanes], int beat, uint8_t *data) {
  const int bytes = kBeatBits / 8;
  std::memset(data, 0, size_t(kLanes * bytes));
  for (int lane = 0; lane < kLanes; lane++) {
    const LaneResult &result = lanes[lane];
    for (int n = 0; n < kBeatBits; n++) {
      long bit = long(beat) * kBeatBits + n;
      if (bit < result.user_bits && get_bit(result.info.data(), bit)) put_bit(data, lane * kBeatBits + n, 1);
    }
  }
}

// Nibble n of a lane's half holds q of bit 128 * beat + n, zero above B
void pair_soft_beat(const LaneResult lanes[kLanes], int beat, uint8_t *data) {
  const int bytes = kBeatBits * kSoftBits / 8;
  std::memset(data, 0, size_t(kLanes * bytes));
  for (int lane = 0; lane < kLanes; lane++) {
    const LaneResult &result = lanes[lane];
    for (int n = 0; n < kBeatBits; n++) {
      long bit = long(beat) * kBeatBits + n;
      if (bit >= result.user_bits) break;
      int nibble = result.soft[size_t(bit)] & 0xf;
      data[lane * bytes + n / 2] |= uint8_t(nibble << (4 * (n % 2)));
    }
  }
}

void pair_user(const LaneResult lanes[kLanes], const int flags[kLanes], int beat, uint8_t *user) {
  std::memset(user, 0, size_t(kLanes * kStatusBits / 8));
  if (beat != pair_beats(lanes) - 1) return;
  for (int lane = 0; lane < kLanes; lane++) {
    uint64_t status = lane_status(instance_status(lanes[lane].status), flags[lane]);
    for (int n = 0; n < kStatusBits; n++) put_bit(user, lane * kStatusBits + n, int((status >> n) & 1));
  }
}

int decoder_latency(const hv_build &build) {
  return kIngressLatency + build.stages * hv_stage_spacing(&build) + kSyndromeLatency + kEgressLatency;
}

int pair_latency(const hv_build &build) { return decoder_latency(build) + kShellLlrLatency; }

}  // namespace bond
}  // namespace hv
