// Instruction words of the rotator and the permute unit
#pragma once

#include <cstdint>

#include "nvp_asm.h"

namespace nvp {

enum RotCode : uint32_t {
  kVrotk = 0, kVrota = 1, kVmagph = 2, kVln = 3, kVexp = 4, kVcrot = 5, kVcvec = 6,
  kVhrot = 7, kVhvec = 8, kVlrot = 9, kVlvec = 10
};

enum PermCode : uint32_t {
  kVslup = 0, kVsldn = 1, kVredsum = 2, kVredmax = 3, kVredmin = 4, kVzip = 5, kVunzip = 6,
  kVbfly = 7, kVmv = 8, kVsplat = 9, kVmvs = 10, kVins = 11
};

// Third input from VS3 (SRC 0) or from S0 (SRC 1)
inline Command rot(uint32_t func, uint32_t vd, uint32_t x, uint32_t y, uint32_t third,
                   uint32_t src = kSrcVector, uint32_t scalar0 = 0, uint32_t log2n = 0) {
  Fields f;
  f.unit = kUnitRot;
  f.func = func;
  f.vd = vd;
  f.vs1 = x;
  f.vs2 = y;
  f.vs3 = third;
  f.src = src;
  f.log2n = log2n;
  return command(f, scalar0);
}

inline Command vrotk(uint32_t vd, uint32_t x, uint32_t y, uint32_t index_reg, uint32_t log2n) {
  return rot(kVrotk, vd, x, y, index_reg, kSrcVector, 0, log2n);
}

inline Command vrotk_scalar(uint32_t vd, uint32_t x, uint32_t y, uint32_t index,
                            uint32_t log2n) {
  return rot(kVrotk, vd, x, y, 0, kSrcScalar, index, log2n);
}

// Amount from IMM, or from S0 with SRC 1
struct PermOptions {
  uint32_t src = kSrcVector;
  uint32_t scalar0 = 0;
  bool q15 = false;
  int sat = -1;
};

inline Command perm(uint32_t func, uint32_t vd, uint32_t vs1, uint32_t vs2, uint32_t imm,
                    const PermOptions& options = {}) {
  Fields f;
  f.unit = kUnitPerm;
  f.func = func;
  f.vd = vd;
  f.vs1 = vs1;
  f.vs2 = vs2;
  f.imm = imm;
  f.src = options.src;
  f.q15 = options.q15;
  f.sat_en = options.sat >= 0;
  f.sat = options.sat > 0;
  return command(f, options.scalar0);
}

inline Command vbfly(uint32_t vd, uint32_t vs1, uint32_t vs2, uint32_t level) {
  return perm(kVbfly, vd, vs1, vs2, level);
}

inline Command vmvs(uint32_t vs1, uint32_t elem) { return perm(kVmvs, 0, vs1, 0, elem); }

inline Command vsplat(uint32_t vd, uint32_t value) {
  PermOptions options;
  options.scalar0 = value;
  return perm(kVsplat, vd, 0, 0, 0, options);
}

inline Command vins(uint32_t vd, uint32_t vs1, uint32_t elem, uint32_t value) {
  PermOptions options;
  options.scalar0 = value;
  return perm(kVins, vd, vs1, 0, elem, options);
}

}  // namespace nvp
