#include "ram_upset.h"

#include <cstdio>
#include <map>
#include <string>
#include <utility>

#include "svdpi.h"

// exported by every instance of the RAM simulation model
extern "C" int kb_fakeram_depth();
extern "C" int kb_fakeram_width();
extern "C" int kb_fakeram_read_bit(unsigned int word, unsigned int position);
extern "C" int kb_fakeram_flip_bit(unsigned int word, unsigned int position);

// Exported by the RAM wrapper's checker, which keeps its own image of every written word. It is
// weak because a netlist build binds no checker.
extern "C" int kb_ram_sp_chk_flip_bit(unsigned int word, unsigned int position)
    __attribute__((weak));

namespace kb {

namespace {

constexpr unsigned kCodeBits = 72;
constexpr unsigned kDataBits = 64;

// one scratchpad's banks and the RAM-wrapper macro that each array maps to
struct SpadShape {
  const char* instance;
  unsigned banks;
  unsigned words;
  unsigned codewords;
  const char* data_macro;
  const char* check_macro;
};

constexpr SpadShape kAct{"u_act_spad", 8, 1024, 2, "g_ram_256x128", "g_ram_512x8"};
constexpr SpadShape kWgt{"u_wgt_spad", 2, 512, 4, "g_ram7_256x256", "g_ram7_256x32"};

const SpadShape& shape_of(Spad spad) { return spad == Spad::Act ? kAct : kWgt; }

// The simulators name a scope after the model instance and the top module; both forms seen
// are tried once, and the one that holds the first activation macro is kept.
std::string& scope_prefix() {
  static std::string prefix;
  return prefix;
}

std::string array_path(const SpadShape& shape, unsigned bank, bool check) {
  return std::string(shape.instance) + ".g_bank[" + std::to_string(bank) + "]." +
         (check ? "u_check_ram" : "u_ram");
}

std::string macro_path(const SpadShape& shape, unsigned bank, bool check, unsigned row,
                       unsigned column) {
  return array_path(shape, bank, check) + ".g_macros.g_row[" + std::to_string(row) + "].g_column[" +
         std::to_string(column) + "].u_macro." + (check ? shape.check_macro : shape.data_macro) +
         ".u_macro.u_model";
}

svScope find_scope(const std::string& path) {
  std::string& prefix = scope_prefix();
  if (prefix.empty()) {
    const std::string probe = macro_path(kAct, 0, false, 0, 0);
    for (const char* candidate : {"kb_top.kb_top.", "TOP.kb_top.", "kb_top."}) {
      if (svGetScopeFromName((candidate + probe).c_str()) != nullptr) {
        prefix = candidate;
        break;
      }
    }
    if (prefix.empty()) return nullptr;
  }
  return svGetScopeFromName((prefix + path).c_str());
}

// a bit of one array of a bank, as the macro, its word and its bit
struct Location {
  svScope scope = nullptr;
  unsigned word = 0;
  unsigned bit = 0;
};

// A peek reads every bit of a word, so each macro's scope is looked up by name once per model.
std::map<uint32_t, svScope>& scope_cache() {
  static std::map<uint32_t, svScope> scopes;
  return scopes;
}

std::map<svScope, std::pair<unsigned, unsigned>>& shape_cache() {
  static std::map<svScope, std::pair<unsigned, unsigned>> shapes;
  return shapes;
}

svScope macro_scope(Spad spad, unsigned bank, bool check, unsigned row, unsigned column) {
  std::map<uint32_t, svScope>& scopes = scope_cache();
  const uint32_t key = (((spad == Spad::Wgt ? 1u : 0u) << 4 | bank) << 1 | (check ? 1u : 0u)) << 16 | row << 8 | column;
  const auto found = scopes.find(key);
  if (found != scopes.end()) return found->second;
  const svScope scope = find_scope(macro_path(shape_of(spad), bank, check, row, column));
  if (scope != nullptr) scopes[key] = scope;
  return scope;
}

bool locate(Spad spad, unsigned bank, unsigned word, bool check, unsigned array_bit,
            Location& location) {
  const SpadShape& shape = shape_of(spad);
  svScope first = macro_scope(spad, bank, check, 0, 0);
  if (first == nullptr) {
    std::fprintf(stderr, "ram_upset: no RAM model at %s\n",
                 macro_path(shape, bank, check, 0, 0).c_str());
    return false;
  }
  // every macro of one array has the same shape
  std::map<svScope, std::pair<unsigned, unsigned>>& shapes = shape_cache();
  auto known = shapes.find(first);
  if (known == shapes.end()) {
    svScope previous = svSetScope(first);
    const unsigned macro_depth = static_cast<unsigned>(kb_fakeram_depth());
    const unsigned macro_width = static_cast<unsigned>(kb_fakeram_width());
    svSetScope(previous);
    known = shapes.emplace(first, std::make_pair(macro_depth, macro_width)).first;
  }
  const unsigned depth = known->second.first;
  const unsigned width = known->second.second;

  const unsigned row = word / depth;
  const unsigned column = array_bit / width;
  location.scope = macro_scope(spad, bank, check, row, column);
  location.word = word % depth;
  location.bit = array_bit % width;
  if (location.scope == nullptr) {
    std::fprintf(stderr, "ram_upset: no RAM model at %s\n",
                 macro_path(shape, bank, check, row, column).c_str());
    return false;
  }
  return true;
}

// stored bit of a word as its array (data or check) and the bit in that array's word
bool locate_stored(Spad spad, unsigned bank, unsigned word, unsigned bit, Location& location) {
  const SpadShape& shape = shape_of(spad);
  if (bank >= shape.banks || word >= shape.words || bit >= shape.codewords * kCodeBits)
    return false;
  const unsigned codeword = bit / kCodeBits;
  const unsigned position = bit % kCodeBits;
  if (position < kDataBits)
    return locate(spad, bank, word, false, codeword * kDataBits + position, location);
  return locate(spad, bank, word, true, codeword * 8 + position - kDataBits, location);
}

int read_bit(const Location& location) {
  svScope previous = svSetScope(location.scope);
  const int value = kb_fakeram_read_bit(location.word, location.bit);
  svSetScope(previous);
  return value;
}

}  // namespace

bool spad_upset(Spad spad, unsigned bank, unsigned word, unsigned bit) {
  Location location;
  if (!locate_stored(spad, bank, word, bit, location)) return false;
  svScope previous = svSetScope(location.scope);
  const int flipped = kb_fakeram_flip_bit(location.word, location.bit);
  svSetScope(previous);
  if (flipped != 1) return false;

  // the wrapper checker's image of the array follows the upset
  const SpadShape& shape = shape_of(spad);
  const unsigned position = bit % kCodeBits;
  const bool check = position >= kDataBits;
  const unsigned array_bit = check ? (bit / kCodeBits) * 8 + position - kDataBits
                                   : (bit / kCodeBits) * kDataBits + position;
  svScope checker = find_scope(array_path(shape, bank, check) + ".u_kb_ram_sp_chk");
  if (checker != nullptr && kb_ram_sp_chk_flip_bit != nullptr) {
    previous = svSetScope(checker);
    kb_ram_sp_chk_flip_bit(word, array_bit);
    svSetScope(previous);
  }
  return true;
}

bool spad_peek(Spad spad, unsigned bank, unsigned word, uint8_t* data, uint8_t* check) {
  const SpadShape& shape = shape_of(spad);
  if (bank >= shape.banks || word >= shape.words) return false;
  for (unsigned codeword = 0; codeword < shape.codewords; ++codeword) {
    check[codeword] = 0;
    for (unsigned byte = 0; byte < kDataBits / 8; ++byte) data[codeword * 8 + byte] = 0;
    for (unsigned position = 0; position < kCodeBits; ++position) {
      Location location;
      if (!locate_stored(spad, bank, word, codeword * kCodeBits + position, location)) return false;
      if (read_bit(location) != 1) continue;
      if (position < kDataBits)
        data[codeword * 8 + position / 8] |= static_cast<uint8_t>(1u << (position % 8));
      else
        check[codeword] |= static_cast<uint8_t>(1u << (position - kDataBits));
    }
  }
  return true;
}

void spad_forget_models() {
  scope_cache().clear();
  shape_cache().clear();
}

}  // namespace kb
