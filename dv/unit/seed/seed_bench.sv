module seed_bench
  import gct_pkg::*;
  import gct_const_pkg::*;
  import gct_model_pkg::*;
  import seed_tb_pkg::*;
#(
    parameter int unsigned NumRegions = 8,
    parameter int unsigned NumTypes   = 2,
    parameter int unsigned NumEvents  = 64,
    parameter int unsigned Seed       = 1
) ();

  localparam int unsigned NumMemories = NumRegions * MemsPerRegion;
  localparam int unsigned NumEngines = NumRegions * NumTypes;
  localparam int unsigned FirstStart = 20;
  localparam int unsigned StreamFirst = 2;
  localparam int unsigned ReportBy = WinMatch - WinSeed - ReadLatency;
  localparam int unsigned ReadFirst = ReportBy;
  localparam int unsigned ReadCycles = SlotCycles;
  localparam int unsigned CountLast = 2 * SlotCycles;
  localparam int RecipUnit = 1024;
  localparam int CutMax = (1 << CutW) - 1;
  localparam int WindowMax = (1 << WindowW) - 1;
  // a pair issued at deadline time t is counted in cycle W + SeedLatency + t
  localparam int unsigned SeedLatency = 23;
  // the tables of bank 0 go out before the first event, one write per cycle
  localparam int unsigned MaxCycles =
      NumEvents * (SlotCycles + 40) + 2 * GapEntries * NumTypes + 400;

  typedef enum int {
    KIND_RANDOM,
    KIND_LATE,
    KIND_FAN,
    KIND_EXTREME,
    KIND_CUT,
    KIND_GAP,
    KIND_DENSE,
    KIND_EMPTY,
    KIND_INVALID,
    KIND_TRACK,
    KIND_UPPER,
    KIND_BAND,
    KIND_REPLAY,
    KIND_FULL,
    KIND_LOWER,
    KIND_FLOOD,
    NUM_KINDS
  } kind_e;

  typedef struct {
    int          slot;
    int unsigned engine;
    int unsigned index;
    seed_rd_t    request;
  } read_t;

  // scenarios
  kind_e                     kind             [NumEvents];
  int unsigned               start_at         [NumEvents];
  int unsigned               load_at          [NumEvents];
  bit                        bank_of          [NumEvents];
  bit                        valid_of         [NumEvents];
  logic           [EvtW-1:0] number_of        [NumEvents];
  type_consts_t              consts           [NumEvents] [NumSeedTypesMax];
  page_t                     pages            [NumEvents] [    NumMemories];
  engine_result_t            expected         [NumEvents] [     NumEngines];
  bit                        reported         [NumEvents];
  read_t                     reads            [NumEvents] [              $];

  // statistics
  int                        seeds_checked;
  int                        words_checked;
  int                        counts_checked;
  int                        pairs_total;
  int                        pair_trunc_total;
  int                        sbuf_trunc_total;
  int                        saturated_seen;
  bit             [     7:0] saturated_kinds;
  int                        cut_on_seen;
  int                        cut_above_seen;
  int                        gap_clamp_low;
  int                        gap_clamp_high;
  int                        track_seeds      [ NumTypes];
  int                        late_cut         [ NumTypes];
  int                        upper_passed;
  int                        model_checked;
  int                        timing_checked;
  int                        band_checked;
  int                        band_ahead;
  int                        lower_checked;
  int                        flood_checked;
  int                        replay_seen      [        3];
  int                        queue_full_seen;

  gct_model                  model;
  slot_out                   model_out;

  `include "unit/seed/seed_dut.svh"

  function automatic stub_t garbage_stub();
    stub_t stub;
    stub = noise();
    return stub;
  endfunction

  // random page filler, every entry including those beyond the count
  task automatic fill_garbage(int n);
    /*verilator unroll_disable*/
    for (int m = 0; m < NumMemories; m++) begin
      pages[n][m].count = 0;
      /*verilator unroll_disable*/
      for (int a = 0; a < MemDepth; a++) begin
        pages[n][m].entry[a] = garbage_stub();
      end
    end
  endtask

  task automatic build_random(int n);
    for (int s = 0; s < NumSeedTypesMax; s++) begin
      consts[n][s].pair_dphi = rand_range(0, 3000);
      consts[n][s].pair_dz   = rand_range(0, 6000);
      consts[n][s].gap_base  = rand_range(0, 2000);
      consts[n][s].rinv_max  = ($urandom_range(3, 0) == 0) ? CutMax : rand_range(2000, 60000);
      consts[n][s].z0_max    = ($urandom_range(3, 0) == 0) ? CutMax : rand_range(2000, 100000);
    end
    random_pages(n);
  endtask

  task automatic random_pages(int n);
    /*verilator unroll_disable*/
    for (int m = 0; m < NumMemories; m++) begin
      int centre;
      int spread;
      int radius;
      centre = rand_range(-8000, 24000);
      spread = rand_range(100, 6000);
      radius = rand_range(100, 3900);
      pages[n][m].count = ($urandom_range(3, 0) == 0) ? MemDepth : rand_range(0, MemDepth);
      /*verilator unroll_disable*/
      for (int a = 0; a < MemDepth; a++) begin
        pages[n][m].entry[a] = any_stub(
            centre + rand_range(
                -spread, spread
            ),
            rand_range(
                -3000, 3000
            ),
            radius + rand_range(
                -100, 100)
        );
      end
      pages[n][m] = legal_page(pages[n][m]);
    end
  endtask

  // Compatible pairs only between the late stubs of every memory, so the pairs of every seed
  // type sit on its late inner stubs and the deadline cuts them. The early stubs of each
  // memory have a phi of their own.
  task automatic build_late(int n);
    for (int s = 0; s < NumSeedTypesMax; s++) begin
      consts[n][s].pair_dphi = 100;
      consts[n][s].pair_dz   = 100;
      consts[n][s].rinv_max  = CutMax;
      consts[n][s].z0_max    = CutMax;
    end
    /*verilator unroll_disable*/
    for (int m = 0; m < NumMemories; m++) begin
      int first_late;
      first_late = rand_range(8, 30);
      pages[n][m].count = MemDepth;
      /*verilator unroll_disable*/
      for (int a = 0; a < MemDepth; a++) begin
        if (a >= first_late) begin
          pages[n][m].entry[a] =
              make_stub(8000 + rand_range(-40, 40), rand_range(-40, 40), rand_range(0, 4095));
        end else begin
          pages[n][m].entry[a] = make_stub(-16000 + 2600 * (m % MemsPerRegion),
                                           rand_range(-3000, 3000), rand_range(0, 4095));
        end
      end
    end
  endtask

  // Engines share memories at more than two seed types, so a directed case takes an engine
  // only when neither of its memories is taken, starting at an engine that moves with the event.
  function automatic bit claim(ref bit taken[NumMemories], input int e);
    if (taken[inner_memory(e)] || taken[outer_memory(e)]) begin
      return 1'b0;
    end
    taken[inner_memory(e)] = 1'b1;
    taken[outer_memory(e)] = 1'b1;
    return 1'b1;
  endfunction

  // one inner stub compatible with all 32 outer stubs
  task automatic build_fan(int n);
    bit taken[NumMemories] = '{default: 1'b0};
    for (int s = 0; s < NumSeedTypesMax; s++) begin
      consts[n][s].pair_dphi = 500;
      consts[n][s].pair_dz   = 500;
      consts[n][s].rinv_max  = rand_range(1000, CutMax);
      consts[n][s].z0_max    = rand_range(1000, CutMax);
    end
    /*verilator unroll_disable*/
    for (int turn = 0; turn < NumEngines; turn++) begin
      int e;
      int lone;
      e = (turn + n) % NumEngines;
      if (!claim(taken, e)) begin
        continue;
      end
      case ($urandom_range(
          2, 0
      ))
        0: lone = 0;
        1: lone = MemDepth - 1;
        default: lone = rand_range(0, MemDepth - 1);
      endcase
      pages[n][inner_memory(e)].count = rand_range(lone + 1, MemDepth);
      pages[n][outer_memory(e)].count = MemDepth;
      /*verilator unroll_disable*/
      for (int a = 0; a < MemDepth; a++) begin
        pages[n][inner_memory(e)].entry[a] =
            make_stub((a == lone) ? 5000 : -20000, 0, rand_range(0, 4095));
        pages[n][outer_memory(e)].entry[a] =
            make_stub(5000 + rand_range(-500, 500), rand_range(-500, 500), rand_range(0, 4095));
      end
    end
  endtask

  function automatic int pick_extreme(int low, int high);
    case ($urandom_range(
        6, 0
    ))
      0: return low;
      1: return low + 1;
      2: return high;
      3: return high - 1;
      4: return 0;
      5: return (low < 0) ? -1 : high / 2;
      default: return rand_range(low, high);
    endcase
  endfunction

  // stub fields and constants at the ends of their ranges, with open windows and cuts
  task automatic build_extreme(int n);
    for (int s = 0; s < NumSeedTypesMax; s++) begin
      consts[n][s].pair_dphi = WindowMax;
      consts[n][s].pair_dz   = WindowMax;
      consts[n][s].gap_base  = pick_extreme(0, (1 << GapBaseW) - 1);
      consts[n][s].rinv_max  = CutMax;
      consts[n][s].z0_max    = CutMax;
      for (int i = 0; i < GapEntries; i++) begin
        consts[n][s].gap_recip[i] = pick_extreme(0, (1 << RecipW) - 1);
      end
    end
    /*verilator unroll_disable*/
    for (int m = 0; m < NumMemories; m++) begin
      pages[n][m].count = rand_range(2, 4);
      /*verilator unroll_disable*/
      for (int a = 0; a < MemDepth; a++) begin
        pages[n][m].entry[a] = any_stub(
            pick_extreme(
                -(1 << (PhiStoredW - 1)), (1 << (PhiStoredW - 1)) - 1
            ),
            pick_extreme(
                -(1 << (ZW - 1)), (1 << (ZW - 1)) - 1
            ),
            pick_extreme(
                0, (1 << RadiusW) - 1)
        );
      end
    end
  endtask

  // The reciprocal table holds 1024 and the inner radius is 512, so rinv = -dphi and
  // z0 = 8 a.z - tanl exactly. Each engine lands one below, on or one above a cut limit.
  task automatic build_cut(int n);
    bit taken[NumMemories] = '{default: 1'b0};
    for (int s = 0; s < NumSeedTypesMax; s++) begin
      consts[n][s].pair_dphi = WindowMax;
      consts[n][s].pair_dz   = WindowMax;
      consts[n][s].gap_base  = rand_range(0, 2000);
      consts[n][s].rinv_max  = rand_range(1, 65000);
      consts[n][s].z0_max    = rand_range(1, 130000);
      for (int i = 0; i < GapEntries; i++) begin
        consts[n][s].gap_recip[i] = RecipUnit;
      end
    end
    /*verilator unroll_disable*/
    for (int turn = 0; turn < NumEngines; turn++) begin
      int     e;
      int     s;
      int     variant;
      int     sign;
      longint target;
      longint inner_z;
      longint tanl;
      e = (turn + n) % NumEngines;
      if (!claim(taken, e)) begin
        continue;
      end
      s = int'(e % NumTypes);
      variant = (e + n) % 6;
      sign = $urandom_range(1, 0) ? 1 : -1;
      pages[n][inner_memory(e)].count = 1;
      pages[n][outer_memory(e)].count = 1;
      if (variant < 3) begin
        target = sign * (consts[n][s].rinv_max + variant - 1);
        pages[n][inner_memory(e)].entry[0] = make_stub(target / 2, 0, 512);
        pages[n][outer_memory(e)].entry[0] = make_stub(target / 2 - target, 0, rand_range(0, 4095));
      end else begin
        target = sign * (consts[n][s].z0_max + variant - 4);
        inner_z = (target >= 0) ? (target + 7) / 8 : -((-target) / 8);
        tanl = 8 * inner_z - target;
        pages[n][inner_memory(e)].entry[0] = make_stub(0, inner_z, 512);
        pages[n][outer_memory(e)].entry[0] = make_stub(0, inner_z + 4 * tanl, rand_range(0, 4095));
      end
    end
  endtask

  // outer radii put dr - gap_base below, on and above both ends of the table
  task automatic build_gap(int n);
    bit taken[NumMemories] = '{default: 1'b0};
    int offsets[8] = '{-3000, -1, 0, 1, 30, 31, 32, 900};
    for (int s = 0; s < NumSeedTypesMax; s++) begin
      consts[n][s].pair_dphi = WindowMax;
      consts[n][s].pair_dz   = WindowMax;
      consts[n][s].gap_base  = rand_range(1200, 2500);
      consts[n][s].rinv_max  = CutMax;
      consts[n][s].z0_max    = CutMax;
      for (int i = 0; i < GapEntries; i++) begin
        consts[n][s].gap_recip[i] = rand_range(1000, 200000);
      end
    end
    /*verilator unroll_disable*/
    for (int turn = 0; turn < NumEngines; turn++) begin
      int e;
      int s;
      int inner_r;
      e = (turn + n) % NumEngines;
      if (!claim(taken, e)) begin
        continue;
      end
      s = int'(e % NumTypes);
      inner_r = rand_range(100, 600);
      pages[n][inner_memory(e)].count = 1;
      pages[n][outer_memory(e)].count = 8;
      pages[n][inner_memory(e)].entry[0] = make_stub(1000, 100, inner_r);
      for (int a = 0; a < 8; a++) begin
        int outer_r;
        outer_r = inner_r + consts[n][s].gap_base + offsets[a];
        outer_r = (outer_r < 0) ? 0 : ((outer_r > 4095) ? 4095 : outer_r);
        pages[n][outer_memory(e)].entry[a] =
            make_stub(1000 + rand_range(-300, 300), 100 + rand_range(-300, 300), outer_r);
      end
    end
  endtask

  // every pair compatible and passing, so the seed buffer overflows
  task automatic build_dense(int n);
    for (int s = 0; s < NumSeedTypesMax; s++) begin
      consts[n][s].pair_dphi = WindowMax;
      consts[n][s].pair_dz   = WindowMax;
      consts[n][s].gap_base  = rand_range(0, 2000);
      consts[n][s].rinv_max  = CutMax;
      consts[n][s].z0_max    = CutMax;
    end
    /*verilator unroll_disable*/
    for (int m = 0; m < NumMemories; m++) begin
      pages[n][m].count = rand_range(5, 12);
      /*verilator unroll_disable*/
      for (int a = 0; a < MemDepth; a++) begin
        pages[n][m].entry[a] =
            make_stub(rand_range(-2000, 2000), rand_range(-2000, 2000), rand_range(0, 4095));
      end
    end
  endtask

  // Tracks through all six layers with the default seeding constants, one in each z half
  // and at times one inside the band around z = 0, among a few stray stubs. Stubs of L1 and L2
  // go to the halves that the router would pick.
  localparam int TracksMax = 3;

  int track_inner[NumEvents][NumRegions][TracksMax][NumTypes];
  int track_outer[NumEvents][NumRegions][TracksMax][NumTypes];

  task automatic build_track(int n);
    for (int s = 0; s < NumSeedTypesMax; s++) begin
      consts[n][s] = consts_of(DefaultConsts, s);
    end
    /*verilator unroll_disable*/
    for (int r = 0; r < NumRegions; r++) begin
      stub_t placed[MemsPerRegion][$];
      int    address[TracksMax][MemsPerRegion];
      int    tracks;

      tracks = $urandom_range(1, 0) ? TracksMax : TracksMax - 1;
      for (int m = 0; m < MemsPerRegion; m++) begin
        placed[m] = {};
        for (int k = rand_range(0, 6); k > 0; k--) begin
          placed[m].push_back(
              any_stub(rand_range(-16000, 32000), rand_range(-16000, 16000), rand_range(0, 4095)));
        end
      end
      for (int t = 0; t < TracksMax; t++) begin
        for (int m = 0; m < MemsPerRegion; m++) begin
          address[t][m] = -1;
        end
      end

      for (int t = 0; t < tracks; t++) begin
        longint rinv;
        longint phi0;
        longint tanl;
        longint z0;
        int     sign;
        sign = (t == 0) ? -1 : 1;
        rinv = rand_range(-30000, 30000);
        phi0 = 4 * rand_range(2000, 14000);
        tanl = sign * rand_range(0, 6000);
        z0   = sign * rand_range(1000, 6000);
        if (t == 2) begin
          tanl = rand_range(-40, 40);
          z0   = rand_range(-200, 200);
        end
        for (int l = 0; l < NumLayers; l++) begin
          stub_t stub;
          stub = track_stub(rinv, phi0, tanl, z0,
                            longint'(DefaultConsts.radius[l]) + rand_range(-8, 8));
          for (int plus = 0; plus < 2; plus++) begin
            int m;
            m = int'(mem_of_layer(LayerW'(l), plus[0]));
            if ((l >= 2 && plus == 1) || (l < 2 && plus == 0
                && int'(stub.z) >= int'(DefaultConsts.z_band)) || (l < 2 && plus == 1
                && int'(stub.z) < -int'(DefaultConsts.z_band))) begin
              continue;
            end
            address[t][m] = rand_range(0, placed[m].size());
            placed[m].insert(address[t][m], stub);
            for (int u = 0; u < t; u++) begin
              if (address[u][m] >= address[t][m]) begin
                address[u][m]++;
              end
            end
          end
        end
      end

      for (int m = 0; m < MemsPerRegion; m++) begin
        pages[n][r*MemsPerRegion+m].count = placed[m].size();
        foreach (placed[m][a]) begin
          pages[n][r*MemsPerRegion+m].entry[a] = placed[m][a];
        end
      end
      for (int t = 0; t < TracksMax; t++) begin
        for (int s = 0; s < NumTypes; s++) begin
          track_inner[n][r][t][s] = address[t][memory_of(s, 1'b0)];
          track_outer[n][r][t][s] = address[t][memory_of(s, 1'b1)];
        end
      end
    end
  endtask

  // An upper-band inner stub that meets the windows of 31 outer stubs sits below a primary one
  // with a single partner. The upper-band stub is fetched after every primary one, so the
  // primary pair is issued first and in time, where the 31 pairs ahead of it in address order
  // would push it past the deadline. The primary pair lies close, because a helix that
  // saturates at its negative limit fails the cuts.
  int above_upper[NumEvents][NumEngines];

  task automatic build_upper(int n);
    bit taken[NumMemories] = '{default: 1'b0};
    for (int s = 0; s < NumSeedTypesMax; s++) begin
      consts[n][s].pair_dphi = 500;
      consts[n][s].pair_dz   = 500;
      consts[n][s].rinv_max  = CutMax;
      consts[n][s].z0_max    = CutMax;
    end
    for (int e = 0; e < NumEngines; e++) begin
      above_upper[n][e] = -1;
    end
    /*verilator unroll_disable*/
    for (int turn = 0; turn < NumEngines; turn++) begin
      int e;
      int upper_at;
      int primary_at;
      int partner;
      e = (turn + n) % NumEngines;
      if (!claim(taken, e)) begin
        continue;
      end
      upper_at   = rand_range(16, 22);
      primary_at = rand_range(upper_at + 1, 30);
      partner    = rand_range(0, MemDepth - 1);
      above_upper[n][e] = primary_at;
      pages[n][inner_memory(e)].count = rand_range(primary_at + 1, MemDepth);
      pages[n][outer_memory(e)].count = MemDepth;
      /*verilator unroll_disable*/
      for (int a = 0; a < MemDepth; a++) begin
        pages[n][inner_memory(e)].entry[a] = make_stub(-20000, 0, rand_range(0, 4095));
        pages[n][outer_memory(e)].entry[a] =
            make_stub(20000 + rand_range(-500, 500), rand_range(-500, 500), rand_range(0, 4095));
      end
      pages[n][inner_memory(e)].entry[upper_at] = make_stub(20000, 0, rand_range(0, 4095));
      pages[n][inner_memory(e)].entry[upper_at].primary = 1'b0;
      pages[n][inner_memory(e)].entry[primary_at] = make_stub(12000, 0, rand_range(0, 4095));
      pages[n][outer_memory(e)].entry[partner] =
          make_stub(12000 + rand_range(-20, 20), rand_range(-20, 20), rand_range(0, 4095));
    end
  endtask

  // Every memory holds the region's own primary copies near both edges and copies of each
  // band among them, so many band pairs fall between own ones in address order. A flood puts
  // the full four upper-band copies in every memory.
  task automatic build_band(int n, bit flood);
    for (int s = 0; s < NumSeedTypesMax; s++) begin
      consts[n][s].pair_dphi = rand_range(300, 1500);
      consts[n][s].pair_dz   = rand_range(500, 3000);
      consts[n][s].rinv_max  = ($urandom_range(1, 0) == 0) ? CutMax : rand_range(20000, 90000);
      consts[n][s].z0_max    = CutMax;
    end
    /*verilator unroll_disable*/
    for (int m = 0; m < NumMemories; m++) begin
      int own;
      int upper;
      int lower;
      own = rand_range(4, 24);
      upper = flood ? int'(BandLimit) : rand_range(1, BandLimit);
      lower = rand_range(1, BandLimit);
      pages[n][m].count = own + upper + lower;
      /*verilator unroll_disable*/
      for (int a = 0; a < pages[n][m].count; a++) begin
        longint phi;
        phi = $urandom_range(1, 0) ? RegionPhi - rand_range(1, 1500) : rand_range(0, 1500);
        pages[n][m].entry[a] = make_stub(phi, rand_range(-2000, 2000), rand_range(0, 4095));
      end
      while (upper + lower > 0) begin
        int a;
        a = rand_range(0, pages[n][m].count - 1);
        if (pages[n][m].entry[a].primary) begin
          pages[n][m].entry[a].phi =
              PhiStoredW'((upper > 0) ? RegionPhi + rand_range(0, 1500) : -rand_range(1, 1500));
          pages[n][m].entry[a].primary = 1'b0;
          upper -= (upper > 0) ? 1 : 0;
          lower -= (upper > 0) ? 0 : 1;
        end
      end
    end
  endtask

  // Every compatible pair holds a lower-band copy: the primary inner and outer copies lie in
  // z halves too far apart, and the lower-band copies of both memories sit between them.
  bit lower_engine[NumEvents][NumEngines];

  task automatic build_lower(int n);
    bit taken[NumMemories] = '{default: 1'b0};
    for (int s = 0; s < NumSeedTypesMax; s++) begin
      consts[n][s].pair_dphi = 500;
      consts[n][s].pair_dz   = 400;
      consts[n][s].rinv_max  = CutMax;
      consts[n][s].z0_max    = CutMax;
    end
    /*verilator unroll_disable*/
    for (int turn = 0; turn < NumEngines; turn++) begin
      int e;
      e = (turn + n) % NumEngines;
      lower_engine[n][e] = claim(taken, e);
      if (!lower_engine[n][e]) begin
        continue;
      end
      for (int outer = 0; outer < 2; outer++) begin
        int m;
        int lower;
        m = (outer != 0) ? outer_memory(e) : inner_memory(e);
        lower = rand_range(1, BandLimit);
        pages[n][m].count = rand_range(lower + 1, MemDepth);
        /*verilator unroll_disable*/
        for (int a = 0; a < MemDepth; a++) begin
          int z;
          z = ((outer != 0) ? -300 : 300) + rand_range(-20, 20);
          pages[n][m].entry[a] = make_stub(rand_range(100, 200), z, rand_range(0, 4095));
        end
        while (lower > 0) begin
          int a;
          a = rand_range(0, pages[n][m].count - 1);
          if (pages[n][m].entry[a].primary) begin
            pages[n][m].entry[a] =
                make_stub(-rand_range(1, 100), rand_range(-20, 20), rand_range(0, 4095));
            pages[n][m].entry[a].primary = 1'b0;
            lower--;
          end
        end
      end
    end
  endtask

  // Only primary inner copies pair, and only with upper-band outer copies, so every pair is
  // issued by the replay of the stored masks. With no upper-band inner copy the first replay
  // follows the probe of the last primary copy, whose mask it replays, directly. Lower-band
  // inner copies among several upper-band ones take no visit.
  int replay_class[NumEvents][NumEngines];
  int replay_first[NumEvents][NumEngines];

  task automatic build_replay(int n);
    bit taken[NumMemories] = '{default: 1'b0};
    int claimed = 0;
    for (int s = 0; s < NumSeedTypesMax; s++) begin
      consts[n][s].pair_dphi = 500;
      consts[n][s].pair_dz   = 500;
      consts[n][s].rinv_max  = CutMax;
      consts[n][s].z0_max    = CutMax;
    end
    for (int e = 0; e < NumEngines; e++) begin
      replay_class[n][e] = -1;
    end
    /*verilator unroll_disable*/
    for (int turn = 0; turn < NumEngines; turn++) begin
      int e;
      int uppers;
      int lowers;
      int primaries;
      int outers;
      int last_primary;
      e = (turn + n) % NumEngines;
      if (!claim(taken, e)) begin
        continue;
      end
      replay_class[n][e] = (claimed + n) % 3;
      claimed++;
      case (replay_class[n][e])
        0: uppers = 0;
        1: uppers = 1;
        default: uppers = rand_range(2, BandLimit);
      endcase
      lowers = (replay_class[n][e] == 2) ? rand_range(1, BandLimit) : 0;
      primaries = rand_range(1, MemDepth - uppers - lowers);
      outers = rand_range(BandLimit, MemDepth);
      pages[n][inner_memory(e)].count = primaries + uppers + lowers;
      pages[n][outer_memory(e)].count = outers;
      /*verilator unroll_disable*/
      for (int a = 0; a < MemDepth; a++) begin
        pages[n][inner_memory(e)].entry[a] = make_stub(-20000, 0, rand_range(0, 4095));
        pages[n][outer_memory(e)].entry[a] = make_stub(-30000, 0, rand_range(0, 4095));
      end
      for (int k = uppers + lowers; k > 0;) begin
        int a;
        a = rand_range(0, primaries + uppers + lowers - 1);
        if (pages[n][inner_memory(e)].entry[a].primary) begin
          pages[n][inner_memory(e)].entry[a].phi = PhiStoredW'((k > lowers) ? 31000 : -20000);
          pages[n][inner_memory(e)].entry[a].primary = 1'b0;
          k--;
        end
      end
      for (int k = rand_range(1, BandLimit); k > 0;) begin
        int a;
        a = rand_range(0, outers - 1);
        if (pages[n][outer_memory(e)].entry[a].primary) begin
          pages[n][outer_memory(e)].entry[a] =
              make_stub(20000 + rand_range(-200, 200), rand_range(-200, 200), rand_range(0, 4095));
          pages[n][outer_memory(e)].entry[a].primary = 1'b0;
          k--;
        end
      end

      // the last primary copy pairs, and at times a few below it
      last_primary = 0;
      for (int a = 0; a < primaries + uppers + lowers; a++) begin
        if (pages[n][inner_memory(e)].entry[a].primary) begin
          last_primary = a;
          if ($urandom_range(3, 0) == 0) begin
            pages[n][inner_memory(e)].entry[a].phi = PhiStoredW'(20000);
          end
        end
      end
      pages[n][inner_memory(e)].entry[last_primary].phi = PhiStoredW'(20000);
      replay_first[n][e] = primaries + uppers + 1;
    end
  endtask

  // Every pair is compatible, with 28 primary and 4 upper-band outer copies, so 32 visits with
  // 28 pairs each fill the queue before the replays.
  task automatic build_full(int n);
    bit taken[NumMemories] = '{default: 1'b0};
    for (int s = 0; s < NumSeedTypesMax; s++) begin
      consts[n][s].pair_dphi = WindowMax;
      consts[n][s].pair_dz   = WindowMax;
      consts[n][s].rinv_max  = CutMax;
      consts[n][s].z0_max    = CutMax;
    end
    /*verilator unroll_disable*/
    for (int turn = 0; turn < NumEngines; turn++) begin
      int e;
      e = (turn + n) % NumEngines;
      if (!claim(taken, e)) begin
        continue;
      end
      pages[n][inner_memory(e)].count = MemDepth;
      pages[n][outer_memory(e)].count = MemDepth;
      /*verilator unroll_disable*/
      for (int a = 0; a < MemDepth; a++) begin
        pages[n][inner_memory(e)].entry[a] =
            make_stub(1000 + rand_range(-100, 100), rand_range(-100, 100), rand_range(0, 4095));
        pages[n][outer_memory(e)].entry[a] =
            make_stub(1000 + rand_range(-100, 100), rand_range(-100, 100), rand_range(0, 4095));
      end
      for (int k = BandLimit; k > 0;) begin
        int a;
        a = rand_range(0, MemDepth - 1);
        if (pages[n][outer_memory(e)].entry[a].primary) begin
          pages[n][outer_memory(e)].entry[a].phi = PhiStoredW'(RegionPhi + rand_range(0, 100));
          pages[n][outer_memory(e)].entry[a].primary = 1'b0;
          k--;
        end
      end
    end
  endtask

  // kinds that need a reciprocal table of their own, the others keep the one in their bank
  function automatic bit own_recip(kind_e value);
    return value inside {KIND_EXTREME, KIND_CUT, KIND_GAP, KIND_TRACK};
  endfunction

  // a filler keeps every table of its bank, so its bank needs no write
  task automatic build_event(int n, const_bank_t held, bit filler);
    fill_garbage(n);
    for (int s = 0; s < NumSeedTypesMax; s++) begin
      consts[n][s] = random_consts();
    end
    if (filler) begin
      for (int s = 0; s < NumSeedTypesMax; s++) begin
        consts[n][s] = consts_of(held, s);
      end
      random_pages(n);
      return;
    end
    case (kind[n])
      KIND_RANDOM:  build_random(n);
      KIND_LATE:    build_late(n);
      KIND_FAN:     build_fan(n);
      KIND_EXTREME: build_extreme(n);
      KIND_CUT:     build_cut(n);
      KIND_GAP:     build_gap(n);
      KIND_DENSE:   build_dense(n);
      KIND_TRACK:   build_track(n);
      KIND_UPPER:   build_upper(n);
      KIND_BAND:    build_band(n, 1'b0);
      KIND_REPLAY:  build_replay(n);
      KIND_FULL:    build_full(n);
      KIND_LOWER:   build_lower(n);
      KIND_FLOOD:   build_band(n, 1'b1);
      KIND_EMPTY:   ;
      default:      build_random(n);
    endcase
    if (!own_recip(kind[n])) begin
      for (int s = 0; s < NumSeedTypesMax; s++) begin
        for (int i = 0; i < GapEntries; i++) begin
          consts[n][s].gap_recip[i] = int'(held.gap_recip[s][i]);
        end
      end
    end
    for (int m = 0; m < NumMemories; m++) begin
      pages[n][m] = legal_page(pages[n][m]);
    end
  endtask

  // seed k of an engine against the same seed with copies left out
  function automatic bit same_seed(engine_result_t full, engine_result_t kept, int k,
                                   int inner_moved[MemDepth], int outer_moved[MemDepth]);
    return full.issue[k] == kept.issue[k] && full.seed[k].par == kept.seed[k].par
        && inner_moved[full.seed[k].inner_addr] == int'(kept.seed[k].inner_addr)
        && outer_moved[full.seed[k].outer_addr] == int'(kept.seed[k].outer_addr);
  endfunction

  // The pairs of two primary copies come first, so the engine on the primary copies alone gives
  // the same first seeds at the same issue times, up to the moved addresses. The lower band
  // forms no pair, so the engine without it gives every seed and count.
  task automatic check_band(int n, int e, page_t inner, page_t outer, type_consts_t cfg);
    engine_result_t kept;
    int             inner_moved[MemDepth];
    int             outer_moved[MemDepth];
    int             last_own;
    bit             ahead;
    kept = run_engine(kept_copies(inner, 1'b0, inner_moved), kept_copies(outer, 1'b0, outer_moved),
                      cfg);
    for (int k = 0; k < kept.seeds; k++) begin
      if (k >= expected[n][e].seeds) begin
        fail($sformatf("event %0d engine %0d: own seed %0d missing", n, e, k));
      end
      if (!same_seed(expected[n][e], kept, k, inner_moved, outer_moved)) begin
        fail($sformatf("event %0d engine %0d: own seed %0d moved by the band copies", n, e, k));
      end
    end
    band_checked++;

    // a band pair on an inner copy below the last own seed, which an address order would
    // have issued ahead of it
    last_own = -1;
    for (int k = 0; k < kept.seeds; k++) begin
      for (int a = 0; a < inner.count; a++) begin
        if (inner_moved[a] == int'(kept.seed[k].inner_addr)) begin
          last_own = (a > last_own) ? a : last_own;
        end
      end
    end
    ahead = 1'b0;
    for (int i = 0; i < last_own; i++) begin
      for (int j = 0; j < outer.count; j++) begin
        ahead |= inner.entry[i].primary && upper_copy(outer.entry[j]) &&
            compatible(inner.entry[i], outer.entry[j], cfg);
      end
    end
    band_ahead += ahead ? 1 : 0;

    kept = run_engine(kept_copies(inner, 1'b1, inner_moved), kept_copies(outer, 1'b1, outer_moved),
                      cfg);
    if (kept.seeds != expected[n][e].seeds || kept.pairs != expected[n][e].pairs
        || kept.pair_trunc != expected[n][e].pair_trunc
        || kept.sbuf_trunc != expected[n][e].sbuf_trunc) begin
      fail($sformatf("event %0d engine %0d: the lower band changes the counts", n, e));
    end
    for (int k = 0; k < kept.seeds; k++) begin
      if (!same_seed(expected[n][e], kept, k, inner_moved, outer_moved)) begin
        fail($sformatf("event %0d engine %0d: seed %0d moved by the lower band", n, e, k));
      end
    end
  endtask

  // no pair at all, where every compatible pair holds a lower-band copy
  task automatic check_lower(int n, int e, page_t inner, page_t outer, type_consts_t cfg);
    int lower_pairs;
    lower_pairs = 0;
    for (int i = 0; i < inner.count; i++) begin
      for (int j = 0; j < outer.count; j++) begin
        lower_pairs += compatible(inner.entry[i], outer.entry[j], cfg) ? 1 : 0;
      end
    end
    if (lower_pairs == 0 || expected[n][e].pairs != 0 || expected[n][e].seeds != 0) begin
      fail($sformatf(
           "event %0d engine %0d: %0d pairs on %0d compatible lower-band pairs",
           n,
           e,
           expected[n][e].pairs,
           lower_pairs
           ));
    end
    lower_checked++;
  endtask

  task automatic expect_event(int n);
    /*verilator unroll_disable*/
    for (int e = 0; e < NumEngines; e++) begin
      int           s;
      type_consts_t cfg;
      page_t        inner;
      page_t        outer;
      s = int'(e % NumTypes);
      cfg = consts[n][s];
      inner = pages[n][inner_memory(e)];
      outer = pages[n][outer_memory(e)];
      expected[n][e] = run_engine(inner, outer, cfg);
      begin
        engine_result_t by_model;
        string          difference;
        by_model = model_engine(model, model_out, to_bank(consts[n], DefaultConsts), e / NumTypes,
                                s, inner, outer);
        difference = model_difference(by_model, expected[n][e]);
        if (difference != "") begin
          fail($sformatf("event %0d engine %0d: %s", n, e, difference));
        end
        model_checked++;
      end
      if (kind[n] == KIND_BAND || kind[n] == KIND_FLOOD) begin
        check_band(n, e, inner, outer, cfg);
        flood_checked += (kind[n] == KIND_FLOOD) ? 1 : 0;
      end
      if (kind[n] == KIND_LOWER && lower_engine[n][e]) begin
        check_lower(n, e, inner, outer, cfg);
      end
      queue_full_seen += (expected[n][e].full_visits > 0) ? 1 : 0;
      if (!valid_of[n]) begin
        continue;
      end

      // the first replay in the cycle after the last probe
      if (kind[n] == KIND_REPLAY && replay_class[n][e] >= 0) begin
        if (expected[n][e].seeds == 0 || expected[n][e].issue[0] != replay_first[n][e]
            || outer.entry[expected[n][e].seed[0].outer_addr].primary) begin
          fail($sformatf(
               "event %0d engine %0d: the first replayed pair is not issued at %0d",
               n,
               e,
               replay_first[n][e]
               ));
        end
        replay_seen[replay_class[n][e]]++;
      end

      if (kind[n] == KIND_LATE && expected[n][e].pair_trunc > 0) begin
        late_cut[s]++;
      end

      // the primary pair above an upper-band inner stub, seeded first
      if (kind[n] == KIND_UPPER && above_upper[n][e] >= 0) begin
        if (expected[n][e].seeds == 0
            || int'(expected[n][e].seed[0].inner_addr) != above_upper[n][e]) begin
          fail($sformatf("event %0d engine %0d: the primary pair is not the first seed", n, e));
        end
        upper_passed++;
      end

      // a seed on the stubs of a track
      if (kind[n] == KIND_TRACK) begin
        for (int t = 0; t < TracksMax; t++) begin
          for (int k = 0; k < expected[n][e].seeds; k++) begin
            if (int'(expected[n][e].seed[k].inner_addr) == track_inner[n][e/NumTypes][t][s]
                && int'(expected[n][e].seed[k].outer_addr) == track_outer[n][e/NumTypes][t][s]) begin
              track_seeds[s]++;
            end
          end
        end
      end

      // corners reached
      pairs_total += expected[n][e].pairs;
      saturated_kinds |= expected[n][e].saturated;
      pair_trunc_total += expected[n][e].pair_trunc;
      sbuf_trunc_total += expected[n][e].sbuf_trunc;
      for (int k = 0; k < expected[n][e].seeds; k++) begin
        helix_t par;
        par = expected[n][e].seed[k].par;
        if (magnitude(
                longint'($signed(par.rinv))
            ) >= ParMax || magnitude(
                longint'($signed(par.tanl))
            ) >= ParMax || magnitude(
                longint'($signed(par.phi0))
            ) >= ParMax || magnitude(
                longint'($signed(par.z0))
            ) >= ParMax) begin
          saturated_seen++;
        end
      end
      if (kind[n] == KIND_CUT) begin
        helix_t par;
        longint rinv;
        longint z0;
        par  = tracklet(inner.entry[0], outer.entry[0], cfg);
        rinv = magnitude(longint'($signed(par.rinv)));
        z0   = magnitude(longint'($signed(par.z0)));
        if (rinv == cfg.rinv_max || z0 == cfg.z0_max) begin
          cut_on_seen++;
        end
        if (rinv == cfg.rinv_max + 1 || z0 == cfg.z0_max + 1) begin
          cut_above_seen++;
        end
      end
      for (int k = 0; k < expected[n][e].seeds; k++) begin
        longint offset;
        offset = r_of(outer.entry[expected[n][e].seed[k].outer_addr]) -
            r_of(inner.entry[expected[n][e].seed[k].inner_addr]) - cfg.gap_base;
        gap_clamp_low += (offset < 0) ? 1 : 0;
        gap_clamp_high += (offset > GapEntries - 1) ? 1 : 0;
      end
    end
  endtask

  // a read of every pass and then random ones, shuffled, of which the window takes 144
  task automatic plan_reads(int n);
    read_t list[$];
    int    slots;
    slots = int'(ReadCycles) * GrantsPerCycle;
    for (int unsigned e = 0; e < NumEngines; e++) begin
      for (int unsigned base = 0; base < SeedsPerEngine; base += SeedsPerPass) begin
        read_t item;
        item.engine = e;
        item.index  = base;
        list.push_back(item);
      end
    end
    while (list.size() < slots) begin
      read_t item;
      item.engine = $urandom_range(NumEngines - 1, 0);
      item.index  = $urandom_range(SeedsPerEngine - 1, 0);
      list.push_back(item);
    end
    list.shuffle();
    foreach (list[k]) begin
      list[k].request.valid  = 1'b1;
      list[k].request.page   = number_of[n][0];
      list[k].request.region = RegionW'(list[k].engine / NumTypes);
      list[k].request.tidx   = TypeW'(list[k].engine % NumTypes);
      list[k].request.index  = SeedIdxW'(list[k].index);
      reads[n].push_back(list[k]);
    end
  endtask

  // cycle-driven stimulus and checks, reads in flight kept by cycle modulo 4
  localparam int unsigned Flight = 4;

  read_t in_flight      [Flight][GrantsPerCycle];
  bit    in_flight_valid[Flight][GrantsPerCycle];

  task automatic check_outputs(int c);
    // report
    if (rpt_valid) begin
      int found;
      found = -1;
      for (int n = 0; n < NumEvents; n++) begin
        if (valid_of[n] && !reported[n] && c > int'(start_at[n])
            && c < int'(start_at[n] + ReportBy)) begin
          found = n;
        end
      end
      if (found < 0) begin
        fail($sformatf("unexpected report in cycle %0d", c));
      end
      reported[found] = 1'b1;
      if (rpt_event !== number_of[found]) begin
        fail($sformatf("report event %0d, expected %0d", rpt_event, number_of[found]));
      end
      for (int e = 0; e < NumEngines; e++) begin
        int r;
        int s;
        r = e / NumTypes;
        s = e % NumTypes;
        if (int'(rpt_pair_trunc[r][s]) != expected[found][e].pair_trunc) begin
          fail($sformatf(
               "event %0d engine %0d pair truncation %0d, expected %0d",
               found,
               e,
               rpt_pair_trunc[r][s],
               expected[found][e].pair_trunc
               ));
        end
        if (int'(rpt_sbuf_trunc[r][s]) != expected[found][e].sbuf_trunc) begin
          fail($sformatf(
               "event %0d engine %0d seed-buffer truncation %0d, expected %0d",
               found,
               e,
               rpt_sbuf_trunc[r][s],
               expected[found][e].sbuf_trunc
               ));
        end
      end
    end
    for (int n = 0; n < NumEvents; n++) begin
      if (valid_of[n] && c == int'(start_at[n] + ReportBy) && !reported[n]) begin
        fail($sformatf("event %0d not reported by cycle %0d", n, c));
      end
    end

    // seed counts while the engines write, one more in the cycle of every seed's issue time
    for (int n = 0; n < NumEvents; n++) begin
      if (!valid_of[n] || c <= int'(start_at[n]) || c >= int'(start_at[n] + ReportBy)) begin
        continue;
      end
      for (int e = 0; e < NumEngines; e++) begin
        int want;
        want = 0;
        for (int k = 0; k < expected[n][e].seeds; k++) begin
          want += (c >= int'(start_at[n] + SeedLatency) + expected[n][e].issue[k]) ? 1 : 0;
        end
        if (int'(count[number_of[n][0]][e/NumTypes][e%NumTypes]) != want) begin
          fail($sformatf(
               "event %0d engine %0d count %0d in cycle %0d of the window, expected %0d",
               n,
               e,
               count[number_of[n][0]][e/NumTypes][e%NumTypes],
               c - int'(start_at[n]),
               want
               ));
        end
        timing_checked++;
      end
    end

    // counts of the page in use
    begin
      int n;
      n = -1;
      for (int k = 0; k < NumEvents; k++) begin
        if (valid_of[k] && c >= int'(start_at[k] + ReadFirst) && c <= int'(start_at[k] + CountLast)
            && (k + 2 >= NumEvents || c <= int'(start_at[k+2]))) begin
          n = k;
        end
      end
      if (n >= 0) begin
        for (int e = 0; e < NumEngines; e++) begin
          if (int'(count[number_of[n][0]][e/NumTypes][e%NumTypes]) != expected[n][e].seeds) begin
            fail($sformatf(
                 "event %0d engine %0d count %0d, expected %0d in cycle %0d",
                 n,
                 e,
                 count[number_of[n][0]][e/NumTypes][e%NumTypes],
                 expected[n][e].seeds,
                 c
                 ));
          end
          counts_checked++;
        end
      end
    end

    // read data
    if (c >= int'(ReadLatency)) begin
      for (int g = 0; g < GrantsPerCycle; g++) begin
        read_t item;
        if (!in_flight_valid[(c-ReadLatency)%Flight][g]) begin
          continue;
        end
        item = in_flight[(c-ReadLatency)%Flight][g];
        for (int k = 0; k < SeedsPerPass; k++) begin
          int number;
          number = int'(item.index) + k;
          if (number < expected[item.slot][item.engine].seeds) begin
            if (rd_data[g][k] !== expected[item.slot][item.engine].seed[number]) begin
              fail($sformatf(
                   {
                     "event %0d engine %0d seed %0d port %0d: read %h, expected %h"
                   },
                   item.slot,
                   item.engine,
                   number,
                   g,
                   rd_data[g][k],
                   expected[item.slot][item.engine].seed[number]
                   ));
            end
            words_checked++;
            if (item.index % SeedsPerPass == 0) begin
              seeds_checked++;
            end
          end
        end
      end
    end
  endtask

  // valid event whose read window holds cycle c, or -1
  function automatic int reading_at(int c);
    for (int n = 0; n < NumEvents; n++) begin
      if (valid_of[n] && c >= int'(start_at[n] + ReadFirst)
          && c < int'(start_at[n] + ReadFirst + ReadCycles)) begin
        return n;
      end
    end
    return -1;
  endfunction

  task automatic drive_inputs(int c);
    win_t next_win;
    int   n;

    // window start and the constants of the event
    next_win = noise();
    next_win.start = 1'b0;
    n = event_at(c, 0);
    if (n >= 0) begin
      next_win.start = 1'b1;
      next_win.desc.valid = valid_of[n];
      next_win.desc.number = number_of[n];
      next_win.desc.bank = bank_of[n];
    end
    win <= next_win;
    for (int k = 0; k < NumEvents; k++) begin
      if (c == int'(load_at[k])) begin
        cfg[bank_of[k]] <= load_bank(consts[k], NumTypes);
      end
    end

    // memory streams
    stream_event <= -1;
    for (int row = 0; row < MemRows; row++) begin
      if (event_at(c, int'(StreamFirst) + row) >= 0) begin
        stream_event <= event_at(c, int'(StreamFirst) + row);
        stream_row   <= row;
      end
    end

    // read requests
    n = reading_at(c);
    for (int g = 0; g < GrantsPerCycle; g++) begin
      seed_rd_t request;
      request = noise();
      request.valid = 1'b0;
      in_flight_valid[c%Flight][g] = 1'b0;
      if (n >= 0 && reads[n].size() > 0) begin
        read_t item;
        item = reads[n].pop_front();
        item.slot = n;
        request = item.request;
        in_flight[c%Flight][g] = item;
        in_flight_valid[c%Flight][g] = 1'b1;
      end
      rd[g] <= request;
    end
  endtask

  // the run seed of the make target draws a stimulus of its own
  int unsigned run_seed = 0;

  initial begin
    int unsigned at;
    bit          last_bank;
    const_bank_t preload  [2];
    const_bank_t held     [2];
    int unsigned free_at  [2];
    int unsigned planned;
    bit          waiting;
    bit          wait_bank;
    int unsigned wait_load;
    kind_e       wait_kind;
    int unsigned fillers;
    int unsigned back_to_back;

    void'($value$plusargs("SEED=%d", run_seed));
    void'($urandom(Seed + 1000 * run_seed));
    seeds_checked = 0;
    words_checked = 0;
    counts_checked = 0;
    pairs_total = 0;
    pair_trunc_total = 0;
    sbuf_trunc_total = 0;
    saturated_seen = 0;
    saturated_kinds = '0;
    cut_on_seen = 0;
    cut_above_seen = 0;
    gap_clamp_low = 0;
    gap_clamp_high = 0;
    model_checked = 0;
    upper_passed = 0;
    timing_checked = 0;
    band_checked = 0;
    band_ahead = 0;
    lower_checked = 0;
    flood_checked = 0;
    replay_seen = '{default: 0};
    queue_full_seen = 0;
    model = new();
    model_out = new();
    for (int s = 0; s < NumTypes; s++) begin
      track_seeds[s] = 0;
      late_cut[s] = 0;
    end

    // both banks loaded once before the first event, bank 0 with random reciprocals and bank 1
    // with the defaults that the track events use
    begin
      type_consts_t random_set[NumSeedTypesMax];
      for (int s = 0; s < NumSeedTypesMax; s++) begin
        random_set[s] = consts_of(DefaultConsts, s);
        random_set[s].gap_recip = random_consts().gap_recip;
      end
      preload[0] = load_bank(random_set, NumTypes);
      preload[1] = DefaultConsts;
    end

    // Event plan: directed kinds first, then a random mix, at the slot rate unless a gap is drawn.
    // A bank is written only after the previous start and once its last user is past its
    // seeding deadline. An event whose writes cannot finish by its start waits, and fillers that
    // keep every table of the other bank take the slots until its writes are out.
    at = FirstStart;
    last_bank = 1'b1;
    held = preload;
    free_at[0] = 32'(count_writes(DefaultConsts, preload[0])) + LoadSettle;
    free_at[1] = free_at[0];
    planned = 0;
    waiting = 1'b0;
    wait_bank = 1'b0;
    wait_load = 0;
    wait_kind = KIND_RANDOM;
    fillers = 0;
    back_to_back = 0;
    for (int n = 0; n < NumEvents; n++) begin
      int unsigned gap;
      int unsigned load;
      int unsigned ready;
      bit          bank;
      const_bank_t next;

      gap = ($urandom_range(4, 0) == 0) ? $urandom_range(40, 15) : 0;
      if (n > 0) begin
        at += SlotCycles + gap;
        back_to_back += (gap == 0) ? 1 : 0;
      end
      number_of[n] = EvtW'(250 + n);
      reported[n]  = 1'b0;

      if (waiting) begin
        kind[n] = wait_kind;
        bank = wait_bank;
        load = wait_load;
      end else begin
        kind[n] = (planned < NUM_KINDS) ? kind_e'(planned)
                                        : kind_e'($urandom_range(NUM_KINDS - 1, 0));
        planned++;
        bank = (n > 0 && gap >= ReportBy - SlotCycles) ? 1'($urandom()) : !last_bank;
        load = (n > 0) ? start_at[n-1] : 0;
        load = (load > free_at[bank]) ? load : free_at[bank];
      end
      build_event(n, held[bank], 1'b0);
      next = load_bank(consts[n], NumTypes);
      ready = load + 32'(count_writes(held[bank], next)) + LoadSettle;
      if (n == 0 && at < ready) begin
        at = ready;
      end

      if (ready <= at) begin
        waiting = 1'b0;
        load_at[n] = load;
        held[bank] = next;
      end else begin
        if (!waiting) begin
          waiting = 1'b1;
          wait_bank = bank;
          wait_load = load;
          wait_kind = kind[n];
        end
        bank = !wait_bank;
        kind[n] = KIND_RANDOM;
        build_event(n, held[bank], 1'b1);
        if (count_writes(held[bank], load_bank(consts[n], NumTypes)) != 0) begin
          fail($sformatf("filler event %0d writes its bank", n));
        end
        load_at[n] = '1;
        fillers++;
      end

      start_at[n] = at;
      bank_of[n] = bank;
      last_bank = bank;
      free_at[bank] = at + BankBusy;
      valid_of[n] = kind[n] != KIND_INVALID;
      expect_event(n);
      if (valid_of[n]) begin
        plan_reads(n);
      end
    end
    $display("%0d of %0d starts at the slot rate, %0d fillers", back_to_back, NumEvents - 1,
             fillers);

    reset_dut();
    cfg = preload;

    for (int c = 0; c < int'(MaxCycles); c++) begin
      @(posedge clk);
      check_outputs(c - 1);
      drive_inputs(c);
      if (c > int'(start_at[NumEvents-1] + ReadFirst + ReadCycles + ReadLatency + 2)) begin
        break;
      end
    end

    for (int n = 0; n < NumEvents; n++) begin
      if (valid_of[n] && !reported[n]) begin
        fail($sformatf("event %0d never reported", n));
      end
    end
    $display("seeds %0d, words %0d, counts %0d, pairs %0d", seeds_checked, words_checked,
             counts_checked, pairs_total);
    $display("pair truncation %0d, seed-buffer truncation %0d, saturated seeds %0d",
             pair_trunc_total, sbuf_trunc_total, saturated_seen);
    $display("saturation on issued pairs %b (z0, phi0, tanl, rinv at max and min)",
             saturated_kinds);
    $display("cut limits %0d on, %0d above, gap clamps %0d low, %0d high", cut_on_seen,
             cut_above_seen, gap_clamp_low, gap_clamp_high);
    $display("engine results equal to the model %0d", model_checked);
    $display("primary pairs seeded ahead of an upper-band inner stub below them %0d", upper_passed);
    $display("seed counts checked in the write cycles %0d", timing_checked);
    $display("band engines %0d, with a band pair below an own seed %0d, %0d of them flooded",
             band_checked, band_ahead, flood_checked);
    $display("engines with lower-band pairs only %0d", lower_checked);
    $display("replays after 0, 1 and several upper-band inner copies %0d, %0d, %0d",
             replay_seen[0], replay_seen[1], replay_seen[2]);
    $display("engines whose queue is full at a visit %0d", queue_full_seen);
    for (int s = 0; s < NumTypes; s++) begin
      $display("type %0d: %0d seeds on track stubs, %0d engines with late pairs cut", s,
               track_seeds[s], late_cut[s]);
      if (track_seeds[s] == 0 || late_cut[s] == 0) begin
        fail($sformatf("no track seeded or no late pair cut by type %0d", s));
      end
    end
    if (cut_on_seen == 0 || cut_above_seen == 0 || gap_clamp_low == 0 || gap_clamp_high == 0
        || saturated_seen == 0 || saturated_kinds != '1 || pair_trunc_total == 0
        || sbuf_trunc_total == 0 || upper_passed == 0 || band_ahead == 0 || lower_checked == 0
        || flood_checked == 0
        || replay_seen[0] == 0 || replay_seen[1] == 0 || replay_seen[2] == 0
        || queue_full_seen == 0) begin
      fail("a directed corner was not reached");
    end
    $display("PASS seed %0dx%0d, %0d events", NumRegions, NumTypes, NumEvents);
    $finish;
  end

  // watchdog
  initial begin
    repeat (MaxCycles + 100) @(posedge clk);
    $display("FAIL watchdog");
    $fatal(1, "FAIL watchdog");
  end

endmodule
