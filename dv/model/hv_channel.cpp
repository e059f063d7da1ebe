// Seeded AWGN channel
#include "hv_channel.h"

#include "hv_model.h"

#include <cmath>
#include <vector>

namespace hv {

uint64_t splitmix64(uint64_t *state) {
  uint64_t z = (*state += 0x9e3779b97f4a7c15ULL);
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ULL;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebULL;
  return z ^ (z >> 31);
}

namespace {

// Uniform in (0, 1), never 0, so the logarithm below is finite
double uniform(uint64_t *state) { return (double(splitmix64(state) >> 11) + 0.5) * 0x1p-53; }

}  // namespace

void channel_llr(uint64_t *state, double ebn0_db, double rate, const uint8_t *code, int bits, double *llr) {
  const double pi = 3.14159265358979323846;
  double variance = 1.0 / (2.0 * rate * std::pow(10.0, ebn0_db / 10.0));
  double sigma = std::sqrt(variance);

  // Box-Muller, two samples per pair of draws
  for (int n = 0; n < bits; n += 2) {
    double radius = std::sqrt(-2.0 * std::log(uniform(state)));
    double angle = 2.0 * pi * uniform(state);
    double noise[2] = {radius * std::cos(angle), radius * std::sin(angle)};
    for (int i = 0; i < 2 && n + i < bits; i++) {
      int bit = (code[(n + i) >> 3] >> ((n + i) & 7)) & 1;
      double y = (bit ? -1.0 : 1.0) + sigma * noise[i];
      llr[n + i] = 2.0 * y / variance;
    }
  }
}

int8_t quantize_llr(double llr) {
  double level = std::round(kLlrScale * llr);
  if (level > 15.0) level = 15.0;
  if (level < -16.0) level = -16.0;
  return int8_t(level);
}

}  // namespace hv

extern "C" void hv_awgn_llr(uint64_t *state, double ebn0_db, double rate, const uint8_t *code, int bits,
                            int8_t *llr) {
  std::vector<double> soft(size_t(bits > 0 ? bits : 0));
  hv::channel_llr(state, ebn0_db, rate, code, bits, soft.data());
  for (int n = 0; n < bits; n++) llr[n] = hv::quantize_llr(soft[n]);
}
