// Directed top-level cases: case files and the full-length BCH(511,475) check

#include "top_cases.h"

#include <cstdlib>
#include <fstream>
#include <sstream>

#include "cyb_code.h"
#include "top_bench.h"

namespace top {

CaseFile load_case(const std::string& name) {
  // run from the repository root unless told otherwise
  const char* folder = std::getenv("TOP_CASES_DIR");
  const std::string path = std::string(folder ? folder : "dv/tests/cases") + "/" + name;
  std::ifstream in(path);
  require(bool(in), "case file " + path + " is missing");
  CaseFile file;
  std::string line;
  while (std::getline(in, line)) {
    const size_t hash = line.find('#');
    if (hash != std::string::npos) line.resize(hash);
    std::istringstream words(line);
    std::string key;
    if (!(words >> key)) continue;
    long value;
    std::vector<long>& values = file[key];
    while (words >> value) values.push_back(value);
  }
  return file;
}

const std::vector<long>& case_values(const CaseFile& file, const std::string& key, size_t count) {
  auto it = file.find(key);
  require(it != file.end(), "case file has no '" + key + "' line");
  require(count == 0 || it->second.size() == count,
          "case file line '" + key + "' needs " + std::to_string(count) + " values");
  return it->second;
}

std::vector<int> full_length_decode(const std::vector<int>& positions) {
  using cyb::gf;
  using cyb::gf_mul;

  // S1 .. S8 from the four odd syndromes
  cyb::Synd odd{0, 0, 0, 0};
  for (int p : positions) odd = odd ^ cyb::pos_synd(p);
  gf s[9] = {};
  s[1] = odd.s1;
  s[3] = odd.s3;
  s[5] = odd.s5;
  s[7] = odd.s7;
  s[2] = gf_mul(s[1], s[1]);
  s[4] = gf_mul(s[2], s[2]);
  s[6] = gf_mul(s[3], s[3]);
  s[8] = gf_mul(s[4], s[4]);
  if ((s[1] | s[3] | s[5] | s[7]) == 0) return {};

  // Berlekamp-Massey over GF(2^9)
  gf locator[10] = {1};
  gf backup[10] = {1};
  int length = 0;
  int gap = 1;
  gf last = 1;
  for (int n = 0; n < 8; n++) {
    gf discrepancy = s[n + 1];
    for (int i = 1; i <= length; i++) discrepancy ^= gf_mul(locator[i], s[n + 1 - i]);
    if (discrepancy == 0) {
      gap++;
      continue;
    }
    const gf factor = gf_mul(discrepancy, cyb::gf_inv(last));
    gf saved[10];
    for (int i = 0; i < 10; i++) saved[i] = locator[i];
    for (int i = 0; i + gap < 10; i++) locator[i + gap] ^= gf_mul(factor, backup[i]);
    if (2 * length <= n) {
      length = n + 1 - length;
      for (int i = 0; i < 10; i++) backup[i] = saved[i];
      last = discrepancy;
      gap = 1;
    } else {
      gap++;
    }
  }
  if (length > 4) return {};

  // roots X^-1 over every exponent of the field
  std::vector<int> roots;
  for (int e = 0; e < 511; e++) {
    const gf inverse = cyb::gf_pow_alpha(511 - e);
    gf value = 0;
    gf power = 1;
    for (int i = 0; i <= length; i++) {
      value ^= gf_mul(locator[i], power);
      power = gf_mul(power, inverse);
    }
    if (value == 0) roots.push_back(e);
  }
  if (int(roots.size()) != length) return {};

  // the roots must give back all four syndromes
  cyb::Synd check{0, 0, 0, 0};
  for (int e : roots) {
    check = check ^ cyb::Synd{cyb::gf_pow_alpha(e), cyb::gf_pow_alpha(3 * e),
                              cyb::gf_pow_alpha(5 * e), cyb::gf_pow_alpha(7 * e)};
  }
  if (!(check == odd)) return {};
  return roots;
}

}  // namespace top
