module tb_dup
  import gct_pkg::*;
#(
    parameter int unsigned Types = NumSeedTypes,
    // the fitted tracks of the displaced build, which carry d0
    parameter bit FitD0 = 1'b0
);

  localparam int unsigned Regions = 8;
  localparam int unsigned NumSlots = ThreadsPerLane;
  localparam int unsigned NumTracks = Regions * NumSlots;
  localparam int unsigned NumDirected = 12;
  localparam int unsigned NumRandom = 200;
  localparam int unsigned NumEvents = NumDirected + NumRandom;
  localparam int unsigned FirstStart = 20;
  localparam int unsigned KeepDeadline = 80;
  // the formatter takes the previous event's mask at its window start, 16 cycles into this window
  localparam int unsigned FormatTake = WinFormat - WinDup - SlotCycles;
  localparam int unsigned Watchdog = FirstStart + SlotCycles * (NumEvents + 4);

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // dut
  win_t                         win;
  fit_rd_t                      ft_rd      [Regions];
  // the bench side holds the records of the displaced build, and the prompt build drops d0
  fitted5_t                     ft_rd_data [Regions];
  logic                         keep_valid;
  logic    [          EvtW-1:0] keep_event;
  logic    [ThreadsPerLane-1:0] keep       [Regions];
  logic                         rpt_valid;
  logic    [          EvtW-1:0] rpt_event;
  logic    [               6:0] rpt_removed[Regions];

  if (FitD0) begin : g_dut
    // the displaced build passes its records between units as vectors of their width
    typedef logic [$bits(fitted5_t)-1:0] track_vec_t;

    track_vec_t track[Regions];

    always_comb begin
      for (int r = 0; r < Regions; r++) begin
        track[r] = ft_rd_data[r];
      end
    end

    gct_dup #(
        .NumRegions(Regions),
        .fit_out_t (track_vec_t)
    ) u_dut (
        .clk_i        (clk),
        .rst_ni       (rst_n),
        .win_dup_i    (win),
        .ft_rd_o      (ft_rd),
        .ft_rd_data_i (track),
        .keep_valid_o (keep_valid),
        .keep_event_o (keep_event),
        .keep_o       (keep),
        .rpt_valid_o  (rpt_valid),
        .rpt_event_o  (rpt_event),
        .rpt_removed_o(rpt_removed)
    );
  end else begin : g_dut
    fitted_t track[Regions];

    always_comb begin
      for (int r = 0; r < Regions; r++) begin
        track[r] = '{
            valid: ft_rd_data[r].valid,
            cid: ft_rd_data[r].cid,
            par: '{
                rinv: ft_rd_data[r].par.rinv,
                phi0: ft_rd_data[r].par.phi0,
                tanl: ft_rd_data[r].par.tanl,
                z0: ft_rd_data[r].par.z0
            },
            chi2: ft_rd_data[r].chi2,
            chi2_layer: ft_rd_data[r].chi2_layer,
            hit: ft_rd_data[r].hit,
            origin: ft_rd_data[r].origin
        };
      end
    end

    gct_dup #(
        .NumRegions(Regions)
    ) u_dut (
        .clk_i        (clk),
        .rst_ni       (rst_n),
        .win_dup_i    (win),
        .ft_rd_o      (ft_rd),
        .ft_rd_data_i (track),
        .keep_valid_o (keep_valid),
        .keep_event_o (keep_event),
        .keep_o       (keep),
        .rpt_valid_o  (rpt_valid),
        .rpt_event_o  (rpt_event),
        .rpt_removed_o(rpt_removed)
    );
  end

  // loop bounds held in variables, so the simulator build does not unroll the model
  int      n_regions = Regions;
  int      n_slots = NumSlots;
  int      n_tracks = NumTracks;
  int      n_events = NumEvents;
  int      n_layers = NumLayers;

  fitted5_t ev_track             [NumEvents] [NumTracks];
  bit      exp_keep             [NumEvents] [NumTracks];
  int      exp_removed          [NumEvents] [  Regions];
  bit      seen_keep            [NumEvents] [NumTracks];
  // events whose lanes hold the tracks of an earlier event in other slots
  int      shuffled_from        [NumEvents];
  int      shuffle              [NumEvents] [NumTracks];

  int      errors = 0;
  int      neighbour_removed = 0;
  int      distant_kept = 0;

  task automatic fail(input string what);
    $display("FAIL %s", what);
    errors++;
    $fatal(1, "FAIL %s", what);
  endtask

  function automatic int at(input int lane, input int slot);
    return lane * NumSlots + slot;
  endfunction

  function automatic int number_of(input int e);
    return (e + 250) % 256;
  endfunction

  // track building, origins of the hit layers drawn from key
  function automatic fitted5_t make_track(input int lane, input int stype, input int index,
                                         input int chi2, input logic [5:0] hit, input int key);
    fitted5_t track;
    track = '0;
    track.valid = 1'b1;
    track.cid.region = RegionW'(lane);
    track.cid.stype = TypeW'(stype);
    track.cid.index = SeedIdxW'(index);
    track.par.rinv = 18'($urandom());
    track.par.d0 = FitD0 ? D0W'($urandom()) : '0;
    track.chi2 = Chi2W'(chi2);
    track.hit = hit;
    for (int l = 0; l < n_layers; l++) begin
      track.chi2_layer[l] = 12'($urandom());
      track.origin[l] = hit[l] ? origin_t'(12'(key * 37 + l * 5)) : origin_t'(12'($urandom()));
    end
    return track;
  endfunction

  // removal rule in closed form
  function automatic int shared_stubs(input fitted5_t a, input fitted5_t b);
    int n;
    n = 0;
    for (int l = 0; l < n_layers; l++) begin
      if (a.hit[l] && b.hit[l] && a.origin[l] == b.origin[l]) begin
        n++;
      end
    end
    return n;
  endfunction

  function automatic bit beats(input fitted5_t b, input fitted5_t a);
    int b_layers;
    int a_layers;
    b_layers = $countones(b.hit);
    a_layers = $countones(a.hit);
    return b_layers > a_layers || (b_layers == a_layers && b.chi2 < a.chi2)
        || (b_layers == a_layers && b.chi2 == a.chi2 && b.cid < a.cid);
  endfunction

  // region distance around the ring, 1 for neighbours
  function automatic int distance(input int ra, input int rb);
    int d;
    d = (ra - rb + n_regions) % n_regions;
    return d < n_regions - d ? d : n_regions - d;
  endfunction

  task automatic expect_event(input int e);
    for (int r = 0; r < n_regions; r++) begin
      exp_removed[e][r] = 0;
    end
    for (int a = 0; a < n_tracks; a++) begin
      bit by_own;
      bit by_neighbour;
      bit by_distant;
      fitted5_t ta;
      ta = ev_track[e][a];
      by_own = 1'b0;
      by_neighbour = 1'b0;
      by_distant = 1'b0;
      for (int b = 0; b < n_tracks; b++) begin
        fitted5_t tb;
        tb = ev_track[e][b];
        if (b != a && ta.valid && tb.valid && shared_stubs(ta, tb) >= 2 && beats(tb, ta)) begin
          case (distance(a / NumSlots, b / NumSlots))
            0: by_own = 1'b1;
            1: by_neighbour = 1'b1;
            default: by_distant = 1'b1;
          endcase
        end
      end
      exp_keep[e][a] = ta.valid && !by_own && !by_neighbour;
      if (ta.valid && (by_own || by_neighbour)) begin
        exp_removed[e][a/NumSlots]++;
      end
      neighbour_removed += int'(by_neighbour && !by_own);
      distant_kept += int'(exp_keep[e][a] && by_distant);
    end
  endtask

  task automatic share(input int e, input int to, input int from, input int layer);
    ev_track[e][to].origin[layer] = ev_track[e][from].origin[layer];
  endtask

  task automatic build_directed();
    // event 0 is empty, with junk in the invalid slots

    // event 1: a boundary track seen by two regions, one copy with a sixth layer across 2/3,
    // with a smaller chi-square across 7/0, and the same pair in one lane
    ev_track[1][at(2, 4)]  = make_track(2, 0, 3, 300, 6'b011111, 1);
    ev_track[1][at(3, 9)]  = make_track(3, 5, 0, 120, 6'b111111, 1);
    ev_track[1][at(7, 11)] = make_track(7, 1, 2, 250, 6'b111110, 2);
    ev_track[1][at(0, 0)]  = make_track(0, 1, 2, 90, 6'b111110, 2);
    ev_track[1][at(6, 0)]  = make_track(6, 0, 3, 300, 6'b011111, 3);
    ev_track[1][at(6, 7)]  = make_track(6, 5, 0, 120, 6'b111111, 3);

    // event 2: equal layers and chi-square, the smaller canonical id wins within a lane and
    // across 5/6
    ev_track[2][at(1, 2)]  = make_track(1, 1, 3, 400, 6'b000111, 4);
    ev_track[2][at(1, 5)]  = make_track(1, 0, 9, 400, 6'b001110, 4);
    ev_track[2][at(4, 0)]  = make_track(4, 2, 1, 77, 6'b110011, 5);
    ev_track[2][at(4, 1)]  = make_track(4, 2, 0, 77, 6'b110011, 5);
    ev_track[2][at(5, 3)]  = make_track(5, 0, 0, 500, 6'b111111, 6);
    ev_track[2][at(6, 3)]  = make_track(6, 0, 0, 500, 6'b111111, 6);
    ev_track[2][at(0, 6)]  = make_track(0, 0, 0, 201, 6'b001111, 7);
    ev_track[2][at(0, 7)]  = make_track(0, 7, 15, 200, 6'b001111, 7);
    ev_track[2][at(7, 10)] = make_track(7, 3, 3, 60, 6'b011011, 8);
    ev_track[2][at(7, 1)]  = make_track(7, 3, 4, 60, 6'b011011, 8);

    // event 3: exactly one and exactly two shared stubs, a hit in one track only, an empty slot
    ev_track[3][at(0, 0)]  = make_track(0, 0, 0, 10, 6'b000111, 9);
    ev_track[3][at(0, 1)]  = make_track(0, 0, 1, 20, 6'b111001, 9);
    ev_track[3][at(1, 0)]  = make_track(1, 0, 0, 10, 6'b001111, 10);
    ev_track[3][at(1, 1)]  = make_track(1, 0, 1, 20, 6'b110011, 10);
    ev_track[3][at(2, 3)]  = make_track(2, 1, 4, 10, 6'b000011, 11);
    ev_track[3][at(2, 8)]  = make_track(2, 1, 5, 5, 6'b000101, 11);
    share(3, at(2, 3), at(2, 8), 2);
    ev_track[3][at(7, 6)] = make_track(7, 0, 6, 1, 6'b000111, 12);
    ev_track[3][at(7, 6)].valid = 1'b0;
    ev_track[3][at(7, 7)] = make_track(7, 0, 7, 2, 6'b000111, 12);

    // event 4: chains a beats b and b beats c, with a and c sharing one stub, in three slot
    // orders, and a chain whose first link crosses 0/1
    for (int v = 0; v < 4; v++) begin
      int lane[3];
      int slot[3];
      case (v)
        0: begin
          lane = '{3, 3, 3};
          slot = '{0, 5, 9};
        end
        1: begin
          lane = '{5, 5, 5};
          slot = '{9, 5, 0};
        end
        2: begin
          lane = '{6, 6, 6};
          slot = '{2, 0, 1};
        end
        default: begin
          lane = '{0, 1, 1};
          slot = '{4, 4, 8};
        end
      endcase
      ev_track[4][at(lane[0], slot[0])] = make_track(lane[0], 0, 0, 100, 6'b001111, 13 + v);
      ev_track[4][at(lane[1], slot[1])] = make_track(lane[1], 0, 1, 200, 6'b001111, 13 + v);
      ev_track[4][at(lane[1], slot[1])].origin[2] = origin_t'(12'hF01 + 12'(v));
      ev_track[4][at(lane[1], slot[1])].origin[3] = origin_t'(12'hF11 + 12'(v));
      ev_track[4][at(lane[2], slot[2])] = make_track(lane[2], 0, 2, 300, 6'b001111, 20 + v);
      share(4, at(lane[2], slot[2]), at(lane[0], slot[0]), 0);
      share(4, at(lane[2], slot[2]), at(lane[1], slot[1]), 2);
      share(4, at(lane[2], slot[2]), at(lane[1], slot[1]), 3);
    end
    // three tracks on the same six stubs, only the best stays
    ev_track[4][at(7, 8)] = make_track(7, 2, 0, 30, 6'b111111, 24);
    ev_track[4][at(7, 2)] = make_track(7, 2, 1, 10, 6'b111111, 24);
    ev_track[4][at(7, 5)] = make_track(7, 2, 2, 20, 6'b111111, 24);

    // event 5: all 96 tracks on the same stubs, chi-square falling with the track number, so
    // that the last track of lane 7 alone stays
    for (int t = 0; t < n_tracks; t++) begin
      ev_track[5][t] = make_track(t / NumSlots, t % Types, t % NumSlots, 1000 - t, 6'b111111, 25);
    end

    // event 6: all 96 tracks on the same stubs with the same chi-square, so that the smallest
    // id of lane 0 alone stays
    for (int t = 0; t < n_tracks; t++) begin
      ev_track[6][t] = make_track(t / NumSlots, (t * 3) % Types, (t * 5) % 16, 777, 6'b011110, 26);
    end

    // events 7 to 9: full lanes sharing two to four stubs of a few roads, then the same tracks
    // in other slots
    for (int e = 7; e < 9; e++) begin
      for (int t = 0; t < n_tracks; t++) begin
        ev_track[e][t] = make_track(
            t / NumSlots,
            int'($urandom_range(
                0, Types - 1
            )),
            int'($urandom_range(
                0, 15
            )),
            int'($urandom_range(
                0, 8
            )),
            6'b111111,
            int'($urandom_range(
                0, 2))
        );
        for (int l = 0; l < n_layers; l++) begin
          if ($urandom_range(0, 2) == 0) begin
            ev_track[e][t].origin[l] = origin_t'(12'($urandom()));
          end
        end
      end
    end

    // event 10: neighbours sharing exactly two stubs, decided by layers across 2/3 and 4/5, by
    // chi-square across 1/2 and 6/7, and by region across 3/4 and 7/0
    ev_track[10][at(2, 5)]  = make_track(2, 0, 1, 50, 6'b000111, 30);
    ev_track[10][at(3, 0)]  = make_track(3, 1, 0, 300, 6'b111110, 30);
    ev_track[10][at(4, 11)] = make_track(4, 0, 0, 900, 6'b111111, 31);
    ev_track[10][at(5, 2)]  = make_track(5, 0, 0, 10, 6'b100001, 31);
    ev_track[10][at(1, 3)]  = make_track(1, 0, 0, 80, 6'b001111, 32);
    ev_track[10][at(2, 9)]  = make_track(2, 0, 0, 70, 6'b110011, 32);
    ev_track[10][at(6, 0)]  = make_track(6, 3, 7, 40, 6'b011110, 33);
    ev_track[10][at(7, 0)]  = make_track(7, 0, 0, 41, 6'b110011, 33);
    ev_track[10][at(3, 6)]  = make_track(3, 2, 5, 60, 6'b111100, 34);
    ev_track[10][at(4, 6)]  = make_track(4, 0, 0, 60, 6'b110011, 34);
    ev_track[10][at(7, 4)]  = make_track(7, 0, 0, 60, 6'b001111, 35);
    ev_track[10][at(0, 10)] = make_track(0, Types - 1, 15, 60, 6'b111100, 35);

    // event 11: regions two apart share stubs and both stay, across 1/3 and 6/0, and a chain
    // over 4/5/6 in which the track of region 5 removes that of 4 and is removed by that of 6
    ev_track[11][at(1, 0)] = make_track(1, 0, 0, 10, 6'b111111, 40);
    ev_track[11][at(3, 0)] = make_track(3, 0, 0, 20, 6'b111111, 40);
    ev_track[11][at(6, 2)] = make_track(6, 0, 0, 5, 6'b111111, 41);
    ev_track[11][at(0, 2)] = make_track(0, 0, 0, 50, 6'b111111, 41);
    ev_track[11][at(4, 1)] = make_track(4, 0, 0, 30, 6'b111111, 42);
    ev_track[11][at(5, 1)] = make_track(5, 0, 0, 20, 6'b111111, 42);
    ev_track[11][at(6, 5)] = make_track(6, 0, 0, 10, 6'b111111, 42);
  endtask

  // random events, with origins from a small set so that pairs share stubs within and across
  // regions, and chi-squares from a small range so that ties occur
  task automatic build_random(input int e);
    int valid_share;
    valid_share = (e % 3 == 0) ? 100 : int'($urandom_range(20, 90));
    for (int t = 0; t < n_tracks; t++) begin
      if ($urandom_range(1, 100) <= valid_share) begin
        ev_track[e][t] = make_track(
            t / NumSlots,
            int'($urandom_range(
                0, Types - 1
            )),
            int'($urandom_range(
                0, 15
            )),
            int'($urandom_range(
                0, 40
            )),
            6'($urandom_range(
                1, 63
            )),
            0
        );
        for (int l = 0; l < n_layers; l++) begin
          ev_track[e][t].origin[l] = origin_t'(12'($urandom_range(0, 3)));
        end
      end
    end
  endtask

  // event e as the tracks of event from, each lane in a random slot order
  task automatic build_shuffled(input int e, input int from);
    shuffled_from[e] = from;
    for (int r = 0; r < n_regions; r++) begin
      int order[NumSlots];
      for (int k = 0; k < n_slots; k++) begin
        order[k] = k;
      end
      for (int k = n_slots - 1; k > 0; k--) begin
        int j;
        int swap;
        j = int'($urandom_range(0, k));
        swap = order[k];
        order[k] = order[j];
        order[j] = swap;
      end
      for (int k = 0; k < n_slots; k++) begin
        shuffle[e][at(r, order[k])]  = at(r, k);
        ev_track[e][at(r, order[k])] = ev_track[from][at(r, k)];
      end
    end
  endtask

  task automatic build_events();
    for (int e = 0; e < n_events; e++) begin
      shuffled_from[e] = -1;
      for (int t = 0; t < n_tracks; t++) begin
        ev_track[e][t] = '0;
        ev_track[e][t].chi2 = Chi2W'($urandom());
        ev_track[e][t].cid = cid_t'($urandom());
        ev_track[e][t].hit = 6'($urandom());
        ev_track[e][t].origin = (NumLayers * $bits(origin_t))
            '({$urandom(), $urandom(), $urandom()});
      end
    end
    build_directed();
    build_shuffled(9, 8);
    for (int e = NumDirected; e < n_events; e++) begin
      if (e % 4 == 3) begin
        build_shuffled(e, e - 1);
      end else begin
        build_random(e);
      end
    end
  endtask

  // directed outcomes, written out by hand as a second check of the closed form
  task automatic check_directed();
    int keep_list[$];
    int drop_list[$];

    keep_list = '{at(3, 9), at(0, 0), at(6, 7)};
    drop_list = '{at(2, 4), at(7, 11), at(6, 0)};
    check_list(1, keep_list, drop_list);

    keep_list = '{at(1, 5), at(4, 1), at(5, 3), at(0, 7), at(7, 10)};
    drop_list = '{at(1, 2), at(4, 0), at(6, 3), at(0, 6), at(7, 1)};
    check_list(2, keep_list, drop_list);

    keep_list = '{at(0, 0), at(0, 1), at(1, 0), at(2, 3), at(2, 8), at(7, 7)};
    drop_list = '{at(1, 1), at(7, 6)};
    check_list(3, keep_list, drop_list);

    keep_list = '{at(3, 0), at(5, 9), at(6, 2), at(0, 4), at(7, 2)};
    drop_list = '{
        at(3, 5),
        at(3, 9),
        at(5, 5),
        at(5, 0),
        at(6, 0),
        at(6, 1),
        at(1, 4),
        at(1, 8),
        at(7, 8),
        at(7, 5)
    };
    check_list(4, keep_list, drop_list);

    for (int t = 0; t < n_tracks; t++) begin
      if (exp_keep[5][t] != (t == NumTracks - 1) || exp_keep[6][t] != (t == 0)) begin
        fail($sformatf("closed form of events 5 and 6 at track %0d", t));
      end
    end
    for (int r = 0; r < n_regions; r++) begin
      if (exp_removed[5][r] != NumSlots - int'(r == Regions - 1)
          || exp_removed[6][r] != NumSlots - int'(r == 0)) begin
        fail($sformatf("closed form of events 5 and 6 in region %0d", r));
      end
    end

    keep_list = '{at(3, 0), at(4, 11), at(2, 9), at(6, 0), at(3, 6), at(0, 10)};
    drop_list = '{at(2, 5), at(5, 2), at(1, 3), at(7, 0), at(4, 6), at(7, 4)};
    check_list(10, keep_list, drop_list);

    keep_list = '{at(1, 0), at(3, 0), at(6, 2), at(0, 2), at(6, 5)};
    drop_list = '{at(4, 1), at(5, 1)};
    check_list(11, keep_list, drop_list);
  endtask

  task automatic check_list(input int e, input int keep_list[$], input int drop_list[$]);
    int kept;
    kept = 0;
    foreach (keep_list[i]) begin
      if (!exp_keep[e][keep_list[i]]) begin
        fail($sformatf("closed form of event %0d drops track %0d", e, keep_list[i]));
      end
    end
    foreach (drop_list[i]) begin
      if (exp_keep[e][drop_list[i]]) begin
        fail($sformatf("closed form of event %0d keeps track %0d", e, drop_list[i]));
      end
    end
    for (int t = 0; t < n_tracks; t++) begin
      kept += int'(exp_keep[e][t]);
    end
    if (kept != keep_list.size()) begin
      fail($sformatf("closed form of event %0d keeps %0d tracks", e, kept));
    end
  endtask

  // fitted-track buffer model, four pages, read latency two
  fitted5_t                      ftbuf            [          4] [NumTracks];
  fit_rd_t                      rd_pipe          [ReadLatency] [  Regions];

  int                           cycle = 0;
  int                           start_cycle      [  NumEvents];
  int                           reported         [  NumEvents];
  int                           keep_offset = -1;
  logic    [ThreadsPerLane-1:0] keep_last        [    Regions];
  logic    [          EvtW-1:0] keep_event_last;
  bit                           keep_seen = 1'b0;

  always @(negedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      fail("watchdog");
    end
  end

  task automatic check_keep(input int ke);
    reported[ke]++;
    for (int t = 0; t < n_tracks; t++) begin
      seen_keep[ke][t] = keep[t/NumSlots][t%NumSlots];
      if (keep[t/NumSlots][t%NumSlots] != exp_keep[ke][t]) begin
        fail($sformatf(
             "event %0d lane %0d slot %0d keep %0d, expected %0d",
             ke,
             t / NumSlots,
             t % NumSlots,
             keep[t/NumSlots][t%NumSlots],
             exp_keep[ke][t]
             ));
      end
    end
    for (int r = 0; r < n_regions; r++) begin
      if (int'(rpt_removed[r]) != exp_removed[ke][r]) begin
        fail($sformatf(
             "event %0d region %0d removed %0d, expected %0d",
             ke,
             r,
             rpt_removed[r],
             exp_removed[ke][r]
             ));
      end
    end
    if (shuffled_from[ke] >= 0) begin
      for (int t = 0; t < n_tracks; t++) begin
        if (seen_keep[ke][t] != seen_keep[shuffled_from[ke]][shuffle[ke][t]]) begin
          fail($sformatf("event %0d keeps track %0d unlike event %0d", ke, t, shuffled_from[ke]));
        end
      end
    end
  endtask

  initial begin
    int e;
    build_events();
    for (int i = 0; i < n_events; i++) begin
      expect_event(i);
      start_cycle[i] = FirstStart + SlotCycles * i;
      reported[i] = 0;
    end
    check_directed();
    win = '0;
    for (int r = 0; r < n_regions; r++) begin
      ft_rd_data[r] = '0;
      rd_pipe[0][r] = '0;
      rd_pipe[1][r] = '0;
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    e = 0;
    while (cycle < FirstStart + SlotCycles * NumEvents + KeepDeadline) begin
      @(negedge clk);

      // read data
      for (int r = 0; r < n_regions; r++) begin
        fit_rd_t rd;
        rd = rd_pipe[1][r];
        ft_rd_data[r] = rd.valid ? ftbuf[rd.page][at(r, int'(rd.slot))] : fitted5_t'($urandom());
        rd_pipe[1][r] = rd_pipe[0][r];
        rd_pipe[0][r] = ft_rd[r];
        if (ft_rd[r].valid && 32'(ft_rd[r].slot) >= NumSlots) begin
          fail("fitted-track read beyond the lane");
        end
      end

      // keep mask holds between pulses
      if (keep_seen && !keep_valid) begin
        for (int r = 0; r < n_regions; r++) begin
          if (keep[r] != keep_last[r] || keep_event != keep_event_last) begin
            fail($sformatf("keep mask changed without a pulse in cycle %0d", cycle));
          end
        end
      end

      if (keep_valid != rpt_valid || (keep_valid && keep_event != rpt_event)) begin
        fail("keep pulse and report differ");
      end

      // a pulse lands after the formatter took the previous mask and before the deadline
      if (keep_valid) begin
        int ke;
        ke = -1;
        for (int i = 0; i < n_events; i++) begin
          if (int'(keep_event) == number_of(
                  i
              ) && cycle > start_cycle[i] + FormatTake + 1 &&
                  cycle < start_cycle[i] + KeepDeadline) begin
            ke = i;
          end
        end
        if (ke < 0) begin
          fail($sformatf("keep of event %0d in cycle %0d out of its window", keep_event, cycle));
        end else begin
          check_keep(ke);
          keep_offset = cycle - start_cycle[ke];
        end
        keep_last = keep;
        keep_event_last = keep_event;
        keep_seen = 1'b1;
      end

      for (int i = 0; i < n_events; i++) begin
        if (cycle == start_cycle[i] + KeepDeadline && reported[i] != 1) begin
          fail($sformatf("event %0d reported %0d times", i, reported[i]));
        end
      end

      // window starts
      win = '0;
      if (e < n_events && cycle == start_cycle[e] - 1) begin
        for (int t = 0; t < n_tracks; t++) begin
          ftbuf[number_of(e)%4][t] = ev_track[e][t];
        end
      end
      if (e < n_events && cycle == start_cycle[e]) begin
        win.start = 1'b1;
        win.desc.valid = 1'b1;
        win.desc.number = EvtW'(number_of(e));
        e++;
      end
    end

    if (errors == 0) begin
      int removed;
      removed = 0;
      for (int i = 0; i < n_events; i++) begin
        for (int r = 0; r < n_regions; r++) begin
          removed += exp_removed[i][r];
        end
      end
      $display(
          "PASS dup: %0d types, %0d events, %0d removed, %0d by a neighbour alone, %0d kept but beaten further away, keep at W+%0d",
          Types, NumEvents, removed, neighbour_removed, distant_kept, keep_offset);
    end
    $finish;
  end

endmodule
