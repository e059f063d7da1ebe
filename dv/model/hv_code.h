// Code structure shared by the model sources
#ifndef HV_CODE_H
#define HV_CODE_H

#include "hv_model.h"

#include <cstdint>
#include <vector>

namespace hv {

constexpr int kSpacing = 12;
constexpr int kLlrMax = 15;
constexpr int kMagnitudeMax = 31;
constexpr int kPosteriorMax = 127;
constexpr int kSoftMax = 7;
constexpr int kMinFrame = 32;
constexpr int kMaxFrame = 4096;
constexpr int kAbsentRotation = 31;

// One edge of a check: column k, its delay and the symbol it reads. An absent entry keeps its
// delay but reads no symbol (symbol -1).
struct Edge {
  int column;
  int delay;
  int symbol;
  bool present;
};

struct Code {
  int symbols = 0;
  int groups = 0;
  int columns = 0;
  int delta = 0;
  int info_per_slot = 0;
  int memory = 0;
  int offset = 0;
  int parity[HV_ROWS] = {0, 0, 0};

  // info_symbol[i] is the symbol of information bit i of a slot
  std::vector<int> info_symbol;

  // edges[(j * delta + d) * columns + k] for check row j, lane d
  std::vector<Edge> edges;

  const Edge &edge(int row, int lane, int column) const {
    return edges[(row * delta + lane) * columns + column];
  }
};

struct Geometry {
  int length = 0;
  int data_slots = 0;
  int info_bits = 0;
  long user_bits = 0;
};

int parity_column(int columns, int groups, int row);
bool columns_supported(const hv_build &build, int columns);

Code make_code(const hv_build &build, const hv_profile &profile);

// Geometry without the descriptor checks, for frames the caller has already accepted
Geometry make_geometry(const Code &code, int length, long shorten);

// forced[t * Z + s] for every symbol of the frame
std::vector<uint8_t> forced_symbols(const Code &code, const Geometry &geometry);

inline int get_bit(const uint8_t *bits, long index) { return (bits[index >> 3] >> (index & 7)) & 1; }

inline void put_bit(uint8_t *bits, long index, int value) {
  if (value)
    bits[index >> 3] |= uint8_t(1u << (index & 7));
  else
    bits[index >> 3] &= uint8_t(~(1u << (index & 7)));
}

}  // namespace hv

#endif
