// binary32 instruction words
#pragma once

#include <cstdint>

#include "nvp_asm.h"

namespace nvp {

enum FmaCode : uint32_t {
  kVfadd = 0, kVfsub = 1, kVfmul = 2, kVfma = 3, kVfms = 4, kVfnma = 5, kVfmin = 6, kVfmax = 7,
  kVfeq = 8, kVflt = 9, kVfle = 10, kVfabs = 11, kVfneg = 12, kVfcvtq = 13, kVqcvtf = 14
};

// binary32 rounding for RND with RND_EN: 0 nearest even, 1 toward zero, 2 down, 3 up
enum FloatRounding : int { kModeFrm = -1, kFloatNearest = 0, kFloatTowardZero = 1,
                           kFloatDown = 2, kFloatUp = 3 };

struct FpOptions {
  int rnd = kModeFrm;
  uint32_t ar = 0;
  bool postmod = false;
  bool circ = false;
  int32_t step = 0;
};

inline Command vfp(uint32_t func, uint32_t vd, uint32_t vs1, uint32_t vs2, uint32_t vs3,
                   uint32_t src = kSrcVector, uint32_t scalar0 = 0,
                   const FpOptions& options = {}) {
  Fields f;
  f.unit = kUnitFma;
  f.func = func;
  f.vd = vd;
  f.vs1 = vs1;
  f.vs2 = vs2;
  f.vs3 = vs3;
  f.src = src;
  f.ar = options.ar;
  f.rnd_en = options.rnd >= 0;
  f.rnd = options.rnd >= 0 ? static_cast<uint32_t>(options.rnd) : 0;
  f.postmod = options.postmod;
  f.circ = options.circ;
  return command(f, scalar0, static_cast<uint32_t>(options.step));
}

}  // namespace nvp
