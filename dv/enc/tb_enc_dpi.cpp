// Profiles, packets and expected coded slots for the encoder testbench, from the reference model
#include "hv_files.h"
#include "hv_model.h"
#include "svdpi.h"

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

namespace {

constexpr int kBeatBits = 128;
constexpr int kBeatWords = kBeatBits / 32;
constexpr int kReportLimit = 10;

enum PacketMode { kNormal = 0, kEarly = 1, kMissing = 2 };

struct Frame {
  int profile = 0;
  int length = 0;
  int user_bits = 0;
  int info_bits = 0;
  int mode = kNormal;
  int sent = 0;
  std::vector<uint32_t> beats;
  std::vector<uint8_t> code;
  std::vector<uint8_t> received;
  std::vector<long long> accepted;
  int slots_checked = 0;
  bool open = false;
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

int get_bit(const std::vector<uint8_t> &bits, long index) { return (bits[size_t(index >> 3)] >> (index & 7)) & 1; }

void put_bit(std::vector<uint8_t> &bits, long index, int value) {
  uint8_t mask = uint8_t(1u << (index & 7));
  if (value)
    bits[size_t(index >> 3)] |= mask;
  else
    bits[size_t(index >> 3)] &= uint8_t(~mask);
}

Frame *frame_at(int id) {
  if (id < 0 || id >= int(frames.size()) || !frames[size_t(id)].open) {
    std::printf("tb_enc_dpi: no open frame %d\n", id);
    return nullptr;
  }
  return &frames[size_t(id)];
}

}  // namespace

extern "C" {

void tb_init(int layout, int shortening, long long seed) {
  hv_build_default(&build, layout);
  build.shortening = shortening;
  random_state = uint64_t(seed) * 0x2545f4914f6cdd1dULL + 1;
}

int tb_random(int range) { return draw(range); }

// Loads a table image and checks it as an enabled profile. Returns its index, or -1.
int tb_profile_load(const char *path) {
  uint32_t words[32];
  std::string error;
  if (!hv::read_profile_words(path, words, &error)) {
    std::printf("tb_enc_dpi: %s: %s\n", path, error.c_str());
    return -1;
  }
  words[0] |= 1u;
  hv_profile profile;
  int rule = hv_profile_from_words(&build, words, &profile);
  if (rule != 0) {
    std::printf("tb_enc_dpi: %s breaks rule %d\n", path, rule);
    return -1;
  }
  profiles.push_back(profile);
  return int(profiles.size()) - 1;
}

int tb_profile_ksel(int p) { return profiles[size_t(p)].k / 6 - 1; }
int tb_profile_modulus(int p) { return profiles[size_t(p)].modulus; }
int tb_profile_offset(int p) { return profiles[size_t(p)].offset; }
int tb_profile_delay(int p, int row, int column) { return profiles[size_t(p)].delay[row][column]; }
int tb_profile_rotation(int p, int row, int column) { return profiles[size_t(p)].rotation[row][column]; }

// Descriptor check against an enabled profile: 0 when valid. Gives B and D * k_slot either way.
int tb_geometry(int p, int length, int shorten, int *user_bits, int *capacity) {
  int data_slots = 0;
  int info_bits = 0;
  int valid = hv_frame_geometry(&build, &profiles[size_t(p)], length, shorten, &data_slots, &info_bits, user_bits);
  *capacity = data_slots * info_bits;
  return valid;
}

// A valid frame: random information, its packet and its expected code. An early tlast needs a
// packet of two beats or more and falls back to a normal packet otherwise.
int tb_frame_new(int p, int length, int shorten, int mode) {
  Frame frame;
  int data_slots = 0;
  frame.profile = p;
  frame.length = length;
  if (hv_frame_geometry(&build, &profiles[size_t(p)], length, shorten, &data_slots, &frame.info_bits,
                        &frame.user_bits) != 0) {
    std::printf("tb_enc_dpi: frame of profile %d, N %d, S %d is not valid\n", p, length, shorten);
    return -1;
  }

  int expected_beats = std::max((frame.user_bits + kBeatBits - 1) / kBeatBits, 1);
  frame.mode = mode;
  if (mode == kEarly && expected_beats < 2) frame.mode = kNormal;
  int beats = expected_beats;
  frame.sent = expected_beats;
  if (frame.mode == kEarly) {
    frame.sent = 1 + draw(expected_beats - 1);
    beats = frame.sent;
  } else if (frame.mode == kMissing) {
    beats = expected_beats + 1 + draw(3);
  }

  // Every beat random, so bits above B and the discarded beats carry junk
  frame.beats.resize(size_t(beats) * kBeatWords);
  for (auto &word : frame.beats) word = uint32_t(next_random());

  // Information as the encoder must see it: zero beyond an early tlast
  long bits = frame.user_bits;
  std::vector<uint8_t> info(size_t(bits / 8 + 1), 0);
  for (long b = 0; b < bits; b++) {
    long beat = b / kBeatBits;
    int value = 0;
    if (beat < frame.sent) value = (frame.beats[size_t(beat * kBeatWords + (b % kBeatBits) / 32)] >> (b % 32)) & 1;
    put_bit(info, b, value);
  }

  size_t code_bytes = (size_t(length) * size_t(build.symbols) + 7) / 8;
  frame.code.assign(code_bytes, 0);
  frame.received.assign(code_bytes, 0);
  hv_encode(&build, &profiles[size_t(p)], length, shorten, info.data(), frame.code.data());
  frame.accepted.assign(size_t(beats), -1);
  frame.open = true;
  frames.push_back(std::move(frame));
  return int(frames.size()) - 1;
}

int tb_frame_mode(int id) {
  Frame *frame = frame_at(id);
  return frame ? frame->mode : -1;
}

int tb_frame_beats(int id) {
  Frame *frame = frame_at(id);
  return frame ? int(frame->accepted.size()) : 0;
}

// Beat n of the packet; returns its tlast
int tb_frame_beat(int id, int n, svBitVecVal *data) {
  Frame *frame = frame_at(id);
  if (!frame) return 1;
  for (int w = 0; w < kBeatWords; w++) data[w] = frame->beats[size_t(n * kBeatWords + w)];
  return n == int(frame->accepted.size()) - 1;
}

void tb_frame_accepted(int id, int n, long long cycle) {
  Frame *frame = frame_at(id);
  if (frame) frame->accepted[size_t(n)] = cycle;
}

// Cycle in which the beat that completes slot t's information was accepted, or -1 for a slot
// without information. Slot 0 of a frame without information waits for the ignored beat, and a
// slot whose bits were cut off by an early tlast is completed by the tlast beat.
long long tb_frame_slot_ready(int id, int slot) {
  Frame *frame = frame_at(id);
  if (!frame) return -1;
  long first = long(slot) * frame->info_bits;
  long beat;
  if (first < frame->user_bits) {
    long last = std::min(first + frame->info_bits, long(frame->user_bits)) - 1;
    beat = std::min(last / kBeatBits, long(frame->sent - 1));
  } else if (slot == 0) {
    beat = 0;
  } else {
    return -1;
  }
  return frame->accepted[size_t(beat)];
}

// Compares one coded slot with the model and keeps it; returns the number of wrong symbols
int tb_frame_check_slot(int id, int slot, const svBitVecVal *data) {
  Frame *frame = frame_at(id);
  if (!frame) return 1;
  int wrong = 0;
  for (int s = 0; s < build.symbols; s++) {
    long index = long(slot) * build.symbols + s;
    int seen = (data[s / 32] >> (s % 32)) & 1;
    int expected = get_bit(frame->code, index);
    put_bit(frame->received, index, seen);
    if (seen != expected) {
      if (wrong == 0 && reports < kReportLimit) {
        std::printf("tb_enc_dpi: frame %d (profile %d, N %d, B %d) slot %d symbol %d is %d, expected %d\n", id,
                    frame->profile, frame->length, frame->user_bits, slot, s, seen, expected);
        reports++;
      }
      wrong++;
    }
  }
  frame->slots_checked++;
  return wrong;
}

// Syndrome weight of the slots received, after checking that all N arrived
int tb_frame_finish(int id) {
  Frame *frame = frame_at(id);
  if (!frame) return -1;
  if (frame->slots_checked != frame->length) {
    std::printf("tb_enc_dpi: frame %d received %d of %d slots\n", id, frame->slots_checked, frame->length);
    return -1;
  }
  int weight = hv_syndrome_weight(&build, &profiles[size_t(frame->profile)], frame->length, frame->received.data());
  *frame = Frame();
  return weight;
}

void tb_frame_drop(int id) {
  if (id >= 0 && id < int(frames.size())) frames[size_t(id)] = Frame();
}

}  // extern "C"
