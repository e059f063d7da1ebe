// Table parsing, rules and frame geometry
#include "selftest.h"

#include <string>

namespace hv {
namespace selftest {
namespace {

int rule_of(const TableFields &fields, int layout = 0) {
  hv_build build;
  hv_build_default(&build, layout);
  uint32_t words[32];
  table_words(fields, words);
  hv_profile profile;
  return hv_profile_from_words(&build, words, &profile);
}

}  // namespace

void test_rules(Checker &checker) {
  TableFields base = small_table();
  checker.expect_equal(rule_of(base), 0, "hand-made table is legal");
  checker.expect_equal(rule_of(base, 1), 1, "hand-made table in the layout build: rotation 23 is not below delta 8");

  // Fields land where the table words put them
  {
    TableFields fields = base;
    fields.offset = 5;
    fields.mother_delay[2][4] = 27 + 3 * 32;
    fields.rotation[2][5] = 17;
    fields.rotation[1][23] = 31;
    hv_build build;
    hv_build_default(&build, 0);
    uint32_t words[32];
    table_words(fields, words);
    hv_profile profile;
    checker.expect_equal(hv_profile_from_words(&build, words, &profile), 0, "fields: rule");
    checker.expect_equal(profile.k, 6, "fields: K");
    checker.expect_equal(profile.modulus, 32, "fields: M");
    checker.expect_equal(profile.offset, 5, "fields: offset");
    checker.expect_equal(profile.shift, 0, "fields: SHIFT");
    checker.expect_equal(profile.delay[2][4], 27, "fields: mother delay reduced modulo M");
    checker.expect_equal(profile.delay[1][1], 26, "fields: delay (1, 1)");
    checker.expect_equal(profile.rotation[0][1], 23, "fields: rotation (0, 1)");
    checker.expect_equal(profile.rotation[2][5], 17, "fields: rotation (2, 5)");
    checker.expect_equal(profile.rotation[1][23], 31, "fields: rotation (1, 23)");
  }
  {
    // Word 1 holds bytes 4..7, that is e(0, 0) to e(0, 3); word 19 bits 9:5 hold r(0, 1)
    uint32_t words[32] = {};
    words[0] = 0x00020231;  // enabled, K = 24, M = 2, offset 2
    words[1] = 0x04030201;
    words[19] = 0x3u << 5;
    hv_build build;
    hv_build_default(&build, 0);
    hv_profile profile;
    hv_profile_from_words(&build, words, &profile);
    checker.expect_equal(profile.k, 24, "word layout: K");
    checker.expect_equal(profile.offset, 2, "word layout: offset");
    checker.expect_equal(profile.shift, 0, "word layout: SHIFT");
    checker.expect_equal(profile.delay[0][0], 1, "word layout: byte 4");
    checker.expect_equal(profile.delay[0][3], 0, "word layout: byte 7 reduced");
    checker.expect_equal(profile.rotation[0][1], 3, "word layout: rotation entry 1");
  }

  // Rule 1, supported
  {
    TableFields fields = base;
    fields.modulus = 1;
    checker.expect_equal(rule_of(fields), 1, "rule 1: M = 1");
    fields.modulus = 65;
    checker.expect_equal(rule_of(fields), 1, "rule 1: M = 65");
    fields.modulus = 64;
    checker.expect_equal(rule_of(fields), 0, "rule 1: M = 64");
    fields.modulus = 0;
    checker.expect_equal(rule_of(fields), 1, "rule 1: M = 0");
  }
  {
    TableFields fields = base;
    fields.rotation[2][5] = 24;
    checker.expect_equal(rule_of(fields), 1, "rule 1: rotation equal to delta");
    fields.rotation[2][5] = 23;
    checker.expect_equal(rule_of(fields), 0, "rule 1: rotation delta - 1");
    fields.rotation[2][6] = 31;
    fields.mother_delay[0][6] = 7;
    checker.expect_equal(rule_of(fields), 0, "entries of columns k >= K are ignored");
  }
  {
    TableFields fields;
    fields.ksel = 2;
    fields.modulus = 20;
    checker.expect_equal(rule_of(fields, 1), 1, "rule 1: K = 18 in the layout build");
    fields.ksel = 0;
    fields.modulus = 33;
    checker.expect_equal(rule_of(fields, 1), 1, "rule 1: M = 33 in the layout build");
  }
  {
    TableFields fields = base;
    fields.modulus = 1;
    fields.mother_delay[0][3] = 13;
    checker.expect_equal(rule_of(fields), 1, "rules 1 and 2 broken report 1");
  }
  {
    // SHIFT is word 0 bits 22:20
    hv_build build;
    hv_build_default(&build, 0);
    uint32_t words[32];
    hv_profile profile;
    TableFields fields = base;
    for (int shift = 0; shift < 8; shift++) {
      fields.shift = shift;
      table_words(fields, words);
      checker.expect_equal(words[0] >> 20 & 7, shift, "SHIFT " + std::to_string(shift) + ": word 0 bits 22:20");
      int rule = hv_profile_from_words(&build, words, &profile);
      checker.expect_equal(profile.shift, shift, "SHIFT " + std::to_string(shift) + ": parsed");
      checker.expect_equal(rule, shift <= 4 ? 0 : 1, "rule 1: SHIFT " + std::to_string(shift));
    }
    fields.shift = 5;
    fields.mother_delay[1][0] = 5;
    checker.expect_equal(rule_of(fields), 1, "rules 1 (SHIFT 5) and 3 broken report 1");
    fields.shift = 7;
    fields.enable = 0;
    checker.expect_equal(rule_of(fields), 0, "SHIFT 7 in a disabled profile is not checked");
    fields = base;
    fields.shift = 4;
    fields.ksel = 2;
    fields.modulus = 20;
    checker.expect_equal(rule_of(fields, 1), 1, "rule 1: K = 18 in the layout build with SHIFT 4");
  }
  {
    // GATE is word 0 bit 24 and no rule looks at it
    hv_build build;
    hv_build_default(&build, 0);
    uint32_t words[32];
    hv_profile profile;
    TableFields fields = base;
    for (int gate = 0; gate < 2; gate++) {
      fields.gate = gate;
      table_words(fields, words);
      checker.expect_equal(words[0] >> 24 & 1, gate, "GATE " + std::to_string(gate) + ": word 0 bit 24");
      checker.expect_equal(hv_profile_from_words(&build, words, &profile), 0, "GATE " + std::to_string(gate) + ": legal");
      checker.expect_equal(profile.gate, gate, "GATE " + std::to_string(gate) + ": parsed");
      checker.expect(profile.k == 6 && profile.modulus == 32 && profile.offset == 1 && profile.shift == 0,
                     "GATE " + std::to_string(gate) + ": other fields");
    }
    fields.modulus = 1;
    checker.expect_equal(rule_of(fields), 1, "rule 1 with GATE set");
    words[0] = 0x01000000;
    hv_profile_from_words(&build, words, &profile);
    checker.expect(profile.gate == 1 && profile.enabled == 0, "GATE parsed in a disabled profile");
  }

  // Rule 2, parity
  {
    TableFields fields = base;
    fields.mother_delay[0][3] = 17;
    checker.expect_equal(rule_of(fields), 2, "rule 2: e(0, p0) nonzero");
    fields = base;
    fields.mother_delay[2][4] = 0;
    checker.expect_equal(rule_of(fields), 2, "rule 2: e(2, p1) zero");
    fields = base;
    fields.mother_delay[1][3] = 64;
    checker.expect_equal(rule_of(fields), 2, "rule 2: mother delay 64 reduces to zero");
    fields = base;
    fields.mother_delay[0][3] = 32 * 7;
    checker.expect_equal(rule_of(fields), 0, "rule 2: mother delay 224 reduces to zero");
  }

  // Rule 3, spacing
  {
    TableFields fields = base;
    fields.mother_delay[1][0] = 5;
    checker.expect_equal(rule_of(fields), 3, "rule 3: nonzero delay below 12");
    fields = base;
    fields.mother_delay[2][0] = 22;
    checker.expect_equal(rule_of(fields), 3, "rule 3: delays 13 and 22");
    fields = base;
    fields.mother_delay[2][0] = 25 + 32;
    checker.expect_equal(rule_of(fields), 4, "rule 3 holds for 13 and 25, rule 4 does not");
    fields = base;
    fields.mother_delay[2][0] = 17;
    checker.expect_equal(rule_of(fields), 3, "rules 3 and 4 broken report 3");
  }

  // Rule 4, banking
  {
    TableFields fields = base;
    fields.modulus = 64;
    fields.mother_delay[0][0] = 16;
    fields.mother_delay[1][0] = 29;
    fields.mother_delay[2][0] = 42;
    checker.expect_equal(rule_of(fields), 4, "rule 4: nonzero delay in class 0");
    fields.mother_delay[0][0] = 0;
    checker.expect_equal(rule_of(fields), 0, "rule 4: delays 0, 29 and 42");
    fields.mother_delay[0][0] = 55;
    checker.expect_equal(rule_of(fields), 0, "rule 4: delays 55, 29 and 42");
    fields.mother_delay[0][0] = 12;
    checker.expect_equal(rule_of(fields), 4, "rule 4: delay 12");
  }

  // Absent entries. Columns 3, 4 and 5 are the parity columns p0, p1 and p2 of K = 6.
  {
    TableFields fields = base;
    fields.rotation[1][0] = 31;
    fields.rotation[2][4] = 31;
    fields.rotation[0][5] = 31;
    checker.expect_equal(rule_of(fields), 0, "absent: degree-2 columns, parity columns among them");
    fields.rotation[0][1] = 24;
    checker.expect_equal(rule_of(fields), 1, "rule 1: rotation 24 at delta 24");
    for (int rotation = 25; rotation <= 30; rotation++) {
      fields.rotation[0][1] = rotation;
      checker.expect_equal(rule_of(fields), 1, "rule 1: rotation " + std::to_string(rotation) + " at delta 24");
    }
    fields.rotation[0][1] = 31;
    checker.expect_equal(rule_of(fields), 0, "rule 1: rotation 31 marks an absent entry");
  }
  {
    // Layout build K = 24, delta 2, parity columns 7, 15 and 23
    TableFields fields;
    fields.ksel = 3;
    for (int k = 0; k < 24; k++) {
      fields.mother_delay[0][k] = k == 15 || k == 23 ? 13 : 0;
      fields.mother_delay[1][k] = k == 15 ? 0 : k == 23 ? 26 : 13;
      fields.mother_delay[2][k] = k == 15 ? 26 : k == 23 ? 0 : 26;
    }
    fields.rotation[0][0] = 1;
    checker.expect_equal(rule_of(fields, 1), 0, "layout K = 24: rotation 1 at delta 2");
    fields.rotation[0][0] = 2;
    checker.expect_equal(rule_of(fields, 1), 1, "layout K = 24: rotation 2 at delta 2");
    fields.rotation[0][0] = 30;
    checker.expect_equal(rule_of(fields, 1), 1, "layout K = 24: rotation 30 at delta 2");
    fields.rotation[0][0] = 31;
    checker.expect_equal(rule_of(fields, 1), 0, "layout K = 24: rotation 31 at delta 2");
  }

  // Rule 5, present
  for (int i = 0; i < HV_ROWS; i++) {
    TableFields fields = base;
    fields.rotation[i][3 + i] = 31;
    std::string entry = "(" + std::to_string(i) + ", p" + std::to_string(i) + ")";
    checker.expect_equal(rule_of(fields), 5, "rule 5: parity entry " + entry + " absent");
  }

  // Rule 6, column
  {
    TableFields fields = base;
    fields.rotation[0][0] = 31;
    fields.rotation[2][0] = 31;
    checker.expect_equal(rule_of(fields), 6, "rule 6: information column with one present entry");
    fields = base;
    fields.rotation[1][5] = 31;
    fields.rotation[0][5] = 31;
    checker.expect_equal(rule_of(fields), 6, "rule 6: parity column with one present entry");
    for (int j = 0; j < HV_ROWS; j++) fields.rotation[j][2] = 31;
    checker.expect_equal(rule_of(fields), 6, "rule 6: column with no present entry");
    fields.rotation[0][3] = 31;
    checker.expect_equal(rule_of(fields), 5, "rules 5 and 6 broken report 5");
  }

  // Rule 7, row
  {
    TableFields fields = base;
    for (int k = 0; k < 6; k++)
      if (k != 5) fields.rotation[2][k] = 31;
    checker.expect_equal(rule_of(fields), 7, "rule 7: check row 2 with one present column");
    fields.rotation[0][0] = 31;
    checker.expect_equal(rule_of(fields), 6, "rules 6 and 7 broken report 6");
    fields.rotation[0][0] = 5;
    fields.rotation[2][1] = 0;
    checker.expect_equal(rule_of(fields), 0, "rule 7: check row 2 with two present columns");
    fields = base;
    for (int k = 0; k < 6; k++)
      if (k != 5) fields.rotation[2][k] = 31;
    fields.rotation[2][6] = 0;
    fields.mother_delay[2][6] = 13;
    checker.expect_equal(rule_of(fields), 7, "rule 7: columns k >= K do not count");
  }

  // Rules 2 to 4 still hold for the delays of absent entries
  {
    TableFields fields = base;
    fields.rotation[1][3] = 31;
    fields.mother_delay[1][3] = 0;
    checker.expect_equal(rule_of(fields), 2, "rule 2: absent entry (1, p0) with delay 0");
    fields = base;
    fields.rotation[1][0] = 31;
    fields.mother_delay[1][0] = 5;
    checker.expect_equal(rule_of(fields), 3, "rule 3: absent entry with delay 5");
    fields = base;
    fields.rotation[2][0] = 31;
    fields.mother_delay[2][0] = 25;
    checker.expect_equal(rule_of(fields), 4, "rule 4: absent entry in the class of another");
    fields.rotation[0][3] = 31;
    checker.expect_equal(rule_of(fields), 4, "rules 4 and 5 broken report 4");
    fields = base;
    fields.rotation[2][0] = 30;
    fields.rotation[0][3] = 31;
    checker.expect_equal(rule_of(fields), 1, "rules 1 and 5 broken report 1");
  }

  // Only enabled profiles are checked
  {
    TableFields fields = base;
    fields.mother_delay[0][3] = 17;
    fields.enable = 0;
    checker.expect_equal(rule_of(fields), 0, "a disabled profile is not checked");
  }
}

void test_profile_files(Checker &checker, const std::vector<TestProfile> &profiles) {
  for (const TestProfile &file : profiles) {
    hv_build build;
    hv_build_default(&build, layout_image(file));
    hv_profile profile;
    checker.expect_equal(hv_profile_from_words(&build, file.words, &profile), 0,
                         file.name + ": rule of " + (layout_image(file) ? "the layout build" : "the full build"));
    checker.expect(profile.enabled != 0, file.name + " is enabled");
  }
}

void test_geometry(Checker &checker) {
  hv_build build;
  hv_build_default(&build, 0);
  uint32_t words[32];
  hv_profile profile;
  TableFields fields = small_table();
  table_words(fields, words);
  hv_profile_from_words(&build, words, &profile);

  int data = 0, info = 0, user = 0;
  checker.expect_equal(hv_frame_geometry(&build, &profile, 100, 0, &data, &info, &user), 0, "N = 100 valid");
  checker.expect_equal(data, 69, "N = 100, m_s = 31: D");
  checker.expect_equal(info, 72, "K = 6: k_slot");
  checker.expect_equal(user, 69 * 72, "N = 100: B");
  checker.expect_equal(hv_frame_geometry(&build, &profile, 100, 5, &data, &info, &user), 0, "S = 5 valid");
  checker.expect_equal(user, 69 * 72 - 5, "S = 5: B");
  checker.expect_equal(hv_frame_geometry(&build, &profile, 100, 69 * 72, &data, &info, &user), 0,
                       "S = D * k_slot valid");
  checker.expect_equal(user, 0, "S = D * k_slot: B");
  checker.expect(hv_frame_geometry(&build, &profile, 100, 69 * 72 + 1, &data, &info, &user) != 0,
                 "S = D * k_slot + 1 invalid");
  checker.expect(hv_frame_geometry(&build, &profile, 31, 0, &data, &info, &user) != 0, "N = 31 invalid");
  checker.expect_equal(hv_frame_geometry(&build, &profile, 32, 0, &data, &info, &user), 0, "N = 32 valid");
  checker.expect_equal(user, 72, "N = 32, m_s = 31: one data slot");
  checker.expect_equal(hv_frame_geometry(&build, &profile, 4096, 0, &data, &info, &user), 0, "N = 4096 valid");
  checker.expect(hv_frame_geometry(&build, &profile, 4097, 0, &data, &info, &user) != 0, "N = 4097 invalid");

  hv_profile disabled = profile;
  disabled.enabled = 0;
  checker.expect(hv_frame_geometry(&build, &disabled, 100, 0, &data, &info, &user) != 0,
                 "disabled profile invalid");

  hv_build plain = build;
  plain.shortening = 0;
  checker.expect(hv_frame_geometry(&plain, &profile, 100, 1, &data, &info, &user) != 0,
                 "S = 1 without shortening invalid");
  checker.expect_equal(hv_frame_geometry(&plain, &profile, 100, 0, &data, &info, &user), 0,
                       "S = 0 without shortening valid");

  // K = 12: information bit 84 of a slot is symbol 96
  {
    hv_profile wide = profile;
    wide.k = 12;
    int length = 40;
    int shorten = (length - 31) * 108 - 84;
    uint8_t mask[HV_MAX_SYMBOLS];
    hv_forced_mask(&build, &wide, length, shorten, 0, mask);
    checker.expect_equal(mask[83], 0, "K = 12, B = 84: symbol 83 free");
    checker.expect_equal(mask[84] + mask[95], 0, "K = 12: symbols 84 and 95 are parity");
    checker.expect_equal(mask[96], 1, "K = 12, B = 84: symbol 96 forced");
    checker.expect_equal(mask[143], 0, "K = 12: symbol 143 is parity");
    hv_forced_mask(&build, &wide, length, shorten, 1, mask);
    checker.expect_equal(mask[0], 1, "K = 12, B = 84: slot 1 forced");
  }

  // Layout build: parity columns of K = 24 are 7, 15 and 23, delta 2
  {
    hv_build layout;
    hv_build_default(&layout, 1);
    hv_profile wide = profile;
    wide.k = 24;
    uint8_t mask[HV_MAX_SYMBOLS];
    hv_forced_mask(&layout, &wide, 40, 0, 39, mask);
    int forced = 0;
    for (int s = 0; s < 48; s++) forced += mask[s];
    checker.expect_equal(forced, 42, "layout K = 24: tail slot forces k_slot symbols");
    checker.expect_equal(mask[14] + mask[15] + mask[30] + mask[31] + mask[46] + mask[47], 0,
                         "layout K = 24: parity symbols");
  }
}

}  // namespace selftest
}  // namespace hv
