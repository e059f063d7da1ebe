// Stimulus, reference model runs and comparisons for the stage testbench
#include "hv_model.h"
#include "svdpi.h"

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <vector>

namespace {

constexpr int kPosteriorBits = 8;
constexpr int kSummaryBits = 16;
constexpr int kReportLimit = 20;
constexpr int kAbsentRotation = 31;

struct Frame {
  int profile = 0;
  int length = 0;
  int shorten = 0;
  bool noiseless = false;
  std::vector<int8_t> stage_in;
  std::vector<hv_check_record> stage_record_in;
  std::vector<int8_t> stage_out;
  std::vector<hv_check_record> stage_record_out;
  bool stage_settles = false;
  std::vector<int8_t> chain_in;
  // Output of each chain stage, with the gating rule applied
  std::vector<std::vector<int8_t>> link_out;
  std::vector<std::vector<hv_check_record>> link_record_out;
  std::vector<uint8_t> stage_processed;
  std::vector<uint8_t> stage_settled;
  int settled_stage = -1;
  std::vector<uint8_t> chain_hard;
  int stage_checked = 0;
  int chain_checked = 0;
  int links_checked = 0;
  // A double flip in the stage's data lets the frame differ there, so its mismatches are only counted
  bool excused = false;
  int excused_mismatches = 0;
};

hv_build build;
uint64_t random_state = 1;
std::vector<hv_profile> profiles;
std::vector<Frame> frames;
int reports = 0;

uint64_t next_random() {
  uint64_t z = (random_state += 0x9e3779b97f4a7c15ULL);
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ULL;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebULL;
  return z ^ (z >> 31);
}

int draw(int range) { return range > 0 ? int(next_random() % uint64_t(range)) : 0; }

int draw_between(int low, int high) { return low + draw(high - low + 1); }

int group_lanes() { return build.symbols / build.lane_groups; }

int delta_of(const hv_profile &profile) { return build.symbols / profile.k; }

int parity_column(int columns, int row) { return (columns / build.lane_groups) * (build.lane_groups - 2 + row) - 1; }

// Bit fields of svBitVecVal vectors
unsigned get_field(const svBitVecVal *bits, int position, int width) {
  unsigned value = 0;
  for (int n = 0; n < width; n++) value |= ((bits[(position + n) / 32] >> ((position + n) % 32)) & 1u) << n;
  return value;
}

void put_field(svBitVecVal *bits, int position, int width, unsigned value) {
  for (int n = 0; n < width; n++) {
    int bit = position + n;
    if ((value >> n) & 1u)
      bits[bit / 32] |= 1u << (bit % 32);
    else
      bits[bit / 32] &= ~(1u << (bit % 32));
  }
}

int sign_position(int row, int symbol) { return row * build.symbols + symbol; }

int summary_position(int row, int lane) {
  return HV_ROWS * build.symbols + (row * group_lanes() + lane) * kSummaryBits;
}

int check_bits() { return HV_ROWS * build.symbols + HV_ROWS * group_lanes() * kSummaryBits; }

void pack_posterior(const int8_t *values, svBitVecVal *bits) {
  for (int s = 0; s < build.symbols; s++) put_field(bits, s * kPosteriorBits, kPosteriorBits, uint8_t(values[s]));
}

void pack_record(const hv_check_record &record, svBitVecVal *bits) {
  for (int j = 0; j < HV_ROWS; j++) {
    for (int s = 0; s < build.symbols; s++) put_field(bits, sign_position(j, s), 1, record.sign[j][s]);
    for (int d = 0; d < group_lanes(); d++) {
      unsigned summary = (unsigned(record.min1[j][d]) << 11) | (unsigned(record.min2[j][d]) << 6) |
                         (unsigned(record.position[j][d]) << 1) | record.parity[j][d];
      put_field(bits, summary_position(j, d), kSummaryBits, summary);
    }
  }
}

// A record that a previous stage could have written: minima in order, position among the columns
void random_record(const hv_profile &profile, hv_check_record *record) {
  std::memset(record, 0, sizeof *record);
  for (int j = 0; j < HV_ROWS; j++) {
    for (int s = 0; s < build.symbols; s++) record->sign[j][s] = uint8_t(draw(2));
    for (int d = 0; d < delta_of(profile); d++) {
      int low = draw(32);
      int high = draw(4) == 0 ? low : draw_between(low, 31);
      record->min1[j][d] = uint8_t(low);
      record->min2[j][d] = uint8_t(high);
      record->position[j][d] = uint8_t(draw(profile.k));
      record->parity[j][d] = uint8_t(draw(2));
    }
  }
}

// Delays of one column. zero_row < 0 asks for three nonzero delays.
bool column_delays(int modulus, int zero_row, int delay[HV_ROWS]) {
  for (int attempt = 0; attempt < 20000; attempt++) {
    int used_classes = 0;
    bool ok = true;
    for (int j = 0; j < HV_ROWS && ok; j++) {
      if (j == zero_row) {
        delay[j] = 0;
        continue;
      }
      int value = draw_between(12, modulus - 1);
      int residue = value % 4;
      if (residue == 0 || (used_classes >> residue) & 1) ok = false;
      used_classes |= 1 << residue;
      delay[j] = value;
    }
    for (int a = 0; a < HV_ROWS && ok; a++)
      for (int b = a + 1; b < HV_ROWS && ok; b++)
        if (delay[a] && delay[b] && std::abs(delay[a] - delay[b]) < 12) ok = false;
    if (ok) return true;
  }
  return false;
}

// Absent entries of an irregular profile, absent[j][k] for k < columns. Shape 1 leaves one entry
// out of about half the columns, shape 2 leaves one row with its parity column and one or two
// others where K allows. Rules 5 to 7 hold: parity entries stay, every column keeps two entries
// and every row two columns.
void absent_entries(int columns, int shape, bool absent[HV_ROWS][HV_MAX_COLUMNS]) {
  std::memset(absent, 0, sizeof(bool) * HV_ROWS * HV_MAX_COLUMNS);
  int parity_row[HV_MAX_COLUMNS];
  for (int k = 0; k < columns; k++) {
    parity_row[k] = -1;
    for (int i = 0; i < HV_ROWS; i++)
      if (k == parity_column(columns, i)) parity_row[k] = i;
  }

  if (shape == 2) {
    int sparse = draw(HV_ROWS);
    int kept = draw_between(1, 2);
    for (int k = 0; k < columns; k++)
      if (k != parity_column(columns, sparse)) absent[sparse][k] = true;
    while (kept > 0) {
      int k = draw(columns);
      if (absent[sparse][k]) {
        absent[sparse][k] = false;
        kept--;
      }
    }
  }

  // One more entry out of some columns that still have three
  for (int k = 0; k < columns; k++) {
    bool full = !absent[0][k] && !absent[1][k] && !absent[2][k];
    if (!full || draw(2) == 0) continue;
    int j = draw(HV_ROWS);
    if (j != parity_row[k]) absent[j][k] = true;
  }

  // Every row keeps two columns
  for (int j = 0; j < HV_ROWS; j++) {
    int present = 0;
    for (int k = 0; k < columns; k++) present += !absent[j][k];
    for (int k = 0; k < columns && present < 2; k++) {
      if (absent[j][k]) {
        absent[j][k] = false;
        present++;
      }
    }
  }
}

}  // namespace

