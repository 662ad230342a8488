`include "gct_assert.svh"

module gct_seq
  import gct_pkg::*;
#(
    parameter int unsigned LossW = 4
) (
    input  logic                  clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertion macros sample the reset through disable iff
    input  logic                  rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                  run_i,
    input  logic      [LossW-1:0] loss_i,
    input  vote_t                 vote_i,
    input  logic                  active_bank_i,
    input  logic                  lnk_rpt_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // only the history index of the event number is needed
    input  logic      [ EvtW-1:0] lnk_rpt_event_i,
    // verilator lint_on UNUSEDSIGNAL
    input  link_err_t             lnk_err_i      [NumLinks],
    output win_t                  win_o          [NumSteps],
    output logic                  aligned_o,
    output logic                  slot_start_o,
    output logic                  event_start_o,
    output logic                  align_lost_o,
    output logic      [      1:0] bank_busy_o
);

  localparam int unsigned HistDepth = 16;
  localparam int unsigned HistW = $clog2(HistDepth);
  localparam int unsigned InflightW = 5;
  localparam int unsigned BusyW = 4;
  localparam logic [CycleW-1:0] LastPhase = CycleW'(SlotCycles - 1);
  localparam logic [CycleW-1:0] VotePhase = CycleW'(VoteLatency);

  localparam int unsigned WinStart[NumSteps] = '{
      WinUnpack,
      WinRoute,
      WinSeed,
      WinMatch,
      WinAdmit,
      WinFit,
      WinDup,
      WinFormat,
      WinRelease,
      WinEmit
  };

  logic                            aligned_q;
  logic [   CycleW-1:0]            phase_q;
  logic [     EvtW-1:0]            slot_q;
  logic                            pending_q;
  logic                            pending_bank_q;
  logic [    LossW-1:0]            empty_run_q;
  logic [InflightW-1:0]            inflight_q;
  logic [          1:0][BusyW-1:0] busy_q;
  win_t                            unpack_q;

  // descriptor history, indexed by event number
  logic [HistDepth-1:0]            hist_valid_q;
  logic [HistDepth-1:0]            hist_bank_q;
  logic [     TagW-1:0]            hist_tag_q     [HistDepth];
  logic [ NumLinks-1:0]            hist_err_q     [HistDepth];

  logic                            timer_on;
  logic                            running;
  logic                            align_hit;
  logic                            vote_due;
  logic                            event_start;
  logic                            event_bank;
  logic [     EvtW-1:0]            event_number;
  logic [    HistW-1:0]            event_slot;
  logic                            slot_start;
  logic                            align_lost;
  logic [    LossW-1:0]            empty_run_next;
  logic [ NumLinks-1:0]            lnk_mask;
  logic                            release_start;
  logic                            release_bank;
  logic                            emit_start;

  // slot timing
  assign timer_on = aligned_q | pending_q | (inflight_q != '0);
  assign running = aligned_q & run_i;
  assign slot_start = running & (phase_q == '0);

  // the vote describes the port three cycles back, so a header counts only once every delayed
  // copy of the run bit is set. The oldest copy alone misses a clear and set within the delay.
  logic [VoteLatency-1:0] run_history_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_history_q <= '0;
    end else begin
      run_history_q <= {run_history_q[VoteLatency-2:0], run_i};
    end
  end

  // a new search waits until the previous alignment has drained
  assign align_hit = run_i & (&run_history_q) & !timer_on & vote_i.found;
  assign vote_due = pending_q & (phase_q == VotePhase);
  assign event_start = (align_hit | vote_due) & vote_i.found;
  assign event_number = align_hit ? '0 : slot_q;
  assign event_bank = align_hit ? active_bank_i : pending_bank_q;
  assign event_slot = event_number[HistW-1:0];

  assign empty_run_next = (empty_run_q == '1) ? empty_run_q : empty_run_q + 1'b1;
  assign align_lost = vote_due & !vote_i.found & (empty_run_next >= loss_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aligned_q <= 1'b0;
      phase_q   <= '0;
      slot_q    <= '0;
    end else begin
      if (!run_i) begin
        aligned_q <= 1'b0;
      end else if (align_hit) begin
        aligned_q <= 1'b1;
      end

      if (align_hit) begin
        phase_q <= VotePhase + 1'b1;
        slot_q  <= '0;
      end else if (timer_on) begin
        if (phase_q == LastPhase) begin
          phase_q <= '0;
          slot_q  <= slot_q + 1'b1;
        end else begin
          phase_q <= phase_q + 1'b1;
        end
      end
    end
  end

  // slot start to vote
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q      <= 1'b0;
      pending_bank_q <= 1'b0;
      empty_run_q    <= '0;
    end else begin
      if (slot_start) begin
        pending_q      <= 1'b1;
        pending_bank_q <= active_bank_i;
      end else if (vote_due) begin
        pending_q <= 1'b0;
      end

      if (align_hit || event_start) begin
        empty_run_q <= '0;
      end else if (vote_due) begin
        empty_run_q <= empty_run_next;
      end
    end
  end

  // events in flight
  assign release_start = win_o[STEP_RELEASE].start;
  assign release_bank = win_o[STEP_RELEASE].desc.bank;
  assign emit_start = win_o[STEP_EMIT].start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
      busy_q     <= '0;
    end else begin
      inflight_q <= inflight_q + InflightW'(event_start) - InflightW'(emit_start);
      for (int b = 0; b < 2; b++) begin
        busy_q[b] <= busy_q[b] + BusyW'(event_start && (event_bank == 1'(b)))
                   - BusyW'(release_start && (release_bank == 1'(b)));
      end
    end
  end

  // descriptor history
  always_comb begin
    for (int l = 0; l < NumLinks; l++) begin
      lnk_mask[l] = |lnk_err_i[l];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_valid_q <= '0;
      hist_bank_q  <= '0;
      for (int e = 0; e < HistDepth; e++) begin
        hist_tag_q[e] <= '0;
        hist_err_q[e] <= '0;
      end
    end else begin
      if (align_hit) begin
        hist_valid_q <= '0;
      end else if (timer_on && (phase_q == '0)) begin
        hist_valid_q[slot_q[HistW-1:0]] <= 1'b0;
      end

      if (lnk_rpt_valid_i) begin
        hist_err_q[lnk_rpt_event_i[HistW-1:0]] <= lnk_mask;
      end

      if (event_start) begin
        hist_valid_q[event_slot] <= 1'b1;
        hist_bank_q[event_slot]  <= event_bank;
        hist_tag_q[event_slot]   <= vote_i.tag;
        hist_err_q[event_slot]   <= '0;
      end
    end
  end

  // unpack strobe, straight from the vote
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unpack_q <= '0;
    end else begin
      unpack_q <= '0;
      if (event_start) begin
        unpack_q.start       <= 1'b1;
        unpack_q.desc.valid  <= 1'b1;
        unpack_q.desc.number <= event_number;
        unpack_q.desc.tag    <= vote_i.tag;
        unpack_q.desc.bank   <= event_bank;
      end
    end
  end

  assign win_o[STEP_UNPACK] = unpack_q;

  // later strobes, from the history
  for (genvar s = 1; s < NumSteps; s++) begin : g_step
    localparam int unsigned Lead = WinStart[s] - 1;
    localparam logic [CycleW-1:0] LeadPhase = CycleW'(Lead % SlotCycles);
    localparam logic [EvtW-1:0] LeadSlots = EvtW'(Lead / SlotCycles);

    logic [EvtW-1:0] number;
    logic [HistW-1:0] slot;
    logic fire;
    win_t strobe_q;

    assign number = slot_q - LeadSlots;
    assign slot   = number[HistW-1:0];
    assign fire   = timer_on & (phase_q == LeadPhase) & hist_valid_q[slot];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        strobe_q <= '0;
      end else begin
        strobe_q <= '0;
        if (fire) begin
          strobe_q.start         <= 1'b1;
          strobe_q.desc.valid    <= 1'b1;
          strobe_q.desc.number   <= number;
          strobe_q.desc.tag      <= hist_tag_q[slot];
          strobe_q.desc.bank     <= hist_bank_q[slot];
          strobe_q.desc.link_err <= hist_err_q[slot];
        end
      end
    end

    assign win_o[s] = strobe_q;

    `GCT_ASSERT(strobe_one_cycle, strobe_q.start |=> !strobe_q.start)
  end

  assign aligned_o = aligned_q & run_i;
  assign slot_start_o = slot_start;
  assign event_start_o = event_start;
  assign align_lost_o = align_lost;
  assign bank_busy_o = {busy_q[1] != '0, busy_q[0] != '0};

  `GCT_ASSERT(phase_in_slot, phase_q <= LastPhase)
  `GCT_ASSERT(emit_needs_event, emit_start |-> inflight_q != '0)
  `GCT_ASSERT(release_needs_event, release_start |-> busy_q[release_bank] != '0)
  `GCT_ASSERT(inflight_bounded, inflight_q <= InflightW'(LatencyCycles / SlotCycles + 1))
  `GCT_ASSERT(unpack_one_cycle, unpack_q.start |=> !unpack_q.start)
  `GCT_ASSERT(no_search_while_draining, align_hit |-> inflight_q == '0 && !pending_q)

endmodule
