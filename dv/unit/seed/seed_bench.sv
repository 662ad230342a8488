module seed_bench
  import gct_pkg::*;
  import gct_const_pkg::*;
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
  localparam int unsigned MaxCycles = NumEvents * (SlotCycles + 40) + 400;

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
        pages[n][m].entry[a] = make_stub(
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
    end
  endtask

  // compatible pairs only on late inner stubs, so the deadline cuts them
  task automatic build_late(int n);
    for (int s = 0; s < NumSeedTypesMax; s++) begin
      consts[n][s].pair_dphi = 100;
      consts[n][s].pair_dz   = 100;
      consts[n][s].rinv_max  = CutMax;
      consts[n][s].z0_max    = CutMax;
    end
    /*verilator unroll_disable*/
    for (int e = 0; e < NumEngines; e++) begin
      int first_late;
      int matched;
      first_late = rand_range(8, 30);
      matched = rand_range(2, 12);
      pages[n][inner_memory(e)].count = MemDepth;
      pages[n][outer_memory(e)].count = MemDepth;
      /*verilator unroll_disable*/
      for (int a = 0; a < MemDepth; a++) begin
        pages[n][inner_memory(e)].entry[a] =
            make_stub((a >= first_late) ? 8000 : 0, 0, rand_range(0, 4095));
        pages[n][outer_memory(
            e
        )].entry[a] = make_stub(
            (a < matched) ? 8000 + rand_range(
                -100, 100
            ) : 30000,
            rand_range(
                -100, 100
            ),
            rand_range(
                0, 4095)
        );
      end
    end
  endtask

  // one inner stub compatible with all 32 outer stubs
  task automatic build_fan(int n);
    for (int s = 0; s < NumSeedTypesMax; s++) begin
      consts[n][s].pair_dphi = 500;
      consts[n][s].pair_dz   = 500;
      consts[n][s].rinv_max  = rand_range(1000, CutMax);
      consts[n][s].z0_max    = rand_range(1000, CutMax);
    end
    /*verilator unroll_disable*/
    for (int e = 0; e < NumEngines; e++) begin
      int lone;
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
        pages[n][m].entry[a] = make_stub(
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
    for (int e = 0; e < NumEngines; e++) begin
      int     s;
      int     variant;
      int     sign;
      longint target;
      longint inner_z;
      longint tanl;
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
    for (int e = 0; e < NumEngines; e++) begin
      int s;
      int inner_r;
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

  task automatic build_event(int n);
    fill_garbage(n);
    for (int s = 0; s < NumSeedTypesMax; s++) begin
      consts[n][s] = random_consts();
    end
    case (kind[n])
      KIND_RANDOM:  build_random(n);
      KIND_LATE:    build_late(n);
      KIND_FAN:     build_fan(n);
      KIND_EXTREME: build_extreme(n);
      KIND_CUT:     build_cut(n);
      KIND_GAP:     build_gap(n);
      KIND_DENSE:   build_dense(n);
      KIND_EMPTY:   ;
      default:      build_random(n);
    endcase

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
      if (!valid_of[n]) begin
        continue;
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

  // reads that cover every seed, then random ones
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
    n = event_at(c, -1);
    if (n >= 0) begin
      cfg[bank_of[n]] <= to_bank(consts[n], DefaultConsts);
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

  initial begin
    int unsigned at;
    bit          last_bank;

    void'($urandom(Seed));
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

    // event plan: directed kinds first, then a random mix
    at = FirstStart;
    last_bank = 1'b1;
    for (int n = 0; n < NumEvents; n++) begin
      int unsigned gap;
      if (n < NUM_KINDS) begin
        kind[n] = kind_e'(n);
      end else begin
        kind[n] = kind_e'($urandom_range(NUM_KINDS - 1, 0));
      end
      gap = ($urandom_range(4, 0) == 0) ? $urandom_range(40, 15) : 0;
      if (n > 0) begin
        at += SlotCycles + gap;
      end
      start_at[n]  = at;
      valid_of[n]  = kind[n] != KIND_INVALID;
      number_of[n] = EvtW'(250 + n);
      // a bank is reused only once the previous event is past its seeding deadline
      bank_of[n]   = (n > 0 && gap >= ReportBy - SlotCycles) ? 1'($urandom()) : !last_bank;
      last_bank    = bank_of[n];
      reported[n]  = 1'b0;
      build_event(n);
      if (valid_of[n]) begin
        plan_reads(n);
      end
    end

    reset_dut();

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
    if (cut_on_seen == 0 || cut_above_seen == 0 || gap_clamp_low == 0 || gap_clamp_high == 0
        || saturated_seen == 0 || saturated_kinds != '1 || pair_trunc_total == 0
        || sbuf_trunc_total == 0) begin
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
