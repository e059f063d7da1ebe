// Transaction-level model of the BCH outer codec
#ifndef HV_BCH_MODEL_H
#define HV_BCH_MODEL_H

#include <array>
#include <cstdint>
#include <deque>
#include <random>
#include <vector>

namespace hv_bch {

// A 128-bit stream word: bit b is bit (b % 64) of element b / 64
using Word = std::array<uint64_t, 2>;

constexpr int kWordBits = 128;
constexpr int kMaxInfoWords = 255;
constexpr int kT = 8;
constexpr int kBufferDelay = 288;  // D of the specification
constexpr int kDecoderLatency = 292;  // D + 4
constexpr int kFieldOrder = 65535;
constexpr uint32_t kFieldPolynomial = 0x1002d;  // x^16 + x^5 + x^3 + x^2 + 1

enum Counter { kMessages, kCodewords, kCorrected, kFailed, kFraming, kCounters };

// msg_out tuser fields
constexpr unsigned kUserCountMask = 0xf;
constexpr unsigned kUserFail = 1u << 4;
constexpr unsigned kUserFraming = 1u << 5;

// IRQ_STATUS bits
constexpr uint32_t kIrqFail = 1u << 0;
constexpr uint32_t kIrqFraming = 1u << 1;

struct Outcome {
  unsigned count = 0;
  bool fail = false;
  bool framing = false;
};

// msg_out tuser: count in 3:0, FAIL bit 4, FRAMING bit 5
unsigned user_bits(const Outcome &o);

struct OutWord {
  Word data{};
  bool last = false;
  unsigned user = 0;
};

bool get_bit(const Word &w, int b);
void set_bit(Word &w, int b, bool value);

// Field GF(2^16), alpha root of x^16+x^5+x^3+x^2+1, bit i = coefficient of alpha^i
uint16_t gf_multiply(uint16_t a, uint16_t b);
uint16_t alpha_power(long exponent);  // any integer exponent, negative allowed
uint16_t gf_inverse(uint16_t a);  // a != 0
long gf_log(uint16_t a);  // a != 0, 0 .. 65534

// g(x) with bit i the coefficient of x^i, 129 bits in three elements
std::array<uint64_t, 3> generator();

// Code
std::vector<Word> encode(const std::vector<Word> &message);  // W words (1..255) -> W+1 words, parity last
Word parity(const std::vector<Word> &message);

struct Decoded {
  std::vector<Word> info;
  Outcome outcome;
  int degree = 0;  // L, linear complexity of S1..S16
};

// W+1 words -> W corrected words and outcome (framing false)
Decoded decode(const std::vector<Word> &codeword);

// S1..S16 of a codeword (index 0 holds S1)
std::array<uint16_t, 2 * kT> syndromes(const std::vector<Word> &codeword);

// A word of the t = 7 subcode (g7 = product of the minimal polynomials of alpha^1..alpha^13,
// degree 112), W+1 words, same bit order. Its syndromes S1..S13 are zero.
std::vector<Word> subcode_codeword(const std::vector<Word> &message);

// position p = 128k + b (word k, bit b), 0 .. n-1
void flip_bit(std::vector<Word> &codeword, int position);

// Packets for stimulus, from a seeded generator
class Stimulus {
 public:
  explicit Stimulus(uint64_t seed);
  uint64_t next();  // raw random number
  int below(int range);  // 0 .. range-1
  Word word();
  std::vector<Word> message(int words);
  // A received codeword of W info words with `errors` flipped bits placed by pattern:
  // 0 random distinct positions, 1 a burst of `errors` adjacent bits at a random place,
  // 2 the first and last bits of the codeword plus errors-2 random ones, 3 all in the parity
  // word, 4 the t = 7 subcode word with no flips (errors ignored)
  std::vector<Word> received(int info_words, int errors, int pattern);

 private:
  std::mt19937_64 random_;
};

// The block at its ports, at transaction level
class Codec {
 public:
  void reset();  // drops partial packets and every expected word, clears counters and irq status
  void msg_in(const Word &w, bool last);  // one msg_in transfer
  bool cw_out(OutWord &out);  // pops the next expected cw_out word; counts kMessages on the parity word
  void cw_in(const Word &w, bool last);  // one cw_in transfer
  bool msg_out(OutWord &out);  // pops the next expected msg_out word; counts on a tlast word
  uint32_t counter(Counter c) const;  // saturating at 2^32-1
  void clear_counters();
  uint32_t irq_status() const;  // bit 0 FAIL, bit 1 FRAMING
  void irq_clear(uint32_t mask);
  int pending_cw_out() const;
  int pending_msg_out() const;

  // Added: state for a testbench
  bool encoder_inside() const { return !message_.empty() || encoder_dropping_; }
  bool decoder_inside() const { return !packet_.empty() || decoder_dropping_; }

 private:
  void count(Counter c, uint32_t amount = 1);
  void framing_event();

  std::vector<Word> message_;
  bool encoder_dropping_ = false;
  std::deque<OutWord> cw_out_;

  std::vector<Word> packet_;
  bool decoder_dropping_ = false;
  std::deque<OutWord> msg_out_;

  std::array<uint32_t, kCounters> counters_{};
  uint32_t irq_status_ = 0;
};

}  // namespace hv_bch

#endif
