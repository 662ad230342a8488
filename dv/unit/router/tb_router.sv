module tb_router;
  import gct_pkg::*;

  localparam int NL = gct_pkg::NumLinks;
  localparam int NR = gct_pkg::NumRegions;
  localparam int NM = NR * MemsPerRegion;
  localparam int NumEvents = 40;
  localparam int FirstWindow = 10;
  localparam int Deadline = 86;
  localparam int LocalRange = 1 << PhiLocalW;

  // loop bounds are variables so that the simulator compiles the checker loops as loops
  int   num_links = NL;
  int   num_mems = NM;
  int   num_events = NumEvents;
  int   num_cycles = SlotCycles;
  int   num_banks = MemBanks;
  int   depth = MemDepth;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // dut
  win_t                     win_route;
  const_bank_t              cfg             [ 2];
  const_wr_t const_wr;
  logic      const_idle;

  tb_const_bus u_const_bus (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .banks_i   (cfg),
      .win_start_i(win_route.start),
      .win_bank_i (win_route.desc.bank),
      .const_wr_o(const_wr),
      .idle_o    (const_idle),
      .bank_idle_o()
  );
  logic        [    NL-1:0] replay_valid;
  stub_word_t               replay_stub     [NL];
  logic        [CycleW-1:0] replay_cycle;
  mem_wr_t                  mem_wr          [NM] [MemBanks];
  logic        [       1:0] mem_wr_page;
  logic                     mem_cnt_valid;
  logic        [CountW-1:0] mem_cnt         [NM];
  logic                     rpt_valid;
  logic        [  EvtW-1:0] rpt_event;
  logic        [TruncW-1:0] rpt_port_trunc  [NM];
  logic        [TruncW-1:0] rpt_budget_trunc[NM];
  logic        [TruncW-1:0] rpt_unrouted;

  gct_router #(
      .NumLinks  (NL),
      .NumRegions(NR)
  ) u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .win_route_i       (win_route),
      .const_wr_i        (const_wr),
      .replay_valid_i    (replay_valid),
      .replay_stub_i     (replay_stub),
      .replay_cycle_i    (replay_cycle),
      .mem_wr_o          (mem_wr),
      .mem_wr_page_o     (mem_wr_page),
      .mem_cnt_valid_o   (mem_cnt_valid),
      .mem_cnt_o         (mem_cnt),
      .rpt_valid_o       (rpt_valid),
      .rpt_event_o       (rpt_event),
      .rpt_port_trunc_o  (rpt_port_trunc),
      .rpt_budget_trunc_o(rpt_budget_trunc),
      .rpt_unrouted_o    (rpt_unrouted)
  );

  // random numbers
  int unsigned rng_state = 32'h1234_5679;

  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int rnd_range(int lo, int hi);
    return lo + int'(rnd() % (hi - lo + 1));
  endfunction

  // events
  int         ev_window   [NumEvents];
  int         ev_number   [NumEvents];
  bit         ev_bank     [NumEvents];
  string      ev_note     [NumEvents];
  bit         st_valid    [NumEvents] [SlotCycles] [      NL];
  stub_word_t st_stub     [NumEvents] [SlotCycles] [      NL];

  // bank settings per event, the run changes bank 1 halfway
  int         ev_edge     [NumEvents];
  int         ev_band     [NumEvents];

  // expected results per event
  stub_t      exp_data    [NumEvents] [        NM] [MemDepth];
  int         exp_count   [NumEvents] [        NM];
  int         exp_port    [NumEvents] [        NM];
  int         exp_budget  [NumEvents] [        NM];
  int         exp_unrouted[NumEvents];
  bit         seen        [NumEvents] [        NM] [MemDepth];
  bit         counted     [NumEvents];
  bit         reported    [NumEvents];

  // stub builders
  function automatic stub_word_t make_stub(int layer, int region, int local_phi, int z);
    stub_word_t w;
    w.module_id = rnd();
    w.layer     = LayerW'(layer);
    w.r         = rnd();
    w.phi       = {RegionW'(region), PhiLocalW'(local_phi)};
    w.z         = ZW'(z);
    w.bend      = rnd();
    w.spare     = rnd();
    return w;
  endfunction

  function automatic stub_word_t random_stub(int edge_band, int z_band);
    int layer;
    int local_phi;
    int z;
    layer = (rnd_range(1, 100) <= 8) ? rnd_range(6, 7) : rnd_range(0, 5);
    case (rnd_range(
        0, 3
    ))
      0: local_phi = rnd_range(0, edge_band + 2);
      1: local_phi = rnd_range(LocalRange - edge_band - 3, LocalRange - 1);
      default: local_phi = rnd_range(0, LocalRange - 1);
    endcase
    if (local_phi < 0) local_phi = 0;
    if (local_phi >= LocalRange) local_phi = LocalRange - 1;
    case (rnd_range(
        0, 3
    ))
      0: z = rnd_range(z_band - 2, z_band + 1);
      1: z = rnd_range(-z_band - 2, -z_band + 1);
      default: z = rnd_range(-(1 << (ZW - 1)), (1 << (ZW - 1)) - 1);
    endcase
    if (z < -(1 << (ZW - 1))) z = -(1 << (ZW - 1));
    if (z >= (1 << (ZW - 1))) z = (1 << (ZW - 1)) - 1;
    return make_stub(layer, rnd_range(0, 7), local_phi, z);
  endfunction

  function automatic void put(int e, int c, int l, stub_word_t w);
    st_valid[e][c][l] = 1'b1;
    st_stub[e][c][l]  = w;
  endfunction

  // one stub that lands in region 2, layer L3, away from the edges
  function automatic stub_word_t plain_stub(int layer, int region);
    return make_stub(layer, region, rnd_range(3000, 12000), rnd_range(-3000, 3000));
  endfunction

  // one stub whose secondary copy lands in region 2, layer L3, in the lower band from region 1 or
  // in the upper band from region 3
  function automatic stub_word_t neighbour_stub(int edge_band, bit from_below);
    if (from_below) return make_stub(2, 1, rnd_range(LocalRange - edge_band, LocalRange - 1), 0);
    return make_stub(2, 3, rnd_range(0, edge_band - 1), 0);
  endfunction

  function automatic void plan_event(int e);
    int edge_band;
    int z_band;
    edge_band = ev_edge[e];
    z_band = ev_band[e];
    for (int c = 0; c < num_cycles; c++) begin
      for (int l = 0; l < num_links; l++) begin
        st_valid[e][c][l] = 1'b0;
        st_stub[e][c][l]  = {rnd(), rnd()};
      end
    end
    ev_note[e] = "random";
    case (e)
      0: begin
        ev_note[e] = "four and five copies in one cycle";
        for (int l = 0; l < 4; l++) put(e, 5, l * 5, plain_stub(2, 2));
        for (int l = 0; l < 5; l++) put(e, 6, l + 10, plain_stub(2, 2));
        for (int l = 0; l < 5; l++) put(e, 6, l, plain_stub(3, 5));
        put(e, 6, 23, plain_stub(3, 5));
        for (int l = 0; l < 4; l++) put(e, 7, 20 + l, plain_stub(5, 7));
      end
      1: begin
        ev_note[e] = "budget reached and exceeded";
        for (int c = 0; c < 8; c++) begin
          for (int l = 0; l < 4; l++) put(e, c, l, plain_stub(2, 0));
          for (int l = 4; l < 8; l++) put(e, c, l, plain_stub(3, 1));
          for (int l = 8; l < 11; l++) put(e, c, l, plain_stub(4, 2));
        end
        put(e, 8, 4, plain_stub(3, 1));
        for (int c = 8; c < 12; c++) begin
          for (int l = 8; l < 11; l++) put(e, c, l, plain_stub(4, 2));
        end
        for (int c = 20; c < 60; c++) put(e, c, 12, plain_stub(5, 3));
      end
      2, 3, 23: begin
        ev_note[e] = "edge_band and z bands";
        for (int c = 0; c < 16; c++) begin
          int region;
          region = (c % 2) ? 7 : 0;
          put(e, c, 0, make_stub(c % 6, region, edge_band - 1, 0));
          put(e, c, 1, make_stub(c % 6, region, edge_band, 0));
          put(e, c, 2, make_stub(c % 6, region, LocalRange - edge_band - 1, 0));
          put(e, c, 3, make_stub(c % 6, region, LocalRange - edge_band, 0));
          put(e, c, 4, make_stub(c % 2, region, 8000, z_band - 1));
          put(e, c, 5, make_stub(c % 2, region, 8000, z_band));
          put(e, c, 6, make_stub(c % 2, region, 8000, -z_band));
          put(e, c, 7, make_stub(c % 2, region, 8000, -z_band - 1));
          put(e, c, 8, make_stub(c % 2, region, 0, -(1 << (ZW - 1))));
          put(e, c, 9, make_stub(c % 2, region, LocalRange - 1, (1 << (ZW - 1)) - 1));
        end
      end
      4: begin
        ev_note[e] = "four copies of one stub";
        put(e, 0, 0, make_stub(0, 3, 0, 0));
        put(e, 1, 5, make_stub(1, 0, edge_band - 1, -z_band));
        put(e, 2, 17, make_stub(0, 7, LocalRange - 1, z_band - 1));
        put(e, 3, 23, make_stub(1, 4, LocalRange - edge_band, 0));
      end
      5: begin
        ev_note[e] = "all links to one memory in one cycle";
        for (int l = 0; l < num_links; l++) put(e, 9, l, plain_stub(4, 6));
      end
      6: begin
        ev_note[e] = "all links to one memory in every cycle";
        for (int c = 0; c < num_cycles; c++) begin
          for (int l = 0; l < num_links; l++) put(e, c, l, plain_stub(0, 1));
        end
      end
      7: begin
        ev_note[e] = "layers 6 and 7";
        for (int c = 0; c < num_cycles; c++) begin
          for (int l = 0; l < num_links; l++) begin
            if (rnd_range(1, 100) <= 50) begin
              put(e, c, l, make_stub(rnd_range(6, 7), rnd_range(0, 7), rnd_range(0, 16383), 0));
            end
          end
        end
      end
      8: begin
        ev_note[e] = "empty";
      end
      9: begin
        ev_note[e] = "band copies on low links, primary copies on high links";
        for (int l = 0; l < 4; l++) put(e, 3, l, neighbour_stub(edge_band, 1'b1));
        for (int l = 20; l < 23; l++) put(e, 3, l, plain_stub(2, 2));
        for (int l = 0; l < 2; l++) put(e, 4, l, neighbour_stub(edge_band, 1'b0));
        for (int l = 18; l < 24; l++) put(e, 4, l, plain_stub(2, 2));
        for (int l = 4; l < 6; l++) put(e, 5, l, neighbour_stub(edge_band, l[0]));
        for (int l = 10; l < 12; l++) put(e, 5, l, plain_stub(2, 2));
      end
      10: begin
        ev_note[e] = "twelve band copies and then primary ones";
        for (int c = 0; c < 12; c++) begin
          put(e, c, (5 * c) % num_links, neighbour_stub(edge_band, c[0]));
        end
        for (int c = 12; c < 14; c++) put(e, c, 23, plain_stub(2, 2));
        for (int l = 0; l < 3; l++) put(e, 14, l, neighbour_stub(edge_band, 1'b1));
        put(e, 14, 7, plain_stub(2, 2));
        for (int l = 0; l < 5; l++) put(e, 15, l, neighbour_stub(edge_band, 1'b0));
      end
      12: begin
        ev_note[e] = "band limit and then the budget";
        for (int c = 0; c < 16; c++) begin
          for (int l = 0; l < 3; l++) put(e, c, l, neighbour_stub(edge_band, 1'b1));
          for (int l = 12; l < 14; l++) put(e, c, l, plain_stub(2, 2));
        end
      end
      13: begin
        ev_note[e] = "upper-band flood, then a lower-band copy";
        for (int c = 0; c < 3; c++) begin
          for (int l = 0; l < 4; l++) put(e, c, l, neighbour_stub(edge_band, 1'b0));
        end
        put(e, 2, 4, neighbour_stub(edge_band, 1'b1));
      end
      14: begin
        ev_note[e] = "lower-band flood, then upper-band copies";
        for (int l = 0; l < 4; l++) put(e, 0, l, neighbour_stub(edge_band, 1'b1));
        put(e, 1, 9, neighbour_stub(edge_band, 1'b1));
        for (int c = 2; c < 5; c++) begin
          for (int l = 0; l < 2; l++) put(e, c, l, neighbour_stub(edge_band, 1'b0));
          for (int l = 2; l < 4; l++) put(e, c, l, neighbour_stub(edge_band, 1'b1));
        end
        put(e, 4, 20, plain_stub(2, 2));
      end
      16: begin
        ev_note[e] = "one primary, three lower-band and three upper-band copies";
        for (int l = 0; l < 3; l++) put(e, 3, l, neighbour_stub(edge_band, 1'b0));
        for (int l = 3; l < 6; l++) put(e, 3, l, neighbour_stub(edge_band, 1'b1));
        put(e, 3, 23, plain_stub(2, 2));
      end
      default: begin
        int density;
        density = (e % 3 == 0) ? 95 : (e % 3 == 1) ? 40 : 10;
        for (int c = 0; c < num_cycles; c++) begin
          for (int l = 0; l < num_links; l++) begin
            if (rnd_range(1, 100) <= density) put(e, c, l, random_stub(edge_band, z_band));
          end
        end
      end
    endcase
  endfunction

  // closed-form expectations, the copies of a cycle ranked primary, lower band, upper band
  function automatic void model_event(int e);
    int edge_band;
    int z_band;
    int cycle_copies[NM][3];
    int accepted[NM];
    int band_stored[NM][3];
    edge_band = ev_edge[e];
    z_band = ev_band[e];
    exp_unrouted[e] = 0;
    for (int m = 0; m < num_mems; m++) begin
      exp_count[e][m]  = 0;
      exp_port[e][m]   = 0;
      exp_budget[e][m] = 0;
      accepted[m]      = 0;
      for (int k = 0; k < 3; k++) band_stored[m][k] = 0;
    end
    for (int c = 0; c < num_cycles; c++) begin
      for (int m = 0; m < num_mems; m++) begin
        for (int k = 0; k < 3; k++) cycle_copies[m][k] = 0;
      end
      for (int pass = 0; pass < 3; pass++) begin
        for (int l = 0; l < num_links; l++) begin
          stub_word_t w;
          int k;
          int u;
          int regions[2];
          int phis[2];
          int nregions;
          int halves[2];
          int nhalves;
          if (!st_valid[e][c][l]) continue;
          w = st_stub[e][c][l];
          if (w.layer >= 6) begin
            if (pass == 0) exp_unrouted[e]++;
            continue;
          end
          k = int'(w.phi[16:14]);
          u = int'(w.phi[13:0]);
          regions[0] = k;
          phis[0]    = u;
          nregions   = 1;
          if (u < edge_band) begin
            regions[nregions] = (k + 7) % 8;
            phis[nregions]    = u + 16384;
            nregions++;
          end
          if (u >= 16384 - edge_band) begin
            regions[nregions] = (k + 1) % 8;
            phis[nregions]    = u - 16384;
            nregions++;
          end
          nhalves = 0;
          if (w.layer < 2) begin
            if (int'(w.z) < z_band) begin
              halves[nhalves] = 2 * int'(w.layer);
              nhalves++;
            end
            if (int'(w.z) >= -z_band) begin
              halves[nhalves] = 2 * int'(w.layer) + 1;
              nhalves++;
            end
          end else begin
            halves[0] = int'(w.layer) + 2;
            nhalves   = 1;
          end
          for (int i = 0; i < nregions; i++) begin
            int class_index;
            class_index = (i == 0) ? 0 : (phis[i] < 0) ? 1 : 2;
            if (class_index != pass) continue;
            for (int h = 0; h < nhalves; h++) begin
              int m;
              int free;
              int ports;
              stub_t d;
              if (regions[i] >= NR) continue;
              m              = 8 * regions[i] + halves[h];
              d.phi          = PhiStoredW'(phis[i]);
              d.z            = w.z;
              d.r            = w.r;
              d.bend         = w.bend;
              d.origin.link  = LinkW'(l);
              d.origin.cycle = CycleW'(c);
              d.primary      = (i == 0);
              free = (cycle_copies[m][0] < PortLimit) ? PortLimit - cycle_copies[m][0] : 0;
              case (class_index)
                0: ports = PortLimit;
                1: ports = (free + 1) / 2;
                default: ports = free / 2;
              endcase
              if (cycle_copies[m][class_index] >= ports) begin
                exp_port[e][m]++;
              end else if (accepted[m] >= MemDepth
                           || (class_index != 0 && band_stored[m][class_index] >= BandLimit)) begin
                exp_budget[e][m]++;
              end else begin
                exp_data[e][m][accepted[m]] = d;
                accepted[m]++;
                band_stored[m][class_index]++;
              end
              cycle_copies[m][class_index]++;
            end
          end
        end
      end
    end
    for (int m = 0; m < num_mems; m++) begin
      exp_count[e][m] = accepted[m];
      for (int a = 0; a < depth; a++) seen[e][m][a] = 1'b0;
    end
    counted[e]  = 1'b0;
    reported[e] = 1'b0;
  endfunction

  // drive and check
  int errors = 0;
  int writes = 0;

  function automatic void fail(string what);
    $display("FAIL %s", what);
    errors++;
    if (errors > 40) $fatal(1, "FAIL too many mismatches");
  endfunction

  function automatic int event_on_page(int page, int k);
    for (int e = 0; e < num_events; e++) begin
      if (ev_number[e] % 4 == page && k >= ev_window[e] && k < ev_window[e] + Deadline) return e;
    end
    return -1;
  endfunction

  // hand-counted results of the band cases in the L3 memory of region 2
  localparam int BandMemory = 8 * 2 + 4;

  function automatic void check_band_case(int e, int count, int port, int budget, int links[]);
    int m;
    m = BandMemory;
    if (exp_count[e][m] != count || exp_port[e][m] != port || exp_budget[e][m] != budget) begin
      fail($sformatf(
           "event %0d (%s): model stores %0d with port %0d budget %0d, want %0d %0d %0d",
           e,
           ev_note[e],
           exp_count[e][m],
           exp_port[e][m],
           exp_budget[e][m],
           count,
           port,
           budget
           ));
    end
    foreach (links[a]) begin
      if (links[a] >= 0 && int'(exp_data[e][m][a].origin.link) != links[a]) begin
        fail($sformatf(
             "event %0d (%s): model stores link %0d at address %0d, want link %0d",
             e,
             ev_note[e],
             exp_data[e][m][a].origin.link,
             a,
             links[a]
             ));
      end
    end
  endfunction

  task automatic drive(int k);
    win_route    = '0;
    replay_valid = '0;
    replay_cycle = CycleW'(rnd());
    for (int l = 0; l < num_links; l++) replay_stub[l] = {rnd(), rnd()};
    for (int e = 0; e < num_events; e++) begin
      int c;
      if (k == ev_window[e]) begin
        win_route.start       = 1'b1;
        win_route.desc.valid  = 1'b1;
        win_route.desc.number = EvtW'(ev_number[e]);
        win_route.desc.bank   = ev_bank[e];
        win_route.desc.tag    = rnd();
      end
      c = k - ev_window[e] - ReplayLatency;
      if (c >= 0 && c < SlotCycles) begin
        replay_cycle = CycleW'(c);
        for (int l = 0; l < num_links; l++) begin
          replay_valid[l] = st_valid[e][c][l];
          replay_stub[l]  = st_stub[e][c][l];
        end
      end
    end
  endtask

  task automatic check(int k);
    // writes
    for (int m = 0; m < num_mems; m++) begin
      for (int b = 0; b < num_banks; b++) begin
        int e;
        int a;
        if (!mem_wr[m][b].en) continue;
        writes++;
        e = event_on_page(int'(mem_wr_page), k);
        a = int'(mem_wr[m][b].row) * MemBanks + b;
        if (e < 0) begin
          fail($sformatf(
               "write to memory %0d bank %0d page %0d in cycle %0d outside a window",
               m,
               b,
               mem_wr_page,
               k
               ));
        end else if (a >= exp_count[e][m]) begin
          fail($sformatf(
               "event %0d (%s) memory %0d: write to address %0d, count %0d",
               e,
               ev_note[e],
               m,
               a,
               exp_count[e][m]
               ));
        end else if (seen[e][m][a]) begin
          fail($sformatf("event %0d memory %0d: address %0d written twice", e, m, a));
        end else begin
          seen[e][m][a] = 1'b1;
          if (mem_wr[m][b].data !== exp_data[e][m][a]) begin
            fail($sformatf(
                 "event %0d (%s) memory %0d address %0d: data %h, want %h",
                 e,
                 ev_note[e],
                 m,
                 a,
                 mem_wr[m][b].data,
                 exp_data[e][m][a]
                 ));
          end
        end
      end
    end

    // final counts
    if (mem_cnt_valid) begin
      int e;
      e = event_on_page(int'(mem_wr_page), k);
      if (e < 0) begin
        fail($sformatf("counts in cycle %0d outside a window", k));
      end else begin
        counted[e] = 1'b1;
        for (int m = 0; m < num_mems; m++) begin
          if (int'(mem_cnt[m]) != exp_count[e][m]) begin
            fail($sformatf(
                 "event %0d (%s) memory %0d: count %0d, want %0d",
                 e,
                 ev_note[e],
                 m,
                 mem_cnt[m],
                 exp_count[e][m]
                 ));
          end
          for (int a = 0; a < exp_count[e][m]; a++) begin
            if (!seen[e][m][a]) begin
              fail($sformatf(
                   "event %0d (%s) memory %0d: address %0d never written", e, ev_note[e], m, a));
            end
          end
        end
      end
    end

    // report
    if (rpt_valid) begin
      int e;
      e = -1;
      for (int i = num_events - 1; i >= 0; i--) begin
        if (!reported[i] && k > ev_window[i] && k < ev_window[i] + Deadline) e = i;
      end
      if (e < 0) begin
        fail($sformatf("report in cycle %0d outside a window", k));
      end else begin
        reported[e] = 1'b1;
        if (!counted[e]) fail($sformatf("event %0d reported before its counts", e));
        if (int'(rpt_event) != ev_number[e] % 256) begin
          fail($sformatf("report event %0d, want %0d", rpt_event, ev_number[e]));
        end
        if (int'(rpt_unrouted) != exp_unrouted[e]) begin
          fail(
              $sformatf(
              "event %0d (%s): unrouted %0d, want %0d", e, ev_note[e], rpt_unrouted, exp_unrouted[e]
              ));
        end
        for (int m = 0; m < num_mems; m++) begin
          if (int'(rpt_port_trunc[m]) != exp_port[e][m]
              || int'(rpt_budget_trunc[m]) != exp_budget[e][m]) begin
            fail($sformatf(
                 "event %0d (%s) memory %0d: port %0d budget %0d, want %0d %0d",
                 e,
                 ev_note[e],
                 m,
                 rpt_port_trunc[m],
                 rpt_budget_trunc[m],
                 exp_port[e][m],
                 exp_budget[e][m]
                 ));
          end
        end
      end
    end
  endtask

  initial begin
    int last;
    int slot;
    int copies;
    int port;
    int budget;

    // bank 0 keeps the defaults, bank 1 runs at the widest bands and then at none
    cfg[0] = gct_const_pkg::DefaultConsts;
    cfg[1] = gct_const_pkg::DefaultConsts;
    cfg[1].edge_band = '1;
    cfg[1].z_band = '1;

    slot = 0;
    for (int e = 0; e < num_events; e++) begin
      if (e % 7 == 6) slot += 2;
      ev_window[e] = FirstWindow + slot * SlotCycles;
      ev_number[e] = slot + 250;
      ev_bank[e]   = e % 4 == 3;
      if (ev_bank[e]) begin
        ev_edge[e] = (e < NumEvents / 2) ? (1 << (PhiLocalW - 1)) - 1 : 0;
        ev_band[e] = (e < NumEvents / 2) ? (1 << (ZW - 1)) - 1 : 0;
      end else begin
        ev_edge[e] = int'(cfg[0].edge_band);
        ev_band[e] = int'(cfg[0].z_band);
      end
      plan_event(e);
      model_event(e);
      slot++;
    end
    last = ev_window[NumEvents-1] + Deadline + 8;

    check_band_case(13, 5, 6, 2, '{-1, -1, -1, -1, 4});
    check_band_case(16, 4, 3, 0, '{23, 3, 4, 0});

    drive(-1);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    for (int k = 0; k <= last; k++) begin
      @(negedge clk);
      check(k);
      // bank 1 changes between its last wide-z_band event and its first zero-z_band event
      if (k == ev_window[NumEvents/2] - 4) begin
        cfg[1].edge_band = '0;
        cfg[1].z_band = '0;
      end
      drive(k);
    end

    copies = 0;
    port   = 0;
    budget = 0;
    for (int e = 0; e < num_events; e++) begin
      if (!counted[e] || !reported[e]) fail($sformatf("event %0d: counts or report missing", e));
      for (int m = 0; m < num_mems; m++) begin
        copies += exp_count[e][m];
        port += exp_port[e][m];
        budget += exp_budget[e][m];
      end
    end
    if (copies != writes) fail($sformatf("%0d writes seen, %0d expected", writes, copies));
    if (errors != 0) $fatal(1, "FAIL %0d mismatches", errors);
    $display("PASS router: %0d events, %0d writes, %0d port and %0d budget truncations", NumEvents,
             writes, port, budget);
    $finish;
  end

  initial begin
    repeat (NumEvents * 3 * SlotCycles + 1000) @(posedge clk);
    $fatal(1, "FAIL watchdog");
  end

endmodule
