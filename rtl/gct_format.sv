`include "gct_assert.svh"

module gct_format
  import gct_pkg::*;
#(
    // verilator lint_off VARHIDDEN
    // the unit size is a parameter named like the package constant it defaults to
    parameter  int unsigned NumLanes = gct_pkg::NumLanes,
    // verilator lint_on VARHIDDEN
    // fitted5_t in the displaced build
    parameter  type         fit_out_t = fitted_t,
    localparam int unsigned OutPageW = $clog2(OutPages),
    localparam int unsigned OutAddrW = $clog2(OutPages * OutWords)
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // the formatter uses a few fields of the descriptor
    input  win_t                              win_format_i,
    input  win_t                              win_emit_i,
    // verilator lint_on UNUSEDSIGNAL
    input  const_wr_t                         const_wr_i,
    input  logic                              keep_valid_i,
    input  logic         [          EvtW-1:0] keep_event_i,
    input  logic         [ThreadsPerLane-1:0] keep_i           [NumLanes],
    output fit_rd_t                           ft_rd_o          [NumLanes],
    input  fit_out_t                          ft_rd_data_i     [NumLanes],
    output logic         [          EvtW-1:0] sum_event_o,
    input  trunc_flags_t                      sum_flags_i,
    output logic                              trk_tvalid_o,
    input  logic                              trk_tready_i,
    output logic         [        TrackW-1:0] trk_tdata_o,
    output logic                              trk_tlast_o,
    output logic                              rpt_valid_o,
    output logic         [          EvtW-1:0] rpt_event_o,
    output logic         [               6:0] rpt_region_drop_o[NumLanes],
    output logic         [               6:0] rpt_overflow_o,
    output logic         [               6:0] rpt_count_o,
    output logic                              rpt_page_drop_o,
    output logic                              ob_we_o,
    output logic         [      OutAddrW-1:0] ob_waddr_o,
    output logic         [        TrackW-1:0] ob_wdata_o,
    output logic         [      OutPageW-1:0] ob_wpage_o
);

  localparam int unsigned NumSlots = ThreadsPerLane;
  localparam int unsigned NumRows = 2;
  localparam int unsigned NumTracks = NumLanes * NumSlots;
  localparam int unsigned KeyW = ParW + CidW;
  localparam int unsigned RankW = $clog2(NumTracks + 1);
  localparam int unsigned StageAddrW = 1 + ThreadW;
  localparam int unsigned OutWordW = $clog2(OutWords);
  localparam int unsigned LaneCountW = $clog2(NumSlots + 1);
  localparam int unsigned TotalW = 7;
  localparam int unsigned ReportPhase = 4;
  localparam int unsigned ReportDeadline = 80;
  localparam int unsigned PhaseW = $clog2(ReportPhase + 1);

  // keep mask of the latest event out of duplicate removal
  logic [ThreadsPerLane-1:0] keep_hold_q  [NumLanes];
  logic [          EvtW-1:0] keep_event_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      keep_event_q <= '0;
      for (int r = 0; r < NumLanes; r++) begin
        keep_hold_q[r] <= '0;
      end
    end else if (keep_valid_i) begin
      keep_event_q <= keep_event_i;
      keep_hold_q  <= keep_i;
    end
  end

  // window start and the drop rule, where a page whose last word is accepted in the start cycle
  // still counts as occupied
  logic [OutPageW-1:0] page;
  logic [OutPages-1:0] busy;
  logic                claim;

  assign page  = win_format_i.desc.number[OutPageW-1:0];
  assign claim = win_format_i.start && !busy[page];

  logic                active_q;
  logic [  PhaseW-1:0] phase_q;
  logic                drop_q;
  logic [    EvtW-1:0] number_q;
  logic [    TagW-1:0] tag_q;
  logic [NumLinks-1:0] link_err_q;
  logic                bank_q;
  logic [OutPageW-1:0] page_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q   <= 1'b0;
      phase_q    <= '0;
      drop_q     <= 1'b0;
      number_q   <= '0;
      tag_q      <= '0;
      link_err_q <= '0;
      bank_q     <= 1'b0;
      page_q     <= '0;
    end else if (win_format_i.start) begin
      active_q   <= 1'b1;
      phase_q    <= PhaseW'(1);
      drop_q     <= !claim;
      number_q   <= win_format_i.desc.number;
      tag_q      <= win_format_i.desc.tag;
      link_err_q <= win_format_i.desc.link_err;
      bank_q     <= win_format_i.desc.bank;
      page_q     <= page;
    end else if (active_q) begin
      active_q <= 32'(phase_q) != ReportPhase;
      phase_q  <= phase_q + 1'b1;
    end
  end

  assign sum_event_o = number_q;

  // quality and cap tables of both banks
  logic [NumLanes-1:0][RegionCapW-1:0] cap_table;
  logic [Chi2W-1:0] chi2_tight;
  logic [Chi2W-1:0] chi2_loose;
  logic [2:0] hits;

  gct_table_copy #(
      .Table  (TBL_REGION_CAP),
      .Rows   (NumLanes),
      .Width  (RegionCapW),
      .ColBits(0),
      .Default(gct_const_pkg::DefaultConsts.region_cap[NumLanes-1:0])
  ) u_cap (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .const_wr_i(const_wr_i),
      .bank_i    (bank_q),
      .banks_o   (),
      .table_o   (cap_table)
  );

  gct_table_copy #(
      .Table  (TBL_Q_CHI2_TIGHT),
      .Width  (Chi2W),
      .RowBits(0),
      .ColBits(0),
      .Default(gct_const_pkg::DefaultConsts.q_chi2_tight)
  ) u_chi2_tight (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .const_wr_i(const_wr_i),
      .bank_i    (bank_q),
      .banks_o   (),
      .table_o   (chi2_tight)
  );

  gct_table_copy #(
      .Table  (TBL_Q_CHI2_LOOSE),
      .Width  (Chi2W),
      .RowBits(0),
      .ColBits(0),
      .Default(gct_const_pkg::DefaultConsts.q_chi2_loose)
  ) u_chi2_loose (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .const_wr_i(const_wr_i),
      .bank_i    (bank_q),
      .banks_o   (),
      .table_o   (chi2_loose)
  );

  gct_table_copy #(
      .Table  (TBL_Q_HITS),
      .Width  (3),
      .RowBits(0),
      .ColBits(0),
      .Default(gct_const_pkg::DefaultConsts.q_hits)
  ) u_hits (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .const_wr_i(const_wr_i),
      .bank_i    (bank_q),
      .banks_o   (),
      .table_o   (hits)
  );

  // counts, known from the keep mask and the caps alone
  logic [      NumLanes-1:0][RegionCapW-1:0] cap;
  logic [ThreadsPerLane-1:0]                 keep_q       [NumLanes];
  logic [    LaneCountW-1:0]                 kept_count_q [NumLanes];
  logic [    LaneCountW-1:0]                 sent_lane_q  [NumLanes];
  logic [               6:0]                 region_drop_q[NumLanes];
  logic [        TotalW-1:0]                 total_q;

  for (genvar r = 0; r < NumLanes; r++) begin : g_cap
    assign cap[r] = cap_table[r];
  end

  always_ff @(posedge clk_i) begin
    logic [TotalW-1:0] total;
    if (win_format_i.start) begin
      keep_q <= keep_hold_q;
    end
    total = '0;
    for (int r = 0; r < NumLanes; r++) begin
      kept_count_q[r] <= LaneCountW'($countones(keep_q[r]));
      if (RegionCapW'(kept_count_q[r]) < cap[r]) begin
        sent_lane_q[r]   <= kept_count_q[r];
        region_drop_q[r] <= '0;
      end else begin
        sent_lane_q[r]   <= LaneCountW'(cap[r]);
        region_drop_q[r] <= 7'(kept_count_q[r] - LaneCountW'(cap[r]));
      end
      total += TotalW'(sent_lane_q[r]);
    end
    total_q <= total;
  end

  // report and header
  logic               rpt_valid_q;
  logic         [6:0] rpt_region_drop_q[NumLanes];
  logic         [6:0] rpt_overflow_q;
  logic         [6:0] rpt_count_q;
  logic               rpt_page_drop_q;
  logic               finish;
  logic         [6:0] count;
  logic         [6:0] overflow;
  logic               output_cap;
  header_word_t       header;

  always_comb begin
    finish     = active_q && 32'(phase_q) == ReportPhase;
    count      = (32'(total_q) > MaxTracks) ? 7'(MaxTracks) : 7'(total_q);
    overflow   = 7'(total_q) - count;
    output_cap = overflow != '0;
    for (int r = 0; r < NumLanes; r++) begin
      output_cap |= region_drop_q[r] != '0;
    end
    header = '{
        tag: tag_q,
        number: number_q,
        count: count,
        link_err: link_err_q,
        flags: sum_flags_i,
        spare: '0
    };
    header.flags.output_cap = sum_flags_i.output_cap || output_cap;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rpt_valid_q     <= 1'b0;
      rpt_overflow_q  <= '0;
      rpt_count_q     <= '0;
      rpt_page_drop_q <= 1'b0;
      for (int r = 0; r < NumLanes; r++) begin
        rpt_region_drop_q[r] <= '0;
      end
    end else begin
      rpt_valid_q <= finish;
      if (finish) begin
        rpt_overflow_q  <= drop_q ? '0 : overflow;
        rpt_count_q     <= drop_q ? '0 : count;
        rpt_page_drop_q <= drop_q;
        for (int r = 0; r < NumLanes; r++) begin
          rpt_region_drop_q[r] <= drop_q ? '0 : region_drop_q[r];
        end
      end
    end
  end

  assign rpt_valid_o       = rpt_valid_q;
  assign rpt_event_o       = number_q;
  assign rpt_region_drop_o = rpt_region_drop_q;
  assign rpt_overflow_o    = rpt_overflow_q;
  assign rpt_count_o       = rpt_count_q;
  assign rpt_page_drop_o   = rpt_page_drop_q;

  // track load, ranking and output buffer writes
  logic                                      ready;
  logic                                      stage;
  logic        [ NumTracks-1:0]              kept;
  logic        [ NumTracks-1:0][   KeyW-1:0] key;
  logic        [   NumRows-1:0]              push;
  logic        [   NumRows-1:0][RegionW-1:0] push_lane;
  logic        [   NumRows-1:0][ThreadW-1:0] push_slot;
  logic        [   NumRows-1:0][  RankW-1:0] push_pos;
  logic                                      st_re;
  logic        [   RegionW-1:0]              st_lane;
  logic        [StageAddrW-1:0]              st_addr;
  track_word_t                               st_rdata;
  logic                                      ob_we;
  logic        [  OutAddrW-1:0]              ob_waddr;
  logic        [    TrackW-1:0]              ob_wdata;
  logic        [  OutPageW-1:0]              ob_wpage;
  logic                                      ob_re;
  logic        [  OutAddrW-1:0]              ob_raddr;
  logic        [    TrackW-1:0]              ob_rdata;

  gct_format_load #(
      .NumLanes (NumLanes),
      .fit_out_t(fit_out_t)
  ) u_load (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (claim),
      .page_i        (win_format_i.desc.number[1:0]),
      .keep_i        (keep_hold_q),
      .q_chi2_tight_i(chi2_tight),
      .q_chi2_loose_i(chi2_loose),
      .q_hits_i      (hits),
      .ft_rd_o       (ft_rd_o),
      .ft_rd_data_i  (ft_rd_data_i),
      .ready_o       (ready),
      .stage_o       (stage),
      .kept_o        (kept),
      .key_o         (key),
      .st_re_i       (st_re),
      .st_lane_i     (st_lane),
      .st_addr_i     (st_addr),
      .st_rdata_o    (st_rdata)
  );

  gct_format_rank #(
      .NumLanes(NumLanes)
  ) u_rank (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (ready),
      .kept_i     (kept),
      .key_i      (key),
      .cap_i      (cap),
      .push_o     (push),
      .push_lane_o(push_lane),
      .push_slot_o(push_slot),
      .push_pos_o (push_pos)
  );

  gct_format_wr #(
      .NumLanes(NumLanes)
  ) u_wr (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (push),
      .push_lane_i (push_lane),
      .push_slot_i (push_slot),
      .push_pos_i  (push_pos),
      .push_stage_i(stage),
      .push_page_i (page_q),
      .hdr_valid_i (finish && !drop_q),
      .hdr_page_i  (page_q),
      .hdr_word_i  (header),
      .st_re_o     (st_re),
      .st_lane_o   (st_lane),
      .st_addr_o   (st_addr),
      .st_rdata_i  (st_rdata),
      .ob_we_o     (ob_we),
      .ob_waddr_o  (ob_waddr),
      .ob_wdata_o  (ob_wdata),
      .ob_wpage_o  (ob_wpage)
  );

  gct_ram_1r1w #(
      .Width(TrackW),
      .Depth(OutPages * OutWords)
  ) u_out_buffer (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (ob_we),
      .waddr_i(ob_waddr),
      .wdata_i(ob_wdata),
      .re_i   (ob_re),
      .raddr_i(ob_raddr),
      .rdata_o(ob_rdata)
  );

  // output buffer writes, already registered, for spy capture
  assign ob_we_o    = ob_we;
  assign ob_waddr_o = ob_waddr;
  assign ob_wdata_o = ob_wdata;
  assign ob_wpage_o = ob_wpage;

  gct_format_emit u_emit (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .claim_i      (claim),
      .claim_page_i (page),
      .claim_event_i(win_format_i.desc.number),
      .words_valid_i(finish && !drop_q),
      .words_page_i (page_q),
      .words_last_i (OutWordW'(count)),
      .busy_o       (busy),
      .win_emit_i   (win_emit_i),
      .ob_re_o      (ob_re),
      .ob_raddr_o   (ob_raddr),
      .ob_rdata_i   (ob_rdata),
      .trk_tvalid_o (trk_tvalid_o),
      .trk_tready_i (trk_tready_i),
      .trk_tdata_o  (trk_tdata_o),
      .trk_tlast_o  (trk_tlast_o)
  );

  // verilator lint_off SYNCASYNCNET
  // the assertions sample the asynchronous reset through disable iff
  `GCT_ASSERT_INIT(report_fits_window, ReportPhase < ReportDeadline)
  `GCT_ASSERT(start_while_idle, win_format_i.start |-> !active_q)
  `GCT_ASSERT(keep_of_this_event, claim |-> keep_event_q == win_format_i.desc.number)
  `GCT_ASSERT(write_owned_page, ob_we |-> busy[ob_wpage])
  // verilator lint_on SYNCASYNCNET

endmodule
