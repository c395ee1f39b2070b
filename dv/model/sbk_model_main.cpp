// =============================================================================
// sbk_model_main.cpp : command-line driver of the transaction model
// =============================================================================
//
// Reads one command a line from standard input and answers queries on
// standard output. Commands follow the DPI entry points:
//
//   init LOG2_N                 code SET WORD DATA        snap INDEX BYTE
//   snap_file PATH [FIRST]      desc INDEX DATA           run CTX JOB
//   record                      results BIN               noise
//   fft_in INDEX RE IM          fft_run INVERSE SCHED     fft_out
//   comb_setup MODE K ND NP     comb_chip PILOT INDEX BIT
//   comb_operand PLANE EXP RE IM                          comb_eval
//   full_begin K LAGS           full_lag N RE IM          full_frame EXP
//   full_out LAGS
//
// snap_file loads a file of stored sample bytes, {cQ, cI} one a byte, from
// sample FIRST on. A script given as the only argument is read in place of
// standard input. Numbers may be decimal or 0x-prefixed hexadecimal. Lines
// starting with # are skipped.

#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <iostream>
#include <sstream>
#include <string>
#include <vector>

#include "sbk_model.h"

namespace {

long long parse(const std::string& word) { return std::strtoll(word.c_str(), nullptr, 0); }

}  // namespace

int main(int argc, char** argv) {
  sbk::Model model;
  model.init(15);

  std::ifstream script;
  if (argc > 1) {
    script.open(argv[1]);
    if (!script) {
      std::fprintf(stderr, "cannot read %s\n", argv[1]);
      return 2;
    }
  }
  std::istream& input = argc > 1 ? script : std::cin;

  std::string line;
  int line_number = 0;
  while (std::getline(input, line)) {
    ++line_number;
    std::istringstream stream(line);
    std::string command;
    if (!(stream >> command) || command[0] == '#') continue;
    std::vector<std::string> words;
    for (std::string word; stream >> word;) words.push_back(word);
    std::vector<long long> arg;
    for (const std::string& word : words) arg.push_back(parse(word));

    auto need = [&](size_t count) {
      if (arg.size() < count) {
        std::fprintf(stderr, "line %d: %s needs %zu arguments\n", line_number,
                     command.c_str(), count);
        std::exit(2);
      }
    };

    // job
    if (command == "init") {
      need(1);
      model.init(static_cast<int>(arg[0]));
    } else if (command == "code") {
      need(3);
      model.code_word(static_cast<int>(arg[0]), static_cast<int>(arg[1]),
                      static_cast<uint32_t>(arg[2]));
    } else if (command == "snap") {
      need(2);
      model.snapshot_sample(static_cast<int>(arg[0]), static_cast<int>(arg[1]));
    } else if (command == "snap_file") {
      need(1);
      std::ifstream file(words[0], std::ios::binary);
      if (!file) {
        std::fprintf(stderr, "line %d: cannot read %s\n", line_number, words[0].c_str());
        return 2;
      }
      int index = arg.size() > 1 ? static_cast<int>(arg[1]) : 0;
      for (char byte; file.get(byte); ++index) {
        model.snapshot_sample(index, static_cast<unsigned char>(byte));
      }
    } else if (command == "desc") {
      need(2);
      model.desc_word(static_cast<int>(arg[0]), static_cast<uint32_t>(arg[1]));
    } else if (command == "run") {
      need(2);
      model.run_job(static_cast<int>(arg[0]), static_cast<int>(arg[1]));
    } else if (command == "record") {
      for (int i = 0; i < sbk::kRecordWords; ++i) std::printf("record %d 0x%08x\n", i, model.record_word(i));
    } else if (command == "results") {
      need(1);
      const int bin = static_cast<int>(arg[0]);
      std::printf("retried %d %d\n", bin, model.bin_retried(bin));
      for (int i = 0; i < model.result_count(bin); ++i) {
        std::printf("result %d %d 0x%08x 0x%08x\n", bin, model.result_phase(bin, i),
                    model.result_stat(bin, i), model.result_combination(bin, i));
      }
    } else if (command == "noise") {
      std::printf("noise 0x%08x\n", model.noise_mean());

    // FFT unit
    } else if (command == "fft_in") {
      need(3);
      model.fft_in(static_cast<int>(arg[0]), static_cast<int>(arg[1]), static_cast<int>(arg[2]));
    } else if (command == "fft_run") {
      need(2);
      std::printf("overflow %d\n", model.fft_run(static_cast<int>(arg[0]), static_cast<uint32_t>(arg[1])));
    } else if (command == "fft_out") {
      const int n = 1 << model.log2_n();
      for (int k = 0; k < n; ++k) std::printf("out %d %d %d\n", k, model.fft_out_re(k), model.fft_out_im(k));

    // combiner unit
    } else if (command == "comb_setup") {
      need(4);
      model.comb_setup(static_cast<int>(arg[0]), static_cast<int>(arg[1]), static_cast<int>(arg[2]),
                       static_cast<int>(arg[3]));
    } else if (command == "comb_chip") {
      need(3);
      model.comb_chip(static_cast<int>(arg[0]), static_cast<int>(arg[1]), static_cast<int>(arg[2]));
    } else if (command == "comb_operand") {
      need(4);
      model.comb_operand(static_cast<int>(arg[0]), static_cast<int>(arg[1]), static_cast<int>(arg[2]),
                         static_cast<int>(arg[3]));
    } else if (command == "comb_eval") {
      model.comb_eval();
      std::printf("comb 0x%08x 0x%08x %u %u\n", model.comb_stat(), model.comb_combination(),
                  model.comb_hypotheses(), model.comb_accesses());

    // full-code-space sum
    } else if (command == "full_begin") {
      need(2);
      model.full_begin(static_cast<int>(arg[0]), static_cast<int>(arg[1]));
    } else if (command == "full_lag") {
      need(3);
      model.full_lag(static_cast<int>(arg[0]), static_cast<int>(arg[1]), static_cast<int>(arg[2]));
    } else if (command == "full_frame") {
      need(1);
      model.full_frame(static_cast<int>(arg[0]));
    } else if (command == "full_out") {
      need(1);
      std::printf("exponent %d\n", model.full_exponent());
      for (int n = 0; n < static_cast<int>(arg[0]); ++n) {
        std::printf("full %d %llu 0x%08x\n", n,
                    static_cast<unsigned long long>(model.full_mantissa(n)), model.full_stat(n));
      }
    } else {
      std::fprintf(stderr, "line %d: unknown command %s\n", line_number, command.c_str());
      return 2;
    }
  }
  return 0;
}