extern "C" {

void tb_init(int layout, long long seed) {
  hv_build_default(&build, layout);
  random_state = uint64_t(seed) * 0x2545f4914f6cdd1dULL + 7;
}

int tb_random(int range) { return draw(range); }

int tb_profile_add(const svBitVecVal *image) {
  uint32_t words[32];
  for (int w = 0; w < 32; w++) words[w] = image[w];
  hv_profile profile;
  int rule = hv_profile_from_words(&build, words, &profile);
  if (rule != 0) return -rule;
  if (!profile.enabled) return -100;
  profiles.push_back(profile);
  return int(profiles.size()) - 1;
}

// Legal profile of degree 6 * (ksel + 1). Pattern 0 mixes columns with and without a delay-0 tap
// at random, 1 gives the even information columns a delay-0 tap and the odd ones none, 2 the
// reverse. Shape 0 is regular, and shapes 1 and 2 leave entries out as absent_entries does.
// Returns the profile's index, or -1 when the modulus is too small.
int tb_profile_make(int ksel, int modulus, int offset, int pattern, int shape, svBitVecVal *image) {
  int columns = 6 * (ksel + 1);
  int delta = build.symbols / columns;
  bool three_fit = modulus - 1 >= 12 + 2 * 12 + 3;
  uint32_t words[32] = {0};
  words[0] = 1u | (uint32_t(ksel) << 4) | (uint32_t(modulus) << 8) | (uint32_t(offset) << 16);
  bool absent[HV_ROWS][HV_MAX_COLUMNS] = {};
  if (shape != 0) absent_entries(columns, shape, absent);

  for (int k = 0; k < HV_MAX_COLUMNS; k++) {
    int zero_row = -2;
    for (int i = 0; i < HV_ROWS; i++)
      if (k == parity_column(columns, i)) zero_row = i;
    if (zero_row == -2) {
      bool zero = pattern == 0 ? draw(2) == 0 : (k % 2 == 0) == (pattern == 1);
      if (!three_fit) zero = true;
      zero_row = zero ? (pattern == 0 ? draw(HV_ROWS) : (k + pattern) % HV_ROWS) : -1;
    }

    int delay[HV_ROWS];
    if (k < columns) {
      if (!column_delays(modulus, zero_row, delay)) return -1;
    } else {
      for (int j = 0; j < HV_ROWS; j++) delay[j] = draw(256);
    }

    for (int j = 0; j < HV_ROWS; j++) {
      int mother = delay[j];
      if (k < columns) mother += modulus * draw((255 - delay[j]) / modulus + 1);
      int byte = 4 + HV_MAX_COLUMNS * j + k;
      words[byte / 4] |= uint32_t(mother & 0xff) << (8 * (byte % 4));

      int entry = HV_MAX_COLUMNS * j + k;
      int rotation = k < columns ? (absent[j][k] ? kAbsentRotation : draw(delta)) : draw(32);
      words[19 + entry / 6] |= uint32_t(rotation) << (5 * (entry % 6));
    }
  }

  for (int w = 0; w < 32; w++) image[w] = words[w];
  int index = tb_profile_add(image);
  if (index < 0) {
    std::printf("generated profile breaks rule %d\n", -index);
    return -1;
  }
  return index;
}

// New frame on both paths. Returns its index; data_slots and user_bits describe it.
int tb_frame_make(int profile_index, int length, int shorten, int noiseless, int *data_slots, int *user_bits) {
  const hv_profile &profile = profiles[size_t(profile_index)];
  const int symbols = build.symbols;
  const size_t count = size_t(length) * symbols;
  int info_bits = 0;
  if (hv_frame_geometry(&build, &profile, length, shorten, data_slots, &info_bits, user_bits) != 0) return -1;

  Frame frame;
  frame.profile = profile_index;
  frame.length = length;
  frame.shorten = shorten;
  frame.noiseless = noiseless != 0;

  // Codeword and channel
  std::vector<uint8_t> info((size_t(*user_bits) + 7) / 8 + 1);
  for (auto &byte : info) byte = uint8_t(draw(256));
  std::vector<uint8_t> code((count + 7) / 8);
  hv_encode(&build, &profile, length, shorten, info.data(), code.data());

  std::vector<int8_t> llr(count);
  if (frame.noiseless) {
    int level = draw_between(1, 15);
    for (size_t n = 0; n < count; n++) llr[n] = int8_t((code[n / 8] >> (n % 8)) & 1 ? -level : level);
  } else {
    double rate = 1.0 - 3.0 / profile.k;
    double ebn0 = 0.5 + 0.25 * draw(14);
    hv_awgn_llr(&random_state, ebn0, rate, code.data(), int(count), llr.data());
  }

  // Ingress: saturated LLRs, forced positions at full confidence
  frame.chain_in.resize(count);
  std::vector<uint8_t> mask(static_cast<size_t>(symbols));
  for (int t = 0; t < length; t++) {
    hv_forced_mask(&build, &profile, length, shorten, t, mask.data());
    for (int s = 0; s < symbols; s++) {
      size_t n = size_t(t) * symbols + s;
      int value = llr[n] < -15 ? -15 : llr[n];
      frame.chain_in[n] = mask[size_t(s)] ? int8_t(127) : int8_t(value);
    }
  }

  // Chain, keeping one stage's input for the single stage. A gated frame is skipped from the
  // stage at the stage spacing times that many stages past the lowest settling one, with the skip
  // distance N - 1 + V.
  int tapped = draw(build.stages - 1);
  bool tap_chain = draw(2) == 0;
  const long skip_distance = long(length) - 1 + HV_MARK_DELAY;
  const int spacing = hv_stage_spacing(&build);
  std::vector<int8_t> posterior = frame.chain_in;
  std::vector<hv_check_record> records(static_cast<size_t>(length));
  frame.link_out.resize(size_t(build.stages));
  frame.link_record_out.resize(size_t(build.stages));
  frame.stage_processed.assign(size_t(build.stages), 0);
  frame.stage_settled.assign(size_t(build.stages), 0);
  for (int n = 0; n < build.stages; n++) {
    std::vector<int8_t> &next = frame.link_out[size_t(n)];
    std::vector<hv_check_record> &next_records = frame.link_record_out[size_t(n)];
    int settled = frame.settled_stage;
    bool skip = profile.gate && settled >= 0 && long(n - settled) * spacing >= skip_distance;
    if (skip) {
      next = posterior;
      next_records.assign(size_t(length), hv_check_record{});
    } else {
      next.resize(count);
      next_records.resize(size_t(length));
      int settles = hv_stage_frame_settle(&build, &profile, length, shorten, posterior.data(),
                                          n ? records.data() : nullptr, next.data(), next_records.data());
      frame.stage_processed[size_t(n)] = 1;
      frame.stage_settled[size_t(n)] = uint8_t(settles);
      if (settles && settled < 0) frame.settled_stage = n;
    }
    posterior = next;
    records = next_records;
    if (tap_chain && n == tapped) {
      frame.stage_in = posterior;
      frame.stage_record_in = records;
    }
  }

  // Otherwise the single stage gets arbitrary posteriors and records
  if (!tap_chain) {
    frame.stage_in.resize(count);
    frame.stage_record_in.resize(size_t(length));
    for (int t = 0; t < length; t++) {
      hv_forced_mask(&build, &profile, length, shorten, t, mask.data());
      for (int s = 0; s < symbols; s++)
        frame.stage_in[size_t(t) * symbols + s] = mask[size_t(s)] ? int8_t(127) : int8_t(draw_between(-127, 127));
      random_record(profile, &frame.stage_record_in[size_t(t)]);
    }
  }

  frame.stage_out.resize(count);
  frame.stage_record_out.resize(size_t(length));
  frame.stage_settles = hv_stage_frame_settle(&build, &profile, length, shorten, frame.stage_in.data(),
                                              frame.stage_record_in.data(), frame.stage_out.data(),
                                              frame.stage_record_out.data()) != 0;

  frame.chain_hard.assign((count + 7) / 8, 0);
  frames.push_back(std::move(frame));
  return int(frames.size()) - 1;
}

void tb_slot_stimulus(int index, int slot, svBitVecVal *stage_posterior, svBitVecVal *stage_check,
                      svBitVecVal *chain_posterior) {
  const Frame &frame = frames[size_t(index)];
  size_t base = size_t(slot) * build.symbols;
  std::memset(stage_check, 0, size_t((check_bits() + 31) / 32) * 4);
  pack_posterior(&frame.stage_in[base], stage_posterior);
  pack_record(frame.stage_record_in[size_t(slot)], stage_check);
  pack_posterior(&frame.chain_in[base], chain_posterior);
}

// Arbitrary contents for the data of an empty slot
void tb_slot_junk(svBitVecVal *posterior, svBitVecVal *check) {
  for (int w = 0; w < (build.symbols * kPosteriorBits + 31) / 32; w++) posterior[w] = uint32_t(next_random());
  for (int w = 0; w < (check_bits() + 31) / 32; w++) check[w] = uint32_t(next_random());
}

// Compares one slot leaving the stage (link = 0) or chain stage link - 1 (link = 1 .. STAGES, the
// last one the chain's output); returns the mismatches
int tb_slot_check(int index, int slot, int link, const svBitVecVal *posterior, const svBitVecVal *check) {
  Frame &frame = frames[size_t(index)];
  const hv_profile &profile = profiles[size_t(frame.profile)];
  const int symbols = build.symbols;
  const int delta = delta_of(profile);
  const size_t base = size_t(slot) * symbols;
  const bool chain = link == build.stages;
  const int8_t *expected = link ? &frame.link_out[size_t(link - 1)][base] : &frame.stage_out[base];
  const hv_check_record &record =
      link ? frame.link_record_out[size_t(link - 1)][size_t(slot)] : frame.stage_record_out[size_t(slot)];
  const bool quiet = !link && frame.excused;
  char path[16];
  if (link == 0)
    std::snprintf(path, sizeof path, "stage");
  else if (chain)
    std::snprintf(path, sizeof path, "chain");
  else
    std::snprintf(path, sizeof path, "chain stage %d", link - 1);
  int errors = 0;

  auto report = [&](const char *what, int row, int position, int seen, int wanted) {
    if (quiet) {
      frame.excused_mismatches++;
      return;
    }
    errors++;
    if (reports++ < kReportLimit)
      std::printf("%s frame %d (K %d, N %d) slot %d: %s row %d at %d is %d, model %d\n", path, index, profile.k,
                  frame.length, slot, what, row, position, seen, wanted);
  };

  for (int s = 0; s < symbols; s++) {
    int seen = int8_t(get_field(posterior, s * kPosteriorBits, kPosteriorBits));
    if (seen != expected[s]) report("posterior", -1, s, seen, expected[s]);
    if (chain && seen < 0) frame.chain_hard[(base + size_t(s)) / 8] |= uint8_t(1u << ((base + size_t(s)) % 8));
  }

  for (int j = 0; j < HV_ROWS; j++) {
    for (int s = 0; s < symbols; s++) {
      int seen = int(get_field(check, sign_position(j, s), 1));
      if (seen != record.sign[j][s]) report("sign", j, s, seen, record.sign[j][s]);
    }
    for (int d = 0; d < delta; d++) {
      unsigned summary = get_field(check, summary_position(j, d), kSummaryBits);
      int min1 = int(summary >> 11) & 31;
      int min2 = int(summary >> 6) & 31;
      int position = int(summary >> 1) & 31;
      int parity = int(summary & 1);
      if (min1 != record.min1[j][d]) report("min1", j, d, min1, record.min1[j][d]);
      if (min2 != record.min2[j][d]) report("min2", j, d, min2, record.min2[j][d]);
      if (parity != record.parity[j][d]) report("parity", j, d, parity, record.parity[j][d]);

      // A tie for min1 may name any of its columns, and then min2 equals min1
      if (position != record.position[j][d] && record.min1[j][d] != record.min2[j][d])
        report("position", j, d, position, record.position[j][d]);
      if (position >= profile.k) report("position range", j, d, position, profile.k);
    }
  }

  if (chain)
    frame.chain_checked++;
  else if (link)
    frame.links_checked++;
  else
    frame.stage_checked++;
  return errors;
}

// Closes a frame once its last slot has left the chain, after the inner chain stages were checked
// or not; returns the errors found
int tb_frame_finish(int index, int links) {
  Frame &frame = frames[size_t(index)];
  const hv_profile &profile = profiles[size_t(frame.profile)];
  int errors = 0;
  int inner = links ? (build.stages - 1) * frame.length : 0;
  if (frame.stage_checked != frame.length || frame.chain_checked != frame.length || frame.links_checked != inner) {
    std::printf("frame %d: %d stage, %d chain and %d inner chain slots checked of %d, %d\n", index,
                frame.stage_checked, frame.chain_checked, frame.links_checked, frame.length, inner);
    errors++;
  }
  if (frame.excused)
    std::printf("frame %d: %d stage mismatches after a double flip\n", index, frame.excused_mismatches);
  if (frame.noiseless) {
    int weight = hv_syndrome_weight(&build, &profile, frame.length, frame.chain_hard.data());
    if (weight != 0) {
      std::printf("noiseless frame %d (K %d, M %d, N %d, S %d): syndrome weight %d after the chain\n", index,
                  profile.k, profile.modulus, frame.length, frame.shorten, weight);
      errors++;
    }
  }
  frame = Frame();
  return errors;
}

// Lets the stage's output of a frame differ from the model
void tb_frame_excuse(int index) { frames[size_t(index)].excused = true; }

// Whether the single stage settles the frame when it processes it, and whether a double flip lets
// its verdict go unchecked
int tb_frame_stage_settles(int index) { return frames[size_t(index)].stage_settles; }

int tb_frame_excused(int index) { return frames[size_t(index)].excused; }

// The single stage skips the frame: every slot leaves as it came, with a zero record
void tb_frame_skip(int index) {
  Frame &frame = frames[size_t(index)];
  frame.stage_out = frame.stage_in;
  frame.stage_record_out.assign(frame.stage_record_out.size(), hv_check_record{});
  frame.stage_settles = false;
}

// Chain stage n: processed (1) or skipped (0), and settled by it
int tb_frame_chain_processed(int index, int stage) { return frames[size_t(index)].stage_processed[size_t(stage)]; }

int tb_frame_chain_settles(int index, int stage) { return frames[size_t(index)].stage_settled[size_t(stage)]; }

// Whether the record leaving chain stage n is marked. The lowest settling stage s with a mark
// channel marks the record in the place that holds it V advances after the frame's last slot
// entered stage s, s + floor((N - 1 + V) / L), and it stays marked from there on.
int tb_frame_chain_marked(int index, int stage) {
  const Frame &frame = frames[size_t(index)];
  int settled = frame.settled_stage;
  if (settled < 0 || settled >= build.stages - 1) return 0;
  long reach = (long(frame.length) - 1 + HV_MARK_DELAY) / hv_stage_spacing(&build);
  return long(settled) + reach <= long(stage);
}

int tb_profile_columns(int index) { return profiles[size_t(index)].k; }

int tb_profile_memory(int index) { return profiles[size_t(index)].modulus - 1; }

}  // extern "C"
