// Types shared by the TCM and its AXI4 slave
package nvp_tcm_pkg;
  import nvp_pkg::*;

  // Each buffer holds 64 bytes, eight beats of the 64-bit bus
  localparam int unsigned NVP_AXI_BEATS = 8;
  localparam int unsigned NVP_AXI_BEAT_W = $clog2(NVP_AXI_BEATS);
  localparam int unsigned NVP_AXI_STRB_W = NVP_AXI_DATA_W / 8;
  localparam int unsigned NVP_AXI_DWORD_W = NVP_TCM_ADDR_W - 3;

  // Macros per bank, chosen by the top row bits
  localparam int unsigned NVP_TCM_MACROS = NVP_TCM_BANK_WORDS / NVP_TCM_MACRO_WORDS;
  localparam int unsigned NVP_TCM_MACRO_W = $clog2(NVP_TCM_MACRO_WORDS);
  localparam int unsigned NVP_TCM_SELECT_W = NVP_TCM_ROW_W - NVP_TCM_MACRO_W;

  typedef logic [NVP_AXI_BEAT_W:0] nvp_axi_ptr_t;

  localparam logic [1:0] NVP_AXI_FIXED = 2'b00;
  localparam logic [1:0] NVP_AXI_INCR = 2'b01;
  localparam logic [1:0] NVP_AXI_WRAP = 2'b10;

  localparam logic [1:0] NVP_AXI_OKAY = 2'b00;
  localparam logic [1:0] NVP_AXI_SLVERR = 2'b10;

  // Address phase of a burst
  typedef struct packed {
    logic [NVP_AXI_ID_W-1:0]   id;
    logic [NVP_AXI_ADDR_W-1:0] addr;
    logic [7:0]                len;
    logic [2:0]                size;
    logic [1:0]                burst;
  } nvp_axi_addr_t;

  // One beat as the address generator makes it. Words selects the low and
  // high 32-bit halves of the 64-bit word that carry active byte lanes.
  typedef struct packed {
    logic [NVP_AXI_DWORD_W-1:0] dword;
    logic [NVP_AXI_STRB_W-1:0]  lanes;
    logic [1:0]                 words;
    logic                       error;
    logic                       last;
  } nvp_axi_beat_t;

  // Banks that a beat needs in the AXI slot: the pair that holds its
  // 64-bit word, or one of the pair for a narrow beat
  function automatic logic [NVP_TCM_BANKS-1:0] nvp_axi_banks(logic [NVP_TCM_BANK_W-2:0] pair,
                                                             logic [1:0] words);
    logic [NVP_TCM_BANKS-1:0] banks;
    banks = '0;
    banks[{pair, 1'b0}] = words[0];
    banks[{pair, 1'b1}] = words[1];
    return banks;
  endfunction

endpackage
