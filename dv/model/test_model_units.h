// Self-tests of the permute and rotator parts of the model, each returning its failure count
#pragma once

#include <string>

namespace nvp {

int test_permute();

}  // namespace nvp
