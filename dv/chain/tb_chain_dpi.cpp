// Reference models and stream data of the chained testbench
#include "../bch_model/hv_bch_model.h"
#include "../model/hv_model.h"
#include "svdpi.h"

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <fstream>
#include <string>
#include <vector>

namespace {

constexpr int kWords = 32;
constexpr int kBeatBits = 128;
constexpr int kLlrBits = 5;
constexpr int kReportLimit = 20;

// Fields of dec_out_tuser that the model predicts
constexpr int kUncorrectableBit = 16;
constexpr int kWeightBit = 24;
constexpr int kStagesBit = 44;

struct Frame {
  std::vector<uint8_t> info;      // B bits packed from the outer stream
  std::vector<uint8_t> code;      // model codeword, N * Z bits
  std::vector<uint8_t> observed;  // codeword seen on enc_out
  std::vector<int8_t> llr;        // channel, N * Z values
  std::vector<uint8_t> decoded;   // model decision, B bits
  hv_frame_status status{};
  bool coded = false;
};

struct Codeword {
  std::vector<hv_bch::Word> received;  // words as transferred on cw_in
  hv_bch::Decoded decoded;
  bool done = false;
};

hv_build build;
hv_profile profile;
uint32_t profile_words[kWords];
int length = 0;
int user_bits = 0;
int info_words = 0;
int message_count = 0;
int frame_count = 0;
double ebn0 = 0.0;
uint64_t draw_state = 0;
uint64_t channel_state = 0;

std::vector<std::vector<hv_bch::Word>> messages;
std::vector<std::vector<hv_bch::Word>> codewords;  // model encoder output
std::vector<uint8_t> sent;                         // outer stream from cw_out, one bit a byte
std::vector<uint8_t> received;                     // outer stream from dec_out
std::vector<Frame> frames;
std::vector<Codeword> packets;

// Progress of each checked stream
long cw_out_words = 0;
int enc_out_frame = 0;
int enc_out_slot = 0;
int dec_out_frame = 0;
int dec_out_beat = 0;
int dec_out_wrong = 0;
int msg_out_codeword = 0;
int msg_out_word = 0;
bool msg_out_wrong = false;

// Figures of the summary
int errors = 0;
int inner_wrong_frames = 0;
long inner_wrong_bits = 0;
int inner_uncorrectable = 0;
int outer_corrected = 0;
int outer_failed = 0;
int outer_wrong = 0;
long outer_flipped = 0;

uint64_t splitmix(uint64_t *state) {
  uint64_t z = (*state += 0x9e3779b97f4a7c15ULL);
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ULL;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebULL;
  return z ^ (z >> 31);
}

int get_bit(const std::vector<uint8_t> &bits, long index) { return (bits[size_t(index >> 3)] >> (index & 7)) & 1; }

void put_bit(std::vector<uint8_t> &bits, long index, int value) {
  uint8_t mask = uint8_t(1u << (index & 7));
  if (value)
    bits[size_t(index >> 3)] |= mask;
  else
    bits[size_t(index >> 3)] &= uint8_t(~mask);
}

std::vector<uint8_t> bit_vector(long bits) { return std::vector<uint8_t>(size_t((bits + 7) / 8), 0); }

int vector_bit(const svBitVecVal *vector, int bit) { return (vector[bit / 32] >> (bit % 32)) & 1; }

void clear_vector(svBitVecVal *vector, int bits) {
  for (int n = 0; n < (bits + 31) / 32; n++) vector[n] = 0;
}

void put_vector_bit(svBitVecVal *vector, int bit, int value) {
  if (value) vector[bit / 32] |= 1u << (bit % 32);
}

hv_bch::Word to_word(const svBitVecVal *data) {
  hv_bch::Word word{};
  for (int b = 0; b < kBeatBits; b++) hv_bch::set_bit(word, b, vector_bit(data, b));
  return word;
}

void from_word(const hv_bch::Word &word, svBitVecVal *data) {
  clear_vector(data, kBeatBits);
  for (int b = 0; b < kBeatBits; b++) put_vector_bit(data, b, hv_bch::get_bit(word, b));
}

std::string hex(const hv_bch::Word &word) {
  char text[40];
  std::snprintf(text, sizeof text, "%016llx%016llx", (unsigned long long)word[1], (unsigned long long)word[0]);
  return text;
}

void error(const std::string &message) {
  if (errors++ < kReportLimit) std::printf("ERROR %s\n", message.c_str());
}

int hex_digit(char c) {
  if (c >= '0' && c <= '9') return c - '0';
  if (c >= 'a' && c <= 'f') return c - 'a' + 10;
  if (c >= 'A' && c <= 'F') return c - 'A' + 10;
  return -1;
}

bool read_image(const char *path) {
  std::ifstream in(path);
  if (!in) return false;
  std::string line;
  int count = 0;
  while (std::getline(in, line)) {
    std::string text = line.substr(0, line.find('#'));
    uint32_t value = 0;
    int digits = 0;
    for (char c : text) {
      int digit = hex_digit(c);
      if (digit < 0) continue;
      value = value << 4 | uint32_t(digit);
      digits++;
    }
    if (digits == 0) continue;
    if (count == kWords || digits > 8) return false;
    profile_words[count++] = value;
  }
  return count == kWords;
}

long outer_bits() { return long(message_count) * (info_words + 1) * kBeatBits; }

// Frame f packs bits f * B to f * B + B - 1 of the outer stream, zero beyond its end
void make_frame(int f) {
  Frame &frame = frames[size_t(f)];
  if (!frame.info.empty()) return;
  frame.info = bit_vector(std::max(user_bits, 1));
  for (long b = 0; b < user_bits; b++) {
    long position = long(f) * user_bits + b;
    put_bit(frame.info, b, position < long(sent.size()) ? sent[size_t(position)] : 0);
  }
  long symbols = long(length) * build.symbols;
  frame.code = bit_vector(symbols);
  frame.observed = bit_vector(symbols);
  hv_encode(&build, &profile, length, 0, frame.info.data(), frame.code.data());
}

}  // namespace

