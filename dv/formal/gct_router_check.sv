`include "gct_formal.svh"

module gct_router_check
  import gct_pkg::*;
#(
    parameter  int unsigned NumLinks      = gct_pkg::NumLinks,
    parameter  int unsigned NumRegions    = gct_pkg::NumRegions,
    parameter  int unsigned MemsPerRegion = gct_pkg::MemsPerRegion,
    localparam int unsigned NumMemories   = NumRegions * MemsPerRegion,
    localparam int unsigned ConstBanks    = 2,
    localparam int unsigned PageW         = $clog2(MemPages),
    localparam int unsigned LinkIdxW      = (NumLinks > 1) ? $clog2(NumLinks) : 1,
    localparam int unsigned MemIdxW       = (NumMemories > 1) ? $clog2(NumMemories) : 1,
    localparam int unsigned PickW         = 1 + LinkIdxW + CycleW + MemIdxW
) (
    input logic clk_i,
    input logic rst_ni,

    input win_t                                 win_route_i,
    input logic [ConstBanks-1:0][PhiLocalW-2:0] edge_band_i,
    input logic [ConstBanks-1:0][       ZW-2:0] z_band_i,

    input logic       [NumLinks-1:0] replay_valid_i,
    input stub_word_t                replay_stub_i [NumLinks],
    input logic       [  CycleW-1:0] replay_cycle_i,

    input mem_wr_t              mem_wr_o       [NumMemories][MemBanks],
    input logic    [ PageW-1:0] mem_wr_page_o,
    input logic                 mem_cnt_valid_o,
    input logic    [CountW-1:0] mem_cnt_o      [NumMemories],

    input logic              rpt_valid_o,
    input logic [  EvtW-1:0] rpt_event_o,
    input logic [TruncW-1:0] rpt_port_trunc_o  [NumMemories],
    input logic [TruncW-1:0] rpt_budget_trunc_o[NumMemories],
    input logic [TruncW-1:0] rpt_unrouted_o,

    // track bit, link, arrival cycle and memory of the copy followed in the next event
    input logic [PickW-1:0] pick_i
);

  localparam int unsigned AgeW = 8;
  localparam int unsigned AgeMax = (1 << AgeW) - 1;
  localparam int unsigned CopyW = $clog2(NumLinks * SlotCycles + 1);
  localparam int unsigned LinkCountW = $clog2(NumLinks + 1);
  localparam int unsigned WriteCountW = $clog2(MemBanks + 1);
  localparam int unsigned BankW = $clog2(MemBanks);
  localparam int unsigned LocalRange = 1 << PhiLocalW;
  localparam int unsigned SplitLayers = 2;
  localparam int unsigned SplitIndexBase = 2;
  // counts are due before the seeding window of the event opens
  localparam int unsigned CountBound = (WinSeed - WinRoute) - (ReplayLatency + SlotCycles);

  typedef enum logic [1:0] {
    FOLLOW_IDLE,
    FOLLOW_INPUT,
    FOLLOW_CLOSE
  } follow_e;

  // window starts and the replay position
  logic [     AgeW-1:0] age_q;
  logic                 setup;
  logic                 active_q;
  logic [   CycleW-1:0] arrival_q;
  logic                 first;
  logic                 last;

  logic [     EvtW-1:0] next_number_q;
  logic [PhiLocalW-2:0] next_edge_q;
  logic [       ZW-2:0] next_band_q;
  logic [    PickW-1:0] next_pick_q;
  logic [     EvtW-1:0] number_q;
  logic [PhiLocalW-2:0] edge_q;
  logic [       ZW-2:0] band_q;

  assign setup = age_q == AgeW'(ReplayLatency - 1);
  assign first = active_q && arrival_q == '0;
  assign last  = active_q && 32'(arrival_q) == SlotCycles - 1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q     <= AgeW'(AgeMax);
      active_q  <= 1'b0;
      arrival_q <= '0;
    end else begin
      if (win_route_i.start) begin
        age_q <= AgeW'(1);
      end else if (age_q != AgeW'(AgeMax)) begin
        age_q <= age_q + AgeW'(1);
      end
      if (setup) begin
        active_q  <= 1'b1;
        arrival_q <= '0;
      end else if (active_q) begin
        active_q  <= !last;
        arrival_q <= arrival_q + CycleW'(1);
      end
    end
  end

  logic [PickW-1:0] pick;

`ifdef FORMAL
  assign pick = pick_i;
