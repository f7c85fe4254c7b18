// Rotator and permute items of the random program generator
#pragma once

#include <cstdint>
#include <random>
#include <vector>

#include "nvp_model.h"
#include "programs.h"

namespace nvp {

class VectorItems {
 public:
  // Destinations stay below first_reserved, which the generator keeps for index vectors
  VectorItems(std::mt19937& random, uint32_t first_reserved)
      : random_(random), first_reserved_(first_reserved) {}

  // One rotator or permute instruction, behind a SETVL where the instruction needs a VL
  void item(std::vector<Command>& out);

 private:
  uint32_t below(uint32_t n) { return static_cast<uint32_t>(random_() % n); }
  bool chance(uint32_t percent) { return below(100) < percent; }
  uint32_t source(const std::vector<Command>& out);
  uint32_t destination(bool pair) { return below(first_reserved_ - (pair ? 1 : 0)); }
  void rotator_item(std::vector<Command>& out);
  void permute_item(std::vector<Command>& out);

  std::mt19937& random_;
  uint32_t first_reserved_;
};

// The main-path random program with rotator and permute instructions mixed in
Program random_vector_program(uint32_t seed, int items, RandomMode mode = RandomMode::kMainPath);

}  // namespace nvp
