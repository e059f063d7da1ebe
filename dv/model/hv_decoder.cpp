// Layered offset min-sum decoder
#include "hv_code.h"

#include <algorithm>
#include <cstdlib>
#include <cstring>

namespace hv {
namespace {

int saturate(int value, int limit) { return std::min(std::max(value, -limit), limit); }

// Magnitudes of a stored record after the offset, ready for the check-to-variable messages
struct Summary {
  int magnitude_min1;
  int magnitude_min2;
  int position;
  int parity;
  const uint8_t *sign;
  int stride;

  Summary(const hv_check_record &record, int row, int lane, int delta, int offset)
      : magnitude_min1(std::max(record.min1[row][lane] - offset, 0)),
        magnitude_min2(std::max(record.min2[row][lane] - offset, 0)),
        position(record.position[row][lane]),
        parity(record.parity[row][lane]),
        sign(&record.sign[row][lane]),
        stride(delta) {}

  int message(int column) const {
    int magnitude = column == position ? magnitude_min2 : magnitude_min1;
    return (parity ^ sign[column * stride]) ? -magnitude : magnitude;
  }
};

// One stage over the frame, returning its settle verdict. A check slot reads all its posteriors
// before it writes any, so it is processed at once even for a table whose variables would collide.
bool run_stage(const Code &code, int length, const uint8_t *forced, int *posterior, const hv_check_record *old_records,
               hv_check_record *new_records) {
  const int symbols = code.symbols;
  const int columns = code.columns;
  const int checks = HV_ROWS * code.delta;
  std::vector<int> index(size_t(checks) * columns);
  std::vector<int> difference(size_t(checks) * columns);

  // A zero record gives zero old messages, as stage 0 requires
  static const hv_check_record zero_record{};
  bool settled = true;

  for (int x = 0; x < length; x++) {
    const hv_check_record &old_record = old_records ? old_records[x] : zero_record;
    hv_check_record &record = new_records[x];
    std::memset(&record, 0, sizeof record);

    // Variable-to-check messages and summaries
    for (int j = 0; j < HV_ROWS; j++) {
      for (int d = 0; d < code.delta; d++) {
        const Edge *edges = &code.edge(j, d, 0);
        int *edge_index = &index[size_t(j * code.delta + d) * columns];
        int *edge_difference = &difference[size_t(j * code.delta + d) * columns];
        Summary previous(old_record, j, d, code.delta, code.offset);
        int min1 = kMagnitudeMax + 1;
        int min2 = kMagnitudeMax + 1;
        int position = 0;
        int parity = 0;

        for (int k = 0; k < columns; k++) {
          // An absent edge counts as an edge before the frame
          int y = x - edges[k].delay;
          int sign = 0;
          int magnitude = kMagnitudeMax;
          edge_index[k] = -1;
          if (edges[k].present && y >= 0) {
            edge_index[k] = y * symbols + edges[k].symbol;
            edge_difference[k] = posterior[edge_index[k]] - previous.message(k);
            sign = edge_difference[k] < 0;
            magnitude = std::min(std::abs(edge_difference[k]), kMagnitudeMax);
          }

          // The lowest column wins a tie for min1
          bool lower = magnitude < min1;
          min2 = lower ? min1 : std::min(min2, magnitude);
          position = lower ? k : position;
          min1 = lower ? magnitude : min1;
          parity ^= sign;
          record.sign[j][k * code.delta + d] = uint8_t(sign);
        }

        record.min1[j][d] = uint8_t(min1);
        record.min2[j][d] = uint8_t(min2);
        record.position[j][d] = uint8_t(position);
        record.parity[j][d] = uint8_t(parity);
      }
    }

    // Posterior updates and the settle verdict. A forced position keeps 127 and counts as 0.
    for (int j = 0; j < HV_ROWS; j++) {
      for (int d = 0; d < code.delta; d++) {
        Summary summary(record, j, d, code.delta, code.offset);
        int *edge_index = &index[size_t(j * code.delta + d) * columns];
        int *edge_difference = &difference[size_t(j * code.delta + d) * columns];
        int check = 0;
        for (int k = 0; k < columns; k++) {
          if (edge_index[k] < 0) continue;
          edge_difference[k] = saturate(edge_difference[k] + summary.message(k), kPosteriorMax);
          if (forced[edge_index[k]]) continue;
          int decision = edge_difference[k] < 0;
          check ^= decision;
          if (decision != (posterior[edge_index[k]] < 0)) settled = false;
        }
        if (check) settled = false;
      }
    }
    for (size_t n = 0; n < index.size(); n++)
      if (index[n] >= 0 && !forced[index[n]]) posterior[index[n]] = difference[n];
  }
  return settled;
}

std::vector<int> initial_posterior(const Code &code, const Geometry &geometry, const int8_t *llr,
                                   const uint8_t *forced) {
  size_t count = size_t(geometry.length) * code.symbols;
  std::vector<int> posterior(count);
  for (size_t n = 0; n < count; n++) posterior[n] = forced[n] ? kPosteriorMax : saturate(llr[n], kLlrMax);
  return posterior;
}

}  // namespace
}  // namespace hv

