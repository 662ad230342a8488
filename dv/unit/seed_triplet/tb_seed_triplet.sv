module tb_seed_triplet
  import gct_pkg::*;
  import gct_const_pkg::*;
  import seed_triplet_ref_pkg::*;
;

  localparam int unsigned NumKinds = NumTripletTypes;
  localparam int unsigned NumDirected = 23;
  localparam int unsigned NumRandom = 40;
  localparam int unsigned NumEvents = NumDirected + NumRandom;
  localparam int unsigned FirstStart = 10;
  localparam int unsigned StreamFirst = 2;

  // a pair issued at deadline time t is written in cycle W + WriteLatency + t, the k-th late
  // triplet written in cycle W + LateFirst + k, and the engine is done in cycle W + DoneCycle
  localparam int unsigned WriteLatency = 36;
  localparam int unsigned LateFirst = 84;
  localparam int unsigned DoneCycle = 88;

  // a reset in the middle of the seed writes of a full event, with the next event starting in
  // the first cycle after it
  localparam int unsigned ResetEvent = NumDirected + 10;
  localparam int unsigned ResetCycles = 3;

  typedef enum int {
    CASE_PHI_EDGE_IN,
    CASE_PHI_EDGE_OUT,
    CASE_Z_EDGE_IN,
    CASE_Z_EDGE_OUT,
    CASE_TIE_SAME,
    CASE_TIE_MIRROR,
    CASE_D0_SAT,
    CASE_RINV_SAT,
    CASE_D0_CUT_IN,
    CASE_D0_CUT_OUT,
    CASE_DEADLINE,
    CASE_OVERFLOW,
    CASE_EMPTY,
    CASE_E3_SAT,
    CASE_PAIR_EDGE,
    CASE_UPPER_INNER,
    CASE_THIRD_LATE,
    CASE_THIRD_REPLAY,
    CASE_THIRD_LOWER,
    CASE_BAND,
    CASE_LATE_ORDER,
    CASE_LATE_FIVE,
    CASE_LATE_FULL,
    CASE_RANDOM
  } case_e;

  logic clk;
  logic rst_n;
  int   reset_at = -100;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // stimulus of every event and kind
  int unsigned start_at  [NumEvents];
  logic        page_of   [NumEvents];
  case_e       case_of   [NumEvents];
  page_t       pages     [NumEvents] [NumKinds] [3];
  trip_cfg_t   cfg       [NumEvents] [NumKinds];
  ref_result_t expected  [NumEvents] [NumKinds];
  ref_cases_t  reached;
  int          third_only[NumEvents] [NumKinds];

  task automatic fail(string what);
    $display("FAIL %s", what);
    $fatal(1, "FAIL %s", what);
  endtask

  function automatic int rand_range(int low, int high);
    return low + int'($urandom_range(32'(high - low), 0));
  endfunction

  function automatic stub_t make_stub(longint phi, longint z, longint r);
    stub_t stub;
    stub = {$urandom(), $urandom()};
    stub.phi = PhiStoredW'((phi > 32767) ? 32767 : (phi < -32768) ? -32768 : phi);
    stub.z = ZW'((z > 16383) ? 16383 : (z < -16384) ? -16384 : z);
    stub.r = RadiusW'((r > 4095) ? 4095 : (r < 0) ? 0 : r);
    stub.primary = 1'b1;
    return stub;
  endfunction

  function automatic longint floor_div(longint value, longint divisor);
    longint q;
    q = value / divisor;
    if (value % divisor != 0 && value < 0) begin
      q = q - 1;
    end
    return q;
  endfunction

  // default constants of a kind, with the gap reciprocals that the engine resets to
  function automatic trip_cfg_t default_cfg(int kind);
    trip_cfg_t value;
    int        s;
    s = FirstTripletType + kind;
    value.pair_dphi = int'(DefaultConsts.pair_dphi[s]);
    value.pair_dz = int'(DefaultConsts.pair_dz[s]);
    value.gap_base = int'(DefaultConsts.gap_base[s]);
    value.rinv_max = int'(DefaultConsts.rinv_max[s]);
    value.z0_max = int'(DefaultTripConsts.z0_max[s]);
    for (int i = 0; i < GapEntries; i++) begin
      value.gap_recip[i] = int'(DefaultConsts.gap_recip[s][i]);
    end
    value.trip_dphi = int'(DefaultTripConsts.trip_dphi[s]);
    value.trip_dz = int'(DefaultTripConsts.trip_dz[s]);
    value.d0_max = int'(DefaultTripConsts.d0_max[s]);
    value.d0_gain = int'(DefaultTripConsts.d0_gain[s]);
    value.rinv_corr = int'(DefaultTripConsts.rinv_corr[s]);
    value.phi0_corr = int'(DefaultTripConsts.phi0_corr[s]);
    value.radius = int'(DefaultConsts.radius[SeedLayers[s].third]);
    return value;
  endfunction

  function automatic int radius_of(int kind, int role);
    seed_layers_t layers;
    layers = SeedLayers[FirstTripletType+kind];
    case (role)
      0: return int'(DefaultConsts.radius[layers.inner]);
      1: return int'(DefaultConsts.radius[layers.outer]);
      default: return int'(DefaultConsts.radius[layers.third]);
    endcase
  endfunction

  function automatic page_t empty_page();
    page_t page;
    page.count = 0;
    for (int a = 0; a < MemDepth; a++) begin
      page.entry[a] =
          make_stub(rand_range(-32768, 32767), rand_range(-16384, 16383), rand_range(0, 4095));
      page.entry[a].primary = 1'($urandom());
    end
    return page;
  endfunction

  // The router stores a secondary copy below 0 or from 16384 up, and at most four copies of
  // each band in a memory, so any other secondary copy of a random page is made primary.
  function automatic page_t legal_page(page_t page);
    int lower;
    int upper;
    lower = 0;
    upper = 0;
    for (int a = 0; a < page.count; a++) begin
      if (lower_copy(page.entry[a]) && lower < int'(BandLimit)) begin
        lower++;
      end else if (upper_copy(page.entry[a]) && upper < int'(BandLimit)) begin
        upper++;
      end else begin
        page.entry[a].primary = 1'b1;
      end
    end
    return page;
  endfunction

  // the page with its primary copies only, or without its lower band, and the new address of
  // every address, -1 for a copy left out
  function automatic page_t kept_copies(page_t page, bit upper, output int moved[MemDepth]);
    page_t kept;
    kept.count = 0;
    for (int a = 0; a < MemDepth; a++) begin
      kept.entry[a] = page.entry[a];
      moved[a] = -1;
    end
    for (int a = 0; a < page.count; a++) begin
      if (page.entry[a].primary || (upper && upper_copy(page.entry[a]))) begin
        kept.entry[kept.count] = page.entry[a];
        moved[a] = kept.count;
        kept.count++;
      end
    end
    return kept;
  endfunction

  // up to four copies of each band at random addresses below the count of a page, the upper
  // band just above the upper edge and the lower band just below the lower edge
  task automatic add_bands(input int n, input int kind, input int m);
    for (int band = 0; band < 2; band++) begin
      for (int k = rand_range(1, int'(BandLimit)); k > 0;) begin
        int a;
        a = rand_range(0, pages[n][kind][m].count - 1);
        if (pages[n][kind][m].entry[a].primary) begin
          pages[n][kind][m].entry[a].phi =
              PhiStoredW'((band == 0) ? RegionPhi + rand_range(0, 300) : -rand_range(1, 300));
          pages[n][kind][m].entry[a].primary = 1'b0;
          k--;
        end
      end
    end
  endtask

  // inner and outer stub of one pair near phi and z, and its pair helix
  task automatic put_pair(input int n, input int kind, input int inner_addr, input int outer_addr,
                          input longint phi, input longint z);
    pages[n][kind][0].entry[inner_addr] = make_stub(phi, z, radius_of(kind, 0) + rand_range(-4, 4));
    pages[n][kind][1].entry[outer_addr] = make_stub(
        phi + rand_range(
            -100, 100
        ),
        z + rand_range(
            -300, 300
        ),
        radius_of(
            kind, 1
        ) + rand_range(
            -4, 4)
    );
  endtask

  function automatic helix5_t helix_of(int n, int kind, int inner_addr, int outer_addr);
    return pair_helix(pages[n][kind][0].entry[inner_addr], pages[n][kind][1].entry[outer_addr],
                      cfg[n][kind]);
  endfunction

  // third stub whose shifted phi lies offset units from the window centre of the pair
  function automatic stub_t third_at(int n, int kind, helix5_t par, longint phi_offset,
                                     longint z_offset);
    longint phi_w;
    longint z_w;
    phi_w = phi_window(par, cfg[n][kind]);
    z_w   = z_window(par, cfg[n][kind]);
    return make_stub(
        floor_div(
            phi_w + phi_offset, 4
        ),
        floor_div(
            z_w + z_offset, 8
        ),
        radius_of(
            kind, 2
        ) + rand_range(
            -4, 4)
    );
  endfunction

  function automatic longint phi_offset_of(int n, int kind, helix5_t par, stub_t stub);
    return (phi_of(stub) <<< 2) - phi_window(par, cfg[n][kind]);
  endfunction

  function automatic longint z_offset_of(int n, int kind, helix5_t par, stub_t stub);
    return (z_of(stub) <<< 3) - z_window(par, cfg[n][kind]);
  endfunction

  // a single pair near phi with its third page, the pair at random addresses
  task automatic single_pair(input int n, input int kind, input longint phi, output int inner_addr,
                             output int outer_addr, output helix5_t par);
    inner_addr = rand_range(0, 20);
    outer_addr = rand_range(0, 31);
    pages[n][kind][0].count = inner_addr + 1;
    pages[n][kind][1].count = 32;
    for (int a = 0; a < MemDepth; a++) begin
      pages[n][kind][0].entry[a] = make_stub(-30000, 0, radius_of(kind, 0));
      pages[n][kind][1].entry[a] = make_stub(30000, 0, radius_of(kind, 1));
    end
    put_pair(n, kind, inner_addr, outer_addr, phi, rand_range(-3000, 3000));
    par = helix_of(n, kind, inner_addr, outer_addr);
    pages[n][kind][2].count = 32;
    for (int a = 0; a < MemDepth; a++) begin
      pages[n][kind][2].entry[a] = third_at(n, kind, par, rand_range(4000, 30000), 0);
    end
  endtask

  // A group of pairs of two primary copies near one phi: the inner stubs at consecutive
  // addresses from first_inner, each compatible with every outer stub from first_outer, and a
  // third stub at address third near the window centre of the first pair. The helices lie so
  // close that every pair of the group has that stub in its window.
  task automatic put_group(input int n, input int kind, input int first_inner, input int inners,
                           input int first_outer, input int outers, input int third,
                           input longint phi, input bit late);
    helix5_t par;
    for (int a = first_inner; a < first_inner + inners; a++) begin
      pages[n][kind][0].entry[a] =
          make_stub(phi + rand_range(-5, 5), rand_range(-10, 10), radius_of(kind, 0));
    end
    for (int a = first_outer; a < first_outer + outers; a++) begin
      pages[n][kind][1].entry[a] =
          make_stub(phi + 50 + rand_range(-5, 5), rand_range(-10, 10), radius_of(kind, 1));
    end
    par = helix_of(n, kind, first_inner, first_outer);
    pages[n][kind][2].entry[third] =
        third_at(n, kind, par, rand_range(-20, 20), rand_range(-50, 50));
    pages[n][kind][2].entry[third].primary = !late;
  endtask

  // groups of late pairs issued ahead of pairs with a primary third stub
  task automatic build_lates(input int n, input int kind, input case_e what);
    int late_inners;
    int late_outers;
    int inners;
    int outers;
    cfg[n][kind].rinv_max = (1 << CutW) - 1;
    cfg[n][kind].z0_max   = (1 << CutW) - 1;
    cfg[n][kind].d0_max   = (1 << CutW) - 1;
    case (what)
      CASE_LATE_ORDER: begin
        late_inners = rand_range(1, 2);
        late_outers = 1;
        inners = rand_range(2, 4);
        outers = 2;
      end
      CASE_LATE_FIVE: begin
        late_inners = 3;
        late_outers = 2;
        inners = 1;
        outers = 1;
      end
      default: begin
        late_inners = 1;
        late_outers = 3;
        inners = 5;
        outers = 3;
      end
    endcase
    pages[n][kind][0].count = late_inners + inners;
    pages[n][kind][1].count = late_outers + outers;
    pages[n][kind][2].count = 2;
    put_group(n, kind, 0, late_inners, 0, late_outers, 0, rand_range(17500, 21000), 1'b1);
    put_group(n, kind, late_inners, inners, late_outers, outers, 1, rand_range(24000, 28000), 1'b0);

    // an upper-band copy at the window centre of the group with a primary third stub, which
    // the primary copy still wins
    if (what == CASE_LATE_ORDER) begin
      pages[n][kind][2].count = 3;
      pages[n][kind][2].entry[2] =
          third_at(n, kind, helix_of(n, kind, late_inners, late_outers), 0, 0);
      pages[n][kind][2].entry[2].primary = 1'b0;
    end
  endtask

  task automatic build_directed(input int n, input int kind, input case_e what);
    int      inner_addr;
    int      outer_addr;
    helix5_t par;
    stub_t   stub;
    longint  offset;
    longint  phi;
    case (what)
      CASE_THIRD_LATE, CASE_THIRD_REPLAY: phi = rand_range(17000, 28000);
      CASE_THIRD_LOWER: phi = rand_range(-12000, -2000);
      default: phi = rand_range(-20000, 20000);
    endcase
    single_pair(n, kind, phi, inner_addr, outer_addr, par);
    case (what)
      CASE_PHI_EDGE_IN, CASE_PHI_EDGE_OUT: begin
        // the window is set to the offset of one stub, or to one less
        stub = third_at(n, kind, par, rand_range(-700, 700), rand_range(-500, 500));
        offset = magnitude(phi_offset_of(n, kind, par, stub));
        cfg[n][kind].trip_dphi = int'(offset) - ((what == CASE_PHI_EDGE_OUT) ? 1 : 0);
        pages[n][kind][2].entry[rand_range(0, 31)] = stub;
      end
      CASE_Z_EDGE_IN, CASE_Z_EDGE_OUT: begin
        stub = third_at(n, kind, par, rand_range(-300, 300), rand_range(-3000, 3000));
        offset = magnitude(z_offset_of(n, kind, par, stub));
        cfg[n][kind].trip_dz = int'(offset) - ((what == CASE_Z_EDGE_OUT) ? 1 : 0);
        pages[n][kind][2].entry[rand_range(0, 31)] = stub;
      end
      CASE_TIE_SAME: begin
        // equal phi at two addresses, with different radii so that the choice shows
        stub = third_at(n, kind, par, rand_range(-300, 300), 0);
        pages[n][kind][2].entry[rand_range(0, 15)] = stub;
        stub.r = stub.r + 12'd3;
        pages[n][kind][2].entry[rand_range(16, 31)] = stub;
      end
      CASE_TIE_MIRROR: begin
        // equal distance on both sides of the centre, which needs an even centre
        longint phi_w;
        longint high;
        phi_w = phi_window(par, cfg[n][kind]);
        high = floor_div(phi_w, 4) + rand_range(5, 60);
        stub = make_stub(high, floor_div(z_window(par, cfg[n][kind]), 8), radius_of(kind, 2));
        pages[n][kind][2].entry[rand_range(16, 31)] = stub;
        stub = make_stub(
            floor_div(
                phi_w, 2
            ) - high,
            floor_div(
                z_window(par, cfg[n][kind]), 8
            ),
            radius_of(
                kind, 2) + 5
        );
        pages[n][kind][2].entry[rand_range(0, 15)] = stub;
      end
      CASE_D0_SAT, CASE_RINV_SAT, CASE_E3_SAT: begin
        // a wide third window and large gains drive d0 and the corrected rinv to their limits
        cfg[n][kind].trip_dphi = 65535;
        cfg[n][kind].trip_dz = 65535;
        cfg[n][kind].d0_gain = (what == CASE_RINV_SAT) ? rand_range(60, 2000) : 65535;
        cfg[n][kind].rinv_corr = 65535;
        cfg[n][kind].phi0_corr = rand_range(0, 65535);
        cfg[n][kind].d0_max = (1 << CutW) - 1;
        cfg[n][kind].rinv_max = (1 << CutW) - 1;
        cfg[n][kind].z0_max = (1 << CutW) - 1;
        if (what == CASE_E3_SAT) begin
          // A steep pair, a window radius of 0 and a third stub at the largest radius put the
          // pair line far below the window centre, so the residual passes its range.
          cfg[n][kind].pair_dphi = 4100;
          cfg[n][kind].radius = 0;
          pages[n][kind][0].entry[inner_addr] = make_stub(0, 0, radius_of(kind, 0));
          pages[n][kind][1].entry[outer_addr] = make_stub(-4000, 0, radius_of(kind, 1));
          par = helix_of(n, kind, inner_addr, outer_addr);
          stub = make_stub(
              floor_div(
                  phi_window(par, cfg[n][kind]) + rand_range(50000, 65000), 4
              ),
              floor_div(
                  z_window(par, cfg[n][kind]), 8
              ),
              4095
          );
          pages[n][kind][2].count = 1;
          pages[n][kind][2].entry[0] = stub;
        end else begin
          stub = third_at(n, kind, par, rand_range(-16000, 16000), 0);
          pages[n][kind][2].entry[rand_range(0, 31)] = stub;
        end
      end
      CASE_D0_CUT_IN, CASE_D0_CUT_OUT: begin
        ref_result_t probe;
        stub = third_at(n, kind, par, rand_range(-700, 700), rand_range(-500, 500));
        pages[n][kind][2].count = 1;
        pages[n][kind][2].entry[0] = stub;
        cfg[n][kind].rinv_max = (1 << CutW) - 1;
        cfg[n][kind].z0_max = (1 << CutW) - 1;
        cfg[n][kind].d0_max = (1 << CutW) - 1;
        probe = run_triplet(pages[n][kind][0], pages[n][kind][1], pages[n][kind][2], cfg[n][kind]);
        if (probe.seeds == 1) begin
          cfg[n][kind].d0_max = int'(magnitude(longint'($signed(probe.seed[0].seed.par.d0)))) -
              ((what == CASE_D0_CUT_OUT) ? 1 : 0);
        end
      end
      CASE_DEADLINE, CASE_OVERFLOW: begin
        // every inner stub pairs with every outer stub, and every pair finds its third stub
        int inners;
        int outers;
        inners = (what == CASE_DEADLINE) ? 32 : 5;
        outers = (what == CASE_DEADLINE) ? 32 : 5;
        pages[n][kind][0].count = inners;
        pages[n][kind][1].count = outers;
        for (int a = 0; a < MemDepth; a++) begin
          pages[n][kind][0].entry[a] =
              make_stub(1000 + rand_range(-20, 20), 100, radius_of(kind, 0) + rand_range(-4, 4));
          pages[n][kind][1].entry[a] =
              make_stub(1000 + rand_range(-20, 20), 200, radius_of(kind, 1) + rand_range(-4, 4));
        end
        cfg[n][kind].trip_dphi = 65535;
        cfg[n][kind].trip_dz = 65535;
        cfg[n][kind].rinv_max = (1 << CutW) - 1;
        cfg[n][kind].z0_max = (1 << CutW) - 1;
        cfg[n][kind].d0_max = (1 << CutW) - 1;
        par = helix_of(n, kind, 0, 0);
        for (int a = 0; a < MemDepth; a++) begin
          pages[n][kind][2].entry[a] =
              third_at(n, kind, par, rand_range(-3000, 3000), rand_range(-3000, 3000));
        end
      end
      CASE_PAIR_EDGE: begin
        // the pair windows are set to the pair's own differences, and two more outer stubs lie
        // one unit beyond them
        stub_t  inner;
        stub_t  outer;
        longint side;
        inner = pages[n][kind][0].entry[inner_addr];
        outer = pages[n][kind][1].entry[outer_addr];
        cfg[n][kind].pair_dphi = int'(magnitude(phi_of(outer) - phi_of(inner)));
        cfg[n][kind].pair_dz = int'(magnitude(z_of(outer) - z_of(inner)));
        side = (phi_of(outer) < phi_of(inner)) ? -1 : 1;
        stub = outer;
        stub.phi = PhiStoredW'(phi_of(inner) + side * (cfg[n][kind].pair_dphi + 1));
        pages[n][kind][1].entry[(outer_addr+1)%MemDepth] = stub;
        side = (z_of(outer) < z_of(inner)) ? -1 : 1;
        stub = outer;
        stub.z = ZW'(z_of(inner) + side * (cfg[n][kind].pair_dz + 1));
        pages[n][kind][1].entry[(outer_addr+2)%MemDepth] = stub;
        pages[n][kind][2].entry[rand_range(0, 31)] =
            third_at(n, kind, par, rand_range(-300, 300), rand_range(-300, 300));
      end
      CASE_UPPER_INNER: begin
        // An upper-band inner stub below the pair meets the pair windows of the 31 other outer
        // stubs. It is fetched after every primary one, so the pair is issued first and in time,
        // where the 31 pairs ahead of it in address order would push it past the deadline.
        int    upper_at;
        int    primary_at;
        stub_t inner;
        upper_at = rand_range(16, 22);
        primary_at = rand_range(upper_at + 1, 30);
        inner = pages[n][kind][0].entry[inner_addr];
        pages[n][kind][0].entry[inner_addr] = make_stub(-30000, 0, radius_of(kind, 0));
        pages[n][kind][0].entry[primary_at] = inner;
        pages[n][kind][0].entry[upper_at] = make_stub(30000, 0, radius_of(kind, 0));
        pages[n][kind][0].entry[upper_at].primary = 1'b0;
        pages[n][kind][0].count = primary_at + 1;
        cfg[n][kind].rinv_max = (1 << CutW) - 1;
        cfg[n][kind].z0_max = (1 << CutW) - 1;
        cfg[n][kind].d0_max = (1 << CutW) - 1;
        pages[n][kind][2].entry[rand_range(0, 31)] =
            third_at(n, kind, par, rand_range(-300, 300), rand_range(-300, 300));
      end
      CASE_THIRD_LATE, CASE_THIRD_REPLAY, CASE_THIRD_LOWER: begin
        // The only third stub in the window is an upper-band copy, which a pair of two primary
        // copies takes as a late triplet and a replayed pair on an upper-band outer copy as an
        // ordinary one, or a lower-band copy, which no pair takes.
        cfg[n][kind].rinv_max = (1 << CutW) - 1;
        cfg[n][kind].z0_max   = (1 << CutW) - 1;
        cfg[n][kind].d0_max   = (1 << CutW) - 1;
        if (what == CASE_THIRD_REPLAY) begin
          pages[n][kind][1].entry[outer_addr].primary = 1'b0;
        end
        third_only[n][kind] = rand_range(0, 31);
        pages[n][kind][2].entry[third_only[n][kind]] =
            third_at(n, kind, par, rand_range(-300, 300), rand_range(-300, 300));
        pages[n][kind][2].entry[third_only[n][kind]].primary = 1'b0;
      end
      CASE_BAND: begin
        // Own copies near both edges of the region with up to four copies of each band among
        // them in every memory, and open triplet windows, so that every pair finds a third
        // stub. The narrow pair window keeps the two edges apart.
        int inners;
        int outers;
        inners = rand_range(8, 20);
        outers = rand_range(8, 20);
        pages[n][kind][0].count = inners;
        pages[n][kind][1].count = outers;
        pages[n][kind][2].count = rand_range(8, 32);
        for (int m = 0; m < 3; m++) begin
          for (int a = 0; a < MemDepth; a++) begin
            longint centre;
            longint z;
            longint r;
            centre = $urandom_range(1, 0) ? RegionPhi - rand_range(1, 300) : rand_range(0, 300);
            z = 100 * m + rand_range(-200, 200);
            r = radius_of(kind, m) + rand_range(-4, 4);
            pages[n][kind][m].entry[a] = make_stub(centre, z, r);
          end
        end
        cfg[n][kind].pair_dphi = 200;
        cfg[n][kind].trip_dphi = 65535;
        cfg[n][kind].trip_dz = 65535;
        cfg[n][kind].rinv_max = (1 << CutW) - 1;
        cfg[n][kind].z0_max = (1 << CutW) - 1;
        cfg[n][kind].d0_max = (1 << CutW) - 1;
        for (int m = 0; m < 3; m++) begin
          add_bands(n, kind, m);
        end
      end
      CASE_LATE_ORDER, CASE_LATE_FIVE, CASE_LATE_FULL: begin
        build_lates(n, kind, what);
      end
      CASE_EMPTY: begin
        pages[n][kind][0].count = rand_range(0, 1) * 32;
        pages[n][kind][1].count = 32 - pages[n][kind][0].count;
        pages[n][kind][2].count = 0;
      end
      default: begin
      end
    endcase
  endtask

  // tracks through the three layers with noise, and constants near the defaults or random
  task automatic build_random(input int n, input int kind);
    int tracks;
    int used[3];
    tracks = rand_range(0, 14);
    for (int m = 0; m < 3; m++) begin
      pages[n][kind][m] = empty_page();
      pages[n][kind][m].count = rand_range(tracks, 32);
      used[m] = 0;
    end
    if (rand_range(0, 3) == 0) begin
      cfg[n][kind].pair_dphi = rand_range(0, 4000);
      cfg[n][kind].pair_dz = rand_range(0, 12000);
      cfg[n][kind].trip_dphi = rand_range(0, 3000);
      cfg[n][kind].trip_dz = rand_range(0, 20000);
      cfg[n][kind].d0_max = rand_range(0, 6000);
      cfg[n][kind].rinv_max = rand_range(0, 131071);
      cfg[n][kind].z0_max = rand_range(0, 131071);
      cfg[n][kind].d0_gain = rand_range(0, 65535);
      cfg[n][kind].rinv_corr = rand_range(0, 65535);
      cfg[n][kind].phi0_corr = rand_range(0, 65535);
      cfg[n][kind].radius = rand_range(0, 4095);
    end
    for (int k = 0; k < tracks; k++) begin
      int      inner_addr;
      int      outer_addr;
      int      third_addr;
      longint  phi;
      longint  z;
      helix5_t par;
      inner_addr = rand_range(0, pages[n][kind][0].count - 1);
      outer_addr = rand_range(0, pages[n][kind][1].count - 1);
      phi = rand_range(-28000, 28000);
      z = rand_range(-6000, 6000);
      pages[n][kind][0].entry[inner_addr] =
          make_stub(phi, z, radius_of(kind, 0) + rand_range(-6, 6));
      pages[n][kind][0].entry[inner_addr].primary = rand_range(0, 3) != 0;
      pages[n][kind][1].entry[outer_addr] = make_stub(
          phi + rand_range(
              -cfg[n][kind].pair_dphi, cfg[n][kind].pair_dphi
          ),
          z + rand_range(
              -cfg[n][kind].pair_dz, cfg[n][kind].pair_dz
          ),
          radius_of(
              kind, 1
          ) + rand_range(
              -6, 6)
      );
      pages[n][kind][1].entry[outer_addr].primary = rand_range(0, 7) != 0;
      par = helix_of(n, kind, inner_addr, outer_addr);
      third_addr = rand_range(0, pages[n][kind][2].count - 1);
      pages[n][kind][2].entry[third_addr] = third_at(
          n,
          kind,
          par,
          rand_range(
              -cfg[n][kind].trip_dphi * 5 / 4 - 4, cfg[n][kind].trip_dphi * 5 / 4 + 4
          ),
          rand_range(
              -cfg[n][kind].trip_dz * 5 / 4 - 8, cfg[n][kind].trip_dz * 5 / 4 + 8)
      );
      pages[n][kind][2].entry[third_addr].primary = rand_range(0, 3) != 0;
    end
  endtask

  function automatic void add_cases(ref_cases_t cases);
    reached.pairs += cases.pairs;
    reached.pair_edge_in += cases.pair_edge_in;
    reached.pair_edge_out += cases.pair_edge_out;
    reached.issued += cases.issued;
    reached.confirmed += cases.confirmed;
    reached.passed += cases.passed;
    reached.phi_edge_in += cases.phi_edge_in;
    reached.phi_edge_out += cases.phi_edge_out;
    reached.z_edge_in += cases.z_edge_in;
    reached.z_edge_out += cases.z_edge_out;
    reached.ties += cases.ties;
    reached.d0_sat += cases.d0_sat;
    reached.rinv_sat += cases.rinv_sat;
    reached.e3_sat += cases.e3_sat;
    reached.d0_cut_edge_in += cases.d0_cut_edge_in;
    reached.d0_cut_edge_out += cases.d0_cut_edge_out;
    reached.third_lower_skipped += cases.third_lower_skipped;
    reached.third_upper_passed_over += cases.third_upper_passed_over;
    reached.late_passed += cases.late_passed;
    reached.late_dropped += cases.late_dropped;
    reached.late_full += cases.late_full;
  endfunction

  // engines under test, one of each triplet type, with both banks of their tables driven here
  logic                                    start;
  logic                                    bank;
  logic                                    page;
  seed_cuts_t  [         1:0]              cuts      [NumKinds];
  trip_cuts_t  [         1:0]              trip_cuts [NumKinds];
  trip_gain_t  [         1:0]              trip_gain [NumKinds];
  logic        [         1:0][RadiusW-1:0] radius    [NumKinds];
  mem_stream_t                             stream    [NumKinds] [3];
  logic                                    wr_valid  [NumKinds];
  logic                                    wr_page   [NumKinds];
  logic        [SeedIdxW-1:0]              wr_index  [NumKinds];
  seed3_t                                  wr_seed   [NumKinds];
  logic                                    done      [NumKinds];
  logic        [  TruncW-1:0]              pair_trunc[NumKinds];
  logic        [  TruncW-1:0]              sbuf_trunc[NumKinds];

  for (genvar k = 0; k < NumKinds; k++) begin : g_kind
    gct_seed_triplet #(
        .SeedType(FirstTripletType + k)
    ) u_dut (
        .clk_i       (clk),
        .rst_ni      (rst_n),
        .start_i     (start),
        .bank_i      (bank),
        .page_i      (page),
        .cuts_i      (cuts[k]),
        .trip_cuts_i (trip_cuts[k]),
        .trip_gain_i (trip_gain[k]),
        .radius_i    (radius[k]),
        .const_wr_i  ('0),
        .inner_i     (stream[k][0]),
        .outer_i     (stream[k][1]),
        .third_i     (stream[k][2]),
        .wr_valid_o  (wr_valid[k]),
        .wr_page_o   (wr_page[k]),
        .wr_index_o  (wr_index[k]),
        .wr_seed_o   (wr_seed[k]),
        .done_o      (done[k]),
        .pair_trunc_o(pair_trunc[k]),
        .sbuf_trunc_o(sbuf_trunc[k])
    );
  end

  task automatic load_bank(int n);
    int b;
    b = n % 2;
    for (int k = 0; k < NumKinds; k++) begin
      cuts[k][b].pair_dphi = WindowW'(cfg[n][k].pair_dphi);
      cuts[k][b].pair_dz = WindowW'(cfg[n][k].pair_dz);
      cuts[k][b].gap_base = GapBaseW'(cfg[n][k].gap_base);
      cuts[k][b].rinv_max = CutW'(cfg[n][k].rinv_max);
      cuts[k][b].z0_max = CutW'(cfg[n][k].z0_max);
      trip_cuts[k][b].trip_dphi = WindowW'(cfg[n][k].trip_dphi);
      trip_cuts[k][b].trip_dz = WindowW'(cfg[n][k].trip_dz);
      trip_cuts[k][b].d0_max = CutW'(cfg[n][k].d0_max);
      trip_gain[k][b].d0_gain = TripGainW'(cfg[n][k].d0_gain);
      trip_gain[k][b].rinv_corr = TripGainW'(cfg[n][k].rinv_corr);
      trip_gain[k][b].phi0_corr = TripGainW'(cfg[n][k].phi0_corr);
      radius[k][b] = RadiusW'(cfg[n][k].radius);
    end
  endtask

  // drive the inputs of cycle c
  task automatic drive(int c);
    if (c >= reset_at && c < reset_at + int'(ResetCycles)) begin
      rst_n = 1'b0;
    end else if (c >= 0) begin
      rst_n = 1'b1;
    end
    start = 1'b0;
    bank  = 1'($urandom());
    page  = 1'($urandom());
    for (int k = 0; k < NumKinds; k++) begin
      for (int m = 0; m < 3; m++) begin
        stream[k][m] = {
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom()
        };
        stream[k][m].valid = 1'b0;
      end
    end
    for (int n = 0; n < int'(NumEvents); n++) begin
      int row;
      if (c == int'(start_at[n]) - 4) begin
        load_bank(n);
      end
      if (c == int'(start_at[n])) begin
        start = 1'b1;
        bank  = 1'(n % 2);
        page  = page_of[n];
      end
      row = c - int'(start_at[n]) - int'(StreamFirst);
      if (row >= 0 && row < int'(MemRows)) begin
        for (int k = 0; k < NumKinds; k++) begin
          for (int m = 0; m < 3; m++) begin
            stream[k][m].valid = 1'b1;
            stream[k][m].row   = RowW'(row);
            stream[k][m].count = CountW'(pages[n][k][m].count);
            for (int b = 0; b < MemBanks; b++) begin
              stream[k][m].entry[b] = pages[n][k][m].entry[row*MemBanks+b];
            end
          end
        end
      end
    end
  endtask

  // check the outputs of cycle c
  int writes[NumEvents][NumKinds];
  int dones [NumEvents][NumKinds];

  // write cycle of seed i in the window, the late triplets after all the others
  function automatic int write_cycle(int n, int k, int i);
    int others;
    others = 0;
    for (int j = 0; j < expected[n][k].seeds; j++) begin
      others += expected[n][k].seed[j].late ? 0 : 1;
    end
    if (expected[n][k].seed[i].late) begin
      return int'(LateFirst) + i - others;
    end
    return int'(WriteLatency) + expected[n][k].seed[i].issue;
  endfunction

  task automatic check(int c);
    for (int k = 0; k < NumKinds; k++) begin
      if (wr_valid[k] === 1'b1) begin
        int n;
        int i;
        int due;
        // a write belongs to the oldest event still draining
        n = -1;
        for (int e = 0; e < int'(NumEvents); e++) begin
          if (c > int'(start_at[e]) && c < int'(start_at[e] + DoneCycle) && n < 0
              && !(e == int'(ResetEvent) && c > reset_at)) begin
            n = e;
          end
        end
        if (n < 0) begin
          fail($sformatf("kind %0d writes in cycle %0d outside every window", k, c));
        end
        i = writes[n][k];
        if (i >= expected[n][k].seeds) begin
          fail($sformatf(
               "event %0d kind %0d: seed %0d written, %0d expected", n, k, i, expected[n][k].seeds
               ));
        end
        due = write_cycle(n, k, i);
        if (c != int'(start_at[n]) + due) begin
          fail($sformatf(
               "event %0d kind %0d seed %0d written in cycle %0d, expected %0d",
               n,
               k,
               i,
               c - int'(start_at[n]),
               due
               ));
        end
        if (wr_index[k] !== SeedIdxW'(i) || wr_page[k] !== page_of[n]) begin
          fail($sformatf(
               "event %0d kind %0d seed %0d at index %0d page %0b", n, k, i, wr_index[k], wr_page[k]
               ));
        end
        if (wr_seed[k] !== expected[n][k].seed[i].seed) begin
          fail($sformatf(
               "event %0d kind %0d seed %0d is %p, expected %p",
               n,
               k,
               i,
               wr_seed[k],
               expected[n][k].seed[i].seed
               ));
        end
        writes[n][k]++;
      end
      if (done[k] === 1'b1) begin
        int n;
        n = -1;
        for (int e = 0; e < int'(NumEvents); e++) begin
          if (c == int'(start_at[e] + DoneCycle)) begin
            n = e;
          end
        end
        if (n < 0 || n == int'(ResetEvent)) begin
          fail($sformatf("kind %0d done in cycle %0d", k, c));
        end
        if (writes[n][k] != expected[n][k].seeds) begin
          fail($sformatf(
               "event %0d kind %0d: %0d seeds written, %0d expected",
               n,
               k,
               writes[n][k],
               expected[n][k].seeds
               ));
        end
        if (int'(pair_trunc[k]) != expected[n][k].pair_trunc
            || int'(sbuf_trunc[k]) != expected[n][k].sbuf_trunc) begin
          fail($sformatf(
               "event %0d kind %0d truncation %0d/%0d, expected %0d/%0d",
               n,
               k,
               pair_trunc[k],
               sbuf_trunc[k],
               expected[n][k].pair_trunc,
               expected[n][k].sbuf_trunc
               ));
        end
        dones[n][k]++;
      end else if (done[k] !== 1'b0) begin
        fail($sformatf("kind %0d done unknown in cycle %0d", k, c));
      end
      if (wr_valid[k] !== 1'b0 && wr_valid[k] !== 1'b1) begin
        fail($sformatf("kind %0d write valid unknown in cycle %0d", k, c));
      end
    end
  endtask

  function automatic bit same_seed(ref_seed_t seed, ref_seed_t kept, int moved[3][MemDepth]);
    return seed.issue == kept.issue && seed.late == kept.late && seed.seed.par == kept.seed.par
        && moved[0][seed.seed.inner_addr] == int'(kept.seed.inner_addr)
        && moved[1][seed.seed.outer_addr] == int'(kept.seed.outer_addr)
        && moved[2][seed.seed.third_addr] == int'(kept.seed.third_addr);
  endfunction

  // A triplet of three primary copies keeps its place whatever band copies the memories hold,
  // and the lower band changes nothing. The engine on the primary copies alone therefore gives
  // the first seeds, and the engine without the lower band gives every seed and count, at the
  // same issue times and up to the moved addresses.
  task automatic check_band(int n, int kind);
    ref_result_t kept_result;
    page_t       kept        [3];
    int          moved       [3] [MemDepth];
    for (int m = 0; m < 3; m++) begin
      kept[m] = kept_copies(pages[n][kind][m], 1'b0, moved[m]);
    end
    kept_result = run_triplet(kept[0], kept[1], kept[2], cfg[n][kind]);
    if (kept_result.seeds == 0 || expected[n][kind].cases.pairs == kept_result.cases.pairs) begin
      fail($sformatf("event %0d kind %0d: no own seed or no band pair", n, kind));
    end
    for (int k = 0; k < kept_result.seeds; k++) begin
      if (k >= expected[n][kind].seeds) begin
        fail($sformatf("event %0d kind %0d: own seed %0d missing", n, kind, k));
      end
      if (!same_seed(expected[n][kind].seed[k], kept_result.seed[k], moved)) begin
        fail($sformatf("event %0d kind %0d: own seed %0d moved by the band copies", n, kind, k));
      end
    end

    for (int m = 0; m < 3; m++) begin
      kept[m] = kept_copies(pages[n][kind][m], 1'b1, moved[m]);
    end
    kept_result = run_triplet(kept[0], kept[1], kept[2], cfg[n][kind]);
    if (kept_result.seeds != expected[n][kind].seeds
        || kept_result.pair_trunc != expected[n][kind].pair_trunc
        || kept_result.sbuf_trunc != expected[n][kind].sbuf_trunc
        || kept_result.cases.pairs != expected[n][kind].cases.pairs) begin
      fail($sformatf("event %0d kind %0d: the lower band changes the counts", n, kind));
    end
    for (int k = 0; k < kept_result.seeds; k++) begin
      if (!same_seed(expected[n][kind].seed[k], kept_result.seed[k], moved)) begin
        fail($sformatf("event %0d kind %0d: seed %0d moved by the lower band", n, kind, k));
      end
    end
  endtask

  // the first event of a directed case
  function automatic int event_of(case_e what);
    for (int n = 0; n < int'(NumDirected); n++) begin
      if (case_of[n] == what) begin
        return n;
      end
    end
    return -1;
  endfunction

  // late triplets after the others, the last of a full count of waiting ones still written
  task automatic check_lates(int kind);
    ref_result_t result;
    int          lates;
    result = expected[event_of(CASE_LATE_ORDER)][kind];
    lates  = result.cases.late_passed;
    if (result.seeds < 3 || lates == 0 || result.seed[0].late
        || !result.seed[result.seeds-1].late
        || result.seed[result.seeds-lates].issue >= result.seed[0].issue
        || result.cases.third_upper_passed_over == 0) begin
      fail($sformatf("kind %0d: no late triplet behind a triplet issued after it", kind));
    end
    result = expected[event_of(CASE_LATE_FIVE)][kind];
    if (result.seeds != 5 || result.cases.late_passed != 6 || result.cases.late_dropped != 2
        || result.sbuf_trunc != 2 || !result.seed[1].late || result.seed[0].late) begin
      fail($sformatf("kind %0d: late triplets beyond the fourth not truncated", kind));
    end
    result = expected[event_of(CASE_LATE_FULL)][kind];
    if (result.seeds != int'(SeedsPerEngine) || result.cases.late_full != 2
        || result.sbuf_trunc != 2 || !result.seed[SeedsPerEngine-1].late) begin
      fail($sformatf("kind %0d: late triplets that find the buffer full not truncated", kind));
    end
  endtask

  int unsigned run_seed = 1;
  int          last_cycle;

  initial begin
    case_e directed[NumDirected];
    void'($value$plusargs("SEED=%d", run_seed));
    void'($urandom(run_seed * 7919 + 17));
    reached = '{default: 0};
    directed = '{
        CASE_PHI_EDGE_IN,
        CASE_PHI_EDGE_OUT,
        CASE_Z_EDGE_IN,
        CASE_Z_EDGE_OUT,
        CASE_TIE_SAME,
        CASE_TIE_MIRROR,
        CASE_D0_SAT,
        CASE_RINV_SAT,
        CASE_D0_CUT_IN,
        CASE_D0_CUT_OUT,
        CASE_DEADLINE,
        CASE_OVERFLOW,
        CASE_EMPTY,
        CASE_E3_SAT,
        CASE_PAIR_EDGE,
        CASE_UPPER_INNER,
        CASE_THIRD_LATE,
        CASE_THIRD_REPLAY,
        CASE_THIRD_LOWER,
        CASE_BAND,
        CASE_LATE_ORDER,
        CASE_LATE_FIVE,
        CASE_LATE_FULL
    };

    // events back to back, so that every drain overlaps the next window, with a few gaps
    for (int n = 0; n < int'(NumEvents); n++) begin
      case_of[n] = (n < int'(NumDirected)) ? directed[n] : CASE_RANDOM;
      if (n == int'(ResetEvent)) begin
        case_of[n] = CASE_DEADLINE;
      end
      page_of[n] = 1'($urandom());
      start_at[n] = (n == 0) ? FirstStart :
          start_at[n-1] + SlotCycles * ((rand_range(0, 7) == 0) ? 2 : 1);
      if (n == int'(ResetEvent)) begin
        reset_at = int'(start_at[n]) + rand_range(40, 51);
      end
      if (n == int'(ResetEvent) + 1) begin
        start_at[n] = reset_at + ResetCycles;
      end
      for (int k = 0; k < int'(NumKinds); k++) begin
        cfg[n][k] = default_cfg(k);
        for (int m = 0; m < 3; m++) begin
          pages[n][k][m] = empty_page();
        end
        if (case_of[n] == CASE_RANDOM) begin
          build_random(n, k);
        end else begin
          build_directed(n, k, case_of[n]);
        end
        for (int m = 0; m < 3; m++) begin
          pages[n][k][m] = legal_page(pages[n][k][m]);
        end
        expected[n][k] = run_triplet(pages[n][k][0], pages[n][k][1], pages[n][k][2], cfg[n][k]);
        add_cases(expected[n][k].cases);
        writes[n][k] = 0;
        dones[n][k]  = 0;
      end
    end
    last_cycle = int'(start_at[NumEvents-1] + DoneCycle) + 20;

    // reset from random state with both banks at their defaults
    rst_n = 1'b0;
    start = 1'b0;
    for (int k = 0; k < NumKinds; k++) begin
      for (int b = 0; b < 2; b++) begin
        cuts[k][b] = '0;
        trip_cuts[k][b] = '0;
        trip_gain[k][b] = '0;
        radius[k][b] = '0;
      end
    end
    drive(-10);
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    for (int c = 0; c <= last_cycle; c++) begin
      @(negedge clk);
      check(c);
      drive(c);
      @(posedge clk);
    end

    // every event done once, and every directed case reached
    for (int n = 0; n < int'(NumEvents); n++) begin
      for (int k = 0; k < int'(NumKinds); k++) begin
        int cut;
        cut = 0;
        for (int i = 0; i < expected[n][k].seeds; i++) begin
          if (int'(start_at[n]) + write_cycle(n, k, i) <= reset_at) begin
            cut++;
          end
        end
        if (n == int'(ResetEvent)) begin
          $display("reset in cycle %0d of event %0d: kind %0d wrote %0d of %0d seeds",
                   reset_at - int'(start_at[n]), n, k, writes[n][k], expected[n][k].seeds);
        end
        if (n == int'(ResetEvent) && (dones[n][k] != 0 || writes[n][k] != cut || cut == 0
                                      || cut == expected[n][k].seeds)) begin
          fail($sformatf(
               "event %0d kind %0d cut by reset: done %0d, %0d of %0d seeds written",
               n,
               k,
               dones[n][k],
               writes[n][k],
               cut
               ));
        end
        if (n != int'(ResetEvent) && dones[n][k] != 1) begin
          fail($sformatf("event %0d kind %0d done %0d times", n, k, dones[n][k]));
        end
      end
    end
    if (reached.phi_edge_in == 0 || reached.phi_edge_out == 0 || reached.z_edge_in == 0
        || reached.z_edge_out == 0 || reached.ties == 0 || reached.d0_sat == 0
        || reached.rinv_sat == 0 || reached.d0_cut_edge_in == 0 || reached.d0_cut_edge_out == 0
        || reached.e3_sat == 0 || reached.pair_edge_in == 0 || reached.pair_edge_out == 0
        || reached.third_lower_skipped == 0 || reached.third_upper_passed_over == 0
        || reached.late_passed == 0 || reached.late_dropped == 0 || reached.late_full == 0) begin
      fail($sformatf("directed cases not reached: %p", reached));
    end
    for (int k = 0; k < int'(NumKinds); k++) begin
      int n;
      int late;
      int replay;
      n = event_of(CASE_DEADLINE);
      late = event_of(CASE_OVERFLOW);
      if (expected[n][k].pair_trunc == 0 || expected[late][k].sbuf_trunc == 0) begin
        fail($sformatf("kind %0d: deadline or overflow case truncates nothing", k));
      end
      n = event_of(CASE_UPPER_INNER);
      if (expected[n][k].seeds == 0
          || int'(expected[n][k].seed[0].seed.inner_addr) != pages[n][k][0].count - 1) begin
        fail($sformatf("kind %0d: the pair above the upper-band inner stub is not first", k));
      end
      late   = event_of(CASE_THIRD_LATE);
      replay = event_of(CASE_THIRD_REPLAY);
      if (expected[late][k].seeds != 1 || !expected[late][k].seed[0].late
          || int'(expected[late][k].seed[0].seed.third_addr) != third_only[late][k]
          || expected[replay][k].seeds != 1 || expected[replay][k].seed[0].late
          || int'(expected[replay][k].seed[0].seed.third_addr) != third_only[replay][k]) begin
        fail($sformatf("kind %0d: an upper-band third stub confirms no pair or a wrong one", k));
      end
      if (expected[event_of(CASE_THIRD_LOWER)][k].seeds != 0) begin
        fail($sformatf("kind %0d: a lower-band third stub confirms a pair", k));
      end
      check_band(event_of(CASE_BAND), k);
      check_lates(k);
    end
    $display("cases %p", reached);
    $display("PASS seed triplet, %0d events of %0d kinds", NumEvents, NumKinds);
    $finish;
  end

  // watchdog
  initial begin
    #(20 * 100000);
    fail("watchdog");
  end

endmodule
