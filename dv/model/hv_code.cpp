// Profiles, frame geometry, encoder and syndrome
#include "hv_code.h"

#include <algorithm>
#include <cstdlib>
#include <cstring>

namespace hv {

int parity_column(int columns, int groups, int row) { return (columns / groups) * (groups - 2 + row) - 1; }

bool columns_supported(const hv_build &build, int columns) {
  if (columns != 6 && columns != 12 && columns != 18 && columns != 24) return false;
  return build.symbols % columns == 0 && columns % build.lane_groups == 0;
}

Code make_code(const hv_build &build, const hv_profile &profile) {
  Code code;
  code.symbols = build.symbols;
  code.groups = build.lane_groups;
  code.columns = profile.k;
  code.delta = build.symbols / profile.k;
  code.info_per_slot = build.symbols - HV_ROWS * code.delta;
  code.memory = profile.modulus - 1;
  code.offset = profile.offset;
  for (int i = 0; i < HV_ROWS; i++) code.parity[i] = parity_column(profile.k, build.lane_groups, i);

  for (int k = 0; k < code.columns; k++) {
    if (k == code.parity[0] || k == code.parity[1] || k == code.parity[2]) continue;
    for (int l = 0; l < code.delta; l++) code.info_symbol.push_back(k * code.delta + l);
  }

  code.edges.resize(size_t(HV_ROWS) * code.delta * code.columns);
  for (int j = 0; j < HV_ROWS; j++) {
    for (int d = 0; d < code.delta; d++) {
      for (int k = 0; k < code.columns; k++) {
        Edge &edge = code.edges[(j * code.delta + d) * code.columns + k];
        edge.column = k;
        edge.delay = profile.delay[j][k];
        edge.present = profile.rotation[j][k] != kAbsentRotation;
        edge.symbol = edge.present ? k * code.delta + (d + profile.rotation[j][k]) % code.delta : -1;
      }
    }
  }
  return code;
}

Geometry make_geometry(const Code &code, int length, long shorten) {
  Geometry geometry;
  geometry.length = length;
  geometry.data_slots = std::max(length - code.memory, 0);
  geometry.info_bits = code.info_per_slot;
  long capacity = long(geometry.data_slots) * code.info_per_slot;
  geometry.user_bits = std::max(capacity - std::max(shorten, 0L), 0L);
  return geometry;
}

std::vector<uint8_t> forced_symbols(const Code &code, const Geometry &geometry) {
  std::vector<uint8_t> forced(size_t(geometry.length) * code.symbols, 0);
  for (int t = 0; t < geometry.length; t++) {
    for (int i = 0; i < code.info_per_slot; i++) {
      long bit = long(t) * code.info_per_slot + i;
      if (bit >= geometry.user_bits) forced[size_t(t) * code.symbols + code.info_symbol[i]] = 1;
    }
  }
  return forced;
}

}  // namespace hv

using namespace hv;

namespace {

bool present(const hv_profile &profile, int row, int column) {
  return profile.rotation[row][column] != kAbsentRotation;
}

int check_rules(const hv_build &build, const hv_profile &profile) {
  int columns = profile.k;

  // Rule 1, supported
  if (!columns_supported(build, columns)) return 1;
  if (profile.modulus < 2 || profile.modulus > build.max_memory + 1) return 1;
  if (profile.shift > HV_SHIFT_MAX) return 1;
  int delta = build.symbols / columns;
  for (int j = 0; j < HV_ROWS; j++) {
    for (int k = 0; k < columns; k++) {
      int rotation = profile.rotation[j][k];
      if (present(profile, j, k) && (rotation < 0 || rotation >= delta)) return 1;
    }
  }

  // Rule 2, parity
  for (int i = 0; i < HV_ROWS; i++) {
    int column = parity_column(columns, build.lane_groups, i);
    for (int j = 0; j < HV_ROWS; j++) {
      bool zero = profile.delay[j][column] == 0;
      if (j == i ? !zero : zero) return 2;
    }
  }

  // Rule 3, spacing
  for (int k = 0; k < columns; k++) {
    for (int j = 0; j < HV_ROWS; j++) {
      int a = profile.delay[j][k];
      if (a != 0 && a < kSpacing) return 3;
      for (int i = j + 1; i < HV_ROWS; i++) {
        int b = profile.delay[i][k];
        if (a != 0 && b != 0 && std::abs(a - b) < kSpacing) return 3;
      }
    }
  }

  // Rule 4, banking
  for (int k = 0; k < columns; k++) {
    for (int j = 0; j < HV_ROWS; j++) {
      int a = profile.delay[j][k];
      if (a % 4 == 0 && a != 0) return 4;
      for (int i = j + 1; i < HV_ROWS; i++)
        if (profile.delay[i][k] % 4 == a % 4) return 4;
    }
  }

  // Rule 5, present
  for (int i = 0; i < HV_ROWS; i++)
    if (!present(profile, i, parity_column(columns, build.lane_groups, i))) return 5;

  // Rule 6, column
  for (int k = 0; k < columns; k++) {
    int degree = 0;
    for (int j = 0; j < HV_ROWS; j++) degree += present(profile, j, k);
    if (degree < 2) return 6;
  }

  // Rule 7, row
  for (int j = 0; j < HV_ROWS; j++) {
    int degree = 0;
    for (int k = 0; k < columns; k++) degree += present(profile, j, k);
    if (degree < 2) return 7;
  }
  return 0;
}

}  // namespace

