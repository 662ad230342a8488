`include "gct_formal.svh"

module gct_router_formal
  import gct_pkg::*;
#(
    parameter  int unsigned NumLinks      = 2,
    parameter  int unsigned NumRegions    = 1,
    parameter  int unsigned MemsPerRegion = 2,
    localparam int unsigned NumMemories   = NumRegions * MemsPerRegion,
    localparam int unsigned ConstBanks    = 2,
    localparam int unsigned PageW         = $clog2(MemPages),
    localparam int unsigned LinkIdxW      = (NumLinks > 1) ? $clog2(NumLinks) : 1,
    localparam int unsigned MemIdxW       = (NumMemories > 1) ? $clog2(NumMemories) : 1,
    localparam int unsigned PickW         = 1 + LinkIdxW + CycleW + MemIdxW
) (
    input logic clk_i,
    input logic rst_ni,

    input win_t      win_route_i,
    input const_wr_t const_wr_i,

    input logic       [NumLinks-1:0] replay_valid_i,
    input stub_word_t                replay_stub_i [NumLinks],
    input logic       [  CycleW-1:0] replay_cycle_i,

    input logic [PickW-1:0] pick_i
);

  mem_wr_t              mem_wr          [NumMemories] [MemBanks];
  logic    [ PageW-1:0] mem_wr_page;
  logic                 mem_cnt_valid;
  logic    [CountW-1:0] mem_cnt         [NumMemories];
  logic                 rpt_valid;
  logic    [  EvtW-1:0] rpt_event;
  logic    [TruncW-1:0] rpt_port_trunc  [NumMemories];
  logic    [TruncW-1:0] rpt_budget_trunc[NumMemories];
  logic    [TruncW-1:0] rpt_unrouted;

  gct_router #(
      .NumLinks     (NumLinks),
      .NumRegions   (NumRegions),
      .MemsPerRegion(MemsPerRegion)
  ) u_router (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .win_route_i       (win_route_i),
      .const_wr_i        (const_wr_i),
      .replay_valid_i    (replay_valid_i),
      .replay_stub_i     (replay_stub_i),
      .replay_cycle_i    (replay_cycle_i),
      .mem_wr_o          (mem_wr),
      .mem_wr_page_o     (mem_wr_page),
      .mem_cnt_valid_o   (mem_cnt_valid),
      .mem_cnt_o         (mem_cnt),
      .rpt_valid_o       (rpt_valid),
      .rpt_event_o       (rpt_event),
      .rpt_port_trunc_o  (rpt_port_trunc),
      .rpt_budget_trunc_o(rpt_budget_trunc),
      .rpt_unrouted_o    (rpt_unrouted)
  );

  gct_router_check #(
      .NumLinks     (NumLinks),
      .NumRegions   (NumRegions),
      .MemsPerRegion(MemsPerRegion)
  ) u_check (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .win_route_i       (win_route_i),
      .edge_band_i       (u_router.u_edge_band.banks_o),
      .z_band_i          (u_router.u_z_band.banks_o),
      .replay_valid_i    (replay_valid_i),
      .replay_stub_i     (replay_stub_i),
      .replay_cycle_i    (replay_cycle_i),
      .mem_wr_o          (mem_wr),
      .mem_wr_page_o     (mem_wr_page),
      .mem_cnt_valid_o   (mem_cnt_valid),
      .mem_cnt_o         (mem_cnt),
      .rpt_valid_o       (rpt_valid),
      .rpt_event_o       (rpt_event),
      .rpt_port_trunc_o  (rpt_port_trunc),
      .rpt_budget_trunc_o(rpt_budget_trunc),
      .rpt_unrouted_o    (rpt_unrouted),
      .pick_i            (pick_i)
  );

  gct_formal_reset u_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  // Induction needs the counters that outlive the pipeline tied to the checker, so these lemmas
  // name internal signals and hold the checker values for the pipeline delay. They are proved,
  // never assumed.
  localparam int unsigned CountStage = 3;
  localparam int unsigned WriteStage = 4;
  localparam int unsigned UnroutedStage = 2;
  localparam int unsigned WriteLatency = 5;
  localparam int unsigned EdgeW = PhiLocalW + 1;
  localparam int unsigned BandW = ZW + 1;
  localparam int unsigned CopyW = $clog2(NumLinks * SlotCycles + 1);
  localparam int unsigned WriteCountW = $clog2(MemBanks + 1);

  logic [CopyW-1:0] accepted_line[   CountStage] [NumMemories];
  logic [CopyW-1:0] lower_line   [   CountStage] [NumMemories];
  logic [CopyW-1:0] upper_line   [   CountStage] [NumMemories];
  logic [CopyW-1:0] port_line    [   WriteStage] [NumMemories];
  logic [CopyW-1:0] budget_line  [   WriteStage] [NumMemories];
  logic [CopyW-1:0] unrouted_line[UnroutedStage];
  logic             reload;
  logic [      1:0] ahead_q;

  // the count stage takes arrival 0 of an event and restarts the address
  assign reload = u_check.active_q && 32'(u_check.arrival_q) == CountStage;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ahead_q       <= '0;
      unrouted_line <= '{default: '0};
      for (int m = 0; m < NumMemories; m++) begin
        for (int k = 0; k < CountStage; k++) begin
          accepted_line[k][m] <= '0;
          lower_line[k][m]    <= '0;
          upper_line[k][m]    <= '0;
        end
        for (int k = 0; k < WriteStage; k++) begin
          port_line[k][m]   <= '0;
          budget_line[k][m] <= '0;
        end
      end
    end else begin
      ahead_q    <= ahead_q + 2'(reload) - 2'(mem_cnt_valid);
      unrouted_line[0] <= u_check.unrouted_q;
      for (int k = 1; k < UnroutedStage; k++) begin
        unrouted_line[k] <= unrouted_line[k-1];
      end
      for (int m = 0; m < NumMemories; m++) begin
        accepted_line[0][m] <= CopyW'(u_check.accepted_q[m]);
        lower_line[0][m]    <= CopyW'(u_check.lower_q[m]);
        upper_line[0][m]    <= CopyW'(u_check.upper_q[m]);
        port_line[0][m]     <= u_check.port_q[m];
        budget_line[0][m]   <= u_check.budget_q[m];
        for (int k = 1; k < CountStage; k++) begin
          accepted_line[k][m] <= accepted_line[k-1][m];
          lower_line[k][m]    <= lower_line[k-1][m];
          upper_line[k][m]    <= upper_line[k-1][m];
        end
        for (int k = 1; k < WriteStage; k++) begin
          port_line[k][m]   <= port_line[k-1][m];
          budget_line[k][m] <= budget_line[k-1][m];
        end
      end
    end
  end

  logic replay_holds;
  logic start_age_holds;
  logic setup_holds;
  logic unrouted_bound_holds;

  assign replay_holds = u_router.in_active_q == u_check.active_q
                        && u_router.in_cycle_q == u_check.arrival_q;
  assign start_age_holds = 32'(u_check.age_q) == 32'(u_check.arrival_q) + ReplayLatency
                           || 32'(u_check.age_q) + SlotCycles
                           == 32'(u_check.arrival_q) + ReplayLatency;
  assign setup_holds = u_router.in_number_q == u_check.number_q
                       && u_router.edge_low_q == EdgeW'(u_check.edge_q)
                       && u_router.edge_high_q == EdgeW'(1 << PhiLocalW) - EdgeW'(u_check.edge_q)
                       && u_router.band_minus_q == BandW'(u_check.band_q)
                       && u_router.band_plus_q == -BandW'(u_check.band_q);
  assign unrouted_bound_holds = 32'(u_check.unrouted_q) <= NumLinks * SlotCycles
                                && (!u_check.active_q || u_check.arrival_q == '0
                                || 32'(u_check.unrouted_q) <= NumLinks * 32'(u_check.arrival_q));

  `GCT_FORMAL_ASSERT(lemma_replay, 1'b1, replay_holds)
  `GCT_FORMAL_ASSERT(lemma_start_age, u_check.active_q, start_age_holds)
  `GCT_FORMAL_ASSERT(lemma_arrival, u_check.active_q, 32'(u_check.arrival_q) < SlotCycles)
  `GCT_FORMAL_ASSERT(lemma_setup, u_check.active_q, setup_holds)
  `GCT_FORMAL_ASSERT(lemma_unrouted, 1'b1,
                     32'(u_router.unrouted_acc_q) == 32'(unrouted_line[UnroutedStage-1]))
  `GCT_FORMAL_ASSERT(lemma_unrouted_bound, 1'b1, unrouted_bound_holds)
  `GCT_FORMAL_ASSERT(lemma_ahead, 1'b1, ahead_q <= 2'd2)
  `GCT_FORMAL_ASSERT(
      lemma_ahead_open,
      (u_check.active_q && 32'(u_check.arrival_q) > CountStage) || u_check.count_due_q,
      ahead_q != 2'd0)
  `GCT_FORMAL_ASSERT(lemma_ahead_event, ahead_q == 2'd1, u_check.active_q || u_check.count_due_q)
  `GCT_FORMAL_ASSERT(lemma_ahead_overlap, ahead_q == 2'd2, mem_cnt_valid)
  `GCT_FORMAL_ASSERT(lemma_count_due, u_check.count_due_q, 32'(u_check.due_age_q) < WriteLatency)
  `GCT_FORMAL_ASSERT(lemma_due_overlap, u_check.count_due_q && u_check.active_q,
                     u_check.arrival_q <= CycleW'(u_check.due_age_q))
  `GCT_FORMAL_ASSERT(lemma_report_due, u_check.report_due_q, 32'(u_check.due_age_q) == WriteLatency)

  // cycles since the followed copy arrived
  localparam int unsigned SinceW = 9;

  logic              follow_input;
  logic              follow_close;
  logic              follow_arrived;
  logic [SinceW-1:0] follow_since;

  assign follow_input = u_check.follow_q == 2'd1;
  assign follow_close = u_check.follow_q == 2'd2;
  assign follow_arrived = (follow_input && u_check.arrival_q > u_check.follow_cycle_q)
                          || (follow_close && 32'(u_check.follow_cycle_q) < SlotCycles);
  assign follow_since = follow_input ? SinceW'(u_check.arrival_q) - SinceW'(u_check.follow_cycle_q)
                      : SinceW'(SlotCycles) - SinceW'(u_check.follow_cycle_q)
                        + SinceW'(u_check.due_age_q);

  logic [CountW-1:0] follow_written_count;

  always_comb begin
    follow_written_count = '0;
    for (int m = 0; m < NumMemories; m++) begin
      if (MemIdxW'(m) == u_check.follow_mem_q) begin
        follow_written_count = u_check.written_q[m];
      end
    end
  end

  `GCT_FORMAL_ASSERT(lemma_follow_behind, u_check.follow_out && u_check.follow_written_q,
                     u_check.follow_addr_q < follow_written_count)
  `GCT_FORMAL_ASSERT(lemma_follow_ahead,
                     u_check.follow_out && u_check.follow_armed && !u_check.follow_written_q,
                     u_check.follow_addr_q >= follow_written_count)
  `GCT_FORMAL_ASSERT(lemma_follow_input, follow_input, u_check.active_q)
  `GCT_FORMAL_ASSERT(lemma_follow_close, follow_close, u_check.count_due_q)
  `GCT_FORMAL_ASSERT(lemma_follow_waiting, (follow_input || follow_close) && !follow_arrived,
                     !u_check.follow_offered_q && !u_check.follow_written_q)
  `GCT_FORMAL_ASSERT(lemma_follow_written,
                     u_check.follow_armed && follow_arrived && 32'(follow_since) > WriteLatency,
                     u_check.follow_written_q)
  `GCT_FORMAL_ASSERT(lemma_follow_early, u_check.follow_written_q && (follow_input || follow_close),
                     follow_arrived && 32'(follow_since) > WriteLatency)

  for (genvar m = 0; m < NumMemories; m++) begin : g_lemma
    logic [WriteCountW-1:0] enabled;

    assign enabled = WriteCountW'($countones(u_router.gen_mem[m].u_mem.enable_q));

    `GCT_FORMAL_ASSERT(
        lemma_count, 1'b1,
        32'(u_router.gen_mem[m].u_mem.count_q) == 32'(accepted_line[CountStage-1][m]))
    `GCT_FORMAL_ASSERT(lemma_lower_count, 1'b1,
                       32'(u_router.gen_mem[m].u_mem.lower_q) == 32'(lower_line[CountStage-1][m]))
    `GCT_FORMAL_ASSERT(lemma_upper_count, 1'b1,
                       32'(u_router.gen_mem[m].u_mem.upper_q) == 32'(upper_line[CountStage-1][m]))
    `GCT_FORMAL_ASSERT(lemma_refused, 1'b1,
                       32'(u_router.gen_mem[m].u_mem.port_acc_q) == 32'(port_line[WriteStage-1][m])
                       && 32'(u_router.gen_mem[m].u_mem.budget_acc_q)
                       == 32'(budget_line[WriteStage-1][m]))
    `GCT_FORMAL_ASSERT(lemma_offered, 1'b1,
                       32'(u_check.offered_q[m]) == 32'(u_check.port_q[m])
                       + 32'(u_check.budget_q[m]) + 32'(u_check.accepted_q[m])
                       && 32'(u_check.accepted_q[m]) <= MemDepth)
    `GCT_FORMAL_ASSERT(lemma_band, 1'b1,
                       32'(u_check.lower_q[m]) <= BandLimit && 32'(u_check.upper_q[m]) <= BandLimit
                       && 32'(u_check.lower_q[m]) + 32'(u_check.upper_q[m])
                       <= 32'(u_check.accepted_q[m]))
    `GCT_FORMAL_ASSERT(lemma_offered_bound, 1'b1,
                       32'(u_check.offered_q[m]) <= NumLinks * SlotCycles
                       && (!u_check.active_q || u_check.arrival_q == '0
                       || 32'(u_check.offered_q[m]) <= NumLinks * 32'(u_check.arrival_q)))
    `GCT_FORMAL_ASSERT(lemma_closed, ahead_q == 2'd0,
                       u_router.gen_mem[m].u_mem.count_q == u_check.written_final_q[m]
                       && u_check.written_q[m] == '0 && enabled == '0)
    `GCT_FORMAL_ASSERT(lemma_open, ahead_q == 2'd1,
                       32'(u_router.gen_mem[m].u_mem.count_q) == 32'(u_check.written_q[m])
                       + 32'(u_check.writes_now[m]) + 32'(enabled))
    `GCT_FORMAL_ASSERT(lemma_overlap, ahead_q == 2'd2,
                       32'(u_router.gen_mem[m].u_mem.count_q) == 32'(enabled))
  end

endmodule
