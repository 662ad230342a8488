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
  localparam int unsigned NumDirected = 21;
  localparam int unsigned NumEvents = NumDirected + NumRandom;
  localparam int unsigned NarrowMax = 63;
  // The quotas of an event go out on the table write bus in the slot before its window. The
  // router reports an event about two and a half slots before its admission starts, as in the
  // schedule, so the reports of the next two events arrive while it waits.
  localparam int unsigned LoadLead = EventGap - 1;
  localparam int unsigned RefusalLead = 2 * EventGap + EventGap / 2 + 10;
  localparam int unsigned FirstStart = RefusalLead + 20;
  localparam int unsigned NumMemories = gct_pkg::NumRegions * MemsPerRegion;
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
  logic                          rtr_valid;
  logic        [       EvtW-1:0] rtr_event;
  logic        [     TruncW-1:0] rtr_port  [NumMemories];
  logic        [     TruncW-1:0] rtr_budget[NumMemories];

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
        .clk_i             (clk),
        .rst_ni            (rst_n),
        .win_admit_i       (win),
        .const_wr_i        (const_wr),
        .rtr_rpt_valid_i   (rtr_valid),
        .rtr_rpt_event_i   (rtr_event),
        .rtr_port_trunc_i  (rtr_port),
        .rtr_budget_trunc_i(rtr_budget),
        .cb_rd_o           (cb_rd),
        .cb_rd_data_i      (cb_rd_data),
        .fit_wr_o          (fit_wr),
        .rpt_valid_o       (rpt_valid),
        .rpt_event_o       (rpt_event),
        .rpt_guest_o       (rpt_guest),
        .rpt_merge_o       (rpt_merge),
        .rpt_fit_trunc_o   (rpt_trunc)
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
        .clk_i             (clk),
        .rst_ni            (rst_n),
        .win_admit_i       (win),
        .const_wr_i        (const_wr),
        .rtr_rpt_valid_i   (rtr_valid),
        .rtr_rpt_event_i   (rtr_event),
        .rtr_port_trunc_i  (rtr_port),
        .rtr_budget_trunc_i(rtr_budget),
        .cb_rd_o           (cb_rd),
        .cb_rd_data_i      (rd_data),
        .fit_wr_o          (wr),
        .rpt_valid_o       (rpt_valid),
        .rpt_event_o       (rpt_event),
        .rpt_guest_o       (rpt_guest),
        .rpt_merge_o       (rpt_merge),
        .rpt_fit_trunc_o   (rpt_trunc)
    );
  end

  // events and their expected results from the model
  cand_t ev_cand[NumEvents][Regions][NumPos];
  logic [D0W-1:0] ev_d0[NumEvents][Regions][NumPos];
  logic ev_bank[NumEvents];
  logic [NumSeedTypesMax-1:0][FitQuotaW-1:0] ev_quota[NumEvents][Regions];
  string ev_name[NumEvents];
  bit ev_refused[NumEvents][Regions];
  logic [TruncW-1:0] ev_port[NumEvents][NumMemories];
  logic [TruncW-1:0] ev_budget[NumEvents][NumMemories];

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

  // a guest by the rule of admission, or a candidate of the region
  function automatic cand_t with_guest(cand_t cand, bit guest);
    if (cand.hit[0]) begin
      cand.stub[0].primary = !guest;
    end else begin
      cand.outside = guest;
      if (!guest) begin
        cand.stub[inner_of(cand)].primary = 1'b1;
      end
    end
    return cand;
  endfunction

  // without an L1 stub, a guest with the projection inside
  function automatic cand_t secondary_only(cand_t cand);
    cand.outside = 1'b0;
    for (int l = 0; l < NumLayers; l++) begin
      cand.stub[l].primary = 1'b0;
    end
    return cand;
  endfunction

  // every primary bit and the outside flag random, where the rule does not read them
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
    cand.outside    = 1'($urandom_range(0, 1));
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
      // the L1 hit taken away or added, which changes the rank and keeps the other stubs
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
      // other primary bits of the outer stubs where the innermost stub is an L1 stub or a
      // primary copy, and with an L1 stub the other outside flag, none of which changes the
      // outcome of the merge test or the guest test
      default: begin
        for (int l = 0; l < NumLayers; l++) begin
          if (cand.hit[l] && l != inner_of(cand) &&
              (cand.hit[0] || cand.stub[inner_of(cand)].primary)) begin
            near.stub[l].primary = !near.stub[l].primary;
          end
        end
        if (cand.hit[0]) begin
          near.outside = !near.outside;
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
        out.outside[r].push_back(ev_cand[e][r][p].outside);
      end
    end
    out.refused[r] = ev_refused[e][r];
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

  // router refusals of a region in one memory, port truncation, budget truncation or both
  task automatic refuse_in(int unsigned e, int unsigned r, int unsigned index, bit port,
                           bit budget);
    int unsigned m;
    m = r * MemsPerRegion + index;
    if (port) begin
      ev_port[e][m] = TruncW'($urandom_range(1, 2 ** TruncW - 1));
    end
    if (budget) begin
      ev_budget[e][m] = TruncW'($urandom_range(1, 2 ** TruncW - 1));
    end
    ev_refused[e][r] = ev_refused[e][r] || port || budget;
  endtask

  task automatic set_refusal(int unsigned e, int unsigned r, bit on);
    ev_refused[e][r] = 1'b0;
    for (int i = 0; i < MemsPerRegion; i++) begin
      ev_port[e][r*MemsPerRegion+i]   = '0;
      ev_budget[e][r*MemsPerRegion+i] = '0;
    end
    if (on) begin
      int unsigned kind;
      kind = $urandom_range(0, 2);
      refuse_in(e, r, $urandom_range(0, MemsPerRegion - 1), kind != 1, kind != 0);
      if ($urandom_range(0, 2) == 0) begin
        refuse_in(e, r, $urandom_range(0, MemsPerRegion - 1), $urandom_range(0, 1) == 1,
                  $urandom_range(0, 1) == 1);
      end
    end
  endtask

  task automatic clear_event(int unsigned e, string name);
    ev_name[e] = name;
    ev_bank[e] = 1'($urandom_range(0, 1));
    for (int r = 0; r < n_regions; r++) begin
      set_refusal(e, r, $urandom_range(0, 1) == 1);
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
    clear_event(e, "guests");
    for (int r = 0; r < n_regions; r++) begin
      cand_t c;
      set_refusal(e, r, 1'b1);
      ev_quota[e][r] = '0;
      ev_quota[e][r][0] = 4'd6;
      for (int s = 1; s < 7 && s < n_types; s++) begin
        ev_quota[e][r][s] = 4'd1;
      end
      // a secondary L1 stub, and a primary one with the outside flag set, which is admitted
      ev_cand[e][r][0] = make_cand(r, 0, 6'b000011, 100 + r, 1'b0);
      c = make_cand(r, 1, 6'b000011, 200 + r, 1'b1);
      c.outside = 1'b1;
      ev_cand[e][r][1] = c;
      // no L1 stub and the outside flag set
      ev_cand[e][r][2] = make_cand(r, 2, 6'b111100, 300 + r, 1'b0);
      // no L1 stub, outside clear and every stub a secondary copy in a region with a refusal,
      // then its twin with a primary L6 stub, which is admitted
      c = secondary_only(make_cand(r, 3, 6'b110100, 400 + r, 1'b1));
      ev_cand[e][r][3] = c;
      c = twin_of(c, 9);
      c.stub[5].primary = 1'b1;
      ev_cand[e][r][9] = c;
      // a guest and then its twin with the outside flag clear, which is admitted
      ev_cand[e][r][4] = make_cand(r, 4, 6'b001110, 500 + r, 1'b0);
      c = with_guest(twin_of(ev_cand[e][r][4], 5), 1'b0);
      ev_cand[e][r][5] = c;
      ev_cand[e][r][6] = twin_of(c, 6);
      // a secondary L1 stub with the outside flag clear, and its twin with a primary one
      c = make_cand(r, 7, 6'b100101, 700 + r, 1'b0);
      c.outside = 1'b0;
      ev_cand[e][r][7] = c;
      ev_cand[e][r][8] = with_guest(twin_of(c, 8), 1'b0);
      for (int s = 1; s < n_types; s++) begin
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
      // type 1 with a quota of one: A admitted, B refused, the twin of B refused and not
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
      // a row ahead with a refused and a guest position, whose twins in the next row stay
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
      // the twins of the refused ones in later types are admitted, then merge their own twins
      ev_cand[e][r][pos_of(3, 0, 1)] = twin_of(a, pos_of(3, 0, 1));
      ev_cand[e][r][pos_of(4, 3, 3)] = twin_of(b, pos_of(4, 3, 3));
      ev_cand[e][r][pos_of(6, 0, 0)] = twin_of(a, pos_of(6, 0, 0));
      ev_cand[e][r][pos_of(7, 0, 0)] = twin_of(b, pos_of(7, 0, 0));
      // type 6 is full after one, and the twin in type 7 of its refused candidate is admitted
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
    clear_event(e, "refusals by region");
    for (int r = 0; r < n_regions; r++) begin
      cand_t c;
      cand_t g;
      // no refusal in regions 0, 2 and 4, whose neighbours have them
      set_refusal(e, r, 1'b0);
      case (r)
        1: refuse_in(e, r, 0, 1'b1, 1'b0);
        3: refuse_in(e, r, 7, 1'b0, 1'b1);
        5: refuse_in(e, r, 3, 1'b1, 1'b1);
        6: refuse_in(e, r, 2, 1'b1, 1'b0);
        7: refuse_in(e, r, 5, 1'b0, 1'b1);
        default: ;
      endcase
      ev_quota[e][r] = '0;
      ev_quota[e][r][2] = 4'd6;
      ev_quota[e][r][3] = 4'd2;
      ev_quota[e][r][4] = 4'd2;
      ev_quota[e][r][5] = 4'd2;
      // every stub a secondary copy, then its twin with a primary L5 stub
      c = secondary_only(make_cand(r, pos_of(2, 0, 0), 6'b011110, 100, 1'b1));
      ev_cand[e][r][pos_of(2, 0, 0)] = c;
      c = twin_of(c, pos_of(2, 0, 1));
      c.stub[4].primary = 1'b1;
      ev_cand[e][r][pos_of(2, 0, 1)] = c;
      // the same, followed by an L1 guest that shares two stubs with it, and by a third one
      // that shares two stubs with the guest
      c = secondary_only(make_cand(r, pos_of(2, 1, 0), 6'b111100, 110, 1'b1));
      ev_cand[e][r][pos_of(2, 1, 0)] = c;
      g = sharing(make_cand(r, pos_of(2, 1, 1), 6'b001101, 111, 1'b0), c, 6'b001100);
      ev_cand[e][r][pos_of(2, 1, 1)] = g;
      c = secondary_only(make_cand(r, pos_of(2, 1, 2), 6'b011100, 112, 1'b1));
      ev_cand[e][r][pos_of(2, 1, 2)] = sharing(c, g, 6'b001100);
      // the outside flag set, a primary stub, and a secondary-only candidate in a later type
      c = secondary_only(make_cand(r, pos_of(3, 0, 0), 6'b011010, 120, 1'b1));
      c.outside = 1'b1;
      ev_cand[e][r][pos_of(3, 0, 0)] = c;
      ev_cand[e][r][pos_of(4, 0, 0)] = make_cand(r, pos_of(4, 0, 0), 6'b011110, 130, 1'b1);
      ev_cand[e][r][pos_of(5, 0, 0)] =
          secondary_only(make_cand(r, pos_of(5, 0, 0), 6'b110110, 140, 1'b1));
    end

    e = 13;
    clear_event(e, "guests of rank 2 after the candidates they take out");
    for (int r = 0; r < n_regions; r++) begin
      cand_t a;
      cand_t b;
      cand_t g;
      int unsigned p;
      ev_quota[e][r] = '0;
      ev_quota[e][r][0] = 4'd1;
      ev_quota[e][r][2] = 4'd6;
      ev_quota[e][r][3] = 4'd2;
      ev_quota[e][r][4] = 4'd1;
      ev_quota[e][r][5] = 4'd1;
      ev_quota[e][r][6] = 4'd1;
      // same row: admitted, merged into it, the guest, and a twin after the guest
      a = make_cand(r, pos_of(2, 0, 0), 6'b011110, 200, 1'b1);
      ev_cand[e][r][pos_of(2, 0, 0)] = a;
      ev_cand[e][r][pos_of(2, 0, 1)] = twin_of(a, pos_of(2, 0, 1));
      g = sharing(make_cand(r, pos_of(2, 0, 2), 6'b000111, 201, 1'b0), a, 6'b000110);
      ev_cand[e][r][pos_of(2, 0, 2)] = g;
      ev_cand[e][r][pos_of(2, 0, 3)] = twin_of(a, pos_of(2, 0, 3));
      // the last position of a row and the first of the next, then a candidate that is admitted
      a = make_cand(r, pos_of(2, 1, 3), 6'b111010, 210, 1'b1);
      ev_cand[e][r][pos_of(2, 1, 3)] = a;
      ev_cand[e][r][pos_of(2, 2, 0)] =
          sharing(make_cand(r, pos_of(2, 2, 0), 6'b011011, 211, 1'b0), a, 6'b011000);
      ev_cand[e][r][pos_of(2, 2, 1)] = make_cand(r, pos_of(2, 2, 1), 6'b111010, 212, 1'b1);
      // one guest that takes out two candidates ahead of it in its row, and not the one between
      a = make_cand(r, pos_of(2, 3, 0), 6'b001110, 230, 1'b1);
      b = make_cand(r, pos_of(2, 3, 1), 6'b110100, 231, 1'b1);
      ev_cand[e][r][pos_of(2, 3, 0)] = a;
      ev_cand[e][r][pos_of(2, 3, 1)] = b;
      ev_cand[e][r][pos_of(2, 3, 2)] = make_cand(r, pos_of(2, 3, 2), 6'b110110, 232, 1'b1);
      g = sharing(make_cand(r, pos_of(2, 3, 3), 6'b111111, 233, 1'b0), a, 6'b001010);
      ev_cand[e][r][pos_of(2, 3, 3)] = sharing(g, b, 6'b110000);
      // rows apart: two candidates with a stub each of the guest's two, merged twins of the first
      // ahead of the guest and a twin after it, the guest in the first or the last row of its type
      p = (r % 2 == 1) ? pos_of(5, 0, 0) : pos_of(5, 3, 3);
      a = make_cand(r, pos_of(3, 0, 0), 6'b011110, 220, 1'b1);
      g = sharing(make_cand(r, p, 6'b001111, 222, 1'b0), a, 6'b000110);
      b = sharing(make_cand(r, pos_of(3, 0, 1), 6'b111100, 221, 1'b1), g, 6'b001100);
      ev_cand[e][r][pos_of(3, 0, 0)] = a;
      ev_cand[e][r][pos_of(3, 0, 1)] = b;
      ev_cand[e][r][p] = g;
      ev_cand[e][r][pos_of(4, 0, 0)] = twin_of(a, pos_of(4, 0, 0));
      ev_cand[e][r][pos_of(6, 0, 0)] = twin_of(a, pos_of(6, 0, 0));
    end

    e = 14;
    clear_event(e, "guests of rank 2 ahead of the candidates they decide");
    for (int r = 0; r < n_regions; r++) begin
      cand_t g;
      cand_t c;
      ev_quota[e][r] = '0;
      ev_quota[e][r][0] = 4'd2;
      ev_quota[e][r][2] = 4'd4;
      ev_quota[e][r][3] = 4'd2;
      ev_quota[e][r][4] = 4'd2;
      ev_quota[e][r][5] = 4'd1;
      ev_quota[e][r][7] = 4'd1;
      // same row: the guest, a candidate of rank 0, one of rank 2, and a twin of the first
      g = make_cand(r, pos_of(2, 0, 0), 6'b001111, 300, 1'b0);
      ev_cand[e][r][pos_of(2, 0, 0)] = g;
      c = sharing(make_cand(r, pos_of(2, 0, 1), 6'b011110, 301, 1'b1), g, 6'b000110);
      ev_cand[e][r][pos_of(2, 0, 1)] = c;
      ev_cand[e][r][pos_of(2, 0, 2)] =
          sharing(make_cand(r, pos_of(2, 0, 2), 6'b000111, 302, 1'b1), g, 6'b000110);
      ev_cand[e][r][pos_of(2, 0, 3)] = twin_of(c, pos_of(2, 0, 3));
      // the last position of a row and the first of the next
      g = make_cand(r, pos_of(2, 1, 3), 6'b110011, 310, 1'b0);
      ev_cand[e][r][pos_of(2, 1, 3)] = g;
      ev_cand[e][r][pos_of(2, 2, 0)] =
          sharing(make_cand(r, pos_of(2, 2, 0), 6'b110010, 311, 1'b1), g, 6'b110000);
      // rows apart, through the kept guests, with one that shares a single stub
      g = make_cand(r, pos_of(0, 0, 0), 6'b001111, 320, 1'b0);
      ev_cand[e][r][pos_of(0, 0, 0)] = g;
      ev_cand[e][r][pos_of(0, 0, 1)] = make_cand(r, pos_of(0, 0, 1), 6'b000111, 321, 1'b1);
      ev_cand[e][r][pos_of(4, 2, 2)] =
          sharing(make_cand(r, pos_of(4, 2, 2), 6'b111100, 322, 1'b1), g, 6'b001100);
      ev_cand[e][r][pos_of(7, 3, 3)] =
          sharing(make_cand(r, pos_of(7, 3, 3), 6'b111100, 323, 1'b1), g, 6'b000100);
    end

    e = 15;
    clear_event(e, "guests that decide nothing");
    for (int r = 0; r < n_regions; r++) begin
      cand_t g;
      cand_t c;
      ev_quota[e][r] = '0;
      ev_quota[e][r][2] = 4'd6;
      ev_quota[e][r][3] = 4'd3;
      ev_quota[e][r][4] = 4'd3;
      g = make_cand(r, pos_of(2, 0, 0), 6'b000111, 400, 1'b0);
      ev_cand[e][r][pos_of(2, 0, 0)] = g;
      // one stub shared
      ev_cand[e][r][pos_of(2, 0, 1)] =
          sharing(make_cand(r, pos_of(2, 0, 1), 6'b011110, 401, 1'b1), g, 6'b000010);
      // the origin of the guest's L2 stub also in L3, which is no shared stub
      c = sharing(make_cand(r, pos_of(2, 0, 2), 6'b011110, 402, 1'b1), g, 6'b000010);
      c.stub[2].origin = g.stub[1].origin;
      ev_cand[e][r][pos_of(2, 0, 2)] = c;
      // a stored word with the guest's origin in a layer without a hit
      c = sharing(make_cand(r, pos_of(2, 0, 3), 6'b111100, 403, 1'b1), g, 6'b000100);
      c.stub[1].origin = g.stub[1].origin;
      ev_cand[e][r][pos_of(2, 0, 3)] = c;
      // the same rank
      ev_cand[e][r][pos_of(2, 1, 0)] =
          sharing(make_cand(r, pos_of(2, 1, 0), 6'b001111, 404, 1'b1), g, 6'b000110);
      // a guest of rank 0, a candidate of rank 2 after it and one of rank 0 in a later type
      g = make_cand(r, pos_of(2, 1, 1), 6'b011110, 405, 1'b0);
      ev_cand[e][r][pos_of(2, 1, 1)] = g;
      ev_cand[e][r][pos_of(2, 1, 2)] =
          sharing(make_cand(r, pos_of(2, 1, 2), 6'b001111, 406, 1'b1), g, 6'b000110);
      ev_cand[e][r][pos_of(3, 0, 0)] =
          sharing(make_cand(r, pos_of(3, 0, 0), 6'b111100, 407, 1'b1), g, 6'b011000);
      // an L1 guest between two guests of rule 1 it shares two stubs with, each counted once
      c = make_cand(r, pos_of(3, 0, 1), 6'b011100, 408, 1'b0);
      ev_cand[e][r][pos_of(3, 0, 1)] = c;
      g = sharing(make_cand(r, pos_of(3, 1, 0), 6'b001101, 409, 1'b0), c, 6'b001100);
      ev_cand[e][r][pos_of(3, 1, 0)] = g;
      ev_cand[e][r][pos_of(3, 1, 1)] =
          sharing(make_cand(r, pos_of(3, 1, 1), 6'b101100, 410, 1'b0), g, 6'b001100);
      // a candidate of rank 2 ahead of an L1 guest
      c = make_cand(r, pos_of(4, 0, 0), 6'b000111, 411, 1'b1);
      ev_cand[e][r][pos_of(4, 0, 0)] = c;
      ev_cand[e][r][pos_of(4, 0, 1)] =
          sharing(make_cand(r, pos_of(4, 0, 1), 6'b001111, 412, 1'b0), c, 6'b000110);
    end

    e = 16;
    clear_event(e, "the ninth guest of rank 2");
    for (int r = 0; r < n_regions; r++) begin
      cand_t g[9];
      cand_t c;
      int unsigned p;
      int unsigned n;
      ev_quota[e][r] = '0;
      ev_quota[e][r][2] = 4'd6;
      ev_quota[e][r][3] = 4'd2;
      ev_quota[e][r][4] = 4'd2;
      ev_quota[e][r][5] = 4'd2;
      // a guest of rank 0 after the second, which takes no place among the kept guests, and the
      // row boundaries at another place in every region
      p = pos_of(2, 0, r % 3);
      n = 0;
      for (int i = 0; i < 11; i++) begin
        if (i == 2) begin
          ev_cand[e][r][p+i] = make_cand(r, p + i, 6'b011110, 502, 1'b0);
        end else if (i != 9) begin
          g[n] = make_cand(r, p + i, 6'b001111, 500 + i, 1'b0);
          ev_cand[e][r][p+i] = g[n];
          n++;
        end
      end
      // ahead of the ninth, taken out by it, then its twin, which is admitted
      c = sharing(make_cand(r, p + 9, 6'b011110, 509, 1'b1), g[8], 6'b000110);
      ev_cand[e][r][p+9] = c;
      ev_cand[e][r][p+11] = twin_of(c, p + 11);
      // after the eighth, after the first, after the guest of rank 0
      ev_cand[e][r][p+12] = sharing(make_cand(r, p + 12, 6'b111100, 512, 1'b1), g[7], 6'b001100);
      ev_cand[e][r][p+13] = sharing(make_cand(r, p + 13, 6'b011110, 513, 1'b1), g[0], 6'b000110);
      ev_cand[e][r][pos_of(3, 0, 0)] = sharing(
          make_cand(r, pos_of(3, 0, 0), 6'b011110, 514, 1'b1), ev_cand[e][r][p+2], 6'b000110);
      // after the ninth, and after the fifth rows apart
      ev_cand[e][r][pos_of(3, 0, 1)] =
          sharing(make_cand(r, pos_of(3, 0, 1), 6'b111100, 515, 1'b1), g[8], 6'b001100);
      ev_cand[e][r][pos_of(4, 1, 0)] =
          sharing(make_cand(r, pos_of(4, 1, 0), 6'b111100, 516, 1'b1), g[4], 6'b001100);
    end

    e = 17;
    if (n_types > NumSeedTypes) begin
      clear_event(e, "ranks of the triplet types");
      for (int r = 0; r < n_regions; r++) begin
        cand_t g;
        cand_t c;
        ev_quota[e][r] = '0;
        ev_quota[e][r][4] = 4'd2;
        ev_quota[e][r][8] = 4'd4;
        ev_quota[e][r][9] = 4'd3;
        ev_quota[e][r][10] = 4'd3;
        // rank 2 over rank 1, the guest after and ahead
        c = make_cand(r, pos_of(8, 0, 0), 6'b111100, 600, 1'b1);
        ev_cand[e][r][pos_of(8, 0, 0)] = c;
        ev_cand[e][r][pos_of(8, 0, 1)] =
            sharing(make_cand(r, pos_of(8, 0, 1), 6'b011101, 601, 1'b0), c, 6'b011000);
        g = make_cand(r, pos_of(8, 1, 0), 6'b001101, 610, 1'b0);
        ev_cand[e][r][pos_of(8, 1, 0)] = g;
        ev_cand[e][r][pos_of(9, 0, 0)] =
            sharing(make_cand(r, pos_of(9, 0, 0), 6'b101100, 611, 1'b1), g, 6'b001100);
        // rank 1 over rank 0, the guest after
        c = make_cand(r, pos_of(4, 0, 0), 6'b111100, 620, 1'b1);
        ev_cand[e][r][pos_of(4, 0, 0)] = c;
        ev_cand[e][r][pos_of(9, 1, 0)] =
            sharing(make_cand(r, pos_of(9, 1, 0), 6'b111010, 621, 1'b0), c, 6'b110000);
        // a guest of rank 1 and candidates of rank 1 and 2 after it
        g = make_cand(r, pos_of(10, 0, 0), 6'b111100, 630, 1'b0);
        ev_cand[e][r][pos_of(10, 0, 0)] = g;
        ev_cand[e][r][pos_of(10, 0, 1)] =
            sharing(make_cand(r, pos_of(10, 0, 1), 6'b111010, 631, 1'b1), g, 6'b110000);
        ev_cand[e][r][pos_of(10, 0, 2)] =
            sharing(make_cand(r, pos_of(10, 0, 2), 6'b110011, 632, 1'b1), g, 6'b110000);
        // a pair-type candidate, its triplet-type twin merged into it, then an L1 guest
        c = make_cand(r, pos_of(4, 1, 0), 6'b111100, 640, 1'b1);
        ev_cand[e][r][pos_of(4, 1, 0)] = c;
        ev_cand[e][r][pos_of(8, 2, 0)] = twin_of(c, pos_of(8, 2, 0));
        ev_cand[e][r][pos_of(9, 2, 0)] =
            sharing(make_cand(r, pos_of(9, 2, 0), 6'b001101, 641, 1'b0), c, 6'b001100);
      end
    end else begin
      clear_event(e, "guests of the types seeded in L1");
      for (int r = 0; r < n_regions; r++) begin
        cand_t g;
        cand_t c;
        ev_quota[e][r] = even_quota();
        // guests of types 0 and 1 with a candidate of rank 2 between them that shares two stubs
        // with both, and candidates of rank 0 of later types, one of them without a primary stub
        g = make_cand(r, pos_of(0, 0, 0), 6'b011011, 650, 1'b0);
        ev_cand[e][r][pos_of(0, 0, 0)] = g;
        c = sharing(make_cand(r, pos_of(0, 1, 0), 6'b000011, 651, 1'b1), g, 6'b000011);
        ev_cand[e][r][pos_of(0, 1, 0)] = c;
        c = sharing(make_cand(r, pos_of(1, 3, 3), 6'b110011, 652, 1'b0), c, 6'b000011);
        ev_cand[e][r][pos_of(1, 3, 3)] = c;
        ev_cand[e][r][pos_of(2, 0, 0)] =
            sharing(make_cand(r, pos_of(2, 0, 0), 6'b011010, 653, 1'b1), g, 6'b011000);
        ev_cand[e][r][pos_of(3, 0, 0)] =
            sharing(make_cand(r, pos_of(3, 0, 0), 6'b110110, 654, 1'b1), c, 6'b110000);
        c = secondary_only(make_cand(r, pos_of(4, 0, 0), 6'b011010, 655, 1'b1));
        ev_cand[e][r][pos_of(4, 0, 0)] = sharing(c, g, 6'b011000);
      end
    end

    e = 18;
    clear_event(e, "emptied slots followed by candidates with the same stubs");
    for (int r = 0; r < n_regions; r++) begin
      cand_t g;
      cand_t c;
      ev_quota[e][r] = '0;
      ev_quota[e][r][2] = 4'd6;
      ev_quota[e][r][3] = 4'd2;
      ev_quota[e][r][4] = 4'd1;
      ev_quota[e][r][5] = 4'd3;
      // eight guests of rank 2 that fill the kept guests
      for (int i = 0; i < 8; i++) begin
        ev_cand[e][r][pos_of(0, 0, 0)+i] = make_cand(r, pos_of(0, 0, 0) + i, 6'b000111, 700 + i,
                                                     1'b0);
      end
      // in one row
      c = make_cand(r, pos_of(2, 0, 0), 6'b011110, 710, 1'b1);
      ev_cand[e][r][pos_of(2, 0, 0)] = c;
      ev_cand[e][r][pos_of(2, 0, 1)] =
          sharing(make_cand(r, pos_of(2, 0, 1), 6'b000111, 711, 1'b0), c, 6'b000110);
      ev_cand[e][r][pos_of(2, 0, 2)] = twin_of(c, pos_of(2, 0, 2));
      // taken out in its own row, its twin in the next
      c = make_cand(r, pos_of(2, 1, 0), 6'b111100, 720, 1'b1);
      ev_cand[e][r][pos_of(2, 1, 0)] = c;
      ev_cand[e][r][pos_of(2, 1, 2)] =
          sharing(make_cand(r, pos_of(2, 1, 2), 6'b001101, 721, 1'b0), c, 6'b001100);
      ev_cand[e][r][pos_of(2, 2, 0)] = twin_of(c, pos_of(2, 2, 0));
      // taken out by the next row, its twin after the guest in that row
      c = make_cand(r, pos_of(2, 2, 3), 6'b110110, 730, 1'b1);
      ev_cand[e][r][pos_of(2, 2, 3)] = c;
      ev_cand[e][r][pos_of(2, 3, 0)] =
          sharing(make_cand(r, pos_of(2, 3, 0), 6'b110011, 731, 1'b0), c, 6'b110000);
      ev_cand[e][r][pos_of(2, 3, 1)] = twin_of(c, pos_of(2, 3, 1));
      // rows apart, its twin in the row after the guest, then a candidate that finds the quota
      // of its type taken
      c = make_cand(r, pos_of(3, 0, 0), 6'b011110, 740, 1'b1);
      ev_cand[e][r][pos_of(3, 0, 0)] = c;
      ev_cand[e][r][pos_of(3, 2, 0)] =
          sharing(make_cand(r, pos_of(3, 2, 0), 6'b001111, 741, 1'b0), c, 6'b001100);
      ev_cand[e][r][pos_of(3, 3, 0)] = twin_of(c, pos_of(3, 3, 0));
      ev_cand[e][r][pos_of(3, 3, 1)] = make_cand(r, pos_of(3, 3, 1), 6'b011110, 742, 1'b1);
      // a type with a quota of one, whose slot is emptied and written empty
      c = make_cand(r, pos_of(4, 0, 0), 6'b111100, 750, 1'b1);
      ev_cand[e][r][pos_of(4, 0, 0)] = c;
      ev_cand[e][r][pos_of(4, 0, 1)] =
          sharing(make_cand(r, pos_of(4, 0, 1), 6'b001101, 751, 1'b0), c, 6'b001100);
      ev_cand[e][r][pos_of(4, 0, 2)] = make_cand(r, pos_of(4, 0, 2), 6'b111100, 752, 1'b1);
      ev_cand[e][r][pos_of(5, 0, 0)] = make_cand(r, pos_of(5, 0, 0), 6'b111100, 753, 1'b1);
    end

    e = 19;
    clear_event(e, "guests of the same rank and a higher type");
    for (int r = 0; r < n_regions; r++) begin
      cand_t g;
      cand_t c;
      cand_t t;
      ev_quota[e][r] = '0;
      ev_quota[e][r][0] = 4'd1;
      ev_quota[e][r][2] = 4'd2;
      ev_quota[e][r][3] = 4'd2;
      ev_quota[e][r][4] = 4'd1;
      ev_quota[e][r][5] = 4'd2;
      ev_quota[e][r][6] = 4'd3;
      ev_quota[e][r][7] = 4'd1;
      // rank 2, rows apart: taken out by a guest of type 1, whose candidate of type 2 after it
      // stays
      c = make_cand(r, pos_of(0, 0, 0), 6'b001111, 800, 1'b1);
      ev_cand[e][r][pos_of(0, 0, 0)] = c;
      g = sharing(make_cand(r, pos_of(1, 1, 2), 6'b000111, 801, 1'b0), c, 6'b000110);
      ev_cand[e][r][pos_of(1, 1, 2)] = g;
      ev_cand[e][r][pos_of(2, 0, 1)] =
          sharing(make_cand(r, pos_of(2, 0, 1), 6'b011101, 802, 1'b1), g, 6'b000101);
      // rank 2: admitted, its twin merged and a truncated one, then a guest of type 3 that
      // shares two stubs with each
      c = make_cand(r, pos_of(2, 1, 0), 6'b011011, 810, 1'b1);
      t = sharing(make_cand(r, pos_of(2, 1, 2), 6'b110011, 811, 1'b1), c, 6'b000001);
      ev_cand[e][r][pos_of(2, 1, 0)] = c;
      ev_cand[e][r][pos_of(2, 1, 1)] = twin_of(c, pos_of(2, 1, 1));
      ev_cand[e][r][pos_of(2, 1, 2)] = t;
      g = sharing(make_cand(r, pos_of(3, 1, 0), 6'b010011, 812, 1'b0), c, 6'b000011);
      ev_cand[e][r][pos_of(3, 1, 0)] = sharing(g, t, 6'b010000);
      // rank 2 and one type: a guest after in a later row and one in the next row, which both
      // leave the candidate in its slot
      c = make_cand(r, pos_of(3, 0, 0), 6'b001011, 820, 1'b1);
      ev_cand[e][r][pos_of(3, 0, 0)] = c;
      ev_cand[e][r][pos_of(3, 2, 1)] =
          sharing(make_cand(r, pos_of(3, 2, 1), 6'b000111, 821, 1'b0), c, 6'b000011);
      c = make_cand(r, pos_of(3, 2, 3), 6'b101101, 822, 1'b1);
      ev_cand[e][r][pos_of(3, 2, 3)] = c;
      ev_cand[e][r][pos_of(3, 3, 0)] =
          sharing(make_cand(r, pos_of(3, 3, 0), 6'b100101, 823, 1'b0), c, 6'b100001);
      // rank 2, the next row of a higher type, then a twin after the guest, which is admitted
      c = make_cand(r, pos_of(4, 3, 3), 6'b011101, 830, 1'b1);
      ev_cand[e][r][pos_of(4, 3, 3)] = c;
      ev_cand[e][r][pos_of(5, 0, 0)] =
          sharing(make_cand(r, pos_of(5, 0, 0), 6'b001101, 831, 1'b0), c, 6'b001100);
      ev_cand[e][r][pos_of(5, 0, 1)] = twin_of(c, pos_of(5, 0, 1));
      // rank 2 ahead of a guest of rank 0 of a higher type, which leaves it
      c = make_cand(r, pos_of(5, 2, 0), 6'b110011, 840, 1'b1);
      ev_cand[e][r][pos_of(5, 2, 0)] = c;
      ev_cand[e][r][pos_of(6, 2, 2)] =
          sharing(make_cand(r, pos_of(6, 2, 2), 6'b110010, 841, 1'b0), c, 6'b110000);
      // rank 0, rows apart and in the next row: taken out by guests of type 7
      c = make_cand(r, pos_of(6, 0, 0), 6'b111100, 850, 1'b1);
      ev_cand[e][r][pos_of(6, 0, 0)] = c;
      ev_cand[e][r][pos_of(7, 1, 0)] =
          sharing(make_cand(r, pos_of(7, 1, 0), 6'b011110, 851, 1'b0), c, 6'b001100);
      c = make_cand(r, pos_of(6, 3, 3), 6'b110110, 852, 1'b1);
      ev_cand[e][r][pos_of(6, 3, 3)] = c;
      ev_cand[e][r][pos_of(7, 0, 0)] =
          sharing(make_cand(r, pos_of(7, 0, 0), 6'b010110, 853, 1'b0), c, 6'b010100);
      // rank 0: a guest of type 6 ahead of a candidate of type 7, and a guest in the row of a
      // candidate of its type, which both leave the candidate; one stub shared with a guest of
      // a higher type
      g = make_cand(r, pos_of(6, 1, 0), 6'b011110, 860, 1'b0);
      ev_cand[e][r][pos_of(6, 1, 0)] = g;
      ev_cand[e][r][pos_of(7, 2, 0)] =
          sharing(make_cand(r, pos_of(7, 2, 0), 6'b111100, 861, 1'b1), g, 6'b001100);
      c = make_cand(r, pos_of(6, 2, 0), 6'b101110, 862, 1'b1);
      ev_cand[e][r][pos_of(6, 2, 0)] = c;
      ev_cand[e][r][pos_of(6, 2, 1)] =
          sharing(make_cand(r, pos_of(6, 2, 1), 6'b001110, 863, 1'b0), c, 6'b001010);
      ev_cand[e][r][pos_of(7, 3, 3)] =
          sharing(make_cand(r, pos_of(7, 3, 3), 6'b101100, 864, 1'b0), c, 6'b100000);
    end

    // A track without an L1 stub on the edge of two regions, seeded by two types of one rank.
    // Even regions hold the lower type as a guest, odd regions the higher one, and only the
    // candidate of the higher type is kept.
    e = 20;
    clear_event(e, "one track of two types of the same rank in two regions");
    for (int r = 0; r < n_regions; r++) begin
      cand_t g;
      cand_t c;
      int unsigned low;
      low = (n_types > NumSeedTypes) ? 9 : 6;
      ev_quota[e][r] = '0;
      ev_quota[e][r][low] = 4'd2;
      ev_quota[e][r][low+1] = 4'd4;
      c = make_cand(r, pos_of(low, 1, 2), 6'b111110, 900, r % 2 == 1);
      c.par.rinv = (r % 2 == 1) ? -ParW'(7096) : -ParW'(7102);
      ev_cand[e][r][pos_of(low, 1, 2)] = c;
      c = with_guest(twin_of(c, pos_of(low + 1, 2, 1)), r % 2 == 1);
      ev_cand[e][r][pos_of(low+1, 2, 1)] = c;
      if (n_types > NumSeedTypes) begin
        ev_quota[e][r][8] = 4'd4;
        // rank 1, rows apart and in the next row: taken out by guests of type 9
        c = make_cand(r, pos_of(8, 0, 1), 6'b011110, 910, 1'b1);
        ev_cand[e][r][pos_of(8, 0, 1)] = c;
        ev_cand[e][r][pos_of(9, 2, 0)] =
            sharing(make_cand(r, pos_of(9, 2, 0), 6'b111100, 911, 1'b0), c, 6'b001100);
        c = make_cand(r, pos_of(8, 3, 3), 6'b110110, 912, 1'b1);
        ev_cand[e][r][pos_of(8, 3, 3)] = c;
        ev_cand[e][r][pos_of(9, 0, 1)] =
            sharing(make_cand(r, pos_of(9, 0, 1), 6'b010110, 913, 1'b0), c, 6'b010100);
        // rank 1: a kept guest of type 8 ahead of a candidate of type 10, a guest in the row of
        // a candidate of its type, one stub shared, and rank 2 ahead of a guest of rank 1
        g = make_cand(r, pos_of(8, 1, 0), 6'b111010, 920, 1'b0);
        ev_cand[e][r][pos_of(8, 1, 0)] = g;
        ev_cand[e][r][pos_of(10, 3, 0)] =
            sharing(make_cand(r, pos_of(10, 3, 0), 6'b011010, 921, 1'b1), g, 6'b011000);
        c = make_cand(r, pos_of(10, 0, 0), 6'b101110, 922, 1'b1);
        ev_cand[e][r][pos_of(10, 0, 0)] = c;
        ev_cand[e][r][pos_of(10, 0, 3)] =
            sharing(make_cand(r, pos_of(10, 0, 3), 6'b001110, 923, 1'b0), c, 6'b001010);
        c = make_cand(r, pos_of(8, 2, 0), 6'b111100, 924, 1'b1);
        ev_cand[e][r][pos_of(8, 2, 0)] = c;
        ev_cand[e][r][pos_of(9, 3, 3)] =
            sharing(make_cand(r, pos_of(9, 3, 3), 6'b101100, 925, 1'b0), c, 6'b100000);
        c = make_cand(r, pos_of(8, 2, 1), 6'b110011, 926, 1'b1);
        ev_cand[e][r][pos_of(8, 2, 1)] = c;
        ev_cand[e][r][pos_of(10, 1, 0)] =
            sharing(make_cand(r, pos_of(10, 1, 0), 6'b110010, 927, 1'b0), c, 6'b110000);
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
          c = (!c.hit[0] && $urandom_range(0, 1) == 1) ? secondary_only(c) : with_guest(c, 1'b1);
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
    return $sformatf(
        "valid %0d cid %0d/%0d/%0d outside %0d hit %b rinv %h",
        cand.valid,
        cand.cid.region,
        cand.cid.stype,
        cand.cid.index,
        cand.outside,
        cand.hit,
        cand.par.rinv
    );
  endfunction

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

    win = '0;
    rtr_valid = 1'b0;
    rtr_event = '0;
    for (int m = 0; m < NumMemories; m++) begin
      rtr_port[m]   = '0;
      rtr_budget[m] = '0;
    end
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

      // router reports, with other counts between them
      rtr_valid = 1'b0;
      rtr_event = EvtW'($urandom());
      for (int m = 0; m < NumMemories; m++) begin
        rtr_port[m]   = TruncW'($urandom());
        rtr_budget[m] = TruncW'($urandom());
      end
      for (int i = 0; i < n_events; i++) begin
        if (cycle == start_cycle[i] - RefusalLead) begin
          rtr_valid = 1'b1;
          rtr_event = EvtW'(i);
          for (int m = 0; m < NumMemories; m++) begin
            rtr_port[m]   = ev_port[i][m];
            rtr_budget[m] = ev_budget[i][m];
          end
        end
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
