// Reference model calls and stimulus data of the top-level testbench
#include "../model/hv_code.h"
#include "../model/hv_model.h"
#include "svdpi.h"

#include <algorithm>
#include <cstdlib>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <fstream>
#include <map>
#include <sstream>
#include <string>
#include <vector>

namespace {

constexpr int kWords = 32;
constexpr int kProfiles = 8;
constexpr int kBanks = 2;
constexpr int kBeatBits = 128;
constexpr int kSoftBits = 4;
constexpr int kShiftMax = 4;
constexpr int kLlrBits = 5;
constexpr int kMinFrame = 32;
constexpr int kMaxFrame = 4096;

// Rotation field of an absent entry, and the fields of the table image
constexpr uint32_t kAbsent = 31;
constexpr int kRotationWord = 19;
constexpr int kRotationBits = 5;

// Status fields of dec_out_tuser
constexpr int kUncorrectableBit = 16;
constexpr int kDescInvalidBit = 17;
constexpr int kTlastEarlyBit = 18;
constexpr int kTlastMissingBit = 19;
constexpr int kWeightBit = 24;
constexpr int kWeightWidth = 19;
constexpr int kStagesBit = 44;
constexpr int kStagesWidth = 4;

// GATE of the CFG word, and the soft value of a frame that a stage skipped
constexpr int kGateBit = 24;
constexpr int kSoftLimit = 7;

// Job flags returned to the testbench
constexpr int kFlagValid = 1;
constexpr int kFlagEarly = 2;
constexpr int kFlagMissing = 4;
constexpr int kFlagUncorrectable = 8;
constexpr int kFlagExact = 16;

enum Source { kSourceRandom = 0, kSourceZero = 1, kSourceEncoder = 2 };
enum Channel { kChannelNoiseless = 0, kChannelAwgn = 1, kChannelFull = 2, kChannelGarbage = 3 };
enum Shape { kShapeNormal = 0, kShapeEarly = 1, kShapeMissing = 2, kShapeAny = 3 };

struct Image {
  std::string name;
  uint32_t words[kWords];
  // SHIFT set by the testbench rather than taken from the file
  bool shift_chosen = false;
};

struct Descriptor {
  hv_profile profile;
  int tag = 0;
  int length = 0;
  int shorten = 0;
  bool valid = false;
  int data_slots = 0;
  int info_bits = 0;
  int user_bits = 0;
};

struct DecoderJob {
  Descriptor desc;
  std::vector<uint8_t> code;    // codeword bits of the source, N * Z
  std::vector<uint8_t> source;  // information of the source, B bits
  bool source_known = false;
  bool noiseless = false;
  std::vector<int8_t> llr;  // packet, slots * Z
  int slots = 0;
  int last_slot = -1;
  int flags = 0;
  int code_weight = -1;        // model syndrome weight of code, -1 when unknown
  std::vector<uint8_t> info;  // model decision, B bits
  std::vector<int8_t> soft;   // model soft values, B values
  hv_frame_status status{};
  int beats = 0;
};

struct EncoderJob {
  Descriptor desc;
  std::vector<uint8_t> info;       // information as sent, beats * 128 bits
  std::vector<uint8_t> effective;  // information the encoder must use, B bits
  std::vector<uint8_t> code;       // model codeword, N * Z bits
  std::vector<uint8_t> observed;   // codeword seen on enc_out
  int beats = 0;
  int flags = 0;
};

hv_build build;
std::vector<Image> images;
uint32_t shadow[kBanks][kProfiles][kWords];
bool known[kBanks][kProfiles][kWords];
hv_profile committed[kBanks][kProfiles];
int committed_absent[kBanks][kProfiles];
std::map<int, DecoderJob> decoder_jobs;
std::map<int, EncoderJob> encoder_jobs;
std::map<std::pair<int, int>, int> shifted_images;
std::map<std::pair<int, int>, int> gated_images;
int next_job = 1;

// Toggled datapath register bits of all stages, by the GATE of each stage's newest frame
unsigned long long switching[2];

// Slot tag fields as a stage's watch module reports them
struct SlotReport {
  int valid = 0;
  int last = 0;
  int index = 0;
};

// The first injection taken and the last stop since the testbench cleared them, from the watch
// module of every stage
struct EccTake {
  int count = 0;
  int window = 0;
  int entry = 0;
  SlotReport slot;
};

struct EccStop {
  int count = 0;
  SlotReport check;
  SlotReport write;
  int banks = 0;
  std::vector<svBitVecVal> claimed;
};

EccTake ecc_take;
EccStop ecc_stop;

uint64_t splitmix(uint64_t *state) {
  uint64_t z = (*state += 0x9e3779b97f4a7c15ULL);
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ULL;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebULL;
  return z ^ (z >> 31);
}

int get_bit(const std::vector<uint8_t> &bits, long index) { return (bits[index >> 3] >> (index & 7)) & 1; }

void put_bit(std::vector<uint8_t> &bits, long index, int value) {
  if (value)
    bits[index >> 3] |= uint8_t(1u << (index & 7));
  else
    bits[index >> 3] &= uint8_t(~(1u << (index & 7)));
}

std::vector<uint8_t> bit_vector(long bits) { return std::vector<uint8_t>(size_t((bits + 7) / 8), 0); }

void random_bits(std::vector<uint8_t> &bits, long count, uint64_t *state) {
  for (long n = 0; n < count; n++) put_bit(bits, n, int(splitmix(state) & 1));
}

void put_field(svBitVecVal *vector, int position, int width, uint32_t value) {
  for (int n = 0; n < width; n++) {
    int bit = position + n;
    if ((value >> n) & 1u)
      vector[bit / 32] |= 1u << (bit % 32);
    else
      vector[bit / 32] &= ~(1u << (bit % 32));
  }
}

int get_vector_bit(const svBitVecVal *vector, int bit) { return (vector[bit / 32] >> (bit % 32)) & 1; }

void clear_vector(svBitVecVal *vector, int bits) {
  for (int n = 0; n < (bits + 31) / 32; n++) vector[n] = 0;
}

int delta_of(const hv_profile &profile) { return build.symbols / profile.k; }

int parity_column(int columns, int row) { return (columns / build.lane_groups) * (build.lane_groups - 2 + row) - 1; }

bool entry_absent(const hv_profile &profile, int row, int column) { return !hv_entry_present(&profile, row, column); }

// Rotation fields of a table image
uint32_t rotation_field(const uint32_t *words, int row, int column) {
  int entry = HV_MAX_COLUMNS * row + column;
  return (words[kRotationWord + entry / 6] >> (kRotationBits * (entry % 6))) & 0x1fu;
}

void set_rotation_field(uint32_t *words, int row, int column, uint32_t value) {
  int entry = HV_MAX_COLUMNS * row + column;
  uint32_t &word = words[kRotationWord + entry / 6];
  int position = kRotationBits * (entry % 6);
  word = (word & ~(0x1fu << position)) | ((value & 0x1fu) << position);
}

bool columns_supported(int columns) {
  return build.symbols % columns == 0 && columns % build.lane_groups == 0;
}

// An absent entry gets the given rotation, a present one keeps its own
void make_present(uint32_t *words, int row, int column, uint32_t rotation) {
  if (rotation_field(words, row, column) == kAbsent) set_rotation_field(words, row, column, rotation);
}

// K of a table image, from its KSEL
int image_columns(const uint32_t *words) { return 6 * (int((words[0] >> 4) & 3) + 1); }

// Absent entries (j, k) with k < K of a table image
int absent_entries(const uint32_t *words) {
  int count = 0;
  for (int j = 0; j < HV_ROWS; j++)
    for (int k = 0; k < image_columns(words); k++)
      if (rotation_field(words, j, k) == kAbsent) count++;
  return count;
}

bool same_profile(const hv_profile &a, const hv_profile &b) {
  if (a.enabled != b.enabled) return false;
  if (!a.enabled) return true;
  if (a.k != b.k || a.modulus != b.modulus || a.offset != b.offset || a.shift != b.shift || a.gate != b.gate)
    return false;
  for (int j = 0; j < HV_ROWS; j++)
    for (int k = 0; k < a.k; k++)
      if (a.delay[j][k] != b.delay[j][k] || a.rotation[j][k] != b.rotation[j][k]) return false;
  return true;
}

Descriptor make_descriptor(int bank, int profile, int tag, int length, int shorten) {
  Descriptor desc;
  desc.profile = committed[bank & 1][profile & 7];
  desc.tag = tag;
  desc.length = length;
  desc.shorten = shorten;
  desc.valid = hv_frame_geometry(&build, &desc.profile, length, shorten, &desc.data_slots, &desc.info_bits,
                                 &desc.user_bits) == 0;
  return desc;
}

// Packed information bits into one 128-bit beat
void pack_beat(const std::vector<uint8_t> &bits, long count, int beat, svBitVecVal *data) {
  clear_vector(data, kBeatBits);
  for (int n = 0; n < kBeatBits; n++) {
    long b = long(beat) * kBeatBits + n;
    if (b < count && get_bit(bits, b)) data[n / 32] |= 1u << (n % 32);
  }
}

int hex_digit(char c) {
  if (c >= '0' && c <= '9') return c - '0';
  if (c >= 'a' && c <= 'f') return c - 'a' + 10;
  if (c >= 'A' && c <= 'F') return c - 'A' + 10;
  return -1;
}

bool read_image(const std::string &path, Image *image) {
  std::ifstream in(path);
  if (!in) return false;
  std::string line;
  int count = 0;
  while (std::getline(in, line)) {
    std::string text = line.substr(0, line.find_first_of("#/"));
    text.erase(std::remove_if(text.begin(), text.end(), [](char c) { return c == ' ' || c == '\t' || c == '\r'; }),
               text.end());
    if (text.empty()) continue;
    if (count == kWords || text.size() > 8) return false;
    uint32_t value = 0;
    for (char c : text) {
      int digit = hex_digit(c);
      if (digit < 0) return false;
      value = value << 4 | uint32_t(digit);
    }
    image->words[count++] = value;
  }
  return count == kWords;
}

// Symbol and slot of the variable on edge (row, column) of check (row, slot, lane), false for an
// absent entry or a slot before the frame
bool edge_variable(const hv_profile &profile, int row, int slot, int lane, int column, int *variable_slot,
                   int *symbol) {
  if (entry_absent(profile, row, column)) return false;
  int delta = delta_of(profile);
  *variable_slot = slot - profile.delay[row][column];
  *symbol = column * delta + (lane + profile.rotation[row][column]) % delta;
  return *variable_slot >= 0;
}

void fill_channel(DecoderJob &job, int channel, double ebn0, uint64_t *state) {
  const Descriptor &desc = job.desc;
  const int symbols = build.symbols;
  long count = long(desc.length) * symbols;
  job.llr.assign(size_t(count), 0);
  job.noiseless = channel == kChannelNoiseless || channel == kChannelFull;

  if (channel == kChannelAwgn) {
    double rate = double(symbols - 3 * delta_of(desc.profile)) / symbols;
    hv_awgn_llr(state, ebn0, rate, job.code.data(), int(count), job.llr.data());
    return;
  }
  for (long n = 0; n < count; n++) {
    int bit = get_bit(job.code, n);
    uint64_t draw = splitmix(state);
    int magnitude = channel == kChannelFull ? 15 : 1 + int(draw % 15);
    if (channel == kChannelGarbage) {
      job.llr[n] = int8_t(int(draw % 32) - 16);
    } else if (bit) {
      job.llr[n] = int8_t(magnitude == 15 && ((draw >> 8) & 1) ? -16 : -magnitude);
    } else {
      job.llr[n] = int8_t(magnitude);
    }
  }
}

DecoderJob *decoder_job(int id) {
  auto it = decoder_jobs.find(id);
  if (it == decoder_jobs.end()) {
    std::fprintf(stderr, "tb_model_dpi: no decoder job %d\n", id);
    return nullptr;
  }
  return &it->second;
}

EncoderJob *encoder_job(int id) {
  auto it = encoder_jobs.find(id);
  if (it == encoder_jobs.end()) {
    std::fprintf(stderr, "tb_model_dpi: no encoder job %d\n", id);
    return nullptr;
  }
  return &it->second;
}

}  // namespace

