// Load-store unit
//
// Groups of VLD and VST arrive one per cycle, get one address per lane in
// nvp_lsu_agen and are checked as a whole in nvp_lsu_check. A checked load
// group enters the per-bank queues and collects its words in the return
// buffer, and a checked store group waits in the store buffer until the
// horizon lets it drain into the same queues. One group per cycle enters the
// queues, a store drain first, because it is always the older access.
`include "nvp_assert.svh"

module nvp_lsu
  import nvp_pkg::*;
  import nvp_lsu_pkg::*;
#(
    parameter int unsigned Lanes = NVP_LANES
) (
    input logic clk_i,
    input logic rst_ni,

    // operands
    input  logic                              opnd_valid_i,
    input  nvp_group_t                        opnd_grp_i,
    input  logic       [2:0][Lanes-1:0][31:0] opnd_data_i,
    output logic                              opnd_ready_o,

    // issue credit: groups in the collector, and room for one more
    input  logic [1:0] opnd_held_i,
    output logic       issue_space_o,

    // checks and horizon
    output nvp_clear_t                          clear_o,
    input  nvp_horizon_t                        horizon_i,
    input  nvp_squash_t                         squash_i,
    input  nvp_prot_t    [NVP_PROT_REGIONS-1:0] prot_i,
    input  nvp_watch_t   [ NVP_WATCHPOINTS-1:0] watch_i,

    // register file write
    output nvp_wrreq_t                   wrreq_o,
    output logic       [Lanes-1:0][31:0] wr_data_o,
    input  logic                         wr_gnt_i,

    output nvp_done_t load_done_o,
    output nvp_done_t store_done_o,

    // TCM core port, one request per bank
    output logic [NVP_TCM_BANKS-1:0]                    tcm_req_o,
    output logic [NVP_TCM_BANKS-1:0]                    tcm_we_o,
    output logic [NVP_TCM_BANKS-1:0][NVP_TCM_ROW_W-1:0] tcm_row_o,
    output logic [NVP_TCM_BANKS-1:0][             31:0] tcm_wdata_o,
    input  logic [NVP_TCM_BANKS-1:0]                    tcm_gnt_i,
    input  logic [NVP_TCM_BANKS-1:0]                    tcm_rvalid_i,
    input  logic [NVP_TCM_BANKS-1:0][             31:0] tcm_rdata_i,

    output logic quiet_o,
    output logic busy_o
);

  // Fewer lanes are built for layout only. The bank queues, return slots and
  // store buffer keep their depths, and only their lane ports shrink.
  if (Lanes < 2 || Lanes > NVP_LANES || (Lanes & (Lanes - 1)) != 0) begin : g_bad_lanes
    $error("nvp_lsu: Lanes must be a power of two from 2 to NVP_LANES");
  end

  // The third operand is never read by loads or stores
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^opnd_data_i[2];
  /* verilator lint_on UNUSEDSIGNAL */

  // Address generation
  logic                                      gen_valid;
  nvp_lsu_info_t                             gen_info;
  logic          [          Lanes-1:0][31:0] gen_addr;
  logic          [          Lanes-1:0][31:0] gen_store_data;
  logic                                      gen_bound_fault;
  logic                                      gen_ready;
  logic                                      gen_empty;
  logic          [                1:0]       gen_held;
  logic          [NVP_LSU_CHECKED_W:0]       chk_count;

  nvp_lsu_agen #(
      .Lanes(Lanes)
  ) u_agen (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .in_valid_i       (opnd_valid_i),
      .in_grp_i         (opnd_grp_i),
      .in_store_data_i  (opnd_data_i[0]),
      .in_index_i       (opnd_data_i[1]),
      .in_ready_o       (opnd_ready_o),
      .out_valid_o      (gen_valid),
      .out_info_o       (gen_info),
      .out_addr_o       (gen_addr),
      .out_store_data_o (gen_store_data),
      .out_bound_fault_o(gen_bound_fault),
      .out_ready_i      (gen_ready),
      .squash_i         (squash_i),
      .empty_o          (gen_empty),
      .held_o           (gen_held)
  );

  // Group checks
  logic                                          chk_valid;
  nvp_lsu_info_t                                 chk_info;
  logic          [Lanes-1:0][NVP_TCM_BANK_W-1:0] chk_bank;
  logic          [Lanes-1:0][ NVP_TCM_ROW_W-1:0] chk_row;
  logic          [Lanes-1:0][              31:0] chk_store_data;
  nvp_lsu_word_t                                 chk_low;
  nvp_lsu_word_t                                 chk_high;
  logic                                          chk_leave;

  nvp_lsu_check #(
      .Lanes(Lanes)
  ) u_check (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .in_valid_i      (gen_valid),
      .in_info_i       (gen_info),
      .in_addr_i       (gen_addr),
      .in_store_data_i (gen_store_data),
      .in_bound_fault_i(gen_bound_fault),
      .in_ready_o      (gen_ready),
      .prot_i          (prot_i),
      .watch_i         (watch_i),
      .clear_o         (clear_o),
      .squash_i        (squash_i),
      .out_valid_o     (chk_valid),
      .out_info_o      (chk_info),
      .out_bank_o      (chk_bank),
      .out_row_o       (chk_row),
      .out_store_data_o(chk_store_data),
      .out_low_o       (chk_low),
      .out_high_o      (chk_high),
      .out_ready_i     (chk_leave),
      .count_o         (chk_count)
  );

  // Queue entry of a checked group
  logic                                                    load_go;
  logic                                                    store_go;
  logic                                                    drain_go;
  logic                                                    load_fits;
  logic                                                    drain_fits;
  logic                                                    overlap;
  logic                                                    return_ready;
  logic          [NVP_LSU_SLOT_W-1:0]                      return_slot;
  logic                                                    sbuf_ready;
  logic                                                    head_ready;
  nvp_lsu_info_t                                           head_info;
  logic          [         Lanes-1:0][ NVP_TCM_BANK_W-1:0] head_bank;
  logic          [         Lanes-1:0][  NVP_TCM_ROW_W-1:0] head_row;
  logic          [         Lanes-1:0][               31:0] head_data;
  logic          [ NVP_TCM_BANKS-1:0][NVP_LSU_COUNT_W-1:0] bank_free;
  logic          [ NVP_TCM_BANKS-1:0][NVP_LSU_COUNT_W-1:0] bank_count_next;
  logic          [ NVP_TCM_BANKS-1:0]                      bank_pop;
  logic          [ NVP_TCM_BANKS-1:0][NVP_LSU_COUNT_W-1:0] load_need;
  logic          [ NVP_TCM_BANKS-1:0][NVP_LSU_COUNT_W-1:0] drain_need;
  logic          [ NVP_TCM_BANKS-1:0][NVP_LSU_COUNT_W-1:0] enq_need;
  logic                                                    enq_ready;
  logic                                                    done_space;
  logic                                                    enq_valid;
  logic          [         Lanes-1:0]                      enq_active;
  logic          [         Lanes-1:0][ NVP_TCM_BANK_W-1:0] enq_bank;
  nvp_lsu_req_t  [         Lanes-1:0]                      enq_req;

  // Words per bank, for the room check and the bank queues
  assign load_need = nvp_lsu_need(chk_info.mask, nvp_lsu_banks_t'(chk_bank));
  assign drain_need = nvp_lsu_need(head_info.mask, nvp_lsu_banks_t'(head_bank));
  assign load_fits = nvp_lsu_fits(load_need, bank_free);
  assign drain_fits = nvp_lsu_fits(drain_need, bank_free);

  assign drain_go = head_ready && drain_fits && enq_ready;
  assign load_go = chk_valid && !chk_info.store && return_ready && !overlap && load_fits &&
      enq_ready && !drain_go && !squash_i.valid;
  assign store_go = chk_valid && chk_info.store && sbuf_ready && !squash_i.valid;
  assign chk_leave = load_go || store_go;

  always_comb begin
    enq_valid  = drain_go || load_go;
    enq_active = drain_go ? head_info.mask[Lanes-1:0] : chk_info.mask[Lanes-1:0];
    enq_bank   = drain_go ? head_bank : chk_bank;
    enq_need   = drain_go ? drain_need : (load_go ? load_need : '0);
    for (int lane = 0; lane < Lanes; lane++) begin
      if (drain_go) begin
        enq_req[lane].we = 1'b1;
        enq_req[lane].row = head_row[lane];
        enq_req[lane].payload = head_data[lane];
      end else begin
        enq_req[lane].we = 1'b0;
        enq_req[lane].row = chk_row[lane];
        enq_req[lane].payload = 32'({return_slot, NVP_LANE_W'(lane)});
      end
    end
  end

  // Store buffer
  logic sbuf_empty;

  nvp_lsu_sbuf #(
      .Lanes(Lanes)
  ) u_sbuf (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .fill_valid_i(store_go),
      .fill_info_i (chk_info),
      .fill_bank_i (chk_bank),
      .fill_row_i  (chk_row),
      .fill_data_i (chk_store_data),
      .fill_low_i  (chk_low),
      .fill_high_i (chk_high),
      .fill_ready_o(sbuf_ready),
      .query_low_i (chk_low),
      .query_high_i(chk_high),
      .overlap_o   (overlap),
      .horizon_i   (horizon_i),
      .done_space_i(done_space),
      .head_ready_o(head_ready),
      .head_info_o (head_info),
      .head_bank_o (head_bank),
      .head_row_o  (head_row),
      .head_data_o (head_data),
      .drain_i     (drain_go),
      .squash_i    (squash_i),
      .empty_o     (sbuf_empty)
  );

  // Bank queues
  logic queues_empty;
  nvp_lsu_rtag_t [NVP_TCM_BANKS-1:0] return_tag;
  logic [NVP_LSU_RETURN_DEPTH-1:0][Lanes-1:0] return_live;
  logic [NVP_TCM_BANKS-1:0] load_drop;
  nvp_lsu_rtag_t [NVP_TCM_BANKS-1:0] drop_tag;

  nvp_lsu_bankq #(
      .Lanes(Lanes)
  ) u_bankq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .enq_valid_i (enq_valid),
      .enq_active_i(enq_active),
      .enq_bank_i  (enq_bank),
      .enq_need_i  (enq_need),
      .enq_req_i   (enq_req),
      .enq_ready_o (enq_ready),
      .live_i      (return_live),
      .free_o      (bank_free),
      .count_next_o(bank_count_next),
      .pop_o       (bank_pop),
      .drop_o      (load_drop),
      .head_tag_o  (drop_tag),
      .empty_o     (queues_empty),
      .tcm_req_o   (tcm_req_o),
      .tcm_we_o    (tcm_we_o),
      .tcm_row_o   (tcm_row_o),
      .tcm_wdata_o (tcm_wdata_o),
      .tcm_gnt_i   (tcm_gnt_i),
      .tcm_rvalid_i(tcm_rvalid_i),
      .ret_tag_o   (return_tag)
  );

  // Load return
  logic return_empty;

  nvp_lsu_return #(
      .Lanes(Lanes)
  ) u_return (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .alloc_valid_i(load_go),
      .alloc_info_i (chk_info),
      .alloc_ready_o(return_ready),
      .alloc_slot_o (return_slot),
      .ret_valid_i  (tcm_rvalid_i),
      .ret_tag_i    (return_tag),
      .ret_data_i   (tcm_rdata_i),
      .drop_i       (load_drop),
      .drop_tag_i   (drop_tag),
      .horizon_i    (horizon_i),
      .squash_i     (squash_i),
      .live_o       (return_live),
      .wrreq_o      (wrreq_o),
      .wr_data_o    (wr_data_o),
      .wr_gnt_i     (wr_gnt_i),
      .load_done_o  (load_done_o),
      .empty_o      (return_empty)
  );

  // Store completion
  logic done_empty;

  nvp_lsu_store_done u_store_done (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (drain_go && head_info.last),
      .push_tag_i  (head_info.tag),
      .push_count_i(bank_count_next),
      .space_o     (done_space),
      .grant_i     (bank_pop),
      .store_done_o(store_done_o),
      .empty_o     (done_empty)
  );

  // Issue credit
  // Every group issued to us has a place in the checked-group queue, counting
  // the collector and the address stages, so the check stage never waits
  // for older work to land and an issued group clears within a few cycles.
  localparam int unsigned CreditW = NVP_LSU_CHECKED_W + 2;

  assign issue_space_o = CreditW'(opnd_held_i) + CreditW'(gen_held) + CreditW'(chk_count) <
      CreditW'(NVP_LSU_CHECKED_DEPTH);

  // Status
  assign quiet_o = gen_empty && !chk_valid && sbuf_empty && queues_empty && return_empty &&
      done_empty;
  assign busy_o = !quiet_o;

  // Store buffer fields the drain does not need
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_head;
  assign unused_head = ^{head_info.first, head_info.vd, head_info.store, head_info.group,
                         head_info.nowatch};
  /* verilator lint_on UNUSEDSIGNAL */

  // The checks sample rst_ni through disable iff, beside the asynchronous
  // resets of the flops, which is intended.
  /* verilator lint_off SYNCASYNCNET */
  `NVP_ASSERT(OneEntryPerCycle, !(load_go && drain_go))
  `NVP_ASSERT(LoadBehindStores, load_go |-> !overlap)
  `NVP_ASSERT_KNOWN(StatusKnown, {quiet_o, opnd_ready_o})
  `NVP_COVER(LoadWaitsForStore, chk_valid && !chk_info.store && overlap)
  `NVP_COVER(DrainBeforeLoad, chk_valid && !chk_info.store && drain_go)
  /* verilator lint_on SYNCASYNCNET */

endmodule
