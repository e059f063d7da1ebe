// Shell model calls of the bonded block's testbench. The single instance's calls are compiled into
// this file, so that a lane job's packet and prediction can be framed and replaced in place.
#include "../tb/tb_model_dpi.cpp"

#include "../model/hv_bond.h"

namespace {

enum LaneCheck { kLaneAgrees = 0, kLaneNoJob = -1, kLaneConsumed = 1, kLaneDiffers = 2 };

// Each lane's prediction as the shell emits it, kept until the pair's status is merged
struct BondLane {
  hv::bond::LaneResult result;
  int flags = 0;
};
std::map<int, BondLane> bond_lanes;

svBit lane_advance[hv::bond::kLanes];

// The single instance's own handling of the raw packet gives the same decoding and flags as the
// framer followed by an instance that sees no framing error
bool same_prediction(const DecoderJob &job, const hv::bond::LaneResult &result, int flags) {
  if (!job.desc.valid) return result.status.desc_invalid == 1;
  int single_flags = (job.flags & kFlagEarly ? hv::bond::kLaneEarly : 0) |
                     (job.flags & kFlagMissing ? hv::bond::kLaneMissing : 0);
  if (single_flags != flags || result.status.desc_invalid) return false;
  for (long b = 0; b < job.desc.user_bits; b++) {
    if (get_bit(job.info, b) != ((result.info[size_t(b >> 3)] >> (b & 7)) & 1)) return false;
    if (job.soft[size_t(b)] != result.soft[size_t(b)]) return false;
  }
  const hv_frame_status &single = job.status;
  const hv_frame_status &framed = result.status;
  return single.uncorrectable == framed.uncorrectable && single.syndrome_weight == framed.syndrome_weight &&
         single.corrected_ones == framed.corrected_ones && single.corrected_zeros == framed.corrected_zeros &&
         single.stages == framed.stages && single.settled_stage == framed.settled_stage;
}

}  // namespace

extern "C" {

// Frames a lane job's packet with the pair's N and replaces the job's prediction by its instance's
// frame, which carries no framing flag. Returns the lane's flags, and 0, or 1 when the framer
// does not end with the packet's last slot, or 2 when the single instance's rules disagree.
int tb_bond_lane_finish(int id, int *flags) {
  *flags = 0;
  DecoderJob *job = decoder_job(id);
  if (!job) return kLaneNoJob;
  const int symbols = build.symbols;

  hv::bond::LaneInput input;
  input.llr = job->llr;
  input.llr.resize(size_t(job->slots) * symbols, 0);
  input.last.assign(size_t(job->slots), 0);
  if (job->slots > 0) input.last.back() = 1;
  hv::bond::LaneFrame frame = hv::bond::frame_lane(build, job->desc.length, input);

  BondLane &lane = bond_lanes[id];
  lane.flags = frame.flags;
  lane.result = hv::bond::decode_lane(build, job->desc.profile, job->desc.tag, job->desc.length, job->desc.shorten,
                                      frame);
  int check = kLaneAgrees;
  if (!frame.complete || frame.consumed != job->slots) check = kLaneConsumed;
  else if (!same_prediction(*job, lane.result, frame.flags)) check = kLaneDiffers;

  job->info = lane.result.info;
  job->soft = lane.result.soft;
  job->status = lane.result.status;
  job->beats = lane.result.beats;
  job->flags = 0;
  if (job->desc.valid) job->flags |= kFlagValid;
  if (job->status.uncorrectable) job->flags |= kFlagUncorrectable;
  if (job->desc.valid && job->source_known && job->noiseless && frame.flags == 0) job->flags |= kFlagExact;
  if (!job->desc.valid) job->last_slot = -1;
  *flags = frame.flags;
  return check;
}

// The pair's dec_out_tuser on its last beat, from both lanes' frames and flags
void tb_bond_pair_user(int lane0_id, int lane1_id, svBitVecVal *user) {
  const int ids[hv::bond::kLanes] = {lane0_id, lane1_id};
  hv::bond::LaneResult lanes[hv::bond::kLanes];
  int flags[hv::bond::kLanes] = {0, 0};
  for (int lane = 0; lane < hv::bond::kLanes; lane++) {
    auto it = bond_lanes.find(ids[lane]);
    if (it == bond_lanes.end()) continue;
    lanes[lane] = it->second.result;
    flags[lane] = it->second.flags;
    bond_lanes.erase(it);
  }
  uint8_t bytes[hv::bond::kLanes * hv::bond::kStatusBits / 8];
  hv::bond::pair_user(lanes, flags, hv::bond::pair_beats(lanes) - 1, bytes);
  clear_vector(user, hv::bond::kLanes * hv::bond::kStatusBits);
  for (int n = 0; n < hv::bond::kLanes * hv::bond::kStatusBits; n++)
    if ((bytes[n / 8] >> (n % 8)) & 1) user[n / 32] |= 1u << (n % 32);
}

int tb_bond_pair_latency() { return hv::bond::pair_latency(build); }

// Decoder advance of each lane, from the taps bound into the instances of a Verilator model
int tb_bond_advance_lane(const char *scope) {
  const std::string name = scope;
  for (int lane = 0; lane < hv::bond::kLanes; lane++) {
    const std::string instance = "tb_bond_top.dut.u_lane" + std::to_string(lane) + ".";
    if (name.compare(0, instance.size(), instance) == 0) return lane;
  }
  return -1;
}

void tb_bond_advance_put(int lane, svBit value) { lane_advance[lane] = value; }

svBit tb_bond_advance_get(int lane) { return lane_advance[lane]; }

}  // extern "C"
