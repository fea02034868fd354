#pragma once

#include <string>
#include <vector>

#include "memory.h"
#include "random.h"
#include "stimulus.h"

namespace kb {

// one line per check, each starting with PASS or FAIL
std::vector<std::string> codebook_checks(Random& random, Memory& memory, Stimulus& stimulus);

// codebook layers for the onnxruntime check, dumped under folder; false when a dump fails
bool dump_codebook_layers(Random& random, Memory& memory, Stimulus& stimulus, const std::string& folder,
                          unsigned* count);

}  // namespace kb
