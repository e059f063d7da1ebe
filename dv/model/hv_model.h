// Helvellyn-FEC transaction-level reference model, C interface
#ifndef HV_MODEL_H
#define HV_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

enum { HV_ROWS = 3, HV_MAX_COLUMNS = 24, HV_MAX_SYMBOLS = 144, HV_MAX_GROUP_LANES = 24, HV_SHIFT_MAX = 4 };

// Stage gating: mark delay V in advances
enum { HV_MARK_DELAY = 11 };

// Build size: symbols 144 with 6 lane groups and memory 63, or 48, 3 and 31
typedef struct {
  int symbols;
  int lane_groups;
  int max_memory;
  int stages;
  int shortening;
} hv_build;

// Profile after commit: delays already reduced modulo M, rotation 31 for an absent entry
typedef struct {
  int enabled;
  int k;
  int modulus;
  int offset;
  int shift;
  int gate;
  int delay[HV_ROWS][HV_MAX_COLUMNS];
  int rotation[HV_ROWS][HV_MAX_COLUMNS];
} hv_profile;

// Check record of one check slot, laid out as check_record_t in the RTL package:
// summary of check d of row j, and the v2c sign of edge (j, k) of check d at k * delta + d
typedef struct {
  uint8_t min1[HV_ROWS][HV_MAX_GROUP_LANES];
  uint8_t min2[HV_ROWS][HV_MAX_GROUP_LANES];
  uint8_t position[HV_ROWS][HV_MAX_GROUP_LANES];
  uint8_t parity[HV_ROWS][HV_MAX_GROUP_LANES];
  uint8_t sign[HV_ROWS][HV_MAX_SYMBOLS];
} hv_check_record;

typedef struct {
  int tag;
  int uncorrectable;
  int desc_invalid;
  int tlast_early;
  int tlast_missing;
  int syndrome_weight;
  long corrected_ones;
  long corrected_zeros;
  int stages;
  int settled_stage;
} hv_frame_status;

void hv_build_default(hv_build *build, int layout);

// Stage spacing L = WINDOW + 4 in advances
int hv_stage_spacing(const hv_build *build);

// Parse a 32-word table image and reduce it. Returns 0, or the number of the first failing rule
int hv_profile_from_words(const hv_build *build, const uint32_t words[32], hv_profile *profile);

// 1 when entry (row, column) of the table is present, 0 when its rotation field holds the
// absent marker 31
int hv_entry_present(const hv_profile *profile, int row, int column);

// Frame geometry: data slots D, information bits per slot, user bits B; returns 0 when the
// descriptor is valid
int hv_frame_geometry(const hv_build *build, const hv_profile *profile, int length, int shorten,
                      int *data_slots, int *info_bits, int *user_bits);

// Encoder: info holds B bits (bit b at info[b / 8] >> (b % 8)); code receives N * Z bits,
// symbol s of slot t at code[(t * Z + s) / 8] >> ((t * Z + s) % 8)
void hv_encode(const hv_build *build, const hv_profile *profile, int length, int shorten,
               const uint8_t *info, uint8_t *code);

// Forced positions of slot t: mask[s] = 1 where symbol s is forced
void hv_forced_mask(const hv_build *build, const hv_profile *profile, int length, int shorten,
                    int slot, uint8_t *mask);

// One decoder stage over a whole frame. posterior_in/out hold N * Z values (slot-major),
// record_in/out hold N check records. A NULL record_in means stage 0 (all old records zero).
void hv_stage_frame(const hv_build *build, const hv_profile *profile, int length, int shorten,
                    const int8_t *posterior_in, const hv_check_record *record_in,
                    int8_t *posterior_out, hv_check_record *record_out);

// The same, returning 1 when the stage settles the frame (no update changes a hard decision and
// every check is satisfied at its update), else 0
int hv_stage_frame_settle(const hv_build *build, const hv_profile *profile, int length, int shorten,
                          const int8_t *posterior_in, const hv_check_record *record_in, int8_t *posterior_out,
                          hv_check_record *record_out);

// Whole decoder: llr holds N * Z values in -16..15. info receives B bits as in hv_encode.
// With profile->gate set, stages skip a settled frame. status->stages counts the stages that
// processed the frame and status->settled_stage gives the lowest that settled it (-1 for none),
// whatever the gate.
void hv_decode(const hv_build *build, const hv_profile *profile, int length, int shorten,
               const int8_t *llr, uint8_t *info, hv_frame_status *status);

// Whole decoder with its soft output. posterior receives the N * Z posteriors after the last
// stage (slot-major) and soft the B soft values q in frame order; either may be NULL.
void hv_decode_soft(const hv_build *build, const hv_profile *profile, int length, int shorten,
                    const int8_t *llr, uint8_t *info, int8_t *posterior, int8_t *soft,
                    hv_frame_status *status);

// Soft value q = sign(P) * min(|P| >> shift, 7) of a posterior
int hv_soft_value(int posterior, int shift);

// Syndrome weight of N * Z hard decisions packed as in hv_encode
int hv_syndrome_weight(const hv_build *build, const hv_profile *profile, int length,
                       const uint8_t *hard);

// Channel: BPSK over AWGN at Eb/N0 in dB for the profile's rate, LLRs quantized to 5 bits
// with the documented scale; state is the caller's 64-bit seed, advanced by each call
void hv_awgn_llr(uint64_t *state, double ebn0_db, double rate, const uint8_t *code, int bits,
                 int8_t *llr);

#ifdef __cplusplus
}
#endif

#endif