`else
  logic [PickW-1:0] random_pick_q;

  always_ff @(posedge clk_i) begin
    random_pick_q <= {
      1'b1,
      LinkIdxW'($urandom_range(0, NumLinks - 1)),
      CycleW'($urandom_range(0, SlotCycles - 1)),
      MemIdxW'($urandom_range(0, NumMemories - 1))
    };
  end

  assign pick = random_pick_q;
`endif

  always_ff @(posedge clk_i) begin
    if (win_route_i.start) begin
      next_number_q <= win_route_i.desc.number;
      next_edge_q   <= edge_band_i[win_route_i.desc.bank];
      next_band_q   <= z_band_i[win_route_i.desc.bank];
      next_pick_q   <= pick;
    end
    if (setup) begin
      number_q <= next_number_q;
      edge_q   <= next_edge_q;
      band_q   <= next_band_q;
    end
  end

  // destination memories of every stub, from the routing rules
  logic  [NumLinks-1:0][NumMemories-1:0] select;
  logic  [NumLinks-1:0][NumMemories-1:0] select_primary;
  logic  [NumLinks-1:0][NumMemories-1:0] select_lower;
  logic  [NumLinks-1:0][NumMemories-1:0] select_upper;
  logic  [NumLinks-1:0]                  unrouted;
  stub_t                                 stored         [NumLinks][NumMemories];

  always_comb begin
    for (int l = 0; l < NumLinks; l++) begin
      stub_word_t                  stub;
      logic        [  RegionW-1:0] home;
      logic        [PhiLocalW-1:0] local_phi;
      logic signed [         ZW:0] z;
      logic signed [         ZW:0] band;
      logic                        below;
      logic                        above;
      logic                        minus;
      logic                        plus;

      stub        = replay_stub_i[l];
      home        = stub.phi[PhiW-1:PhiLocalW];
      local_phi   = stub.phi[PhiLocalW-1:0];
      z           = (ZW + 1)'($signed(stub.z));
      band        = signed'({2'b00, band_q});
      below       = local_phi < PhiLocalW'(edge_q);
      above       = {1'b0, local_phi} >= (PhiLocalW + 1)'(LocalRange) - (PhiLocalW + 1)'(edge_q);
      minus       = z < band;
      plus        = z >= -band;
      unrouted[l] = active_q && replay_valid_i[l] && 32'(stub.layer) >= NumLayers;

      for (int m = 0; m < NumMemories; m++) begin
        logic [RegionW-1:0] region;
        logic [LayerW:0] index;
        logic home_hit;
        logic below_hit;
        logic above_hit;
        logic index_hit;
        logic [PhiStoredW-1:0] phi;

        region    = RegionW'(m / MemsPerRegion);
        index     = (LayerW + 1)'(m % MemsPerRegion);
        home_hit  = home == region;
        below_hit = below && home - RegionW'(1) == region;
        above_hit = above && home + RegionW'(1) == region;
        if (32'(stub.layer) < SplitLayers) begin
          index_hit = (index == {stub.layer, 1'b0} && minus)
                      || (index == {stub.layer, 1'b1} && plus);
        end else if (32'(stub.layer) < NumLayers) begin
          index_hit = index == {1'b0, stub.layer} + (LayerW + 1)'(SplitIndexBase);
        end else begin
          index_hit = 1'b0;
        end
        select[l][m] = active_q && replay_valid_i[l] && (home_hit || below_hit || above_hit)
                       && index_hit;
        select_primary[l][m] = select[l][m] && home_hit;
        select_lower[l][m] = select[l][m] && !home_hit && above_hit;
        select_upper[l][m] = select[l][m] && !home_hit && below_hit;

        if (home_hit) begin
          phi = PhiStoredW'(local_phi);
        end else if (below_hit) begin
          phi = PhiStoredW'(local_phi) + PhiStoredW'(LocalRange);
        end else begin
          phi = PhiStoredW'(local_phi) - PhiStoredW'(LocalRange);
        end
        stored[l][m] = '{
            phi: phi,
            z: stub.z,
            r: stub.r,
            bend: stub.bend,
            origin: '{link: LinkW'(l), cycle: arrival_q},
            primary: home_hit
        };
      end
    end
  end

  // copies offered, refused and accepted in the event being replayed
  logic [     CopyW-1:0] offered_q    [NumMemories];
  logic [     CopyW-1:0] port_q       [NumMemories];
  logic [     CopyW-1:0] budget_q     [NumMemories];
  logic [    CountW-1:0] accepted_q   [NumMemories];
  logic [    CountW-1:0] lower_q      [NumMemories];
  logic [    CountW-1:0] upper_q      [NumMemories];
  logic [     CopyW-1:0] offered_d    [NumMemories];
  logic [     CopyW-1:0] port_d       [NumMemories];
  logic [     CopyW-1:0] budget_d     [NumMemories];
  logic [    CountW-1:0] accepted_d   [NumMemories];
  logic [    CountW-1:0] lower_d      [NumMemories];
  logic [    CountW-1:0] upper_d      [NumMemories];
  logic [    CountW-1:0] accepted_base[NumMemories];
  logic [    CountW-1:0] lower_base   [NumMemories];
  logic [    CountW-1:0] upper_base   [NumMemories];
  logic [LinkCountW-1:0] primary_kept [NumMemories];
  logic [LinkCountW-1:0] lower_kept   [NumMemories];
  logic [    CountW-1:0] lower_ports  [NumMemories];
  logic [    CountW-1:0] upper_ports  [NumMemories];
  logic [     CopyW-1:0] unrouted_q;
  logic [     CopyW-1:0] unrouted_d;

  // primary copies take the ports first, the lower band the odd one of those left
  always_comb begin
    for (int m = 0; m < NumMemories; m++) begin
      int unsigned primaries;
      int unsigned lowers;
      int unsigned uppers;
      int unsigned free;
      int unsigned primary_taken;
      int unsigned lower_taken;
      int unsigned upper_taken;
      int unsigned primary_stored;
      int unsigned lower_stored;
      int unsigned upper_stored;
      int unsigned room;
      int unsigned band_room;

      primaries = 0;
      lowers    = 0;
      uppers    = 0;
      for (int l = 0; l < NumLinks; l++) begin
        primaries += 32'(select_primary[l][m]);
        lowers += 32'(select_lower[l][m]);
        uppers += 32'(select_upper[l][m]);
      end
      primary_taken = (primaries > PortLimit) ? PortLimit : primaries;
      free = PortLimit - primary_taken;
      lower_ports[m] = CountW'((free + 1) / 2);
      upper_ports[m] = CountW'(free / 2);
      lower_taken = (lowers > 32'(lower_ports[m])) ? 32'(lower_ports[m]) : lowers;
      upper_taken = (uppers > 32'(upper_ports[m])) ? 32'(upper_ports[m]) : uppers;
      accepted_base[m] = first ? '0 : accepted_q[m];
      lower_base[m] = first ? '0 : lower_q[m];
      upper_base[m] = first ? '0 : upper_q[m];

      room = MemDepth - 32'(accepted_base[m]);
      primary_stored = (primary_taken > room) ? room : primary_taken;
      room = room - primary_stored;
      band_room = BandLimit - 32'(lower_base[m]);
      band_room = (band_room > room) ? room : band_room;
      lower_stored = (lower_taken > band_room) ? band_room : lower_taken;
      room = room - lower_stored;
      band_room = BandLimit - 32'(upper_base[m]);
      band_room = (band_room > room) ? room : band_room;
      upper_stored = (upper_taken > band_room) ? band_room : upper_taken;
      primary_kept[m] = LinkCountW'(primary_stored);
      lower_kept[m] = LinkCountW'(lower_stored);

      offered_d[m] = (first ? '0 : offered_q[m]) + CopyW'(primaries + lowers + uppers);
      port_d[m] = (first ? '0 : port_q[m]) + CopyW'(primaries + lowers + uppers - primary_taken
                                                    - lower_taken - upper_taken);
      budget_d[m] = (first ? '0 : budget_q[m]) + CopyW'(primary_taken + lower_taken + upper_taken)
                    - CopyW'(primary_stored + lower_stored + upper_stored);
      accepted_d[m] = accepted_base[m] + CountW'(primary_stored + lower_stored + upper_stored);
      lower_d[m] = lower_base[m] + CountW'(lower_stored);
      upper_d[m] = upper_base[m] + CountW'(upper_stored);
    end
    unrouted_d = (first ? '0 : unrouted_q) + CopyW'($countones(unrouted));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unrouted_q <= '0;
      for (int m = 0; m < NumMemories; m++) begin
        offered_q[m]  <= '0;
        port_q[m]     <= '0;
        budget_q[m]   <= '0;
        accepted_q[m] <= '0;
        lower_q[m]    <= '0;
        upper_q[m]    <= '0;
      end
    end else if (active_q) begin
      unrouted_q <= unrouted_d;
      offered_q  <= offered_d;
      port_q     <= port_d;
      budget_q   <= budget_d;
      accepted_q <= accepted_d;
      lower_q    <= lower_d;
      upper_q    <= upper_d;
    end
  end

  // totals of the last replayed event, held until its counts and report are out
  logic              count_due_q;
  logic              report_due_q;
  logic [  AgeW-1:0] due_age_q;
  logic [  EvtW-1:0] held_number_q;
  logic [ CopyW-1:0] held_offered_q  [NumMemories];
  logic [ CopyW-1:0] held_port_q     [NumMemories];
  logic [ CopyW-1:0] held_budget_q   [NumMemories];
  logic [CountW-1:0] held_accepted_q [NumMemories];
  logic [ CopyW-1:0] held_unrouted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_due_q  <= 1'b0;
      report_due_q <= 1'b0;
      due_age_q    <= '0;
    end else begin
      if (last) begin
        count_due_q <= 1'b1;
        due_age_q   <= '0;
      end else if (due_age_q != AgeW'(AgeMax)) begin
        due_age_q <= due_age_q + AgeW'(1);
      end
      if (mem_cnt_valid_o) begin
        count_due_q  <= 1'b0;
        report_due_q <= 1'b1;
      end
      if (rpt_valid_o) begin
        report_due_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (last) begin
      held_number_q   <= number_q;
      held_offered_q  <= offered_d;
      held_port_q     <= port_d;
      held_budget_q   <= budget_d;
      held_accepted_q <= accepted_d;
      held_unrouted_q <= unrouted_d;
    end
  end

  function automatic logic [CountW-1:0] address(logic [RowW-1:0] row, int unsigned bank);
    return CountW'({row, BankW'(bank)});
  endfunction

  // writes, counted against the event whose counts are due, or else the one being replayed
  logic                   out_event;
  logic [       EvtW-1:0] out_number;
  logic                   any_write;
  logic [NumMemories-1:0] mem_write;
  logic [WriteCountW-1:0] writes_now     [NumMemories];
  logic [     CountW-1:0] offset         [NumMemories] [MemBanks];
  logic [NumMemories-1:0] next_free;
  logic [     CountW-1:0] written_q      [NumMemories];
  logic [     CountW-1:0] written_final_q[NumMemories];

  assign out_event  = count_due_q || active_q;
  assign out_number = count_due_q ? held_number_q : number_q;

  always_comb begin
    for (int m = 0; m < NumMemories; m++) begin
      writes_now[m] = '0;
      for (int b = 0; b < MemBanks; b++) begin
        writes_now[m] += WriteCountW'(mem_wr_o[m][b].en);
      end
      mem_write[m] = writes_now[m] != '0;
    end
    any_write = |mem_write;
  end

  always_comb begin
    for (int m = 0; m < NumMemories; m++) begin
      next_free[m] = 1'b1;
      for (int b = 0; b < MemBanks; b++) begin
        offset[m][b] = address(mem_wr_o[m][b].row, b) - written_q[m];
        if (mem_wr_o[m][b].en && 32'(offset[m][b]) >= 32'(writes_now[m])) begin
          next_free[m] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int m = 0; m < NumMemories; m++) begin
        written_q[m]       <= '0;
        written_final_q[m] <= '0;
      end
    end else begin
      for (int m = 0; m < NumMemories; m++) begin
        if (mem_cnt_valid_o) begin
          written_q[m]       <= '0;
          written_final_q[m] <= written_q[m] + CountW'(writes_now[m]);
        end else begin
          written_q[m] <= written_q[m] + CountW'(writes_now[m]);
        end
      end
    end
  end

  // one copy followed from its arrival to its address
  follow_e                  follow_q;
  logic    [  LinkIdxW-1:0] follow_link_q;
  logic    [    CycleW-1:0] follow_cycle_q;
  logic    [   MemIdxW-1:0] follow_mem_q;
  logic                     follow_offered_q;
  logic                     follow_accepted_q;
  logic    [    CountW-1:0] follow_addr_q;
  stub_t                    follow_data_q;
  logic                     follow_written_q;
  logic                     follow_out;
  logic                     follow_armed;
  logic                     follow_arrives;
  logic                     follow_hit;
  logic    [LinkCountW-1:0] follow_rank;
  logic                     follow_lower;
  logic                     follow_upper;
  logic                     follow_other_full;
  logic                     follow_other_full_q;
  logic                     follow_lower_q;
  logic    [    CountW-1:0] follow_addr;
  logic                     follow_accepted;
  logic    [  MemBanks-1:0] follow_match;
  logic    [  MemBanks-1:0] follow_origin;
  stub_t                    follow_stored;
  mem_wr_t                  follow_write        [MemBanks];

  assign follow_out = (follow_q == FOLLOW_INPUT && !count_due_q) || follow_q == FOLLOW_CLOSE;
  assign follow_armed = follow_q != FOLLOW_IDLE && follow_offered_q && follow_accepted_q;
  assign follow_arrives = follow_q == FOLLOW_INPUT && active_q && arrival_q == follow_cycle_q;

  // the followed link and memory are picked by loops, an index would make a memory
  always_comb begin
    logic [CountW-1:0] base;
    logic [CountW-1:0] ahead;
    logic [CountW-1:0] ports;
    logic [CountW-1:0] band_base;
    logic              primary;

    follow_hit        = 1'b0;
    follow_rank       = '0;
    follow_stored     = '0;
    follow_lower      = 1'b0;
    follow_upper      = 1'b0;
    follow_other_full = 1'b0;
    base              = '0;
    ahead             = '0;
    ports             = '0;
    band_base         = '0;
    primary           = 1'b0;
    for (int m = 0; m < NumMemories; m++) begin
      if (MemIdxW'(m) == follow_mem_q) begin
        for (int l = 0; l < NumLinks; l++) begin
          if (LinkIdxW'(l) == follow_link_q) begin
            follow_hit    = select[l][m];
            follow_stored = stored[l][m];
            primary       = select_primary[l][m];
            follow_lower  = select_lower[l][m];
            follow_upper  = select_upper[l][m];
          end
        end
        for (int l = 0; l < NumLinks; l++) begin
          if (LinkIdxW'(l) < follow_link_q) begin
            follow_rank += LinkCountW'((primary && select_primary[l][m])
                                       || (follow_lower && select_lower[l][m])
                                       || (follow_upper && select_upper[l][m]));
          end
        end
        base = accepted_base[m];
        if (primary) begin
          ports = CountW'(PortLimit);
        end else if (follow_lower) begin
          ahead             = CountW'(primary_kept[m]);
          ports             = lower_ports[m];
          band_base         = lower_base[m];
          follow_other_full = 32'(upper_base[m]) == BandLimit;
        end else begin
          ahead             = CountW'(primary_kept[m]) + CountW'(lower_kept[m]);
          ports             = upper_ports[m];
          band_base         = upper_base[m];
          follow_other_full = 32'(lower_base[m]) == BandLimit;
        end
      end
    end
    follow_addr = base + ahead + CountW'(follow_rank);
    follow_accepted = follow_hit && 32'(follow_rank) < 32'(ports)
                      && 32'(base) + 32'(ahead) + 32'(follow_rank) < MemDepth
                      && (primary || 32'(band_base) + 32'(follow_rank) < BandLimit);

    for (int b = 0; b < MemBanks; b++) begin
      follow_write[b] = '0;
      for (int m = 0; m < NumMemories; m++) begin
        if (MemIdxW'(m) == follow_mem_q) begin
          follow_write[b] = mem_wr_o[m][b];
        end
      end
      follow_match[b] = follow_write[b].en && follow_out && follow_armed &&
          address(follow_write[b].row, b) == follow_addr_q;
      follow_origin[b] = follow_write[b].en && follow_out
                         && follow_write[b].data.origin.link == LinkW'(follow_link_q)
                         && follow_write[b].data.origin.cycle == follow_cycle_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      follow_q          <= FOLLOW_IDLE;
      follow_offered_q  <= 1'b0;
      follow_accepted_q <= 1'b0;
      follow_written_q  <= 1'b0;
    end else begin
      if (follow_q == FOLLOW_IDLE && setup && next_pick_q[PickW-1]) begin
        follow_q          <= FOLLOW_INPUT;
        follow_offered_q  <= 1'b0;
        follow_accepted_q <= 1'b0;
        follow_written_q  <= 1'b0;
      end else if (follow_q == FOLLOW_INPUT && last) begin
        follow_q <= FOLLOW_CLOSE;
      end else if (follow_q == FOLLOW_CLOSE && mem_cnt_valid_o) begin
        follow_q <= FOLLOW_IDLE;
      end
      if (follow_arrives) begin
        follow_offered_q  <= follow_hit;
        follow_accepted_q <= follow_accepted;
        follow_written_q  <= 1'b0;
      end else if (|follow_match) begin
        follow_written_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (follow_q == FOLLOW_IDLE && setup) begin
      {follow_link_q, follow_cycle_q, follow_mem_q} <= next_pick_q[PickW-2:0];
    end
    if (follow_arrives) begin
      follow_addr_q       <= follow_addr;
      follow_data_q       <= follow_stored;
      follow_lower_q      <= follow_lower;
      follow_other_full_q <= follow_other_full;
    end
  end

  // environment
  `GCT_FORMAL_ASSUME(start_once_per_slot, win_route_i.start, 32'(age_q) >= SlotCycles)
  `GCT_FORMAL_ASSUME(replay_in_window, replay_valid_i != '0, active_q)
  `GCT_FORMAL_ASSUME(replay_cycle_in_step, active_q, replay_cycle_i == arrival_q)

  `GCT_FORMAL_COVER(start_back_to_back, win_route_i.start && 32'(age_q) == SlotCycles)
  `GCT_FORMAL_COVER(replay_last_cycle, last && replay_valid_i[NumLinks-1])

  // writes
  `GCT_FORMAL_ASSERT(write_in_event, any_write, out_event)
  `GCT_FORMAL_ASSERT(write_page, any_write, mem_wr_page_o == out_number[PageW-1:0])

  for (genvar m = 0; m < NumMemories; m++) begin : g_memory
    `GCT_FORMAL_ASSERT(write_next_free, mem_write[m], next_free[m])
    `GCT_FORMAL_ASSERT(count_closed_form, mem_cnt_valid_o,
                       mem_cnt_o[m] == held_accepted_q[m]
                       && written_q[m] + CountW'(writes_now[m]) == held_accepted_q[m])
    `GCT_FORMAL_ASSERT(refusals_closed_form, rpt_valid_o,
                       32'(rpt_port_trunc_o[m]) == 32'(held_port_q[m])
                       && 32'(rpt_budget_trunc_o[m]) == 32'(held_budget_q[m]))
    `GCT_FORMAL_ASSERT(copies_conserved, rpt_valid_o,
                       32'(written_final_q[m]) + 32'(rpt_port_trunc_o[m])
                       + 32'(rpt_budget_trunc_o[m]) == 32'(held_offered_q[m]))
  end

  // counts and report
  `GCT_FORMAL_ASSERT(count_after_replay, mem_cnt_valid_o, count_due_q)
  `GCT_FORMAL_ASSERT(count_page, mem_cnt_valid_o, mem_wr_page_o == held_number_q[PageW-1:0])
  `GCT_FORMAL_ASSERT(count_in_time, count_due_q, 32'(due_age_q) < CountBound)
  `GCT_FORMAL_ASSERT(report_after_count, rpt_valid_o, report_due_q)
  `GCT_FORMAL_ASSERT(report_in_time, report_due_q, 32'(due_age_q) < CountBound)
  `GCT_FORMAL_ASSERT(report_event, rpt_valid_o,
                     rpt_event_o == held_number_q && 32'(rpt_unrouted_o) == 32'(held_unrouted_q))

  // followed copy
  for (genvar b = 0; b < MemBanks; b++) begin : g_follow
    `GCT_FORMAL_ASSERT(follow_data, follow_match[b], follow_write[b].data == follow_data_q)
    `GCT_FORMAL_ASSERT(follow_origin_once, follow_origin[b], follow_match[b])
  end
  `GCT_FORMAL_ASSERT(follow_written, follow_q == FOLLOW_CLOSE && mem_cnt_valid_o,
                     !follow_armed || follow_written_q || |follow_match)

  logic follow_closed_refused;

  assign follow_closed_refused = follow_q == FOLLOW_CLOSE && mem_cnt_valid_o && follow_offered_q
                                 && !follow_accepted_q;

  `GCT_FORMAL_COVER(budget_refused, rpt_valid_o && rpt_budget_trunc_o[0] != '0)
  `GCT_FORMAL_COVER(
      band_refused,
      rpt_valid_o && rpt_budget_trunc_o[0] != '0 && 32'(held_accepted_q[0]) < MemDepth)
  `GCT_FORMAL_COVER(
      follow_stored_last,
      |follow_match && follow_addr_q == CountW'(MemDepth - 1) && !follow_data_q.primary)
  `GCT_FORMAL_COVER(follow_refused, follow_closed_refused)
  `GCT_FORMAL_COVER(
      follow_band_refused,
      follow_closed_refused && !follow_data_q.primary && 32'(follow_addr_q) < MemDepth)

  // a copy of one band stored after the other band of its memory reached its limit
  `GCT_FORMAL_COVER(follow_lower_past_upper, |follow_match && follow_lower_q && follow_other_full_q)
  `GCT_FORMAL_COVER(
      follow_upper_past_lower,
      |follow_match && !follow_lower_q && !follow_data_q.primary && follow_other_full_q)

endmodule
