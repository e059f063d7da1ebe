// Command-line harness and self-test of the BCH codec model
#include "hv_bch_model.h"

#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <iostream>
#include <sstream>
#include <string>

using namespace hv_bch;

namespace {

int failures = 0;
int checks = 0;

void expect(bool passed, const std::string &what) {
  ++checks;
  if (passed) return;
  ++failures;
  if (failures <= 20) std::printf("FAIL  %s\n", what.c_str());
}

std::string hex(const Word &w) {
  char text[33];
  std::snprintf(text, sizeof text, "%016" PRIx64 "%016" PRIx64, w[1], w[0]);
  return text;
}

bool parse_word(const std::string &text, Word &w) {
  if (text.empty() || text.size() > 32) return false;
  std::string padded = std::string(32 - text.size(), '0') + text;
  char *end = nullptr;
  w[1] = std::strtoull(padded.substr(0, 16).c_str(), &end, 16);
  if (*end) return false;
  w[0] = std::strtoull(padded.substr(16).c_str(), &end, 16);
  return !*end;
}

// One packet a line, words as 128-bit hexadecimal values
bool read_packets(const char *path, std::vector<std::vector<Word>> &packets) {
  std::ifstream in(path);
  if (!in) {
    std::fprintf(stderr, "cannot read %s\n", path);
    return false;
  }
  std::string line;
  while (std::getline(in, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream fields(line);
    std::vector<Word> packet;
    std::string text;
    while (fields >> text) {
      Word w;
      if (!parse_word(text, w)) {
        std::fprintf(stderr, "bad word %s in %s\n", text.c_str(), path);
        return false;
      }
      packet.push_back(w);
    }
    packets.push_back(packet);
  }
  return true;
}

void print_words(const std::vector<Word> &words) {
  for (size_t k = 0; k < words.size(); ++k) std::printf("%s%s", k ? " " : "", hex(words[k]).c_str());
}

int run_encode(const char *path) {
  std::vector<std::vector<Word>> packets;
  if (!read_packets(path, packets)) return 2;
  for (const auto &message : packets) {
    if (message.empty() || static_cast<int>(message.size()) > kMaxInfoWords) {
      std::fprintf(stderr, "message of %zu words\n", message.size());
      return 2;
    }
    print_words(encode(message));
    std::printf("\n");
  }
  return 0;
}

// Each line: COUNT FAIL L and the corrected information words
int run_decode(const char *path) {
  std::vector<std::vector<Word>> packets;
  if (!read_packets(path, packets)) return 2;
  for (const auto &codeword : packets) {
    if (codeword.size() < 2 || static_cast<int>(codeword.size()) > kMaxInfoWords + 1) {
      std::fprintf(stderr, "codeword of %zu words\n", codeword.size());
      return 2;
    }
    Decoded decoded = decode(codeword);
    std::printf("%u %d %d ", decoded.outcome.count, decoded.outcome.fail ? 1 : 0, decoded.degree);
    print_words(decoded.info);
    std::printf("\n");
  }
  return 0;
}

// Self-test
void test_field() {
  expect(alpha_power(16) == 0x002d, "alpha^16 reduces by p(x)");
  expect(alpha_power(kFieldOrder) == 1 && alpha_power(0) == 1, "alpha has order 65535");
  expect(gf_multiply(alpha_power(-1), alpha_power(1)) == 1, "negative exponent");
  expect(alpha_power(-70000) == alpha_power(2 * kFieldOrder - 70000), "exponent reduced");
  Stimulus random(11);
  for (int i = 0; i < 1000; ++i) {
    uint16_t a = static_cast<uint16_t>(random.next());
    uint16_t b = static_cast<uint16_t>(random.next());
    uint16_t c = static_cast<uint16_t>(random.next());

    // Shift-and-add product as the reference
    uint32_t product = 0;
    uint32_t shifted = a;
    for (int bit = 0; bit < 16; ++bit) {
      if ((b >> bit) & 1) product ^= shifted;
      shifted <<= 1;
      if (shifted & 0x10000) shifted ^= kFieldPolynomial;
    }
    expect(gf_multiply(a, b) == product, "product against shift and add");
    expect(gf_multiply(a, b ^ c) == (gf_multiply(a, b) ^ gf_multiply(a, c)), "distributive");
    if (a) expect(gf_multiply(a, gf_inverse(a)) == 1, "inverse");
  }
}

void test_generator() {
  std::array<uint64_t, 3> g = generator();
  expect(g[2] == 1 && g[1] == 0x1c07255f712797bdull && g[0] == 0x19fc6d7504f9662bull,
         "g(x) equals the specification's value");
}

std::vector<int> sample_lengths(Stimulus &random) {
  std::vector<int> lengths{1, 2, 15, 16, 120, 121, 255};
  for (int i = 0; i < 4; ++i) lengths.push_back(1 + random.below(kMaxInfoWords));
  return lengths;
}

void test_code(int &corrected, int &beyond_failed, int &beyond_miscorrected) {
  Stimulus random(21);
  for (int w : sample_lengths(random)) {
    std::string tag = " W=" + std::to_string(w);

    // Round trip
    std::vector<Word> message = random.message(w);
    std::vector<Word> codeword = encode(message);
    expect(static_cast<int>(codeword.size()) == w + 1, "codeword length" + tag);
    bool zero = true;
    for (uint16_t s : syndromes(codeword)) zero = zero && s == 0;
    expect(zero, "syndromes of a codeword are zero" + tag);
    Decoded clean = decode(codeword);
    expect(clean.info == message && clean.outcome.count == 0 && !clean.outcome.fail && clean.degree == 0,
           "round trip" + tag);

    // Up to t errors, every placement
    for (int pattern = 0; pattern < 4; ++pattern)
      for (int errors = 0; errors <= kT; ++errors) {
        Stimulus replay(random.next());
        Stimulus again = replay;
        std::vector<Word> received = replay.received(w, errors, pattern);
        std::vector<Word> sent = encode(again.message(w));
        sent.pop_back();
        Decoded decoded = decode(received);
        bool ok = decoded.info == sent && decoded.outcome.count == static_cast<unsigned>(errors) &&
                  !decoded.outcome.fail && decoded.degree == errors;
        expect(ok, "correct " + std::to_string(errors) + " errors, pattern " + std::to_string(pattern) + tag);
        corrected += ok;
      }

    // Beyond t: failure or another codeword
    for (int errors = kT + 1; errors <= kT + 4; ++errors)
      for (int pattern = 0; pattern < 2; ++pattern) {
        Stimulus replay(random.next());
        Stimulus again = replay;
        std::vector<Word> received = replay.received(w, errors, pattern);
        std::vector<Word> sent = again.message(w);
        Decoded decoded = decode(received);
        const Outcome &o = decoded.outcome;
        std::string what = std::to_string(errors) + " errors" + tag;
        expect(o.count <= kT, "count at most t with " + what);
        if (o.fail) {
          ++beyond_failed;
          expect(decoded.degree > kT ? o.count == 0 : o.count < static_cast<unsigned>(decoded.degree),
                 "failed outcome with " + what);
        } else {
          ++beyond_miscorrected;
          expect(o.count == static_cast<unsigned>(decoded.degree) && decoded.info != sent,
                 "miscorrection lands elsewhere with " + what);
        }
      }

    // Another codeword within t: c + x^s g(x) with j bits of the shift taken back
    for (int j = 1; j <= kT; ++j) {
      std::vector<Word> sent = random.message(w);
      std::vector<Word> received = encode(sent);
      const int n = static_cast<int>(received.size()) * kWordBits;
      const int shift = random.below(n - kWordBits);
      std::array<uint64_t, 3> g = generator();
      std::vector<int> support;
      for (int i = 0; i <= kWordBits; ++i)
        if ((g[i / 64] >> (i % 64)) & 1) support.push_back(n - 1 - (i + shift));
      for (int p : support) flip_bit(received, p);
      std::vector<Word> other = received;
      other.pop_back();
      for (int k = 0; k < j; ++k) {
        int pick = random.below(static_cast<int>(support.size()));
        flip_bit(received, support[pick]);
        support.erase(support.begin() + pick);
      }
      Decoded decoded = decode(received);
      bool ok = decoded.info == other && !decoded.outcome.fail &&
                decoded.outcome.count == static_cast<unsigned>(j);
      expect(ok, "lands on the nearer codeword, " + std::to_string(j) + " from it" + tag);
      beyond_miscorrected += ok;
    }

    // Subcode word
    std::vector<Word> sub = random.received(w, 0, 4);
    std::array<uint16_t, 2 * kT> s = syndromes(sub);
    bool low_zero = true;
    for (int j = 0; j < 2 * kT - 3; ++j) low_zero = low_zero && s[j] == 0;
    expect(low_zero && s[2 * kT - 2] != 0, "subcode syndromes" + tag);
    Decoded decoded = decode(sub);
    expect(decoded.outcome.fail && decoded.outcome.count == 0 && decoded.degree > kT,
           "subcode word fails" + tag);
    std::vector<Word> sub_info(sub.begin(), sub.end() - 1);
    expect(decoded.info == sub_info, "subcode word left alone" + tag);
  }
}

// Feeds a packet, tlast on its last word unless open
void send_cw(Codec &codec, const std::vector<Word> &words, bool open = false) {
  for (size_t k = 0; k < words.size(); ++k) codec.cw_in(words[k], !open && k + 1 == words.size());
}

void send_msg(Codec &codec, const std::vector<Word> &words, bool open = false) {
  for (size_t k = 0; k < words.size(); ++k) codec.msg_in(words[k], !open && k + 1 == words.size());
}

std::vector<OutWord> drain_msg(Codec &codec) {
  std::vector<OutWord> words;
  OutWord out;
  while (codec.msg_out(out)) words.push_back(out);
  return words;
}

std::vector<OutWord> drain_cw(Codec &codec) {
  std::vector<OutWord> words;
  OutWord out;
  while (codec.cw_out(out)) words.push_back(out);
  return words;
}

void test_codec() {
  Stimulus random(31);
  Codec codec;

  // Encoder
  std::vector<Word> message = random.message(3);
  send_msg(codec, message);
  expect(codec.pending_cw_out() == 4, "encoder output words");
  std::vector<OutWord> out = drain_cw(codec);
  std::vector<Word> expected = encode(message);
  bool same = out.size() == 4;
  for (size_t k = 0; same && k < out.size(); ++k)
    same = out[k].data == expected[k] && out[k].last == (k == 3) && out[k].user == 0;
  expect(same, "encoder passes words and appends parity");
  expect(codec.counter(kMessages) == 1 && codec.counter(kFraming) == 0, "MESSAGES counts the parity word");

  // Encoder cut: 255th word without tlast
  std::vector<Word> long_message = random.message(kMaxInfoWords);
  send_msg(codec, long_message, true);
  expect(codec.counter(kFraming) == 1 && codec.irq_status() == kIrqFraming, "encoder cut is a framing event");
  expect(codec.encoder_inside(), "encoder drops the rest");
  for (int k = 0; k < 5; ++k) codec.msg_in(random.word(), k == 4);
  expect(!codec.encoder_inside(), "encoder dropping ends at tlast");
  out = drain_cw(codec);
  expected = encode(long_message);
  same = out.size() == expected.size();
  for (size_t k = 0; same && k < out.size(); ++k)
    same = out[k].data == expected[k] && out[k].last == (k + 1 == out.size());
  expect(same, "cut message is encoded as 255 words");

  // A message of exactly 255 words is no framing event
  send_msg(codec, random.message(kMaxInfoWords));
  expect(codec.counter(kFraming) == 1 && drain_cw(codec).size() == kMaxInfoWords + 1, "255-word message");
  expect(codec.counter(kMessages) == 3, "MESSAGES after three codewords");

  // Decoder, errors counted
  codec.irq_clear(kIrqFraming);
  expect(codec.irq_status() == 0, "IRQ_STATUS cleared");
  Stimulus replay(random.next());
  Stimulus again = replay;
  std::vector<Word> received = replay.received(10, 5, 0);
  std::vector<Word> sent = again.message(10);
  send_cw(codec, received);
  std::vector<OutWord> decoded = drain_msg(codec);
  same = decoded.size() == 10;
  for (size_t k = 0; same && k < decoded.size(); ++k)
    same = decoded[k].data == sent[k] && decoded[k].last == (k == 9) && decoded[k].user == (k == 9 ? 5u : 0u);
  expect(same, "decoder output and outcome");
  expect(codec.counter(kCodewords) == 1 && codec.counter(kCorrected) == 5 && codec.counter(kFailed) == 0,
         "CODEWORDS and CORRECTED");

  // Failed codeword
  send_cw(codec, random.received(4, 0, 4));
  decoded = drain_msg(codec);
  expect(decoded.size() == 4 && decoded.back().user == kUserFail, "failed codeword outcome");
  expect(codec.counter(kFailed) == 1 && codec.irq_status() == kIrqFail, "FAILED and the FAIL status");

  // One-word packet
  codec.cw_in(random.word(), true);
  expect(codec.pending_msg_out() == 0 && codec.counter(kFraming) == 2 && (codec.irq_status() & kIrqFraming),
         "one-word packet dropped with a framing event");

  // Cut at the 256th word
  std::vector<Word> long_codeword = random.received(kMaxInfoWords, 3, 0);
  send_cw(codec, long_codeword, true);
  expect(codec.counter(kFraming) == 3, "framing counted at the 256th word");
  expect(codec.pending_msg_out() == kMaxInfoWords, "cut codeword queued");
  for (int k = 0; k < 7; ++k) codec.cw_in(random.word(), k == 6);
  expect(codec.pending_msg_out() == kMaxInfoWords && !codec.decoder_inside(), "rest of a cut packet dropped");
  decoded = drain_msg(codec);
  Decoded reference = decode(long_codeword);
  same = decoded.size() == kMaxInfoWords;
  for (size_t k = 0; same && k < decoded.size(); ++k) same = decoded[k].data == reference.info[k];
  expect(same && decoded.back().user == (3u | kUserFail | kUserFraming), "cut codeword has FAIL and FRAMING");
  expect(codec.counter(kFailed) == 2 && codec.counter(kCorrected) == 8 && codec.counter(kCodewords) == 3,
         "counters after the cut codeword");

  // Exactly 256 words with tlast
  send_cw(codec, random.received(kMaxInfoWords, 8, 1));
  decoded = drain_msg(codec);
  expect(decoded.size() == kMaxInfoWords && decoded.back().user == 8u && codec.counter(kFraming) == 3,
         "256-word packet with tlast");

  // Order of queued codewords
  std::vector<std::vector<Word>> messages;
  for (int i = 0; i < 5; ++i) {
    messages.push_back(random.message(1 + random.below(20)));
    send_cw(codec, encode(messages.back()));
  }
  decoded = drain_msg(codec);
  size_t at = 0;
  same = true;
  for (const auto &m : messages)
    for (size_t k = 0; k < m.size(); ++k, ++at)
      same = same && at < decoded.size() && decoded[at].data == m[k];
  expect(same && at == decoded.size(), "codewords leave in order");

  // Clear and reset
  codec.clear_counters();
  bool cleared = true;
  for (int c = 0; c < kCounters; ++c) cleared = cleared && codec.counter(static_cast<Counter>(c)) == 0;
  expect(cleared && codec.irq_status() != 0, "CLEAR_COUNTERS leaves IRQ_STATUS");
  send_cw(codec, random.message(3), true);
  send_msg(codec, random.message(3), true);
  codec.reset();
  expect(codec.irq_status() == 0 && codec.pending_cw_out() == 0 && codec.pending_msg_out() == 0 &&
             !codec.decoder_inside() && !codec.encoder_inside(),
         "reset drops everything");
  send_cw(codec, encode(random.message(2)));
  expect(codec.pending_msg_out() == 2, "first word after reset starts a packet");
}

int run_selftest() {
  test_field();
  test_generator();
  int corrected = 0;
  int failed = 0;
  int miscorrected = 0;
  test_code(corrected, failed, miscorrected);
  test_codec();
  std::printf("codewords corrected within t: %d\n", corrected);
  std::printf("beyond t: %d failed, %d landed on another codeword\n", failed, miscorrected);
  std::printf("%d checks, %d failed\n", checks, failures);
  if (failures) return 1;
  std::printf("PASS\n");
  return 0;
}

}  // namespace

int main(int argc, char **argv) {
  std::string command = argc > 1 ? argv[1] : "";
  if (command == "encode" && argc == 3) return run_encode(argv[2]);
  if (command == "decode" && argc == 3) return run_decode(argv[2]);
  if (command == "selftest" && argc == 2) return run_selftest();
  std::fprintf(stderr, "usage: %s encode FILE | decode FILE | selftest\n", argv[0]);
  return 2;
}
