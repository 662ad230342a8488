`include "gct_assert.svh"

module gct_top
  import gct_pkg::*;
#(
  parameter build_e Build = BUILD_PROMPT
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,

  // stub links
  input  stub_word_t  [NumLinks-1:0]        link_stub_i,
  input  logic        [NumLinks-1:0]        link_stub_valid_i,
  input  logic        [NumLinks-1:0][31:0]  link_frame_i,
  input  logic        [NumLinks-1:0]        link_frame_valid_i,
  input  logic        [NumLinks-1:0]        link_frame_kind_i,

  // track stream
  output logic                              trk_tvalid_o,
  input  logic                              trk_tready_i,
  output logic        [TrackW-1:0]          trk_tdata_o,
  output logic                              trk_tlast_o,

  // readout stream
  output logic                              ro_tvalid_o,
  input  logic                              ro_tready_i,
  output logic        [ReadoutW-1:0]        ro_tdata_o,
  output logic                              ro_tlast_o,

  // apb
  input  logic                              psel_i,
  input  logic                              penable_i,
  input  logic                              pwrite_i,
  input  logic        [ApbAddrW-1:0]        paddr_i,
  input  logic        [ApbDataW-1:0]        pwdata_i,
  input  logic        [ApbDataW/8-1:0]      pstrb_i,
  input  logic        [2:0]                 pprot_i,
  output logic        [ApbDataW-1:0]        prdata_o,
  output logic                              pready_o,
  output logic                              pslverr_o,

  output logic                              irq_o
);

  // build sizes and the records between units
  // A type cannot be chosen by a condition, so each record is a vector of the width of the build's
  // struct, which is an equivalent type at every unit port.
  localparam bit Displaced = Build == BUILD_DISPLACED;
  localparam int unsigned NumTypes = Displaced ? NumSeedTypesDisplaced : NumSeedTypes;
  localparam int unsigned NumPar = Displaced ? NumParDisplaced : gct_kf_pkg::NumPar;
  localparam int unsigned SeedRecW = Displaced ? $bits(seed3_t) : $bits(seed_t);
  localparam int unsigned CandRecW = Displaced ? $bits(cand5_t) : $bits(cand_t);
  localparam int unsigned FitInW = Displaced ? $bits(fit5_wr_t) : $bits(fit_wr_t);
  localparam int unsigned FitOutW = Displaced ? $bits(fitted5_t) : $bits(fitted_t);

  typedef logic [SeedRecW-1:0] seed_rec_t;
  typedef logic [CandRecW-1:0] cand_rec_t;
  typedef logic [FitInW-1:0] fit_in_t;
  typedef logic [FitOutW-1:0] fit_out_t;

  localparam const_bank_t Defaults = gct_const_pkg::default_consts(NumTypes);
  localparam int unsigned OutPageW = $clog2(OutPages);
  localparam int unsigned OutAddrW = $clog2(OutPages * OutWords);

  // reset
  logic rst_n;

  gct_rst_sync u_rst_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .rst_no(rst_n)
  );

  // control and schedule
  win_t          win       [NumSteps];
  const_wr_t     const_wr;
  logic          [NumLinks-1:0] link_enable;
  logic          [LinkW-1:0]    align_threshold;
  vote_t         vote;
  reg_req_t      mon_req;
  reg_rsp_t      mon_rsp;
  logic          mon_irq;

  // link reports
  logic          lnk_rpt_valid;
  logic          [EvtW-1:0] lnk_rpt_event;
  link_err_t     lnk_err   [NumLinks];

  // replay to the router
  logic          [NumLinks-1:0] replay_valid;
  stub_word_t    replay_stub [NumLinks];
  logic          [CycleW-1:0] replay_cycle;

  // router to memories
  mem_wr_t       mem_wr    [NumMems][MemBanks];
  logic          [1:0]     mem_wr_page;
  logic          mem_cnt_valid;
  logic          [CountW-1:0] mem_cnt [NumMems];
  logic          rtr_rpt_valid;
  logic          [EvtW-1:0] rtr_rpt_event;
  logic          [TruncW-1:0] rtr_port_trunc [NumMems];
  logic          [TruncW-1:0] rtr_budget_trunc [NumMems];
  logic          [TruncW-1:0] rtr_unrouted;

  // memory streams
  mem_stream_t   seed_stream  [NumMems];
  mem_stream_t   match_stream [NumMems];

  // seed buffers
  seed_rd_t      sb_rd      [GrantsPerCycle];
  seed_rec_t     sb_rd_data [GrantsPerCycle][SeedsPerPass];
  logic          [SeedIdxW:0] sb_count [SeedPages][NumRegions][NumTypes];
  logic          seed_rpt_valid;
  logic          [EvtW-1:0] seed_rpt_event;
  logic          [TruncW-1:0] pair_trunc [NumRegions][NumTypes];
  logic          [TruncW-1:0] sbuf_trunc [NumRegions][NumTypes];

  // candidates
  cand_rd_t      cb_rd      [NumRegions];
  cand_rec_t     [SeedsPerPass-1:0] cb_rd_data [NumRegions];
  logic          match_rpt_valid;
  logic          [EvtW-1:0] match_rpt_event;
  logic          [SeedIdxW:0] match_trunc [NumRegions][NumTypes];
  logic          [GrantW-1:0] match_grants [NumTypes];

  // admission, fit and duplicate removal
  fit_in_t       fit_wr     [NumLanes];
  fit_rd_t       ft_rd      [2][NumLanes];
  fit_out_t      ft_rd_data [2][NumLanes];
  logic          adm_rpt_valid;
  logic          [EvtW-1:0] adm_rpt_event;
  logic          [AdmitCountW-1:0] adm_guest [NumRegions];
  logic          [AdmitCountW-1:0] adm_merge [NumRegions];
  logic          [SeedIdxW:0] adm_fit_trunc [NumRegions][NumTypes];
  logic          keep_valid;
  logic          [EvtW-1:0] keep_event;
  logic          [ThreadsPerLane-1:0] keep [NumLanes];
  logic          dup_rpt_valid;
  logic          [EvtW-1:0] dup_rpt_event;
  logic          [6:0] dup_removed [NumRegions];

  // formatter
  logic          [EvtW-1:0] sum_event;
  trunc_flags_t  sum_flags;
  logic          fmt_rpt_valid;
  logic          [EvtW-1:0] fmt_rpt_event;
  logic          [6:0] fmt_region_drop [NumRegions];
  logic          [6:0] fmt_overflow;
  logic          [6:0] fmt_count;
  logic          fmt_page_drop;

  // spy capture
  logic          ob_we;
  logic          [OutAddrW-1:0] ob_waddr;
  logic          [TrackW-1:0] ob_wdata;
  logic          [OutPageW-1:0] ob_wpage;
  spy_cause_t    spy_select;
  logic          [TagW-1:0] spy_tag;
  logic          [SpyEveryW-1:0] spy_every;
  logic          spy_restart;
  logic          spy_busy;
  logic          [EvtW-1:0] spy_event;
  logic          spy_irq;

  gct_ctrl #(
    .NumTypes(NumTypes),
    .Build   (Build)
  ) u_ctrl (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .psel_i           (psel_i),
    .penable_i        (penable_i),
    .pwrite_i         (pwrite_i),
    .paddr_i          (paddr_i),
    .pwdata_i         (pwdata_i),
    .pstrb_i          (pstrb_i),
    .pprot_i          (pprot_i),
    .prdata_o         (prdata_o),
    .pready_o         (pready_o),
    .pslverr_o        (pslverr_o),
    .irq_o            (irq_o),
    .vote_i           (vote),
    .lnk_rpt_valid_i  (lnk_rpt_valid),
    .lnk_rpt_event_i  (lnk_rpt_event),
    .lnk_err_i        (lnk_err),
    .mon_irq_i        (mon_irq),
    .mon_req_o        (mon_req),
    .mon_rsp_i        (mon_rsp),
    .spy_irq_i        (spy_irq),
    .spy_busy_i       (spy_busy),
    .spy_event_i      (spy_event),
    .spy_select_o     (spy_select),
    .spy_tag_o        (spy_tag),
    .spy_every_o      (spy_every),
    .spy_restart_o    (spy_restart),
    .link_enable_o    (link_enable),
    .align_threshold_o(align_threshold),
    .win_o            (win),
    .const_wr_o       (const_wr)
  );

  gct_unpack #(
    .NumLinks(NumLinks)
  ) u_unpack (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .link_stub_i       (link_stub_i),
    .link_stub_valid_i (link_stub_valid_i),
    .link_frame_i      (link_frame_i),
    .link_frame_valid_i(link_frame_valid_i),
    .link_frame_kind_i (link_frame_kind_i),
    .link_enable_i     (link_enable),
    .align_threshold_i (align_threshold),
    .win_unpack_i      (win[STEP_UNPACK]),
    .win_route_i       (win[STEP_ROUTE]),
    .vote_o            (vote),
    .rpt_valid_o       (lnk_rpt_valid),
    .rpt_event_o       (lnk_rpt_event),
    .rpt_err_o         (lnk_err),
    .replay_valid_o    (replay_valid),
    .replay_stub_o     (replay_stub),
    .replay_cycle_o    (replay_cycle)
  );

  gct_router #(
    .NumLinks  (NumLinks),
    .NumRegions(NumRegions)
  ) u_router (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .win_route_i       (win[STEP_ROUTE]),
    .const_wr_i        (const_wr),
    .replay_valid_i    (replay_valid),
    .replay_stub_i     (replay_stub),
    .replay_cycle_i    (replay_cycle),
    .mem_wr_o          (mem_wr),
    .mem_wr_page_o     (mem_wr_page),
    .mem_cnt_valid_o   (mem_cnt_valid),
    .mem_cnt_o         (mem_cnt),
    .rpt_valid_o       (rtr_rpt_valid),
    .rpt_event_o       (rtr_rpt_event),
    .rpt_port_trunc_o  (rtr_port_trunc),
    .rpt_budget_trunc_o(rtr_budget_trunc),
    .rpt_unrouted_o    (rtr_unrouted)
  );

  gct_stubmem #(
    .NumMems(NumMems)
  ) u_stubmem (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .wr_i          (mem_wr),
    .wr_page_i     (mem_wr_page),
    .cnt_valid_i   (mem_cnt_valid),
    .cnt_i         (mem_cnt),
    .win_seed_i    (win[STEP_SEED]),
    .win_match_i   (win[STEP_MATCH]),
    .seed_stream_o (seed_stream),
    .match_stream_o(match_stream)
  );

  gct_seed #(
    .NumRegions(NumRegions),
    .NumTypes  (NumTypes),
    .seed_rec_t(seed_rec_t)
  ) u_seed (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .win_seed_i      (win[STEP_SEED]),
    .const_wr_i      (const_wr),
    .stream_i        (seed_stream),
    .sb_rd_i         (sb_rd),
    .sb_rd_data_o    (sb_rd_data),
    .sb_count_o      (sb_count),
    .rpt_valid_o     (seed_rpt_valid),
    .rpt_event_o     (seed_rpt_event),
    .rpt_pair_trunc_o(pair_trunc),
    .rpt_sbuf_trunc_o(sbuf_trunc)
  );

  gct_match #(
    .NumRegions      (NumRegions),
    .NumTypes        (NumTypes),
    .NumMatchEngines (NumMatchEngines),
    .seed_rec_t      (seed_rec_t),
    .cand_rec_t      (cand_rec_t)
  ) u_match (
    .clk_i       (clk_i),
    .rst_ni      (rst_n),
    .win_match_i (win[STEP_MATCH]),
    .const_wr_i  (const_wr),
    .stream_i    (match_stream),
    .sb_count_i  (sb_count),
    .sb_rd_o     (sb_rd),
    .sb_rd_data_i(sb_rd_data),
    .cb_rd_i     (cb_rd),
    .cb_rd_data_o(cb_rd_data),
    .rpt_valid_o (match_rpt_valid),
    .rpt_event_o (match_rpt_event),
    .rpt_trunc_o (match_trunc),
    .rpt_grants_o(match_grants)
  );

  gct_dupr #(
    .NumRegions     (NumRegions),
    .NumTypes       (NumTypes),
    .cand_in_t      (cand_rec_t),
    .fit_in_t       (fit_in_t),
    .fit_out_t      (fit_out_t),
    .DefaultFitQuota(Defaults.fit_quota)
  ) u_dupr (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .win_admit_i    (win[STEP_ADMIT]),
    .win_dup_i      (win[STEP_DUP]),
    .const_wr_i     (const_wr),
    .cb_rd_o        (cb_rd),
    .cb_rd_data_i   (cb_rd_data),
    .fit_wr_o       (fit_wr),
    .ft_rd_o        (ft_rd[0]),
    .ft_rd_data_i   (ft_rd_data[0]),
    .keep_valid_o   (keep_valid),
    .keep_event_o   (keep_event),
    .keep_o         (keep),
    .adm_rpt_valid_o(adm_rpt_valid),
    .adm_rpt_event_o(adm_rpt_event),
    .adm_guest_o    (adm_guest),
    .adm_merge_o    (adm_merge),
    .adm_fit_trunc_o(adm_fit_trunc),
    .dup_rpt_valid_o(dup_rpt_valid),
    .dup_rpt_event_o(dup_rpt_event),
    .dup_removed_o  (dup_removed)
  );

  gct_kf #(
    .NumLanes (NumLanes),
    .NumPar   (NumPar),
    .fit_in_t (fit_in_t),
    .fit_out_t(fit_out_t)
  ) u_kf (
    .clk_i       (clk_i),
    .rst_ni      (rst_n),
    .win_fit_i   (win[STEP_FIT]),
    .const_wr_i  (const_wr),
    .fit_wr_i    (fit_wr),
    .ft_rd_i     (ft_rd),
    .ft_rd_data_o(ft_rd_data)
  );

  gct_format #(
    .NumLanes (NumLanes),
    .fit_out_t(fit_out_t)
  ) u_format (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .win_format_i     (win[STEP_FORMAT]),
    .win_emit_i       (win[STEP_EMIT]),
    .const_wr_i       (const_wr),
    .keep_valid_i     (keep_valid),
    .keep_event_i     (keep_event),
    .keep_i           (keep),
    .ft_rd_o          (ft_rd[1]),
    .ft_rd_data_i     (ft_rd_data[1]),
    .sum_event_o      (sum_event),
    .sum_flags_i      (sum_flags),
    .trk_tvalid_o     (trk_tvalid_o),
    .trk_tready_i     (trk_tready_i),
    .trk_tdata_o      (trk_tdata_o),
    .trk_tlast_o      (trk_tlast_o),
    .rpt_valid_o      (fmt_rpt_valid),
    .rpt_event_o      (fmt_rpt_event),
    .rpt_region_drop_o(fmt_region_drop),
    .rpt_overflow_o   (fmt_overflow),
    .rpt_count_o      (fmt_count),
    .rpt_page_drop_o  (fmt_page_drop),
    .ob_we_o          (ob_we),
    .ob_waddr_o       (ob_waddr),
    .ob_wdata_o       (ob_wdata),
    .ob_wpage_o       (ob_wpage)
  );

  gct_monitor #(
    .NumLinks  (NumLinks),
    .NumRegions(NumRegions),
    .NumTypes  (NumTypes)
  ) u_monitor (
    .clk_i                (clk_i),
    .rst_ni               (rst_n),
    .win_unpack_i         (win[STEP_UNPACK]),
    .win_route_i          (win[STEP_ROUTE]),
    .win_format_i         (win[STEP_FORMAT]),
    .reg_req_i            (mon_req),
    .reg_rsp_o            (mon_rsp),
    .irq_o                (mon_irq),
    .spy_irq_o            (spy_irq),
    .link_stub_i          (link_stub_i),
    .link_stub_valid_i    (link_stub_valid_i),
    .link_frame_i         (link_frame_i),
    .link_frame_valid_i   (link_frame_valid_i),
    .link_frame_kind_i    (link_frame_kind_i),
    .link_enable_i        (link_enable),
    .spy_select_i         (spy_select),
    .spy_tag_i            (spy_tag),
    .spy_every_i          (spy_every),
    .spy_restart_i        (spy_restart),
    .spy_busy_o           (spy_busy),
    .spy_event_o          (spy_event),
    .ob_we_i              (ob_we),
    .ob_waddr_i           (ob_waddr),
    .ob_wdata_i           (ob_wdata),
    .ob_wpage_i           (ob_wpage),
    .lnk_rpt_valid_i      (lnk_rpt_valid),
    .lnk_rpt_event_i      (lnk_rpt_event),
    .lnk_err_i            (lnk_err),
    .rtr_rpt_valid_i      (rtr_rpt_valid),
    .rtr_rpt_event_i      (rtr_rpt_event),
    .rtr_port_trunc_i     (rtr_port_trunc),
    .rtr_budget_trunc_i   (rtr_budget_trunc),
    .rtr_unrouted_i       (rtr_unrouted),
    .seed_rpt_valid_i     (seed_rpt_valid),
    .seed_rpt_event_i     (seed_rpt_event),
    .seed_pair_trunc_i    (pair_trunc),
    .seed_sbuf_trunc_i    (sbuf_trunc),
    .match_rpt_valid_i    (match_rpt_valid),
    .match_rpt_event_i    (match_rpt_event),
    .match_trunc_i        (match_trunc),
    .match_grants_i       (match_grants),
    .adm_rpt_valid_i      (adm_rpt_valid),
    .adm_rpt_event_i      (adm_rpt_event),
    .adm_guest_i          (adm_guest),
    .adm_merge_i          (adm_merge),
    .adm_fit_trunc_i      (adm_fit_trunc),
    .dup_rpt_valid_i      (dup_rpt_valid),
    .dup_rpt_event_i      (dup_rpt_event),
    .dup_removed_i        (dup_removed),
    .fmt_rpt_valid_i      (fmt_rpt_valid),
    .fmt_rpt_event_i      (fmt_rpt_event),
    .fmt_region_drop_i    (fmt_region_drop),
    .fmt_overflow_i       (fmt_overflow),
    .fmt_count_i          (fmt_count),
    .fmt_page_drop_i      (fmt_page_drop),
    .sum_event_i          (sum_event),
    .sum_flags_o          (sum_flags),
    .ro_tvalid_o          (ro_tvalid_o),
    .ro_tready_i          (ro_tready_i),
    .ro_tdata_o           (ro_tdata_o),
    .ro_tlast_o           (ro_tlast_o)
  );

  `GCT_ASSERT(trk_hold_while_stalled,
              trk_tvalid_o && !trk_tready_i |=> trk_tvalid_o && $stable(trk_tdata_o)
                                                && $stable(trk_tlast_o))
  `GCT_ASSERT(ro_hold_while_stalled,
              ro_tvalid_o && !ro_tready_i |=> ro_tvalid_o && $stable(ro_tdata_o)
                                              && $stable(ro_tlast_o))

endmodule
