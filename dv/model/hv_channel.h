// Seeded AWGN channel shared by the model and the harness
#ifndef HV_CHANNEL_H
#define HV_CHANNEL_H

#include <cstdint>

namespace hv {

// LLR quantizer: round(kLlrScale * 2y / sigma^2), saturated to -16..15. One step is half a
// natural LLR unit, so a min-sum offset of 1 is 0.5 and channel values reach 7.5 before clipping.
constexpr double kLlrScale = 2.0;

uint64_t splitmix64(uint64_t *state);

// Unquantized channel LLRs 2y / sigma^2 for BPSK (0 sent as +1) at Eb/N0 in dB
void channel_llr(uint64_t *state, double ebn0_db, double rate, const uint8_t *code, int bits, double *llr);

int8_t quantize_llr(double llr);

}  // namespace hv

#endif
