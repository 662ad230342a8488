module seed_pulse_trip_bench
  import gct_pkg::*;
  import gct_const_pkg::*;
  import seed_triplet_ref_pkg::*;
#(
    parameter int unsigned NumRegions = 1,
    parameter int unsigned NumTypes   = NumSeedTypesDisplaced,
    parameter int unsigned Seed       = 1
) ();

  localparam int unsigned NumMemories = NumRegions * MemsPerRegion;
  localparam int unsigned NumEngines = NumRegions * NumTypes;
  localparam int unsigned NumEvents = NumEngines + 1;
  localparam int unsigned FirstStart = 200;
  localparam int unsigned StreamFirst = 2;
  localparam int unsigned ReadAt = 90;
  localparam int unsigned WatchLast = 2 * SlotCycles;
  localparam int unsigned LastCycle = FirstStart + (NumEvents + 2) * SlotCycles;

  // design latencies: the single pair of an event, issued at deadline time t, is counted in
  // cycle W + PairLatency + t by a pair engine and W + TripLatency + t by a triplet engine, a
  // late triplet in cycle W + LateCount, and the report pulses in cycle W + ReportCycle
  localparam int unsigned PairLatency = 23;
  localparam int unsigned TripLatency = 37;
  localparam int unsigned LateCount = 85;
  localparam int unsigned ReportCycle = 89;
  localparam int unsigned MatchStart = WinMatch - WinSeed;

  // pair window of the pair types, so that a triplet pair two layers apart is never a pair seed
  localparam int PairTypeWindow = 16;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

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
    stub.phi = PhiStoredW'(phi);
    stub.z = ZW'(z);
    stub.r = RadiusW'(r);
    stub.primary = 1'b1;
    return stub;
  endfunction

  // unit under test
  win_t                     win;
  const_wr_t                const_wr;
  mem_stream_t              stream        [   NumMemories];
  seed_rd_t                 rd            [GrantsPerCycle];
  seed3_t                   rd_data       [GrantsPerCycle] [SeedsPerPass];
  logic        [SeedIdxW:0] count         [     SeedPages] [  NumRegions] [NumTypes];
  logic                     rpt_valid;
  logic        [  EvtW-1:0] rpt_event;
  logic        [TruncW-1:0] rpt_pair_trunc[    NumRegions] [    NumTypes];
  logic        [TruncW-1:0] rpt_sbuf_trunc[    NumRegions] [    NumTypes];

  gct_seed #(
      .NumRegions(NumRegions),
      .NumTypes  (NumTypes),
      .seed_rec_t(seed3_t)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .win_seed_i      (win),
      .const_wr_i      (const_wr),
      .stream_i        (stream),
      .sb_rd_i         (rd),
      .sb_rd_data_o    (rd_data),
      .sb_count_o      (count),
      .rpt_valid_o     (rpt_valid),
      .rpt_event_o     (rpt_event),
      .rpt_pair_trunc_o(rpt_pair_trunc),
      .rpt_sbuf_trunc_o(rpt_sbuf_trunc)
  );

  // constants of each type and bank, as written before the first event
  trip_cfg_t              cfg            [        2] [NumSeedTypesMax];

  // one event per engine, each with a single seed in that engine's memories
  int unsigned            start_at       [NumEvents];
  int unsigned            target         [NumEvents];
  int unsigned            issue_at       [NumEvents];
  bit                     late_of        [NumEvents];
  logic        [EvtW-1:0] number_of      [NumEvents];
  page_t                  pages          [NumEvents] [    NumMemories];
  seed3_t                 expected       [NumEvents];
  int                     responses;
  int                     uppers;
  int                     replays;
  int                     lates;
  int                     plain_triplets;

  function automatic int memory_of(int engine, int role);
    seed_layers_t layers;
    int           layer;
    layers = SeedLayers[engine%NumTypes];
    layer  = int'(layers.third);
    if (role < 2) begin
      layer = (role == 0) ? int'(layers.inner) : int'(layers.outer);
    end
    return int'(seed_memory(32'(engine / NumTypes), LayerW'(layer), layers.half));
  endfunction

  function automatic bit is_triplet(int engine);
    return SeedLayers[engine%NumTypes].triplet;
  endfunction

  // seeds that the other engines of the target's region would find in the pages of event n
  function automatic int others_found(int n);
    int found;
    int first;
    found = 0;
    first = int'(target[n] / NumTypes) * int'(NumTypes);
    for (int e = first; e < first + int'(NumTypes); e++) begin
      page_t     inner;
      page_t     outer;
      trip_cfg_t own;
      if (e == int'(target[n])) begin
        continue;
      end
      own   = cfg[n%2][e%NumTypes];
      inner = pages[n][memory_of(e, 0)];
      outer = pages[n][memory_of(e, 1)];
      if (is_triplet(e)) begin
        found += run_triplet(inner, outer, pages[n][memory_of(e, 2)], own).seeds;
        continue;
      end
      for (int i = 0; i < inner.count; i++) begin
        for (int j = 0; j < outer.count; j++) begin
          if (magnitude(
                  phi_of(outer.entry[j]) - phi_of(inner.entry[i])
              ) <= own.pair_dphi && magnitude(
                  z_of(outer.entry[j]) - z_of(inner.entry[i])
              ) <= own.pair_dz) begin
            found++;
          end
        end
      end
    end
    return found;
  endfunction

  task automatic build_event(int n);
    int          s;
    int          inner_address;
    int          outer_address;
    int          gap;
    longint      phi;
    helix5_t     par;
    ref_result_t result;
    trip_cfg_t   own;
    page_t       inner;
    page_t       outer;
    page_t       third;

    target[n] = n % NumEngines;
    s = int'(target[n] % NumTypes);
    own = cfg[n%2][s];
    number_of[n] = EvtW'(n + 5);
    inner_address = rand_range(n % 2, MemDepth - 1);
    outer_address = rand_range(0, MemDepth - 1);

    // every memory holds noise beyond its count, and only the target's memories are filled
    for (int m = 0; m < NumMemories; m++) begin
      pages[n][m].count = 0;
      for (int a = 0; a < MemDepth; a++) begin
        pages[n][m].entry[a] = {$urandom(), $urandom()};
      end
    end
    inner.count = inner_address + 1;
    outer.count = outer_address + 1;
    third.count = MemDepth;
    for (int a = 0; a < MemDepth; a++) begin
      inner.entry[a] = make_stub(-20000, rand_range(-100, 100), rand_range(0, 4095));
      outer.entry[a] = make_stub(20000, rand_range(-100, 100), rand_range(0, 4095));
      third.entry[a] = make_stub(-12000, rand_range(-100, 100), rand_range(0, 4095));
    end
    gap = is_triplet(target[n]) ? rand_range(150, 300) :
        rand_range(-PairTypeWindow, PairTypeWindow);
    late_of[n] = is_triplet(target[n]) && n % 4 <= 1 && plain_triplets % 2 == 0;
    plain_triplets += (is_triplet(target[n]) && n % 4 <= 1) ? 1 : 0;
    phi = (n % 4 == 0 && !late_of[n]) ? 1000 : 17000;
    inner.entry[inner_address] =
        make_stub(phi, rand_range(-100, 100), DefaultConsts.radius[SeedLayers[s].inner]);
    outer.entry[outer_address] =
        make_stub(phi + gap, rand_range(-100, 100), DefaultConsts.radius[SeedLayers[s].outer]);

    // Every other event makes the inner stub just below the pair an upper-band copy, which is
    // fetched after the pair's inner stub, so the pair issues one cycle earlier. In every other
    // pair of events the outer stub is an upper-band copy, so the pair is issued by the replay
    // that follows the fetch of every inner stub. Every other triplet event without a replay
    // confirms its pair of two primary copies with an upper-band copy, which makes a late
    // triplet. All these pairs lie above the upper edge.
    if (n % 2 == 1) begin
      inner.entry[inner_address-1].phi = PhiStoredW'(30000);
      inner.entry[inner_address-1].primary = 1'b0;
      uppers++;
    end
    if (n % 4 >= 2) begin
      outer.entry[outer_address].primary = 1'b0;
      replays++;
    end

    // the pair issues after the primary inner stubs below it are fetched, or after every inner
    // stub for a replay
    issue_at[n] = 1;
    for (int a = 0; a < inner_address; a++) begin
      issue_at[n] += 32'(inner.entry[a].primary);
    end
    if (n % 4 >= 2) begin
      issue_at[n] = inner_address + 2;
    end

    if (is_triplet(target[n])) begin
      // The confirming stub lies on the pair line, away from the window edges. It is drawn again
      // while the corrected rinv saturates at its negative limit, which fails every cut, or
      // while a pair type of the region would pair it with the outer stub.
      int address;
      par = pair_helix(inner.entry[inner_address], outer.entry[outer_address], own);
      address = rand_range(0, MemDepth - 1);
      pages[n][memory_of(target[n], 0)] = inner;
      pages[n][memory_of(target[n], 1)] = outer;
      for (int attempt = 0; attempt < 50; attempt++) begin
        third.entry[address] = make_stub(
            (phi_window(
                par, own
            ) + rand_range(
                -own.trip_dphi / 2, own.trip_dphi / 2
            )) >>> 2,
            (z_window(
                par, own
            ) + rand_range(
                -own.trip_dz / 2, own.trip_dz / 2
            )) >>> 3,
            DefaultConsts.radius[SeedLayers[s].third] + rand_range(
                -8, 8)
        );
        third.entry[address].primary = !late_of[n];
        result = run_triplet(inner, outer, third, own);
        pages[n][memory_of(target[n], 2)] = third;
        if (result.seeds == 1 && others_found(n) == 0) begin
          break;
        end
      end
      if (result.seeds != 1 || result.seed[0].late != late_of[n]) begin
        fail($sformatf("event %0d does not hold exactly one seed of its kind", n));
      end
      if (result.pair_trunc != 0 || others_found(n) != 0) begin
        fail($sformatf("event %0d does not hold exactly one seed", n));
      end
      expected[n] = result.seed[0].seed;
      lates += late_of[n] ? 1 : 0;
    end else begin
      expected[n] = '0;
      expected[n].par = pair_helix(inner.entry[inner_address], outer.entry[outer_address], own);
      expected[n].inner_addr = AddrW'(inner_address);
      expected[n].outer_addr = AddrW'(outer_address);
    end
    pages[n][memory_of(target[n], 0)] = inner;
    pages[n][memory_of(target[n], 1)] = outer;
    if (others_found(n) != 0) begin
      fail($sformatf("event %0d holds a seed of another engine", n));
    end
  endtask

  // event whose window started offset cycles before cycle c, or -1
  function automatic int event_at(int c, int offset);
    for (int n = 0; n < int'(NumEvents); n++) begin
      if (c - offset == int'(start_at[n])) begin
        return n;
      end
    end
    return -1;
  endfunction

  // every cycle: only the target engine counts a seed, in the expected cycle
  task automatic check_outputs(int c);
    bit report_due;
    report_due = 1'b0;
    for (int n = 0; n < int'(NumEvents); n++) begin
      int page;
      int due;
      if (c == int'(start_at[n] + ReportCycle)) begin
        report_due = 1'b1;
        if (rpt_event !== number_of[n]) begin
          fail($sformatf("event %0d reported as %0d", n, rpt_event));
        end
      end
      if (c < int'(start_at[n]) + 1 || c > int'(start_at[n] + WatchLast)) begin
        continue;
      end
      page = number_of[n][0];
      due = int'(start_at[n]) + int'(issue_at[n]) +
          (is_triplet(target[n]) ? int'(TripLatency) : int'(PairLatency));
      if (late_of[n]) begin
        due = int'(start_at[n] + LateCount);
      end
      if (due >= int'(start_at[n] + MatchStart)) begin
        fail($sformatf("event %0d counts its seed after the match window start", n));
      end
      for (int e = 0; e < int'(NumEngines); e++) begin
        int want;
        want = (e == int'(target[n]) && c >= due) ? 1 : 0;
        if (int'(count[page][e/NumTypes][e%NumTypes]) != want) begin
          fail($sformatf(
               "event %0d cycle %0d engine %0d count %0d, expected %0d",
               n,
               c - int'(start_at[n]),
               e,
               count[page][e/NumTypes][e%NumTypes],
               want
               ));
        end
        if (want == 1 && c == due) begin
          responses++;
        end
      end
    end
    if (rpt_valid !== report_due) begin
      fail($sformatf("report valid %0b in cycle %0d", rpt_valid, c));
    end
    if (rpt_valid) begin
      for (int e = 0; e < int'(NumEngines); e++) begin
        if (rpt_pair_trunc[e/NumTypes][e%NumTypes] != '0
            || rpt_sbuf_trunc[e/NumTypes][e%NumTypes] != '0) begin
          fail($sformatf("truncation reported for engine %0d", e));
        end
      end
    end

    // seed read back two cycles after its request
    for (int n = 0; n < int'(NumEvents); n++) begin
      if (c == int'(start_at[n] + ReadAt + ReadLatency) && rd_data[0][0] !== expected[n]) begin
        fail($sformatf("event %0d seed %p, expected %p", n, rd_data[0][0], expected[n]));
      end
    end
  endtask

  int stream_event;
  int stream_row;

  for (genvar m = 0; m < NumMemories; m++) begin : g_stream
    always @(stream_event or stream_row) begin
      mem_stream_t word;
      word = {8{$urandom()}};
      word.valid = 1'b0;
      if (stream_event >= 0) begin
        word.valid = 1'b1;
        word.row   = RowW'(stream_row);
        word.count = CountW'(pages[stream_event][m].count);
        for (int b = 0; b < MemBanks; b++) begin
          word.entry[b] = pages[stream_event][m].entry[stream_row*MemBanks+b];
        end
      end
      stream[m] = word;
    end
  end

  task automatic drive_inputs(int c);
    win_t     next_win;
    seed_rd_t request;
    int       n;

    next_win = {4{$urandom()}};
    next_win.start = 1'b0;
    n = event_at(c, 0);
    if (n >= 0) begin
      next_win.start = 1'b1;
      next_win.desc.valid = 1'b1;
      next_win.desc.number = number_of[n];
      next_win.desc.bank = 1'(n % 2);
    end
    win <= next_win;

    stream_event <= -1;
    for (int row = 0; row < int'(MemRows); row++) begin
      if (event_at(c, int'(StreamFirst) + row) >= 0) begin
        stream_event <= event_at(c, int'(StreamFirst) + row);
        stream_row   <= row;
      end
    end

    // port 0 reads the target, port 1 an empty neighbour
    n = event_at(c, int'(ReadAt));
    for (int g = 0; g < GrantsPerCycle; g++) begin
      request = {$urandom()};
      request.valid = 1'b0;
      if (n >= 0) begin
        request.valid  = 1'b1;
        request.page   = number_of[n][0];
        request.region = RegionW'(((target[n] + g) % NumEngines) / NumTypes);
        request.tidx   = TypeW'(((target[n] + g) % NumEngines) % NumTypes);
        request.index  = '0;
      end
      rd[g] <= request;
    end
  endtask

  // One table write on the bus. The bus is cleared once after the last write, because a clear
  // at the end of each write was seen to overtake the next write of a following loop pass.
  task automatic table_write(table_e table_id, int bank, int outer, int inner, int data);
    const_wr <= '{
        en: 1'b1,
        bank: 1'(bank),
        table_id: table_id,
        outer: ConstOuterW'(outer),
        inner: ConstInnerW'(inner),
        data: ConstDataW'(data)
    };
    @(posedge clk);
  endtask

  // Both banks are written once, with the pair window of the pair types narrowed, open cuts, and
  // triplet tables and third radii of their own in each bank.
  task automatic load_tables();
    int radius_value[NumLayers];
    for (int b = 0; b < 2; b++) begin
      for (int s = 0; s < int'(NumTypes); s++) begin
        cfg[b][s] = '{default: 0};
        cfg[b][s].pair_dphi = int'(DefaultConsts.pair_dphi[s]);
        cfg[b][s].pair_dz = int'(DefaultConsts.pair_dz[s]);
        cfg[b][s].gap_base = int'(DefaultConsts.gap_base[s]);
        for (int i = 0; i < GapEntries; i++) begin
          cfg[b][s].gap_recip[i] = int'(DefaultConsts.gap_recip[s][i]);
        end
        cfg[b][s].rinv_max = (1 << CutW) - 1;
        cfg[b][s].z0_max   = (1 << CutW) - 1;
        table_write(TBL_CUTS, b, s, 3, cfg[b][s].rinv_max);
        table_write(TBL_CUTS, b, s, 4, cfg[b][s].z0_max);
        if (!SeedLayers[s].triplet) begin
          cfg[b][s].pair_dphi = PairTypeWindow;
          table_write(TBL_CUTS, b, s, 0, cfg[b][s].pair_dphi);
          continue;
        end
        cfg[b][s].trip_dphi = rand_range(400, 2000);
        cfg[b][s].trip_dz = rand_range(2000, 12000);
        cfg[b][s].d0_max = (1 << CutW) - 1;
        cfg[b][s].d0_gain = rand_range(0, 16000);
        cfg[b][s].rinv_corr = rand_range(0, 32000);
        cfg[b][s].phi0_corr = rand_range(0, 65535);
        table_write(TBL_CUTS, b, s, 5, cfg[b][s].trip_dphi);
        table_write(TBL_CUTS, b, s, 6, cfg[b][s].trip_dz);
        table_write(TBL_CUTS, b, s, 7, cfg[b][s].d0_max);
        table_write(TBL_TRIP_GAIN, b, s, 0, cfg[b][s].d0_gain);
        table_write(TBL_TRIP_GAIN, b, s, 1, cfg[b][s].rinv_corr);
        table_write(TBL_TRIP_GAIN, b, s, 2, cfg[b][s].phi0_corr);
      end
      for (int layer = 0; layer < int'(NumLayers); layer++) begin
        radius_value[layer] = int'(DefaultConsts.radius[layer]) + rand_range(-60, 60);
        table_write(TBL_RADIUS, b, layer, 0, radius_value[layer]);
      end
      for (int s = FirstTripletType; s < int'(NumTypes); s++) begin
        cfg[b][s].radius = radius_value[SeedLayers[s].third];
      end
    end
    const_wr <= '0;
  endtask

  int unsigned run_seed = 0;

  initial begin
    void'($value$plusargs("SEED=%d", run_seed));
    void'($urandom(Seed + 1000 * run_seed));
    responses = 0;
    uppers = 0;
    replays = 0;
    lates = 0;
    plain_triplets = 0;

    rst_n = 1'b0;
    win = '0;
    const_wr = '0;
    stream_event = -1;
    stream_row = 0;
    for (int g = 0; g < GrantsPerCycle; g++) begin
      rd[g] = '0;
    end
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    load_tables();

    for (int n = 0; n < int'(NumEvents); n++) begin
      start_at[n] = FirstStart + n * SlotCycles;
      build_event(n);
    end

    // cycle numbers count from the reset release, as FirstStart assumes
    for (int c = 0; c < int'(LastCycle); c++) begin
      @(posedge clk);
      if (c < int'(FirstStart) - 2) begin
        continue;
      end
      check_outputs(c - 1);
      drive_inputs(c);
    end

    if (responses != int'(NumEvents)) begin
      fail($sformatf("%0d responses for %0d events", responses, NumEvents));
    end
    if (uppers == 0 || replays == 0 || (NumTypes > FirstTripletType && lates == 0)) begin
      fail("no event with an upper-band inner stub, no replayed pair or no late triplet");
    end
    $display("PASS seed unit pulse %0dx%0d, %0d events", NumRegions, NumTypes, NumEvents);
    $finish;
  end

  // watchdog
  initial begin
    repeat (LastCycle + 400) @(posedge clk);
    $display("FAIL watchdog");
    $fatal(1, "FAIL watchdog");
  end

endmodule
