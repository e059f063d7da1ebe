// Self-tests of the reference model
#ifndef HV_SELFTEST_H
#define HV_SELFTEST_H

#include "../hv_model.h"

#include <cstdint>
#include <string>
#include <vector>

namespace hv {
namespace selftest {

class Checker {
 public:
  void expect(bool ok, const std::string &name);
  void expect_equal(long actual, long expected, const std::string &name);
  int passed() const { return passed_; }
  int failed() const { return failed_; }

 private:
  int passed_ = 0;
  int failed_ = 0;
};

struct TestProfile {
  std::string name;
  uint32_t words[32];
};

// Table image built from fields, every entry of a column k >= K left zero
struct TableFields {
  int enable = 1;
  int ksel = 0;
  int modulus = 32;
  int offset = 1;
  int shift = 0;
  int gate = 0;
  int mother_delay[HV_ROWS][HV_MAX_COLUMNS] = {};
  int rotation[HV_ROWS][HV_MAX_COLUMNS] = {};
};

// Images named layout_*.hex are for the layout build, all others for the full build
bool layout_image(const TestProfile &profile);

void table_words(const TableFields &fields, uint32_t words[32]);

// Legal K = 6 table of the full build used by the hand-worked cases
TableFields small_table();

// Splitmix64 stream for test data
class Random {
 public:
  explicit Random(uint64_t seed) : state_(seed) {}
  uint64_t next();
  int below(int limit) { return int(next() % uint64_t(limit)); }

 private:
  uint64_t state_;
};

bool run(const std::string &cases_directory);

// Irregular images made from our own regular ones by marking entries absent under rules 5 to 7
std::vector<TestProfile> irregular_variants(const std::vector<TestProfile> &profiles);

void test_rules(Checker &checker);
void test_profile_files(Checker &checker, const std::vector<TestProfile> &profiles);
void test_geometry(Checker &checker);
void test_frames(Checker &checker, const std::vector<TestProfile> &profiles);
void test_short_frames(Checker &checker, const std::vector<TestProfile> &profiles);
void test_arithmetic(Checker &checker);
void test_soft_values(Checker &checker);
void test_channel(Checker &checker);
void test_noisy_decode(Checker &checker, const std::vector<TestProfile> &profiles);
void test_reference_stage(Checker &checker, const std::vector<TestProfile> &profiles);
void test_regular_digests(Checker &checker, const std::vector<TestProfile> &profiles);
void test_settling(Checker &checker);
void test_gating(Checker &checker, const std::vector<TestProfile> &profiles);
void test_bond(Checker &checker);

}  // namespace selftest
}  // namespace hv

#endif
