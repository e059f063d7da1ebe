// Absent entries, and regular profiles against digests of earlier results
#include "selftest.h"

#include <algorithm>
#include <cstdlib>
#include <cstring>
#include <string>
#include <utility>

namespace hv {
namespace selftest {
namespace {

class Digest {
 public:
  void add(const void *data, size_t size) {
    const uint8_t *bytes = static_cast<const uint8_t *>(data);
    for (size_t n = 0; n < size; n++) value_ = (value_ ^ bytes[n]) * 0x100000001b3ULL;
  }
  void add(long number) { add(&number, sizeof number); }
  uint64_t value() const { return value_; }

 private:
  uint64_t value_ = 0xcbf29ce484222325ULL;
};

void random_records(Random &random, const hv_build &build, const hv_profile &profile,
                    std::vector<hv_check_record> &records) {
  for (auto &record : records) {
    std::memset(&record, 0, sizeof record);
    for (int j = 0; j < HV_ROWS; j++) {
      for (int s = 0; s < build.symbols; s++) record.sign[j][s] = uint8_t(random.below(2));
      for (int d = 0; d < build.symbols / profile.k; d++) {
        int low = random.below(32);
        record.min1[j][d] = uint8_t(low);
        record.min2[j][d] = uint8_t(low + random.below(32 - low));
        record.position[j][d] = uint8_t(random.below(profile.k));
        record.parity[j][d] = uint8_t(random.below(2));
      }
    }
  }
}

// Encoder, one stage from arbitrary records, and the whole decoder on a noisy frame
uint64_t frame_digest(const hv_build &build, const hv_profile &profile) {
  Random random(23);
  int memory = profile.modulus - 1;
  int length = std::max(32, memory + 1) + 40;
  int shorten = 17;
  int info_per_slot = build.symbols - 3 * (build.symbols / profile.k);
  long user = long(length - memory) * info_per_slot - shorten;
  long bits = long(length) * build.symbols;
  Digest digest;

  std::vector<uint8_t> info(size_t(user + 7) / 8 + 1, 0);
  for (auto &byte : info) byte = uint8_t(random.next());
  std::vector<uint8_t> code(size_t(bits + 7) / 8);
  hv_encode(&build, &profile, length, shorten, info.data(), code.data());
  digest.add(code.data(), code.size());

  std::vector<int8_t> posterior(static_cast<size_t>(bits));
  for (auto &value : posterior) value = int8_t(random.below(255) - 127);
  std::vector<hv_check_record> records(static_cast<size_t>(length));
  random_records(random, build, profile, records);
  std::vector<int8_t> next(static_cast<size_t>(bits));
  std::vector<hv_check_record> next_records(static_cast<size_t>(length));
  hv_stage_frame(&build, &profile, length, shorten, posterior.data(), records.data(), next.data(), next_records.data());
  digest.add(next.data(), next.size());
  digest.add(next_records.data(), next_records.size() * sizeof(hv_check_record));
  hv_stage_frame(&build, &profile, length, shorten, posterior.data(), nullptr, next.data(), next_records.data());
  digest.add(next.data(), next.size());
  digest.add(next_records.data(), next_records.size() * sizeof(hv_check_record));

  // Integer noise, so that no floating-point library enters the digest
  std::vector<int8_t> llr(static_cast<size_t>(bits));
  for (long n = 0; n < bits; n++) {
    int value = (((code[size_t(n >> 3)] >> (n & 7)) & 1) ? -6 : 6) + random.below(15) - 7;
    llr[size_t(n)] = int8_t(std::max(value, -16));
  }
  std::vector<uint8_t> decoded(size_t(user + 7) / 8 + 1, 0);
  std::vector<int8_t> soft(static_cast<size_t>(user));
  hv_frame_status status;
  hv_decode_soft(&build, &profile, length, shorten, llr.data(), decoded.data(), next.data(), soft.data(), &status);
  digest.add(decoded.data(), decoded.size());
  digest.add(next.data(), next.size());
  digest.add(soft.data(), soft.size());
  digest.add(status.syndrome_weight);
  digest.add(status.corrected_ones);
  digest.add(status.corrected_zeros);
  return digest.value();
}

int parity_of(int columns, int groups, int row) { return columns / groups * (groups - 2 + row) - 1; }

int rotation_field(const uint32_t words[32], int row, int column) {
  int entry = HV_MAX_COLUMNS * row + column;
  return int(words[19 + entry / 6] >> (5 * (entry % 6)) & 31);
}

void set_rotation(uint32_t words[32], int row, int column, int value) {
  int entry = HV_MAX_COLUMNS * row + column;
  words[19 + entry / 6] &= ~(31u << (5 * (entry % 6)));
  words[19 + entry / 6] |= uint32_t(value & 31) << (5 * (entry % 6));
}

int columns_of(const uint32_t words[32]) { return 6 * (int(words[0] >> 4 & 3) + 1); }

std::string base_name(const std::string &name) {
  size_t slash = name.find_last_of('/');
  std::string base = name.substr(slash == std::string::npos ? 0 : slash + 1);
  return base.size() > 4 && base.compare(base.size() - 4, 4, ".hex") == 0 ? base.substr(0, base.size() - 4) : base;
}

bool all_present(const uint32_t words[32]) {
  for (int j = 0; j < HV_ROWS; j++)
    for (int k = 0; k < columns_of(words); k++)
      if (rotation_field(words, j, k) == 31) return false;
  return true;
}

// One stage written again from the decoder arithmetic, one check at a time, with its settle verdict
struct ReferenceStage {
  int symbols, columns, delta, offset;
  const hv_profile &profile;
  std::vector<int> posterior;
  std::vector<uint8_t> forced;
  bool settled = true;

