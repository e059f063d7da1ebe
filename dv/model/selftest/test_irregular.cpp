// Absent entries, and regular profiles against digests of earlier results
#include "selftest.h"

#include <algorithm>
#include <cstring>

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

}  // namespace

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