extern "C" {

// Model build and profile images

void tb_model_init(int layout) {
  hv_build_default(&build, layout);
  std::memset(shadow, 0, sizeof shadow);
  std::memset(known, 0, sizeof known);
  std::memset(committed, 0, sizeof committed);
  std::memset(committed_absent, 0, sizeof committed_absent);
}

int tb_slot_symbols() { return build.symbols; }

// Build without shortening, where a descriptor with S > 0 is invalid
void tb_model_shortening(int enabled) { build.shortening = enabled; }

// Reads a list of profile image paths, one a line; returns the number of images or -1
int tb_images_load(const char *list_path) {
  std::ifstream list(list_path);
  if (!list) {
    std::fprintf(stderr, "tb_model_dpi: cannot read %s\n", list_path);
    return -1;
  }
  std::string path;
  while (std::getline(list, path)) {
    if (path.empty()) continue;
    Image image;
    std::string base = path.substr(path.find_last_of('/') + 1);
    image.name = base.substr(0, base.find('.'));
    if (!read_image(path, &image)) {
      std::fprintf(stderr, "tb_model_dpi: %s is not a 32-word profile image\n", path.c_str());
      return -1;
    }
    images.push_back(image);
  }
  return int(images.size());
}

int tb_images() { return int(images.size()); }

const char *tb_image_name(int image) { return images.at(size_t(image)).name.c_str(); }

unsigned tb_image_word(int image, int word) { return images.at(size_t(image)).words[word]; }

// The model's rule number for an image (0 when it passes)
int tb_image_rule(int image) {
  hv_profile profile;
  return hv_profile_from_words(&build, images.at(size_t(image)).words, &profile);
}

int tb_image_enabled(int image) { return int(images.at(size_t(image)).words[0] & 1); }

// New image: a copy of an image that breaks the given rule first, or -1 when none was found
int tb_image_violate(int image, int rule, unsigned long long seed) {
  uint64_t state = seed;
  const Image &base = images.at(size_t(image));
  hv_profile profile;
  hv_profile_from_words(&build, base.words, &profile);
  int columns = profile.k;
  int delta = delta_of(profile);

  for (int attempt = 0; attempt < 4000; attempt++) {
    Image trial = base;
    uint64_t draw = splitmix(&state);
    int row = int(draw % HV_ROWS);
    int column = int((draw >> 8) % uint64_t(columns));
    int byte = 4 + HV_MAX_COLUMNS * row + column;
    auto set_delay = [&](int value) {
      uint32_t &word = trial.words[byte / 4];
      word = (word & ~(0xffu << (8 * (byte % 4)))) | (uint32_t(value & 0xff) << (8 * (byte % 4)));
    };
    switch (rule) {
      case 1:
        if ((draw >> 40) % 3 == 2) {
          uint32_t shift = uint32_t(kShiftMax + 1 + int((draw >> 48) % 3));
          trial.words[0] = (trial.words[0] & ~(7u << 20)) | (shift << 20);
        } else if ((draw >> 40) % 3 == 1) {
          int modulus = (draw >> 42 & 1) ? build.max_memory + 2 : 1;
          trial.words[0] = (trial.words[0] & ~(0x7fu << 8)) | (uint32_t(modulus) << 8);
        } else {
          set_rotation_field(trial.words, row, column, uint32_t(delta) + uint32_t((draw >> 16) % (kAbsent - delta)));
        }
        break;
      case 2: {
        int parity = parity_column(columns, row);
        column = parity;
        byte = 4 + HV_MAX_COLUMNS * row + column;
        set_delay(profile.delay[row][parity] == 0 ? 12 + int((draw >> 16) % 40) : 0);
        break;
      }
      case 3:
        set_delay(1 + int((draw >> 16) % 11));
        break;
      case 4:
        set_delay(int((draw >> 16) % uint64_t(profile.modulus)));
        break;
      case 5:
        set_rotation_field(trial.words, row, parity_column(columns, row), kAbsent);
        break;
      case 6: {
        // One present entry left in the column, the parity entry where the column has one
        int kept = int((draw >> 16) % HV_ROWS);
        for (int i = 0; i < HV_ROWS; i++)
          if (column == parity_column(columns, i)) kept = i;
        for (int j = 0; j < HV_ROWS; j++) {
          uint32_t rotation = uint32_t((draw >> (24 + 5 * j)) % uint64_t(delta));
          if (j != kept) set_rotation_field(trial.words, j, column, kAbsent);
          else make_present(trial.words, j, column, rotation);
        }
        break;
      }
      case 7:
        // Only the parity column left in the row; the other rows get every entry, so that each
        // column keeps two
        for (int k = 0; k < columns; k++) {
          for (int j = 0; j < HV_ROWS; j++) {
            uint32_t rotation = uint32_t(splitmix(&state) % uint64_t(delta));
            bool present = j != row || k == parity_column(columns, row);
            if (!present) set_rotation_field(trial.words, j, k, kAbsent);
            else make_present(trial.words, j, k, rotation);
          }
        }
        break;
      default:
        return -1;
    }
    if (rule != 1 && column >= columns) continue;
    hv_profile check;
    if (hv_profile_from_words(&build, trial.words, &check) == rule) {
      trial.name = base.name + "_rule" + std::to_string(rule);
      trial.shift_chosen = true;
      images.push_back(trial);
      return int(images.size()) - 1;
    }
  }
  return -1;
}

// New image: a copy with the rotation field of one entry between delta and the absent marker, which
// rule 1 refuses, or -1
int tb_image_rotation_above(int image, unsigned long long seed) {
  uint64_t state = seed;
  Image trial = images.at(size_t(image));
  int columns = image_columns(trial.words);
  if (!columns_supported(columns)) return -1;
  int delta = build.symbols / columns;
  uint64_t draw = splitmix(&state);
  int row = int(draw % HV_ROWS);
  int column = int((draw >> 8) % uint64_t(columns));
  set_rotation_field(trial.words, row, column, uint32_t(delta) + uint32_t((draw >> 16) % (kAbsent - delta)));
  trial.name += "_rotation";
  trial.shift_chosen = true;
  images.push_back(trial);
  return int(images.size()) - 1;
}

// New image: an irregular copy that meets every rule, or -1. One row keeps two or three columns,
// its parity column among them, so that most columns have degree 2, and a few more entries of
// degree-3 columns are left out where the other rows keep two columns or more.
int tb_image_thin(int image, unsigned long long seed) {
  uint64_t state = seed;
  const Image &base = images.at(size_t(image));
  int columns = image_columns(base.words);
  if (!columns_supported(columns)) return -1;

  for (int attempt = 0; attempt < 100; attempt++) {
    Image trial = base;
    bool present[HV_ROWS][HV_MAX_COLUMNS];
    int column_degree[HV_MAX_COLUMNS] = {};
    int row_degree[HV_ROWS] = {};
    for (int j = 0; j < HV_ROWS; j++) {
      for (int k = 0; k < columns; k++) {
        present[j][k] = rotation_field(trial.words, j, k) != kAbsent;
        column_degree[k] += present[j][k];
        row_degree[j] += present[j][k];
      }
    }
    auto leave_out = [&](int j, int k) {
      if (!present[j][k] || k == parity_column(columns, j) || column_degree[k] <= 2 || row_degree[j] <= 2) return;
      present[j][k] = false;
      column_degree[k]--;
      row_degree[j]--;
      set_rotation_field(trial.words, j, k, kAbsent);
    };

    // Low-degree row
    int low = int(splitmix(&state) % HV_ROWS);
    int keep = 2 + int(splitmix(&state) % 2);
    for (int n = 0; n < 4 * columns && row_degree[low] > keep; n++)
      leave_out(low, int(splitmix(&state) % uint64_t(columns)));

    // A few more entries
    int more = 1 + int(splitmix(&state) % uint64_t(columns / 3));
    for (int n = 0; n < 8 * columns && more > 0; n++) {
      int j = int(splitmix(&state) % HV_ROWS);
      int k = int(splitmix(&state) % uint64_t(columns));
      int before = absent_entries(trial.words);
      leave_out(j, k);
      if (absent_entries(trial.words) != before) more--;
    }

    hv_profile check;
    if (absent_entries(trial.words) > absent_entries(base.words) &&
        hv_profile_from_words(&build, trial.words, &check) == 0) {
      trial.name = base.name + "_thin";
      images.push_back(trial);
      return int(images.size()) - 1;
    }
  }
  return -1;
}

// Entries left out of an image, counted over k < K
int tb_image_absent(int image) { return absent_entries(images.at(size_t(image)).words); }

// New image: a valid copy with another min-sum offset, or -1
int tb_image_reoffset(int image) {
  Image trial = images.at(size_t(image));
  int offset = (trial.words[0] >> 16) & 7;
  trial.words[0] = (trial.words[0] & ~(7u << 16)) | (uint32_t((offset + 1) % 4) << 16);
  trial.name += "_offset";
  trial.shift_chosen = true;
  hv_profile check;
  if (hv_profile_from_words(&build, trial.words, &check) != 0) return -1;
  images.push_back(trial);
  return int(images.size()) - 1;
}

// New image: a copy with another KSEL (0 to 3 for K = 6 to 24), whatever the rules say of it
int tb_image_degree(int image, int select) {
  Image trial = images.at(size_t(image));
  trial.words[0] = (trial.words[0] & ~(3u << 4)) | (uint32_t(select & 3) << 4);
  trial.name += "_k" + std::to_string(6 * ((select & 3) + 1));
  trial.shift_chosen = true;
  images.push_back(trial);
  return int(images.size()) - 1;
}

// A copy of an image with the soft output's SHIFT set, made once for each image and SHIFT
int tb_image_reshift(int image, int shift) {
  auto key = std::make_pair(image, shift);
  auto found = shifted_images.find(key);
  if (found != shifted_images.end()) return found->second;
  Image trial = images.at(size_t(image));
  trial.words[0] = (trial.words[0] & ~(7u << 20)) | (uint32_t(shift & 7) << 20);
  trial.name += "_s" + std::to_string(shift & 7);
  trial.shift_chosen = true;
  images.push_back(trial);
  shifted_images[key] = int(images.size()) - 1;
  return int(images.size()) - 1;
}

int tb_image_shift_chosen(int image) { return images.at(size_t(image)).shift_chosen; }

// A copy of an image with GATE set or clear, made once for each image and value. It keeps the
// image's own choice of SHIFT, so that a copy of a file image still gets one when it is loaded.
int tb_image_regate(int image, int gate) {
  auto key = std::make_pair(image, gate & 1);
  auto found = gated_images.find(key);
  if (found != gated_images.end()) return found->second;
  Image trial = images.at(size_t(image));
  trial.words[0] = (trial.words[0] & ~(1u << kGateBit)) | (uint32_t(gate & 1) << kGateBit);
  trial.name += gate & 1 ? "_gate" : "_nogate";
  images.push_back(trial);
  gated_images[key] = int(images.size()) - 1;
  return int(images.size()) - 1;
}

int tb_image_gate(int image) { return int((images.at(size_t(image)).words[0] >> kGateBit) & 1u); }

// New image: a copy with M = MAX_MEMORY + 1 and every nonzero delay above 31, so that no tap of a
// 32-slot frame reads a slot of its own frame, or -1 when the build's memory is too small. Each
// column takes three of the delays 0, 33, 46 and 59, one per residue class mod 4.
int tb_image_far(int image) {
  const int far[HV_ROWS] = {33, 46, 59};
  Image trial = images.at(size_t(image));
  int columns = image_columns(trial.words);
  if (!columns_supported(columns) || build.max_memory < far[HV_ROWS - 1]) return -1;
  trial.words[0] = (trial.words[0] & ~(0x7fu << 8)) | (uint32_t(build.max_memory + 1) << 8);
  for (int k = 0; k < columns; k++) {
    for (int j = 0; j < HV_ROWS; j++) {
      int delay = k == parity_column(columns, j) ? 0 : far[(j + k) % HV_ROWS];
      int byte = 4 + HV_MAX_COLUMNS * j + k;
      uint32_t &word = trial.words[byte / 4];
      word = (word & ~(0xffu << (8 * (byte % 4)))) | (uint32_t(delay) << (8 * (byte % 4)));
    }
  }
  hv_profile check;
  if (hv_profile_from_words(&build, trial.words, &check) != 0) return -1;
  trial.name += "_far";
  images.push_back(trial);
  return int(images.size()) - 1;
}

// Smallest nonzero delay in use of a column, negated when its entry is absent, or 0 when the
// column has none
int tb_image_nearest(int image, int column) {
  hv_profile profile;
  if (hv_profile_from_words(&build, images.at(size_t(image)).words, &profile) != 0) return 0;
  int nearest = 0;
  for (int j = 0; j < HV_ROWS; j++) {
    int delay = profile.delay[j][column];
    if (delay == 0 || (nearest != 0 && delay >= std::abs(nearest))) continue;
    nearest = entry_absent(profile, j, column) ? -delay : delay;
  }
  return nearest;
}

// New image: a copy with the entry of the smallest nonzero delay of a column left out, or -1 when
// the copy breaks a rule
int tb_image_leave_nearest(int image, int column) {
  hv_profile profile;
  Image trial = images.at(size_t(image));
  if (hv_profile_from_words(&build, trial.words, &profile) != 0) return -1;
  int row = -1;
  for (int j = 0; j < HV_ROWS; j++) {
    int delay = profile.delay[j][column];
    if (delay != 0 && (row < 0 || delay < profile.delay[row][column])) row = j;
  }
  if (row < 0) return -1;
  set_rotation_field(trial.words, row, column, kAbsent);
  if (hv_profile_from_words(&build, trial.words, &profile) != 0) return -1;
  trial.name += "_gap" + std::to_string(column);
  images.push_back(trial);
  return int(images.size()) - 1;
}

// Table banks as written over APB, and their committed profiles

void tb_table_write(int bank, int profile, int word, unsigned value, int strobe) {
  uint32_t &target = shadow[bank][profile][word];
  for (int n = 0; n < 4; n++)
    if ((strobe >> n) & 1) target = (target & ~(0xffu << (8 * n))) | (value & (0xffu << (8 * n)));
  known[bank][profile][word] = known[bank][profile][word] || strobe == 0xf;
}

unsigned tb_table_word(int bank, int profile, int word) { return shadow[bank][profile][word]; }

int tb_table_known(int bank, int profile, int word) { return known[bank][profile][word]; }

// After reset the table contents are undefined and every profile is disabled
void tb_table_reset() {
  std::memset(known, 0, sizeof known);
  std::memset(committed, 0, sizeof committed);
  std::memset(committed_absent, 0, sizeof committed_absent);
}

// Commit rules for a bank: returns the first failing rule of the lowest failing profile, or 0,
// and -1 when an enabled profile was not written completely
int tb_table_check(int bank, int *error_profile) {
  *error_profile = 0;
  for (int p = 0; p < kProfiles; p++) {
    if (!known[bank][p][0]) return -1;
    if (!(shadow[bank][p][0] & 1)) continue;
    for (int w = 1; w < kWords - 1; w++)
      if (!known[bank][p][w]) return -1;
    hv_profile profile;
    int rule = hv_profile_from_words(&build, shadow[bank][p], &profile);
    if (rule != 0) {
      *error_profile = p;
      return rule;
    }
  }
  return 0;
}

void tb_table_commit(int bank) {
  for (int p = 0; p < kProfiles; p++) {
    hv_profile profile{};
    bool enabled = shadow[bank][p][0] & 1;
    if (enabled) hv_profile_from_words(&build, shadow[bank][p], &profile);
    committed[bank][p] = profile;
    committed_absent[bank][p] = enabled ? absent_entries(shadow[bank][p]) : 0;
  }
}

// A profile that a commit of bank would leave as the active bank has it
int tb_table_stable(int bank, int active_bank, int profile) {
  hv_profile written{};
  if (shadow[bank][profile][0] & 1) hv_profile_from_words(&build, shadow[bank][profile], &written);
  return same_profile(written, committed[active_bank][profile]);
}

int tb_profile_enabled(int bank, int profile) { return committed[bank][profile].enabled; }

// Absent entries of a committed profile; an irregular profile has at least one
int tb_profile_absent(int bank, int profile) { return committed_absent[bank][profile]; }

int tb_profile_same(int profile) { return same_profile(committed[0][profile], committed[1][profile]); }

int tb_profile_memory(int bank, int profile) { return committed[bank][profile].modulus - 1; }

int tb_profile_columns(int bank, int profile) { return committed[bank][profile].k; }

int tb_profile_shift(int bank, int profile) { return committed[bank][profile].shift; }

int tb_profile_gate(int bank, int profile) { return committed[bank][profile].gate; }

// Stage gating: the stage spacing L and the mark delay V of the build
int tb_stage_spacing() { return hv_stage_spacing(&build); }

int tb_mark_delay() { return HV_MARK_DELAY; }

int tb_profile_info_bits(int bank, int profile) {
  const hv_profile &p = committed[bank][profile];
  return p.k ? build.symbols - 3 * delta_of(p) : 0;
}

// B of a descriptor, or -1 when it is invalid
int tb_frame_bits(int bank, int profile, int length, int shorten) {
  Descriptor desc = make_descriptor(bank, profile, 0, length, shorten);
  return desc.valid ? desc.user_bits : -1;
}

// Decoder jobs

int tb_dec_new(int bank, int profile, int tag, int length, int shorten) {
  int id = next_job++;
  DecoderJob &job = decoder_jobs[id];
  job.desc = make_descriptor(bank, profile, tag, length, shorten);
  return id;
}

// Codeword behind the LLRs: random or zero information encoded by the model, or the coded frame
// that the design's encoder produced for an encoder job
void tb_dec_source(int id, int source, unsigned long long seed, int encoder_id) {
  DecoderJob *job = decoder_job(id);
  if (!job) return;
  Descriptor &desc = job->desc;
  uint64_t state = seed;
  long count = long(desc.length) * build.symbols;
  job->code = bit_vector(count);
  job->source_known = false;
  job->code_weight = -1;

  if (source == kSourceEncoder) {
    EncoderJob *encoder = encoder_job(encoder_id);
    if (!encoder) return;
    for (long n = 0; n < count && n < long(encoder->observed.size()) * 8; n++)
      put_bit(job->code, n, get_bit(encoder->observed, n));
    if (encoder->desc.valid && desc.valid && encoder->desc.length == desc.length &&
        encoder->desc.shorten == desc.shorten && same_profile(encoder->desc.profile, desc.profile)) {
      job->source = encoder->effective;
      job->source_known = true;
      job->code_weight = hv_syndrome_weight(&build, &desc.profile, desc.length, job->code.data());
    }
    return;
  }
  if (!desc.valid) {
    random_bits(job->code, count, &state);
    return;
  }
  job->source = bit_vector(desc.user_bits);
  if (source == kSourceRandom) random_bits(job->source, desc.user_bits, &state);
  hv_encode(&build, &desc.profile, desc.length, desc.shorten, job->source.data(), job->code.data());
  job->source_known = true;
  job->code_weight = hv_syndrome_weight(&build, &desc.profile, desc.length, job->code.data());
}

// The codeword, information and LLRs of another job of the same length, so that one channel
// frame can be decoded under two profiles
void tb_dec_copy(int id, int from) {
  DecoderJob *job = decoder_job(id);
  DecoderJob *source = decoder_job(from);
  if (!job || !source) return;
  job->code = source->code;
  job->source = source->source;
  job->source_known = source->source_known;
  job->code_weight = source->code_weight;
  job->noiseless = source->noiseless;
  job->llr = source->llr;
  job->llr.resize(size_t(job->desc.length) * build.symbols, 0);
}

// Model syndrome weight of the codeword behind a job's LLRs, -1 when it has none
int tb_dec_code_syndrome(int id) {
  DecoderJob *job = decoder_job(id);
  return job ? job->code_weight : -1;
}

void tb_dec_channel(int id, int channel, double ebn0, unsigned long long seed) {
  DecoderJob *job = decoder_job(id);
  if (!job) return;
  uint64_t state = seed;
  fill_channel(*job, channel, ebn0, &state);
}

// Wrong sign on every variable of check (row, slot, lane) inside the frame
void tb_dec_flip_check(int id, int row, int slot, int lane) {
  DecoderJob *job = decoder_job(id);
  if (!job || !job->desc.valid) return;
  const hv_profile &profile = job->desc.profile;
  for (int k = 0; k < profile.k; k++) {
    int y = 0;
    int symbol = 0;
    if (!edge_variable(profile, row, slot, lane, k, &y, &symbol)) continue;
    int8_t &value = job->llr[size_t(y) * build.symbols + symbol];
    value = int8_t(value < 0 ? 15 : -15);
  }
  job->noiseless = false;
}

void tb_dec_flip_symbol(int id, int slot, int symbol) {
  DecoderJob *job = decoder_job(id);
  if (!job) return;
  int8_t &value = job->llr[size_t(slot) * build.symbols + symbol];
  value = int8_t(value < 0 ? 15 : -15);
  job->noiseless = false;
}

// Random LLRs at forced positions, which the decoder must ignore
void tb_dec_forced_garbage(int id, unsigned long long seed) {
  DecoderJob *job = decoder_job(id);
  if (!job || !job->desc.valid) return;
  uint64_t state = seed;
  std::vector<uint8_t> mask(size_t(build.symbols));
  for (int t = 0; t < job->desc.length; t++) {
    hv_forced_mask(&build, &job->desc.profile, job->desc.length, job->desc.shorten, t, mask.data());
    for (int s = 0; s < build.symbols; s++)
      if (mask[s]) job->llr[size_t(t) * build.symbols + s] = int8_t(int(splitmix(&state) % 32) - 16);
  }
}

// Packet on llr_*: N slots, tlast early on slot arg, N + arg slots with tlast on the last, or arg
// slots for an invalid descriptor
void tb_dec_packet(int id, int shape, int arg, unsigned long long seed) {
  DecoderJob *job = decoder_job(id);
  if (!job) return;
  uint64_t state = seed;
  const int symbols = build.symbols;
  int length = job->desc.length;
  job->flags = 0;

  switch (shape) {
    case kShapeEarly:
      job->slots = arg + 1;
      job->last_slot = -1;
      job->flags |= kFlagEarly;
      break;
    case kShapeMissing:
      job->slots = length + arg;
      job->last_slot = length - 1;
      job->flags |= kFlagMissing;
      break;
    case kShapeAny:
      job->slots = arg;
      job->last_slot = -1;
      break;
    default:
      job->slots = length;
      job->last_slot = length - 1;
      break;
  }
  size_t have = job->llr.size();
  job->llr.resize(size_t(job->slots) * symbols, 0);
  for (size_t n = have; n < job->llr.size(); n++) job->llr[n] = int8_t(int(splitmix(&state) % 32) - 16);
}

// Prediction of the decoded frame; returns its number of beats
int tb_dec_finish(int id) {
  DecoderJob *job = decoder_job(id);
  if (!job) return 0;
  Descriptor &desc = job->desc;
  const int symbols = build.symbols;

  if (!desc.valid) {
    job->flags = 0;
    job->last_slot = -1;
    job->status = hv_frame_status{};
    job->status.desc_invalid = 1;
    job->info.clear();
    job->soft.clear();
    job->beats = 1;
    return job->beats;
  }

  std::vector<int8_t> frame(size_t(desc.length) * symbols, 0);
  size_t used = std::min(frame.size(), job->llr.size());
  std::copy(job->llr.begin(), job->llr.begin() + long(used), frame.begin());

  job->info = bit_vector(std::max(desc.user_bits, 1));
  job->soft.assign(size_t(std::max(desc.user_bits, 1)), 0);
  hv_decode_soft(&build, &desc.profile, desc.length, desc.shorten, frame.data(), job->info.data(), nullptr,
                 job->soft.data(), &job->status);
  job->status.tag = desc.tag;
  job->status.tlast_early = (job->flags & kFlagEarly) != 0;
  job->status.tlast_missing = (job->flags & kFlagMissing) != 0;

  // A second call after the LLRs were changed must not keep the first call's flags
  job->flags &= ~(kFlagUncorrectable | kFlagExact);
  job->flags |= kFlagValid;
  if (job->status.uncorrectable) job->flags |= kFlagUncorrectable;
  if (job->source_known && job->noiseless && !(job->flags & (kFlagEarly | kFlagMissing))) job->flags |= kFlagExact;
  job->beats = std::max((desc.user_bits + kBeatBits - 1) / kBeatBits, 1);
  return job->beats;
}

int tb_dec_slots(int id) {
  DecoderJob *job = decoder_job(id);
  return job ? job->slots : 0;
}

int tb_dec_last_slot(int id) {
  DecoderJob *job = decoder_job(id);
  return job ? job->last_slot : -1;
}

int tb_dec_flags(int id) {
  DecoderJob *job = decoder_job(id);
  return job ? job->flags : 0;
}

int tb_dec_user_bits(int id) {
  DecoderJob *job = decoder_job(id);
  return job && job->desc.valid ? job->desc.user_bits : 0;
}

int tb_dec_info_bits(int id) {
  DecoderJob *job = decoder_job(id);
  return job && job->desc.valid ? job->desc.info_bits : 0;
}

// Stages that process the frame (0 for an invalid descriptor), and the lowest stage that settles
// it, or -1
int tb_dec_stages(int id) {
  DecoderJob *job = decoder_job(id);
  return job ? job->status.stages : 0;
}

int tb_dec_settled(int id) {
  DecoderJob *job = decoder_job(id);
  return job && job->desc.valid ? job->status.settled_stage : -1;
}

// Lowest stage up to limit that settles the frame as its LLRs stand, -1 when none of them does.
// These are the stages that the decoder runs before it can skip any, so a frame kept on this
// answer has the same settled_stage once finished. A search that throws most of its frames away
// then does not decode them whole.
int tb_dec_settle_probe(int id, int limit) {
  DecoderJob *job = decoder_job(id);
  if (!job || !job->desc.valid) return -1;
  const Descriptor &desc = job->desc;
  hv::Code code = hv::make_code(build, desc.profile);
  hv::Geometry geometry = hv::make_geometry(code, desc.length, desc.shorten);
  std::vector<uint8_t> forced = hv::forced_symbols(code, geometry);
  size_t count = size_t(desc.length) * build.symbols;
  std::vector<int8_t> posterior(count);
  std::vector<int8_t> next(count);
  for (size_t n = 0; n < count; n++) {
    int value = n < job->llr.size() ? job->llr[n] : 0;
    value = std::min(std::max(value, -hv::kLlrMax), hv::kLlrMax);
    posterior[n] = int8_t(forced[n] ? hv::kPosteriorMax : value);
  }

  std::vector<hv_check_record> records_a(size_t(desc.length));
  std::vector<hv_check_record> records_b(size_t(desc.length));
  const hv_check_record *old_records = nullptr;
  hv_check_record *new_records = records_a.data();
  for (int stage = 0; stage <= limit && stage < build.stages; stage++) {
    if (hv_stage_frame_settle(&build, &desc.profile, desc.length, desc.shorten, posterior.data(), old_records,
                              next.data(), new_records))
      return stage;
    posterior.swap(next);
    old_records = new_records;
    new_records = new_records == records_a.data() ? records_b.data() : records_a.data();
  }
  return -1;
}

// 1 when every predicted soft value of the frame is 7 or -7
int tb_dec_soft_saturated(int id) {
  DecoderJob *job = decoder_job(id);
  if (!job || !job->desc.valid) return 0;
  for (int b = 0; b < job->desc.user_bits; b++)
    if (std::abs(int(job->soft[size_t(b)])) != kSoftLimit) return 0;
  return 1;
}

long long tb_dec_corrected(int id, int zeros) {
  DecoderJob *job = decoder_job(id);
  if (!job) return 0;
  return zeros ? job->status.corrected_zeros : job->status.corrected_ones;
}

void tb_dec_slot(int id, int slot, svBitVecVal *data, svBit *last) {
  DecoderJob *job = decoder_job(id);
  const int symbols = build.symbols;
  clear_vector(data, symbols * kLlrBits);
  *last = 0;
  if (!job) return;
  for (int s = 0; s < symbols; s++)
    put_field(data, s * kLlrBits, kLlrBits, uint32_t(job->llr[size_t(slot) * symbols + s]) & 0x1fu);
  *last = slot == job->slots - 1;
}

// Expected beat from the model, and the source information for noiseless frames
void tb_dec_beat(int id, int beat, svBitVecVal *expected, svBitVecVal *source) {
  DecoderJob *job = decoder_job(id);
  clear_vector(expected, kBeatBits);
  clear_vector(source, kBeatBits);
  if (!job || !job->desc.valid) return;
  pack_beat(job->info, job->desc.user_bits, beat, expected);
  if (job->source_known) pack_beat(job->source, job->desc.user_bits, beat, source);
}

// Expected soft beat: nibble b holds q of bit 128 * beat + b, zero above B and in error frames
void tb_dec_soft_beat(int id, int beat, svBitVecVal *expected) {
  DecoderJob *job = decoder_job(id);
  clear_vector(expected, kBeatBits * kSoftBits);
  if (!job || !job->desc.valid) return;
  for (int n = 0; n < kBeatBits; n++) {
    long b = long(beat) * kBeatBits + n;
    if (b < job->desc.user_bits) put_field(expected, n * kSoftBits, kSoftBits, uint32_t(job->soft[size_t(b)]) & 0xfu);
  }
}

// SHIFT of the frame's profile, or -1 for an invalid descriptor
int tb_dec_shift(int id) {
  DecoderJob *job = decoder_job(id);
  return job && job->desc.valid ? job->desc.profile.shift : -1;
}

void tb_dec_user(int id, svBitVecVal *user) {
  DecoderJob *job = decoder_job(id);
  clear_vector(user, 48);
  if (!job) return;
  const hv_frame_status &status = job->status;
  put_field(user, 0, 16, uint32_t(job->desc.tag));
  put_field(user, kUncorrectableBit, 1, uint32_t(status.uncorrectable));
  put_field(user, kDescInvalidBit, 1, uint32_t(status.desc_invalid));
  put_field(user, kTlastEarlyBit, 1, uint32_t(status.tlast_early));
  put_field(user, kTlastMissingBit, 1, uint32_t(status.tlast_missing));
  put_field(user, kWeightBit, kWeightWidth, uint32_t(status.syndrome_weight));
  put_field(user, kStagesBit, kStagesWidth, uint32_t(status.stages));
}

void tb_dec_free(int id) { decoder_jobs.erase(id); }

// Encoder jobs

int tb_enc_new(int bank, int profile, int tag, int length, int shorten) {
  int id = next_job++;
  EncoderJob &job = encoder_jobs[id];
  job.desc = make_descriptor(bank, profile, tag, length, shorten);
  return id;
}

// Information packet: shape normal, early (arg beats), missing (arg extra beats) or any (arg beats)
void tb_enc_packet(int id, int shape, int arg, int ones, unsigned long long seed) {
  EncoderJob *job = encoder_job(id);
  if (!job) return;
  uint64_t state = seed;
  Descriptor &desc = job->desc;
  int needed = std::max((desc.user_bits + kBeatBits - 1) / kBeatBits, 1);
  job->flags = 0;

  switch (shape) {
    case kShapeEarly:
      job->beats = arg;
      job->flags |= kFlagEarly;
      break;
    case kShapeMissing:
      job->beats = needed + arg;
      job->flags |= kFlagMissing;
      break;
    case kShapeAny:
      job->beats = arg;
      break;
    default:
      job->beats = needed;
      break;
  }
  long sent_bits = long(job->beats) * kBeatBits;
  job->info = bit_vector(sent_bits);
  if (ones)
    for (long n = 0; n < sent_bits; n++) put_bit(job->info, n, 1);
  else
    random_bits(job->info, sent_bits, &state);

  // Bits the encoder uses: the first B bits, zero where an early tlast cut the packet short
  job->effective = bit_vector(std::max(desc.user_bits, 1));
  if (desc.valid)
    for (long b = 0; b < desc.user_bits; b++) put_bit(job->effective, b, b < sent_bits ? get_bit(job->info, b) : 0);
}

// Expected coded frame; returns its number of slots, zero for an invalid descriptor
int tb_enc_finish(int id) {
  EncoderJob *job = encoder_job(id);
  if (!job) return 0;
  Descriptor &desc = job->desc;
  if (!desc.valid) {
    job->flags &= ~(kFlagEarly | kFlagMissing);
    return 0;
  }
  job->flags |= kFlagValid;
  long count = long(desc.length) * build.symbols;
  job->code = bit_vector(count);
  job->observed = bit_vector(count);
  hv_encode(&build, &desc.profile, desc.length, desc.shorten, job->effective.data(), job->code.data());
  return desc.length;
}

int tb_enc_beats(int id) {
  EncoderJob *job = encoder_job(id);
  return job ? job->beats : 0;
}

int tb_enc_flags(int id) {
  EncoderJob *job = encoder_job(id);
  return job ? job->flags : 0;
}

int tb_enc_data_slots(int id) {
  EncoderJob *job = encoder_job(id);
  return job && job->desc.valid ? job->desc.data_slots : 0;
}

int tb_enc_user_bits(int id) {
  EncoderJob *job = encoder_job(id);
  return job && job->desc.valid ? job->desc.user_bits : 0;
}

int tb_enc_info_bits(int id) {
  EncoderJob *job = encoder_job(id);
  return job && job->desc.valid ? job->desc.info_bits : 0;
}

void tb_enc_beat(int id, int beat, svBitVecVal *data, svBit *last) {
  EncoderJob *job = encoder_job(id);
  clear_vector(data, kBeatBits);
  *last = 0;
  if (!job) return;
  pack_beat(job->info, long(job->beats) * kBeatBits, beat, data);
  *last = beat == job->beats - 1;
}

void tb_enc_slot(int id, int slot, svBitVecVal *data) {
  EncoderJob *job = encoder_job(id);
  const int symbols = build.symbols;
  clear_vector(data, symbols);
  if (!job || job->code.empty()) return;
  for (int s = 0; s < symbols; s++)
    if (get_bit(job->code, long(slot) * symbols + s)) data[s / 32] |= 1u << (s % 32);
}

void tb_enc_observe(int id, int slot, const svBitVecVal *data) {
  EncoderJob *job = encoder_job(id);
  if (!job || job->observed.empty()) return;
  const int symbols = build.symbols;
  for (int s = 0; s < symbols; s++) put_bit(job->observed, long(slot) * symbols + s, get_vector_bit(data, s));
}

// Syndrome weight of the coded frame seen on enc_out
int tb_enc_syndrome(int id) {
  EncoderJob *job = encoder_job(id);
  if (!job || job->observed.empty()) return -1;
  return hv_syndrome_weight(&build, &job->desc.profile, job->desc.length, job->observed.data());
}

void tb_enc_free(int id) { encoder_jobs.erase(id); }

// Stage switching, added by the watch module of every stage

void tb_switching_add(int gate, unsigned long long bits) { switching[gate != 0] += bits; }

unsigned long long tb_switching(int gate) { return switching[gate != 0]; }

void tb_switching_clear() { switching[0] = switching[1] = 0; }

// Injections taken and stops, reported by the watch module of every stage

void tb_ecc_take_add(int window, int entry, int valid, int last, int index) {
  if (ecc_take.count++ > 0) return;
  ecc_take.window = window;
  ecc_take.entry = entry;
  ecc_take.slot = {valid, last, index};
}

void tb_ecc_stop_add(int check_valid, int check_last, int check_index, int write_valid, int write_last,
                     int write_index, int banks, const svBitVecVal *claimed) {
  ecc_stop.count++;
  ecc_stop.check = {check_valid, check_last, check_index};
  ecc_stop.write = {write_valid, write_last, write_index};
  ecc_stop.banks = banks;
  ecc_stop.claimed.assign(claimed, claimed + (banks + 31) / 32);
}

void tb_ecc_watch_clear() {
  ecc_take = EccTake();
  ecc_stop = EccStop();
}

// Takes since the clear, with the first one's write: window or record memories, the slot's own
// entry write, and the slot's tag
int tb_ecc_taken(int *window, int *entry, int *valid, int *last, int *index) {
  *window = ecc_take.window;
  *entry = ecc_take.entry;
  *valid = ecc_take.slot.valid;
  *last = ecc_take.slot.last;
  *index = ecc_take.slot.index;
  return ecc_take.count;
}

// Stops since the clear, with the last one's slot at the check step (step 0) or the entry write
// step (step 1)
int tb_ecc_stopped(int step, int *valid, int *last, int *index) {
  const SlotReport &slot = step == 0 ? ecc_stop.check : ecc_stop.write;
  *valid = slot.valid;
  *last = slot.last;
  *index = slot.index;
  return ecc_stop.count;
}

// Whether the entry write of the slot standing in the last stop claims the window bank
int tb_ecc_stop_claims(int bank) {
  return bank >= 0 && bank < ecc_stop.banks ? get_vector_bit(ecc_stop.claimed.data(), bank) : 0;
}

}  // extern "C"
