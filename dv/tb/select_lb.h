#pragma once

#include "select_region.h"

// The region helpers under the name that the LB tests used before both builds
// shared them
namespace lbsel {
using namespace select_region;
}  // namespace lbsel
