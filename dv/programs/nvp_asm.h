// Instruction words of Nyssa-VPU built from fields
#pragma once

#include <cstdint>

#include "nvp_model.h"

namespace nvp {

enum UnitCode : uint32_t { kUnitCtrl = 0, kUnitMac = 1, kUnitFma = 2, kUnitRot = 3, kUnitPerm = 4,
                           kUnitLsu = 5 };

enum CtrlCode : uint32_t { kNop = 0, kLoop = 1, kSetvl = 2, kSetmode = 3, kSeta = 4, kSetab = 5,
                           kGeta = 6, kRet = 7, kSync = 8, kAdda = 9 };

enum MacCode : uint32_t {
  kVmul = 0, kVmac = 1, kVmsu = 2, kVmacs = 3, kVmacr = 4, kVmsur = 5, kVrdacc = 6,
  kVadd = 8, kVsub = 9, kVshl = 10, kVshr = 11, kVseq = 12, kVslt = 13, kVsle = 14,
  kVmin = 15, kVmax = 16, kVabs = 17, kVand = 18, kVor = 19, kVxor = 20
};

enum LsuCode : uint32_t { kVld = 0, kVst = 1 };

enum SrcCode : uint32_t { kSrcVector = 0, kSrcScalar = 1, kSrcElement = 2 };

enum AmodeCode : uint32_t { kUnitStride = 0, kStrided = 1, kIndexed = 2 };

enum RoundCode : int { kModeRounding = -1, kFloor = 0, kHalfUp = 1, kHalfEven = 2,
                       kTowardZero = 3 };

struct Fields {
  uint32_t unit = 0;
  uint32_t func = 0;
  uint32_t vd = 0;
  uint32_t vs1 = 0;
  uint32_t vs2 = 0;
  uint32_t vs3 = 0;
  uint32_t ar = 0;
  uint32_t acc = 0;
  uint32_t src = 0;
  bool rnd_en = false;
  uint32_t rnd = 0;
  bool sat_en = false;
  bool sat = false;
  bool postmod = false;
  bool wb = false;
  int32_t shift = 0;  // -32 to 31
  bool q15 = false;
  uint32_t amode = 0;
  bool circ = false;
  uint32_t log2n = 0;
  uint32_t imm = 0;
};

inline uint64_t encode(const Fields& f) {
  auto put = [](uint64_t value, int lo, int width) {
    return (value & ((uint64_t{1} << width) - 1)) << lo;
  };
  return put(f.unit, 61, 3) | put(f.func, 56, 5) | put(f.vd, 51, 5) | put(f.vs1, 46, 5) |
         put(f.vs2, 41, 5) | put(f.vs3, 36, 5) | put(f.ar, 33, 3) | put(f.acc, 30, 3) |
         put(f.src, 28, 2) | put(f.rnd_en, 27, 1) | put(f.rnd, 25, 2) | put(f.sat_en, 24, 1) |
         put(f.sat, 23, 1) | put(f.postmod, 22, 1) | put(f.wb, 21, 1) |
         put(static_cast<uint32_t>(f.shift), 15, 6) |
         put(f.q15, 14, 1) | put(f.amode, 12, 2) | put(f.circ, 11, 1) | put(f.log2n, 7, 4) |
         put(f.imm, 0, 7);
}

inline Command command(const Fields& f, uint32_t scalar0 = 0, uint32_t scalar1 = 0) {
  return Command{encode(f), scalar0, scalar1};
}

// MODE register value with VL left at 0 (SETMODE ignores it)
inline uint32_t mode_bits(uint32_t rnd, bool sat, uint32_t frm = 0, bool ftz = false,
                          bool trap_ovf = false, bool trap_inv = false) {
  return (rnd & 3) << 7 | uint32_t{sat} << 9 | (frm & 3) << 10 | uint32_t{ftz} << 12 |
         uint32_t{trap_ovf} << 13 | uint32_t{trap_inv} << 14;
}

// Control
inline Fields ctrl_fields(uint32_t func, uint32_t ar = 0) {
  Fields f;
  f.unit = kUnitCtrl;
  f.func = func;
  f.ar = ar;
  return f;
}

inline Command nop() { return command(ctrl_fields(kNop)); }

inline Command loop(uint32_t count, uint32_t body) {
  Fields f = ctrl_fields(kLoop);
  f.imm = body;
  return command(f, count);
}

inline Command setvl(uint32_t vl) { return command(ctrl_fields(kSetvl), vl); }

inline Command setmode(uint32_t mode) { return command(ctrl_fields(kSetmode), mode); }

inline Command seta(uint32_t ar, uint32_t addr, bool postmod = false, int32_t step = 0,
                    bool circ = false) {
  Fields f = ctrl_fields(kSeta, ar);
  f.postmod = postmod;
  f.circ = circ;
  return command(f, addr, static_cast<uint32_t>(step));
}

inline Command setab(uint32_t ar, uint32_t base, uint32_t length) {
  return command(ctrl_fields(kSetab, ar), base, length);
}

inline Command adda(uint32_t ar, int32_t step, bool circ = false) {
  Fields f = ctrl_fields(kAdda, ar);
  f.circ = circ;
  return command(f, 0, static_cast<uint32_t>(step));
}

inline Command geta(uint32_t ar, bool postmod = false, int32_t step = 0, bool circ = false) {
  Fields f = ctrl_fields(kGeta, ar);
  f.postmod = postmod;
  f.circ = circ;
  return command(f, 0, static_cast<uint32_t>(step));
}

inline Command ret(uint32_t value) { return command(ctrl_fields(kRet), value); }

inline Command sync() { return command(ctrl_fields(kSync)); }

// Fixed point. rnd and sat of -1 take the mode register. step is the S1 added to the address
// register after the element operand is read (SRC 2 with postmod).
struct MacOptions {
  int rnd = kModeRounding;
  int sat = -1;
  bool wb = false;
  int32_t shift = 0;  // a readout needs 0 <= 31 + shift (Q31) or 15 + shift (Q15)
  bool q15 = false;
  uint32_t ar = 0;
  bool postmod = false;
  bool circ = false;
  int32_t step = 0;
};

inline Command mac(uint32_t func, uint32_t vd, uint32_t vs1, uint32_t vs2, uint32_t vs3,
                   uint32_t acc, uint32_t src, uint32_t scalar0 = 0,
                   const MacOptions& options = {}) {
  Fields f;
  f.unit = kUnitMac;
  f.func = func;
  f.vd = vd;
  f.vs1 = vs1;
  f.vs2 = vs2;
  f.vs3 = vs3;
  f.acc = acc;
  f.src = src;
  f.ar = options.ar;
  f.rnd_en = options.rnd >= 0;
  f.rnd = options.rnd >= 0 ? static_cast<uint32_t>(options.rnd) : 0;
  f.sat_en = options.sat >= 0;
  f.sat = options.sat > 0;
  f.wb = options.wb;
  f.shift = options.shift;
  f.q15 = options.q15;
  f.postmod = options.postmod;
  f.circ = options.circ;
  return command(f, scalar0, static_cast<uint32_t>(options.step));
}

inline Command vmul(uint32_t vd, uint32_t vs1, uint32_t vs2, uint32_t src,
                    uint32_t scalar0 = 0, const MacOptions& options = {}) {
  return mac(kVmul, vd, vs1, vs2, 0, 0, src, scalar0, options);
}

inline Command vmac(uint32_t vd, uint32_t vs1, uint32_t vs2, uint32_t acc, uint32_t src,
                    uint32_t scalar0 = 0, const MacOptions& options = {}) {
  return mac(kVmac, vd, vs1, vs2, 0, acc, src, scalar0, options);
}

inline Command vmsu(uint32_t vd, uint32_t vs1, uint32_t vs2, uint32_t acc, uint32_t src,
                    uint32_t scalar0 = 0, const MacOptions& options = {}) {
  return mac(kVmsu, vd, vs1, vs2, 0, acc, src, scalar0, options);
}

inline Command vmacs(uint32_t vd, uint32_t vs1, uint32_t vs2, uint32_t acc, uint32_t src,
                     uint32_t scalar0 = 0, const MacOptions& options = {}) {
  return mac(kVmacs, vd, vs1, vs2, 0, acc, src, scalar0, options);
}

inline Command vmacr(uint32_t vd, uint32_t vs1, uint32_t vs2, uint32_t vs3, uint32_t acc,
                     uint32_t src, uint32_t scalar0 = 0, const MacOptions& options = {}) {
  return mac(kVmacr, vd, vs1, vs2, vs3, acc, src, scalar0, options);
}

inline Command vmsur(uint32_t vd, uint32_t vs1, uint32_t vs2, uint32_t vs3, uint32_t acc,
                     uint32_t src, uint32_t scalar0 = 0, const MacOptions& options = {}) {
  return mac(kVmsur, vd, vs1, vs2, vs3, acc, src, scalar0, options);
}

inline Command vrdacc(uint32_t vd, uint32_t acc, const MacOptions& options = {}) {
  return mac(kVrdacc, vd, 0, 0, 0, acc, kSrcVector, 0, options);
}

// VADD to VXOR except VABS
inline Command valu(uint32_t func, uint32_t vd, uint32_t vs1, uint32_t vs2, uint32_t src,
                    uint32_t scalar0 = 0, const MacOptions& options = {}) {
  return mac(func, vd, vs1, vs2, 0, 0, src, scalar0, options);
}

inline Command vabs(uint32_t vd, uint32_t vs1, const MacOptions& options = {}) {
  return mac(kVabs, vd, vs1, 0, 0, 0, kSrcVector, 0, options);
}

// Loads and stores. stride is S0 of the strided form, step is the post-modify S1.
inline Command memory(uint32_t func, uint32_t reg, uint32_t ar, uint32_t amode, bool circ,
                      bool postmod, int32_t step, int32_t stride, uint32_t index_reg) {
  Fields f;
  f.unit = kUnitLsu;
  f.func = func;
  if (func == kVld) {
    f.vd = reg;
  } else {
    f.vs1 = reg;
  }
  f.vs2 = index_reg;
  f.ar = ar;
  f.amode = amode;
  f.circ = circ;
  f.postmod = postmod;
  return command(f, static_cast<uint32_t>(stride), static_cast<uint32_t>(step));
}

inline Command vld(uint32_t vd, uint32_t ar, uint32_t amode = kUnitStride, bool circ = false,
                   bool postmod = false, int32_t step = 0, int32_t stride = 0,
                   uint32_t index_reg = 0) {
  return memory(kVld, vd, ar, amode, circ, postmod, step, stride, index_reg);
}

inline Command vst(uint32_t vs1, uint32_t ar, uint32_t amode = kUnitStride, bool circ = false,
                   bool postmod = false, int32_t step = 0, int32_t stride = 0,
                   uint32_t index_reg = 0) {
  return memory(kVst, vs1, ar, amode, circ, postmod, step, stride, index_reg);
}

}  // namespace nvp
