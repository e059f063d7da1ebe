// Hand-worked stage cases and the channel
#include "selftest.h"

#include "../hv_channel.h"

#include <cmath>
#include <map>

namespace hv {
namespace selftest {
namespace {

// The small table has M = 32, offset 1, r(0, 0) = 5, r(0, 1) = 23 and every other rotation 0.
// Row 0 reads columns 0..3 of slot x, column 4 of x - 14 and column 5 of x - 13.
constexpr int kLength = 64;
constexpr int kSymbols = 144;

struct Stage {
  hv_build build;
  hv_profile profile;
  std::vector<int8_t> posterior_in = std::vector<int8_t>(kLength * kSymbols, 0);
  std::vector<int8_t> posterior_out = std::vector<int8_t>(kLength * kSymbols, 0);
  std::vector<hv_check_record> record_in = std::vector<hv_check_record>(kLength);
  std::vector<hv_check_record> record_out = std::vector<hv_check_record>(kLength);

  Stage() {
    hv_build_default(&build, 0);
    uint32_t words[32];
    table_words(small_table(), words);
    hv_profile_from_words(&build, words, &profile);
    for (auto &record : record_in) record = hv_check_record{};
  }

  void run(int shorten, bool first_stage) {
    hv_stage_frame(&build, &profile, kLength, shorten, posterior_in.data(), first_stage ? nullptr : record_in.data(),
                   posterior_out.data(), record_out.data());
  }
};

void expect_summary(Checker &checker, const hv_check_record &record, int row, int lane, int min1, int min2,
                    int position, int parity, const std::string &name) {
  checker.expect_equal(record.min1[row][lane], min1, name + ": min1");
  checker.expect_equal(record.min2[row][lane], min2, name + ": min2");
  checker.expect_equal(record.parity[row][lane], parity, name + ": parity");
  // Any tied column may be stored when min1 equals min2
  if (min1 < min2) checker.expect_equal(record.position[row][lane], position, name + ": position");
}

void expect_signs(Checker &checker, const hv_check_record &record, int row, int lane, const std::vector<int> &signs,
                  const std::string &name) {
  for (size_t k = 0; k < signs.size(); k++)
    checker.expect_equal(record.sign[row][k * 24 + lane], signs[k], name + ": sign of column " + std::to_string(k));
}

void expect_posteriors(Checker &checker, const Stage &stage, const std::map<int, int> &expected,
                       const std::string &name) {
  for (const auto &item : expected)
    checker.expect_equal(stage.posterior_out[size_t(item.first)], item.second,
                         name + ": posterior of symbol " + std::to_string(item.first));
}

}  // namespace

void test_arithmetic(Checker &checker) {
  // Stage 0 at check slot 0. Row 0 lane 0 reads symbols 5, 47, 48 and 72 of slot 0, and
  // columns 4 and 5 lie before the frame (31, sign 0). Lane 2 reads 7, 25, 50 and 74.
  // Every later check of these symbols holds two zero messages, so it adds nothing.
  {
    Stage stage;
    const std::map<int, int> input = {{5, 5}, {47, -3}, {48, 7}, {72, -9}, {7, 1}, {25, 2}, {50, -6}, {74, 4}};
    for (const auto &item : input) stage.posterior_in[size_t(item.first)] = int8_t(item.second);
    stage.run(0, true);

    const hv_check_record &record = stage.record_out[0];
    expect_summary(checker, record, 0, 0, 3, 5, 1, 0, "slot 0 lane 0");
    expect_signs(checker, record, 0, 0, {0, 1, 0, 1, 0, 0}, "slot 0 lane 0");
    expect_summary(checker, record, 0, 2, 1, 2, 0, 1, "slot 0 lane 2");
    expect_signs(checker, record, 0, 2, {0, 0, 1, 0, 0, 0}, "slot 0 lane 2");

    // Row 1 of slot 0 has one edge in the frame, column 4, so it receives min2 - offset = 30
    expect_summary(checker, record, 1, 0, 0, 31, 4, 0, "slot 0 row 1");
    expect_posteriors(checker, stage,
                      {{5, 7}, {47, -7}, {48, 9}, {72, -11}, {7, 0}, {25, 2}, {50, -6}, {74, 4}, {96, 30}, {143, 30}},
                      "stage 0");
    checker.expect_equal(stage.record_out[0].min1[0][23], 0, "lanes of zero posteriors");
  }

  // The same inputs with entry (0, 1) absent. Its edge is sign 0 and magnitude 31, and symbols 47
  // and 25 keep their posteriors because their other checks see zero messages.
  {
    Stage stage;
    TableFields fields = small_table();
    fields.rotation[0][1] = 31;
    uint32_t words[32];
    table_words(fields, words);
    checker.expect_equal(hv_profile_from_words(&stage.build, words, &stage.profile), 0, "absent (0, 1): legal");
    const std::map<int, int> input = {{5, 5}, {47, -3}, {48, 7}, {72, -9}, {7, 1}, {25, 2}, {50, -6}, {74, 4}};
    for (const auto &item : input) stage.posterior_in[size_t(item.first)] = int8_t(item.second);
    stage.run(0, true);

    const hv_check_record &record = stage.record_out[0];
    expect_summary(checker, record, 0, 0, 5, 7, 0, 1, "absent (0, 1) lane 0");
    expect_signs(checker, record, 0, 0, {0, 0, 0, 1, 0, 0}, "absent (0, 1) lane 0");
    expect_summary(checker, record, 0, 2, 1, 4, 0, 1, "absent (0, 1) lane 2");
    expect_signs(checker, record, 0, 2, {0, 0, 1, 0, 0, 0}, "absent (0, 1) lane 2");
    expect_posteriors(checker, stage, {{5, -1}, {47, -3}, {48, 3}, {72, -5}, {7, -2}, {25, 2}, {50, -6}, {74, 4}},
                      "absent (0, 1)");

    // Row 0 keeps columns 3 to 5, and only column 3 lies in the frame at slot 0. In lane 1 its
    // magnitude is 31 as well, so every edge ties and the lowest column, an absent one, is stored.
    TableFields sparse = small_table();
    sparse.rotation[0][0] = 31;
    sparse.rotation[0][1] = 31;
    sparse.rotation[0][2] = 31;
    table_words(sparse, words);
    checker.expect_equal(hv_profile_from_words(&stage.build, words, &stage.profile), 0, "row 0 of three: legal");
    stage.posterior_in[73] = 40;
    stage.run(0, true);
    expect_summary(checker, stage.record_out[0], 0, 0, 9, 31, 3, 1, "row 0 of three, slot 0");
    expect_signs(checker, stage.record_out[0], 0, 0, {0, 0, 0, 1, 0, 0}, "row 0 of three, slot 0");
    checker.expect_equal(stage.record_out[0].position[0][1], 0, "all edges at 31: position 0");
    checker.expect_equal(stage.record_out[0].min2[0][1], 31, "all edges at 31: min2");
    expect_posteriors(checker, stage, {{5, 5}, {47, -3}, {48, 7}, {72, 21}, {73, 70}}, "row 0 of three");
  }

  // Stage n > 0: old messages from the stored record, magnitude limit 31 and posterior limit 127.
  // D is not limited before the new message is added (120 + 9 - 8 = 121).
  {
    Stage stage;
    const std::map<int, int> input = {{5, 100}, {47, 120}, {48, -127}, {72, -40}, {24, 120}};
    for (const auto &item : input) stage.posterior_in[size_t(item.first)] = int8_t(item.second);

    hv_check_record &old = stage.record_in[0];
    old.min1[0][0] = 10;
    old.min2[0][0] = 20;
    old.position[0][0] = 2;
    old.parity[0][0] = 1;
    old.sign[0][0] = 1;
    old.sign[0][72] = 1;
    old.min1[0][1] = 10;
    old.min2[0][1] = 12;
    old.position[0][1] = 0;
    old.parity[0][1] = 1;
    old.sign[0][1] = 1;
    stage.run(0, false);

    const hv_check_record &record = stage.record_out[0];
    expect_summary(checker, record, 0, 0, 31, 31, 0, 0, "record slot 0 lane 0");
    expect_signs(checker, record, 0, 0, {0, 0, 1, 1, 0, 0}, "record slot 0 lane 0");
    expect_summary(checker, record, 0, 1, 9, 9, 2, 1, "record slot 0 lane 1");
    expect_signs(checker, record, 0, 1, {1, 0, 0, 0, 0, 0}, "record slot 0 lane 1");
    expect_posteriors(checker, stage, {{5, 121}, {47, 127}, {48, -127}, {72, -79}, {6, -3}, {24, 121}, {49, 1}, {73, 1}},
                      "stage n > 0");
  }

  // Forced positions: with S = D * k_slot every information symbol is forced and stays 127
  {
    Stage stage;
    int shorten = (kLength - 31) * 72;
    uint8_t mask[HV_MAX_SYMBOLS];
    for (int t = 0; t < kLength; t++) {
      hv_forced_mask(&stage.build, &stage.profile, kLength, shorten, t, mask);
      for (int s = 0; s < kSymbols; s++)
        if (mask[s]) stage.posterior_in[size_t(t * kSymbols + s)] = 127;
    }
    stage.posterior_in[72] = -20;
    stage.run(shorten, true);

    const hv_check_record &record = stage.record_out[0];
    expect_summary(checker, record, 0, 0, 20, 31, 3, 1, "forced slot 0 lane 0");
    expect_signs(checker, record, 0, 0, {0, 0, 0, 1, 0, 0}, "forced slot 0 lane 0");
    expect_posteriors(checker, stage, {{72, 10}, {96, 30}}, "forced");

    bool held = true;
    for (int t = 0; t < kLength; t++) {
      hv_forced_mask(&stage.build, &stage.profile, kLength, shorten, t, mask);
      for (int s = 0; s < kSymbols; s++)
        if (mask[s]) held = held && stage.posterior_out[size_t(t * kSymbols + s)] == 127;
    }
    checker.expect(held, "forced positions stay 127");
  }
}

void test_soft_values(Checker &checker) {
  struct Case {
    int shift;
    int posterior;
    int q;
  };
  // The specification's example at SHIFT 2, then limits and rounding toward zero at other shifts
  const Case cases[] = {
      {2, -127, -7}, {2, -9, -2}, {2, -3, 0},   {2, 0, 0},    {2, 5, 1},    {2, 40, 7},
      {0, 0, 0},     {0, -1, -1}, {0, 7, 7},    {0, 8, 7},    {0, -8, -7},  {0, 127, 7},
      {1, -1, 0},    {1, -2, -1}, {1, 15, 7},   {1, 13, 6},   {3, -56, -7}, {3, -55, -6},
      {3, 7, 0},     {4, -15, 0}, {4, -16, -1}, {4, 111, 6},  {4, 112, 7},  {4, -127, -7},
      {4, 127, 7},
  };
  for (const Case &item : cases)
    checker.expect_equal(hv_soft_value(item.posterior, item.shift), item.q,
                         "q of P = " + std::to_string(item.posterior) + " at SHIFT " + std::to_string(item.shift));

  // Every posterior and shift: q in -7..7, its sign that of the hard decision where it is nonzero
  bool in_range = true;
  bool signs = true;
  for (int shift = 0; shift <= HV_SHIFT_MAX; shift++) {
    for (int posterior = -127; posterior <= 127; posterior++) {
      int q = hv_soft_value(posterior, shift);
      in_range = in_range && q >= -7 && q <= 7;
      signs = signs && (q == 0 || (q < 0) == (posterior < 0));
    }
  }
  checker.expect(in_range, "q lies in -7..7");
  checker.expect(signs, "a nonzero q has the sign of the posterior");
}

void test_channel(Checker &checker) {
  // Quantizer, in steps of 1 / kLlrScale
  checker.expect_equal(quantize_llr(2.5 / kLlrScale), 3, "quantizer: 2.5 steps round away from zero");
  checker.expect_equal(quantize_llr(-2.5 / kLlrScale), -3, "quantizer: -2.5 steps round away from zero");
  checker.expect_equal(quantize_llr(2.49 / kLlrScale), 2, "quantizer: 2.49 steps");
  checker.expect_equal(quantize_llr(15.6 / kLlrScale), 15, "quantizer: limit 15");
  checker.expect_equal(quantize_llr(-15.6 / kLlrScale), -16, "quantizer: -15.6 steps");
  checker.expect_equal(quantize_llr(-40.0), -16, "quantizer: limit -16");

  // Repeatable from the seed, and the state advances
  std::vector<uint8_t> code(64, 0);
  for (size_t n = 0; n < code.size(); n++) code[n] = uint8_t(n * 37);
  std::vector<int8_t> first(512), second(512), third(512);
  uint64_t state = 99;
  hv_awgn_llr(&state, 3.0, 0.5, code.data(), 511, first.data());
  uint64_t advanced = state;
  state = 99;
  hv_awgn_llr(&state, 3.0, 0.5, code.data(), 511, second.data());
  checker.expect(first == second && state == advanced, "channel: repeatable from the seed");
  hv_awgn_llr(&state, 3.0, 0.5, code.data(), 511, third.data());
  checker.expect(first != third, "channel: state advances");

  state = 99;
  std::vector<double> soft(511);
  channel_llr(&state, 3.0, 0.5, code.data(), 511, soft.data());
  bool same = true;
  for (int n = 0; n < 511; n++) same = same && quantize_llr(soft[size_t(n)]) == first[size_t(n)];
  checker.expect(same, "channel: quantized LLRs of the unquantized samples");

  // Noiseless limit
  state = 1;
  hv_awgn_llr(&state, 60.0, 0.5, code.data(), 511, first.data());
  bool limits = true;
  for (int n = 0; n < 511; n++) limits = limits && first[size_t(n)] == (((code[size_t(n / 8)] >> (n % 8)) & 1) ? -16 : 15);
  checker.expect(limits, "channel: 15 for 0 and -16 for 1 without noise");

  // Mean 2 / sigma^2 and variance 4 / sigma^2 of the unquantized LLRs
  const int count = 200000;
  std::vector<uint8_t> zeros(count / 8, 0);
  std::vector<double> samples(count);
  state = 3;
  channel_llr(&state, 2.0, 0.5, zeros.data(), count, samples.data());
  double variance = 1.0 / (2.0 * 0.5 * std::pow(10.0, 0.2));
  double mean = 0, square = 0;
  for (double value : samples) mean += value;
  mean /= count;
  for (double value : samples) square += (value - mean) * (value - mean);
  square /= count;
  checker.expect(std::fabs(mean / (2.0 / variance) - 1.0) < 0.01, "channel: mean of the LLRs");
  checker.expect(std::fabs(square / (4.0 / variance) - 1.0) < 0.02, "channel: variance of the LLRs");
}

}  // namespace selftest
}  // namespace hv