  ReferenceStage(const hv_build &build, const hv_profile &profile_in, int length, long user_bits)
      : symbols(build.symbols),
        columns(profile_in.k),
        delta(build.symbols / profile_in.k),
        offset(profile_in.offset),
        profile(profile_in),
        forced(size_t(length) * build.symbols, 0) {
    std::vector<int> information;
    for (int s = 0; s < symbols; s++) {
      int k = s / delta;
      bool parity = false;
      for (int i = 0; i < HV_ROWS; i++) parity = parity || k == parity_of(columns, build.lane_groups, i);
      if (!parity) information.push_back(s);
    }
    for (int t = 0; t < length; t++)
      for (size_t i = 0; i < information.size(); i++)
        if (long(t) * long(information.size()) + long(i) >= user_bits) forced[size_t(t) * symbols + information[i]] = 1;
  }

  int message(const hv_check_record &record, int row, int lane, int column) const {
    int minimum = column == record.position[row][lane] ? record.min2[row][lane] : record.min1[row][lane];
    int magnitude = std::max(minimum - offset, 0);
    return record.parity[row][lane] ^ record.sign[row][column * delta + lane] ? -magnitude : magnitude;
  }

  void check(int slot, int row, int lane, const hv_check_record *old_record, hv_check_record &record,
             std::vector<std::pair<long, int>> &writes) {
    std::vector<int> magnitude(size_t(columns), 31), sign(size_t(columns), 0), difference(size_t(columns), 0);
    std::vector<long> variable(size_t(columns), -1);
    for (int k = 0; k < columns; k++) {
      int rotation = profile.rotation[row][k];
      int y = slot - profile.delay[row][k];
      if (rotation == 31 || y < 0) continue;
      variable[size_t(k)] = long(y) * symbols + k * delta + (lane + rotation) % delta;
      int old_message = old_record ? message(*old_record, row, lane, k) : 0;
      difference[size_t(k)] = posterior[size_t(variable[size_t(k)])] - old_message;
      sign[size_t(k)] = difference[size_t(k)] < 0;
      magnitude[size_t(k)] = std::min(std::abs(difference[size_t(k)]), 31);
    }

    int position = int(std::min_element(magnitude.begin(), magnitude.end()) - magnitude.begin());
    int min2 = 31;
    int parity = 0;
    for (int k = 0; k < columns; k++) {
      if (k != position) min2 = std::min(min2, magnitude[size_t(k)]);
      parity ^= sign[size_t(k)];
      record.sign[row][k * delta + lane] = uint8_t(sign[size_t(k)]);
    }
    record.min1[row][lane] = uint8_t(magnitude[size_t(position)]);
    record.min2[row][lane] = uint8_t(min2);
    record.position[row][lane] = uint8_t(position);
    record.parity[row][lane] = uint8_t(parity);

    int decisions = 0;
    for (int k = 0; k < columns; k++) {
      if (variable[size_t(k)] < 0 || forced[size_t(variable[size_t(k)])]) continue;
      int value = std::min(std::max(difference[size_t(k)] + message(record, row, lane, k), -127), 127);
      writes.push_back({variable[size_t(k)], value});
      decisions ^= value < 0;
      if ((value < 0) != (posterior[size_t(variable[size_t(k)])] < 0)) settled = false;
    }
    if (decisions) settled = false;
  }

