// Group checks of the load-store unit
//
// Every active lane of a group is checked for alignment, TCM range, the
// protection regions, the circular bound and the watchpoints in one stage.
// The result goes out on clear_o once per group. A group with a fault moves on
// with only its lanes below the failing one, which land once the trap is
// taken, and we drop the later groups of that instruction without a report.
`include "nvp_assert.svh"

module nvp_lsu_check
  import nvp_pkg::*;
  import nvp_lsu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                                in_valid_i,
    input  nvp_lsu_info_t                       in_info_i,
    input  logic          [NVP_LANES-1:0][31:0] in_addr_i,
    input  logic          [NVP_LANES-1:0][31:0] in_store_data_i,
    input  logic                                in_bound_fault_i,
    output logic                                in_ready_o,

    input  nvp_prot_t   [NVP_PROT_REGIONS-1:0] prot_i,
    input  nvp_watch_t  [ NVP_WATCHPOINTS-1:0] watch_i,
    output nvp_clear_t                         clear_o,
    input  nvp_squash_t                        squash_i,

    output logic                                              out_valid_o,
    output nvp_lsu_info_t                                     out_info_o,
    output logic          [NVP_LANES-1:0][NVP_TCM_BANK_W-1:0] out_bank_o,
    output logic          [NVP_LANES-1:0][ NVP_TCM_ROW_W-1:0] out_row_o,
    output logic          [NVP_LANES-1:0][              31:0] out_store_data_o,
    output nvp_lsu_word_t                                     out_low_o,
    output nvp_lsu_word_t                                     out_high_o,
    input  logic                                              out_ready_i
);

  localparam int unsigned LevelW = NVP_LANE_W;

  // Per-lane checks
  logic [NVP_LANES-1:0] misaligned;
  logic [NVP_LANES-1:0] outside;
  logic [NVP_LANES-1:0] refused;
  logic [NVP_LANES-1:0] watched;
  logic [NVP_LANES-1:0] prot_fail;
  logic [NVP_LANES-1:0] watch_hit;
  nvp_fault_e [NVP_LANES-1:0] lane_detail;

  always_comb begin
    for (int lane = 0; lane < NVP_LANES; lane++) begin
      misaligned[lane] = in_addr_i[lane][1:0] != 2'b00;
      outside[lane] = in_addr_i[lane][31:NVP_TCM_ADDR_W] != '0;
      refused[lane] = 1'b0;
      for (int r = 0; r < NVP_PROT_REGIONS; r++) begin
        if (prot_i[r].enable && (in_addr_i[lane] >= prot_i[r].base) &&
            (in_addr_i[lane] < prot_i[r].limit) &&
            (in_info_i.store ? prot_i[r].deny_store : prot_i[r].deny_load)) begin
          refused[lane] = 1'b1;
        end
      end
      watched[lane] = 1'b0;
      for (int w = 0; w < NVP_WATCHPOINTS; w++) begin
        if (watch_i[w].enable && (((in_addr_i[lane] ^ watch_i[w].addr) & watch_i[w].mask) == '0) &&
            (in_info_i.store ? watch_i[w].on_store : watch_i[w].on_load)) begin
          watched[lane] = 1'b1;
        end
      end

      prot_fail[lane] = in_info_i.mask[lane] &&
          (misaligned[lane] || outside[lane] || refused[lane] || in_bound_fault_i);
      watch_hit[lane] = in_info_i.mask[lane] && watched[lane] && !in_info_i.nowatch[lane];

      if (misaligned[lane]) begin
        lane_detail[lane] = NVP_FAULT_ALIGN;
      end else if (outside[lane]) begin
        lane_detail[lane] = NVP_FAULT_RANGE;
      end else if (refused[lane]) begin
        lane_detail[lane] = NVP_FAULT_REGION;
      end else begin
        lane_detail[lane] = NVP_FAULT_CIRCULAR;
      end
    end
  end

  // First failing lane
  logic fault;
  nvp_cause_e cause;
  nvp_fault_e detail;
  logic [NVP_LANE_W-1:0] fail_lane;

  always_comb begin
    fault = 1'b0;
    cause = NVP_CAUSE_NONE;
    detail = NVP_FAULT_NONE;
    fail_lane = '0;
    for (int lane = NVP_LANES - 1; lane >= 0; lane--) begin
      if (prot_fail[lane]) begin
        fault = 1'b1;
        cause = NVP_CAUSE_PROT;
        detail = lane_detail[lane];
        fail_lane = NVP_LANE_W'(lane);
      end else if (watch_hit[lane]) begin
        fault = 1'b1;
        cause = NVP_CAUSE_WATCH;
        detail = NVP_FAULT_NONE;
        fail_lane = NVP_LANE_W'(lane);
      end
    end
  end

  // Word range of the active lanes, as a tree of minimum and maximum
  nvp_lsu_word_t [LevelW:0][NVP_LANES-1:0] low_tree;
  nvp_lsu_word_t [LevelW:0][NVP_LANES-1:0] high_tree;

  always_comb begin
    low_tree  = '0;
    high_tree = '0;
    for (int lane = 0; lane < NVP_LANES; lane++) begin
      low_tree[0][lane]  = in_info_i.mask[lane] ? in_addr_i[lane][NVP_TCM_ADDR_W-1:2] : '1;
      high_tree[0][lane] = in_info_i.mask[lane] ? in_addr_i[lane][NVP_TCM_ADDR_W-1:2] : '0;
    end
    for (int level = 1; level <= LevelW; level++) begin
      for (int node = 0; node < (NVP_LANES >> level); node++) begin
        low_tree[level][node] = (low_tree[level-1][2*node] < low_tree[level-1][2*node+1]) ?
            low_tree[level-1][2*node] : low_tree[level-1][2*node+1];
        high_tree[level][node] = (high_tree[level-1][2*node] > high_tree[level-1][2*node+1]) ?
            high_tree[level-1][2*node] : high_tree[level-1][2*node+1];
      end
    end
  end

  // Drop the rest of a faulting instruction
  logic in_fire;
  logic dropping;
  logic drop_q;
  nvp_tag_t drop_tag_q;

  logic [NVP_LANES-1:0] below_fail;
  logic [NVP_LANES-1:0] out_keep;

  assign below_fail = in_info_i.mask & ~({NVP_LANES{1'b1}} << fail_lane);
  assign out_keep = nvp_squash_mask(squash_i, out_info_o.tag, out_info_o.group, out_info_o.mask);
  assign in_ready_o = (!out_valid_o || out_ready_i) && !squash_i.valid;
  assign in_fire = in_valid_i && in_ready_o;
  assign dropping = drop_q && (in_info_i.tag == drop_tag_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_q <= 1'b0;
      drop_tag_q <= '0;
    end else if (in_fire && !dropping) begin
      drop_q <= fault;
      drop_tag_q <= in_info_i.tag;
    end
  end

  // Report
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_o <= '0;
    end else begin
      clear_o.valid <= in_fire && !dropping;
      clear_o.tag <= in_info_i.tag;
      clear_o.group <= in_info_i.group;
      clear_o.fault <= fault;
      clear_o.cause <= cause;
      clear_o.detail <= detail;
      clear_o.lane <= fail_lane;
    end
  end

  // Checked group
  logic out_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (squash_i.valid) begin
      out_valid_q <= out_valid_q && (out_keep != '0);
    end else if (in_ready_o) begin
      out_valid_q <= in_fire && !dropping && (!fault || below_fail != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (squash_i.valid) begin
      out_info_o.mask <= out_keep;
    end
    if (in_fire) begin
      out_info_o <= in_info_i;
      if (fault) begin
        out_info_o.mask <= below_fail;
      end
      out_store_data_o <= in_store_data_i;
      out_low_o <= low_tree[LevelW][0];
      out_high_o <= high_tree[LevelW][0];
      for (int lane = 0; lane < NVP_LANES; lane++) begin
        out_bank_o[lane] <= in_addr_i[lane][NVP_TCM_BANK_W+1:2];
        out_row_o[lane]  <= in_addr_i[lane][NVP_TCM_ADDR_W-1:NVP_TCM_BANK_W+2];
      end
    end
  end

  assign out_valid_o = out_valid_q;

  // The checks sample rst_ni through disable iff, beside the asynchronous
  // resets of the flops, which is intended.
  /* verilator lint_off SYNCASYNCNET */
  `NVP_ASSERT(OutputHeld, out_valid_o && !out_ready_i && !squash_i.valid |=> out_valid_o && $stable
                          (out_info_o))
  `NVP_ASSERT(FaultHasCause, clear_o.valid && clear_o.fault |-> clear_o.cause != NVP_CAUSE_NONE)
  `NVP_ASSERT_KNOWN(ClearKnown, clear_o.valid)
  `NVP_ASSERT_KNOWN(ValidKnown, out_valid_o)
  `NVP_COVER(ProtectionFault, clear_o.valid && clear_o.cause == NVP_CAUSE_PROT)
  `NVP_COVER(WatchpointHit, clear_o.valid && clear_o.cause == NVP_CAUSE_WATCH)
  `NVP_COVER(DroppedGroup, in_fire && dropping)
  /* verilator lint_on SYNCASYNCNET */

endmodule
