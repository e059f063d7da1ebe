// Command-line harness of the reference model
#include "hv_channel.h"
#include "hv_files.h"
#include "hv_model.h"
#include "selftest/selftest.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <iostream>
#include <map>
#include <sstream>
#include <string>
#include <thread>
#include <vector>

namespace {

const char kUsage[] =
    "usage: hv_harness COMMAND [options]\n"
    "  encode   --profile FILE --length N [--shorten S] [--input FILE] [--output FILE]\n"
    "  decode   --profile FILE --length N [--shorten S] [--input FILE] [--output FILE] [--soft FILE]\n"
    "  fer      --profile FILE --length N [--shorten S] --ebn0 LIST --frames F [--seed S] [--threads T]\n"
    "  channel  --profile FILE --length N [--shorten S] --ebn0 E --frames F [--seed S] [--first F0]\n"
    "           [--output FILE]\n"
    "  gating   --profile FILE --length N [--shorten S] --ebn0 LIST --frames F [--seed S] [--threads T]\n"
    "  selftest [--cases DIR]\n"
    "Every command but selftest takes --layout for the 48-symbol build.\n"
    "LIST is E1,E2,... or FIRST:LAST:STEP in dB.\n";

struct Options {
  std::map<std::string, std::string> values;
  bool layout = false;

