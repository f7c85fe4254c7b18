// Types shared by the binary32 unit and its parts
package nvp_fma_pkg;
  import nvp_pkg::*;

  localparam int unsigned NVP_FMA_SIG_W = 24;
  localparam int unsigned NVP_FMA_EXP_W = 11;
  localparam int unsigned NVP_FMA_PROD_W = 2 * NVP_FMA_SIG_W;
  localparam int unsigned NVP_FMA_PART_W = NVP_FMA_SIG_W;
  // Sum field: the addend at its top, the product below it with one spare bit
  // under the product for the sticky of an addend shifted past it.
  localparam int unsigned NVP_FMA_FIELD_W = 3 * NVP_FMA_SIG_W + 3;
  localparam int unsigned NVP_FMA_SHIFT_W = 7;
  localparam int unsigned NVP_FMA_LZC_W = 7;
  localparam int unsigned NVP_FMA_BEXP_W = 10;

  localparam logic [31:0] NVP_FMA_QNAN = 32'h7FC0_0000;
  localparam logic [31:0] NVP_FMA_ONE = 32'h3F80_0000;
  localparam logic [31:0] NVP_FMA_Q31_MAX = 32'h7FFF_FFFF;
  localparam logic [31:0] NVP_FMA_Q31_MIN = 32'h8000_0000;

  typedef logic signed [NVP_FMA_EXP_W-1:0] nvp_fma_exp_t;

  // Bit 0 is invalid, as in the FLAGS register
  typedef struct packed {
    logic inexact;
    logic underflow;
    logic overflow;
    logic invalid;
  } nvp_fma_flags_t;

  typedef enum logic [1:0] {
    NVP_FMA_PATH_FUSED  = 2'd0,
    NVP_FMA_PATH_INT    = 2'd1,
    NVP_FMA_PATH_BYPASS = 2'd2
  } nvp_fma_path_e;

  // Result of a special case or of a function that needs no arithmetic
  typedef struct packed {
    logic [31:0]    value;
    nvp_fma_flags_t flags;
  } nvp_fma_bypass_t;

  // What travels beside the significands from UN to NM
  typedef struct packed {
    nvp_fma_path_e   path;
    logic            sign_product;
    logic            sign_addend;
    logic            subtract;
    logic            zero_sign;
    nvp_fma_exp_t    limit;
    nvp_fma_bypass_t bypass;
  } nvp_fma_carry_t;

  // UN stage output of one lane
  typedef struct packed {
    nvp_fma_carry_t             carry;
    logic                       convert;
    logic [NVP_FMA_SIG_W-1:0]   sig_x;
    logic [NVP_FMA_SIG_W-1:0]   sig_y;
    logic [NVP_FMA_SIG_W-1:0]   sig_z;
    logic [NVP_FMA_SHIFT_W-1:0] shift;
  } nvp_fma_unpacked_t;

  // NM stage output of one lane
  typedef struct packed {
    nvp_fma_path_e             path;
    logic                      sign;
    logic                      zero;
    logic [NVP_FMA_SIG_W-1:0]  sig;
    logic                      guard;
    logic                      round;
    logic                      sticky;
    logic [NVP_FMA_BEXP_W-1:0] exp_less_one;
    logic                      denormal;
    logic                      one_short;
    nvp_fma_bypass_t           bypass;
  } nvp_fma_normal_t;

endpackage
