// Settle verdicts and stage gating
#include "selftest.h"

#include <algorithm>
#include <cstring>
#include <string>

namespace hv {
namespace selftest {
namespace {

// Stage spacing and mark delay written out from the specification
constexpr int kSpacingFull = 80;
constexpr int kSpacingLayout = 48;
constexpr int kMarkDelay = 11;
constexpr int kStages = 12;

struct Setup {
  std::string name;
  hv_build build;
  hv_profile profile;
};

int spacing_of(const Setup &setup) { return setup.build.symbols == 144 ? kSpacingFull : kSpacingLayout; }

std::vector<Setup> own_setups(const std::vector<TestProfile> &profiles) {
  std::vector<Setup> setups;
  for (const TestProfile &file : profiles) {
    if (file.name.rfind("model/", 0) != 0) continue;
    Setup setup;
    setup.name = file.name;
    hv_build_default(&setup.build, layout_image(file));
    if (hv_profile_from_words(&setup.build, file.words, &setup.profile) == 0 && setup.profile.enabled)
      setups.push_back(setup);
  }
  return setups;
}

Setup small_setup() {
  Setup setup;
  setup.name = "small table";
  hv_build_default(&setup.build, 0);
  uint32_t words[32];
  table_words(small_table(), words);
  hv_profile_from_words(&setup.build, words, &setup.profile);
  return setup;
}

struct Frame {
  int length = 0;
  int shorten = 0;
  int user = 0;
  long bits = 0;
  std::vector<uint8_t> info;
  std::vector<uint8_t> sent;
  std::vector<uint8_t> forced;
  std::vector<int8_t> llr;
};

// Noiseless LLRs of +15 and -15, random or all-zero information
Frame make_frame(const Setup &setup, int length, int shorten, Random &random, bool zero = false) {
  Frame frame;
  frame.length = length;
  frame.shorten = shorten;
  hv_frame_geometry(&setup.build, &setup.profile, length, shorten, nullptr, nullptr, &frame.user);
  frame.bits = long(length) * setup.build.symbols;

  frame.info.assign(size_t(frame.user + 7) / 8 + 1, 0);
  if (!zero)
    for (int b = 0; b < frame.user; b++)
      if (random.next() & 1) frame.info[size_t(b >> 3)] |= uint8_t(1u << (b & 7));
  std::vector<uint8_t> packed(size_t(frame.bits + 7) / 8);
  hv_encode(&setup.build, &setup.profile, length, shorten, frame.info.data(), packed.data());

  frame.sent.resize(size_t(frame.bits));
  frame.llr.resize(size_t(frame.bits));
  for (long n = 0; n < frame.bits; n++) {
    frame.sent[size_t(n)] = (packed[size_t(n >> 3)] >> (n & 7)) & 1;
    frame.llr[size_t(n)] = int8_t(frame.sent[size_t(n)] ? -15 : 15);
  }

  frame.forced.resize(size_t(frame.bits));
  for (int t = 0; t < length; t++)
    hv_forced_mask(&setup.build, &setup.profile, length, shorten, t, &frame.forced[size_t(t) * setup.build.symbols]);
  return frame;
}

std::vector<int8_t> initial_posterior(const Frame &frame) {
  std::vector<int8_t> posterior(size_t(frame.bits));
  for (size_t n = 0; n < posterior.size(); n++)
    posterior[n] = frame.forced[n] ? 127 : int8_t(std::max<int>(frame.llr[n], -15));
  return posterior;
}

// Twelve single stages with their verdicts
struct Chain {
  std::vector<std::vector<int8_t>> posterior;
  std::vector<int> settles;
};

Chain run_chain(const Setup &setup, const Frame &frame) {
  Chain chain;
  std::vector<int8_t> posterior = initial_posterior(frame);
  std::vector<int8_t> next(posterior.size());
  std::vector<hv_check_record> old_records(size_t(frame.length));
  std::vector<hv_check_record> new_records(size_t(frame.length));
  for (int n = 0; n < kStages; n++) {
    chain.settles.push_back(hv_stage_frame_settle(&setup.build, &setup.profile, frame.length, frame.shorten,
                                                  posterior.data(), n ? old_records.data() : nullptr, next.data(),
                                                  new_records.data()));
    posterior.swap(next);
    old_records.swap(new_records);
    chain.posterior.push_back(posterior);
  }
  return chain;
}

struct Result {
  std::vector<uint8_t> info;
  std::vector<int8_t> posterior;
  std::vector<int8_t> soft;
  hv_frame_status status;
};

Result decode(const Setup &setup, const Frame &frame, int gate, int shift) {
  hv_profile profile = setup.profile;
  profile.gate = gate;
  profile.shift = shift;
  Result result;
  result.info.assign(size_t(frame.user + 7) / 8 + 1, 0);
  result.posterior.assign(size_t(frame.bits), 0);
  result.soft.assign(size_t(frame.user) + 1, 99);
  hv_decode_soft(&setup.build, &profile, frame.length, frame.shorten, frame.llr.data(), result.info.data(),
                 result.posterior.data(), result.soft.data(), &result.status);
  return result;
}

// Symbol of information bit b, from the parity columns of the format
std::vector<long> info_symbols(const Setup &setup, int user) {
  int columns = setup.profile.k;
  int delta = setup.build.symbols / columns;
  int groups = setup.build.lane_groups;
  std::vector<int> per_slot;
  for (int s = 0; s < setup.build.symbols; s++) {
    int k = s / delta;
    bool parity = false;
    for (int i = 0; i < HV_ROWS; i++) parity = parity || k == columns / groups * (groups - 2 + i) - 1;
    if (!parity) per_slot.push_back(s);
  }
  std::vector<long> symbols;
  for (int b = 0; b < user; b++)
    symbols.push_back(long(b) / long(per_slot.size()) * setup.build.symbols + per_slot[size_t(b) % per_slot.size()]);
  return symbols;
}

bool decisions_match(const Setup &setup, const Frame &frame, const Result &result,
                     const std::vector<int8_t> &posterior) {
  std::vector<long> symbols = info_symbols(setup, frame.user);
  for (int b = 0; b < frame.user; b++)
    if (((result.info[size_t(b >> 3)] >> (b & 7)) & 1) != (posterior[size_t(symbols[size_t(b)])] < 0)) return false;
  return true;
}

// Both gates against the chain. Returns the number of stages that processed the gated frame.
int check_frame(Checker &checker, const Setup &setup, const Frame &frame, const std::string &name) {
  const int shift = 2;
  Chain chain = run_chain(setup, frame);
  int settled = int(std::find(chain.settles.begin(), chain.settles.end(), 1) - chain.settles.begin());
  if (settled == kStages) settled = -1;
  int first_skip = kStages;
  if (settled >= 0)
    for (int t = kStages - 1; t > settled; t--)
      if ((t - settled) * spacing_of(setup) >= frame.length - 1 + kMarkDelay) first_skip = t;
  std::vector<long> symbols = info_symbols(setup, frame.user);

  // GATE clear: twelve stages whatever the verdicts
  Result plain = decode(setup, frame, 0, shift);
  checker.expect_equal(plain.status.stages, kStages, name + ", GATE clear: stages");
  checker.expect_equal(plain.status.settled_stage, settled, name + ", GATE clear: settled stage");
  checker.expect(plain.posterior == chain.posterior[kStages - 1], name + ", GATE clear: posteriors of twelve stages");
  checker.expect(decisions_match(setup, frame, plain, plain.posterior), name + ", GATE clear: decisions");
  int soft_mismatches = 0;
  for (int b = 0; b < frame.user; b++) {
    int value = plain.posterior[size_t(symbols[size_t(b)])];
    int magnitude = std::min((value < 0 ? -value : value) >> shift, 7);
    soft_mismatches += plain.soft[size_t(b)] != (value < 0 ? -magnitude : magnitude);
  }
  checker.expect_equal(soft_mismatches, 0, name + ", GATE clear: soft values");

  // GATE set: the stages up to the first skipping one, then the settled posteriors
  Result gated = decode(setup, frame, 1, shift);
  checker.expect_equal(gated.status.stages, first_skip, name + ", GATE set: stages");
  checker.expect_equal(gated.status.settled_stage, settled, name + ", GATE set: settled stage");
  checker.expect(gated.posterior == chain.posterior[size_t(first_skip - 1)],
                 name + ", GATE set: posteriors of the processing stages");
  checker.expect(decisions_match(setup, frame, gated, gated.posterior), name + ", GATE set: decisions");
  if (first_skip == kStages) {
    bool same = gated.info == plain.info && gated.soft == plain.soft &&
                gated.status.syndrome_weight == plain.status.syndrome_weight &&
                gated.status.uncorrectable == plain.status.uncorrectable &&
                gated.status.corrected_ones == plain.status.corrected_ones &&
                gated.status.corrected_zeros == plain.status.corrected_zeros;
    checker.expect(same, name + ", GATE set and nothing skipped: same results as GATE clear");
  } else {
    int mismatches = 0;
    for (int b = 0; b < frame.user; b++)
      mismatches += gated.soft[size_t(b)] != (gated.posterior[size_t(symbols[size_t(b)])] < 0 ? -7 : 7);
    checker.expect_equal(mismatches, 0, name + ", GATE set: soft values of a skipped frame are -7 and 7");
  }
  return gated.status.stages;
}

// One weak wrong LLR on information bit 0: stage 0 corrects it, so it settles the frame no earlier
// than stage 1
Frame weak_error_frame(const Setup &setup, int length, Random &random) {
  Frame frame = make_frame(setup, length, 0, random);
  frame.llr[0] = int8_t(frame.sent[0] ? 1 : -1);
  return frame;
}

}  // namespace

void test_settling(Checker &checker) {
  Setup setup = small_setup();
  Random random(61);
  const int length = 40;

  struct Stage {
    std::vector<int8_t> posterior;
    std::vector<hv_check_record> records;
    int settles;
  };
  auto run = [&](const Frame &frame, const std::vector<int8_t> &posterior, const hv_check_record *old_records) {
    Stage stage{std::vector<int8_t>(posterior.size()), std::vector<hv_check_record>(size_t(frame.length)), 0};
    stage.settles = hv_stage_frame_settle(&setup.build, &setup.profile, frame.length, frame.shorten, posterior.data(),
                                          old_records, stage.posterior.data(), stage.records.data());
    std::vector<int8_t> plain(posterior.size());
    std::vector<hv_check_record> plain_records(size_t(frame.length));
    hv_stage_frame(&setup.build, &setup.profile, frame.length, frame.shorten, posterior.data(), old_records,
                   plain.data(), plain_records.data());
    bool same = plain == stage.posterior &&
                std::memcmp(plain_records.data(), stage.records.data(), plain_records.size() * sizeof plain_records[0]) == 0;
    checker.expect(same, "settle: hv_stage_frame_settle gives what hv_stage_frame gives");
    return stage;
  };

  // A codeword settles in stage 0, shortened or not
  Frame frame = make_frame(setup, length, 0, random);
  checker.expect_equal(run(frame, initial_posterior(frame), nullptr).settles, 1, "settle: noiseless codeword");
  Frame shortened = make_frame(setup, length, frame.user / 2, random);
  checker.expect_equal(run(shortened, initial_posterior(shortened), nullptr).settles, 1,
                       "settle: noiseless shortened codeword");

  // A changed decision alone: the weak symbol flips in stage 0 and every check is met
  Frame weak = weak_error_frame(setup, length, random);
  Stage first = run(weak, initial_posterior(weak), nullptr);
  checker.expect_equal(first.settles, 0, "settle: stage 0 that flips a decision");
  checker.expect_equal(first.posterior[0] < 0, weak.sent[0], "settle: the flipped decision is right");
  int weight = 0;
  std::vector<uint8_t> hard(size_t(weak.bits + 7) / 8, 0);
  for (long n = 0; n < weak.bits; n++)
    if (first.posterior[size_t(n)] < 0) hard[size_t(n >> 3)] |= uint8_t(1u << (n & 7));
  weight = hv_syndrome_weight(&setup.build, &setup.profile, length, hard.data());
  checker.expect_equal(weight, 0, "settle: codeword after the flip");
  checker.expect_equal(run(weak, first.posterior, first.records.data()).settles, 1, "settle: stage 1 after the flip");

  // An unsatisfied check alone: at a magnitude of 127 no message can change a decision, so one
  // wrong posterior stays wrong and every other stays right
  std::vector<int8_t> strong(size_t(frame.bits));
  for (size_t n = 0; n < strong.size(); n++) strong[n] = int8_t(frame.sent[n] ? -127 : 127);
  checker.expect_equal(run(frame, strong, nullptr).settles, 1, "settle: codeword at 127");
  strong[0] = int8_t(-strong[0]);
  Stage stuck = run(frame, strong, nullptr);
  checker.expect_equal(stuck.settles, 0, "settle: stage 0 with a check that stays unsatisfied");
  checker.expect_equal(stuck.posterior[0] < 0, !frame.sent[0], "settle: the wrong decision stays");
  bool others = true;
  for (long n = 1; n < frame.bits; n++) others = others && (stuck.posterior[size_t(n)] < 0) == (strong[size_t(n)] < 0);
  checker.expect(others, "settle: no other decision changes");

  // Random posteriors
  std::vector<int8_t> noise(size_t(frame.bits));
  for (size_t n = 0; n < noise.size(); n++) noise[n] = int8_t(random.below(31) - 15);
  checker.expect_equal(run(frame, noise, nullptr).settles, 0, "settle: random posteriors");
}

void test_gating(Checker &checker, const std::vector<TestProfile> &profiles) {
  hv_build full, layout;
  hv_build_default(&full, 0);
  hv_build_default(&layout, 1);
  checker.expect_equal(hv_stage_spacing(&full), kSpacingFull, "stage spacing, full build");
  checker.expect_equal(hv_stage_spacing(&layout), kSpacingLayout, "stage spacing, layout build");
  checker.expect_equal(HV_MARK_DELAY, kMarkDelay, "mark delay");

  Random random(67);
  std::vector<Setup> setups = own_setups(profiles);
  checker.expect(!setups.empty(), "gating: our own images");

  for (const Setup &setup : setups) {
    // Noiseless frames of 32 slots settle in stage 0 and run one stage
    Frame frame = make_frame(setup, 32, 0, random);
    std::string name = setup.name + " N 32";
    checker.expect_equal(check_frame(checker, setup, frame, name), 1, name + ": one stage");
    Result result = decode(setup, frame, 1, 4);
    checker.expect_equal(result.status.settled_stage, 0, name + ": settled in stage 0");
    bool soft = true;
    std::vector<long> symbols = info_symbols(setup, frame.user);
    for (int b = 0; b < frame.user; b++)
      soft = soft && result.soft[size_t(b)] == (frame.sent[size_t(symbols[size_t(b)])] ? -7 : 7);
    checker.expect(soft, name + ": soft values -7 and 7 at SHIFT 4");
    checker.expect(result.info == frame.info && result.status.syndrome_weight == 0, name + ": decoded");

    Frame zero = make_frame(setup, 32, 0, random, true);
    result = decode(setup, zero, 1, setup.profile.shift);
    checker.expect_equal(result.status.stages, 1, name + " all zero: one stage");
    checker.expect(std::all_of(result.soft.begin(), result.soft.begin() + zero.user, [](int8_t q) { return q == 7; }),
                   name + " all zero: q = 7");

    // Boundary of the rule at stages 1, 4 and 11 for a frame settled in stage 0: (t - s) * L minus
    // (N - 1 + V) is -1, 0 and +1
    int spacing = spacing_of(setup);
    for (int t : {1, 4, 11}) {
      for (int margin : {-1, 0, 1}) {
        int length = t * spacing - kMarkDelay + 1 - margin;
        std::string case_name = setup.name + " N " + std::to_string(length) + " margin " + std::to_string(margin) +
                                " at stage " + std::to_string(t);
        Frame boundary = make_frame(setup, length, 0, random);
        int expected = margin >= 0 ? t : std::min(t + 1, kStages);
        checker.expect_equal(check_frame(checker, setup, boundary, case_name), expected, case_name + ": stages");
      }
    }

    // A frame longer than 11 L - V + 1 is never skipped
    int longest = 11 * spacing - kMarkDelay + 1;
    for (int length : {longest + 1, longest + 130}) {
      std::string case_name = setup.name + " N " + std::to_string(length);
      Frame long_frame = make_frame(setup, length, 7, random);
      checker.expect_equal(check_frame(checker, setup, long_frame, case_name), kStages, case_name + ": never skipped");
    }

    // Invalid descriptors
    for (int gate = 0; gate < 2; gate++) {
      hv_profile profile = setup.profile;
      profile.gate = gate;
      hv_frame_status status;
      uint8_t info[4] = {};
      std::vector<int8_t> llr(size_t(31) * setup.build.symbols, 15);
      hv_decode(&setup.build, &profile, 31, 0, llr.data(), info, &status);
      checker.expect(status.desc_invalid && status.stages == 0 && status.settled_stage == -1,
                     setup.name + " GATE " + std::to_string(gate) + ": invalid descriptor, no stages");
    }
  }

  // The table of the specification on a frame settled in stage 0 and on one settled in stage 1
  Setup setup = small_setup();
  const struct {
    int length;
    int skipped_0;
    int skipped_1;
  } table[] = {{32, 11, 10}, {64, 11, 10}, {128, 10, 9}, {256, 8, 7}, {512, 5, 4}, {870, 1, 0}, {871, 0, 0}};
  for (const auto &row : table) {
    std::string name = "specification table N " + std::to_string(row.length);
    Frame clean = make_frame(setup, row.length, 0, random);
    checker.expect_equal(kStages - check_frame(checker, setup, clean, name + " settled in 0"), row.skipped_0,
                         name + ": skipped after stage 0");
    Frame weak = weak_error_frame(setup, row.length, random);
    Result result = decode(setup, weak, 1, 0);
    checker.expect_equal(result.status.settled_stage, 1, name + ": weak error settled in stage 1");
    checker.expect_equal(kStages - check_frame(checker, setup, weak, name + " settled in 1"), row.skipped_1,
                         name + ": skipped after stage 1");
  }

  // Noisy frames near the waterfall, so that frames settle in different stages or not at all
  int settled_late = 0;
  int unsettled = 0;
  int skipped = 0;
  for (const Setup &noisy : setups) {
    int length = 96;
    int rate_columns = noisy.profile.k;
    double ebn0 = rate_columns == 6 ? 2.5 : rate_columns == 12 ? 2.5 : rate_columns == 18 ? 2.5 : 3.5;
    uint64_t state = 71;
    for (int f = 0; f < 6; f++) {
      Frame frame = make_frame(noisy, length, 0, random);
      std::vector<uint8_t> packed(size_t(frame.bits + 7) / 8, 0);
      for (long n = 0; n < frame.bits; n++)
        if (frame.sent[size_t(n)]) packed[size_t(n >> 3)] |= uint8_t(1u << (n & 7));
      double rate = double(noisy.build.symbols - 3 * (noisy.build.symbols / rate_columns)) / noisy.build.symbols;
      hv_awgn_llr(&state, ebn0, rate, packed.data(), int(frame.bits), frame.llr.data());
      std::string name = noisy.name + " noisy frame " + std::to_string(f);
      int stages = check_frame(checker, noisy, frame, name);
      Result result = decode(noisy, frame, 0, 0);
      settled_late += result.status.settled_stage > 0;
      unsettled += result.status.settled_stage < 0;
      skipped += stages < kStages;
    }
  }
  checker.expect(settled_late > 0 && unsettled > 0 && skipped > 0,
                 "noisy frames: settled after stage 0 (" + std::to_string(settled_late) + "), never settled (" +
                     std::to_string(unsettled) + ") and skipped (" + std::to_string(skipped) + ")");
}

}  // namespace selftest
}  // namespace hv
