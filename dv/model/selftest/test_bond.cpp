// Shell rules of the bonded block: every framing case at its boundaries, the pair merge and the
// pair latency
#include "selftest.h"

#include "../hv_bond.h"
#include "../hv_code.h"

#include <algorithm>

namespace hv {
namespace selftest {
namespace {

using bond::LaneFrame;
using bond::LaneInput;
using bond::LaneResult;

// Input slots whose LLRs name their slot, so that a framed slot shows where it came from:
// symbol s of input slot i holds (i + s) mod 15 + 1, never zero
LaneInput numbered_input(const hv_build &build, int slots, const std::vector<int> &tlast_slots) {
  LaneInput input;
  input.llr.resize(size_t(slots) * build.symbols);
  input.last.assign(size_t(slots), 0);
  for (int i = 0; i < slots; i++)
    for (int s = 0; s < build.symbols; s++) input.llr[size_t(i) * build.symbols + s] = int8_t((i + s) % 15 + 1);
  for (int slot : tlast_slots) input.last[size_t(slot)] = 1;
  return input;
}

// Framed slot t holds input slot first + t, or zero
bool slot_is(const hv_build &build, const LaneFrame &frame, int t, const LaneInput &input, int slot) {
  for (int s = 0; s < build.symbols; s++) {
    int8_t expected = slot < 0 ? int8_t(0) : input.llr[size_t(slot) * build.symbols + s];
    if (frame.llr[size_t(t) * build.symbols + s] != expected) return false;
  }
  return true;
}

// The framed packet holds input slots first .. first + kept - 1 and zeros after them
bool framed_as(const hv_build &build, const LaneFrame &frame, const LaneInput &input, int first, int kept) {
  if (frame.llr.size() != size_t(frame.slots) * build.symbols) return false;
  for (int t = 0; t < frame.slots; t++)
    if (!slot_is(build, frame, t, input, t < kept ? first + t : -1)) return false;
  return true;
}

void expect_frame(Checker &checker, const std::string &name, const LaneFrame &frame, int slots, int flags,
                  int consumed, bool complete) {
  checker.expect_equal(frame.slots, slots, name + ": framed slots");
  checker.expect_equal(frame.flags, flags, name + ": flags");
  checker.expect_equal(frame.consumed, consumed, name + ": input slots used");
  checker.expect(frame.complete == complete, name + ": complete");
}

void test_framing_cases(Checker &checker) {
  hv_build build;
  hv_build_default(&build, 1);

  // Normal, at both ends of the range of N
  for (int length : {32, 100, 4096}) {
    std::string name = "framer N " + std::to_string(length) + " tlast on N - 1";
    LaneInput input = numbered_input(build, length, {length - 1});
    LaneFrame frame = bond::frame_lane(build, length, input);
    expect_frame(checker, name, frame, length, 0, length, true);
    checker.expect(framed_as(build, frame, input, 0, length), name + ": slots as they came");
  }

  // Early: tlast on slot 0, on slot N - 2, and in between
  for (int x : {0, 1, 50, 98}) {
    std::string name = "framer N 100 tlast on slot " + std::to_string(x);
    LaneInput input = numbered_input(build, x + 1, {x});
    LaneFrame frame = bond::frame_lane(build, 100, input);
    expect_frame(checker, name, frame, 100, bond::kLaneEarly, x + 1, true);
    checker.expect(framed_as(build, frame, input, 0, x + 1), name + ": padded with zero slots");
  }

  // Missing: the first slot after N - 1 with tlast, a later one, and none yet
  for (int extra : {1, 2, 70}) {
    std::string name = "framer N 100 tlast " + std::to_string(extra) + " slots late";
    LaneInput input = numbered_input(build, 100 + extra, {100 + extra - 1});
    LaneFrame frame = bond::frame_lane(build, 100, input);
    expect_frame(checker, name, frame, 100, bond::kLaneMissing, 100 + extra, true);
    checker.expect(framed_as(build, frame, input, 0, 100), name + ": first N slots");
  }
  {
    LaneInput input = numbered_input(build, 130, {});
    LaneFrame frame = bond::frame_lane(build, 100, input);
    expect_frame(checker, "framer N 100 no tlast yet", frame, 100, bond::kLaneMissing, 130, false);
  }
  {
    LaneInput input = numbered_input(build, 60, {});
    LaneFrame frame = bond::frame_lane(build, 100, input);
    expect_frame(checker, "framer N 100 after 60 slots without tlast", frame, 100, 0, 60, false);
  }

  // N out of range: the packet up to its tlast goes, one zero slot comes, no flag
  for (int length : {0, 1, 31, 4097, 8191}) {
    for (int slots : {1, 31, 40}) {
      std::string name = "framer N " + std::to_string(length) + " with " + std::to_string(slots) + " slots";
      LaneInput input = numbered_input(build, slots + 5, {slots - 1, slots + 4});
      LaneFrame frame = bond::frame_lane(build, length, input);
      expect_frame(checker, name, frame, 1, 0, slots, true);
      checker.expect(framed_as(build, frame, input, 0, 0), name + ": one zero slot");
    }
  }

  // A lane's stream of packets, each framed from where the one before ended
  {
    LaneInput input = numbered_input(build, 40 + 12 + 33 + 2, {39, 51, 52 + 32 + 2});
    LaneFrame first = bond::frame_lane(build, 40, input, 0);
    LaneFrame second = bond::frame_lane(build, 32, input, first.consumed);
    LaneFrame third = bond::frame_lane(build, 33, input, first.consumed + second.consumed);
    expect_frame(checker, "stream: first packet", first, 40, 0, 40, true);
    expect_frame(checker, "stream: early second packet", second, 32, bond::kLaneEarly, 12, true);
    expect_frame(checker, "stream: late third packet", third, 33, bond::kLaneMissing, 35, true);
    checker.expect(framed_as(build, second, input, 40, 12), "stream: second packet from slot 40");
    checker.expect(framed_as(build, third, input, 52, 33), "stream: third packet from slot 52");
  }
}

LaneInput noisy_input(const hv_build &build, int slots, int tlast, Random &random) {
  LaneInput input;
  input.llr.resize(size_t(slots) * build.symbols);
  for (int8_t &llr : input.llr) llr = int8_t(random.below(32) - 16);
  input.last.assign(size_t(slots), 0);
  if (tlast >= 0) input.last[size_t(tlast)] = 1;
  return input;
}

void test_lane_decoding(Checker &checker) {
  hv_build build;
  hv_build_default(&build, 0);
  uint32_t words[32];
  table_words(small_table(), words);
  hv_profile profile;
  checker.expect_equal(hv_profile_from_words(&build, words, &profile), 0, "bond: small table is legal");
  Random random(77);
  const int length = 40;
  const int tag = 0x1234;

  // An early lane decodes as its packet padded with zero LLRs, and the instance sees no flag
  LaneInput input = noisy_input(build, 25, 24, random);
  LaneFrame frame = bond::frame_lane(build, length, input);
  LaneResult result = bond::decode_lane(build, profile, tag, length, 0, frame);
  std::vector<int8_t> padded(size_t(length) * build.symbols, 0);
  std::copy(input.llr.begin(), input.llr.end(), padded.begin());
  int user_bits = 0;
  hv_frame_geometry(&build, &profile, length, 0, nullptr, nullptr, &user_bits);
  std::vector<uint8_t> info(size_t(user_bits + 7) / 8, 0);
  std::vector<int8_t> soft(size_t(user_bits), 0);
  hv_frame_status status;
  hv_decode_soft(&build, &profile, length, 0, padded.data(), info.data(), nullptr, soft.data(), &status);
  bool same = result.user_bits == user_bits;
  for (int b = 0; same && b < user_bits; b++)
    same = get_bit(info.data(), b) == get_bit(result.info.data(), b) && soft[size_t(b)] == result.soft[size_t(b)];
  checker.expect(same, "bond: early lane decodes as the zero-padded packet");
  checker.expect_equal(result.status.syndrome_weight, status.syndrome_weight, "bond: early lane syndrome weight");
  checker.expect_equal(result.status.tlast_early, 0, "bond: instance sees no early tlast");
  checker.expect_equal(result.status.tag, tag, "bond: lane status tag");
  checker.expect_equal(result.beats, (user_bits + 127) / 128, "bond: lane beats");

  // Status with the flag rule
  uint64_t instance = bond::instance_status(result.status);
  checker.expect_equal(long((instance >> bond::kTlastEarlyBit) & 3), 0, "bond: instance status has no flags");
  uint64_t early = bond::lane_status(instance, bond::kLaneEarly);
  uint64_t missing = bond::lane_status(instance, bond::kLaneMissing);
  checker.expect_equal(long(early ^ instance), long(1) << bond::kTlastEarlyBit, "bond: early flag in bit 18");
  checker.expect_equal(long(missing ^ instance), long(1) << bond::kTlastMissingBit, "bond: missing flag in bit 19");

  // An invalid descriptor: the lane's frame is the one-beat error frame and its flags are dropped
  hv_profile disabled = profile;
  disabled.enabled = 0;
  LaneResult error = bond::decode_lane(build, disabled, tag, length, 0, frame);
  uint64_t error_status = bond::instance_status(error.status);
  checker.expect_equal(error.beats, 1, "bond: error frame of one beat");
  checker.expect_equal(long(error_status), long(tag) | long(1) << bond::kDescInvalidBit,
                       "bond: error frame status has tag and DESC_INVALID");
  checker.expect_equal(long(bond::lane_status(error_status, bond::kLaneEarly | bond::kLaneMissing)),
                       long(error_status), "bond: flags dropped with DESC_INVALID");
  LaneFrame out_of_range = bond::frame_lane(build, 31, input);
  LaneResult short_error = bond::decode_lane(build, profile, tag, 31, 0, out_of_range);
  checker.expect_equal(short_error.status.desc_invalid, 1, "bond: N of 31 gives an error frame");

  // Pair beats: lane 0 in the low half, tuser only on the last beat
  LaneInput other = noisy_input(build, length, length - 1, random);
  LaneResult lanes[bond::kLanes] = {result, bond::decode_lane(build, profile, tag, length, 0,
                                                              bond::frame_lane(build, length, other))};
  const int flags[bond::kLanes] = {bond::kLaneEarly, 0};
  int beats = bond::pair_beats(lanes);
  checker.expect_equal(beats, lanes[0].beats, "bond: pair beats");
  bool halves = true;
  bool soft_halves = true;
  for (int j = 0; j < beats; j++) {
    uint8_t data[32];
    uint8_t soft_data[128];
    bond::pair_beat(lanes, j, data);
    bond::pair_soft_beat(lanes, j, soft_data);
    for (int lane = 0; lane < bond::kLanes; lane++) {
      for (int n = 0; n < 128; n++) {
        long bit = long(j) * 128 + n;
        int expected = bit < lanes[lane].user_bits ? get_bit(lanes[lane].info.data(), bit) : 0;
        halves = halves && get_bit(data, lane * 128 + n) == expected;
        int nibble = bit < lanes[lane].user_bits ? lanes[lane].soft[size_t(bit)] & 0xf : 0;
        soft_halves = soft_halves && ((soft_data[lane * 64 + n / 2] >> (4 * (n % 2))) & 0xf) == nibble;
      }
    }
  }
  checker.expect(halves, "bond: pair beat halves");
  checker.expect(soft_halves, "bond: pair soft beat halves");
  uint8_t user[12];
  bond::pair_user(lanes, flags, beats - 1, user);
  uint64_t low = 0;
  uint64_t high = 0;
  for (int n = 0; n < 48; n++) {
    low |= uint64_t(get_bit(user, n)) << n;
    high |= uint64_t(get_bit(user, 48 + n)) << n;
  }
  checker.expect_equal(long(low), long(bond::lane_status(bond::instance_status(lanes[0].status), bond::kLaneEarly)),
                       "bond: lane 0 status in tuser 47:0");
  checker.expect_equal(long(high), long(bond::instance_status(lanes[1].status)), "bond: lane 1 status in tuser 95:48");
  bond::pair_user(lanes, flags, 0, user);
  checker.expect(beats == 1 || std::all_of(user, user + 12, [](uint8_t byte) { return byte == 0; }),
                 "bond: tuser zero before the last beat");
}

}  // namespace

void test_bond(Checker &checker) {
  test_framing_cases(checker);
  test_lane_decoding(checker);
  hv_build full;
  hv_build layout;
  hv_build_default(&full, 0);
  hv_build_default(&layout, 1);
  checker.expect_equal(bond::decoder_latency(full), 976, "bond: decoder latency, full build");
  checker.expect_equal(bond::pair_latency(full), 978, "bond: pair latency, full build");
  checker.expect_equal(bond::pair_latency(layout), 594, "bond: pair latency, layout build");
}

}  // namespace selftest
}  // namespace hv
