// Transaction-level model of the BCH outer codec
#include "hv_bch_model.h"

#include <algorithm>
#include <cassert>
#include <limits>

namespace hv_bch {

namespace {

struct Tables {
  std::vector<uint16_t> exp;
  std::vector<int32_t> log;

  Tables() : exp(2 * kFieldOrder), log(kFieldOrder + 1, -1) {
    uint32_t value = 1;
    for (int i = 0; i < kFieldOrder; ++i) {
      exp[i] = exp[i + kFieldOrder] = static_cast<uint16_t>(value);
      log[value] = i;
      value <<= 1;
      if (value & 0x10000) value ^= kFieldPolynomial;
    }
  }
};

const Tables &tables() {
  static const Tables instance;
  return instance;
}

long reduce(long exponent) {
  long e = exponent % kFieldOrder;
  return e < 0 ? e + kFieldOrder : e;
}

// Binary polynomials as bit vectors, bit i the coefficient of x^i
using Binary = std::vector<uint64_t>;

bool binary_bit(const Binary &p, int i) {
  return i / 64 < static_cast<int>(p.size()) && ((p[i / 64] >> (i % 64)) & 1);
}

int binary_degree(const Binary &p) {
  for (int i = static_cast<int>(p.size()) * 64 - 1; i >= 0; --i)
    if (binary_bit(p, i)) return i;
  return -1;
}

Binary binary_multiply(const Binary &a, const Binary &b) {
  int da = binary_degree(a);
  int db = binary_degree(b);
  Binary product((da + db) / 64 + 1, 0);
  for (int i = 0; i <= da; ++i) {
    if (!binary_bit(a, i)) continue;
    for (int j = 0; j <= db; ++j)
      if (binary_bit(b, j)) product[(i + j) / 64] ^= uint64_t{1} << ((i + j) % 64);
  }
  return product;
}

// Minimal polynomial of alpha^i, the product of (x - beta) over its conjugates
Binary minimal_polynomial(long i) {
  std::vector<uint16_t> poly{1};
  long exponent = reduce(i);
  do {
    uint16_t root = alpha_power(exponent);
    std::vector<uint16_t> next(poly.size() + 1, 0);
    for (size_t k = 0; k < poly.size(); ++k) {
      next[k + 1] ^= poly[k];
      next[k] ^= gf_multiply(poly[k], root);
    }
    poly = next;
    exponent = reduce(exponent * 2);
  } while (exponent != reduce(i));

  Binary result(poly.size() / 64 + 1, 0);
  for (size_t k = 0; k < poly.size(); ++k) {
    assert(poly[k] <= 1);
    if (poly[k]) result[k / 64] |= uint64_t{1} << (k % 64);
  }
  return result;
}

Binary product_of_minimal(int largest_odd) {
  Binary g{1};
  for (int i = 1; i <= largest_odd; i += 2) g = binary_multiply(g, minimal_polynomial(i));
  return g;
}

const Binary &generator_polynomial() {
  static const Binary g = product_of_minimal(2 * kT - 1);
  return g;
}

const Binary &subcode_generator() {
  static const Binary g = product_of_minimal(2 * kT - 3);
  return g;
}

// Remainder of x^degree * (first `bits` bits of the codeword, first sent highest) modulo a
// generator of that degree, bit j the coefficient of x^j
Binary remainder(const std::vector<Word> &words, int bits, const Binary &g) {
  int degree = binary_degree(g);
  int elements = (degree + 63) / 64;
  Binary state(elements, 0);
  const uint64_t top_mask = degree % 64 ? (uint64_t{1} << (degree % 64)) - 1 : ~uint64_t{0};
  for (int p = 0; p < bits; ++p) {
    bool feedback = get_bit(words[p / kWordBits], p % kWordBits) ^ binary_bit(state, degree - 1);
    for (int e = elements - 1; e > 0; --e) state[e] = (state[e] << 1) | (state[e - 1] >> 63);
    state[0] <<= 1;
    if (feedback)
      for (int e = 0; e < elements; ++e) state[e] ^= g[e];
    state[elements - 1] &= top_mask;
  }
  return state;
}

int length_bits(const std::vector<Word> &codeword) {
  return static_cast<int>(codeword.size()) * kWordBits;
}

}  // namespace

unsigned user_bits(const Outcome &o) {
  return (o.count & kUserCountMask) | (o.fail ? kUserFail : 0) | (o.framing ? kUserFraming : 0);
}

bool get_bit(const Word &w, int b) {
  return (w[b / 64] >> (b % 64)) & 1;
}

void set_bit(Word &w, int b, bool value) {
  uint64_t mask = uint64_t{1} << (b % 64);
  if (value)
    w[b / 64] |= mask;
  else
    w[b / 64] &= ~mask;
}

// Field
uint16_t gf_multiply(uint16_t a, uint16_t b) {
  if (a == 0 || b == 0) return 0;
  const Tables &t = tables();
  return t.exp[t.log[a] + t.log[b]];
}

uint16_t alpha_power(long exponent) {
  return tables().exp[reduce(exponent)];
}

uint16_t gf_inverse(uint16_t a) {
  assert(a != 0);
  return alpha_power(-static_cast<long>(tables().log[a]));
}

long gf_log(uint16_t a) {
  assert(a != 0);
  return tables().log[a];
}

std::array<uint64_t, 3> generator() {
  const Binary &g = generator_polynomial();
  std::array<uint64_t, 3> result{};
  for (size_t e = 0; e < g.size() && e < result.size(); ++e) result[e] = g[e];
  return result;
}

// Code
Word parity(const std::vector<Word> &message) {
  Binary state = remainder(message, length_bits(message), generator_polynomial());
  Word word{};
  for (int b = 0; b < kWordBits; ++b) set_bit(word, b, binary_bit(state, kWordBits - 1 - b));
  return word;
}

std::vector<Word> encode(const std::vector<Word> &message) {
  assert(!message.empty() && static_cast<int>(message.size()) <= kMaxInfoWords);
  std::vector<Word> codeword = message;
  codeword.push_back(parity(message));
  return codeword;
}

std::array<uint16_t, 2 * kT> syndromes(const std::vector<Word> &codeword) {
  const Tables &t = tables();
  int n = length_bits(codeword);
  std::array<uint16_t, 2 * kT> s{};
  for (int p = 0; p < n; ++p) {
    if (!get_bit(codeword[p / kWordBits], p % kWordBits)) continue;
    long e = n - 1 - p;
    for (int j = 1; j <= 2 * kT; j += 2) s[j - 1] ^= t.exp[(j * e) % kFieldOrder];
  }
  for (int j = 2; j <= 2 * kT; j += 2) s[j - 1] = gf_multiply(s[j / 2 - 1], s[j / 2 - 1]);
  return s;
}

Decoded decode(const std::vector<Word> &codeword) {
  assert(codeword.size() >= 2 && static_cast<int>(codeword.size()) <= kMaxInfoWords + 1);
  const int n = length_bits(codeword);
  Decoded result;
  std::vector<Word> corrected = codeword;
  std::array<uint16_t, 2 * kT> s = syndromes(codeword);

  // Berlekamp-Massey
  std::vector<uint16_t> c(2 * kT + 1, 0), b(2 * kT + 1, 0);
  c[0] = b[0] = 1;
  int l = 0;
  int m = 1;
  uint16_t last_discrepancy = 1;
  for (int k = 0; k < 2 * kT; ++k) {
    uint16_t d = s[k];
    for (int i = 1; i <= l; ++i) d ^= gf_multiply(c[i], s[k - i]);
    if (d == 0) {
      ++m;
      continue;
    }
    uint16_t scale = gf_multiply(d, gf_inverse(last_discrepancy));
    std::vector<uint16_t> previous = c;
    for (int i = 0; i + m <= 2 * kT; ++i) c[i + m] ^= gf_multiply(scale, b[i]);
    if (2 * l <= k) {
      l = k + 1 - l;
      b = previous;
      last_discrepancy = d;
      m = 1;
    } else {
      ++m;
    }
  }
  result.degree = l;

  if (l > kT) {
    result.outcome.fail = true;
  } else if (l > 0) {
    // Chien search over the n positions
    const Tables &t = tables();
    std::vector<long> logs;
    std::vector<int> powers;
    for (int i = 1; i <= l; ++i)
      if (c[i]) {
        logs.push_back(t.log[c[i]]);
        powers.push_back(i);
      }
    unsigned found = 0;
    for (int p = 0; p < n; ++p) {
      long e = n - 1 - p;
      uint16_t sum = c[0];
      for (size_t k = 0; k < logs.size(); ++k) sum ^= alpha_power(logs[k] - powers[k] * e);
      if (sum == 0) {
        flip_bit(corrected, p);
        ++found;
      }
    }
    result.outcome.count = found;
    result.outcome.fail = found != static_cast<unsigned>(l);
  }

  corrected.pop_back();
  result.info = corrected;
  return result;
}

std::vector<Word> subcode_codeword(const std::vector<Word> &message) {
  const Binary &g7 = subcode_generator();
  const int parity_bits = binary_degree(g7);
  std::vector<Word> word = message;
  word.push_back(Word{});
  const int n = length_bits(word);
  Binary state = remainder(word, n - parity_bits, g7);
  for (int j = 0; j < parity_bits; ++j)
    if (binary_bit(state, j)) flip_bit(word, n - 1 - j);

  // A word that is also in the t = 8 code would not fail, so we add g7 itself, which is not
  if (syndromes(word)[2 * kT - 2] == 0)
    for (int j = 0; j <= parity_bits; ++j)
      if (binary_bit(g7, j)) flip_bit(word, n - 1 - j);
  return word;
}

void flip_bit(std::vector<Word> &codeword, int position) {
  assert(position >= 0 && position < length_bits(codeword));
  codeword[position / kWordBits][(position % kWordBits) / 64] ^= uint64_t{1} << (position % 64);
}

// Stimulus
Stimulus::Stimulus(uint64_t seed) : random_(seed) {}

uint64_t Stimulus::next() {
  return random_();
}

int Stimulus::below(int range) {
  assert(range > 0);
  return static_cast<int>(std::uniform_int_distribution<uint64_t>(0, range - 1)(random_));
}

Word Stimulus::word() {
  Word w;
  w[0] = next();
  w[1] = next();
  return w;
}

std::vector<Word> Stimulus::message(int words) {
  std::vector<Word> m(words);
  for (Word &w : m) w = word();
  return m;
}

std::vector<Word> Stimulus::received(int info_words, int errors, int pattern) {
  std::vector<Word> m = message(info_words);
  if (pattern == 4) return subcode_codeword(m);

  std::vector<Word> codeword = encode(m);
  const int n = length_bits(codeword);
  std::vector<int> positions;
  auto add_distinct = [&](int first, int range, int wanted) {
    assert(wanted <= range);
    while (static_cast<int>(positions.size()) < wanted) {
      int p = first + below(range);
      if (std::find(positions.begin(), positions.end(), p) == positions.end()) positions.push_back(p);
    }
  };
  switch (pattern) {
    case 0:
      add_distinct(0, n, errors);
      break;
    case 1: {
      int start = below(n - errors + 1);
      for (int i = 0; i < errors; ++i) positions.push_back(start + i);
      break;
    }
    case 2:
      if (errors >= 1) positions.push_back(0);
      if (errors >= 2) positions.push_back(n - 1);
      add_distinct(0, n, errors);
      break;
    case 3:
      add_distinct(n - kWordBits, kWordBits, errors);
      break;
    default:
      assert(false);
  }
  for (int p : positions) flip_bit(codeword, p);
  return codeword;
}

// Codec
void Codec::reset() {
  *this = Codec();
}

void Codec::count(Counter c, uint32_t amount) {
  uint32_t limit = std::numeric_limits<uint32_t>::max();
  counters_[c] = counters_[c] > limit - amount ? limit : counters_[c] + amount;
}

void Codec::framing_event() {
  count(kFraming);
  irq_status_ |= kIrqFraming;
}

void Codec::msg_in(const Word &w, bool last) {
  if (encoder_dropping_) {
    encoder_dropping_ = !last;
    return;
  }
  message_.push_back(w);
  cw_out_.push_back(OutWord{w, false, 0});
  bool cut = !last && static_cast<int>(message_.size()) == kMaxInfoWords;
  if (!last && !cut) return;
  if (cut) {
    framing_event();
    encoder_dropping_ = true;
  }
  cw_out_.push_back(OutWord{parity(message_), true, 0});
  message_.clear();
}

bool Codec::cw_out(OutWord &out) {
  if (cw_out_.empty()) return false;
  out = cw_out_.front();
  cw_out_.pop_front();
  if (out.last) count(kMessages);
  return true;
}

void Codec::cw_in(const Word &w, bool last) {
  if (decoder_dropping_) {
    decoder_dropping_ = !last;
    return;
  }
  packet_.push_back(w);
  bool cut = !last && static_cast<int>(packet_.size()) == kMaxInfoWords + 1;
  if (!last && !cut) return;
  if (packet_.size() == 1) {
    framing_event();
    packet_.clear();
    return;
  }
  Decoded decoded = decode(packet_);
  if (cut) {
    framing_event();
    decoder_dropping_ = true;
    decoded.outcome.fail = true;
    decoded.outcome.framing = true;
  }
  for (size_t k = 0; k < decoded.info.size(); ++k) {
    bool final_word = k + 1 == decoded.info.size();
    msg_out_.push_back(OutWord{decoded.info[k], final_word, final_word ? user_bits(decoded.outcome) : 0});
  }
  packet_.clear();
}

bool Codec::msg_out(OutWord &out) {
  if (msg_out_.empty()) return false;
  out = msg_out_.front();
  msg_out_.pop_front();
  if (out.last) {
    count(kCodewords);
    count(kCorrected, out.user & kUserCountMask);
    if (out.user & kUserFail) {
      count(kFailed);
      irq_status_ |= kIrqFail;
    }
  }
  return true;
}

uint32_t Codec::counter(Counter c) const {
  return counters_[c];
}

void Codec::clear_counters() {
  counters_.fill(0);
}

uint32_t Codec::irq_status() const {
  return irq_status_;
}

void Codec::irq_clear(uint32_t mask) {
  irq_status_ &= ~mask;
}

int Codec::pending_cw_out() const {
  return static_cast<int>(cw_out_.size());
}

int Codec::pending_msg_out() const {
  return static_cast<int>(msg_out_.size());
}

}  // namespace hv_bch
