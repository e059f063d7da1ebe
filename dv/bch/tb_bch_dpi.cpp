// DPI-C calls of the BCH testbench over the reference model
#include "hv_bch_model.h"
#include "svdpi.h"

#include <cstdint>
#include <memory>
#include <vector>

namespace {

constexpr int kStreams = 2;
constexpr int kKindWords = 0;
constexpr int kKindReceived = 1;

std::unique_ptr<hv_bch::Stimulus> stimulus;
hv_bch::Codec codec;
std::vector<hv_bch::Word> packets[kStreams];

hv_bch::Word from_sv(const svBitVecVal *data) {
  hv_bch::Word word{};
  for (int i = 0; i < 4; i++) word[size_t(i / 2)] |= uint64_t(data[i]) << (32 * (i % 2));
  return word;
}

void to_sv(const hv_bch::Word &word, svBitVecVal *data) {
  for (int i = 0; i < 4; i++) data[i] = svBitVecVal(word[size_t(i / 2)] >> (32 * (i % 2)));
}

hv_bch::Stimulus &random_source() {
  if (!stimulus) stimulus = std::make_unique<hv_bch::Stimulus>(1);
  return *stimulus;
}

int pop(bool found, const hv_bch::OutWord &word, svBitVecVal *data, svBit *last, int *user) {
  to_sv(found ? word.data : hv_bch::Word{}, data);
  *last = found && word.last;
  *user = found ? int(word.user) : 0;
  return found;
}

}  // namespace

extern "C" {

void tb_bch_init(long long seed) {
  stimulus = std::make_unique<hv_bch::Stimulus>(uint64_t(seed));
  codec.reset();
}

int tb_bch_random(int range) { return range > 0 ? random_source().below(range) : 0; }

int tb_bch_decoder_latency() { return hv_bch::kDecoderLatency; }

void tb_bch_reset() { codec.reset(); }

void tb_bch_msg_in(const svBitVecVal *data, svBit last) { codec.msg_in(from_sv(data), last != 0); }

int tb_bch_cw_out(svBitVecVal *data, svBit *last, int *user) {
  hv_bch::OutWord word;
  bool found = codec.cw_out(word);
  return pop(found, word, data, last, user);
}

void tb_bch_cw_in(const svBitVecVal *data, svBit last) { codec.cw_in(from_sv(data), last != 0); }

int tb_bch_msg_out(svBitVecVal *data, svBit *last, int *user) {
  hv_bch::OutWord word;
  bool found = codec.msg_out(word);
  return pop(found, word, data, last, user);
}

long long tb_bch_counter(int which) { return codec.counter(hv_bch::Counter(which)); }

void tb_bch_clear_counters() { codec.clear_counters(); }

int tb_bch_irq_status() { return int(codec.irq_status()); }

void tb_bch_irq_clear(int mask) { codec.irq_clear(uint32_t(mask)); }

int tb_bch_pending_cw_out() { return codec.pending_cw_out(); }

int tb_bch_pending_msg_out() { return codec.pending_msg_out(); }

// Builds the next packet of a stream and returns its length in words. A received codeword's
// outcome, as the model decodes it, goes to outcome as tuser bits, and -1 for other packets.
int tb_bch_build(int stream, int kind, int words, int errors, int pattern, int *outcome) {
  std::vector<hv_bch::Word> &packet = packets[stream & 1];
  *outcome = -1;
  if (kind == kKindReceived) {
    packet = random_source().received(words, errors, pattern);
    *outcome = int(hv_bch::user_bits(hv_bch::decode(packet).outcome));
  } else {
    packet = random_source().message(words);
  }
  return int(packet.size());
}

void tb_bch_word(int stream, int index, svBitVecVal *data) {
  const std::vector<hv_bch::Word> &packet = packets[stream & 1];
  to_sv(index >= 0 && size_t(index) < packet.size() ? packet[size_t(index)] : hv_bch::Word{}, data);
}

}  // extern "C"
