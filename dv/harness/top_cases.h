// Directed top-level cases: case files and the full-length BCH(511,475) check

#ifndef TOP_CASES_H
#define TOP_CASES_H

#include <map>
#include <string>
#include <vector>

namespace top {

// "key value value ..." lines, '#' starts a comment
using CaseFile = std::map<std::string, std::vector<long>>;
CaseFile load_case(const std::string& name);
const std::vector<long>& case_values(const CaseFile& file, const std::string& key, size_t count);

// Decodes the syndrome of a set of codeword positions (0 .. 431) in the
// unshortened code. Returns the error exponents (0 .. 510, 431 - p for a
// position p) of the unique pattern of at most four errors, or an empty list.
std::vector<int> full_length_decode(const std::vector<int>& positions);

}  // namespace top

#endif
