`include "gct_assert.svh"

module gct_monitor
  import gct_pkg::*;
#(
    // verilator lint_off VARHIDDEN
    // sizes are parameters so that the unit can be built at reduced sizes
    parameter int unsigned NumLinks = gct_pkg::NumLinks,
    parameter int unsigned NumRegions = gct_pkg::NumRegions,
    parameter int unsigned NumTypes = NumSeedTypes,
    localparam int unsigned NumMems = NumRegions * MemsPerRegion,
    localparam int unsigned OutPageW = $clog2(OutPages),
    localparam int unsigned OutAddrW = $clog2(OutPages * OutWords)
    // verilator lint_on VARHIDDEN
) (
    input  logic     clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertion macros sample the reset through disable iff
    input  logic     rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  win_t     win_unpack_i,
    input  win_t     win_route_i,
    input  win_t     win_format_i,
    input  reg_req_t reg_req_i,
    output reg_rsp_t reg_rsp_o,
    output logic     irq_o,
    output logic     spy_irq_o,

    // link copies for spy capture
    input stub_word_t [gct_pkg::NumLinks-1:0]           link_stub_i,
    input logic       [gct_pkg::NumLinks-1:0]           link_stub_valid_i,
    input logic       [gct_pkg::NumLinks-1:0][CrcW-1:0] link_frame_i,
    input logic       [gct_pkg::NumLinks-1:0]           link_frame_valid_i,
    input logic       [gct_pkg::NumLinks-1:0]           link_frame_kind_i,
    input logic       [gct_pkg::NumLinks-1:0]           link_enable_i,

    // spy registers
    input  spy_cause_t                 spy_select_i,
    input  logic       [     TagW-1:0] spy_tag_i,
    input  logic       [SpyEveryW-1:0] spy_every_i,
    input  logic                       spy_restart_i,
    output logic                       spy_busy_o,
    output logic       [     EvtW-1:0] spy_event_o,

    // output buffer writes of the formatter
    input logic                ob_we_i,
    input logic [OutAddrW-1:0] ob_waddr_i,
    input logic [  TrackW-1:0] ob_wdata_i,
    input logic [OutPageW-1:0] ob_wpage_i,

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
  logic [ReadoutW-1:0] rec           [ReadoutRecordWords];
  logic                rec_written;
  logic                rec_dropped;
  logic                irq_q;
  logic                spy_irq_q;
  logic                spy_valid;
  logic                spy_pop;
  logic [ReadoutW-1:0] spy_data;
  logic                spy_last;
  logic                spy_end;
  logic                spy_done;
  logic                spy_sent;
  logic                spy_busy_drop;
  logic                spy_size_drop;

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
      .rec_dropped_i     (rec_dropped),
      .spy_sent_i        (spy_sent),
      .spy_busy_drop_i   (spy_busy_drop),
      .spy_size_drop_i   (spy_size_drop)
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

  gct_spy u_spy (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .link_stub_i       (link_stub_i),
      .link_stub_valid_i (link_stub_valid_i),
      .link_frame_i      (link_frame_i),
      .link_frame_valid_i(link_frame_valid_i),
      .link_frame_kind_i (link_frame_kind_i),
      .link_enable_i     (link_enable_i),
      .select_i          (spy_select_i),
      .tag_i             (spy_tag_i),
      .every_i           (spy_every_i),
      .restart_i         (spy_restart_i),
      .busy_o            (spy_busy_o),
      .kept_event_o      (spy_event_o),
      .win_unpack_i      (win_unpack_i),
      .win_route_i       (win_route_i),
      .win_format_i      (win_format_i),
      .ob_we_i           (ob_we_i),
      .ob_waddr_i        (ob_waddr_i),
      .ob_wdata_i        (ob_wdata_i),
      .ob_wpage_i        (ob_wpage_i),
      .rec_valid_i       (rec_valid),
      .rec_i             (rec),
      .seg_valid_o       (spy_valid),
      .seg_pop_i         (spy_pop),
      .seg_data_o        (spy_data),
      .seg_last_o        (spy_last),
      .seg_end_o         (spy_end),
      .seg_done_i        (spy_done),
      .sent_o            (spy_sent),
      .busy_drop_o       (spy_busy_drop),
      .size_drop_o       (spy_size_drop)
  );

  gct_readout u_readout (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rec_valid_i(rec_valid),
      .rec_i      (rec),
      .written_o  (rec_written),
      .dropped_o  (rec_dropped),
      .spy_valid_i(spy_valid),
      .spy_pop_o  (spy_pop),
      .spy_data_i (spy_data),
      .spy_last_i (spy_last),
      .spy_end_i  (spy_end),
      .spy_done_o (spy_done),
      .ro_tvalid_o(ro_tvalid_o),
      .ro_tready_i(ro_tready_i),
      .ro_tdata_o (ro_tdata_o),
      .ro_tlast_o (ro_tlast_o)
  );

  // drop interrupts, one cycle after the drop
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_q     <= 1'b0;
      spy_irq_q <= 1'b0;
    end else begin
      irq_q     <= rec_dropped;
      spy_irq_q <= spy_busy_drop || spy_size_drop;
    end
  end

  assign irq_o     = irq_q;
  assign spy_irq_o = spy_irq_q;

  `GCT_ASSERT(irq_is_pulse, irq_o |=> !irq_o)

endmodule
