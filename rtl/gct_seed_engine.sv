`include "gct_assert.svh"

module gct_seed_engine
  import gct_pkg::*;
#(
    parameter int unsigned SeedType = 0
) (
    input  logic                       clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertion macros sample the reset through disable iff
    input  logic                       rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                       start_i,
    input  logic                       bank_i,
    input  seed_cuts_t  [         1:0] cuts_i,
    input  const_wr_t                  const_wr_i,
    input  mem_stream_t                inner_i,
    input  mem_stream_t                outer_i,
    output logic                       wr_valid_o,
    output logic        [SeedIdxW-1:0] wr_index_o,
    output seed_t                      wr_seed_o,
    // pair of two primary copies
    output logic                       wr_primary_o,
    output logic                       done_o,
    output logic        [  TruncW-1:0] pair_trunc_o,
    output logic        [  TruncW-1:0] sbuf_trunc_o
);

  localparam int unsigned PhaseW = $clog2(SlotCycles);
  localparam int unsigned BankW = $clog2(MemBanks);
  localparam int unsigned PtrW = AddrW + 1;
  localparam int unsigned DiffW = PhiStoredW + 2;
  localparam int unsigned RankW = $clog2(BandLimit);

  // cycles after the window start
  localparam int unsigned LoadLast = MemReadLatency + MemRows - 1;
  localparam int unsigned FetchFirst = LoadLast + 1;
  localparam int unsigned FetchLast = FetchFirst + MemDepth - 1;
  localparam int unsigned ProbeFirst = FetchFirst + 1;
  localparam int unsigned IssueBase = FetchFirst + 2;
  localparam int unsigned IssueLast = IssueBase + PairLastIssue;
  localparam int unsigned ReplayLast = IssueLast - 2;
  localparam int unsigned CalcLatency = 8;
  localparam int unsigned DoneCycle = IssueLast + CalcLatency + 3;
  localparam int unsigned ReportBy = WinMatch - WinSeed - ReadLatency;

  // the match unit still reads the previous seeds of this page early in the window
  localparam int unsigned PageHold = 16;

  function automatic logic in_window(input logic signed [DiffW-1:0] diff,
                                     input logic [WindowW-1:0] limit);
    logic signed [DiffW-1:0] bound;
    bound = $signed(DiffW'(limit));
    return (diff <= bound) && (diff >= -bound);
  endfunction

  // log-depth prefix or, bit j set when any bit at or below j is set
  function automatic logic [MemDepth-1:0] prefix_or(input logic [MemDepth-1:0] bits);
    logic [MemDepth-1:0] acc;
    acc = bits;
    for (int step = 1; step < MemDepth; step = step * 2) begin
      acc = acc | (acc << step);
    end
    return acc;
  endfunction

  function automatic logic [AddrW-1:0] encode(input logic [MemDepth-1:0] onehot);
    logic [AddrW-1:0] position;
    position = '0;
    for (int j = 0; j < MemDepth; j++) begin
      if (onehot[j]) begin
        position = position | AddrW'(j);
      end
    end
    return position;
  endfunction

  // adder tree, five levels deep
  function automatic logic [AddrW:0] popcount(input logic [MemDepth-1:0] bits);
    logic [AddrW:0] level[MemDepth];
    for (int j = 0; j < MemDepth; j++) begin
      level[j] = (AddrW + 1)'(bits[j]);
    end
    for (int width = MemDepth / 2; width > 0; width = width / 2) begin
      for (int j = 0; j < width; j++) begin
        level[j] = level[2*j] + level[2*j+1];
      end
    end
    return level[0];
  endfunction

  // window sequencing
  logic              active_q;
  logic [PhaseW-1:0] cycle_q;
  logic              bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      cycle_q  <= '0;
      bank_q   <= 1'b0;
    end else if (start_i) begin
      active_q <= 1'b1;
      cycle_q  <= PhaseW'(1);
      bank_q   <= bank_i;
    end else if (active_q) begin
      active_q <= cycle_q != PhaseW'(DoneCycle);
      cycle_q  <= cycle_q + 1'b1;
    end
  end

  // constants of this seed type
  // The pair windows are registered, because the window test and the stored masks behind it
  // leave no room for the input delay. The bank of an event is not written while its engines
  // read it, and the first probe comes ten cycles after the bank is taken.
  logic [ WindowW-1:0] pair_dphi_q;
  logic [ WindowW-1:0] pair_dz_q;
  logic [GapBaseW-1:0] gap_base;
  logic [    CutW-1:0] rinv_max;
  logic [    CutW-1:0] z0_max;

  always_ff @(posedge clk_i) begin
    pair_dphi_q <= cuts_i[bank_q].pair_dphi;
    pair_dz_q   <= cuts_i[bank_q].pair_dz;
  end

  assign gap_base = cuts_i[bank_q].gap_base;
  assign rinv_max = cuts_i[bank_q].rinv_max;
  assign z0_max   = cuts_i[bank_q].z0_max;

  // page load
  logic                         loading;
  logic        [    CountW-1:0] inner_count_q;
  logic signed [PhiStoredW-1:0] inner_phi_q    [MemDepth];
  logic signed [        ZW-1:0] inner_z_q      [MemDepth];
  logic        [   RadiusW-1:0] inner_r_q      [MemDepth];
  // read by the assertions only, so synthesis removes them
  logic                         inner_primary_q[MemDepth];
  logic                         inner_upper_q  [MemDepth];
  logic signed [PhiStoredW-1:0] outer_phi_q    [MemDepth];
  logic signed [        ZW-1:0] outer_z_q      [MemDepth];
  logic        [   RadiusW-1:0] outer_r_q      [MemDepth];

  assign loading = active_q && cycle_q <= PhaseW'(LoadLast);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inner_count_q <= '0;
    end else if (start_i) begin
      inner_count_q <= '0;
    end else if (loading && inner_i.valid) begin
      inner_count_q <= inner_i.count;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int b = 0; b < MemBanks; b++) begin
      if (loading && inner_i.valid) begin
        inner_phi_q[{inner_i.row, BankW'(b)}] <= inner_i.entry[b].phi;
        inner_z_q[{inner_i.row, BankW'(b)}] <= inner_i.entry[b].z;
        inner_r_q[{inner_i.row, BankW'(b)}] <= inner_i.entry[b].r;
        inner_primary_q[{inner_i.row, BankW'(b)}] <= inner_i.entry[b].primary;
        inner_upper_q[{inner_i.row, BankW'(b)}] <= upper_band(inner_i.entry[b]);
      end
      if (loading && outer_i.valid) begin
        outer_phi_q[{outer_i.row, BankW'(b)}] <= outer_i.entry[b].phi;
        outer_z_q[{outer_i.row, BankW'(b)}]   <= outer_i.entry[b].z;
        outer_r_q[{outer_i.row, BankW'(b)}]   <= outer_i.entry[b].r;
      end
    end
  end

  // outer copy classes and upper-band ranks
  // Lower-band copies are in neither mask, so no pair is formed on them. The rank of an
  // upper-band outer copy counts the upper-band copies below it. The router stores at most four
  // of them in a memory, so the hits on them fit in four bits.
  logic [MemBanks-1:0] outer_stored;
  logic [MemBanks-1:0] outer_row_primary;
  logic [MemBanks-1:0] outer_row_upper;
  logic [  CountW-1:0] outer_row_rank    [MemBanks];
  logic [  CountW-1:0] upper_seen_q;
  logic [MemDepth-1:0] outer_primary_q;
  logic [MemDepth-1:0] outer_upper_q;
  logic [   RankW-1:0] outer_rank_q      [MemDepth];

  always_comb begin
    for (int b = 0; b < MemBanks; b++) begin
      outer_stored[b]      = CountW'({outer_i.row, BankW'(b)}) < outer_i.count;
      outer_row_primary[b] = outer_stored[b] && outer_i.entry[b].primary;
      outer_row_upper[b]   = outer_stored[b] && upper_band(outer_i.entry[b]);
    end
    outer_row_rank[0] = upper_seen_q;
    for (int b = 1; b < MemBanks; b++) begin
      outer_row_rank[b] = outer_row_rank[b-1] + CountW'(outer_row_upper[b-1]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upper_seen_q    <= '0;
      outer_primary_q <= '0;
      outer_upper_q   <= '0;
    end else if (start_i) begin
      upper_seen_q    <= '0;
      outer_primary_q <= '0;
      outer_upper_q   <= '0;
    end else if (loading && outer_i.valid) begin
      upper_seen_q <= outer_row_rank[MemBanks-1] + CountW'(outer_row_upper[MemBanks-1]);
      outer_primary_q[{outer_i.row, BankW'(0)}+:MemBanks] <= outer_row_primary;
      outer_upper_q[{outer_i.row, BankW'(0)}+:MemBanks] <= outer_row_upper;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int b = 0; b < MemBanks; b++) begin
      if (loading && outer_i.valid) begin
        outer_rank_q[{outer_i.row, BankW'(b)}] <= outer_row_rank[b][RankW-1:0];
      end
    end
  end

  // inner stub fetch, one per cycle, primary copies first and then the upper band
  logic                         fetching;
  logic        [  MemBanks-1:0] row_stored;
  logic        [  MemBanks-1:0] row_primary;
  logic        [  MemBanks-1:0] row_upper;
  logic        [  MemDepth-1:0] primary_left_q;
  logic        [  MemDepth-1:0] upper_left_q;
  logic        [  MemDepth-1:0] primary_pick;
  logic        [  MemDepth-1:0] upper_pick;
  logic        [  MemDepth-1:0] fetch_pick;
  logic        [     AddrW-1:0] fetch_addr;
  logic                         fetch_valid;
  logic                         probe_valid_q;
  logic                         probe_primary_q;
  logic        [     AddrW-1:0] probe_addr_q;
  logic signed [PhiStoredW-1:0] probe_phi_q;
  logic signed [        ZW-1:0] probe_z_q;

  assign fetching = active_q && cycle_q >= PhaseW'(FetchFirst) && cycle_q <= PhaseW'(FetchLast);
  assign primary_pick = primary_left_q & ~(prefix_or(primary_left_q) << 1);
  assign upper_pick = upper_left_q & ~(prefix_or(upper_left_q) << 1);
  assign fetch_pick = primary_left_q != '0 ? primary_pick : upper_pick;
  assign fetch_addr = encode(fetch_pick);
  assign fetch_valid = fetching && (primary_left_q | upper_left_q) != '0;

  always_comb begin
    for (int b = 0; b < MemBanks; b++) begin
      row_stored[b]  = CountW'({inner_i.row, BankW'(b)}) < inner_i.count;
      row_primary[b] = row_stored[b] && inner_i.entry[b].primary;
      row_upper[b]   = row_stored[b] && upper_band(inner_i.entry[b]);
    end
  end

  // The masks of the copies still to fetch fill row by row during the load, and the upper-band
  // mask is taken only once the primary one is empty. The n-th fetched copy is therefore
  // probed in cycle FetchFirst + n. A copy is in one mask only, so the pick clears both, and a
  // lower-band copy is in neither and takes no visit.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      primary_left_q <= '0;
      upper_left_q   <= '0;
    end else if (start_i) begin
      primary_left_q <= '0;
      upper_left_q   <= '0;
    end else if (loading && inner_i.valid) begin
      primary_left_q[{inner_i.row, BankW'(0)}+:MemBanks] <= row_primary;
      upper_left_q[{inner_i.row, BankW'(0)}+:MemBanks]   <= row_upper;
    end else if (fetching) begin
      primary_left_q <= primary_left_q & ~fetch_pick;
      upper_left_q   <= upper_left_q & ~fetch_pick;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      probe_valid_q   <= 1'b0;
      probe_primary_q <= 1'b0;
    end else begin
      probe_valid_q   <= fetch_valid;
      probe_primary_q <= primary_left_q != '0;
    end
  end

  always_ff @(posedge clk_i) begin
    probe_addr_q <= fetch_addr;
    probe_phi_q  <= inner_phi_q[fetch_addr];
    probe_z_q    <= inner_z_q[fetch_addr];
  end

  // compare against every primary and upper-band outer entry
  logic [ MemDepth-1:0] hit;
  logic [BandLimit-1:0] hit_upper;
  logic                 store;

  assign store = probe_valid_q && probe_primary_q;

  always_comb begin
    for (int j = 0; j < MemDepth; j++) begin
      hit[j] = probe_valid_q && (outer_primary_q[j] || outer_upper_q[j]) &&
          in_window(DiffW'(outer_phi_q[j]) - DiffW'(probe_phi_q), pair_dphi_q) &&
          in_window(DiffW'(outer_z_q[j]) - DiffW'(probe_z_q), pair_dz_q);
    end
    for (int k = 0; k < BandLimit; k++) begin
      logic [MemDepth-1:0] at_rank;
      for (int j = 0; j < MemDepth; j++) begin
        at_rank[j] = outer_upper_q[j] && outer_rank_q[j] == RankW'(k);
      end
      hit_upper[k] = (hit & at_rank) != '0;
    end
  end

  // hits of the primary inner copies on the upper-band outer copies
  // A stored mask is written from the probe itself rather than from its registered hit, so the
  // last primary copy is in place for a replay that follows its probe directly, which happens
  // when there is no upper-band inner copy.
  logic [BandLimit-1:0] stored_q      [MemDepth];
  logic [ MemDepth-1:0] stored_left_q;

  always_ff @(posedge clk_i) begin
    if (store) begin
      stored_q[probe_addr_q] <= hit_upper;
    end
  end

  // replay of the stored masks, one visit per cycle straight after the last probe
  logic                 replay;
  logic [ MemDepth-1:0] replay_pick;
  logic [    AddrW-1:0] replay_addr;
  logic [BandLimit-1:0] replay_stored;
  logic [ MemDepth-1:0] replay_mask;

  assign replay = active_q && cycle_q >= PhaseW'(ProbeFirst) && cycle_q <= PhaseW'(ReplayLast) &&
      !probe_valid_q && stored_left_q != '0;
  assign replay_pick = stored_left_q & ~(prefix_or(stored_left_q) << 1);
  assign replay_addr = encode(replay_pick);

  always_comb begin
    replay_stored = '0;
    for (int a = 0; a < MemDepth; a++) begin
      replay_stored = replay_stored | (replay_pick[a] ? stored_q[a] : '0);
    end
    for (int j = 0; j < MemDepth; j++) begin
      replay_mask[j] = outer_upper_q[j] && replay_stored[outer_rank_q[j]];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stored_left_q <= '0;
    end else if (start_i) begin
      stored_left_q <= '0;
    end else begin
      if (replay) begin
        stored_left_q <= stored_left_q & ~replay_pick;
      end
      if (store) begin
        stored_left_q[probe_addr_q] <= hit_upper != '0;
      end
    end
  end

  // visit masks
  // A probe of a primary copy keeps its full hit for the pair total, and its queue entry takes
  // the primary outer copies only.
  logic [MemDepth-1:0] mask_q;
  logic [   AddrW-1:0] mask_addr_q;
  logic                mask_primary_q;
  logic                mask_probe_q;
  logic [MemDepth-1:0] queue_mask;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q         <= '0;
      mask_primary_q <= 1'b0;
      mask_probe_q   <= 1'b0;
    end else begin
      mask_q         <= replay ? replay_mask : hit;
      mask_primary_q <= store;
      mask_probe_q   <= probe_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    mask_addr_q <= replay ? replay_addr : probe_addr_q;
  end

  assign queue_mask = mask_primary_q ? mask_q & outer_primary_q : mask_q;

  // compatible pair total
  logic [   AddrW:0] pop_q;
  logic [TruncW-1:0] total_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_q   <= '0;
      total_q <= '0;
    end else begin
      pop_q <= mask_probe_q ? popcount(mask_q) : '0;
      if (start_i) begin
        total_q <= '0;
      end else begin
        total_q <= total_q + TruncW'(pop_q);
      end
    end
  end

  // mask queue
  // Only non-empty masks are queued, so the head always holds an issuable pair and the
  // issue cycles follow the deadline recurrence with no bubble between visits. A mask that
  // finds the queue full is dropped, because the 32 entries ahead of it take the issue slots
  // up to the deadline.
  logic [MemDepth-1:0] queue_mask_q   [MemDepth];
  logic [   AddrW-1:0] queue_addr_q   [MemDepth];
  logic                queue_primary_q[MemDepth];
  logic [    PtrW-1:0] head_q;
  logic [    PtrW-1:0] tail_q;
  logic                offer;
  logic                full;
  logic                push;
  logic                issue;
  logic [MemDepth-1:0] head_mask;
  logic [MemDepth-1:0] below;
  logic [MemDepth-1:0] pick;
  logic [MemDepth-1:0] rest;

  assign offer     = queue_mask != '0;
  assign full      = tail_q == {~head_q[AddrW], head_q[AddrW-1:0]};
  assign push      = offer && !full;
  assign head_mask = queue_mask_q[head_q[AddrW-1:0]];
  assign below     = prefix_or(head_mask) << 1;
  assign pick      = head_mask & ~below;
  assign rest      = head_mask & below;
  assign issue     = active_q && head_q != tail_q && cycle_q <= PhaseW'(IssueLast);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
    end else if (start_i) begin
      head_q <= '0;
      tail_q <= '0;
    end else begin
      if (push) begin
        tail_q <= tail_q + 1'b1;
      end
      if (issue && rest == '0) begin
        head_q <= head_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue && rest != '0) begin
      queue_mask_q[head_q[AddrW-1:0]] <= rest;
    end
    if (push) begin
      queue_mask_q[tail_q[AddrW-1:0]]    <= queue_mask;
      queue_addr_q[tail_q[AddrW-1:0]]    <= mask_addr_q;
      queue_primary_q[tail_q[AddrW-1:0]] <= mask_primary_q;
    end
  end

  // pair issue
  logic              pair_valid_q;
  logic [ AddrW-1:0] pair_inner_q;
  logic [ AddrW-1:0] pair_outer_q;
  logic              pair_primary_q;
  logic [TruncW-1:0] issued_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_valid_q <= 1'b0;
      issued_q     <= '0;
    end else begin
      pair_valid_q <= issue;
      if (start_i) begin
        issued_q <= '0;
      end else if (issue) begin
        issued_q <= issued_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    pair_inner_q   <= queue_addr_q[head_q[AddrW-1:0]];
    pair_outer_q   <= encode(pick);
    pair_primary_q <= queue_primary_q[head_q[AddrW-1:0]];
  end

  // operand read
  logic                         operand_valid_q;
  logic        [     AddrW-1:0] operand_inner_addr_q;
  logic        [     AddrW-1:0] operand_outer_addr_q;
  logic signed [PhiStoredW-1:0] operand_inner_phi_q;
  logic signed [        ZW-1:0] operand_inner_z_q;
  logic        [   RadiusW-1:0] operand_inner_r_q;
  logic signed [PhiStoredW-1:0] operand_outer_phi_q;
  logic signed [        ZW-1:0] operand_outer_z_q;
  logic        [   RadiusW-1:0] operand_outer_r_q;
  logic                         operand_primary_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      operand_valid_q <= 1'b0;
    end else begin
      operand_valid_q <= pair_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    operand_inner_addr_q <= pair_inner_q;
    operand_outer_addr_q <= pair_outer_q;
    operand_inner_phi_q  <= inner_phi_q[pair_inner_q];
    operand_inner_z_q    <= inner_z_q[pair_inner_q];
    operand_inner_r_q    <= inner_r_q[pair_inner_q];
    operand_outer_phi_q  <= outer_phi_q[pair_outer_q];
    operand_outer_z_q    <= outer_z_q[pair_outer_q];
    operand_outer_r_q    <= outer_r_q[pair_outer_q];
    operand_primary_q    <= pair_primary_q;
  end

  // tracklet pipeline
  logic  calc_valid;
  // verilator lint_off UNUSEDSIGNAL
  // the pair part of a triplet engine takes no cut
  logic  calc_pass;
  // verilator lint_on UNUSEDSIGNAL
  seed_t calc_seed;

  gct_seed_calc #(
      .SeedType(SeedType)
  ) u_calc (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .valid_i     (operand_valid_q),
      .inner_phi_i (operand_inner_phi_q),
      .inner_z_i   (operand_inner_z_q),
      .inner_r_i   (operand_inner_r_q),
      .inner_addr_i(operand_inner_addr_q),
      .outer_phi_i (operand_outer_phi_q),
      .outer_z_i   (operand_outer_z_q),
      .outer_r_i   (operand_outer_r_q),
      .outer_addr_i(operand_outer_addr_q),
      .gap_base_i  (gap_base),
      .const_wr_i  (const_wr_i),
      .bank_i      (bank_q),
      .rinv_max_i  (rinv_max),
      .z0_max_i    (z0_max),
      .valid_o     (calc_valid),
      .pass_o      (calc_pass),
      .seed_o      (calc_seed)
  );

  // primary flag alongside the tracklet pipeline
  logic [CalcLatency-1:0] calc_primary_q;

  always_ff @(posedge clk_i) begin
    calc_primary_q <= {calc_primary_q[CalcLatency-2:0], operand_primary_q};
  end

  // seed buffer admission
  // The pair part of a triplet engine hands on every issued pair uncut, because the cuts of a
  // triplet follow its third stub.
  if (SeedLayers[SeedType].triplet) begin : g_pairs_out
    assign wr_valid_o   = calc_valid;
    assign wr_index_o   = '0;
    assign sbuf_trunc_o = '0;
  end else begin : g_admit
    logic              keep;
    logic              room;
    logic [SeedIdxW:0] seed_count_q;
    logic [TruncW-1:0] sbuf_trunc_q;

    assign keep = calc_valid && calc_pass;
    assign room = seed_count_q < (SeedIdxW + 1)'(SeedsPerEngine);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        seed_count_q <= '0;
        sbuf_trunc_q <= '0;
      end else if (start_i) begin
        seed_count_q <= '0;
        sbuf_trunc_q <= '0;
      end else if (keep && room) begin
        seed_count_q <= seed_count_q + 1'b1;
      end else if (keep) begin
        sbuf_trunc_q <= sbuf_trunc_q + 1'b1;
      end
    end

    assign wr_valid_o   = keep && room;
    assign wr_index_o   = seed_count_q[SeedIdxW-1:0];
    assign sbuf_trunc_o = sbuf_trunc_q;

    `GCT_ASSERT(seed_count_in_range, seed_count_q <= (SeedIdxW + 1)'(SeedsPerEngine))
  end

  assign wr_seed_o    = calc_seed;
  assign wr_primary_o = calc_primary_q[CalcLatency-1];
  assign done_o       = active_q && cycle_q == PhaseW'(DoneCycle);
  assign pair_trunc_o = total_q - issued_q;

`ifndef SYNTHESIS
  // fetch order, upper-band copies after the primary ones
  logic [AddrW:0] fetch_key;

  assign fetch_key = {!inner_primary_q[fetch_addr], fetch_addr};

  // visits in a row from the first probe, and every compatible pair queued, dropped or left
  // in a stored mask
  logic [PhaseW-1:0] visit_q;
  logic [TruncW-1:0] hit_pairs_q;
  logic [TruncW-1:0] offered_pairs_q;
  logic [TruncW-1:0] stored_pairs;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      visit_q         <= '0;
      hit_pairs_q     <= '0;
      offered_pairs_q <= '0;
    end else if (start_i) begin
      visit_q         <= '0;
      hit_pairs_q     <= '0;
      offered_pairs_q <= '0;
    end else begin
      visit_q         <= visit_q + PhaseW'(probe_valid_q || replay);
      hit_pairs_q     <= hit_pairs_q + TruncW'(popcount(hit));
      offered_pairs_q <= offered_pairs_q + TruncW'(popcount(queue_mask));
    end
  end

  always_comb begin
    stored_pairs = '0;
    for (int a = 0; a < MemDepth; a++) begin
      for (int k = 0; k < BandLimit; k++) begin
        stored_pairs = stored_pairs + TruncW'(stored_left_q[a] && stored_q[a][k]);
      end
    end
  end

  // valid copy of the tracklet pipeline
  logic [CalcLatency-1:0] calc_step_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      calc_step_q <= '0;
    end else begin
      calc_step_q <= {calc_step_q[CalcLatency-2:0], operand_valid_q};
    end
  end

  `GCT_ASSERT_INIT(done_before_report, DoneCycle + 1 < ReportBy)
  `GCT_ASSERT_INIT(done_within_slot, DoneCycle < SlotCycles)
  `GCT_ASSERT_INIT(ranks_cover_limit, BandLimit == 2 ** RankW)

  `GCT_ASSERT(start_when_idle, start_i |-> !active_q)
  `GCT_ASSERT(windows_held,
              probe_valid_q |->
                  pair_dphi_q == cuts_i[bank_q].pair_dphi && pair_dz_q == cuts_i[bank_q].pair_dz)
  `GCT_ASSERT(one_pair_per_cycle, !start_i |=> issued_q - $past(issued_q) <= TruncW'(1))
  `GCT_ASSERT(no_issue_after_deadline,
              issue |-> cycle_q > PhaseW'(IssueBase) && cycle_q <= PhaseW'(IssueLast))
  `GCT_ASSERT(issued_within_total, issued_q <= total_q)
  `GCT_ASSERT(load_before_fetch, fetching |-> !inner_i.valid)
  `GCT_ASSERT(outer_rows_in_order,
              loading && outer_i.valid |-> 32'(outer_i.row) + MemReadLatency == 32'(cycle_q))
  `GCT_ASSERT(upper_within_limit, upper_seen_q <= CountW'(BandLimit))
  `GCT_ASSERT(fetch_valid_copy, fetch_valid |-> CountW'(fetch_addr) < inner_count_q)
  `GCT_ASSERT(fetch_primary_first,
              fetch_valid |-> inner_primary_q[fetch_addr] == (primary_left_q != '0))
  `GCT_ASSERT(fetch_in_order, fetch_valid && probe_valid_q |-> fetch_key > $past(fetch_key))
  `GCT_ASSERT(fetch_no_lower_band,
              fetch_valid |-> inner_primary_q[fetch_addr] || inner_upper_q[fetch_addr])
  `GCT_ASSERT(fetch_all,
              active_q && cycle_q > PhaseW'(FetchLast) |-> (primary_left_q | upper_left_q) == '0)
  `GCT_ASSERT(probe_group_flag, probe_valid_q |-> probe_primary_q == inner_primary_q[probe_addr_q])
  `GCT_ASSERT(visits_in_a_row,
              probe_valid_q || replay |-> 32'(cycle_q) == ProbeFirst + 32'(visit_q))
  `GCT_ASSERT(replay_after_probes, replay |-> (primary_left_q | upper_left_q) == '0 && !store)
  `GCT_ASSERT(no_probe_after_replay, probe_valid_q |-> !$past(replay))
  `GCT_ASSERT(replay_in_order, replay && $past(replay) |-> replay_addr > $past(replay_addr))
  `GCT_ASSERT(replay_primary_inner, replay |-> inner_primary_q[replay_addr])
  `GCT_ASSERT(replay_upper_outer,
              replay |-> replay_mask != '0 && (replay_mask & ~outer_upper_q) == '0)
  `GCT_ASSERT(replay_left_too_late,
              active_q && 32'(cycle_q) == ReplayLast + 1 && stored_left_q != '0 |->
                  32'(visit_q) >= PairLastIssue)
  `GCT_ASSERT(queue_full_too_late,
              offer && full |-> 32'(cycle_q) + MemDepth > IssueLast && visit_q > PhaseW'(MemDepth))
  `GCT_ASSERT(queue_head_not_empty, issue |-> head_mask != '0)
  `GCT_ASSERT(pair_total_exact, done_o |-> total_q == hit_pairs_q)
  `GCT_ASSERT(every_pair_offered, done_o |-> offered_pairs_q + stored_pairs == hit_pairs_q)
  `GCT_ASSERT(primary_pair_flag,
              pair_valid_q |->
                  pair_primary_q == (inner_primary_q[pair_inner_q] && outer_primary_q[pair_outer_q]))
  `GCT_ASSERT(no_lower_band_pair,
              pair_valid_q |->
                  (inner_primary_q[pair_inner_q] || inner_upper_q[pair_inner_q])
                  && (outer_primary_q[pair_outer_q] || outer_upper_q[pair_outer_q]))
  `GCT_ASSERT(calc_in_step, calc_valid == calc_step_q[CalcLatency-1])
  `GCT_ASSERT(seed_write_after_hold, wr_valid_o |-> cycle_q > PhaseW'(PageHold))
  `GCT_ASSERT(calc_within_window, calc_valid |-> active_q && cycle_q < PhaseW'(DoneCycle))

`endif

endmodule
