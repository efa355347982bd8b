// Text driver of the code functions for the Python checks

#include <cstdio>
#include <iostream>
#include <sstream>
#include <string>

#include "cyb_code.h"

using namespace cyb;

namespace {

bool parse_bits(const std::string& text, uint8_t* bits, size_t length) {
  if (text.size() != length) return false;
  for (size_t i = 0; i < length; i++) {
    if (text[i] != '0' && text[i] != '1') return false;
    bits[i] = uint8_t(text[i] - '0');
  }
  return true;
}

}  // namespace

// One command per input line and one answer per output line:
//   enc <396 bits>                -> <432 bits>
//   syn <432 bits>                -> s1 s3 s5 s7
//   hard <chain_start> <432 bits> -> uncorrectable count pos0 .. pos3
//   bch <chain_start> s1 s3 s5 s7 -> ok count pos0 .. pos3 loc0 .. loc3
//   loc <p>                       -> X_p
int main() {
  std::ios::sync_with_stdio(false);
  std::string line;
  while (std::getline(std::cin, line)) {
    std::istringstream words(line);
    std::string command;
    words >> command;
    std::ostringstream answer;

    if (command == "enc") {
      std::string text;
      words >> text;
      uint8_t cw[kCwLen] = {};
      if (!parse_bits(text, cw, kMsgLen)) {
        std::cout << "error\n";
        continue;
      }
      encode_row(cw);
      for (int p = 0; p < kCwLen; p++) answer << char('0' + cw[p]);
    } else if (command == "syn") {
      std::string text;
      words >> text;
      uint8_t cw[kCwLen];
      if (!parse_bits(text, cw, kCwLen)) {
        std::cout << "error\n";
        continue;
      }
      Synd s = syndrome(cw);
      answer << s.s1 << ' ' << s.s3 << ' ' << s.s5 << ' ' << s.s7;
    } else if (command == "hard") {
      int chain_start = 0;
      std::string text;
      words >> chain_start >> text;
      uint8_t cw[kCwLen];
      if (!parse_bits(text, cw, kCwLen)) {
        std::cout << "error\n";
        continue;
      }
      HardOut h = hard_decode(cw, chain_start != 0);
      answer << int(h.uncorrectable) << ' ' << h.count;
      for (int i = 0; i < kBchT; i++) answer << ' ' << h.pos[i];
    } else if (command == "bch") {
      int chain_start = 0;
      unsigned s1 = 0, s3 = 0, s5 = 0, s7 = 0;
      words >> chain_start >> s1 >> s3 >> s5 >> s7;
      BchResult r = bch_decode(Synd{gf(s1), gf(s3), gf(s5), gf(s7)}, chain_start != 0);
      answer << int(r.ok) << ' ' << r.count;
      for (int i = 0; i < kBchT; i++) answer << ' ' << r.pos[i];
      for (int i = 0; i < kBchT; i++) answer << ' ' << r.loc[i];
    } else if (command == "loc") {
      int p = 0;
      words >> p;
      answer << pos_locator(p);
    } else if (command.empty()) {
      continue;
    } else {
      answer << "error";
    }
    std::cout << answer.str() << '\n';
  }
  return 0;
}
