`include "gct_assert.svh"

module gct_monitor
  import gct_pkg::*;
#(
    // verilator lint_off VARHIDDEN
    // sizes are parameters so that the unit can be built at reduced sizes
    parameter int unsigned NumLinks = gct_pkg::NumLinks,
    parameter int unsigned NumRegions = gct_pkg::NumRegions,
    parameter int unsigned NumTypes = NumSeedTypes,
    localparam int unsigned NumMems = NumRegions * MemsPerRegion
    // verilator lint_on VARHIDDEN
) (
    input  logic     clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertion macros sample the reset through disable iff
    input  logic     rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  win_t     win_unpack_i,
    input  reg_req_t reg_req_i,
    output reg_rsp_t reg_rsp_o,
    output logic     irq_o,

    // unit reports
    input logic                        lnk_rpt_valid_i,
    input logic      [       EvtW-1:0] lnk_rpt_event_i,
    input link_err_t                   lnk_err_i         [  NumLinks],
    input logic                        rtr_rpt_valid_i,
    input logic      [       EvtW-1:0] rtr_rpt_event_i,
    input logic      [     TruncW-1:0] rtr_port_trunc_i  [   NumMems],
    input logic      [     TruncW-1:0] rtr_budget_trunc_i[   NumMems],
    input logic      [     TruncW-1:0] rtr_unrouted_i,
    input logic                        seed_rpt_valid_i,
    input logic      [       EvtW-1:0] seed_rpt_event_i,
    input logic      [     TruncW-1:0] seed_pair_trunc_i [NumRegions][NumTypes],
    input logic      [     TruncW-1:0] seed_sbuf_trunc_i [NumRegions][NumTypes],
    input logic                        match_rpt_valid_i,
    input logic      [       EvtW-1:0] match_rpt_event_i,
    input logic      [     SeedIdxW:0] match_trunc_i     [NumRegions][NumTypes],
    input logic      [     GrantW-1:0] match_grants_i    [  NumTypes],
    input logic                        adm_rpt_valid_i,
    input logic      [       EvtW-1:0] adm_rpt_event_i,
    input logic      [AdmitCountW-1:0] adm_guest_i       [NumRegions],
    input logic      [AdmitCountW-1:0] adm_merge_i       [NumRegions],
    input logic      [     SeedIdxW:0] adm_fit_trunc_i   [NumRegions][NumTypes],
    input logic                        dup_rpt_valid_i,
    input logic      [       EvtW-1:0] dup_rpt_event_i,
    input logic      [            6:0] dup_removed_i     [NumRegions],
    input logic                        fmt_rpt_valid_i,
    input logic      [       EvtW-1:0] fmt_rpt_event_i,
    input logic      [            6:0] fmt_region_drop_i [NumRegions],
    input logic      [            6:0] fmt_overflow_i,
    input logic      [            6:0] fmt_count_i,
    input logic                        fmt_page_drop_i,

    // formatter header flags
    input  logic         [EvtW-1:0] sum_event_i,
    output trunc_flags_t            sum_flags_o,

    // readout stream
    output logic                ro_tvalid_o,
    input  logic                ro_tready_i,
    output logic [ReadoutW-1:0] ro_tdata_o,
    output logic                ro_tlast_o
);

  logic                rec_valid;
  logic [ReadoutW-1:0] rec         [ReadoutRecordWords];
  logic                rec_written;
  logic                rec_dropped;
  logic                irq_q;

  gct_monitor_counters #(
      .NumLinks  (NumLinks),
      .NumRegions(NumRegions),
      .NumTypes  (NumTypes)
  ) u_counters (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .reg_req_i         (reg_req_i),
      .reg_rsp_o         (reg_rsp_o),
      .lnk_rpt_valid_i   (lnk_rpt_valid_i),
      .lnk_err_i         (lnk_err_i),
      .rtr_rpt_valid_i   (rtr_rpt_valid_i),
      .rtr_port_trunc_i  (rtr_port_trunc_i),
      .rtr_budget_trunc_i(rtr_budget_trunc_i),
      .rtr_unrouted_i    (rtr_unrouted_i),
      .seed_rpt_valid_i  (seed_rpt_valid_i),
      .seed_pair_trunc_i (seed_pair_trunc_i),
      .seed_sbuf_trunc_i (seed_sbuf_trunc_i),
      .match_rpt_valid_i (match_rpt_valid_i),
      .match_trunc_i     (match_trunc_i),
      .match_grants_i    (match_grants_i),
      .adm_rpt_valid_i   (adm_rpt_valid_i),
      .adm_guest_i       (adm_guest_i),
      .adm_merge_i       (adm_merge_i),
      .adm_fit_trunc_i   (adm_fit_trunc_i),
      .dup_rpt_valid_i   (dup_rpt_valid_i),
      .dup_removed_i     (dup_removed_i),
      .fmt_rpt_valid_i   (fmt_rpt_valid_i),
      .fmt_region_drop_i (fmt_region_drop_i),
      .fmt_overflow_i    (fmt_overflow_i),
      .fmt_page_drop_i   (fmt_page_drop_i),
      .rec_written_i     (rec_written),
      .rec_dropped_i     (rec_dropped)
  );

  gct_monitor_totals #(
      .NumLinks  (NumLinks),
      .NumRegions(NumRegions),
      .NumTypes  (NumTypes)
  ) u_totals (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .win_unpack_i      (win_unpack_i),
      .lnk_rpt_valid_i   (lnk_rpt_valid_i),
      .lnk_rpt_event_i   (lnk_rpt_event_i),
      .lnk_err_i         (lnk_err_i),
      .rtr_rpt_valid_i   (rtr_rpt_valid_i),
      .rtr_rpt_event_i   (rtr_rpt_event_i),
      .rtr_port_trunc_i  (rtr_port_trunc_i),
      .rtr_budget_trunc_i(rtr_budget_trunc_i),
      .rtr_unrouted_i    (rtr_unrouted_i),
      .seed_rpt_valid_i  (seed_rpt_valid_i),
      .seed_rpt_event_i  (seed_rpt_event_i),
      .seed_pair_trunc_i (seed_pair_trunc_i),
      .seed_sbuf_trunc_i (seed_sbuf_trunc_i),
      .match_rpt_valid_i (match_rpt_valid_i),
      .match_rpt_event_i (match_rpt_event_i),
      .match_trunc_i     (match_trunc_i),
      .adm_rpt_valid_i   (adm_rpt_valid_i),
      .adm_rpt_event_i   (adm_rpt_event_i),
      .adm_guest_i       (adm_guest_i),
      .adm_merge_i       (adm_merge_i),
      .adm_fit_trunc_i   (adm_fit_trunc_i),
      .dup_rpt_valid_i   (dup_rpt_valid_i),
      .dup_rpt_event_i   (dup_rpt_event_i),
      .dup_removed_i     (dup_removed_i),
      .fmt_rpt_valid_i   (fmt_rpt_valid_i),
      .fmt_rpt_event_i   (fmt_rpt_event_i),
      .fmt_region_drop_i (fmt_region_drop_i),
      .fmt_overflow_i    (fmt_overflow_i),
      .fmt_count_i       (fmt_count_i),
      .fmt_page_drop_i   (fmt_page_drop_i),
      .sum_event_i       (sum_event_i),
      .sum_flags_o       (sum_flags_o),
      .rec_valid_o       (rec_valid),
      .rec_o             (rec)
  );

  gct_readout u_readout (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rec_valid_i(rec_valid),
      .rec_i      (rec),
      .written_o  (rec_written),
      .dropped_o  (rec_dropped),
      .ro_tvalid_o(ro_tvalid_o),
      .ro_tready_i(ro_tready_i),
      .ro_tdata_o (ro_tdata_o),
      .ro_tlast_o (ro_tlast_o)
  );

  // drop interrupt, one cycle after the drop
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= rec_dropped;
    end
  end

  assign irq_o = irq_q;

  `GCT_ASSERT(irq_is_pulse, irq_o |=> !irq_o)

endmodule
