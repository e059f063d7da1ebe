// Absent entries, and regular profiles against digests of earlier results
#include "selftest.h"

#include <algorithm>
#include <cstring>
#include <string>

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

}  // namespace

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
    for (size_t n = 0; n < information.size(); n += 2) set_rotation(columns_variant.words, int(n / 2 % 3), information[n], 31);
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
