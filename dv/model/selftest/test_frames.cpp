// Encoded frames, noiseless and noisy decoding
#include "selftest.h"

#include <algorithm>
#include <set>

namespace hv {
namespace selftest {
namespace {

struct Setup {
  std::string name;
  hv_build build;
  hv_profile profile;
};

std::vector<Setup> legal_setups(const std::vector<TestProfile> &profiles) {
  std::vector<Setup> setups;
  for (const TestProfile &file : profiles) {
    Setup setup;
    setup.name = file.name;
    hv_build_default(&setup.build, layout_image(file));
    if (hv_profile_from_words(&setup.build, file.words, &setup.profile) == 0 && setup.profile.enabled)
      setups.push_back(setup);
  }
  return setups;
}

// Code structure written out again from the format description
struct Layout {
  int symbols, columns, delta, info_per_slot, memory;
  std::vector<int> info_symbol;
};

Layout layout_of(const Setup &setup) {
  Layout layout;
  layout.symbols = setup.build.symbols;
  layout.columns = setup.profile.k;
  layout.delta = layout.symbols / layout.columns;
  layout.info_per_slot = layout.symbols - 3 * layout.delta;
  layout.memory = setup.profile.modulus - 1;
  std::set<int> parity;
  for (int i = 0; i < 3; i++) parity.insert(layout.columns / setup.build.lane_groups * (setup.build.lane_groups - 2 + i) - 1);
  for (int s = 0; s < layout.symbols; s++)
    if (!parity.count(s / layout.delta)) layout.info_symbol.push_back(s);
  return layout;
}

int unsatisfied_checks(const Setup &setup, const Layout &layout, int length, const std::vector<uint8_t> &v) {
  int weight = 0;
  for (int t = 0; t < length; t++) {
    for (int j = 0; j < 3; j++) {
      for (int d = 0; d < layout.delta; d++) {
        int sum = 0;
        for (int k = 0; k < layout.columns; k++) {
          int rotation = setup.profile.rotation[j][k];
          int y = t - setup.profile.delay[j][k];
          if (rotation == 31 || y < 0) continue;
          sum ^= v[size_t(y) * layout.symbols + k * layout.delta + (d + rotation) % layout.delta];
        }
        weight += sum;
      }
    }
  }
  return weight;
}

std::vector<uint8_t> unpack(const std::vector<uint8_t> &packed, long bits) {
  std::vector<uint8_t> values(bits);
  for (long n = 0; n < bits; n++) values[size_t(n)] = (packed[size_t(n >> 3)] >> (n & 7)) & 1;
  return values;
}

bool same_bits(const std::vector<uint8_t> &a, const std::vector<uint8_t> &b, long bits) {
  for (long n = 0; n < bits; n++)
    if (((a[size_t(n >> 3)] ^ b[size_t(n >> 3)]) >> (n & 7)) & 1) return false;
  return true;
}

std::vector<uint8_t> random_info(Random &random, long bits) {
  std::vector<uint8_t> info(size_t(bits + 7) / 8 + 1, 0);
  for (long b = 0; b < bits; b++)
    if (random.next() & 1) info[size_t(b >> 3)] |= uint8_t(1u << (b & 7));
  return info;
}

// Forced flags of the whole frame from the frame description
std::vector<uint8_t> forced_flags(const Layout &layout, int length, long user_bits) {
  std::vector<uint8_t> forced(size_t(length) * layout.symbols, 0);
  for (int t = 0; t < length; t++)
    for (int i = 0; i < layout.info_per_slot; i++)
      if (long(t) * layout.info_per_slot + i >= user_bits) forced[size_t(t) * layout.symbols + layout.info_symbol[i]] = 1;
  return forced;
}

std::vector<int> frame_lengths(const Layout &layout, Random &random) {
  int first = std::max(32, layout.memory + 1);
  std::set<int> lengths = {first, first + 1, 100, 257, 300 + random.below(100)};
  std::vector<int> result;
  for (int length : lengths)
    if (length >= first) result.push_back(length);
  return result;
}

}  // namespace

void test_frames(Checker &checker, const std::vector<TestProfile> &profiles) {
  Random random(11);
  std::vector<Setup> setups = legal_setups(profiles);
  checker.expect(!setups.empty(), "frames: a legal profile to encode with");

  for (const Setup &setup : setups) {
    Layout layout = layout_of(setup);
    for (int length : frame_lengths(layout, random)) {
      int capacity = (length - layout.memory) * layout.info_per_slot;
      std::set<int> shortenings = {0, 1, random.below(capacity + 1), capacity - 1, capacity};

      for (int shorten : shortenings) {
        std::string name = setup.name + " N " + std::to_string(length) + " S " + std::to_string(shorten);
        int data = 0, info_bits = 0, user = 0;
        int valid = hv_frame_geometry(&setup.build, &setup.profile, length, shorten, &data, &info_bits, &user);
        checker.expect(valid == 0 && user == capacity - shorten, name + ": geometry");

        // Encoder
        std::vector<uint8_t> info = random_info(random, user);
        long bits = long(length) * layout.symbols;
        std::vector<uint8_t> packed(size_t(bits + 7) / 8);
        hv_encode(&setup.build, &setup.profile, length, shorten, info.data(), packed.data());
        std::vector<uint8_t> code = unpack(packed, bits);
        std::vector<uint8_t> forced = forced_flags(layout, length, user);

        checker.expect_equal(unsatisfied_checks(setup, layout, length, code), 0, name + ": codeword checks");
        checker.expect_equal(hv_syndrome_weight(&setup.build, &setup.profile, length, packed.data()), 0,
                             name + ": syndrome weight");

        bool placed = true;
        for (long b = 0; b < long(length) * layout.info_per_slot; b++) {
          long symbol = b / layout.info_per_slot * layout.symbols + layout.info_symbol[size_t(b % layout.info_per_slot)];
          int expected = b < user ? (info[size_t(b >> 3)] >> (b & 7)) & 1 : 0;
          placed = placed && code[size_t(symbol)] == expected;
        }
        checker.expect(placed, name + ": information and zeros at their positions");

        bool masks = true;
        for (int t = 0; t < length; t++) {
          uint8_t mask[HV_MAX_SYMBOLS];
          hv_forced_mask(&setup.build, &setup.profile, length, shorten, t, mask);
          masks = masks && std::equal(mask, mask + layout.symbols, forced.begin() + long(t) * layout.symbols);
        }
        checker.expect(masks, name + ": forced masks");

        // Noiseless decoding
        std::vector<int8_t> llr(bits);
        for (long n = 0; n < bits; n++) llr[size_t(n)] = code[size_t(n)] ? -15 : 15;
        std::vector<uint8_t> decoded(size_t(user + 7) / 8 + 1, 0xa5);
        hv_frame_status status;
        hv_decode(&setup.build, &setup.profile, length, shorten, llr.data(), decoded.data(), &status);
        checker.expect(same_bits(decoded, info, user), name + ": noiseless decode");
        checker.expect(status.syndrome_weight == 0 && !status.uncorrectable && !status.desc_invalid,
                       name + ": noiseless status");
        checker.expect(status.corrected_ones == 0 && status.corrected_zeros == 0, name + ": noiseless counts");
        if (user % 8)
          checker.expect_equal(decoded[size_t(user / 8)] >> (user % 8), 0, name + ": bits above B are zero");
      }
    }
  }

  // One wrong symbol at full magnitude. Codes with many short cycles need not correct it within
  // twelve stages (all edges of a check tie at 15), so decoding is checked on our own profiles only.
  for (const Setup &setup : setups) {
    bool own = setup.name.rfind("model/", 0) == 0;
    Layout layout = layout_of(setup);
    int length = std::max(32, layout.memory + 1) + 40;
    int user = (length - layout.memory) * layout.info_per_slot;
    std::vector<uint8_t> info = random_info(random, user);
    long bits = long(length) * layout.symbols;
    std::vector<uint8_t> packed(size_t(bits + 7) / 8);
    hv_encode(&setup.build, &setup.profile, length, 0, info.data(), packed.data());
    std::vector<uint8_t> code = unpack(packed, bits);

    long wrong = long(random.below(20)) * layout.symbols + layout.info_symbol[size_t(random.below(layout.info_per_slot))];
    int degree = 0;
    for (int j = 0; j < 3; j++) degree += setup.profile.rotation[j][wrong % layout.symbols / layout.delta] != 31;
    code[size_t(wrong)] ^= 1;
    checker.expect_equal(unsatisfied_checks(setup, layout, length, code), degree,
                         setup.name + ": one flip, one check per present entry of its column");
    packed[size_t(wrong >> 3)] ^= uint8_t(1u << (wrong & 7));
    checker.expect_equal(hv_syndrome_weight(&setup.build, &setup.profile, length, packed.data()), degree,
                         setup.name + ": one flip, syndrome weight");
    if (!own) continue;

    std::vector<int8_t> llr(bits);
    for (long n = 0; n < bits; n++) llr[size_t(n)] = code[size_t(n)] ? -16 : 15;
    std::vector<uint8_t> decoded(size_t(user + 7) / 8 + 1);
    hv_frame_status status;
    hv_decode(&setup.build, &setup.profile, length, 0, llr.data(), decoded.data(), &status);
    checker.expect(same_bits(decoded, info, user) && status.syndrome_weight == 0,
                   setup.name + ": one wrong symbol corrected");
    long ones = code[size_t(wrong)] ? 1 : 0;
    checker.expect(status.corrected_ones == ones && status.corrected_zeros == 1 - ones,
                   setup.name + ": one wrong symbol counted");
  }
}

void test_short_frames(Checker &checker, const std::vector<TestProfile> &profiles) {
  int tested = 0;
  for (const Setup &setup : legal_setups(profiles)) {
    Layout layout = layout_of(setup);
    if (layout.memory < 32) continue;
    tested++;

    for (int length : {32, layout.memory}) {
      std::string name = setup.name + " N " + std::to_string(length);
      int data = -1, info_bits = 0, user = -1;
      checker.expect_equal(hv_frame_geometry(&setup.build, &setup.profile, length, 0, &data, &info_bits, &user), 0,
                           name + ": valid");
      checker.expect(data == 0 && user == 0, name + ": D = 0 and B = 0");
      checker.expect(hv_frame_geometry(&setup.build, &setup.profile, length, 1, &data, &info_bits, &user) != 0,
                     name + ": S = 1 invalid");

      long bits = long(length) * layout.symbols;
      std::vector<uint8_t> packed(size_t(bits + 7) / 8, 0xff);
      uint8_t ignored[4] = {0xff, 0xff, 0xff, 0xff};
      hv_encode(&setup.build, &setup.profile, length, 0, ignored, packed.data());
      checker.expect(std::all_of(packed.begin(), packed.end(), [](uint8_t byte) { return byte == 0; }),
                     name + ": all-zero codeword");

      Random random{uint64_t(length)};
      std::vector<int8_t> llr(bits);
      for (auto &value : llr) value = int8_t(random.below(32) - 16);
      uint8_t decoded[4] = {0x5a, 0x5a, 0x5a, 0x5a};
      hv_frame_status status;
      hv_decode(&setup.build, &setup.profile, length, 0, llr.data(), decoded, &status);
      checker.expect(!status.desc_invalid && decoded[1] == 0x5a, name + ": decodes with no bits");
    }

    int length = layout.memory + 1;
    int data = 0, info_bits = 0, user = 0;
    hv_frame_geometry(&setup.build, &setup.profile, length, 0, &data, &info_bits, &user);
    checker.expect(data == 1 && user == layout.info_per_slot, setup.name + " N = m_s + 1: one data slot");
  }
  checker.expect(tested > 0, "short frames: a profile with m_s >= 32");
}

void test_noisy_decode(Checker &checker, const std::vector<TestProfile> &profiles) {
  int tested = 0;
  // Our own profiles, whose waterfalls are known: 1 dB or more above them. The irregular images
  // made from them are weaker and often leave a wrong parity or tail symbol behind correct
  // information, so only their structure is checked.
  std::vector<TestProfile> own;
  for (const TestProfile &file : profiles)
    if (file.name.rfind("model/", 0) == 0 || file.name.rfind("irregular/", 0) == 0) own.push_back(file);

  for (const Setup &setup : legal_setups(own)) {
    if (setup.build.symbols != 144) continue;
    bool irregular = setup.name.rfind("irregular/", 0) == 0;
    Layout layout = layout_of(setup);
    int length = layout.memory + 97;
    int shorten = 33;
    int user = (length - layout.memory) * layout.info_per_slot - shorten;
    long bits = long(length) * layout.symbols;
    double rate = double(layout.info_per_slot) / double(layout.symbols);
    double ebn0 = setup.profile.k == 6 ? 4.0 : setup.profile.k == 12 ? 3.5 : setup.profile.k == 18 ? 3.5 : 4.5;
    uint64_t state = 7;
    Random random(5);
    const int frames = 10;
    int errors = 0;
    long corrected = 0;
    int stage_mismatches = 0;
    tested++;

    for (int f = 0; f < frames; f++) {
      std::vector<uint8_t> info = random_info(random, user);
      std::vector<uint8_t> packed(size_t(bits + 7) / 8);
      hv_encode(&setup.build, &setup.profile, length, shorten, info.data(), packed.data());
      std::vector<int8_t> llr(bits);
      hv_awgn_llr(&state, ebn0, rate, packed.data(), int(bits), llr.data());

      std::vector<uint8_t> decoded(size_t(user + 7) / 8 + 1);
      hv_frame_status status;
      hv_decode(&setup.build, &setup.profile, length, shorten, llr.data(), decoded.data(), &status);
      bool wrong = !same_bits(decoded, info, user);
      errors += wrong;
      corrected += status.corrected_ones + status.corrected_zeros;
      if (!wrong && status.uncorrectable) stage_mismatches++;

      // The decoder is twelve stages of hv_stage_frame and the decisions
      if (f == 0) {
        std::vector<uint8_t> forced = forced_flags(layout, length, user);
        std::vector<int8_t> posterior(bits);
        for (long n = 0; n < bits; n++)
          posterior[size_t(n)] = forced[size_t(n)] ? 127 : int8_t(std::max<int>(llr[size_t(n)], -15));
        std::vector<hv_check_record> old_records(length), new_records(length);
        std::vector<int8_t> next(bits);
        for (int n = 0; n < 12; n++) {
          hv_stage_frame(&setup.build, &setup.profile, length, shorten, posterior.data(),
                         n ? old_records.data() : nullptr, next.data(), new_records.data());
          posterior.swap(next);
          old_records.swap(new_records);
        }
        std::vector<uint8_t> hard(size_t(bits + 7) / 8, 0);
        long ones = 0, zeros = 0;
        for (long n = 0; n < bits; n++) {
          int decision = posterior[size_t(n)] < 0;
          int channel = !forced[size_t(n)] && llr[size_t(n)] < 0;
          if (decision) hard[size_t(n >> 3)] |= uint8_t(1u << (n & 7));
          ones += channel && !decision;
          zeros += !channel && decision;
        }
        bool same = true;
        for (long b = 0; b < user; b++) {
          long symbol = b / layout.info_per_slot * layout.symbols + layout.info_symbol[size_t(b % layout.info_per_slot)];
          same = same && ((hard[size_t(symbol >> 3)] >> (symbol & 7)) & 1) == ((decoded[size_t(b >> 3)] >> (b & 7)) & 1);
        }
        checker.expect(same, setup.name + ": decoder equals twelve stages");
        std::vector<uint8_t> values = unpack(hard, bits);
        checker.expect_equal(status.syndrome_weight, unsatisfied_checks(setup, layout, length, values),
                             setup.name + ": syndrome weight of the decisions");
        checker.expect(status.corrected_ones == ones && status.corrected_zeros == zeros,
                       setup.name + ": corrected counts of the decisions");

        // Soft values of the same posteriors at every SHIFT, with the rule written out again
        for (int shift = 0; shift <= 4; shift++) {
          std::string name = setup.name + " SHIFT " + std::to_string(shift);
          hv_profile profile = setup.profile;
          profile.shift = shift;
          std::vector<uint8_t> info(size_t(user + 7) / 8 + 1);
          std::vector<int8_t> soft(size_t(user), 99);
          std::vector<int8_t> final_posterior(bits);
          hv_frame_status soft_status;
          hv_decode_soft(&setup.build, &profile, length, shorten, llr.data(), info.data(), final_posterior.data(),
                         soft.data(), &soft_status);
          checker.expect(final_posterior == posterior, name + ": posteriors after stage 11");
          checker.expect(same_bits(info, decoded, user), name + ": same decisions");
          int mismatches = 0;
          for (long b = 0; b < user; b++) {
            long symbol = b / layout.info_per_slot * layout.symbols + layout.info_symbol[size_t(b % layout.info_per_slot)];
            int value = posterior[size_t(symbol)];
            int magnitude = std::min((value < 0 ? -value : value) / (1 << shift), 7);
            mismatches += soft[size_t(b)] != (value < 0 ? -magnitude : magnitude);
          }
          checker.expect_equal(mismatches, 0, name + ": soft values of the information bits");
        }
      }
    }
    if (!irregular) {
      checker.expect(errors <= 1, setup.name + ": " + std::to_string(errors) + " of " + std::to_string(frames) +
                                      " frames wrong at " + std::to_string(ebn0) + " dB");
      checker.expect(corrected > 0, setup.name + ": the channel made errors that were corrected");
      checker.expect_equal(stage_mismatches, 0, setup.name + ": a correct frame has zero syndrome");
    }
  }
  checker.expect(tested > 0, "noisy decode: a profile of the full build");
}

}  // namespace selftest
}  // namespace hv