extern "C" {

void hv_build_default(hv_build *build, int layout) {
  build->symbols = layout ? 48 : 144;
  build->lane_groups = layout ? 3 : 6;
  build->max_memory = layout ? 31 : 63;
  build->stages = 12;
  build->shortening = 1;
}

int hv_stage_spacing(const hv_build *build) {
  int window = 4 * ((build->max_memory + 16) / 4);
  return window + 4;
}

int hv_profile_from_words(const hv_build *build, const uint32_t words[32], hv_profile *profile) {
  uint32_t config = words[0];
  profile->enabled = int(config & 1);
  profile->k = 6 * (int((config >> 4) & 3) + 1);
  profile->modulus = int((config >> 8) & 0x7f);
  profile->offset = int((config >> 16) & 7);
  profile->shift = int((config >> 20) & 7);
  profile->gate = int((config >> 24) & 1);

  for (int j = 0; j < HV_ROWS; j++) {
    for (int k = 0; k < HV_MAX_COLUMNS; k++) {
      int byte = 4 + HV_MAX_COLUMNS * j + k;
      int mother = int((words[byte / 4] >> (8 * (byte % 4))) & 0xff);
      profile->delay[j][k] = profile->modulus ? mother % profile->modulus : mother;

      int entry = HV_MAX_COLUMNS * j + k;
      profile->rotation[j][k] = int((words[19 + entry / 6] >> (5 * (entry % 6))) & 0x1f);
    }
  }

  // The block checks only enabled profiles at commit
  if (!profile->enabled) return 0;
  return check_rules(*build, *profile);
}

int hv_entry_present(const hv_profile *profile, int row, int column) { return present(*profile, row, column); }

int hv_frame_geometry(const hv_build *build, const hv_profile *profile, int length, int shorten,
                      int *data_slots, int *info_bits, int *user_bits) {
  bool supported = columns_supported(*build, profile->k) && profile->modulus >= 1;
  int slots = supported ? std::max(length - (profile->modulus - 1), 0) : 0;
  int per_slot = supported ? build->symbols - HV_ROWS * (build->symbols / profile->k) : 0;
  long capacity = long(slots) * per_slot;

  bool valid = supported && profile->enabled;
  valid = valid && length >= kMinFrame && length <= kMaxFrame;
  valid = valid && shorten >= 0 && shorten <= capacity;
  valid = valid && (shorten == 0 || build->shortening);

  if (data_slots) *data_slots = slots;
  if (info_bits) *info_bits = per_slot;
  if (user_bits) *user_bits = valid ? int(capacity - shorten) : 0;
  return valid ? 0 : 1;
}

void hv_forced_mask(const hv_build *build, const hv_profile *profile, int length, int shorten, int slot,
                    uint8_t *mask) {
  Code code = make_code(*build, *profile);
  Geometry geometry = make_geometry(code, length, shorten);

  std::memset(mask, 0, size_t(code.symbols));
  for (int i = 0; i < code.info_per_slot; i++) {
    long bit = long(slot) * code.info_per_slot + i;
    if (bit >= geometry.user_bits) mask[code.info_symbol[i]] = 1;
  }
}

void hv_encode(const hv_build *build, const hv_profile *profile, int length, int shorten, const uint8_t *info,
               uint8_t *code_bits) {
  Code code = make_code(*build, *profile);
  Geometry geometry = make_geometry(code, length, shorten);
  const int symbols = code.symbols;
  std::vector<uint8_t> value(size_t(length) * symbols, 0);

  for (int t = 0; t < length; t++) {
    uint8_t *slot = &value[size_t(t) * symbols];

    // Information positions
    for (int i = 0; i < code.info_per_slot; i++) {
      long bit = long(t) * code.info_per_slot + i;
      if (bit < geometry.user_bits) slot[code.info_symbol[i]] = uint8_t(get_bit(info, bit));
    }

    // Parity column i from row i
    for (int i = 0; i < HV_ROWS; i++) {
      for (int d = 0; d < code.delta; d++) {
        int sum = 0;
        int target = -1;
        for (int k = 0; k < code.columns; k++) {
          const Edge &edge = code.edge(i, d, k);
          if (k == code.parity[i]) {
            target = edge.symbol;
            continue;
          }
          if (!edge.present) continue;
          int y = t - edge.delay;
          if (y >= 0) sum ^= value[size_t(y) * symbols + edge.symbol];
        }
        if (target >= 0) slot[target] = uint8_t(sum);
      }
    }
  }

  std::memset(code_bits, 0, (size_t(length) * symbols + 7) / 8);
  for (size_t n = 0; n < value.size(); n++)
    if (value[n]) put_bit(code_bits, long(n), 1);
}

int hv_syndrome_weight(const hv_build *build, const hv_profile *profile, int length, const uint8_t *hard) {
  Code code = make_code(*build, *profile);
  const int symbols = code.symbols;
  int weight = 0;

  for (int x = 0; x < length; x++) {
    for (int j = 0; j < HV_ROWS; j++) {
      for (int d = 0; d < code.delta; d++) {
        int sum = 0;
        for (int k = 0; k < code.columns; k++) {
          const Edge &edge = code.edge(j, d, k);
          int y = x - edge.delay;
          if (edge.present && y >= 0) sum ^= get_bit(hard, long(y) * symbols + edge.symbol);
        }
        weight += sum;
      }
    }
  }
  return weight;
}

}  // extern "C"