  void run(int length, const hv_check_record *old_records, hv_check_record *new_records) {
    settled = true;
    for (int x = 0; x < length; x++) {
      std::memset(&new_records[x], 0, sizeof new_records[x]);
      std::vector<std::pair<long, int>> writes;
      for (int j = 0; j < HV_ROWS; j++)
        for (int d = 0; d < delta; d++) check(x, j, d, old_records ? &old_records[x] : nullptr, new_records[x], writes);
      for (const auto &write : writes) posterior[size_t(write.first)] = write.second;
    }
  }
};

}  // namespace

void test_reference_stage(Checker &checker, const std::vector<TestProfile> &profiles) {
  Random random(47);
  int tested = 0;
  for (const TestProfile &file : profiles) {
    bool irregular = file.name.rfind("irregular/", 0) == 0;
    if (!irregular && file.name.rfind("model/", 0) != 0) continue;
    hv_build build;
    hv_build_default(&build, layout_image(file));
    hv_profile profile;
    if (hv_profile_from_words(&build, file.words, &profile) != 0) continue;
    tested += irregular;

    int memory = profile.modulus - 1;
    int length = std::max(32, memory + 1) + 7;
    int info_per_slot = build.symbols - 3 * (build.symbols / profile.k);
    long capacity = long(length - memory) * info_per_slot;
    long shorten = random.below(int(capacity) + 1);
    long bits = long(length) * build.symbols;

    // Arbitrary posteriors and records, the decoder's own posteriors and records at stage 1, and
    // stage 0 of a codeword, which settles
    Random codeword_random{uint64_t(length)};
    std::vector<uint8_t> info(size_t(capacity + 7) / 8 + 1);
    for (auto &byte : info) byte = uint8_t(codeword_random.next());
    std::vector<uint8_t> code(size_t(bits + 7) / 8);
    hv_encode(&build, &profile, length, int(shorten), info.data(), code.data());
    const char *round_names[] = {" arbitrary stage input", " stage 1 of a noisy frame", " stage 0 of a codeword"};
    for (int round = 0; round < 3; round++) {
      std::string name = file.name + round_names[round];
      ReferenceStage reference(build, profile, length, capacity - shorten);
      std::vector<int8_t> posterior(static_cast<size_t>(bits));
      for (size_t n = 0; n < posterior.size(); n++) {
        int sent = (code[n >> 3] >> (n & 7)) & 1;
        if (reference.forced[n])
          posterior[n] = 127;
        else if (round == 2)
          posterior[n] = int8_t(sent ? -15 : 15);
        else
          posterior[n] = int8_t(round ? random.below(31) - 15 : random.below(255) - 127);
      }
      std::vector<hv_check_record> records(static_cast<size_t>(length));
      std::vector<int8_t> next(static_cast<size_t>(bits));
      std::vector<hv_check_record> next_records(static_cast<size_t>(length));
      if (round == 1) {
        hv_stage_frame(&build, &profile, length, int(shorten), posterior.data(), nullptr, next.data(), records.data());
        posterior = next;
      } else if (round == 0) {
        random_records(random, build, profile, records);
      }
      const hv_check_record *old_records = round == 2 ? nullptr : records.data();

      int settles = hv_stage_frame_settle(&build, &profile, length, int(shorten), posterior.data(), old_records,
                                          next.data(), next_records.data());
      reference.posterior.assign(posterior.begin(), posterior.end());
      std::vector<hv_check_record> expected(static_cast<size_t>(length));
      reference.run(length, old_records, expected.data());

      bool same_posteriors = std::equal(next.begin(), next.end(), reference.posterior.begin());
      bool same_records = std::memcmp(next_records.data(), expected.data(), expected.size() * sizeof expected[0]) == 0;
      checker.expect(same_posteriors, name + ": posteriors equal the reference");
      checker.expect(same_records, name + ": records equal the reference");
      checker.expect_equal(settles, reference.settled, name + ": settle verdict equals the reference");
      if (round == 2) checker.expect_equal(settles, 1, name + ": settles");
    }
  }
  checker.expect(tested > 0, "reference stage: irregular images");
}

std::vector<TestProfile> irregular_variants(const std::vector<TestProfile> &profiles) {
  std::vector<TestProfile> variants;
  Random random(31);
  for (const TestProfile &file : profiles) {
    if (file.name.rfind("model/", 0) != 0 || !all_present(file.words)) continue;
    int columns = columns_of(file.words);
    int groups = layout_image(file) ? 3 : 6;
    int parity[HV_ROWS];
    for (int i = 0; i < HV_ROWS; i++) parity[i] = parity_of(columns, groups, i);
    auto is_parity = [&](int k) { return k == parity[0] || k == parity[1] || k == parity[2]; };
    std::vector<int> information;
    for (int k = 0; k < columns; k++)
      if (!is_parity(k)) information.push_back(k);
    std::string base = "irregular/" + base_name(file.name);

    // Every other information column loses one row, parity columns 0 and 2 one row each
    TestProfile columns_variant = file;
    columns_variant.name = base + " degree-2 columns";
    for (size_t n = 0; n < information.size(); n += 2)
      set_rotation(columns_variant.words, int(n / 2 % 3), information[n], 31);
    set_rotation(columns_variant.words, 1, parity[0], 31);
    set_rotation(columns_variant.words, 0, parity[2], 31);
    variants.push_back(columns_variant);

    // Check row 2 keeps its parity column and one information column
    TestProfile row_variant = file;
    row_variant.name = base + " row of two";
    for (int k = 0; k < columns; k++)
      if (k != parity[2] && k != information.back()) set_rotation(row_variant.words, 2, k, 31);
    variants.push_back(row_variant);

    // Check row 0 keeps its parity column and two information columns
    row_variant = file;
    row_variant.name = base + " row of three";
    for (int k = 0; k < columns; k++)
      if (k != parity[0] && k != information[0] && k != information[information.size() / 2])
        set_rotation(row_variant.words, 0, k, 31);
    variants.push_back(row_variant);

    // Random entries absent, at most one per column and never a parity entry
    TestProfile random_variant = file;
    random_variant.name = base + " random";
    for (int k = 0; k < columns; k++) {
      int row = random.below(5);
      if (row < HV_ROWS && !(is_parity(k) && parity[row] == k)) set_rotation(random_variant.words, row, k, 31);
    }
    variants.push_back(random_variant);
  }
  return variants;
}

void test_regular_digests(Checker &checker, const std::vector<TestProfile> &profiles) {
  // Digests of the model before absent entries were added. Regular frames must not change.
  const struct {
    const char *name;
    uint64_t digest;
  } expected[] = {
      {"model/k06.hex", 0xcd30edd9bd74c373ULL},
      {"model/k12.hex", 0xf2e95b507b438fccULL},
      {"model/k18.hex", 0x018dd0e44aded8b3ULL},
      {"model/k24.hex", 0x2fc52ecdb257d376ULL},
      {"model/layout_k06.hex", 0xc7ecc65fff83b21aULL},
      {"model/layout_k12.hex", 0x07b1db52f253a374ULL},
      {"model/layout_k24.hex", 0xd16acee829810172ULL},
  };

  for (const auto &item : expected) {
    auto file = std::find_if(profiles.begin(), profiles.end(),
                             [&](const TestProfile &profile) { return profile.name == item.name; });
    checker.expect(file != profiles.end(), std::string(item.name) + ": image found");
    if (file == profiles.end()) continue;
    hv_build build;
    hv_build_default(&build, layout_image(*file));
    hv_profile profile;
    checker.expect_equal(hv_profile_from_words(&build, file->words, &profile), 0, std::string(item.name) + ": legal");
    checker.expect(frame_digest(build, profile) == item.digest, std::string(item.name) + ": same results as before");
  }
}

}  // namespace selftest
}  // namespace hv
