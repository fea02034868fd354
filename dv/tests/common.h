#pragma once

#include <vector>

#include "session.h"

namespace kb {

// builds each layer, runs them as one ring and checks the result
bool run_layers(Session& session, const std::vector<LayerShape>& shapes, const char* label);

// a random legal standard convolution for the sweeps
LayerShape random_convolution(Random& random, bool allow_int4);

}  // namespace kb
