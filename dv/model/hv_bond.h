// Shell rules of the bonded block: lane framing, pair beats and the pair latency
#ifndef HV_BOND_H
#define HV_BOND_H

#include "hv_model.h"

#include <cstdint>
#include <vector>

namespace hv {
namespace bond {

constexpr int kLanes = 2;
constexpr int kBeatBits = 128;
constexpr int kSoftBits = 4;
constexpr int kStatusBits = 48;
constexpr int kShellLlrLatency = 2;

// Status bits that the shell reads or writes in a lane's half of dec_out_tuser
constexpr int kDescInvalidBit = 17;
constexpr int kTlastEarlyBit = 18;
constexpr int kTlastMissingBit = 19;

// Framing flags of one lane's half of a pair
enum LaneFlags { kLaneEarly = 1, kLaneMissing = 2 };

// Slots of one lane as they arrive on llr0 or llr1: Z LLRs a slot, and tlast of each slot
struct LaneInput {
  std::vector<int8_t> llr;
  std::vector<uint8_t> last;
  int slots() const { return int(last.size()); }
};

// What the framer delivers to its instance for one pair
struct LaneFrame {
  // Framed slots, Z LLRs each, with tlast on the last one
  std::vector<int8_t> llr;
  int slots = 0;
  int flags = 0;

  // Input slots used up, the dropped ones included, and whether the input held them all
  int consumed = 0;
  bool complete = false;
};

// One pair's frame of one lane as its instance emits it: decoded bits, soft values and status
struct LaneResult {
  std::vector<uint8_t> info;
  std::vector<int8_t> soft;
  hv_frame_status status{};
  int user_bits = 0;
  int beats = 1;
};

// Framer: the pair's N and the lane's slots from the first one of the pair on
LaneFrame frame_lane(const hv_build &build, int length, const LaneInput &input, int first = 0);

// The instance's decoding of a framed packet, which carries no framing error
LaneResult decode_lane(const hv_build &build, const hv_profile &profile, int tag, int length, int shorten,
                       const LaneFrame &frame);

// The instance's 48-bit frame status, and the lane's half of dec_out_tuser after the shell's flag rule
uint64_t instance_status(const hv_frame_status &status);
uint64_t lane_status(uint64_t instance, int flags);

// Beat j of a pair on dec_out (32 bytes) and on soft_out (128 bytes), lane 0 in the low half, and
// the pair's 96-bit tuser on its last beat as 12 bytes
int pair_beats(const LaneResult lanes[kLanes]);
void pair_beat(const LaneResult lanes[kLanes], int beat, uint8_t *data);
void pair_soft_beat(const LaneResult lanes[kLanes], int beat, uint8_t *data);
void pair_user(const LaneResult lanes[kLanes], const int flags[kLanes], int beat, uint8_t *user);

// Decoder latency L of the interface specification, and the pair latency L + SHELL_LLR_LATENCY
int decoder_latency(const hv_build &build);
int pair_latency(const hv_build &build);

}  // namespace bond
}  // namespace hv

#endif