  bool has(const std::string &name) const { return values.count(name) != 0; }
  std::string text(const std::string &name, const std::string &fallback = "") const {
    auto it = values.find(name);
    return it == values.end() ? fallback : it->second;
  }
  long number(const std::string &name, long fallback) const {
    return has(name) ? std::strtol(text(name).c_str(), nullptr, 0) : fallback;
  }
};

[[noreturn]] void fail(const std::string &message) {
  std::cerr << "hv_harness: " << message << "\n";
  std::exit(2);
}

Options parse_options(int argc, char **argv, int first) {
  Options options;
  for (int n = first; n < argc; n++) {
    std::string name = argv[n];
    if (name == "--layout") {
      options.layout = true;
      continue;
    }
    if (name.rfind("--", 0) != 0 || n + 1 >= argc) fail("bad option " + name + "\n" + kUsage);
    options.values[name.substr(2)] = argv[++n];
  }
  return options;
}

// Frame context shared by the commands
struct Setup {
  hv_build build{};
  hv_profile profile{};
  std::string profile_name;
  int length = 0;
  int shorten = 0;
  int data_slots = 0;
  int info_bits = 0;
  int user_bits = 0;
  long code_bits() const { return long(length) * build.symbols; }
};

Setup make_setup(const Options &options) {
  Setup setup;
  hv_build_default(&setup.build, options.layout);
  if (!options.has("profile") || !options.has("length")) fail(std::string("--profile and --length are required\n") + kUsage);

  uint32_t words[32];
  std::string error;
  setup.profile_name = options.text("profile");
  if (!hv::read_profile_words(setup.profile_name, words, &error)) fail(error);
  int rule = hv_profile_from_words(&setup.build, words, &setup.profile);
  if (rule != 0) fail(setup.profile_name + " breaks rule " + std::to_string(rule));
  if (!setup.profile.enabled) fail(setup.profile_name + " is not enabled");

  setup.length = int(options.number("length", 0));
  setup.shorten = int(options.number("shorten", 0));
  if (hv_frame_geometry(&setup.build, &setup.profile, setup.length, setup.shorten, &setup.data_slots,
                        &setup.info_bits, &setup.user_bits) != 0)
    fail("invalid descriptor for this profile");
  return setup;
}

std::istream &input_stream(const Options &options, std::ifstream &file) {
  std::string path = options.text("input", "-");
  if (path == "-") return std::cin;
  file.open(path);
  if (!file) fail("cannot open " + path);
  return file;
}

std::ostream &output_stream(const Options &options, std::ofstream &file, bool binary = false) {
  std::string path = options.text("output", "-");
  if (path == "-") return std::cout;
  file.open(path, binary ? std::ios::binary : std::ios::out);
  if (!file) fail("cannot open " + path);
  return file;
}

int command_encode(const Options &options) {
  Setup setup = make_setup(options);
  std::ifstream in_file;
  std::ofstream out_file;
  std::vector<uint8_t> info;
  std::string error;
  if (!hv::read_beats(input_stream(options, in_file), setup.user_bits, &info, &error)) fail(error);

  std::vector<uint8_t> code(size_t((setup.code_bits() + 7) / 8));
  hv_encode(&setup.build, &setup.profile, setup.length, setup.shorten, info.data(), code.data());
  hv::write_slots(output_stream(options, out_file), code.data(), setup.length, setup.build.symbols);
  return 0;
}

int command_decode(const Options &options) {
  Setup setup = make_setup(options);
  std::ifstream in_file;
  std::ofstream out_file;
  std::vector<int8_t> llr;
  std::string error;
  if (!hv::read_llr_slots(input_stream(options, in_file), setup.length, setup.build.symbols, &llr, &error))
    fail(error);

  std::vector<uint8_t> info(size_t((setup.user_bits + 7) / 8) + 1);
  std::vector<int8_t> soft(size_t(setup.user_bits) + 1);
  hv_frame_status status;
  hv_decode_soft(&setup.build, &setup.profile, setup.length, setup.shorten, llr.data(), info.data(), nullptr,
                 soft.data(), &status);
  hv::write_beats(output_stream(options, out_file), info.data(), setup.user_bits);
  if (options.has("soft")) {
    std::ofstream soft_file(options.text("soft"));
    if (!soft_file) fail("cannot open " + options.text("soft"));
    hv::write_soft_beats(soft_file, soft.data(), setup.user_bits);
  }

  std::cerr << "user_bits " << setup.user_bits << " syndrome_weight " << status.syndrome_weight
            << " uncorrectable " << status.uncorrectable << " corrected_ones " << status.corrected_ones
            << " corrected_zeros " << status.corrected_zeros << "\n";
  return 0;
}

// Noisy frames: frame f at Eb/N0 E starts splitmix64 from seed ^ (round(1000 E) << 32 | f),
// draws the information 64 bits at a time and then the noise
struct Frame {
  std::vector<uint8_t> info;
  std::vector<uint8_t> code;
  std::vector<double> soft;
  std::vector<int8_t> llr;
};

// Eb/N0 refers to the profile's code rate k_slot / Z, so the tail and shortening do not move it
double code_rate(const Setup &setup) { return double(setup.info_bits) / double(setup.build.symbols); }

void make_frame(const Setup &setup, uint64_t seed, double ebn0_db, long index, Frame *frame) {
  uint64_t key = uint64_t(uint32_t(int32_t(std::lround(ebn0_db * 1000.0)))) << 32 | uint32_t(index);
  uint64_t state = seed ^ key;

  frame->info.assign(size_t((setup.user_bits + 7) / 8) + 1, 0);
  for (long b = 0; b < setup.user_bits; b += 64) {
    uint64_t word = hv::splitmix64(&state);
    for (long i = 0; i < 64 && b + i < setup.user_bits; i++)
      if ((word >> i) & 1) frame->info[size_t((b + i) >> 3)] |= uint8_t(1u << ((b + i) & 7));
  }

  long bits = setup.code_bits();
  frame->code.assign(size_t((bits + 7) / 8), 0);
  hv_encode(&setup.build, &setup.profile, setup.length, setup.shorten, frame->info.data(), frame->code.data());

  frame->soft.resize(bits);
  frame->llr.resize(bits);
  hv::channel_llr(&state, ebn0_db, code_rate(setup), frame->code.data(), int(bits), frame->soft.data());
  for (long n = 0; n < bits; n++) frame->llr[size_t(n)] = hv::quantize_llr(frame->soft[size_t(n)]);
}

std::vector<double> parse_points(const std::string &text) {
  std::vector<double> points;
  if (text.find(':') != std::string::npos) {
    double first = 0, last = 0, step = 0;
    if (std::sscanf(text.c_str(), "%lf:%lf:%lf", &first, &last, &step) != 3 || step <= 0) fail("bad --ebn0 " + text);
    for (int n = 0; first + n * step <= last + 1e-9; n++) points.push_back(first + n * step);
  } else {
    std::stringstream fields(text);
    std::string item;
    while (std::getline(fields, item, ',')) points.push_back(std::strtod(item.c_str(), nullptr));
  }
  if (points.empty()) fail("bad --ebn0 " + text);
  return points;
}

struct Tally {
  long frames = 0;
  long errors = 0;
  long bit_errors = 0;
  long uncorrectable = 0;
};

int command_fer(const Options &options) {
  Setup setup = make_setup(options);
  if (setup.user_bits == 0) fail("the frame carries no information");
  std::vector<double> points = parse_points(options.text("ebn0"));
  long frames = options.number("frames", 100);
  uint64_t seed = std::strtoull(options.text("seed", "1").c_str(), nullptr, 0);
  int threads = int(std::max(1L, options.number("threads", 1)));

  std::printf("# profile %s K %d M %d offset %d N %d S %d B %d rate %.4f frames %ld seed %llu\n",
              setup.profile_name.c_str(), setup.profile.k, setup.profile.modulus, setup.profile.offset,
              setup.length, setup.shorten, setup.user_bits, code_rate(setup), frames,
              static_cast<unsigned long long>(seed));
  std::printf("%-8s %8s %8s %10s %12s %10s %14s\n", "ebn0_db", "frames", "errors", "fer", "bit_errors", "ber",
              "uncorrectable");

  for (double ebn0 : points) {
    std::vector<Tally> tallies(threads);
    std::vector<std::thread> workers;
    for (int w = 0; w < threads; w++) {
      workers.emplace_back([&, w]() {
        Frame frame;
        std::vector<uint8_t> decoded(size_t((setup.user_bits + 7) / 8) + 1);
        for (long f = w; f < frames; f += threads) {
          make_frame(setup, seed, ebn0, f, &frame);
          hv_frame_status status;
          hv_decode(&setup.build, &setup.profile, setup.length, setup.shorten, frame.llr.data(), decoded.data(),
                    &status);
          long wrong = 0;
          for (long b = 0; b < setup.user_bits; b++)
            wrong += ((decoded[size_t(b >> 3)] ^ frame.info[size_t(b >> 3)]) >> (b & 7)) & 1;
          Tally &tally = tallies[size_t(w)];
          tally.frames++;
          tally.errors += wrong != 0;
          tally.bit_errors += wrong;
          tally.uncorrectable += status.uncorrectable;
        }
      });
    }
    for (auto &worker : workers) worker.join();

    Tally total;
    for (const Tally &tally : tallies) {
      total.frames += tally.frames;
      total.errors += tally.errors;
      total.bit_errors += tally.bit_errors;
      total.uncorrectable += tally.uncorrectable;
    }
    std::printf("%-8.3f %8ld %8ld %10.3e %12ld %10.3e %14ld\n", ebn0, total.frames, total.errors,
                double(total.errors) / double(total.frames), total.bit_errors,
                double(total.bit_errors) / (double(total.frames) * setup.user_bits), total.uncorrectable);
    std::fflush(stdout);
  }
  return 0;
}

// The frames of fer decoded with GATE clear and set
struct GatingTally {
  long frames = 0;
  long errors_clear = 0;
  long errors_set = 0;
  long stages = 0;
  long settled = 0;
  long skipped = 0;
  long differ = 0;
  // Frames by the stage that settled them, the last entry for none
  std::vector<long> settled_in;

