// Control words that nvp_mac hands to its lanes
package nvp_mac_pkg;
  import nvp_pkg::*;

  // readout shift n, 0 to 62
  localparam int unsigned NVP_MAC_SHIFT_W = 6;

  typedef enum logic [1:0] {
    NVP_MAC_BASE_ZERO,
    NVP_MAC_BASE_ENTRY,
    NVP_MAC_BASE_C
  } nvp_mac_base_e;

  // M1: what a lane keeps of its operands
  typedef struct packed {
    nvp_mac_e func;
    logic     q15;
    logic     multiply;
    logic     shift_left;
    logic     shift_right;
  } nvp_mac_m1_t;

  // AC: accumulator update and the readout shift
  typedef struct packed {
    logic [NVP_ACC_IDX_W-1:0]   entry;
    nvp_mac_base_e              base;
    logic                       subtract;
    logic                       absolute;
    logic                       q15;
    logic                       shift_right;
    logic [NVP_MAC_SHIFT_W-1:0] shift;
  } nvp_mac_ac_t;

  // RS: rounding and saturation
  typedef struct packed {
    logic     q15;
    nvp_rnd_e rnd;
    logic     sat;
  } nvp_mac_rs_t;

endpackage
