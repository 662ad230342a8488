`include "gct_assert.svh"

module gct_seed_triplet
  import gct_pkg::*;
#(
    parameter int unsigned SeedType = FirstTripletType
) (
    input  logic                                    clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertion macros sample the reset through disable iff
    input  logic                                    rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                                    start_i,
    input  logic                                    bank_i,
    input  logic                                    page_i,
    input  seed_cuts_t  [         1:0]              cuts_i,
    input  trip_cuts_t  [         1:0]              trip_cuts_i,
    input  trip_gain_t  [         1:0]              trip_gain_i,
    input  logic        [         1:0][RadiusW-1:0] radius_i,
    input  const_wr_t                               const_wr_i,
    input  mem_stream_t                             inner_i,
    input  mem_stream_t                             outer_i,
    input  mem_stream_t                             third_i,
    output logic                                    wr_valid_o,
    output logic                                    wr_page_o,
    output logic        [SeedIdxW-1:0]              wr_index_o,
    output seed3_t                                  wr_seed_o,
    output logic                                    done_o,
    output logic        [  TruncW-1:0]              pair_trunc_o,
    output logic        [  TruncW-1:0]              sbuf_trunc_o
);

  localparam int unsigned BankW = $clog2(MemBanks);
  localparam int unsigned LoadLast = MemReadLatency + MemRows - 1;
  localparam int unsigned LoadW = $clog2(LoadLast + 1);
  localparam int unsigned ProdW = ParW + RadiusW + 1;
  localparam int unsigned SumW = ParW + 6;
  localparam int unsigned DiffW = ParW + 2;
  localparam int unsigned WideW = 40;

  localparam int unsigned Phi0Shift = 12;
  localparam int unsigned Z0Shift = 9;
  localparam int unsigned PhiScale = 2;
  localparam int unsigned ZScale = 3;

  // stages after the pair pipeline, which ends one cycle before the pair part is done, then
  // one write cycle for each late triplet
  localparam int unsigned ProjStages = 2;
  localparam int unsigned SelectStages = 4;
  localparam int unsigned CalcStages = 8;
  localparam int unsigned DrainCycles = ProjStages + SelectStages + CalcStages;
  localparam int unsigned DoneDrain = DrainCycles + LateLimit;
  localparam int unsigned DrainW = $clog2(DoneDrain + 1);
  localparam int unsigned LateW = $clog2(LateLimit + 1);
  localparam int unsigned SlotW = $clog2(LateLimit);

  // selection tree, two levels in the first two stages and one in the last
  localparam int unsigned Level1 = MemDepth / 4;
  localparam int unsigned Level2 = Level1 / 4;

  function automatic logic signed [ParW-1:0] sat_par(input logic signed [WideW-1:0] value);
    logic signed [WideW-1:0] upper;
    logic signed [ ParW-1:0] result;
    upper = value >>> (ParW - 1);
    if (upper == '0 || upper == '1) begin
      result = value[ParW-1:0];
    end else begin
      result = value[WideW-1] ? {1'b1, {(ParW - 1) {1'b0}}} : {1'b0, {(ParW - 1) {1'b1}}};
    end
    return result;
  endfunction

  // a primary copy before a late one, then the smaller offset, and the lower address wins a tie
  function automatic third_pick_t better(input third_pick_t low, input third_pick_t high);
    return (low.hit && (!high.hit || {low.late, low.offset} <= {high.late, high.offset})) ?
        low : high;
  endfunction

  // event tags, held for the drain into the next window
  logic bank_q;
  logic page_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_q <= 1'b0;
      page_q <= 1'b0;
    end else if (start_i) begin
      bank_q <= bank_i;
      page_q <= page_i;
    end
  end

  // pair part
  // Its seed index and truncation count stay open, because the triplet stage admits the seeds.
  logic               pair_valid;
  seed_t              pair_seed;
  logic               pair_primary;
  logic               pair_done;
  logic  [TruncW-1:0] pair_trunc;

  gct_seed_engine #(
      .SeedType(SeedType)
  ) u_pair (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (start_i),
      .bank_i      (bank_i),
      .cuts_i      (cuts_i),
      .const_wr_i  (const_wr_i),
      .inner_i     (inner_i),
      .outer_i     (outer_i),
      .wr_valid_o  (pair_valid),
      // verilator lint_off PINCONNECTEMPTY
      .wr_index_o  (),
      .wr_seed_o   (pair_seed),
      .wr_primary_o(pair_primary),
      .done_o      (pair_done),
      .pair_trunc_o(pair_trunc),
      .sbuf_trunc_o()
      // verilator lint_on PINCONNECTEMPTY
  );

  // third page load
  // A pair takes primary and upper-band copies, so the lower band is left out of the take mask.
  logic                         loading;
  logic                         third_write;
  logic        [     LoadW-1:0] load_cycle_q;
  logic        [  MemBanks-1:0] third_stored;
  logic        [  MemBanks-1:0] third_row_primary;
  logic        [  MemBanks-1:0] third_row_upper;
  logic signed [PhiStoredW-1:0] third_phi_q       [MemDepth];
  logic signed [        ZW-1:0] third_z_q         [MemDepth];
  logic        [   RadiusW-1:0] third_r_q         [MemDepth];
  logic        [  MemDepth-1:0] third_take_q;
  logic        [  MemDepth-1:0] third_upper_q;
  // read by the assertions only, so synthesis removes it
  logic        [  MemDepth-1:0] third_primary_q;

  assign loading     = load_cycle_q != '0;
  assign third_write = loading && third_i.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_cycle_q <= '0;
    end else if (start_i) begin
      load_cycle_q <= LoadW'(1);
    end else if (loading) begin
      load_cycle_q <= (load_cycle_q == LoadW'(LoadLast)) ? '0 : load_cycle_q + 1'b1;
    end
  end

  always_comb begin
    for (int b = 0; b < MemBanks; b++) begin
      third_stored[b]      = CountW'({third_i.row, BankW'(b)}) < third_i.count;
      third_row_primary[b] = third_stored[b] && third_i.entry[b].primary;
      third_row_upper[b]   = third_stored[b] && upper_band(third_i.entry[b]);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int b = 0; b < MemBanks; b++) begin
      if (third_write) begin
        third_phi_q[{third_i.row, BankW'(b)}] <= third_i.entry[b].phi;
        third_z_q[{third_i.row, BankW'(b)}]   <= third_i.entry[b].z;
        third_r_q[{third_i.row, BankW'(b)}]   <= third_i.entry[b].r;
      end
    end
    if (third_write) begin
      third_take_q[{third_i.row, BankW'(0)}+:MemBanks] <= third_row_primary | third_row_upper;
      third_upper_q[{third_i.row, BankW'(0)}+:MemBanks] <= third_row_upper;
      third_primary_q[{third_i.row, BankW'(0)}+:MemBanks] <= third_row_primary;
    end
  end

  // pair stage carry
  localparam int unsigned CarryDepth = ProjStages + SelectStages;

  logic  [CarryDepth-1:0] carry_valid_q;
  logic  [CarryDepth-1:0] carry_bank_q;
  logic  [CarryDepth-1:0] carry_page_q;
  logic  [  ProjStages:0] carry_primary_q;
  seed_t                  carry_seed_q    [CarryDepth];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carry_valid_q <= '0;
    end else begin
      carry_valid_q <= {carry_valid_q[CarryDepth-2:0], pair_valid};
    end
  end

  always_ff @(posedge clk_i) begin
    carry_bank_q    <= {carry_bank_q[CarryDepth-2:0], bank_q};
    carry_page_q    <= {carry_page_q[CarryDepth-2:0], page_q};
    carry_primary_q <= {carry_primary_q[ProjStages-1:0], pair_primary};
    carry_seed_q[0] <= pair_seed;
    for (int k = 1; k < CarryDepth; k++) begin
      carry_seed_q[k] <= carry_seed_q[k-1];
    end
  end

  // projection products
  logic signed [RadiusW:0] radius_signed;
  logic signed [ProdW-1:0] proj_phi_q;
  logic signed [ProdW-1:0] proj_z_q;

  assign radius_signed = $signed({1'b0, radius_i[bank_q]});

  always_ff @(posedge clk_i) begin
    proj_phi_q <= ProdW'(pair_seed.par.rinv) * ProdW'(radius_signed);
    proj_z_q   <= ProdW'(pair_seed.par.tanl) * ProdW'(radius_signed);
  end

  // projection to the third radius
  logic signed [SumW-1:0] phi_sum;
  logic signed [SumW-1:0] z_sum;
  logic signed [ParW-1:0] phi_w_q;
  logic signed [ParW-1:0] z_w_q;

  assign phi_sum = SumW'(carry_seed_q[0].par.phi0) - SumW'(proj_phi_q >>> Phi0Shift);
  assign z_sum   = SumW'(carry_seed_q[0].par.z0) + SumW'(proj_z_q >>> Z0Shift);

  always_ff @(posedge clk_i) begin
    phi_w_q <= sat_par(WideW'(phi_sum));
    z_w_q   <= sat_par(WideW'(z_sum));
  end

  // window test against every third entry
  // Both signs of each difference are formed side by side, so the window test and the
  // distance need no negation after the subtraction.
  logic [ WindowW-1:0] trip_dphi;
  logic [ WindowW-1:0] trip_dz;
  logic [MemDepth-1:0] hit;
  logic [ WindowW-1:0] offset   [MemDepth];
  logic [MemDepth-1:0] hit_q;
  logic [ WindowW-1:0] offset_q [MemDepth];

  assign trip_dphi = trip_cuts_i[carry_bank_q[1]].trip_dphi;
  assign trip_dz   = trip_cuts_i[carry_bank_q[1]].trip_dz;

  always_comb begin
    for (int j = 0; j < MemDepth; j++) begin
      logic signed [DiffW-1:0] up_phi;
      logic signed [DiffW-1:0] down_phi;
      logic signed [DiffW-1:0] up_z;
      logic signed [DiffW-1:0] down_z;
      up_phi = (DiffW'(third_phi_q[j]) <<< PhiScale) - DiffW'(phi_w_q);
      down_phi = DiffW'(phi_w_q) - (DiffW'(third_phi_q[j]) <<< PhiScale);
      up_z = (DiffW'(third_z_q[j]) <<< ZScale) - DiffW'(z_w_q);
      down_z = DiffW'(z_w_q) - (DiffW'(third_z_q[j]) <<< ZScale);
      hit[j] = third_take_q[j] && up_phi <= $signed(DiffW'(trip_dphi)) &&
          down_phi <= $signed(DiffW'(trip_dphi)) && up_z <= $signed(DiffW'(trip_dz)) &&
          down_z <= $signed(DiffW'(trip_dz));
      offset[j] = up_phi[DiffW-1] ? down_phi[WindowW-1:0] : up_phi[WindowW-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_q <= '0;
    end else begin
      hit_q <= carry_valid_q[1] ? hit : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < MemDepth; j++) begin
      offset_q[j] <= offset[j];
    end
  end

  // nearest in-window stub, first two levels
  // The stub fields are taken from the register file here, because a drain that overlaps the
  // next window must be past this stage before the next page load overwrites the file. For a
  // pair of two primary copies an upper-band copy is late and loses to any primary one.
  third_pick_t level1_q[Level1];

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < Level1; k++) begin
      third_pick_t leaf[4];
      for (int q = 0; q < 4; q++) begin
        leaf[q] = '{
            hit: hit_q[4*k+q],
            late: carry_primary_q[ProjStages] && third_upper_q[4*k+q],
            offset: offset_q[4*k+q],
            addr: AddrW'(4 * k + q),
            phi: third_phi_q[4*k+q],
            r: third_r_q[4*k+q]
        };
      end
      level1_q[k] <= better(better(leaf[0], leaf[1]), better(leaf[2], leaf[3]));
    end
  end

  // next two levels
  third_pick_t level2_q[Level2];

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < Level2; k++) begin
      level2_q[k] <=
          better(better(level1_q[4*k], level1_q[4*k+1]), better(level1_q[4*k+2], level1_q[4*k+3]));
    end
  end

  // last level
  third_pick_t pick_q;

  always_ff @(posedge clk_i) begin
    pick_q <= better(level2_q[0], level2_q[1]);
  end

  // triplet arithmetic and cuts
  logic   calc_valid;
  logic   calc_pass;
  logic   calc_page;
  seed3_t calc_seed;

  gct_seed_triplet_calc u_calc (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (carry_valid_q[CarryDepth-1]),
      .bank_i     (carry_bank_q[CarryDepth-1]),
      .page_i     (carry_page_q[CarryDepth-1]),
      .pair_i     (carry_seed_q[CarryDepth-1]),
      .third_i    (pick_q),
      .cuts_i     (cuts_i),
      .trip_cuts_i(trip_cuts_i),
      .trip_gain_i(trip_gain_i),
      .valid_o    (calc_valid),
      .pass_o     (calc_pass),
      .page_o     (calc_page),
      .seed_o     (calc_seed)
  );

  // late flag alongside the arithmetic
  logic [CalcStages-1:0] calc_late_q;
  logic                  calc_late;

  always_ff @(posedge clk_i) begin
    calc_late_q <= {calc_late_q[CalcStages-2:0], pick_q.late};
  end

  assign calc_late = calc_late_q[CalcStages-1];

  // drain after the pair part is done
  logic [DrainW-1:0] drain_q;
  logic [TruncW-1:0] pair_trunc_q;

  assign done_o = drain_q == DrainW'(DoneDrain);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_q      <= '0;
      pair_trunc_q <= '0;
    end else if (pair_done) begin
      drain_q      <= DrainW'(1);
      pair_trunc_q <= pair_trunc;
    end else if (drain_q != '0) begin
      drain_q <= done_o ? '0 : drain_q + 1'b1;
    end
  end

  // seed buffer admission
  // The counts are cleared by done rather than by the window start, because the drain of one
  // event overlaps the start of the next, and the report takes them in the cycle of done.
  logic              keep;
  logic              room;
  logic [SeedIdxW:0] seed_count_q;
  logic [TruncW-1:0] sbuf_trunc_q;

  assign keep = calc_valid && calc_pass;
  assign room = seed_count_q < (SeedIdxW + 1)'(SeedsPerEngine);

  // late triplets
  // They wait here in the issue order of their pairs, and one is written in each of the
  // LateLimit cycles after the last triplet of the event has left the arithmetic.
  logic               late_store;
  logic               flushing;
  logic               flush;
  logic   [SlotW-1:0] flush_slot;
  logic   [LateW-1:0] late_count_q;
  seed3_t             late_seed_q  [LateLimit];
  logic               late_page_q;

  assign late_store = keep && calc_late && late_count_q < LateW'(LateLimit);
  assign flushing   = drain_q >= DrainW'(DrainCycles) && drain_q < DrainW'(DoneDrain);
  assign flush_slot = SlotW'(drain_q - DrainW'(DrainCycles));
  assign flush      = flushing && LateW'(flush_slot) < late_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_count_q <= '0;
    end else if (done_o) begin
      late_count_q <= '0;
    end else if (late_store) begin
      late_count_q <= late_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (late_store) begin
      late_seed_q[late_count_q[SlotW-1:0]] <= calc_seed;
      late_page_q <= calc_page;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seed_count_q <= '0;
      sbuf_trunc_q <= '0;
    end else if (done_o) begin
      seed_count_q <= '0;
      sbuf_trunc_q <= '0;
    end else if (wr_valid_o) begin
      seed_count_q <= seed_count_q + 1'b1;
    end else if ((keep && !late_store) || flush) begin
      sbuf_trunc_q <= sbuf_trunc_q + 1'b1;
    end
  end

  assign wr_valid_o   = ((keep && !calc_late) || flush) && room;
  assign wr_page_o    = flush ? late_page_q : calc_page;
  assign wr_index_o   = seed_count_q[SeedIdxW-1:0];
  assign wr_seed_o    = flush ? late_seed_q[flush_slot] : calc_seed;
  assign pair_trunc_o = pair_trunc_q;
  assign sbuf_trunc_o = sbuf_trunc_q;

  `GCT_ASSERT_INIT(triplet_type_only, SeedLayers[SeedType].triplet)
  `GCT_ASSERT_INIT(tree_covers_page, Level2 == 2)
  `GCT_ASSERT_INIT(slots_cover_limit, LateLimit == 2 ** SlotW)

  `GCT_ASSERT(pair_done_once_per_drain, pair_done |-> drain_q == '0)
  `GCT_ASSERT(no_calc_after_done, done_o |-> !calc_valid && carry_valid_q == '0)
  `GCT_ASSERT(third_load_after_reads,
              third_write |-> carry_valid_q[ProjStages:0] == '0 && !pair_valid)
  `GCT_ASSERT(seed_count_in_range, seed_count_q <= (SeedIdxW + 1)'(SeedsPerEngine))
  `GCT_ASSERT(late_count_in_range, late_count_q <= LateW'(LateLimit))
  `GCT_ASSERT(flush_after_calc, flushing |-> !calc_valid && carry_valid_q == '0)
  `GCT_ASSERT(late_only_primary_pair,
              carry_valid_q[1] && !carry_primary_q[1] |-> ##(SelectStages) !pick_q.late)
  `GCT_ASSERT(primary_third_first,
              carry_valid_q[1] && carry_primary_q[1] && (hit & third_primary_q) != '0 |->
                  ##(SelectStages) !pick_q.late)
  `GCT_ASSERT(late_on_upper_only,
              carry_valid_q[1] && carry_primary_q[1] && (hit & third_primary_q) == '0
                  && (hit & third_upper_q) != '0 |-> ##(SelectStages) pick_q.hit && pick_q.late)

endmodule
