module tb_dup;
  import gct_pkg::*;

  localparam int unsigned Regions = 8;
  localparam int unsigned NumSlots = ThreadsPerLane;
  localparam int unsigned NumTracks = Regions * NumSlots;
  localparam int unsigned NumEvents = 20;
  localparam int unsigned FirstStart = 20;
  localparam int unsigned KeepDeadline = 80;
  localparam int unsigned Watchdog = FirstStart + SlotCycles * (NumEvents + 4);

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // dut
  win_t                         win;
  fit_rd_t                      ft_rd      [Regions];
  fitted_t                      ft_rd_data [Regions];
  logic                         keep_valid;
  logic    [          EvtW-1:0] keep_event;
  logic    [ThreadsPerLane-1:0] keep       [Regions];
  logic                         rpt_valid;
  logic    [          EvtW-1:0] rpt_event;
  logic    [               6:0] rpt_removed[Regions];

  gct_dup #(
      .NumRegions(Regions)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .win_dup_i    (win),
      .ft_rd_o      (ft_rd),
      .ft_rd_data_i (ft_rd_data),
      .keep_valid_o (keep_valid),
      .keep_event_o (keep_event),
      .keep_o       (keep),
      .rpt_valid_o  (rpt_valid),
      .rpt_event_o  (rpt_event),
      .rpt_removed_o(rpt_removed)
  );

  // loop bounds held in variables, so the simulator build does not unroll the model
  int      n_regions = Regions;
  int      n_slots = NumSlots;
  int      n_tracks = NumTracks;
  int      n_events = NumEvents;
  int      n_layers = NumLayers;

  fitted_t ev_track             [NumEvents][NumTracks];
  bit      exp_keep             [NumEvents][NumTracks];
  int      exp_removed          [NumEvents][  Regions];

  int      errors = 0;

  task automatic fail(input string what);
    $display("FAIL %s", what);
    errors++;
    $fatal(1, "FAIL %s", what);
  endtask

  // track building
  function automatic fitted_t make_track(input int lane, input int stype, input int index,
                                         input int chi2, input logic [5:0] hit, input int key);
    fitted_t track;
    track = '0;
    track.valid = 1'b1;
    track.cid.region = RegionW'(lane);
    track.cid.stype = TypeW'(stype);
    track.cid.index = SeedIdxW'(index);
    track.par.rinv = 18'($urandom());
    track.chi2 = Chi2W'(chi2);
    track.hit = hit;
    for (int l = 0; l < n_layers; l++) begin
      track.chi2_layer[l] = 12'($urandom());
      track.origin[l] = hit[l] ? origin_t'(12'(key * 37 + l * 5)) : origin_t'(12'($urandom()));
    end
    return track;
  endfunction

  // closed-form removal rule
  function automatic int shared_stubs(input fitted_t a, input fitted_t b);
    int n;
    n = 0;
    for (int l = 0; l < n_layers; l++) begin
      if (a.hit[l] && b.hit[l] && a.origin[l] == b.origin[l]) begin
        n++;
      end
    end
    return n;
  endfunction

  task automatic expect_event(input int e);
    for (int r = 0; r < n_regions; r++) begin
      exp_removed[e][r] = 0;
    end
    for (int a = 0; a < n_tracks; a++) begin
      bit removed;
      fitted_t ta;
      ta = ev_track[e][a];
      removed = 1'b0;
      for (int b = 0; b < n_tracks; b++) begin
        fitted_t tb;
        tb = ev_track[e][b];
        if (b != a && ta.valid && tb.valid && shared_stubs(
                ta, tb
            ) >= 2 && (tb.chi2 < ta.chi2 || (tb.chi2 == ta.chi2 && tb.cid < ta.cid))) begin
          removed = 1'b1;
        end
      end
      exp_keep[e][a] = ta.valid && !removed;
      if (removed) begin
        exp_removed[e][a/NumSlots]++;
      end
    end
  endtask

  function automatic int number_of(input int e);
    return (e + 250) % 256;
  endfunction

  function automatic int at(input int lane, input int slot);
    return lane * NumSlots + slot;
  endfunction

  task automatic build_events();
    for (int e = 0; e < n_events; e++) begin
      for (int t = 0; t < n_tracks; t++) begin
        ev_track[e][t] = '0;
        ev_track[e][t].chi2 = Chi2W'($urandom());
        ev_track[e][t].cid = cid_t'($urandom());
      end
    end

    // event 0 is empty, with junk in the invalid slots

    // event 1: equal chi-square, the smaller canonical id wins
    ev_track[1][at(5, 3)] = make_track(5, 0, 2, 400, 6'b001111, 1);
    ev_track[1][at(2, 7)] = make_track(2, 1, 9, 400, 6'b000111, 1);
    ev_track[1][at(2, 8)] = make_track(2, 0, 9, 400, 6'b000111, 2);
    ev_track[1][at(2, 9)] = make_track(2, 0, 8, 400, 6'b000110, 2);
    ev_track[1][at(0, 0)] = make_track(0, 1, 15, 401, 6'b111100, 3);
    ev_track[1][at(7, 11)] = make_track(7, 1, 15, 401, 6'b111100, 3);
    ev_track[1][at(6, 1)] = make_track(6, 0, 0, 50, 6'b111000, 4);
    ev_track[1][at(1, 1)] = make_track(1, 0, 0, 49, 6'b011100, 4);

    // event 2: exactly one and exactly two shared stubs
    ev_track[2][at(0, 0)] = make_track(0, 0, 0, 10, 6'b000111, 5);
    ev_track[2][at(0, 1)] = make_track(0, 0, 1, 20, 6'b111001, 5);
    ev_track[2][at(1, 0)] = make_track(1, 0, 0, 10, 6'b001111, 6);
    ev_track[2][at(1, 1)] = make_track(1, 0, 1, 20, 6'b110011, 6);
    ev_track[2][at(3, 4)] = make_track(3, 1, 4, 10, 6'b000011, 7);
    ev_track[2][at(4, 4)] = make_track(4, 1, 4, 5, 6'b001100, 7);
    ev_track[2][at(4, 4)].origin[2] = ev_track[2][at(3, 4)].origin[0];
    ev_track[2][at(4, 4)].origin[3] = ev_track[2][at(3, 4)].origin[1];
    ev_track[2][at(5, 5)] = make_track(5, 0, 5, 30, 6'b000101, 8);
    ev_track[2][at(6, 5)] = make_track(6, 0, 5, 3, 6'b000011, 8);
    ev_track[2][at(6, 5)].origin[2] = ev_track[2][at(5, 5)].origin[2];
    ev_track[2][at(7, 6)] = make_track(7, 0, 6, 1, 6'b000111, 9);
    ev_track[2][at(7, 6)].valid = 1'b0;
    ev_track[2][at(7, 7)] = make_track(7, 0, 7, 2, 6'b000111, 9);

    // event 3: a chain, a beats b, b beats c, a and c share one stub
    ev_track[3][at(4, 0)] = make_track(4, 0, 0, 100, 6'b001111, 10);
    ev_track[3][at(2, 0)] = make_track(2, 0, 0, 200, 6'b001111, 10);
    ev_track[3][at(2, 0)].origin[2] = origin_t'(12'hF01);
    ev_track[3][at(2, 0)].origin[3] = origin_t'(12'hF02);
    ev_track[3][at(0, 5)] = make_track(0, 0, 5, 300, 6'b001111, 11);
    ev_track[3][at(0, 5)].origin[0] = ev_track[3][at(4, 0)].origin[0];
    ev_track[3][at(0, 5)].origin[2] = origin_t'(12'hF01);
    ev_track[3][at(0, 5)].origin[3] = origin_t'(12'hF02);

    // event 4: all 96 tracks on the same stubs
    for (int t = 0; t < n_tracks; t++) begin
      ev_track[4][t] = make_track(t / NumSlots, t % 2, t % NumSlots, 1000 - t, 6'b111111, 12);
    end

    // event 5: all 96 tracks on the same stubs and the same chi-square
    for (int t = 0; t < n_tracks; t++) begin
      ev_track[5][t] = make_track(t / NumSlots, (t + 1) % 2, (t * 5) % 16, 777, 6'b011110, 13);
    end

    // random events, 96 valid tracks in the even ones
    for (int e = 6; e < n_events; e++) begin
      for (int t = 0; t < n_tracks; t++) begin
        if (e % 2 == 0 || $urandom_range(0, 99) < 60) begin
          ev_track[e][t] = make_track(
              t / NumSlots,
              int'($urandom_range(
                  0, 1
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
    end
  endtask

  // fitted-track buffer model, four pages, read latency two
  fitted_t                      ftbuf            [          4] [NumTracks];
  fit_rd_t                      rd_pipe          [ReadLatency] [  Regions];

  int                           cycle = 0;
  int                           start_cycle      [  NumEvents];
  int                           reported         [  NumEvents];
  logic    [ThreadsPerLane-1:0] keep_last        [    Regions];
  logic    [          EvtW-1:0] keep_event_last;
  bit                           keep_seen = 1'b0;

  always @(negedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      fail("watchdog");
    end
  end

  initial begin
    int e;
    build_events();
    for (int i = 0; i < n_events; i++) begin
      expect_event(i);
      start_cycle[i] = FirstStart + SlotCycles * i;
      reported[i] = 0;
    end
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
        ft_rd_data[r] = rd.valid ? ftbuf[rd.page][at(r, int'(rd.slot))] : fitted_t'($urandom());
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

      if (keep_valid) begin
        int ke;
        ke = -1;
        for (int i = 0; i < n_events; i++) begin
          if (int'(keep_event) == number_of(
                  i
              ) && cycle > start_cycle[i] && cycle < start_cycle[i] + KeepDeadline) begin
            ke = i;
          end
        end
        if (ke < 0) begin
          fail($sformatf("keep of event %0d in cycle %0d out of its window", keep_event, cycle));
        end else begin
          reported[ke]++;
          for (int t = 0; t < n_tracks; t++) begin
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
      $display("PASS dup: %0d events, %0d tracks removed", NumEvents, removed);
    end
    $finish;
  end

endmodule
