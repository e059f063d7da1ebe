// Self-test runner
#include "selftest.h"

#include "../hv_files.h"

#include <algorithm>
#include <cstdio>
#include <dirent.h>

namespace hv {
namespace selftest {

void Checker::expect(bool ok, const std::string &name) {
  if (ok) {
    passed_++;
    return;
  }
  failed_++;
  std::printf("FAIL %s\n", name.c_str());
}

void Checker::expect_equal(long actual, long expected, const std::string &name) {
  expect(actual == expected,
         name + " (got " + std::to_string(actual) + ", expected " + std::to_string(expected) + ")");
}

uint64_t Random::next() {
  uint64_t z = (state_ += 0x9e3779b97f4a7c15ULL);
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ULL;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebULL;
  return z ^ (z >> 31);
}

bool layout_image(const TestProfile &profile) {
  size_t slash = profile.name.find_last_of('/');
  return profile.name.compare(slash == std::string::npos ? 0 : slash + 1, 7, "layout_") == 0;
}

void table_words(const TableFields &fields, uint32_t words[32]) {
  for (int n = 0; n < 32; n++) words[n] = 0;
  words[0] = uint32_t(fields.enable & 1) | uint32_t(fields.ksel & 3) << 4 | uint32_t(fields.modulus & 0x7f) << 8 |
             uint32_t(fields.offset & 7) << 16 | uint32_t(fields.shift & 7) << 20 | uint32_t(fields.gate & 1) << 24;
  for (int j = 0; j < HV_ROWS; j++) {
    for (int k = 0; k < HV_MAX_COLUMNS; k++) {
      int byte = 4 + HV_MAX_COLUMNS * j + k;
      words[byte / 4] |= uint32_t(fields.mother_delay[j][k] & 0xff) << (8 * (byte % 4));
      int entry = HV_MAX_COLUMNS * j + k;
      words[19 + entry / 6] |= uint32_t(fields.rotation[j][k] & 0x1f) << (5 * (entry % 6));
    }
  }
}

TableFields small_table() {
  // Columns 3, 4 and 5 are the parity columns of K = 6
  static const int delays[HV_ROWS][6] = {
      {0, 0, 0, 0, 14, 13},
      {13, 26, 15, 13, 0, 26},
      {26, 13, 30, 30, 27, 0},
  };
  TableFields fields;
  for (int j = 0; j < HV_ROWS; j++)
    for (int k = 0; k < 6; k++) fields.mother_delay[j][k] = delays[j][k];
  fields.rotation[0][0] = 5;
  fields.rotation[0][1] = 23;
  return fields;
}

namespace {

std::vector<std::string> hex_files(const std::string &directory) {
  std::vector<std::string> names;
  DIR *dir = opendir(directory.c_str());
  if (!dir) return names;
  while (dirent *entry = readdir(dir)) {
    std::string name = entry->d_name;
    if (name.size() > 4 && name.compare(name.size() - 4, 4, ".hex") == 0) names.push_back(directory + "/" + name);
  }
  closedir(dir);
  std::sort(names.begin(), names.end());
  return names;
}

void report(const char *group, const Checker &checker, int passed_before, int failed_before) {
  std::printf("%-14s %5d passed, %d failed\n", group, checker.passed() - passed_before,
              checker.failed() - failed_before);
}

}  // namespace

bool run(const std::string &cases_directory) {
  Checker checker;

  // Profiles under test
  std::vector<TestProfile> profiles;
  for (const char *folder : {"/profiles", "/model"}) {
    for (const std::string &path : hex_files(cases_directory + folder)) {
      TestProfile profile;
      profile.name = path.substr(cases_directory.size() + 1);
      std::string error;
      bool ok = read_profile_words(path, profile.words, &error);
      checker.expect(ok, "read " + profile.name + ": " + error);
      if (ok) profiles.push_back(profile);
    }
  }
  checker.expect(!profiles.empty(), "profile images found under " + cases_directory);
  std::vector<TestProfile> irregular = irregular_variants(profiles);
  checker.expect(!irregular.empty(), "irregular images made");
  profiles.insert(profiles.end(), irregular.begin(), irregular.end());

  struct Group {
    const char *name;
    void (*body)(Checker &, const std::vector<TestProfile> &);
  };
  const Group groups[] = {
      {"rules", [](Checker &c, const std::vector<TestProfile> &) { test_rules(c); }},
      {"profile files", test_profile_files},
      {"geometry", [](Checker &c, const std::vector<TestProfile> &) { test_geometry(c); }},
      {"arithmetic", [](Checker &c, const std::vector<TestProfile> &) { test_arithmetic(c); }},
      {"soft values", [](Checker &c, const std::vector<TestProfile> &) { test_soft_values(c); }},
      {"frames", test_frames},
      {"short frames", test_short_frames},
      {"channel", [](Checker &c, const std::vector<TestProfile> &) { test_channel(c); }},
      {"noisy decode", test_noisy_decode},
      {"reference stage", test_reference_stage},
      {"regular digests", test_regular_digests},
      {"settling", [](Checker &c, const std::vector<TestProfile> &) { test_settling(c); }},
      {"gating", test_gating},
      {"bond", [](Checker &c, const std::vector<TestProfile> &) { test_bond(c); }},
  };
  for (const Group &group : groups) {
    int passed = checker.passed();
    int failed = checker.failed();
    group.body(checker, profiles);
    report(group.name, checker, passed, failed);
  }

  std::printf("%d passed, %d failed\n", checker.passed(), checker.failed());
  return checker.failed() == 0;
}

}  // namespace selftest
}  // namespace hv
