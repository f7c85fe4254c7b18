// Types and index rules shared by the permute unit and its parts
package nvp_perm_pkg;
  import nvp_pkg::*;

  // Output groups of one instruction, VD groups first, then VD+1
  localparam int unsigned NVP_PERM_OUTPUTS = 2 * NVP_GROUPS;
  localparam int unsigned NVP_PERM_OUTPUT_W = $clog2(NVP_PERM_OUTPUTS);

  // Source element, VS1 below VS2
  localparam int unsigned NVP_PERM_INDEX_W = NVP_ELEM_W + 1;

  // Staging buffer slots of one group each
  localparam int unsigned NVP_PERM_SLOTS = NVP_GROUPS;
  localparam int unsigned NVP_PERM_SLOT_W = $clog2(NVP_PERM_SLOTS);

  // Reduction value of one lane: a Q31 element or the high Q15 half in the
  // wide field, the low Q15 half in the narrow one. 64 elements need six bits
  // of growth, and one more keeps the sign.
  localparam int unsigned NVP_PERM_WIDE_W = 40;
  localparam int unsigned NVP_PERM_NARROW_W = 24;

  typedef struct packed {
    logic signed [NVP_PERM_WIDE_W-1:0]   wide;
    logic signed [NVP_PERM_NARROW_W-1:0] narrow;
  } nvp_perm_value_t;

  typedef enum logic [1:0] {
    NVP_PERM_RED_SUM = 2'd0,
    NVP_PERM_RED_MAX = 2'd1,
    NVP_PERM_RED_MIN = 2'd2
  } nvp_perm_red_e;

  // The instruction that the unit is working on
  typedef struct packed {
    nvp_tag_t tag;
    nvp_perm_e func;
    logic [NVP_VREG_W-1:0] vd;
    logic q15;
    logic sat;
    logic [NVP_VL_W-1:0] vl;
    logic [NVP_GROUP_W:0] groups;
    logic [NVP_LANES-1:0] last_mask;
    logic [NVP_VL_W-1:0] amount;
    logic [NVP_VL_W-1:0] wrap;
    logic [2:0] distance;
    logic [NVP_ELEM_W-1:0] elem;
    logic [31:0] scalar;
  } nvp_perm_ins_t;

  // Where one output element comes from
  typedef struct packed {
    logic zero;
    logic scalar;
    logic reduce;
    logic read;
    logic [NVP_PERM_INDEX_W-1:0] index;
  } nvp_perm_source_t;

  function automatic logic nvp_perm_reduction(nvp_perm_e func);
    return func inside {NVP_PERM_VREDSUM, NVP_PERM_VREDMAX, NVP_PERM_VREDMIN};
  endfunction

  // Functions that keep input elements in the staging buffer
  function automatic logic nvp_perm_buffered(nvp_perm_e func);
    return func inside {NVP_PERM_VSLUP, NVP_PERM_VSLDN, NVP_PERM_VZIP, NVP_PERM_VUNZIP,
                        NVP_PERM_VBFLY, NVP_PERM_VMV, NVP_PERM_VINS};
  endfunction

  // Functions that keep VS1 and VS2 of a group in two slots. The others keep
  // at most one of the two per element and share one slot.
  function automatic logic nvp_perm_paired(nvp_perm_e func);
    return func inside {NVP_PERM_VZIP, NVP_PERM_VUNZIP, NVP_PERM_VBFLY};
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  // The index rules read only the fields of the instruction they need. The
  // need rule takes the lane width of the unit as a constant, since a group
  // holds that many elements.

  // Highest input group that output group group of VD (second clear) or VD+1
  // (second set) needs. It is never below the output group itself, so an
  // output is written only after its destination group has issued.
  function automatic logic [NVP_GROUP_W-1:0] nvp_perm_need(nvp_perm_ins_t ins, logic second,
                                                           logic [NVP_GROUP_W-1:0] group,
                                                           int unsigned lane_w);
    logic [7:0] vl;
    logic [7:0] amount;
    logic [7:0] low;
    logic [7:0] high;
    logic [7:0] last;
    logic [7:0] reach;
    logic [7:0] fill;
    logic [7:0] stride;
    logic [NVP_GROUP_W-1:0] top;
    logic [NVP_GROUP_W-1:0] need;

    vl = 8'(ins.vl);
    amount = 8'(ins.amount);
    low = 8'(group) << lane_w;
    high = low + ((8'd1 << lane_w) - 8'd1);
    last = vl - 8'd1;
    if (high > last) high = last;
    top = NVP_GROUP_W'(ins.groups - 1'b1);
    stride = 8'd1 << ins.distance;
    need = group;

    unique case (ins.func)
      NVP_PERM_VSLUP: begin
        if (low < amount) begin
          fill = (high < amount) ? high : amount - 8'd1;
          need = NVP_GROUP_W'((vl - amount + fill) >> lane_w);
        end
      end
      NVP_PERM_VSLDN: begin
        reach = high + amount;
        if (reach > last) reach = last;
        need = NVP_GROUP_W'(reach >> lane_w);
      end
      NVP_PERM_VZIP: begin
        reach = high + (second ? vl : 8'd0);
        need  = NVP_GROUP_W'(reach >> (lane_w + 1));
      end
      NVP_PERM_VUNZIP: begin
        reach = {high[6:0], second};
        if (reach < vl) begin
          need = NVP_GROUP_W'(reach >> lane_w);
        end else if ({low[6:0], second} < vl) begin
          need = top;
        end else begin
          need = NVP_GROUP_W'((reach - vl) >> lane_w);
        end
      end
      NVP_PERM_VBFLY: begin
        if (second && ins.distance >= 3'(lane_w) && (low & stride) == '0) begin
          reach = low + stride;
          need  = (reach > last) ? top : NVP_GROUP_W'(reach >> lane_w);
        end
      end
      NVP_PERM_VREDSUM, NVP_PERM_VREDMAX, NVP_PERM_VREDMIN: need = top;
      default: ;
    endcase

    if (need < group) need = group;
    return need;
  endfunction

  // Whether element j of VS1 (second clear) or VS2 (second set) is read by
  // some output. Every such element is read exactly once, which frees its
  // buffer entry.
  function automatic logic nvp_perm_used(nvp_perm_ins_t ins, logic second,
                                         logic [NVP_ELEM_W-1:0] j);
    logic [7:0] vl;
    logic [7:0] amount;
    logic [7:0] stride;
    logic inside_vl;
    logic used;

    vl = 8'(ins.vl);
    amount = 8'(ins.amount);
    stride = 8'd1 << ins.distance;
    inside_vl = 8'(j) < vl;
    used = 1'b0;

    unique case (ins.func)
      NVP_PERM_VSLUP: used = second ? (8'(j) + amount >= vl) : (8'(j) + amount < vl);
      NVP_PERM_VSLDN: used = second ? (8'(j) < amount) : (8'(j) >= amount);
      NVP_PERM_VZIP, NVP_PERM_VUNZIP: used = 1'b1;
      NVP_PERM_VBFLY: used = !second || (8'(j) & stride) != '0 || 8'(j) + stride < vl;
      NVP_PERM_VMV, NVP_PERM_VINS: used = !second;
      default: ;
    endcase

    return used && inside_vl;
  endfunction

  // Source of element i of VD (second clear) or VD+1 (second set). The unit
  // applies this rule to all outputs at once with i a constant, so the slides
  // and VUNZIP compare and add i to record fields side by side instead of in
  // series, and the slides take VL less the amount from the record (wrap).
  function automatic nvp_perm_source_t nvp_perm_source(nvp_perm_ins_t ins, logic second,
                                                       logic [NVP_ELEM_W-1:0] i);
    nvp_perm_source_t source;
    logic [7:0] vl;
    logic [7:0] amount;
    logic [7:0] wrap;
    logic [7:0] at;
    logic [7:0] stride;
    logic partner;

    vl = 8'(ins.vl);
    amount = 8'(ins.amount);
    wrap = 8'(ins.wrap);
    stride = 8'd1 << ins.distance;
    partner = (8'(i) & stride) != '0;
    source = '0;
    at = 8'(i);

    unique case (ins.func)
      NVP_PERM_VSLUP: begin
        if (8'(i) >= amount) begin
          at = 8'(i) - amount;
        end else begin
          at = 8'(i) + 8'd64 + wrap;
        end
      end
      NVP_PERM_VSLDN: begin
        if (8'(i) >= wrap) begin
          at = 8'(i) + 8'd64 - wrap;
        end else begin
          at = 8'(i) + amount;
        end
      end
      NVP_PERM_VZIP: begin
        at = 8'(i) + (second ? vl : 8'd0);
        at = {1'b0, at[0], at[6:1]};
      end
      NVP_PERM_VUNZIP: begin
        at = {1'b0, i, second};
        if (at >= vl) at = at + 8'd64 - vl;
      end
      NVP_PERM_VBFLY: begin
        if (!second) begin
          at = partner ? 8'(i) - stride + 8'd64 : 8'(i);
        end else if (partner) begin
          at = 8'(i) + 8'd64;
        end else begin
          at = 8'(i) + stride;
          source.zero = at >= vl;
        end
      end
      NVP_PERM_VSPLAT: source.scalar = 1'b1;
      NVP_PERM_VINS: source.scalar = i == ins.elem;
      NVP_PERM_VREDSUM, NVP_PERM_VREDMAX, NVP_PERM_VREDMIN: source.reduce = 1'b1;
      default: ;
    endcase

    source.read  = nvp_perm_buffered(ins.func) && !source.zero;
    source.index = NVP_PERM_INDEX_W'(at);
    return source;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