  explicit GatingTally(int stages = 0) : settled_in(size_t(stages) + 1, 0) {}

  void add(const GatingTally &other) {
    frames += other.frames;
    errors_clear += other.errors_clear;
    errors_set += other.errors_set;
    stages += other.stages;
    settled += other.settled;
    skipped += other.skipped;
    differ += other.differ;
    for (size_t n = 0; n < settled_in.size(); n++) settled_in[n] += other.settled_in[n];
  }
};

int command_gating(const Options &options) {
  Setup setup = make_setup(options);
  if (setup.user_bits == 0) fail("the frame carries no information");
  std::vector<double> points = parse_points(options.text("ebn0"));
  long frames = options.number("frames", 100);
  uint64_t seed = std::strtoull(options.text("seed", "1").c_str(), nullptr, 0);
  int threads = int(std::max(1L, options.number("threads", 1)));
  hv_profile clear = setup.profile;
  hv_profile set = setup.profile;
  clear.gate = 0;
  set.gate = 1;

  std::printf("# profile %s K %d M %d offset %d N %d S %d B %d rate %.4f frames %ld seed %llu stages %d\n",
              setup.profile_name.c_str(), setup.profile.k, setup.profile.modulus, setup.profile.offset,
              setup.length, setup.shorten, setup.user_bits, code_rate(setup), frames,
              static_cast<unsigned long long>(seed), setup.build.stages);
  std::printf("%-8s %8s %10s %10s %10s %10s %11s %10s %9s %9s %7s\n", "ebn0_db", "frames", "errors_off", "fer_off",
              "errors_on", "fer_on", "mean_stages", "skipped", "settled", "gated", "differ");

  for (double ebn0 : points) {
    const int last = setup.build.stages;
    std::vector<GatingTally> tallies(size_t(threads), GatingTally{last});
    std::vector<std::thread> workers;
    for (int w = 0; w < threads; w++) {
      workers.emplace_back([&, w]() {
        Frame frame;
        size_t bytes = size_t((setup.user_bits + 7) / 8) + 1;
        std::vector<uint8_t> decoded_clear(bytes), decoded_set(bytes);
        GatingTally &tally = tallies[size_t(w)];
        for (long f = w; f < frames; f += threads) {
          make_frame(setup, seed, ebn0, f, &frame);
          hv_frame_status status_clear, status_set;
          hv_decode(&setup.build, &clear, setup.length, setup.shorten, frame.llr.data(), decoded_clear.data(),
                    &status_clear);
          hv_decode(&setup.build, &set, setup.length, setup.shorten, frame.llr.data(), decoded_set.data(), &status_set);
          bool wrong_clear = false, wrong_set = false, differ = false;
          for (long b = 0; b < setup.user_bits; b++) {
            int sent = (frame.info[size_t(b >> 3)] >> (b & 7)) & 1;
            int bit_clear = (decoded_clear[size_t(b >> 3)] >> (b & 7)) & 1;
            int bit_set = (decoded_set[size_t(b >> 3)] >> (b & 7)) & 1;
            wrong_clear = wrong_clear || bit_clear != sent;
            wrong_set = wrong_set || bit_set != sent;
            differ = differ || bit_clear != bit_set;
          }
          tally.frames++;
          tally.errors_clear += wrong_clear;
          tally.errors_set += wrong_set;
          tally.stages += status_set.stages;
          tally.settled += status_clear.settled_stage >= 0;
          tally.skipped += status_set.stages < setup.build.stages;
          tally.differ += differ;
          tally.settled_in[size_t(status_clear.settled_stage >= 0 ? status_clear.settled_stage : last)]++;
        }
      });
    }
    for (auto &worker : workers) worker.join();

    // Every frame has N slots, so the skipped share of stage-slots is the skipped share of stages
    GatingTally total{last};
    for (const GatingTally &tally : tallies) total.add(tally);
    double count = double(total.frames);
    double stages = double(setup.build.stages);
    std::printf("%-8.3f %8ld %10ld %10.3e %10ld %10.3e %11.3f %10.4f %9ld %9ld %7ld\n", ebn0, total.frames,
                total.errors_clear, double(total.errors_clear) / count, total.errors_set,
                double(total.errors_set) / count, double(total.stages) / count,
                (stages * count - double(total.stages)) / (stages * count), total.settled, total.skipped,
                total.differ);
    std::printf("# settled in stage 0 to %d, then never:", last - 1);
    for (long count_in : total.settled_in) std::printf(" %ld", count_in);
    std::printf("\n");
    std::fflush(stdout);
  }
  return 0;
}

// Per frame: N * Z code bytes of 0 or 1, then N * Z little-endian float32 channel LLRs
int command_channel(const Options &options) {
  Setup setup = make_setup(options);
  if (setup.user_bits == 0) fail("the frame carries no information");
  std::vector<double> points = parse_points(options.text("ebn0"));
  if (points.size() != 1) fail("channel takes one Eb/N0");
  long frames = options.number("frames", 1);
  long first = options.number("first", 0);
  uint64_t seed = std::strtoull(options.text("seed", "1").c_str(), nullptr, 0);

  std::ofstream out_file;
  std::ostream &out = output_stream(options, out_file, true);
  Frame frame;
  long bits = setup.code_bits();
  std::vector<uint8_t> symbols(bits);
  std::vector<float> soft(bits);
  for (long f = first; f < first + frames; f++) {
    make_frame(setup, seed, points[0], f, &frame);
    for (long n = 0; n < bits; n++) {
      symbols[size_t(n)] = (frame.code[size_t(n >> 3)] >> (n & 7)) & 1;
      soft[size_t(n)] = float(frame.soft[size_t(n)]);
    }
    out.write(reinterpret_cast<const char *>(symbols.data()), std::streamsize(symbols.size()));
    out.write(reinterpret_cast<const char *>(soft.data()), std::streamsize(soft.size() * sizeof(float)));
  }
  out.flush();
  return out ? 0 : 1;
}

}  // namespace

int main(int argc, char **argv) {
  static_assert(sizeof(float) == 4, "float32 output");
  if (argc < 2) {
    std::cerr << kUsage;
    return 2;
  }
  std::string command = argv[1];
  Options options = parse_options(argc, argv, 2);

  if (command == "encode") return command_encode(options);
  if (command == "decode") return command_decode(options);
  if (command == "fer") return command_fer(options);
  if (command == "channel") return command_channel(options);
  if (command == "gating") return command_gating(options);
  if (command == "selftest") return hv::selftest::run(options.text("cases", "dv/tests/cases")) ? 0 : 1;
  std::cerr << kUsage;
  return 2;
}
