module match_bench
  import gct_pkg::*;
  import gct_const_pkg::*;
  import gct_model_pkg::*;
  import match_ref_pkg::*;
#(
    parameter int unsigned NumRegions = 8,
    parameter int unsigned NumTypes = NumSeedTypes,
    parameter int unsigned NumMatchEngines = 16,
    parameter int unsigned NumEvents = 120,
    parameter int unsigned Seed = 1,
    // records, d0 and third stubs of the displaced build
    parameter bit Displaced = 0
);

  localparam int unsigned SeedVecW = Displaced ? $bits(seed3_t) : $bits(seed_t);
  localparam int unsigned CandVecW = Displaced ? $bits(cand5_t) : $bits(cand_t);

  typedef logic [SeedVecW-1:0] seed_vec_t;
  typedef logic [CandVecW-1:0] cand_vec_t;

  // d0 slopes of the unit, its defaults, because the bench writes no d0_proj
  localparam logic [NumLayers-1:0][D0ProjW-1:0] D0Proj = Displaced ? DisplacedD0Proj : '0;
  localparam int D0Max = 2560;

  localparam int unsigned NumReq = NumRegions * NumTypes;
  localparam int unsigned NumMems = NumRegions * MemsPerRegion;
  localparam int unsigned Positions = NumTypes * SeedsPerEngine;
  localparam int unsigned Rows = NumTypes * SeedsPerEngine / SeedsPerPass;
  localparam int unsigned MaxGrants = MatchPasses * NumMatchEngines / gct_pkg::NumMatchEngines;
  localparam int unsigned StreamLead = 2;
  localparam int unsigned GrantLead = 5;
  localparam int unsigned ReportLead = 62;
  localparam int unsigned ReadLead = WinAdmit - WinMatch;
  localparam int StubPhiMin = -16384;
  localparam int StubPhiMax = 32767;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // unit under test
  win_t                     win;
  const_bank_t              cfg       [             2];
  const_wr_t const_wr;
  logic      const_idle;

  localparam const_bank_t Defaults = default_consts(NumTypes);

  tb_const_bus #(
      .Reset(Defaults)
  ) u_const_bus (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .banks_i   (cfg),
      .win_start_i(win.start),
      .win_bank_i (win.desc.bank),
      .const_wr_o(const_wr),
      .idle_o    (const_idle),
      .bank_idle_o()
  );
  mem_stream_t              stream    [       NumMems];
  logic        [SeedIdxW:0] sb_count  [     SeedPages] [  NumRegions] [NumTypes];
  seed_rd_t                 sb_rd     [GrantsPerCycle];
  seed_vec_t                sb_rd_data[GrantsPerCycle] [SeedsPerPass];
  cand_rd_t                 cb_rd     [    NumRegions];
  cand_vec_t [SeedsPerPass-1:0] cb_rd_data[NumRegions];
  logic                     rpt_valid;
  logic        [  EvtW-1:0] rpt_event;
  logic        [SeedIdxW:0] rpt_trunc [    NumRegions] [    NumTypes];

  gct_match #(
      .NumRegions     (NumRegions),
      .NumTypes       (NumTypes),
      .NumMatchEngines(NumMatchEngines),
      .seed_rec_t     (seed_vec_t),
      .cand_rec_t     (cand_vec_t)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .win_match_i (win),
      .const_wr_i  (const_wr),
      .stream_i    (stream),
      .sb_count_i  (sb_count),
      .sb_rd_o     (sb_rd),
      .sb_rd_data_i(sb_rd_data),
      .cb_rd_i     (cb_rd),
      .cb_rd_data_o(cb_rd_data),
      .rpt_valid_o (rpt_valid),
      .rpt_event_o (rpt_event),
      .rpt_trunc_o (rpt_trunc)
  );

  int unsigned now = 0;
  ref_stats_t  stats = '{default: 0};

  always @(posedge clk) begin
    now <= now + 1;
  end

  task automatic fail(input string what);
    $display("FAIL %s (cycle %0d)", what, now);
    $fatal(1);
  endtask

  // one event, kept until its candidates are read back
  typedef struct {
    int unsigned  number;
    int unsigned  start;
    bit           bank;
    seed_t        seed[NumRegions][NumTypes][SeedsPerEngine];
    longint       d0[NumRegions][NumTypes][SeedsPerEngine];
    int unsigned  third[NumRegions][NumTypes][SeedsPerEngine];
    longint       cand_d0[NumRegions][Positions];
    int unsigned  count[NumRegions][NumTypes];
    region_mems_t mems[NumRegions];
    cand_t        cand[NumRegions][Positions];
    int unsigned  trunc[NumReq];
  } event_t;

  event_t events[4];
  grant_model arbiter;
  gct_model model;
  slot_out model_out;

  // seeds on the stubs of a track, and what their candidates reached
  localparam int TracksMax = 3;

  bit track_seed[4][NumRegions][NumTypes][SeedsPerEngine];
  int unsigned track_full[NumTypes];
  int unsigned half_hits[2][2];

  typedef struct {
    int unsigned cycle;
    int unsigned port;
    int unsigned region;
    int unsigned stype;
    int unsigned pass;
    bit          page;
  } read_t;

  read_t expected_reads[$];

  // seed buffer, read data two cycles after the request
  seed_t seed_page[SeedPages][NumRegions][NumTypes][SeedsPerEngine];
  longint d0_page[SeedPages][NumRegions][NumTypes][SeedsPerEngine];
  int unsigned third_page[SeedPages][NumRegions][NumTypes][SeedsPerEngine];

  function automatic seed_vec_t seed_word(seed_t seed, longint d0, int unsigned third);
    seed3_t wide;
    if (!Displaced) return seed_vec_t'(seed);
    wide = seed3_of(seed);
    wide.par.d0 = D0W'(d0);
    wide.third_addr = AddrW'(third);
    return seed_vec_t'(wide);
  endfunction

  function automatic cand_t cand_word(cand_vec_t word, output longint d0);
    cand5_t wide;
    d0 = 0;
    if (!Displaced) return cand_t'(word);
    wide = cand5_t'(word);
    d0 = longint'(wide.par.d0);
    return cand_of(wide);
  endfunction
  seed_rd_t sb_rd_q[GrantsPerCycle];

  always @(posedge clk) begin
    for (int p = 0; p < GrantsPerCycle; p++) begin
      sb_rd_q[p] <= sb_rd[p];
      for (int k = 0; k < SeedsPerPass; k++) begin
        int unsigned index;
        index = 32'(sb_rd_q[p].index) + k;
        if (sb_rd_q[p].valid && index < SeedsPerEngine) begin
          sb_rd_data[p][k] <= seed_word(
              seed_page[sb_rd_q[p].page][sb_rd_q[p].region][sb_rd_q[p].tidx][index],
              d0_page[sb_rd_q[p].page][sb_rd_q[p].region][sb_rd_q[p].tidx][index],
              third_page[sb_rd_q[p].page][sb_rd_q[p].region][sb_rd_q[p].tidx][index]);
        end else begin
          sb_rd_data[p][k] <= seed_vec_t'({$urandom, $urandom, $urandom, $urandom});
        end
      end
    end
  end

  // match streams, the newest event takes over the ports two cycles after its start
  int stream_event = -1;

  always @(negedge clk) begin
    for (int e = 0; e < 4; e++) begin
      if (events[e].start != 0 && now == events[e].start + StreamLead) begin
        stream_event = e;
      end
    end
    for (int m = 0; m < NumMems; m++) begin
      int unsigned k;
      stream[m] = mem_stream_t'({
        $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
      });
      stream[m].valid = 1'b0;
      if (stream_event >= 0) begin
        k = now - events[stream_event].start - StreamLead;
        if (k < MatchStreamCycles) begin
          stream[m].valid = 1'b1;
          stream[m].row = RowW'(k % MemRows);
          stream[m].count = CountW'(events[stream_event].mems[m/MemsPerRegion].count[m%MemsPerRegion]);
          for (int b = 0; b < MemBanks; b++) begin
            stream[m].entry[b] =
                events[stream_event].mems[m/MemsPerRegion].entry[m%MemsPerRegion][(k%MemRows)*MemBanks+b];
          end
        end
      end
    end
  end

  // seed reads against the grant sequence
  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < GrantsPerCycle; p++) begin
        if (sb_rd[p].valid) begin
          read_t r;
          if (expected_reads.size() == 0) begin
            fail("unexpected seed read");
          end
          r = expected_reads.pop_front();
          if (r.cycle != now || r.port != p || r.region != sb_rd[p].region
              || r.stype != sb_rd[p].tidx || r.pass * SeedsPerPass != sb_rd[p].index
              || r.page != sb_rd[p].page) begin
            fail($sformatf(
                 "seed read: expected cycle %0d port %0d r%0d s%0d pass %0d",
                 r.cycle,
                 r.port,
                 r.region,
                 r.stype,
                 r.pass
                 ));
          end
        end
      end
      if (expected_reads.size() != 0 && expected_reads[0].cycle < now) begin
        fail("missing seed read");
      end
    end
  end

  // report
  int report_event = -1;

  always @(posedge clk) begin
    if (rst_n) begin
      if (report_event >= 0 && now == events[report_event].start + ReportLead) begin
        if (!rpt_valid || rpt_event != EvtW'(events[report_event].number)) begin
          fail("report missing");
        end
        for (int r = 0; r < NumRegions; r++) begin
          for (int s = 0; s < NumTypes; s++) begin
            if (rpt_trunc[r][s] != events[report_event].trunc[r*NumTypes+s]) begin
              fail($sformatf(
                   "truncation r%0d s%0d: expected %0d, seen %0d",
                   r,
                   s,
                   events[report_event].trunc[r*NumTypes+s],
                   rpt_trunc[r][s]
                   ));
            end
          end
        end
      end else if (rpt_valid) begin
        fail("report out of place");
      end
    end
  end

  // read back every row of every region, like admission does
  int read_event = -1;
  int unsigned reads_checked = 0;
  int unsigned cands_seen = 0;
  int unsigned read_row_q[2];
  int read_event_q[2] = '{-1, -1};

  always @(negedge clk) begin
    for (int e = 0; e < 4; e++) begin
      if (events[e].start != 0 && now == events[e].start + ReadLead) begin
        read_event = e;
      end
    end
    for (int r = 0; r < NumRegions; r++) begin
      cb_rd[r] = '0;
    end
    if (read_event >= 0) begin
      int unsigned k;
      k = now - events[read_event].start - ReadLead;
      if (k < Rows) begin
        for (int r = 0; r < NumRegions; r++) begin
          cb_rd[r].valid = 1'b1;
          cb_rd[r].page  = events[read_event].number[0];
          cb_rd[r].row   = CandRowW'(k);
        end
      end
    end
  end

  // a position without a candidate is checked for its valid bit only
  always @(posedge clk) begin
    read_event_q[0] <= -1;
    if (cb_rd[0].valid) begin
      read_event_q[0] <= read_event;
      read_row_q[0]   <= 32'(cb_rd[0].row);
    end
    read_event_q[1] <= read_event_q[0];
    read_row_q[1]   <= read_row_q[0];
    if (read_event_q[1] >= 0) begin
      for (int r = 0; r < NumRegions; r++) begin
        for (int k = 0; k < SeedsPerPass; k++) begin
          cand_t want;
          cand_t seen;
          longint seen_d0;
          int unsigned position;
          position = read_row_q[1] * SeedsPerPass + k;
          want = events[read_event_q[1]].cand[r][position];
          seen = cand_word(cb_rd_data[r][k], seen_d0);
          if (seen.valid != want.valid || (want.valid && (seen != want
              || seen_d0 != events[read_event_q[1]].cand_d0[r][position]))) begin
            $display("d0 expected %0d seen %0d", events[read_event_q[1]].cand_d0[r][position],
                     seen_d0);
            $display("expected %s", cand_text(want));
            $display("seen     %s", cand_text(seen));
            fail($sformatf(
                 "event %0d region %0d position %0d", events[read_event_q[1]].number, r, position));
          end
          reads_checked++;
          cands_seen += 32'(want.valid);
        end
      end
    end
  end

  // every candidate write of an event lands before its admission window
  localparam int unsigned WriteDeadline = 88;
  int unsigned late_writes = 0;

  always @(posedge clk) begin
    for (int p = 0; p < GrantsPerCycle; p++) begin
      if (rst_n && u_dut.wr_valid[p]) begin
        int owner;
        owner = -1;
        for (int e = 0; e < 4; e++) begin
          if (events[e].start != 0 && events[e].start < now && events[e].number[0] == u_dut.wr_page[p]
              && (owner < 0 || events[e].start > events[owner].start)) begin
            owner = e;
          end
        end
        if (owner < 0 || now - events[owner].start >= WriteDeadline) begin
          late_writes++;
          fail("candidate write outside its window");
        end
      end
    end
  end

  // watchdog
  initial begin
    // an event with new tables waits up to about three slots for their writes
    repeat ((NumEvents + 4) * 4 * SlotCycles + 1000) @(posedge clk);
    $display("FAIL watchdog");
    $fatal(1);
  end

  // stimulus helpers
  function automatic int signed_range(int lo, int hi);
    return lo + int'($urandom_range(0, hi - lo));
  endfunction

  function automatic stub_t random_stub();
    stub_t x;
    x = stub_t'({$urandom, $urandom});
    x.phi = PhiStoredW'(signed_range(int'(StubPhiMin), int'(StubPhiMax)));
    return x;
  endfunction

  function automatic int clamp(int value, int lo, int hi);
    return (value < lo) ? lo : (value > hi) ? hi : value;
  endfunction

  // a stub whose stored phi and z sit at the given residuals from a projection
  function automatic stub_t stub_at(longint phi_p, longint z_p, int dphi, int dz);
    stub_t x;
    x = random_stub();
    x.phi = PhiStoredW'(clamp(int'((phi_p + dphi) >>> 2), int'(StubPhiMin), int'(StubPhiMax)));
    x.z = ZW'(clamp(int'((z_p + dz) >>> 3), -(2 ** (ZW - 1)), 2 ** (ZW - 1) - 1));
    return x;
  endfunction

  function automatic seed_t random_seed();
    seed_t s;
    s.par.rinv = ParW'(signed_range(-30000, 30000));
    s.par.phi0 = ParW'(signed_range(-8000, 74000));
    s.par.tanl = ParW'(signed_range(-60000, 60000));
    s.par.z0 = ParW'(signed_range(-9600, 9600));
    s.inner_addr = AddrW'($urandom_range(0, MemDepth - 1));
    s.outer_addr = AddrW'($urandom_range(0, MemDepth - 1));
    return s;
  endfunction

  function automatic int unsigned mem_of(int unsigned layer, longint z_p);
    return 32'(mem_of_layer(LayerW'(layer), z_p >= 0));
  endfunction

  // event kinds
  typedef enum int unsigned {
    KIND_RANDOM,
    KIND_TIES,
    KIND_EDGES,
    KIND_MIN_LAYERS,
    KIND_EMPTY,
    KIND_SATURATED,
    KIND_ONE_REGION,
    KIND_FULL,
    KIND_TRACK,
    NUM_KINDS
  } kind_e;

  const_bank_t bank_cfg;

  // Weights that pass the constants check, so at most 2 once the requesters can ask for more
  // than the 112 passes.
  task automatic draw_weights();
    int unsigned sum;
    int unsigned high;
    high = (NumRegions * NumTypes * SeedsPerPass > MatchPasses) ? 2 : 4;
    sum  = 0;
    for (int s = 0; s < NumTypes; s++) begin
      bank_cfg.weight[s] = WeightW'($urandom_range(1, high));
      sum += 32'(bank_cfg.weight[s]);
    end
    while (NumRegions * sum > MatchPasses) begin
      int unsigned s;
      s = $urandom_range(0, NumTypes - 1);
      if (bank_cfg.weight[s] > 1) begin
        bank_cfg.weight[s]--;
        sum--;
      end
    end
  endtask

  task automatic make_cfg(input kind_e kind);
    bank_cfg = Defaults;
    bank_cfg.min_layers = 3'($urandom_range(1, 3));
    if ($urandom_range(0, 5) == 0) begin
      bank_cfg.min_layers = 3'($urandom_range(0, 1) ? 0 : 4);
    end
    draw_weights();
    for (int s = 0; s < NumTypes; s++) begin
      for (int l = 0; l < NumLayers; l++) begin
        bank_cfg.radius[l] = RadiusW'(DefaultConsts.radius[l] + signed_range(-40, 40));
        bank_cfg.win_phi[s][l] = WindowW'($urandom_range(20, 400));
        bank_cfg.win_z[s][l] = WindowW'($urandom_range(200, 3000));
        if (kind == KIND_EDGES) begin
          bank_cfg.win_phi[s][l] = WindowW'($urandom_range(5, 100) * 4);
          bank_cfg.win_z[s][l]   = WindowW'($urandom_range(30, 300) * 8);
        end
      end
    end
    for (int r = 0; r < NumRegions; r++) begin
      for (int s = 0; s < NumTypes; s++) begin
        bank_cfg.match_quota[r][s] =
            MatchQuotaW'(($urandom_range(0, 3) == 0) ? $urandom_range(0, 31) : SeedsPerEngine);
      end
    end
  endtask

  // Tracks through all six layers, one in each z half and at times one inside the band around
  // z = 0, among a few stray stubs. Stubs of L1 and L2 go to the halves that the router would
  // pick, and every seed type whose two memories hold a track's stubs seeds it with the
  // model's tracklet arithmetic.
  task automatic make_tracks(inout event_t ev, input int unsigned slot);
    model.set_const(1'b0, bank_cfg);
    model.active = 1'b0;
    for (int r = 0; r < NumRegions; r++) begin
      stub_t placed[MemsPerRegion][$];
      int address[TracksMax][MemsPerRegion];
      int tracks;

      tracks = $urandom_range(0, 1) ? TracksMax : TracksMax - 1;
      for (int m = 0; m < MemsPerRegion; m++) begin
        placed[m] = {};
        for (int k = $urandom_range(0, 6); k > 0; k--) begin
          placed[m].push_back(random_stub());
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
        int sign;
        sign = (t == 0) ? -1 : 1;
        rinv = signed_range(-30000, 30000);
        phi0 = 4 * signed_range(2000, 14000);
        tanl = sign * signed_range(0, 6000);
        z0   = sign * signed_range(1000, 6000);
        if (t == 2) begin
          tanl = signed_range(-40, 40);
          z0   = signed_range(-200, 200);
        end
        for (int l = 0; l < NumLayers; l++) begin
          stub_t  x;
          longint radius;
          radius = longint'(bank_cfg.radius[l]) + signed_range(-8, 8);
          x = random_stub();
          x.phi = PhiStoredW'((phi0 - ((rinv * radius) >>> 12)) >>> 2);
          x.z = ZW'((z0 + ((tanl * radius) >>> 9)) >>> 3);
          x.r = RadiusW'(radius);
          for (int plus = 0; plus < 2; plus++) begin
            int unsigned m;
            m = 32'(mem_of_layer(LayerW'(l), plus[0]));
            if ((l >= 2 && plus == 1) || (l < 2 && plus == 0 && int'(x.z) >= int'(bank_cfg.z_band))
                || (l < 2 && plus == 1 && int'(x.z) < -int'(bank_cfg.z_band))) begin
              continue;
            end
            address[t][m] = $urandom_range(0, placed[m].size());
            placed[m].insert(address[t][m], x);
            for (int u = 0; u < t; u++) begin
              if (address[u][m] >= address[t][m]) begin
                address[u][m]++;
              end
            end
          end
        end
      end

      for (int m = 0; m < MemsPerRegion; m++) begin
        ev.mems[r].count[m] = placed[m].size();
        foreach (placed[m][a]) begin
          ev.mems[r].entry[m][a] = placed[m][a];
        end
      end
      for (int s = 0; s < NumTypes; s++) begin
        int unsigned inner;
        int unsigned outer;
        inner = seed_mem(s, 1'b0);
        outer = seed_mem(s, 1'b1);
        ev.count[r][s] = 0;
        for (int t = 0; t < tracks; t++) begin
          seed_t sd;
          if (address[t][inner] < 0 || address[t][outer] < 0) begin
            continue;
          end
          if (SeedLayers[s].triplet) begin
            if (address[t][third_mem(s)] < 0) begin
              continue;
            end
            ev.third[r][s][ev.count[r][s]] = address[t][third_mem(s)];
          end
          sd.par =
              model.tracklet(s, placed[inner][address[t][inner]], placed[outer][address[t][outer]]);
          sd.inner_addr = AddrW'(address[t][inner]);
          sd.outer_addr = AddrW'(address[t][outer]);
          track_seed[slot][r][s][ev.count[r][s]] = 1'b1;
          ev.seed[r][s][ev.count[r][s]] = sd;
          ev.count[r][s]++;
        end
      end
    end
  endtask

  task automatic make_event(inout event_t ev, input kind_e kind);
    bit with_d0;
    with_d0 = kind == KIND_RANDOM || kind == KIND_FULL || kind == KIND_ONE_REGION
              || kind == KIND_SATURATED;
    for (int r = 0; r < NumRegions; r++) begin
      for (int s = 0; s < NumTypes; s++) begin
        for (int i = 0; i < SeedsPerEngine; i++) begin
          ev.d0[r][s][i] = 0;
          ev.third[r][s][i] = 0;
          if (SeedLayers[s].triplet) begin
            ev.third[r][s][i] = $urandom_range(0, MemDepth - 1);
            if (with_d0) begin
              ev.d0[r][s][i] = signed_range(-D0Max, D0Max);
              if (kind == KIND_SATURATED) begin
                ev.d0[r][s][i] = i[2] ? 2 ** (D0W - 1) - 1 : -(2 ** (D0W - 1));
              end
            end
          end
        end
      end
    end
    for (int r = 0; r < NumRegions; r++) begin
      for (int m = 0; m < MemsPerRegion; m++) begin
        ev.mems[r].count[m] = $urandom_range(0, MemDepth);
        for (int a = 0; a < MemDepth; a++) begin
          ev.mems[r].entry[m][a] = random_stub();
        end
      end
      for (int s = 0; s < NumTypes; s++) begin
        ev.count[r][s] = $urandom_range(0, SeedsPerEngine);
        for (int i = 0; i < SeedsPerEngine; i++) begin
          ev.seed[r][s][i] = random_seed();
        end
      end
    end

    case (kind)
      KIND_RANDOM, KIND_FULL, KIND_ONE_REGION: begin
        int unsigned hot;
        hot = $urandom_range(0, NumRegions - 1);
        for (int r = 0; r < NumRegions; r++) begin
          for (int s = 0; s < NumTypes; s++) begin
            if (kind == KIND_FULL || (kind == KIND_ONE_REGION && r == hot)) begin
              ev.count[r][s] = SeedsPerEngine;
            end else if (kind == KIND_ONE_REGION) begin
              ev.count[r][s] = 0;
            end
          end
          // stubs around the projections of some seeds, inside and outside the windows
          for (int m = 0; m < MemsPerRegion; m++) begin
            if ($urandom_range(0, 3) != 0) begin
              ev.mems[r].count[m] = $urandom_range(MemDepth / 2, MemDepth);
            end
          end
          for (int n = 0; n < 3 * MemDepth; n++) begin
            int unsigned s;
            int unsigned i;
            int unsigned l;
            int unsigned m;
            longint phi_p;
            longint z_p;
            s = $urandom_range(0, NumTypes - 1);
            i = $urandom_range(0, SeedsPerEngine - 1);
            l = $urandom_range(0, NumLayers - 1);
            if (!SeedLayers[s].proj[l]) begin
              continue;
            end
            phi_p = proj_phi5(ev.seed[r][s][i].par, 32'(bank_cfg.radius[l]), ev.d0[r][s][i],
                              32'(D0Proj[l]));
            z_p = proj_z(ev.seed[r][s][i].par, 32'(bank_cfg.radius[l]));
            m = mem_of(l, z_p);
            ev.mems[r].entry[m][$urandom_range(
                0, MemDepth-1
            )] = stub_at(
                phi_p,
                z_p,
                signed_range(
                    -int'(bank_cfg.win_phi[s][l]) - 8, int'(bank_cfg.win_phi[s][l]) + 8
                ),
                signed_range(
                    -int'(bank_cfg.win_z[s][l]) - 16, int'(bank_cfg.win_z[s][l]) + 16)
            );
          end
        end
      end

      KIND_TIES, KIND_EDGES, KIND_MIN_LAYERS: begin
        // straight seeds project to phi0 and z0 in every layer
        for (int r = 0; r < NumRegions; r++) begin
          for (int m = 0; m < MemsPerRegion; m++) begin
            ev.mems[r].count[m] = MemDepth - $urandom_range(0, 4);
          end
          for (int s = 0; s < NumTypes; s++) begin
            ev.count[r][s] = $urandom_range(1, 6);
            for (int i = 0; i < ev.count[r][s]; i++) begin
              seed_t sd;
              int unsigned wanted;
              bit outside;
              int sign;
              sd = random_seed();
              sd.par.rinv = '0;
              sd.par.tanl = '0;
              sd.par.phi0 = ParW'(signed_range(0, 60000) * 4);
              // some on the phi ends of the region
              if ($urandom_range(0, 3) == 0) begin
                sd.par.phi0 = $urandom_range(0, 1) ? ParW'(65536 - 4 * $urandom_range(0, 1))
                                                   : ParW'(-4 * int'($urandom_range(0, 1)));
              end
              sd.par.z0 = ParW'(signed_range(-1000, 1000) * 8);
              outside = kind == KIND_EDGES && $urandom_range(0, 1);
              sign = $urandom_range(0, 1) ? 1 : -1;
              if (outside) begin
                // a residual of window plus one needs the projection one off a stub position
                sd.par.phi0 = sd.par.phi0 - ParW'(sign);
                sd.par.z0   = sd.par.z0 - ParW'(sign);
              end
              ev.seed[r][s][i] = sd;
              wanted = $urandom_range(0, 4);
              for (int l = 0; l < NumLayers; l++) begin
                int unsigned m;
                int wp;
                int wz;
                int unsigned a0;
                int unsigned a1;
                if (!SeedLayers[s].proj[l]) begin
                  continue;
                end
                m  = mem_of(l, longint'(sd.par.z0));
                wp = int'(bank_cfg.win_phi[s][l]);
                wz = int'(bank_cfg.win_z[s][l]);
                a0 = $urandom_range(0, MemDepth - 1);
                a1 = $urandom_range(0, MemDepth - 1);
                case (kind)
                  KIND_TIES: begin
                    // equal residuals at two addresses, either order in the stream
                    int d;
                    d = 4 * $urandom_range(0, wp / 4);
                    ev.mems[r].entry[m][a0] = stub_at(sd.par.phi0, sd.par.z0, d, 0);
                    ev.mems[r].entry[m][a1] =
                        stub_at(sd.par.phi0, sd.par.z0, $urandom_range(0, 1) ? d : -d, 8);
                  end
                  KIND_EDGES: begin
                    if (outside) begin
                      ev.mems[r].entry[m][a0] = stub_at(sd.par.phi0, sd.par.z0, sign * (wp + 1), 0);
                      ev.mems[r].entry[m][a1] = stub_at(sd.par.phi0, sd.par.z0, 0, sign * (wz + 1));
                    end else begin
                      ev.mems[r].entry[m][a0] = stub_at(sd.par.phi0, sd.par.z0, sign * wp, 0);
                      ev.mems[r].entry[m][a1] =
                          stub_at(sd.par.phi0, sd.par.z0, -sign * wp, sign * wz);
                    end
                  end
                  default: begin
                    // the first wanted layers hit, the others get a near miss
                    if (wanted > 0) begin
                      ev.mems[r].entry[m][a0] = stub_at(sd.par.phi0, sd.par.z0, 0, 0);
                      wanted--;
                    end else begin
                      ev.mems[r].entry[m][a0] = stub_at(sd.par.phi0, sd.par.z0, wp + 4, 0);
                    end
                  end
                endcase
              end
            end
          end
        end
      end

      KIND_EMPTY: begin
        for (int r = 0; r < NumRegions; r++) begin
          for (int m = 0; m < MemsPerRegion; m++) begin
            ev.mems[r].count[m] = ($urandom_range(0, 3) == 0) ? $urandom_range(0, MemDepth) : 0;
          end
        end
      end

      KIND_SATURATED: begin
        // projections pinned at the ends of the 18-bit range, stubs at the ends of theirs
        for (int r = 0; r < NumRegions; r++) begin
          for (int m = 0; m < MemsPerRegion; m++) begin
            ev.mems[r].count[m] = MemDepth;
          end
          for (int s = 0; s < NumTypes; s++) begin
            ev.count[r][s] = SeedsPerEngine;
            for (int i = 0; i < SeedsPerEngine; i++) begin
              seed_t sd;
              bit high;
              sd = random_seed();
              high = i[0];
              sd.par.phi0 = high ? ParW'(2 ** (ParW - 1) - 1 - $urandom_range(0, 100)) :
                  ParW'(-(2 ** (ParW - 1)) + $urandom_range(0, 100));
              sd.par.rinv = high ? ParW'(-(2 ** (ParW - 1))) : ParW'(2 ** (ParW - 1) - 1);
              sd.par.z0 = i[1] ? ParW'(2 ** (ParW - 1) - 1) : ParW'(-(2 ** (ParW - 1)));
              sd.par.tanl = i[1] ? ParW'(2 ** (ParW - 1) - 1) : ParW'(-(2 ** (ParW - 1)));
              ev.seed[r][s][i] = sd;
            end
            for (int l = 0; l < NumLayers; l++) begin
              if (!SeedLayers[s].proj[l]) begin
                continue;
              end
              for (int corner = 0; corner < 4; corner++) begin
                stub_t x;
                int unsigned m;
                x = random_stub();
                x.phi = corner[0] ? PhiStoredW'(2 ** (PhiStoredW - 1) - 1)
                                  : PhiStoredW'(-(2 ** (PhiStoredW - 1)));
                x.z = corner[1] ? ZW'(2 ** (ZW - 1) - 1) : ZW'(-(2 ** (ZW - 1)));
                m = mem_of(l, corner[1] ? 1 : -1);
                ev.mems[r].entry[m][$urandom_range(0, MemDepth-1)] = x;
              end
            end
          end
        end
      end

      KIND_TRACK: begin
        make_tracks(ev, ev.number % 4);
      end

      default: begin
      end
    endcase

    // a seed's own stubs lie within the counts of its memories
    for (int r = 0; r < NumRegions; r++) begin
      for (int s = 0; s < NumTypes; s++) begin
        for (int i = 0; i < ev.count[r][s]; i++) begin
          int unsigned inner;
          int unsigned outer;
          inner = seed_mem(s, 1'b0);
          outer = seed_mem(s, 1'b1);
          if (ev.mems[r].count[inner] <= 32'(ev.seed[r][s][i].inner_addr)) begin
            ev.mems[r].count[inner] = 32'(ev.seed[r][s][i].inner_addr) + 1;
          end
          if (ev.mems[r].count[outer] <= 32'(ev.seed[r][s][i].outer_addr)) begin
            ev.mems[r].count[outer] = 32'(ev.seed[r][s][i].outer_addr) + 1;
          end
          if (SeedLayers[s].triplet && ev.mems[r].count[third_mem(s)] <= ev.third[r][s][i]) begin
            ev.mems[r].count[third_mem(s)] = ev.third[r][s][i] + 1;
          end
        end
      end
    end
  endtask

  logic last_bank = 1'b0;

  task automatic run_event(input int unsigned number, input kind_e kind);
    bit keep_cfg;
    int unsigned slot;
    int unsigned counts[];
    int unsigned weights[];
    int unsigned quotas[];
    int unsigned req[$];
    int unsigned pass[$];
    int unsigned grant_slot[$];
    int unsigned eligible[];
    int unsigned trunc[];
    bit page;

    slot = number % 4;
    page = number[0];
    // every other event on average keeps the tables and the bank of the event before, so its
    // window follows without a gap for table writes
    keep_cfg = number > 0 && kind != KIND_EDGES && $urandom_range(0, 1) == 0;
    if (!keep_cfg) begin
      make_cfg(kind);
    end
    events[slot].start  = 0;
    events[slot].number = number;
    for (int r = 0; r < NumRegions; r++) begin
      for (int s = 0; s < NumTypes; s++) begin
        for (int i = 0; i < SeedsPerEngine; i++) begin
          track_seed[slot][r][s][i] = 1'b0;
        end
      end
    end
    make_event(events[slot], kind);
    events[slot].bank = keep_cfg ? last_bank : 1'($urandom_range(0, 1));
    last_bank = events[slot].bank;

    // expected grants and candidates
    counts = new[NumReq];
    quotas = new[NumReq];
    weights = new[NumTypes];
    for (int r = 0; r < NumRegions; r++) begin
      for (int s = 0; s < NumTypes; s++) begin
        counts[r*NumTypes+s] = events[slot].count[r][s];
        quotas[r*NumTypes+s] = 32'(bank_cfg.match_quota[r][s]);
      end
    end
    for (int s = 0; s < NumTypes; s++) begin
      weights[s] = 32'(bank_cfg.weight[s]);
    end
    arbiter.run(counts, weights, quotas, req, pass, grant_slot, eligible, trunc);
    for (int q = 0; q < NumReq; q++) begin
      events[slot].trunc[q] = trunc[q];
    end
    for (int r = 0; r < NumRegions; r++) begin
      for (int p = 0; p < Positions; p++) begin
        events[slot].cand[r][p] = '0;
      end
    end

    for (int r = 0; r < NumRegions; r++) begin
      model_region(model, model_out, bank_cfg, r, events[slot].mems[r]);
    end

    // the unit takes its tables at the window start, so the bank of this event is written after the
    // previous start and the window waits for the last write
    cfg[events[slot].bank] = bank_cfg;
    @(negedge clk);
    while (!const_idle) @(negedge clk);
    events[slot].start = now;
    for (int g = 0; g < req.size(); g++) begin
      read_t rd;
      int unsigned r;
      int unsigned s;
      r = req[g] / NumTypes;
      s = req[g] % NumTypes;
      rd.cycle = now + GrantLead + grant_slot[g] * PassCycles / NumMatchEngines;
      rd.port = (NumMatchEngines > 1) ? (grant_slot[g] % NumMatchEngines) % 2 : 0;
      rd.region = r;
      rd.stype = s;
      rd.pass = pass[g];
      rd.page = page;
      expected_reads.push_back(rd);
      for (int k = 0; k < SeedsPerPass; k++) begin
        int unsigned index;
        index = pass[g] * SeedsPerPass + k;
        if (index < eligible[req[g]]) begin
          cand_t by_model;
          cand_t by_bench;
          seed_t sd;
          sd = events[slot].seed[r][s][index];
          by_bench = expect_cand(r, s, index, sd, bank_cfg, events[slot].mems[r], stats,
                                 events[slot].d0[r][s][index], D0Proj,
                                 events[slot].third[r][s][index]);
          // the model's four-parameter match knows neither d0 nor the third stub
          by_model = SeedLayers[s].triplet ? by_bench
                                           : model_cand(model, model_out, r, s, index, sd);
          events[slot].cand_d0[r][s*SeedsPerEngine+index] = events[slot].d0[r][s][index];
          if (by_model != by_bench) begin
            $display("model %s", cand_text(by_model));
            $display("bench %s", cand_text(by_bench));
            fail("the model and the bench reference differ");
          end
          events[slot].cand[r][s*SeedsPerEngine+index] = by_model;
          if (track_seed[slot][r][s][index]) begin
            track_full[s] += 32'(by_model.hit == '1);
            for (int l = 0; l < 2; l++) begin
              if (SeedLayers[s].proj[l] && by_model.hit[l]) begin
                half_hits[l][proj_z(sd.par, 32'(bank_cfg.radius[l]))>=0]++;
              end
            end
          end
        end
      end
    end

    // the seed page and the bank are in place at the window start
    for (int r = 0; r < NumRegions; r++) begin
      for (int s = 0; s < NumTypes; s++) begin
        sb_count[page][r][s] = (SeedIdxW + 1)'(events[slot].count[r][s]);
        for (int i = 0; i < SeedsPerEngine; i++) begin
          seed_page[page][r][s][i] = events[slot].seed[r][s][i];
          d0_page[page][r][s][i] = events[slot].d0[r][s][i];
          third_page[page][r][s][i] = events[slot].third[r][s][i];
        end
      end
    end
    win = '0;
    win.start = 1'b1;
    win.desc.valid = 1'b1;
    win.desc.number = EvtW'(number);
    win.desc.bank = events[slot].bank;
    win.desc.tag = TagW'($urandom);
    report_event = slot;

    @(negedge clk);
    win.start = 1'b0;
    repeat (SlotCycles - 2) @(negedge clk);
  endtask

  // the run seed of the make target draws a stimulus of its own
  int unsigned run_seed = 0;

  initial begin
    int unsigned kinds[NUM_KINDS];

    void'($value$plusargs("SEED=%d", run_seed));
    void'($urandom(Seed + 1000 * run_seed));
    arbiter = new(NumRegions, NumTypes, MaxGrants);
    model = new();
    model_out = new();
    half_hits = '{default: 0};
    for (int s = 0; s < NumTypes; s++) begin
      track_full[s] = 0;
    end
    win = '0;
    cfg[0] = Defaults;
    cfg[1] = Defaults;
    for (int p = 0; p < SeedPages; p++) begin
      for (int r = 0; r < NumRegions; r++) begin
        for (int s = 0; s < NumTypes; s++) begin
          sb_count[p][r][s] = '0;
        end
      end
    end
    for (int e = 0; e < 4; e++) begin
      events[e].start = 0;
    end
    kinds = '{default: 0};

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    for (int n = 0; n < NumEvents; n++) begin
      kind_e kind;
      kind = (n < NUM_KINDS) ? kind_e'(n) : kind_e'($urandom_range(0, NUM_KINDS - 1));
      if (n >= NUM_KINDS && $urandom_range(0, 2) == 0) begin
        kind = KIND_RANDOM;
      end
      kinds[kind]++;
      run_event(n, kind);
    end
    repeat (3 * SlotCycles) @(negedge clk);

    if (expected_reads.size() != 0) begin
      fail("seed reads left over");
    end
    $display("events %0d, positions read %0d, candidates %0d", NumEvents, reads_checked,
             cands_seen);
    $display("events by kind: random %0d ties %0d edges %0d min_layers %0d empty %0d",
             kinds[KIND_RANDOM], kinds[KIND_TIES], kinds[KIND_EDGES], kinds[KIND_MIN_LAYERS],
             kinds[KIND_EMPTY]);
    $display("  saturated %0d one region %0d full %0d tracks %0d", kinds[KIND_SATURATED],
             kinds[KIND_ONE_REGION], kinds[KIND_FULL], kinds[KIND_TRACK]);
    for (int s = 0; s < NumTypes; s++) begin
      $display("type %0d: %0d track seeds with a hit in every layer", s, track_full[s]);
      if (track_full[s] == 0) begin
        fail($sformatf("no track of type %0d hit every layer", s));
      end
    end
    $display("track hits in L1 minus %0d plus %0d, L2 minus %0d plus %0d", half_hits[0][0],
             half_hits[0][1], half_hits[1][0], half_hits[1][1]);
    if (NumTypes > 4 && (half_hits[0][0] == 0 || half_hits[0][1] == 0 || half_hits[1][0] == 0
        || half_hits[1][1] == 0)) begin
      fail("a half of L1 or L2 was not reached by a track");
    end
    $display(
        "reference: ties %0d, window edge hits phi %0d z %0d, min_layers met %0d missed by one %0d",
        stats.ties, stats.phi_edge_hits, stats.z_edge_hits, stats.min_layers_met,
        stats.min_layers_missed);
    $display("  saturated projections matched %0d, empty layers %0d, late candidate writes %0d",
             stats.saturated_hits, stats.empty_layers, late_writes);
    if (stats.ties == 0 || stats.phi_edge_hits == 0 || stats.z_edge_hits == 0
        || stats.min_layers_met == 0 || stats.min_layers_missed == 0 || stats.saturated_hits == 0
        || stats.empty_layers == 0) begin
      fail("a corner case was not reached");
    end
    $display("  L1 projections inside the region %0d, outside %0d, on its ends %0d",
             stats.l1_inside, stats.l1_outside, stats.l1_edges);
    if (NumTypes > 2 && (stats.l1_inside == 0 || stats.l1_outside == 0 || stats.l1_edges == 0))
        begin
      fail("an L1 projection inside, outside or on the end of the region was not reached");
    end
    $display("PASS match");
    $finish;
  end

endmodule
