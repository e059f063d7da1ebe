// Text file formats of the harness
#include "hv_files.h"

#include <algorithm>
#include <cctype>
#include <fstream>
#include <sstream>

namespace hv {
namespace {

std::string strip(const std::string &line) {
  std::string text = line.substr(0, line.find('#'));
  size_t comment = text.find("//");
  if (comment != std::string::npos) text.resize(comment);
  size_t first = text.find_first_not_of(" \t\r");
  if (first == std::string::npos) return "";
  size_t last = text.find_last_not_of(" \t\r");
  text = text.substr(first, last - first + 1);
  if (text.size() > 2 && text[0] == '0' && (text[1] == 'x' || text[1] == 'X')) text = text.substr(2);
  return text;
}

int hex_value(char c) {
  if (c >= '0' && c <= '9') return c - '0';
  c = char(std::tolower(static_cast<unsigned char>(c)));
  if (c >= 'a' && c <= 'f') return c - 'a' + 10;
  return -1;
}

// Least significant digit last, as a hex dump of a bus
bool parse_hex_bits(const std::string &text, int width, std::vector<int> *bits) {
  std::string digits;
  for (char c : text)
    if (c != '_') digits.push_back(c);
  if (int(digits.size()) != (width + 3) / 4) return false;
  bits->assign(size_t(width), 0);
  for (size_t n = 0; n < digits.size(); n++) {
    int value = hex_value(digits[digits.size() - 1 - n]);
    if (value < 0) return false;
    for (int b = 0; b < 4; b++) {
      int index = int(n) * 4 + b;
      if (index < width) (*bits)[size_t(index)] = (value >> b) & 1;
    }
  }
  return true;
}

void write_hex_bits(std::ostream &out, const uint8_t *packed, long first, long count, int width) {
  static const char digits[] = "0123456789abcdef";
  std::string text;
  for (int n = (width + 3) / 4 - 1; n >= 0; n--) {
    int value = 0;
    for (int b = 0; b < 4; b++) {
      long index = long(n) * 4 + b;
      if (index < count && ((packed[(first + index) >> 3] >> ((first + index) & 7)) & 1)) value |= 1 << b;
    }
    text.push_back(digits[value]);
  }
  out << text << '\n';
}

}  // namespace

bool read_profile_words(const std::string &path, uint32_t words[32], std::string *error) {
  std::ifstream in(path);
  if (!in) {
    *error = "cannot open " + path;
    return false;
  }
  int count = 0;
  std::string line;
  while (std::getline(in, line)) {
    std::string text = strip(line);
    if (text.empty()) continue;
    std::vector<int> bits;
    if (count == 32 || !parse_hex_bits(text, 32, &bits)) {
      *error = path + ": expected 32 words of 8 hex digits";
      return false;
    }
    uint32_t word = 0;
    for (int b = 0; b < 32; b++) word |= uint32_t(bits[size_t(b)]) << b;
    words[count++] = word;
  }
  if (count != 32) {
    *error = path + ": expected 32 words of 8 hex digits";
    return false;
  }
  return true;
}

bool read_beats(std::istream &in, long bits, std::vector<uint8_t> *packed, std::string *error) {
  long beats = std::max((bits + 127) / 128, 1L);
  packed->assign(size_t((bits + 7) / 8), 0);
  long beat = 0;
  std::string line;
  while (std::getline(in, line)) {
    std::string text = strip(line);
    if (text.empty()) continue;
    std::vector<int> value;
    if (beat == beats || !parse_hex_bits(text, 128, &value)) {
      *error = "expected " + std::to_string(beats) + " beats of 32 hex digits";
      return false;
    }
    for (long b = 0; b < 128 && beat * 128 + b < bits; b++)
      if (value[size_t(b)]) (*packed)[size_t((beat * 128 + b) >> 3)] |= uint8_t(1u << ((beat * 128 + b) & 7));
    beat++;
  }
  if (beat != beats) {
    *error = "expected " + std::to_string(beats) + " beats of 32 hex digits";
    return false;
  }
  return true;
}

void write_beats(std::ostream &out, const uint8_t *packed, long bits) {
  long beats = std::max((bits + 127) / 128, 1L);
  for (long beat = 0; beat < beats; beat++) {
    long count = std::min(bits - beat * 128, 128L);
    write_hex_bits(out, packed, beat * 128, std::max(count, 0L), 128);
  }
}

void write_soft_beats(std::ostream &out, const int8_t *soft, long bits) {
  static const char digits[] = "0123456789abcdef";
  long beats = std::max((bits + 127) / 128, 1L);
  for (long beat = 0; beat < beats; beat++) {
    std::string text;
    for (long n = 127; n >= 0; n--) {
      long b = beat * 128 + n;
      text.push_back(digits[b < bits ? soft[b] & 0xf : 0]);
    }
    out << text << '\n';
  }
}

void write_slots(std::ostream &out, const uint8_t *packed, int length, int symbols) {
  for (int t = 0; t < length; t++) write_hex_bits(out, packed, long(t) * symbols, symbols, symbols);
}

bool read_llr_slots(std::istream &in, int length, int symbols, std::vector<int8_t> *llr, std::string *error) {
  llr->clear();
  int slot = 0;
  std::string line;
  while (std::getline(in, line)) {
    std::string text = line.substr(0, line.find('#'));
    if (text.find_first_not_of(" \t\r") == std::string::npos) continue;
    std::istringstream fields(text);
    int value = 0;
    int count = 0;
    while (fields >> value) {
      if (value < -16 || value > 15) {
        *error = "LLR " + std::to_string(value) + " outside -16..15 in slot " + std::to_string(slot);
        return false;
      }
      llr->push_back(int8_t(value));
      count++;
    }
    if (!fields.eof() || count != symbols || slot == length) {
      *error = "expected " + std::to_string(length) + " slots of " + std::to_string(symbols) + " LLRs";
      return false;
    }
    slot++;
  }
  if (slot != length) {
    *error = "expected " + std::to_string(length) + " slots of " + std::to_string(symbols) + " LLRs";
    return false;
  }
  return true;
}

}  // namespace hv
