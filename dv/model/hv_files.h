// Text file formats of the harness
#ifndef HV_FILES_H
#define HV_FILES_H

#include <cstdint>
#include <iosfwd>
#include <string>
#include <vector>

namespace hv {

// Profile image: 32 lines of one 8-digit hex word
bool read_profile_words(const std::string &path, uint32_t words[32], std::string *error);

// Information beats: one 128-bit beat per line as 32 hex digits, bit 0 at the right
bool read_beats(std::istream &in, long bits, std::vector<uint8_t> *packed, std::string *error);
void write_beats(std::ostream &out, const uint8_t *packed, long bits);

// Soft beats: one beat per line as 128 hex digits, nibble b holds q of bit b, zero above B
void write_soft_beats(std::ostream &out, const int8_t *soft, long bits);

// Coded slots: one slot per line as Z/4 hex digits, symbol 0 at the right
void write_slots(std::ostream &out, const uint8_t *packed, int length, int symbols);

// LLR slots: one slot per line of Z decimal values, symbol 0 first
bool read_llr_slots(std::istream &in, int length, int symbols, std::vector<int8_t> *llr, std::string *error);

}  // namespace hv

#endif
