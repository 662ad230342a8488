`include "gct_assert.svh"

module gct_monitor_totals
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
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertion macros sample the reset through disable iff
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input win_t win_unpack_i,

    input logic                        lnk_rpt_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // only the ring index of the event number is needed
    input logic      [       EvtW-1:0] lnk_rpt_event_i,
    // verilator lint_on UNUSEDSIGNAL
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

    // verilator lint_off UNUSEDSIGNAL

    // only the ring index of the event number is needed

    input logic [EvtW-1:0] sum_event_i,

    // verilator lint_on UNUSEDSIGNAL
    output trunc_flags_t sum_flags_o,

    output logic                rec_valid_o,
    output logic [ReadoutW-1:0] rec_o      [ReadoutRecordWords]
);

  localparam int unsigned HistDepth = 16;
  localparam int unsigned HistW = $clog2(HistDepth);
  localparam int unsigned SumLatency = 3;
  localparam int unsigned NumReq = NumRegions * NumTypes;
  localparam int unsigned DropW = 7;
  localparam int unsigned UnroutedW = CntW - 1;

  typedef struct packed {
    logic            valid;
    logic [EvtW-1:0] number;
  } tick_t;

  typedef struct packed {logic [TruncW-1:0] unrouted;} rtr_extra_t;

  typedef struct packed {
    logic [DropW-1:0] overflow;
    logic [DropW-1:0] count;
    logic             page_drop;
  } fmt_extra_t;

  // per-event totals, indexed by event number
  logic            [     TagW-1:0] tag_q       [ HistDepth];
  logic            [ NumLinks-1:0] link_err_q  [ HistDepth];
  logic            [     CntW-1:0] port_q      [ HistDepth];
  logic            [     CntW-1:0] budget_q    [ HistDepth];
  logic            [     CntW-1:0] pair_q      [ HistDepth];
  logic            [     CntW-1:0] sbuf_q      [ HistDepth];
  logic            [     CntW-1:0] match_q     [ HistDepth];
  logic            [     CntW-1:0] guest_q     [ HistDepth];
  logic            [     CntW-1:0] merge_q     [ HistDepth];
  logic            [     CntW-1:0] fit_q       [ HistDepth];
  logic            [     CntW-1:0] dup_q       [ HistDepth];
  logic            [UnroutedW-1:0] unrouted_q  [ HistDepth];

  tick_t                           rtr_tick_q  [SumLatency];
  tick_t                           seed_tick_q [SumLatency];
  tick_t                           match_tick_q[SumLatency];
  tick_t                           adm_tick_q  [SumLatency];
  tick_t                           dup_tick_q  [SumLatency];
  tick_t                           fmt_tick_q  [SumLatency];
  rtr_extra_t                      rtr_extra_q [SumLatency];
  fmt_extra_t                      fmt_extra_q [SumLatency];

  logic            [   TruncW-1:0] pair_flat   [    NumReq];
  logic            [   TruncW-1:0] sbuf_flat   [    NumReq];
  logic            [   SeedIdxW:0] match_flat  [    NumReq];
  logic            [   SeedIdxW:0] fit_flat    [    NumReq];
  logic            [     CntW-1:0] port_sum;
  logic            [     CntW-1:0] budget_sum;
  logic            [     CntW-1:0] pair_sum;
  logic            [     CntW-1:0] sbuf_sum;
  logic            [     CntW-1:0] match_sum;
  logic            [     CntW-1:0] guest_sum;
  logic            [     CntW-1:0] merge_sum;
  logic            [     CntW-1:0] fit_sum;
  logic            [     CntW-1:0] dup_sum;
  logic            [     CntW-1:0] cap_sum;

  tick_t                           rtr_done;
  tick_t                           seed_done;
  tick_t                           match_done;
  tick_t                           adm_done;
  tick_t                           dup_done;
  tick_t                           fmt_done;
  fmt_extra_t                      fmt_extra;
  logic            [    HistW-1:0] fmt_slot;
  logic            [ NumLinks-1:0] lnk_mask;

  trunc_flags_t                    sum_flags_q;
  logic                            rec_valid_q;
  readout_head_t                   head_q;
  readout_counts_t                 counts_q;
  readout_head_t                   head;
  readout_counts_t                 counts;

  function automatic trunc_flags_t flags_of(input logic [HistW-1:0] slot);
    trunc_flags_t flags;
    flags.router_port   = port_q[slot] != '0;
    flags.router_budget = budget_q[slot] != '0;
    flags.seeding       = (pair_q[slot] != '0) | (sbuf_q[slot] != '0);
    flags.match         = match_q[slot] != '0;
    flags.fit           = fit_q[slot] != '0;
    flags.output_cap    = 1'b0;
    return flags;
  endfunction

  // sums over memories, regions and seed types
  always_comb begin
    for (int r = 0; r < NumRegions; r++) begin
      for (int s = 0; s < NumTypes; s++) begin
        pair_flat[r*NumTypes+s]  = seed_pair_trunc_i[r][s];
        sbuf_flat[r*NumTypes+s]  = seed_sbuf_trunc_i[r][s];
        match_flat[r*NumTypes+s] = match_trunc_i[r][s];
        fit_flat[r*NumTypes+s]   = adm_fit_trunc_i[r][s];
      end
    end
    for (int l = 0; l < NumLinks; l++) begin
      lnk_mask[l] = |lnk_err_i[l];
    end
  end

  gct_monitor_sum #(
      .NumInputs(NumMems),
      .InW      (TruncW),
      .OutW     (CntW)
  ) u_port_sum (
      .clk_i  (clk_i),
      .value_i(rtr_port_trunc_i),
      .sum_o  (port_sum)
  );

  gct_monitor_sum #(
      .NumInputs(NumMems),
      .InW      (TruncW),
      .OutW     (CntW)
  ) u_budget_sum (
      .clk_i  (clk_i),
      .value_i(rtr_budget_trunc_i),
      .sum_o  (budget_sum)
  );

  gct_monitor_sum #(
      .NumInputs(NumReq),
      .InW      (TruncW),
      .OutW     (CntW)
  ) u_pair_sum (
      .clk_i  (clk_i),
      .value_i(pair_flat),
      .sum_o  (pair_sum)
  );

  gct_monitor_sum #(
      .NumInputs(NumReq),
      .InW      (TruncW),
      .OutW     (CntW)
  ) u_sbuf_sum (
      .clk_i  (clk_i),
      .value_i(sbuf_flat),
      .sum_o  (sbuf_sum)
  );

  gct_monitor_sum #(
      .NumInputs(NumReq),
      .InW      (SeedIdxW + 1),
      .OutW     (CntW)
  ) u_match_sum (
      .clk_i  (clk_i),
      .value_i(match_flat),
      .sum_o  (match_sum)
  );

  gct_monitor_sum #(
      .NumInputs(NumRegions),
      .InW      (AdmitCountW),
      .OutW     (CntW)
  ) u_guest_sum (
      .clk_i  (clk_i),
      .value_i(adm_guest_i),
      .sum_o  (guest_sum)
  );

  gct_monitor_sum #(
      .NumInputs(NumRegions),
      .InW      (AdmitCountW),
      .OutW     (CntW)
  ) u_merge_sum (
      .clk_i  (clk_i),
      .value_i(adm_merge_i),
      .sum_o  (merge_sum)
  );

  gct_monitor_sum #(
      .NumInputs(NumReq),
      .InW      (SeedIdxW + 1),
      .OutW     (CntW)
  ) u_fit_sum (
      .clk_i  (clk_i),
      .value_i(fit_flat),
      .sum_o  (fit_sum)
  );

  gct_monitor_sum #(
      .NumInputs(NumRegions),
      .InW      (DropW),
      .OutW     (CntW)
  ) u_dup_sum (
      .clk_i  (clk_i),
      .value_i(dup_removed_i),
      .sum_o  (dup_sum)
  );

  gct_monitor_sum #(
      .NumInputs(NumRegions),
      .InW      (DropW),
      .OutW     (CntW)
  ) u_cap_sum (
      .clk_i  (clk_i),
      .value_i(fmt_region_drop_i),
      .sum_o  (cap_sum)
  );

  // report timing through the sums
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < SumLatency; k++) begin
        rtr_tick_q[k]   <= '0;
        seed_tick_q[k]  <= '0;
        match_tick_q[k] <= '0;
        adm_tick_q[k]   <= '0;
        dup_tick_q[k]   <= '0;
        fmt_tick_q[k]   <= '0;
      end
    end else begin
      rtr_tick_q[0]   <= '{valid: rtr_rpt_valid_i, number: rtr_rpt_event_i};
      seed_tick_q[0]  <= '{valid: seed_rpt_valid_i, number: seed_rpt_event_i};
      match_tick_q[0] <= '{valid: match_rpt_valid_i, number: match_rpt_event_i};
      adm_tick_q[0]   <= '{valid: adm_rpt_valid_i, number: adm_rpt_event_i};
      dup_tick_q[0]   <= '{valid: dup_rpt_valid_i, number: dup_rpt_event_i};
      fmt_tick_q[0]   <= '{valid: fmt_rpt_valid_i, number: fmt_rpt_event_i};
      for (int k = 1; k < SumLatency; k++) begin
        rtr_tick_q[k]   <= rtr_tick_q[k-1];
        seed_tick_q[k]  <= seed_tick_q[k-1];
        match_tick_q[k] <= match_tick_q[k-1];
        adm_tick_q[k]   <= adm_tick_q[k-1];
        dup_tick_q[k]   <= dup_tick_q[k-1];
        fmt_tick_q[k]   <= fmt_tick_q[k-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    rtr_extra_q[0] <= '{unrouted: rtr_unrouted_i};
    fmt_extra_q[0] <= '{overflow: fmt_overflow_i, count: fmt_count_i, page_drop: fmt_page_drop_i};
    for (int k = 1; k < SumLatency; k++) begin
      rtr_extra_q[k] <= rtr_extra_q[k-1];
      fmt_extra_q[k] <= fmt_extra_q[k-1];
    end
  end

  assign rtr_done   = rtr_tick_q[SumLatency-1];
  assign seed_done  = seed_tick_q[SumLatency-1];
  assign match_done = match_tick_q[SumLatency-1];
  assign adm_done   = adm_tick_q[SumLatency-1];
  assign dup_done   = dup_tick_q[SumLatency-1];
  assign fmt_done   = fmt_tick_q[SumLatency-1];
  assign fmt_extra  = fmt_extra_q[SumLatency-1];

  // totals ring
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int e = 0; e < HistDepth; e++) begin
        tag_q[e]      <= '0;
        link_err_q[e] <= '0;
        port_q[e]     <= '0;
        budget_q[e]   <= '0;
        pair_q[e]     <= '0;
        sbuf_q[e]     <= '0;
        match_q[e]    <= '0;
        guest_q[e]    <= '0;
        merge_q[e]    <= '0;
        fit_q[e]      <= '0;
        dup_q[e]      <= '0;
        unrouted_q[e] <= '0;
      end
    end else begin
      if (win_unpack_i.start) begin
        tag_q[win_unpack_i.desc.number[HistW-1:0]]      <= win_unpack_i.desc.tag;
        link_err_q[win_unpack_i.desc.number[HistW-1:0]] <= '0;
        port_q[win_unpack_i.desc.number[HistW-1:0]]     <= '0;
        budget_q[win_unpack_i.desc.number[HistW-1:0]]   <= '0;
        pair_q[win_unpack_i.desc.number[HistW-1:0]]     <= '0;
        sbuf_q[win_unpack_i.desc.number[HistW-1:0]]     <= '0;
        match_q[win_unpack_i.desc.number[HistW-1:0]]    <= '0;
        guest_q[win_unpack_i.desc.number[HistW-1:0]]    <= '0;
        merge_q[win_unpack_i.desc.number[HistW-1:0]]    <= '0;
        fit_q[win_unpack_i.desc.number[HistW-1:0]]      <= '0;
        dup_q[win_unpack_i.desc.number[HistW-1:0]]      <= '0;
        unrouted_q[win_unpack_i.desc.number[HistW-1:0]] <= '0;
      end
      if (lnk_rpt_valid_i) begin
        link_err_q[lnk_rpt_event_i[HistW-1:0]] <= lnk_mask;
      end
      if (rtr_done.valid) begin
        port_q[rtr_done.number[HistW-1:0]]     <= port_sum;
        budget_q[rtr_done.number[HistW-1:0]]   <= budget_sum;
        unrouted_q[rtr_done.number[HistW-1:0]] <= UnroutedW'(rtr_extra_q[SumLatency-1].unrouted);
      end
      if (seed_done.valid) begin
        pair_q[seed_done.number[HistW-1:0]] <= pair_sum;
        sbuf_q[seed_done.number[HistW-1:0]] <= sbuf_sum;
      end
      if (match_done.valid) begin
        match_q[match_done.number[HistW-1:0]] <= match_sum;
      end
      if (adm_done.valid) begin
        guest_q[adm_done.number[HistW-1:0]] <= guest_sum;
        merge_q[adm_done.number[HistW-1:0]] <= merge_sum;
        fit_q[adm_done.number[HistW-1:0]]   <= fit_sum;
      end
      if (dup_done.valid) begin
        dup_q[dup_done.number[HistW-1:0]] <= dup_sum;
      end
    end
  end

  // flags for the formatter header
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_flags_q <= '0;
    end else begin
      sum_flags_q <= flags_of(sum_event_i[HistW-1:0]);
    end
  end

  // readout record, built once the formatter totals are summed
  assign fmt_slot = fmt_done.number[HistW-1:0];

  always_comb begin
    head                  = '0;
    head.kind             = ReadoutKindEvent;
    head.tag              = tag_q[fmt_slot];
    head.number           = fmt_done.number;
    head.link_err         = link_err_q[fmt_slot];
    head.count            = fmt_extra.page_drop ? '0 : 8'(fmt_extra.count);
    head.flags            = flags_of(fmt_slot);
    head.flags.output_cap = (cap_sum != '0) | (fmt_extra.overflow != '0);

    counts.router_port    = port_q[fmt_slot];
    counts.router_budget  = budget_q[fmt_slot];
    counts.pair           = pair_q[fmt_slot];
    counts.seed_buffer    = sbuf_q[fmt_slot];
    counts.match          = match_q[fmt_slot];
    counts.guest          = guest_q[fmt_slot];
    counts.merge          = merge_q[fmt_slot];
    counts.fit            = fit_q[fmt_slot];
    counts.dup_removed    = dup_q[fmt_slot];
    counts.region_cap     = cap_sum;
    counts.overflow       = CntW'(fmt_extra.overflow);
    counts.unrouted       = unrouted_q[fmt_slot];
    counts.page_drop      = fmt_extra.page_drop;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q <= 1'b0;
      head_q      <= '0;
      counts_q    <= '0;
    end else begin
      rec_valid_q <= fmt_done.valid;
      if (fmt_done.valid) begin
        head_q   <= head;
        counts_q <= counts;
      end
    end
  end

  assign sum_flags_o = sum_flags_q;
  assign rec_valid_o = rec_valid_q;

  always_comb begin
    logic [ReadoutRecordWords*ReadoutW-1:0] record;
    record = {head_q, counts_q};
    for (int w = 0; w < ReadoutRecordWords; w++) begin
      rec_o[w] = record[(ReadoutRecordWords-1-w)*ReadoutW+:ReadoutW];
    end
  end

  `GCT_ASSERT_INIT(record_fits, $bits(readout_head_t) + $bits(readout_counts_t)
                   == ReadoutRecordWords * ReadoutW)
  `GCT_ASSERT(record_one_cycle, rec_valid_q |=> !rec_valid_q)

endmodule