extern "C" {

// Returns B, the user bits of a frame, or 0 when the profile cannot be used
int chain_init(const char *profile_path, long long seed, int frame_length, int frame_total, int words,
               double ebn0_db) {
  hv_build_default(&build, 1);
  if (!read_image(profile_path)) {
    std::printf("ERROR cannot read the profile image %s\n", profile_path);
    return 0;
  }
  int rule = hv_profile_from_words(&build, profile_words, &profile);
  int data_slots = 0;
  int slot_bits = 0;
  if (rule != 0 || hv_frame_geometry(&build, &profile, frame_length, 0, &data_slots, &slot_bits, &user_bits) != 0 ||
      user_bits == 0) {
    std::printf("ERROR profile %s (rule %d) gives no information at N = %d\n", profile_path, rule, frame_length);
    return 0;
  }
  length = frame_length;
  frame_count = frame_total;
  info_words = words;
  ebn0 = ebn0_db;
  draw_state = uint64_t(seed) * 0x2545f4914f6cdd1dULL;
  channel_state = uint64_t(seed) ^ 0x6a09e667f3bcc909ULL;

  // As many whole codewords as the frames carry
  message_count = int(long(frame_count) * user_bits / ((info_words + 1) * kBeatBits));
  hv_bch::Stimulus stimulus{uint64_t(seed)};
  for (int m = 0; m < message_count; m++) {
    messages.push_back(stimulus.message(info_words));
    codewords.push_back(hv_bch::encode(messages.back()));
  }
  frames.assign(size_t(frame_count), Frame());
  packets.assign(size_t(message_count), Codeword());
  return user_bits;
}

int chain_messages() { return message_count; }

unsigned chain_profile_word(int word) { return profile_words[word]; }

// 1 with the given percentage, from the testbench's own seeded generator
int chain_draw(int percent) { return int(splitmix(&draw_state) % 100) < percent; }

void chain_message_word(int message, int word, svBitVecVal *data) {
  from_word(messages.at(size_t(message))[size_t(word)], data);
}

// BCH encoder output, checked word by word against the model's codewords in order
void chain_cw_out(const svBitVecVal *data, int last) {
  long per = info_words + 1;
  int message = int(cw_out_words / per);
  int word = int(cw_out_words % per);
  hv_bch::Word seen = to_word(data);
  if (message >= message_count) {
    error("cw_out: word after the last codeword");
    return;
  }
  const hv_bch::Word &expected = codewords[size_t(message)][size_t(word)];
  if (seen != expected || last != (word == info_words))
    error("cw_out codeword " + std::to_string(message) + " word " + std::to_string(word) + ": expected " +
          hex(expected) + (word == info_words ? " with" : " without") + " tlast, seen " + hex(seen) +
          (last ? " with" : " without") + " tlast");
  for (int b = 0; b < kBeatBits; b++) sent.push_back(uint8_t(hv_bch::get_bit(seen, b)));
  cw_out_words++;
}

// A frame can go to the FEC encoder once the outer stream has filled it, or has ended
int chain_frame_ready(int f) {
  if (f >= frame_count) return 0;
  long needed = std::min(long(f + 1) * user_bits, outer_bits());
  return long(sent.size()) >= needed;
}

int chain_frame_beats() { return std::max((user_bits + kBeatBits - 1) / kBeatBits, 1); }

void chain_enc_beat(int f, int beat, svBitVecVal *data) {
  make_frame(f);
  const Frame &frame = frames[size_t(f)];
  clear_vector(data, kBeatBits);
  for (int n = 0; n < kBeatBits; n++) {
    long b = long(beat) * kBeatBits + n;
    if (b < user_bits) put_vector_bit(data, n, get_bit(frame.info, b));
  }
}

// enc_out, checked slot by slot against the model's encoder. After the last slot the channel
// and the model's decoder run on the codeword seen.
void chain_enc_out(const svBitVecVal *data, int last, int tag) {
  int f = enc_out_frame;
  int t = enc_out_slot;
  if (f >= frame_count) {
    error("enc_out: slot after the last frame");
    return;
  }
  Frame &frame = frames[size_t(f)];
  if (frame.code.empty()) {
    error("enc_out: frame " + std::to_string(f) + " before its information was sent");
    make_frame(f);
  }
  int wrong = 0;
  for (int s = 0; s < build.symbols; s++) {
    long n = long(t) * build.symbols + s;
    int bit = vector_bit(data, s);
    put_bit(frame.observed, n, bit);
    wrong += bit != get_bit(frame.code, n);
  }
  if (wrong || last != (t == length - 1) || tag != (f & 0xffff))
    error("enc_out frame " + std::to_string(f) + " slot " + std::to_string(t) + ": " + std::to_string(wrong) +
          " wrong symbols, tlast " + std::to_string(last) + ", tag " + std::to_string(tag));
  if (++enc_out_slot < length) return;

  enc_out_slot = 0;
  enc_out_frame++;
  long symbols = long(length) * build.symbols;
  frame.llr.assign(size_t(symbols), 0);
  double rate = double(build.symbols - 3 * (build.symbols / profile.k)) / build.symbols;
  hv_awgn_llr(&channel_state, ebn0, rate, frame.observed.data(), int(symbols), frame.llr.data());
  frame.decoded = bit_vector(std::max(user_bits, 1));
  hv_decode(&build, &profile, length, 0, frame.llr.data(), frame.decoded.data(), &frame.status);
  frame.coded = true;
}

int chain_llr_ready(int f) { return f < frame_count && frames[size_t(f)].coded; }

void chain_llr_slot(int f, int slot, svBitVecVal *data) {
  const Frame &frame = frames[size_t(f)];
  clear_vector(data, build.symbols * kLlrBits);
  for (int s = 0; s < build.symbols; s++) {
    uint32_t value = uint32_t(frame.llr[size_t(slot) * build.symbols + s]) & 0x1fu;
    for (int n = 0; n < kLlrBits; n++) put_vector_bit(data, s * kLlrBits + n, (value >> n) & 1);
  }
}

// dec_out, checked beat by beat against the model's decoder; a whole frame joins the received
// outer stream
void chain_dec_out(const svBitVecVal *data, int last, const svBitVecVal *user) {
  int f = dec_out_frame;
  int beat = dec_out_beat;
  int beats = chain_frame_beats();
  if (f >= frame_count || !frames[size_t(f)].coded) {
    error("dec_out: beat of frame " + std::to_string(f) + " that was not sent");
    return;
  }
  Frame &frame = frames[size_t(f)];
  int wrong = 0;
  for (int n = 0; n < kBeatBits; n++) {
    long b = long(beat) * kBeatBits + n;
    int expected = b < user_bits ? get_bit(frame.decoded, b) : 0;
    wrong += vector_bit(data, n) != expected;
  }
  uint64_t expected_user = 0;
  if (beat == beats - 1) {
    expected_user = uint64_t(f & 0xffff) | uint64_t(frame.status.uncorrectable != 0) << kUncorrectableBit |
                    uint64_t(frame.status.syndrome_weight) << kWeightBit |
                    uint64_t(frame.status.stages) << kStagesBit;
  }
  uint64_t seen_user = uint64_t(user[0]) | uint64_t(user[1] & 0xffffu) << 32;
  if (wrong || last != (beat == beats - 1) || seen_user != expected_user) {
    char text[200];
    std::snprintf(text, sizeof text,
                  "dec_out frame %d beat %d: %d wrong bits, tlast %d, tuser 0x%012llx expected 0x%012llx", f, beat,
                  wrong, last, (unsigned long long)seen_user, (unsigned long long)expected_user);
    error(text);
  }
  for (int n = 0; n < kBeatBits; n++) {
    long b = long(beat) * kBeatBits + n;
    if (b >= user_bits) break;
    dec_out_wrong += vector_bit(data, n) != get_bit(frame.info, b);
    if (long(f) * user_bits + b < outer_bits()) received.push_back(uint8_t(vector_bit(data, n)));
  }
  if (++dec_out_beat < beats) return;

  dec_out_beat = 0;
  dec_out_frame++;
  inner_wrong_bits += dec_out_wrong;
  inner_wrong_frames += dec_out_wrong > 0;
  dec_out_wrong = 0;
  inner_uncorrectable += frame.status.uncorrectable != 0;
}

int chain_inner_uncorrectable() { return inner_uncorrectable; }

int chain_dec_out_frames() { return dec_out_frame; }

// Codeword c can go to the BCH decoder once the received stream holds all of it
int chain_codeword_ready(int c) {
  return c < message_count && long(received.size()) >= long(c + 1) * (info_words + 1) * kBeatBits;
}

void chain_cw_in_word(int c, int word, svBitVecVal *data) {
  clear_vector(data, kBeatBits);
  long first = (long(c) * (info_words + 1) + word) * kBeatBits;
  for (int b = 0; b < kBeatBits; b++) put_vector_bit(data, b, received[size_t(first + b)]);
}

// A cw_in transfer; the model decodes each codeword from exactly the words transferred
void chain_cw_in(int c, const svBitVecVal *data, int last) {
  Codeword &packet = packets.at(size_t(c));
  packet.received.push_back(to_word(data));
  if (!last) return;
  packet.decoded = hv_bch::decode(packet.received);
  packet.done = true;
}

// msg_out, checked word by word against the model's decoder
void chain_msg_out(const svBitVecVal *data, int last, int user) {
  int c = msg_out_codeword;
  int word = msg_out_word;
  if (c >= message_count || !packets[size_t(c)].done) {
    error("msg_out: word " + std::to_string(word) + " of codeword " + std::to_string(c) +
          " before its parity word went in");
    return;
  }
  const Codeword &packet = packets[size_t(c)];
  const hv_bch::Word &expected = packet.decoded.info[size_t(word)];
  hv_bch::Word seen = to_word(data);
  bool final_word = word == info_words - 1;
  unsigned expected_user = final_word ? hv_bch::user_bits(packet.decoded.outcome) : 0;
  if (seen != expected || last != final_word || unsigned(user) != expected_user) {
    char text[240];
    std::snprintf(text, sizeof text, "msg_out codeword %d word %d: expected %s tlast %d tuser 0x%02x, seen %s tlast %d tuser 0x%02x",
                  c, word, hex(expected).c_str(), int(final_word), expected_user, hex(seen).c_str(), last, user);
    error(text);
  }
  msg_out_wrong = msg_out_wrong || seen != messages[size_t(c)][size_t(word)];
  if (++msg_out_word < info_words) return;

  msg_out_word = 0;
  msg_out_codeword++;
  const hv_bch::Outcome &outcome = packet.decoded.outcome;
  outer_flipped += outcome.count;
  if (outcome.fail)
    outer_failed++;
  else if (outcome.count > 0)
    outer_corrected++;
  outer_wrong += msg_out_wrong;
  msg_out_wrong = false;
}

int chain_msg_out_codewords() { return msg_out_codeword; }

int chain_outer_corrected() { return outer_corrected; }

int chain_outer_flipped() { return int(outer_flipped); }

int chain_outer_failed() { return outer_failed; }

int chain_errors() { return errors; }

// One summary line; returns the number of check failures
int chain_summary() {
  int received_codewords = 0;
  for (const Codeword &packet : packets) received_codewords += packet.done;
  std::printf("Eb/N0 %.2f dB, N %d, B %d, W %d\n", ebn0, length, user_bits, info_words);
  std::printf("FEC frames %d (%d decoded), inner wrong frames %d (%ld wrong bits, %d uncorrectable), "
              "BCH codewords in %d, corrected %d, failed %d, out still wrong %d, check failures %d\n",
              frame_count, dec_out_frame, inner_wrong_frames, inner_wrong_bits, inner_uncorrectable,
              received_codewords, outer_corrected, outer_failed, outer_wrong, errors);
  return errors;
}

}  // extern "C"
