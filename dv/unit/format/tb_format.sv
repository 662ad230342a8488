module tb_format
  import gct_pkg::*;
  import gct_const_pkg::*;
#(
    // the fitted tracks of the displaced build, whose words carry d0
    parameter bit FitD0 = 1'b0
);

  localparam int unsigned Lanes = 8;
  localparam int unsigned NumSlots = ThreadsPerLane;
  localparam int unsigned NumTracks = Lanes * NumSlots;
  localparam int unsigned NumSlotsRun = 44;
  localparam int unsigned FirstWindow = 30;
  localparam int unsigned EmitOffset = WinEmit - WinFormat;
  localparam int unsigned ReportDeadline = 80;
  localparam int unsigned KeepLead = 10;
  localparam int unsigned RunEnd = FirstWindow + SlotCycles * NumSlotsRun + EmitOffset + 1500;
  localparam int unsigned Watchdog = RunEnd + 100;

  // loop bounds held in variables, so the simulator build does not unroll the model
  int n_lanes = Lanes;
  int n_slots = NumSlots;
  int n_tracks = NumTracks;
  int n_run = NumSlotsRun;
  int n_pages = OutPages;

  `include "unit/format/format_bench.svh"

  // stimulus: one entry per slot, some slots empty
  bit                     ev_used    [NumSlotsRun];
  logic                   ev_bank    [NumSlotsRun];
  fitted5_t                ev_track   [NumSlotsRun] [NumTracks];
  bit                     ev_keep    [NumSlotsRun] [NumTracks];
  logic    [    TagW-1:0] ev_tag     [NumSlotsRun];
  logic    [NumLinks-1:0] ev_link_err[NumSlotsRun];
  int                     ready_mode [NumSlotsRun];

  // constants of the model
  int                     cap        [          2] [    Lanes];
  int                     q_tight    [          2];
  int                     q_loose    [          2];
  int                     q_hits     [          2];

  function automatic int number_of(input int k);
    return (k + 200) % 256;
  endfunction

  function automatic trunc_flags_t flags_of(input logic [EvtW-1:0] number);
    trunc_flags_t flags;
    flags = trunc_flags_t'(6'(number * 13));
    flags.output_cap = 1'b0;
    return flags;
  endfunction

  function automatic int at(input int lane, input int slot);
    return lane * NumSlots + slot;
  endfunction

  // chi-square values around the quality thresholds of both banks
  int chi2_choice[8] = '{100, 320, 1000, 1600, 0, 2000, 6000, 65534};

  function automatic fitted5_t make_track(input int lane, input int stype, input int index,
                                         input int rinv);
    fitted5_t track;
    track = '0;
    track.valid = 1'b1;
    track.par.phi0 = ParW'($urandom());
    track.par.tanl = ParW'($urandom());
    track.par.z0 = ParW'($urandom());
    track.par.d0 = FitD0 ? D0W'($urandom()) : '0;
    for (int l = 0; l < NumLayers; l++) begin
      track.chi2_layer[l] = Chi2LayerW'($urandom());
      track.origin[l] = origin_t'($urandom());
    end
    track.cid.region = RegionW'(lane);
    track.cid.stype = TypeW'(stype);
    track.cid.index = SeedIdxW'(index);
    track.par.rinv = ParW'(rinv);
    track.chi2 =
        Chi2W'(chi2_choice[$urandom_range(0, $size(chi2_choice)-1)] + $urandom_range(0, 2) - 1);
    track.hit = 6'($urandom_range(1, 63));
    return track;
  endfunction

  task automatic set_track(input int k, input int lane, input int slot, input int rinv);
    ev_track[k][at(lane, slot)] =
        make_track(lane, FitD0 ? (slot + k) % 11 : slot % 2, (slot * 3 + k) % 16, rinv);
    ev_keep[k][at(lane, slot)]  = 1'b1;
  endtask

  // closed-form output of one event
  function automatic logic [ParW-1:0] magnitude(input logic signed [ParW-1:0] value);
    return value[ParW-1] ? ParW'(-value) : ParW'(value);
  endfunction

  function automatic bit ranks_before(input fitted5_t a, input fitted5_t b);
    if (magnitude(a.par.rinv) != magnitude(b.par.rinv)) begin
      return magnitude(a.par.rinv) < magnitude(b.par.rinv);
    end
    return a.cid < b.cid;
  endfunction

  typedef struct {
    int           count;
    int           overflow;
    int           region_drop[Lanes];
    logic [127:0] word[MaxTracks + 1];
  } result_t;

  task automatic expect_event(input int k, output result_t res);
    int           order    [    $];
    int           lane_sent[Lanes];
    int           bank;
    trunc_flags_t flags;
    header_word_t header;
    bank = int'(ev_bank[k]);
    for (int t = 0; t < n_tracks; t++) begin
      if (ev_keep[k][t]) begin
        order.push_back(t);
      end
    end
    // insertion sort by the ranking key
    for (int i = 1; i < order.size(); i++) begin
      int j;
      j = i;
      while (j > 0 && ranks_before(
          ev_track[k][order[j]], ev_track[k][order[j-1]]
      )) begin
        int tmp;
        tmp = order[j];
        order[j] = order[j-1];
        order[j-1] = tmp;
        j--;
      end
    end
    for (int r = 0; r < n_lanes; r++) begin
      lane_sent[r] = 0;
      res.region_drop[r] = 0;
    end
    res.count = 0;
    res.overflow = 0;
    foreach (order[i]) begin
      fitted5_t     track;
      track_word_t word;
      int          lane;
      track = ev_track[k][order[i]];
      lane  = order[i] / NumSlots;
      if (lane_sent[lane] >= cap[bank][lane]) begin
        res.region_drop[lane]++;
        continue;
      end
      lane_sent[lane]++;
      if (res.count >= MaxTracks) begin
        res.overflow++;
        continue;
      end
      word = '0;
      word.rinv = track.par.rinv;
      word.phi0 = track.par.phi0;
      word.tanl = track.par.tanl;
      word.z0 = track.par.z0;
      word.chi2 = track.chi2;
      word.hit = track.hit;
      word.quality[2] = int'(track.chi2) <= q_tight[bank];
      word.quality[1] = int'(track.chi2) <= q_loose[bank];
      word.quality[0] = $countones(track.hit) >= q_hits[bank];
      word.cid = track.cid;
      word.d0 = FitD0 ? track.par.d0 : '0;
      res.word[1+res.count] = word;
      res.count++;
    end
    flags = flags_of(EvtW'(number_of(k)));
    flags.output_cap = res.overflow != 0;
    for (int r = 0; r < n_lanes; r++) begin
      if (res.region_drop[r] != 0) begin
        flags.output_cap = 1'b1;
      end
    end
    header = '0;
    header.tag = ev_tag[k];
    header.number = EvtW'(number_of(k));
    header.count = 7'(res.count);
    header.link_err = ev_link_err[k];
    header.flags = flags;
    res.word[0] = header;
  endtask

  // event set
  task automatic build_events();
    for (int k = 0; k < n_run; k++) begin
      ev_used[k] = !(k == 9 || k == 10 || k == 23);
      ev_bank[k] = 1'b0;
      ev_tag[k] = TagW'($urandom());
      ev_link_err[k] = NumLinks'($urandom());
      ready_mode[k] = 0;
      for (int t = 0; t < n_tracks; t++) begin
        ev_track[k][t] = make_track(t / NumSlots, 0, 0, int'($urandom()));
        ev_track[k][t].valid = $urandom_range(0, 1);
        ev_keep[k][t] = 1'b0;
      end
    end

    // event 0 is empty, event 1 holds ties on |rinv| broken by the canonical id
    set_track(1, 3, 0, 100);
    set_track(1, 1, 5, -100);
    set_track(1, 6, 2, 100);
    set_track(1, 1, 6, 100);
    ev_track[1][at(1, 6)].cid = ev_track[1][at(1, 5)].cid;
    ev_track[1][at(1, 6)].cid.index = ev_track[1][at(1, 5)].cid.index + 1'b1;
    set_track(1, 0, 11, -131072);
    set_track(1, 7, 11, 131071);
    set_track(1, 5, 4, 0);
    set_track(1, 4, 4, -1);

    // event 2: caps reached exactly in lane 0, by one in lane 1, by four in lane 2
    for (int s = 0; s < 8; s++) begin
      set_track(2, 0, s, int'($urandom_range(0, 5000)) - 2500);
    end
    for (int s = 0; s < 9; s++) begin
      set_track(2, 1, s, int'($urandom_range(0, 5000)) - 2500);
    end
    for (int s = 0; s < 12; s++) begin
      set_track(2, 2, s, int'($urandom_range(0, 5000)) - 2500);
    end
    set_track(2, 5, 7, 3);

    // events 3 to 5 run with caps of 12: exactly 64, then 65, then 96 tracks
    ev_bank[3] = 1'b1;
    ev_bank[4] = 1'b1;
    ev_bank[5] = 1'b1;
    for (int t = 0; t < 64; t++) begin
      set_track(3, t % 8, t / 8, int'($urandom_range(0, 200000)) - 100000);
    end
    for (int t = 0; t < 65; t++) begin
      set_track(4, t % 8, t / 8, int'($urandom_range(0, 200000)) - 100000);
    end
    for (int t = 0; t < n_tracks; t++) begin
      set_track(5, t / NumSlots, t % NumSlots, int'($urandom_range(0, 2000)) - 1000);
    end

    // event 6: every track kept under the default caps
    for (int t = 0; t < n_tracks; t++) begin
      set_track(6, t / NumSlots, t % NumSlots, int'($urandom_range(0, 64)) - 32);
    end

    // random events, random backpressure from event 14, a long stall from event 24
    for (int k = 7; k < n_run; k++) begin
      ev_bank[k] = k[0];
      for (int t = 0; t < n_tracks; t++) begin
        if ($urandom_range(0, 99) < ((k % 3 == 0) ? 70 : 25)) begin
          set_track(k, t / NumSlots, t % NumSlots, int'($urandom_range(0, 400)) - 200);
        end
      end
      if (k >= 14) begin
        ready_mode[k] = 1;
      end
      if (k >= 24 && k < 36) begin
        ready_mode[k] = 2;
      end
    end
  endtask

  task automatic build_config();
    cfg[0] = DefaultConsts;
    cfg[1] = DefaultConsts;
    cfg[1].q_chi2_tight = 16'd100;
    cfg[1].q_chi2_loose = 16'd1000;
    cfg[1].q_hits = 3'd3;
    for (int r = 0; r < n_lanes; r++) begin
      cfg[1].region_cap[r] = 7'd12;
    end
    cfg[0].region_cap[7] = 7'd0;
    for (int b = 0; b < 2; b++) begin
      for (int r = 0; r < n_lanes; r++) begin
        cap[b][r] = int'(cfg[b].region_cap[r]);
      end
      q_tight[b] = int'(cfg[b].q_chi2_tight);
      q_loose[b] = int'(cfg[b].q_chi2_loose);
      q_hits[b]  = int'(cfg[b].q_hits);
    end
  endtask

  // fitted-track buffer model
  fitted5_t                   ftbuf              [          4] [NumTracks];

  // expected stream
  logic         [     127:0] exp_word           [          $];
  bit                        exp_last           [          $];
  bit                        exp_header         [          $];
  int                        exp_emit           [          $];
  int                        exp_slot           [          $];

  // page model
  int                        page_owner         [   OutPages];
  bit                        page_busy          [   OutPages];

  int                        last_accept = -1;
  int                        stall_left = 0;
  int                        sent_events = 0;
  int                        dropped_events = 0;
  int                        reported           [NumSlotsRun];
  result_t                   res_of             [NumSlotsRun];
  bit                        drop_of            [NumSlotsRun];
  trunc_flags_t              flags_next;
  logic         [TrackW-1:0] held_data;
  logic                      held_last;
  bit                        held = 1'b0;

  // fitted-track read runs
  int                        windows_seen = 0;
  logic         [       1:0] window_page = '0;
  int                        runs_seen          [      Lanes];
  int                        run_next           [      Lanes];

  function automatic int window_of(input int k);
    return FirstWindow + SlotCycles * k;
  endfunction

  initial begin
    build_config();
    build_events();
    for (int p = 0; p < n_pages; p++) begin
      page_busy[p]  = 1'b0;
      page_owner[p] = -1;
    end
    for (int k = 0; k < n_run; k++) begin
      reported[k] = 0;
      drop_of[k]  = 1'b0;
    end
    for (int r = 0; r < n_lanes; r++) begin
      runs_seen[r] = 0;
      run_next[r]  = 0;
    end
    win_format = '0;
    win_emit = '0;
    keep_valid = 1'b0;
    keep_event = '0;
    tready = 1'b0;
    sum_flags = '0;
    flags_next = '0;
    release_reset();

    while (cycle < RunEnd) begin
      int mode;
      @(negedge clk);

      // read data
      for (int r = 0; r < n_lanes; r++) begin
        fit_rd_t rd;
        rd = rd_pipe[1][r];
        ft_rd_data[r] = rd.valid ? ftbuf[rd.page][at(r, int'(rd.slot))] : fitted5_t'($urandom());
        rd_pipe[1][r] = rd_pipe[0][r];
        rd_pipe[0][r] = ft_rd[r];
        if (ft_rd[r].valid && 32'(ft_rd[r].slot) >= NumSlots) begin
          fail("fitted-track read beyond the lane");
        end

        // A window reads slots 0 to NumSlots - 1 of its page on consecutive cycles, and a
        // window whose output page is taken reads nothing.
        if (ft_rd[r].valid && run_next[r] == 0) begin
          runs_seen[r]++;
          if (runs_seen[r] > windows_seen) begin
            fail($sformatf("lane %0d fitted-track read without a window in cycle %0d", r, cycle));
          end
          if (ft_rd[r].page != window_page) begin
            fail($sformatf(
                 "lane %0d fitted-track read of page %0d, expected %0d in cycle %0d",
                 r,
                 ft_rd[r].page,
                 window_page,
                 cycle
                 ));
          end
        end
        if (ft_rd[r].valid && int'(ft_rd[r].slot) != run_next[r]) begin
          fail($sformatf(
               "lane %0d fitted-track read of slot %0d, expected %0d in cycle %0d",
               r,
               ft_rd[r].slot,
               run_next[r],
               cycle
               ));
        end
        if (!ft_rd[r].valid && run_next[r] != 0) begin
          fail($sformatf(
               "lane %0d fitted-track reads stopped at slot %0d in cycle %0d", r, run_next[r], cycle
               ));
        end
        run_next[r] = ft_rd[r].valid && run_next[r] < n_slots - 1 ? run_next[r] + 1 : 0;
      end

      // summary flags answer the event presented one cycle before
      sum_flags = flags_next;
      flags_next = flags_of(sum_event);

      // ready policy of the slot being emitted
      mode = 0;
      for (int k = 0; k < n_run; k++) begin
        if (cycle >= window_of(k) + EmitOffset) begin
          mode = ready_mode[k];
        end
      end
      if (mode == 2 && stall_left == 0 && cycle % 500 == 0) begin
        stall_left = 900;
      end
      if (stall_left > 0) begin
        stall_left--;
        tready = 1'b0;
      end else if (mode == 0) begin
        tready = 1'b1;
      end else begin
        tready = $urandom_range(0, 99) < 60;
      end

      // stream protocol and timing
      if (held && !(tvalid && tdata == held_data && tlast == held_last)) begin
        fail($sformatf("stalled word changed or withdrawn in cycle %0d", cycle));
      end
      // the stream buffer is not reset, so the last flag must be gated to stay known
      if (!tvalid && tlast) begin
        fail($sformatf("last flag high without a word in cycle %0d", cycle));
      end
      if (exp_word.size() == 0) begin
        if (tvalid) begin
          fail($sformatf("unexpected word in cycle %0d", cycle));
        end
      end else begin
        int present_at;
        present_at = last_accept + 1;
        if (exp_header[0] && present_at < exp_emit[0] + EmitLead) begin
          present_at = exp_emit[0] + EmitLead;
        end
        if (tvalid && cycle < present_at) begin
          fail($sformatf("word presented in cycle %0d, expected from %0d", cycle, present_at));
        end
        if (!tvalid && cycle >= present_at) begin
          fail($sformatf("word missing in cycle %0d, expected from %0d", cycle, present_at));
        end
        if (tvalid && (tdata != exp_word[0] || tlast != exp_last[0])) begin
          fail($sformatf(
               "slot %0d word %h last %0d, expected %h last %0d",
               exp_slot[0],
               tdata,
               tlast,
               exp_word[0],
               exp_last[0]
               ));
        end
      end
      held = tvalid && !tready;
      held_data = tdata;
      held_last = tlast;

      // reports
      if (rpt_valid) begin
        int rk;
        rk = -1;
        for (int k = 0; k < n_run; k++) begin
          if (ev_used[k] && int'(rpt_event) == number_of(
                  k
              ) && cycle > window_of(
                  k
              ) && cycle < window_of(
                  k
              ) + ReportDeadline) begin
            rk = k;
          end
        end
        if (rk < 0) begin
          fail($sformatf("report of event %0d in cycle %0d out of its window", rpt_event, cycle));
        end else begin
          reported[rk]++;
          if (rpt_page_drop != drop_of[rk]) begin
            fail($sformatf("slot %0d page drop %0d, expected %0d", rk, rpt_page_drop, drop_of[rk]));
          end
          if (!drop_of[rk]) begin
            if (int'(rpt_count) != res_of[rk].count
                || int'(rpt_overflow) != res_of[rk].overflow) begin
              fail($sformatf(
                   "slot %0d count %0d overflow %0d, expected %0d %0d",
                   rk,
                   rpt_count,
                   rpt_overflow,
                   res_of[rk].count,
                   res_of[rk].overflow
                   ));
            end
            for (int r = 0; r < n_lanes; r++) begin
              if (int'(rpt_region_drop[r]) != res_of[rk].region_drop[r]) begin
                fail($sformatf(
                     "slot %0d lane %0d cap drops %0d, expected %0d",
                     rk,
                     r,
                     rpt_region_drop[r],
                     res_of[rk].region_drop[r]
                     ));
              end
            end
          end else if (rpt_count != '0) begin
            fail($sformatf("slot %0d dropped with count %0d", rk, rpt_count));
          end
        end
      end

      // window starts, before this cycle's transfer frees a page
      win_format = '0;
      win_emit   = '0;
      keep_valid = 1'b0;
      for (int k = 0; k < n_run; k++) begin
        int p;
        if (!ev_used[k]) begin
          continue;
        end
        p = number_of(k) % OutPages;
        if (cycle == window_of(k) - KeepLead) begin
          keep_valid = 1'b1;
          keep_event = EvtW'(number_of(k));
          for (int r = 0; r < n_lanes; r++) begin
            for (int s = 0; s < n_slots; s++) begin
              keep[r][s] = ev_keep[k][at(r, s)];
            end
          end
          for (int t = 0; t < n_tracks; t++) begin
            ftbuf[number_of(k)%4][t] = ev_track[k][t];
          end
        end
        if (cycle == window_of(k)) begin
          windows_seen++;
          window_page = 2'(number_of(k));
          win_format.start = 1'b1;
          win_format.desc.valid = 1'b1;
          win_format.desc.number = EvtW'(number_of(k));
          win_format.desc.tag = ev_tag[k];
          win_format.desc.link_err = ev_link_err[k];
          win_format.desc.bank = ev_bank[k];
          expect_event(k, res_of[k]);
          drop_of[k] = page_busy[p];
          if (drop_of[k]) begin
            dropped_events++;
          end else begin
            page_busy[p]  = 1'b1;
            page_owner[p] = k;
            for (int w = 0; w <= res_of[k].count; w++) begin
              exp_word.push_back(res_of[k].word[w]);
              exp_last.push_back(w == res_of[k].count);
              exp_header.push_back(w == 0);
              exp_emit.push_back(window_of(k) + EmitOffset);
              exp_slot.push_back(k);
            end
          end
        end
        if (cycle == window_of(k) + EmitOffset) begin
          win_emit.start = 1'b1;
          win_emit.desc.valid = 1'b1;
          win_emit.desc.number = EvtW'(number_of(k));
          win_emit.desc.bank = ev_bank[k];
        end
        if (cycle == window_of(k) + ReportDeadline && reported[k] != 1) begin
          fail($sformatf("slot %0d reported %0d times", k, reported[k]));
        end
      end

      // transfer
      if (tvalid && tready) begin
        if (exp_last[0]) begin
          page_busy[number_of(exp_slot[0])%OutPages] = 1'b0;
          sent_events++;
        end
        last_accept = cycle;
        void'(exp_word.pop_front());
        void'(exp_last.pop_front());
        void'(exp_header.pop_front());
        void'(exp_emit.pop_front());
        void'(exp_slot.pop_front());
      end
    end

    if (exp_word.size() != 0) begin
      fail($sformatf("%0d words never sent", exp_word.size()));
    end
    if (errors == 0) begin
      $display("PASS format: %0d events sent, %0d dropped, d0 %s", sent_events, dropped_events,
               FitD0 ? "sent" : "zero");
    end
    $finish;
  end

endmodule
