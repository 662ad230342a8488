module admit_bench
  import gct_pkg::*;
  import gct_const_pkg::*;
  import gct_model_pkg::*;
#(
    parameter int unsigned NumRandom = 40,
    // wide events give a region more guests or merges than six bits hold
    parameter bit Wide = 1'b0,
    parameter int unsigned Types = NumSeedTypes,
    // window starts apart, wider where the quotas of all types take more table writes than a slot
    parameter int unsigned EventGap = SlotCycles,
    // 5 gives the records of the displaced build, which carry d0
    parameter int unsigned NumPar = 4
);

  localparam int unsigned Regions = gct_pkg::NumRegions;
  localparam int unsigned NumPos = Types * SeedsPerEngine;
  localparam int unsigned NumRows = NumPos / SeedsPerPass;
  localparam int unsigned NumSlots = ThreadsPerLane;
  localparam int unsigned NumDirected = 13;
  localparam int unsigned NumEvents = NumDirected + NumRandom;
  localparam int unsigned NarrowMax = 63;
  // the quotas of an event go out on the table write bus in the slot before its window
  localparam int unsigned LoadLead = EventGap - 1;
  localparam int unsigned FirstStart = EventGap + 20;
  localparam int unsigned ReadDeadline = 48;
  localparam int unsigned WriteDeadline = 80;
  localparam int unsigned RunEnd = FirstStart + EventGap * NumEvents + WriteDeadline + 4;
  localparam int unsigned KeyRange = NumLinks * SlotCycles;
  localparam bit FitD0 = NumPar == NumParDisplaced;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // dut
  win_t                          win;
  const_bank_t                   cfg       [      2];
  const_wr_t const_wr;
  logic      const_idle;

  tb_const_bus u_const_bus (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .banks_i   (cfg),
      .win_start_i(win.start),
      .win_bank_i (win.desc.bank),
      .const_wr_o(const_wr),
      .idle_o    (const_idle),
      .bank_idle_o()
  );

  // the bench side holds the records of the displaced build, and the prompt build drops d0
  typedef cand5_t [SeedsPerPass-1:0] row5_t;

  cand_rd_t                      cb_rd     [Regions];
  row5_t                         cb_rd_data[Regions];
  fit5_wr_t                      fit_wr    [Regions];
  logic                          rpt_valid;
  logic        [       EvtW-1:0] rpt_event;
  logic        [AdmitCountW-1:0] rpt_guest [Regions];
  logic        [AdmitCountW-1:0] rpt_merge [Regions];
  logic        [     SeedIdxW:0] rpt_trunc [Regions] [Types];

  function automatic cand5_t widen(cand_t cand, logic [D0W-1:0] d0);
    cand5_t wide;
    wide        = cand5_of(cand);
    wide.par.d0 = d0;
    return wide;
  endfunction

  if (FitD0) begin : g_dut
    gct_admit #(
        .NumRegions(Regions),
        .NumTypes  (Types),
        .cand_in_t (cand5_t),
        .fit_in_t  (fit5_wr_t)
    ) u_dut (
        .clk_i          (clk),
        .rst_ni         (rst_n),
        .win_admit_i    (win),
        .const_wr_i     (const_wr),
        .cb_rd_o        (cb_rd),
        .cb_rd_data_i   (cb_rd_data),
        .fit_wr_o       (fit_wr),
        .rpt_valid_o    (rpt_valid),
        .rpt_event_o    (rpt_event),
        .rpt_guest_o    (rpt_guest),
        .rpt_merge_o    (rpt_merge),
        .rpt_fit_trunc_o(rpt_trunc)
    );
  end else begin : g_dut
    cand_row_t rd_data[Regions];
    fit_wr_t   wr     [Regions];

    always_comb begin
      for (int r = 0; r < Regions; r++) begin
        for (int k = 0; k < SeedsPerPass; k++) begin
          rd_data[r][k] = cand_of(cb_rd_data[r][k]);
        end
        fit_wr[r] = '{
            en: wr[r].en,
            page: wr[r].page,
            slot: wr[r].slot,
            cand: widen(wr[r].cand, '0)
        };
      end
    end

    gct_admit #(
        .NumRegions(Regions),
        .NumTypes  (Types)
    ) u_dut (
        .clk_i          (clk),
        .rst_ni         (rst_n),
        .win_admit_i    (win),
        .const_wr_i     (const_wr),
        .cb_rd_o        (cb_rd),
        .cb_rd_data_i   (rd_data),
        .fit_wr_o       (wr),
        .rpt_valid_o    (rpt_valid),
        .rpt_event_o    (rpt_event),
        .rpt_guest_o    (rpt_guest),
        .rpt_merge_o    (rpt_merge),
        .rpt_fit_trunc_o(rpt_trunc)
    );
  end

  // events and their expected results from the model
  cand_t ev_cand[NumEvents][Regions][NumPos];
  logic [D0W-1:0] ev_d0[NumEvents][Regions][NumPos];
  logic ev_bank[NumEvents];
  logic [NumSeedTypesMax-1:0][FitQuotaW-1:0] ev_quota[NumEvents][Regions];
  string ev_name[NumEvents];

  cand_t exp_slot[NumEvents][Regions][NumSlots];
  int unsigned exp_guest[NumEvents][Regions];
  int unsigned exp_merge[NumEvents][Regions];
  int unsigned exp_trunc[NumEvents][Regions][Types];

  gct_model model;

  // loop bounds held in variables, so the simulator build does not unroll the loops
  int unsigned n_regions = Regions;
  int unsigned n_types = Types;
  int unsigned n_pos = NumPos;
  int unsigned n_slots = NumSlots;
  int unsigned n_events = NumEvents;

  int unsigned cycle = 0;

  task automatic fail(input string what);
    $display("FAIL %s (cycle %0d)", what, cycle);
    $fatal(1, "FAIL %s", what);
  endtask

  // candidates, whose stub origins follow from a key, so equal keys give equal origins and
  // keys below KeyRange differ in the origin of every layer
  function automatic origin_t origin_of(int unsigned key, int unsigned layer);
    origin_t origin;
    origin.link  = LinkW'(key % NumLinks);
    origin.cycle = CycleW'((key / NumLinks + layer) % SlotCycles);
    return origin;
  endfunction

  function automatic int unsigned inner_of(cand_t cand);
    for (int l = 0; l < NumLayers; l++) begin
      if (cand.hit[l]) begin
        return l;
      end
    end
    return 0;
  endfunction

  // a guest holds copies alone, and a candidate of the region at least one primary copy
  function automatic cand_t with_guest(cand_t cand, bit guest);
    int unsigned layers[$];
    for (int l = 0; l < NumLayers; l++) begin
      if (cand.hit[l]) begin
        layers.push_back(l);
        if (guest) begin
          cand.stub[l].primary = 1'b0;
        end
      end
    end
    if (!guest) begin
      cand.stub[layers[$urandom_range(0, layers.size()-1)]].primary = 1'b1;
    end
    return cand;
  endfunction

  // exactly one primary copy, in the given layer
  function automatic cand_t primary_in(cand_t cand, int unsigned layer);
    cand = with_guest(cand, 1'b1);
    cand.stub[layer].primary = 1'b1;
    return cand;
  endfunction

  // a straight helix whose projection into L1 lies below the region, above it or inside, which
  // admission must not read
  function automatic cand_t placed(cand_t cand, int unsigned where);
    cand.par.rinv = '0;
    case (where)
      0: cand.par.phi0 = -ParW'(400);
      1: cand.par.phi0 = ParW'(4 * (2 ** PhiLocalW) + 400);
      default: cand.par.phi0 = ParW'(4 * 2 ** (PhiLocalW - 1));
    endcase
    return cand;
  endfunction

  // primary bits random beyond the one that makes a guest or a candidate of the region
  function automatic cand_t make_cand(int unsigned region, int unsigned pos,
                                      logic [NumLayers-1:0] hit, int unsigned key, bit home);
    cand_t cand;
    cand            = '0;
    cand.valid      = 1'b1;
    cand.cid.region = RegionW'(region);
    cand.cid.stype  = TypeW'(pos / SeedsPerEngine);
    cand.cid.index  = SeedIdxW'(pos % SeedsPerEngine);
    cand.par.rinv   = ParW'($urandom());
    cand.par.phi0   = ParW'($urandom());
    cand.par.tanl   = ParW'($urandom());
    cand.par.z0     = ParW'($urandom());
    cand.hit        = hit;
    for (int l = 0; l < NumLayers; l++) begin
      if (hit[l]) begin
        cand.stub[l].phi     = PhiStoredW'($urandom());
        cand.stub[l].z       = ZW'($urandom());
        cand.stub[l].r       = RadiusW'($urandom());
        cand.stub[l].bend    = BendW'($urandom());
        cand.stub[l].origin  = origin_of(key, l);
        cand.stub[l].primary = 1'($urandom_range(0, 1));
      end
    end
    return with_guest(cand, !home);
  endfunction

  // the same stubs at another position, with its own helix and stub words
  function automatic cand_t twin_of(cand_t cand, int unsigned pos);
    cand_t twin;
    twin           = cand;
    twin.cid.stype = TypeW'(pos / SeedsPerEngine);
    twin.cid.index = SeedIdxW'(pos % SeedsPerEngine);
    twin.par.rinv  = ParW'($urandom());
    for (int l = 0; l < NumLayers; l++) begin
      if (twin.hit[l]) begin
        twin.stub[l].phi = PhiStoredW'($urandom());
      end
    end
    return twin;
  endfunction

  // the stubs of base in the given layers, where both hit them
  function automatic cand_t sharing(cand_t cand, cand_t base, logic [NumLayers-1:0] layers);
    for (int l = 0; l < NumLayers; l++) begin
      if (layers[l] && cand.hit[l] && base.hit[l]) begin
        cand.stub[l].origin = base.stub[l].origin;
      end
    end
    return cand;
  endfunction

  function automatic logic [NumLayers-1:0] random_hit();
    logic [NumLayers-1:0] hit;
    do begin
      hit = NumLayers'($urandom());
    end while ($countones(
        hit
    ) < 2);
    return hit;
  endfunction

  // a candidate whose stubs differ from cand in one way that must keep it from merging, or
  // in a way that must not
  function automatic cand_t near_twin(cand_t cand, int unsigned pos, int unsigned how);
    cand_t near;
    int unsigned layer;
    int unsigned missing;
    near = twin_of(cand, pos);
    layer = inner_of(cand);
    missing = NumLayers;
    for (int l = 0; l < NumLayers; l++) begin
      if (!cand.hit[l]) begin
        missing = l;
      end
    end
    case (how)
      // other link in the innermost layer
      0: near.stub[layer].origin.link = near.stub[layer].origin.link ^ LinkW'(1);
      // other arrival cycle in the outermost hit layer
      1: begin
        for (int l = 0; l < NumLayers; l++) begin
          if (cand.hit[l]) begin
            layer = l;
          end
        end
        near.stub[layer].origin.cycle = near.stub[layer].origin.cycle ^ CycleW'(64);
      end
      // one more hit layer
      2: begin
        if (missing < NumLayers) begin
          near.hit[missing]          = 1'b1;
          near.stub[missing].origin  = origin_of(7, missing);
          near.stub[missing].primary = 1'b1;
        end else begin
          near.hit[NumLayers-1]  = 1'b0;
          near.stub[NumLayers-1] = '0;
        end
      end
      // a stored word in a layer without a hit, which the merge test ignores
      3: begin
        if (missing < NumLayers) begin
          near.stub[missing].origin = origin_of(5, missing);
        end
      end
      // the L1 hit taken away or added, which keeps the other stubs
      5: begin
        if (cand.hit[0] && $countones(cand.hit) > 2) begin
          near.hit[0]  = 1'b0;
          near.stub[0] = '0;
        end else if (!cand.hit[0]) begin
          near.hit[0]          = 1'b1;
          near.stub[0].origin  = origin_of(9, 0);
          near.stub[0].primary = 1'($urandom_range(0, 1));
        end
      end
      // the two innermost hit layers kept, the others from another track
      6: begin
        int unsigned kept;
        kept = 0;
        for (int l = 0; l < NumLayers; l++) begin
          if (cand.hit[l]) begin
            if (kept >= 2) begin
              near.stub[l].origin = origin_of(11, l);
            end
            kept++;
          end
        end
      end
      // other primary bits of the outer stubs where the innermost stub is a primary copy,
      // which changes neither the merge test nor the guest test
      default: begin
        for (int l = 0; l < NumLayers; l++) begin
          if (cand.hit[l] && l != inner_of(cand) && cand.stub[inner_of(cand)].primary) begin
            near.stub[l].primary = !near.stub[l].primary;
          end
        end
      end
    endcase
    return near;
  endfunction

  function automatic int unsigned pos_of(int unsigned stype, int unsigned row_in_type,
                                         int unsigned seed);
    return stype * SeedsPerEngine + row_in_type * SeedsPerPass + seed;
  endfunction

  // quotas of one region that sum to at most the slots of a lane
  function automatic logic [NumSeedTypesMax-1:0][FitQuotaW-1:0] random_quota();
    logic [NumSeedTypesMax-1:0][FitQuotaW-1:0] quota;
    int unsigned left;
    int unsigned pick;
    quota = '0;
    left  = $urandom_range(0, 4) == 0 ? $urandom_range(0, NumSlots) : NumSlots;
    pick  = $urandom_range(0, 3);
    if (pick == 0) begin
      quota[$urandom_range(0, Types-1)] = FitQuotaW'(left);
    end else begin
      while (left > 0) begin
        int unsigned stype;
        int unsigned take;
        stype = $urandom_range(0, Types - 1);
        take  = $urandom_range(1, left);
        if (32'(quota[stype]) + take <= 2 ** FitQuotaW - 1) begin
          quota[stype] = quota[stype] + FitQuotaW'(take);
          left -= take;
        end
      end
    end
    return quota;
  endfunction

  // quotas of every type that fill the slots of a lane exactly, two for the lowest types
  function automatic logic [NumSeedTypesMax-1:0][FitQuotaW-1:0] even_quota();
    logic [NumSeedTypesMax-1:0][FitQuotaW-1:0] quota;
    quota = '0;
    for (int s = 0; s < Types; s++) begin
      quota[s] = (s + Types < NumSlots) ? FitQuotaW'(2) : FitQuotaW'(1);
    end
    return quota;
  endfunction

  // model admission of one region of an event
  task automatic expect_region(int unsigned e, int unsigned r);
    slot_out     out;
    const_bank_t bank;
    out               = new();
    bank              = DefaultConsts;
    bank.fit_quota[r] = ev_quota[e][r];
    model.set_const(ev_bank[e], bank);
    model.active = ev_bank[e];
    for (int p = 0; p < n_pos; p++) begin
      if (ev_cand[e][r][p].valid) begin
        out.cands[r].push_back(ev_cand[e][r][p]);
      end
    end
    model.admit(r, out);
    for (int k = 0; k < n_slots; k++) begin
      exp_slot[e][r][k] = out.lane[r][k];
    end
    exp_guest[e][r] = out.guests[r];
    exp_merge[e][r] = out.merges[r];
    for (int s = 0; s < n_types; s++) begin
      exp_trunc[e][r][s] = out.fit_trunc[r][s];
    end
  endtask

  function automatic bit wide_region(int unsigned e, int unsigned r);
    return exp_guest[e][r] > NarrowMax || exp_merge[e][r] > NarrowMax;
  endfunction

  task automatic clear_event(int unsigned e, string name);
    ev_name[e] = name;
    ev_bank[e] = 1'($urandom_range(0, 1));
    for (int r = 0; r < n_regions; r++) begin
      ev_quota[e][r] = even_quota();
      for (int p = 0; p < n_pos; p++) begin
        ev_cand[e][r][p] = '0;
      end
    end
  endtask

  // directed events, the same in every region except where the region picks a variant
  task automatic directed_events();
    int unsigned e;

    e = 0;
    clear_event(e, "empty");

    e = 1;
    clear_event(e, "guests by primary copies");
    for (int r = 0; r < n_regions; r++) begin
      cand_t c;
      int unsigned last;
      last = n_types - 1;
      ev_quota[e][r] = '0;
      ev_quota[e][r][0] = 4'd6;
      for (int s = 1; s < 5; s++) begin
        ev_quota[e][r][s] = 4'd1;
      end
      ev_quota[e][r][last] = 4'd2;
      // every stub a copy, with an L1 copy and without, the projection inside and outside
      ev_cand[e][r][0] = placed(make_cand(r, 0, 6'b000011, 100 + r, 1'b0), 2);
      ev_cand[e][r][1] = placed(make_cand(r, 1, 6'b111100, 110 + r, 1'b0), 2);
      ev_cand[e][r][2] = placed(make_cand(r, 2, 6'b111100, 120 + r, 1'b0), r % 2);
      // a single primary copy, beside an L1 copy, outer, innermost and in L1
      ev_cand[e][r][3] = placed(primary_in(make_cand(r, 3, 6'b000111, 130 + r, 1'b0), 2), 1);
      ev_cand[e][r][4] = placed(primary_in(make_cand(r, 4, 6'b011110, 140 + r, 1'b0), 4), 0);
      ev_cand[e][r][5] = placed(primary_in(make_cand(r, 5, 6'b111100, 150 + r, 1'b0), 2), 2);
      ev_cand[e][r][6] = placed(primary_in(make_cand(r, 6, 6'b001111, 160 + r, 1'b0), 0), 1);
      // the stubs of a guest with a primary L6 copy, which merges into no guest
      ev_cand[e][r][7] = primary_in(twin_of(ev_cand[e][r][1], 7), 5);
      // the stubs of an admitted candidate as copies alone, a guest and no merge
      ev_cand[e][r][8] = with_guest(twin_of(ev_cand[e][r][5], 8), 1'b1);
      // the stubs of an admitted candidate, every one a primary copy, merged
      c = twin_of(ev_cand[e][r][4], 9);
      for (int l = 0; l < NumLayers; l++) begin
        c.stub[l].primary = c.hit[l];
      end
      ev_cand[e][r][9] = c;
      // the last type, a triplet type in the displaced build
      ev_cand[e][r][pos_of(last, 0, 0)] =
          placed(make_cand(r, pos_of(last, 0, 0), 6'b111110, 170 + r, 1'b0), r % 2);
      ev_cand[e][r][pos_of(last, 0, 1)] =
          placed(primary_in(make_cand(r, pos_of(last, 0, 1), 6'b111110, 180 + r, 1'b0), 3), r % 2);
      for (int s = 1; s < last; s++) begin
        ev_cand[e][r][pos_of(s, s%4, r%4)] =
            make_cand(r, pos_of(s, s % 4, r % 4), random_hit(), 600 + 8 * r + s, s % 2 == 1);
      end
    end

    e = 2;
    clear_event(e, "merges within a row");
    for (int r = 0; r < n_regions; r++) begin
      cand_t a;
      cand_t b;
      ev_quota[e][r] = '0;
      ev_quota[e][r][0] = 4'd6;
      ev_quota[e][r][1] = 4'd1;
      ev_quota[e][r][2] = 4'd4;
      ev_quota[e][r][3] = 4'd1;
      // type 0: pairs (0, 1) and (2, 3), then a chain over 0, 1, 2, then (0, 3)
      a = make_cand(r, 0, 6'b001111, 10 + r, 1'b1);
      b = make_cand(r, 2, 6'b011011, 20 + r, 1'b1);
      ev_cand[e][r][pos_of(0, 0, 0)] = a;
      ev_cand[e][r][pos_of(0, 0, 1)] = twin_of(a, pos_of(0, 0, 1));
      ev_cand[e][r][pos_of(0, 0, 2)] = b;
      ev_cand[e][r][pos_of(0, 0, 3)] = twin_of(b, pos_of(0, 0, 3));
      a = make_cand(r, pos_of(0, 1, 0), 6'b111100, 30 + r, 1'b1);
      ev_cand[e][r][pos_of(0, 1, 0)] = a;
      ev_cand[e][r][pos_of(0, 1, 1)] = twin_of(a, pos_of(0, 1, 1));
      ev_cand[e][r][pos_of(0, 1, 2)] = twin_of(a, pos_of(0, 1, 2));
      ev_cand[e][r][pos_of(0, 1, 3)] = make_cand(r, pos_of(0, 1, 3), 6'b110011, 40 + r, 1'b1);
      a = make_cand(r, pos_of(0, 2, 0), 6'b000111, 50 + r, 1'b1);
      ev_cand[e][r][pos_of(0, 2, 0)] = a;
      ev_cand[e][r][pos_of(0, 2, 1)] = make_cand(r, pos_of(0, 2, 1), 6'b000111, 60 + r, 1'b1);
      ev_cand[e][r][pos_of(0, 2, 3)] = twin_of(a, pos_of(0, 2, 3));
      // type 0: a guest at position 0 does not make its twin at position 1 merge
      a = make_cand(r, pos_of(0, 3, 0), 6'b001110, 70 + r, 1'b0);
      ev_cand[e][r][pos_of(0, 3, 0)] = a;
      b = with_guest(twin_of(a, pos_of(0, 3, 1)), 1'b0);
      ev_cand[e][r][pos_of(0, 3, 1)] = b;
      ev_cand[e][r][pos_of(0, 3, 2)] = twin_of(b, pos_of(0, 3, 2));
      // type 1 with a quota of one: A admitted, B truncated, the twin of B truncated and not
      // merged, the twin of A merged
      a = make_cand(r, pos_of(1, 0, 0), 6'b101011, 80 + r, 1'b1);
      b = make_cand(r, pos_of(1, 0, 1), 6'b101011, 90 + r, 1'b1);
      ev_cand[e][r][pos_of(1, 0, 0)] = a;
      ev_cand[e][r][pos_of(1, 0, 1)] = b;
      ev_cand[e][r][pos_of(1, 0, 2)] = twin_of(b, pos_of(1, 0, 2));
      ev_cand[e][r][pos_of(1, 0, 3)] = twin_of(a, pos_of(1, 0, 3));
      // type 2: near twins of position 0, which are admitted, and two that merge
      a = make_cand(r, pos_of(2, 0, 0), 6'b011110, 110 + r, 1'b1);
      ev_cand[e][r][pos_of(2, 0, 0)] = a;
      for (int k = 1; k < SeedsPerPass; k++) begin
        ev_cand[e][r][pos_of(2, 0, k)] = near_twin(a, pos_of(2, 0, k), k - 1);
      end
      ev_cand[e][r][pos_of(2, 1, 0)] = near_twin(a, pos_of(2, 1, 0), 3);
      ev_cand[e][r][pos_of(2, 1, 1)] = near_twin(a, pos_of(2, 1, 1), 4);
      // type 3, quota one: the first position empty, the second admitted, its twins merged
      a = make_cand(r, pos_of(3, 2, 1), 6'b111111, 120 + r, 1'b1);
      ev_cand[e][r][pos_of(3, 2, 1)] = a;
      ev_cand[e][r][pos_of(3, 2, 2)] = twin_of(a, pos_of(3, 2, 2));
      ev_cand[e][r][pos_of(3, 2, 3)] = twin_of(a, pos_of(3, 2, 3));
    end

    e = 3;
    clear_event(e, "merges across rows");
    for (int r = 0; r < n_regions; r++) begin
      cand_t a;
      cand_t b;
      cand_t c;
      ev_quota[e][r] = '0;
      ev_quota[e][r][0] = 4'd3;
      ev_quota[e][r][1] = 4'd3;
      ev_quota[e][r][2] = 4'd3;
      ev_quota[e][r][5] = 4'd3;
      // the last position of a row and the first of the next
      a = make_cand(r, pos_of(0, 0, 3), 6'b001111, 200 + r, 1'b1);
      ev_cand[e][r][pos_of(0, 0, 3)] = a;
      ev_cand[e][r][pos_of(0, 1, 0)] = twin_of(a, pos_of(0, 1, 0));
      // every position of the next row against every one of the row before
      b = make_cand(r, pos_of(0, 1, 2), 6'b110011, 210 + r, 1'b1);
      ev_cand[e][r][pos_of(0, 1, 2)] = b;
      for (int k = 0; k < SeedsPerPass; k++) begin
        ev_cand[e][r][pos_of(0, 2, k)] = twin_of(b, pos_of(0, 2, k));
      end
      // two rows apart, the first row of the next type and a row of a later type
      c = make_cand(r, pos_of(0, 1, 1), 6'b011101, 220 + r, 1'b1);
      ev_cand[e][r][pos_of(0, 1, 1)] = c;
      ev_cand[e][r][pos_of(0, 3, 2)] = twin_of(c, pos_of(0, 3, 2));
      ev_cand[e][r][pos_of(1, 0, 0)] = twin_of(a, pos_of(1, 0, 0));
      ev_cand[e][r][pos_of(1, 0, 1)] = make_cand(r, pos_of(1, 0, 1), 6'b100111, 230 + r, 1'b1);
      ev_cand[e][r][pos_of(1, 1, 3)] = twin_of(c, pos_of(1, 1, 3));
      ev_cand[e][r][pos_of(2, 0, 0)] = twin_of(ev_cand[e][r][pos_of(1, 0, 1)], pos_of(2, 0, 0));
      ev_cand[e][r][pos_of(5, 3, 3)] = twin_of(b, pos_of(5, 3, 3));
      ev_cand[e][r][pos_of(7, 3, 3)] = twin_of(a, pos_of(7, 3, 3));
      // a row ahead with a truncated and a guest position, whose twins in the next row stay
      ev_cand[e][r][pos_of(2, 0, 1)] = make_cand(r, pos_of(2, 0, 1), 6'b001011, 240 + r, 1'b0);
      ev_cand[e][r][pos_of(2, 0, 2)] = make_cand(r, pos_of(2, 0, 2), 6'b001011, 250 + r, 1'b1);
      ev_cand[e][r][pos_of(2, 0, 3)] = make_cand(r, pos_of(2, 0, 3), 6'b001011, 260 + r, 1'b1);
      ev_cand[e][r][pos_of(2, 1, 0)] = make_cand(r, pos_of(2, 1, 0), 6'b001011, 270 + r, 1'b1);
      ev_cand[e][r][pos_of(2, 1, 1)] = twin_of(ev_cand[e][r][pos_of(2, 1, 0)], pos_of(2, 1, 1));
      c = with_guest(twin_of(ev_cand[e][r][pos_of(2, 0, 1)], pos_of(2, 1, 2)), 1'b0);
      ev_cand[e][r][pos_of(2, 1, 2)] = c;
      ev_cand[e][r][pos_of(5, 0, 0)] = twin_of(ev_cand[e][r][pos_of(2, 1, 0)], pos_of(5, 0, 0));
      ev_cand[e][r][pos_of(5, 0, 1)] = twin_of(c, pos_of(5, 0, 1));
    end

    e = 4;
    clear_event(e, "twins of two types with one quota full");
    for (int r = 0; r < n_regions; r++) begin
      cand_t a;
      cand_t b;
      ev_quota[e][r] = '0;
      ev_quota[e][r][0] = 4'd1;
      ev_quota[e][r][1] = 4'd0;
      ev_quota[e][r][3] = 4'd2;
      ev_quota[e][r][4] = 4'd2;
      ev_quota[e][r][6] = 4'd1;
      ev_quota[e][r][7] = 4'd6;
      // type 0 is full after its first candidate, type 1 has no quota
      ev_cand[e][r][pos_of(0, 0, 0)] = make_cand(r, pos_of(0, 0, 0), 6'b000111, 300 + r, 1'b1);
      a = make_cand(r, pos_of(0, 0, 2), 6'b001111, 310 + r, 1'b1);
      b = make_cand(r, pos_of(1, 2, 0), 6'b011110, 320 + r, 1'b1);
      ev_cand[e][r][pos_of(0, 0, 2)] = a;
      ev_cand[e][r][pos_of(1, 2, 0)] = b;
      // the twins of the truncated ones in later types are admitted, then merge their own twins
      ev_cand[e][r][pos_of(3, 0, 1)] = twin_of(a, pos_of(3, 0, 1));
      ev_cand[e][r][pos_of(4, 3, 3)] = twin_of(b, pos_of(4, 3, 3));
      ev_cand[e][r][pos_of(6, 0, 0)] = twin_of(a, pos_of(6, 0, 0));
      ev_cand[e][r][pos_of(7, 0, 0)] = twin_of(b, pos_of(7, 0, 0));
      // type 6 is full after one, and the twin in type 7 of its truncated candidate is admitted
      ev_cand[e][r][pos_of(6, 0, 1)] = make_cand(r, pos_of(6, 0, 1), 6'b101101, 330 + r, 1'b1);
      ev_cand[e][r][pos_of(6, 0, 2)] = make_cand(r, pos_of(6, 0, 2), 6'b101101, 340 + r, 1'b1);
      ev_cand[e][r][pos_of(7, 1, 0)] = twin_of(ev_cand[e][r][pos_of(6, 0, 2)], pos_of(7, 1, 0));
      ev_cand[e][r][pos_of(7, 1, 1)] = twin_of(ev_cand[e][r][pos_of(6, 0, 1)], pos_of(7, 1, 1));
    end

    e = 5;
    clear_event(e, "quotas reached, and one beyond in odd regions");
    for (int r = 0; r < n_regions; r++) begin
      ev_quota[e][r] = '0;
      case (r)
        0: ev_quota[e][r][0] = 4'd12;
        1: ev_quota[e][r][7] = 4'd12;
        2: for (int s = 0; s < 4; s++) ev_quota[e][r][s] = 4'd3;
        3: for (int s = 4; s < 8; s++) ev_quota[e][r][s] = 4'd3;
        4: ev_quota[e][r] = '0;
        5: begin
          ev_quota[e][r][1] = 4'd5;
          ev_quota[e][r][6] = 4'd7;
        end
        6: ev_quota[e][r] = even_quota();
        default: begin
          ev_quota[e][r][2] = 4'd1;
          ev_quota[e][r][3] = 4'd9;
          ev_quota[e][r][7] = 4'd2;
        end
      endcase
      for (int s = 0; s < n_types; s++) begin
        int unsigned n;
        n = 32'(ev_quota[e][r][s]) + r % 2;
        for (int i = 0; i < n && i < SeedsPerEngine; i++) begin
          ev_cand[e][r][s*SeedsPerEngine+i] =
              make_cand(r, s * SeedsPerEngine + i, 6'b000111, 1000 + s * SeedsPerEngine + i, 1'b1);
        end
      end
    end

    e = 6;
    clear_event(e, "quota sums below the slots, and slots left empty");
    for (int r = 0; r < n_regions; r++) begin
      ev_quota[e][r] = '0;
      for (int s = 0; s < n_types; s++) begin
        ev_quota[e][r][s] = FitQuotaW'((s + r) % 3 == 0);
      end
      for (int p = 0; p < n_pos; p += 3) begin
        ev_cand[e][r][p] = make_cand(r, p, random_hit(), 1100 + p, 1'b1);
      end
    end

    e = 7;
    clear_event(e, "every position distinct");
    for (int r = 0; r < n_regions; r++) begin
      ev_quota[e][r] = (r < 4) ? even_quota() : random_quota();
      for (int p = 0; p < n_pos; p++) begin
        ev_cand[e][r][p] = make_cand(r, p, 6'b011011, 1200 + p, 1'b1);
      end
    end

    e = 8;
    clear_event(e, "every position filled, forty stub sets");
    for (int r = 0; r < n_regions; r++) begin
      ev_quota[e][r] = (r < 4) ? even_quota() : random_quota();
      for (int p = 0; p < n_pos; p++) begin
        ev_cand[e][r][p] = make_cand(r, p, 6'b101011, 1400 + (p * 7) % 40, 1'b1);
      end
    end

    e = 9;
    clear_event(e, "every position filled, a guest in every third");
    for (int r = 0; r < n_regions; r++) begin
      ev_quota[e][r] = random_quota();
      for (int p = 0; p < n_pos; p++) begin
        ev_cand[e][r][p] = make_cand(r, p, random_hit(), 1500 + p % 29, p % 3 != 0);
      end
    end

    e = 10;
    clear_event(e, "every position filled, one stub set per row");
    for (int r = 0; r < n_regions; r++) begin
      ev_quota[e][r] = random_quota();
      for (int p = 0; p < n_pos; p++) begin
        ev_cand[e][r][p] = make_cand(r, p, 6'b110110, 1600 + p / SeedsPerPass, 1'b1);
      end
    end

    e = 11;
    clear_event(e, "the first type admitted in full, its twins in every later type");
    for (int r = 0; r < n_regions; r++) begin
      ev_quota[e][r] = even_quota();
      for (int p = 0; p < n_pos; p++) begin
        if (p < SeedsPerEngine) begin
          ev_cand[e][r][p] = make_cand(r, p, 6'b001111, 1700 + p % 2, 1'b1);
        end else if (p % 3 == 0) begin
          ev_cand[e][r][p] = twin_of(ev_cand[e][r][p%2], p);
        end
      end
    end

    e = 12;
    clear_event(e, "guests beside the candidates they share stubs with");
    for (int r = 0; r < n_regions; r++) begin
      cand_t a;
      cand_t c;
      ev_quota[e][r] = '0;
      ev_quota[e][r][2] = 4'd6;
      ev_quota[e][r][3] = 4'd2;
      ev_quota[e][r][4] = 4'd1;
      ev_quota[e][r][5] = 4'd3;
      // a guest with two stubs of an admitted candidate in its row, then the candidate's twin
      a = make_cand(r, pos_of(2, 0, 0), 6'b011110, 200, 1'b1);
      ev_cand[e][r][pos_of(2, 0, 0)] = a;
      ev_cand[e][r][pos_of(2, 0, 1)] =
          sharing(make_cand(r, pos_of(2, 0, 1), 6'b000111, 201, 1'b0), a, 6'b000110);
      ev_cand[e][r][pos_of(2, 0, 2)] = twin_of(a, pos_of(2, 0, 2));
      // the same in the next row, with an L1 guest
      c = make_cand(r, pos_of(2, 1, 3), 6'b111010, 210, 1'b1);
      ev_cand[e][r][pos_of(2, 1, 3)] = c;
      ev_cand[e][r][pos_of(2, 2, 0)] =
          sharing(make_cand(r, pos_of(2, 2, 0), 6'b011011, 211, 1'b0), c, 6'b011000);
      ev_cand[e][r][pos_of(2, 2, 1)] = twin_of(c, pos_of(2, 2, 1));
      // the stubs of an admitted candidate of a lower type as copies alone
      ev_cand[e][r][pos_of(3, 0, 0)] = with_guest(twin_of(a, pos_of(3, 0, 0)), 1'b1);
      ev_cand[e][r][pos_of(3, 0, 1)] = make_cand(r, pos_of(3, 0, 1), 6'b110110, 220, 1'b1);
      // a type with a quota of one: admitted, a guest, then one truncated
      ev_cand[e][r][pos_of(4, 0, 0)] = make_cand(r, pos_of(4, 0, 0), 6'b111100, 230, 1'b1);
      ev_cand[e][r][pos_of(4, 0, 1)] = make_cand(r, pos_of(4, 0, 1), 6'b111100, 231, 1'b0);
      ev_cand[e][r][pos_of(4, 0, 2)] = make_cand(r, pos_of(4, 0, 2), 6'b111100, 232, 1'b1);
      // a type without a quota, where a guest is counted as a guest
      ev_cand[e][r][pos_of(6, 1, 0)] = make_cand(r, pos_of(6, 1, 0), 6'b001111, 240, 1'b0);
      ev_cand[e][r][pos_of(6, 1, 1)] = make_cand(r, pos_of(6, 1, 1), 6'b001111, 241, 1'b1);
      // guests in every position of a row, and a full row of candidates after it
      for (int k = 0; k < SeedsPerPass; k++) begin
        ev_cand[e][r][pos_of(5, 2, k)] = make_cand(r, pos_of(5, 2, k), random_hit(), 250 + k, 1'b0);
        ev_cand[e][r][pos_of(5, 3, k)] = make_cand(r, pos_of(5, 3, k), random_hit(), 260 + k, 1'b1);
      end
    end
  endtask

  // random events: a pool of stub sets per region, near twins, guests and quotas
  task automatic random_region(int unsigned e, int unsigned r, int unsigned fill, int unsigned pool,
                               int unsigned guests, int unsigned nears);
    cand_t sets[$];
    for (int i = 0; i < pool; i++) begin
      sets.push_back(make_cand(r, 0, random_hit(), $urandom_range(0, KeyRange - 1), 1'b1));
    end
    ev_quota[e][r] = ($urandom_range(0, 3) == 0) ? even_quota() : random_quota();
    for (int p = 0; p < n_pos; p++) begin
      ev_cand[e][r][p] = '0;
      if ($urandom_range(0, 99) < fill) begin
        cand_t c;
        c = twin_of(sets[$urandom_range(0, pool-1)], p);
        if ($urandom_range(0, 99) < nears) begin
          c = near_twin(c, p, $urandom_range(0, 6));
        end
        if ($urandom_range(0, 99) < guests) begin
          c = with_guest(c, 1'b1);
        end
        ev_cand[e][r][p] = c;
      end
    end
  endtask

  task automatic random_events();
    int unsigned fills[4] = '{15, 45, 80, 100};
    int unsigned pools[4] = '{2, 6, 24, 200};
    for (int e = NumDirected; e < n_events; e++) begin
      clear_event(e, "random");
      for (int r = 0; r < n_regions; r++) begin
        int unsigned fill;
        int unsigned pool;
        int unsigned guests;
        int unsigned nears;
        fill   = fills[$urandom_range(0, 3)];
        pool   = pools[$urandom_range(0, 3)];
        guests = $urandom_range(0, 2) * 15;
        nears  = $urandom_range(0, 2) * 20;
        if (Wide) begin
          fill   = 100;
          pool   = $urandom_range(1, 4);
          guests = $urandom_range(0, 1) * 60;
        end
        random_region(e, r, fill, pool, guests, nears);
      end
    end
  endtask

  // events whose counts the report does not hold
  task automatic wide_events();
    for (int e = 0; e < NumDirected; e++) begin
      clear_event(e, "wide");
      for (int r = 0; r < n_regions; r++) begin
        ev_quota[e][r] = (e % 2 == 0) ? even_quota() : random_quota();
        for (int p = 0; p < n_pos; p++) begin
          case ((e + r) % 4)
            0: ev_cand[e][r][p] = make_cand(r, p, 6'b001111, 1800, 1'b1);
            1: ev_cand[e][r][p] = make_cand(r, p, random_hit(), 1800 + p, 1'b0);
            2: ev_cand[e][r][p] = make_cand(r, p, 6'b001111, 1800 + p % 3, p % 4 != 0);
            default: begin
              if (p % 2 == 0) begin
                ev_cand[e][r][p] = make_cand(r, p, 6'b111111, 1900, 1'b1);
              end
            end
          endcase
        end
      end
    end
  endtask

  // candidate buffer model, two pages, read latency ReadLatency
  cand5_t      cbuf       [          2] [Regions] [  NumPos];
  cand_rd_t    rd_pipe    [ReadLatency] [Regions];
  int unsigned rd_count   [          2] [Regions] [ NumRows];

  // fit input capture per page
  int unsigned wr_count   [          4] [Regions] [NumSlots];
  cand5_t      wr_data    [          4] [Regions] [NumSlots];
  int unsigned wr_last    [          4];
  int unsigned start_cycle[  NumEvents];
  int unsigned reported   [  NumEvents];

  function automatic row5_t garbage_row();
    logic [$bits(row5_t)-1:0] bits;
    bits = '0;
    for (int i = 0; i < $bits(row5_t); i += 32) begin
      bits = (bits << 32) | $bits(row5_t)'($urandom());
    end
    return row5_t'(bits);
  endfunction

  function automatic string cand_text(cand_t cand);
    logic [NumLayers-1:0] primary;
    for (int l = 0; l < NumLayers; l++) begin
      primary[l] = cand.stub[l].primary;
    end
    return $sformatf(
        "valid %0d cid %0d/%0d/%0d hit %b primary %b rinv %h",
        cand.valid,
        cand.cid.region,
        cand.cid.stype,
        cand.cid.index,
        cand.hit,
        primary,
        cand.par.rinv
    );
  endfunction

  function automatic bit in_lane(int unsigned e, int unsigned r, int unsigned pos);
    for (int k = 0; k < n_slots; k++) begin
      if (exp_slot[e][r][k].valid && 32'(exp_slot[e][r][k].cid.stype) * SeedsPerEngine
          + 32'(exp_slot[e][r][k].cid.index) == pos) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // The outcome of the guest event is also checked against the model's lanes, so that a model
  // which still reads the L1 position fails here as well as the design.
  task automatic check_guest_event();
    int unsigned last;
    last = n_types - 1;
    for (int r = 0; r < n_regions; r++) begin
      int unsigned dropped[$];
      int unsigned admitted[$];
      dropped  = '{0, 1, 2, 8, 9, pos_of(last, 0, 0)};
      admitted = '{3, 4, 5, 6, 7, pos_of(last, 0, 1)};
      foreach (dropped[i]) begin
        if (in_lane(1, r, dropped[i])) begin
          fail($sformatf("guest event region %0d position %0d admitted", r, dropped[i]));
        end
      end
      foreach (admitted[i]) begin
        if (!in_lane(1, r, admitted[i])) begin
          fail($sformatf("guest event region %0d position %0d not admitted", r, admitted[i]));
        end
      end
      if (exp_guest[1][r] < 5 || exp_merge[1][r] < 1) begin
        fail($sformatf("guest event region %0d with %0d guests and %0d merges", r,
                       exp_guest[1][r], exp_merge[1][r]));
      end
    end
  endtask

  task automatic check_event(int unsigned e);
    int unsigned page;
    page = e % 4;
    for (int r = 0; r < n_regions; r++) begin
      for (int row = 0; row < NumRows; row++) begin
        if (rd_count[e%2][r][row] != 1) begin
          fail($sformatf(
               "event %0d region %0d row %0d read %0d times", e, r, row, rd_count[e%2][r][row]));
        end
      end
      for (int k = 0; k < n_slots; k++) begin
        if (wr_count[page][r][k] != 1) begin
          fail($sformatf(
               "event %0d region %0d slot %0d written %0d times", e, r, k, wr_count[page][r][k]));
        end
        if (exp_slot[e][r][k].valid != wr_data[page][r][k].valid
            || (exp_slot[e][r][k].valid && exp_slot[e][r][k] != cand_of(wr_data[page][r][k]))) begin
          $display("expected %s", cand_text(exp_slot[e][r][k]));
          $display("seen     %s", cand_text(cand_of(wr_data[page][r][k])));
          fail($sformatf("event %0d (%s) region %0d slot %0d", e, ev_name[e], r, k));
        end
        if (exp_slot[e][r][k].valid) begin
          int unsigned pos;
          pos = 32'(exp_slot[e][r][k].cid.stype) * SeedsPerEngine + 32'(exp_slot[e][r][k].cid.index);
          if (wr_data[page][r][k].par.d0 != ev_d0[e][r][pos]) begin
            fail($sformatf("event %0d region %0d slot %0d d0 %h, expected %h", e, r, k,
                           wr_data[page][r][k].par.d0, ev_d0[e][r][pos]));
          end
        end
      end
    end
    if (wr_last[page] >= start_cycle[e] + WriteDeadline) begin
      fail($sformatf(
           "event %0d last fit input write in cycle W+%0d", e, wr_last[page] - start_cycle[e]));
    end
    if (reported[e] != 1) begin
      fail($sformatf("event %0d reported %0d times", e, reported[e]));
    end
  endtask

  task automatic check_report(int unsigned e);
    for (int r = 0; r < n_regions; r++) begin
      if (32'(rpt_guest[r]) != exp_guest[e][r] || 32'(rpt_merge[r]) != exp_merge[e][r]) begin
        fail($sformatf(
             "event %0d (%s) region %0d guests %0d merges %0d, expected %0d %0d",
             e,
             ev_name[e],
             r,
             rpt_guest[r],
             rpt_merge[r],
             exp_guest[e][r],
             exp_merge[e][r]
             ));
      end
      for (int s = 0; s < n_types; s++) begin
        if (32'(rpt_trunc[r][s]) != exp_trunc[e][r][s]) begin
          fail($sformatf(
               "event %0d (%s) region %0d type %0d fit truncation %0d, expected %0d",
               e,
               ev_name[e],
               r,
               s,
               rpt_trunc[r][s],
               exp_trunc[e][r][s]
               ));
        end
      end
    end
  endtask

  always @(negedge clk) begin
    cycle <= cycle + 1;
    if (cycle > RunEnd + 100) begin
      fail("watchdog");
    end
  end

  initial begin
    int unsigned e;
    int unsigned seed;
    int unsigned admitted;
    int unsigned guests;
    int unsigned merges;
    int unsigned truncs;
    int unsigned wide_regions;

    if ($value$plusargs("SEED=%d", seed)) begin
      void'($urandom(seed));
    end
    model = new();
    model.num_types = Types;
    if (Wide) begin
      wide_events();
    end else begin
      directed_events();
    end
    random_events();
    // every candidate its own d0, which the merge test must ignore
    for (int i = 0; i < n_events; i++) begin
      for (int r = 0; r < n_regions; r++) begin
        for (int p = 0; p < n_pos; p++) begin
          ev_d0[i][r][p] = FitD0 ? D0W'($urandom()) : '0;
        end
      end
    end
    admitted = 0;
    guests = 0;
    merges = 0;
    truncs = 0;
    wide_regions = 0;
    for (int i = 0; i < n_events; i++) begin
      for (int r = 0; r < n_regions; r++) begin
        expect_region(i, r);
        for (int k = 0; k < n_slots; k++) begin
          admitted += 32'(exp_slot[i][r][k].valid);
        end
        guests += exp_guest[i][r];
        merges += exp_merge[i][r];
        for (int s = 0; s < n_types; s++) begin
          truncs += exp_trunc[i][r][s];
        end
        wide_regions += 32'(wide_region(i, r));
      end
      start_cycle[i] = FirstStart + EventGap * i;
      reported[i] = 0;
    end
    if (!Wide) begin
      check_guest_event();
    end

    win = '0;
    cfg[0] = DefaultConsts;
    cfg[1] = DefaultConsts;
    for (int r = 0; r < n_regions; r++) begin
      cb_rd_data[r] = garbage_row();
      for (int i = 0; i < ReadLatency; i++) begin
        rd_pipe[i][r] = '0;
      end
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    e = 0;
    while (cycle < RunEnd) begin
      @(negedge clk);

      // read data of the requests ReadLatency cycles ago, anything when there is none
      for (int r = 0; r < n_regions; r++) begin
        cand_rd_t rd;
        rd = rd_pipe[ReadLatency-1][r];
        cb_rd_data[r] = garbage_row();
        if (rd.valid) begin
          for (int k = 0; k < SeedsPerPass; k++) begin
            cb_rd_data[r][k] = cbuf[rd.page][r][32'(rd.row)*SeedsPerPass+k];
          end
        end
        for (int i = ReadLatency - 1; i > 0; i--) begin
          rd_pipe[i][r] = rd_pipe[i-1][r];
        end
        rd_pipe[0][r] = cb_rd[r];
        if (cb_rd[r].valid) begin
          int unsigned w;
          if (e == 0) begin
            fail("candidate read before the first window");
          end
          w = start_cycle[e-1];
          if (cycle - w >= ReadDeadline || cycle == w) begin
            fail($sformatf("candidate read in cycle W+%0d", cycle - w));
          end
          if (32'(cb_rd[r].row) >= NumRows) begin
            fail($sformatf("read of row %0d beyond the buffer", cb_rd[r].row));
          end else if (cb_rd[r].page != 1'((e - 1) % 2)) begin
            fail($sformatf("read of page %0d for event %0d", cb_rd[r].page, e - 1));
          end else begin
            rd_count[cb_rd[r].page][r][cb_rd[r].row]++;
          end
        end
      end

      // fit input writes
      for (int r = 0; r < n_regions; r++) begin
        if (fit_wr[r].en) begin
          if (e == 0 || fit_wr[r].page != 2'((e - 1) % 4)) begin
            fail($sformatf("fit input write of page %0d", fit_wr[r].page));
          end
          wr_count[fit_wr[r].page][r][fit_wr[r].slot]++;
          wr_data[fit_wr[r].page][r][fit_wr[r].slot] = fit_wr[r].cand;
          wr_last[fit_wr[r].page] = cycle;
        end
      end

      // reports
      if (rpt_valid) begin
        if (e == 0 || 32'(rpt_event) != (e - 1) % 256) begin
          fail($sformatf("report of event %0d", rpt_event));
        end
        if (cycle >= start_cycle[e-1] + WriteDeadline) begin
          fail($sformatf("report in cycle W+%0d", cycle - start_cycle[e-1]));
        end
        reported[e-1]++;
        check_report(e - 1);
      end

      // event checks at the deadline
      for (int i = 0; i < n_events; i++) begin
        if (cycle == start_cycle[i] + WriteDeadline) begin
          check_event(i);
        end
      end

      // window starts, with the buffer page and the bank of the event loaded a cycle before
      win = '0;
      if (e < n_events && cycle == start_cycle[e] - 1) begin
        for (int r = 0; r < n_regions; r++) begin
          for (int p = 0; p < n_pos; p++) begin
            cbuf[e%2][r][p] = widen(ev_cand[e][r][p], ev_d0[e][r][p]);
          end
          for (int row = 0; row < NumRows; row++) begin
            rd_count[e%2][r][row] = 0;
          end
        end
      end
      // the admission unit takes the quotas at its window start, so the bank can be rewritten in
      // the cycle after the previous start
      if (e < n_events && cycle == start_cycle[e] - LoadLead) begin
        for (int r = 0; r < n_regions; r++) begin
          for (int s = 0; s < n_types; s++) begin
            cfg[ev_bank[e]].fit_quota[r][s] = ev_quota[e][r][s];
          end
        end
      end
      if (e < n_events && cycle == start_cycle[e]) begin
        win.start = 1'b1;
        win.desc.valid = 1'b1;
        win.desc.number = EvtW'(e);
        win.desc.bank = ev_bank[e];
        for (int r = 0; r < n_regions; r++) begin
          for (int k = 0; k < n_slots; k++) begin
            wr_count[e%4][r][k] = 0;
          end
        end
        wr_last[e%4] = 0;
        e++;
      end
    end

    $display("%0d seed types, %0d parameters, %0d events, %0d admitted, %0d guests, %0d merged, %0d truncated",
             Types, NumPar, NumEvents, admitted, guests, merges, truncs);
    if (Wide && wide_regions == 0) begin
      fail("no region holds more guests or merges than six bits");
    end
    if (Wide) begin
      $display("PASS admit, wide counts");
    end else begin
      $display("PASS admit");
    end
    $finish;
  end

endmodule