using namespace hv;

extern "C" {

int hv_stage_frame_settle(const hv_build *build, const hv_profile *profile, int length, int shorten,
                          const int8_t *posterior_in, const hv_check_record *record_in, int8_t *posterior_out,
                          hv_check_record *record_out) {
  Code code = make_code(*build, *profile);
  Geometry geometry = make_geometry(code, length, shorten);
  std::vector<uint8_t> forced = forced_symbols(code, geometry);

  std::vector<int> posterior(posterior_in, posterior_in + size_t(length) * code.symbols);
  bool settled = run_stage(code, length, forced.data(), posterior.data(), record_in, record_out);
  for (size_t n = 0; n < posterior.size(); n++) posterior_out[n] = int8_t(posterior[n]);
  return settled ? 1 : 0;
}

void hv_stage_frame(const hv_build *build, const hv_profile *profile, int length, int shorten,
                    const int8_t *posterior_in, const hv_check_record *record_in, int8_t *posterior_out,
                    hv_check_record *record_out) {
  hv_stage_frame_settle(build, profile, length, shorten, posterior_in, record_in, posterior_out, record_out);
}

int hv_soft_value(int posterior, int shift) {
  int magnitude = std::min(std::abs(posterior) >> shift, kSoftMax);
  return posterior < 0 ? -magnitude : magnitude;
}

void hv_decode(const hv_build *build, const hv_profile *profile, int length, int shorten, const int8_t *llr,
               uint8_t *info, hv_frame_status *status) {
  hv_decode_soft(build, profile, length, shorten, llr, info, nullptr, nullptr, status);
}

void hv_decode_soft(const hv_build *build, const hv_profile *profile, int length, int shorten, const int8_t *llr,
                    uint8_t *info, int8_t *posterior_out, int8_t *soft, hv_frame_status *status) {
  std::memset(status, 0, sizeof *status);
  status->settled_stage = -1;
  int user_bits = 0;
  if (hv_frame_geometry(build, profile, length, shorten, nullptr, nullptr, &user_bits) != 0) {
    status->desc_invalid = 1;
    return;
  }

  Code code = make_code(*build, *profile);
  Geometry geometry = make_geometry(code, length, shorten);
  std::vector<uint8_t> forced = forced_symbols(code, geometry);
  std::vector<int> posterior = initial_posterior(code, geometry, llr, forced.data());

  // Stages. A stage far enough behind the lowest settling stage skips the frame, keeping its
  // posteriors and storing zero records.
  std::vector<hv_check_record> records_a(length);
  std::vector<hv_check_record> records_b(length);
  hv_check_record *old_records = nullptr;
  hv_check_record *new_records = records_a.data();
  const long skip_distance = long(length) - 1 + HV_MARK_DELAY;
  const int spacing = hv_stage_spacing(build);
  for (int n = 0; n < build->stages; n++) {
    int settled = status->settled_stage;
    bool skip = profile->gate && settled >= 0 && long(n - settled) * spacing >= skip_distance;
    if (skip) {
      std::memset(new_records, 0, sizeof(hv_check_record) * size_t(length));
    } else {
      bool settles = run_stage(code, length, forced.data(), posterior.data(), old_records, new_records);
      status->stages++;
      if (settles && settled < 0) status->settled_stage = n;
    }
    old_records = new_records;
    new_records = new_records == records_a.data() ? records_b.data() : records_a.data();
  }
  bool skipped = status->stages < build->stages;
  if (posterior_out)
    for (size_t n = 0; n < posterior.size(); n++) posterior_out[n] = int8_t(posterior[n]);

  // Decisions and corrected counts
  size_t count = posterior.size();
  std::vector<uint8_t> hard((count + 7) / 8, 0);
  for (size_t n = 0; n < count; n++) {
    int decision = posterior[n] < 0;
    int channel = !forced[n] && llr[n] < 0;
    if (decision) put_bit(hard.data(), long(n), 1);
    if (channel && !decision) status->corrected_ones++;
    if (!channel && decision) status->corrected_zeros++;
  }

  // Information and soft values in frame order
  std::memset(info, 0, (size_t(user_bits) + 7) / 8);
  for (long b = 0; b < user_bits; b++) {
    long slot = b / code.info_per_slot;
    long symbol = slot * code.symbols + code.info_symbol[b % code.info_per_slot];
    if (get_bit(hard.data(), symbol)) put_bit(info, b, 1);
    if (!soft) continue;
    int value = posterior[size_t(symbol)];
    soft[b] = int8_t(skipped ? (value < 0 ? -kSoftMax : kSoftMax) : hv_soft_value(value, profile->shift));
  }

  status->syndrome_weight = hv_syndrome_weight(build, profile, length, hard.data());
  status->uncorrectable = status->syndrome_weight != 0;
}

}  // extern "C"
