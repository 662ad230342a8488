module tb_format_pulse #(
    parameter int unsigned Lanes = 8
);
  import gct_pkg::*;
  import gct_const_pkg::*;

  localparam int unsigned NumSlots = ThreadsPerLane;
  localparam int unsigned NumPositions = 2;
  localparam int unsigned NumEvents = Lanes * NumPositions;
  localparam int unsigned FirstWindow = 30;
  localparam int unsigned EmitOffset = WinEmit - WinFormat;
  localparam int unsigned KeepLead = 10;
  localparam int unsigned ReportDeadline = 80;
  localparam int unsigned RunEnd = FirstWindow + SlotCycles * NumEvents + EmitOffset + 100;
  localparam int unsigned Watchdog = RunEnd + 100;

  int n_lanes = Lanes;

  localparam bit FitD0 = 1'b0;

  `include "unit/format/format_bench.svh"

  int n_events = NumEvents;

  int slots[NumPositions] = '{0, NumSlots - 1};

  function automatic int lane_of(input int i);
    return i / NumPositions;
  endfunction

  function automatic int slot_of(input int i);
    return slots[i%NumPositions];
  endfunction

  function automatic int window_of(input int i);
    return FirstWindow + SlotCycles * i;
  endfunction

  // the one track of event i
  function automatic fitted_t track_of(input int i);
    fitted_t track;
    track = '0;
    track.valid = 1'b1;
    track.cid.region = RegionW'(lane_of(i));
    track.cid.stype = TypeW'(i % 2);
    track.cid.index = SeedIdxW'(slot_of(i));
    track.par.rinv = -ParW'(i + 1);
    track.par.phi0 = ParW'(1000 + i);
    track.par.tanl = ParW'(2000 + i);
    track.par.z0 = ParW'(3000 + i);
    track.chi2 = Chi2W'(300);
    track.hit = 6'b111110;
    return track;
  endfunction

  function automatic logic [TrackW-1:0] header_of(input int i);
    header_word_t header;
    header = '0;
    header.tag = TagW'(i + 7);
    header.number = EvtW'(i);
    header.count = 7'd1;
    return header;
  endfunction

  function automatic logic [TrackW-1:0] word_of(input int i);
    track_word_t word;
    fitted_t     track;
    track = track_of(i);
    word = '0;
    word.rinv = track.par.rinv;
    word.phi0 = track.par.phi0;
    word.tanl = track.par.tanl;
    word.z0 = track.par.z0;
    word.chi2 = track.chi2;
    word.hit = track.hit;
    word.quality = 3'b111;
    word.cid = track.cid;
    return word;
  endfunction

  int reports = 0;
  int words = 0;

  initial begin
    cfg[0] = DefaultConsts;
    cfg[1] = DefaultConsts;
    win_format = '0;
    win_emit = '0;
    keep_valid = 1'b0;
    keep_event = '0;
    sum_flags = '0;
    tready = 1'b1;
    release_reset();

    while (cycle < RunEnd) begin
      @(negedge clk);

      // the fitted-track buffer holds one track of the latest keep pulse
      for (int r = 0; r < n_lanes; r++) begin
        fit_rd_t rd;
        int      i;
        rd = rd_pipe[1][r];
        i = int'(keep_event);
        ft_rd_data[r] = '0;
        if (rd.valid && r == lane_of(
                i
            ) && int'(rd.slot) == slot_of(
                i
            ) && int'(rd.page) == i % 4) begin
          ft_rd_data[r] = widen_track(track_of(i));
        end
        rd_pipe[1][r] = rd_pipe[0][r];
        rd_pipe[0][r] = ft_rd[r];
        if (ft_rd[r] != ft_rd[0]) begin
          fail($sformatf("lane %0d reads differ from lane 0 in cycle %0d", r, cycle));
        end
      end

      // stream: header at E+8, the track word at E+9
      begin
        int expect_word;
        expect_word = -1;
        for (int i = 0; i < n_events; i++) begin
          if (cycle == window_of(i) + EmitOffset + EmitLead) begin
            expect_word = 2 * i;
          end
          if (cycle == window_of(i) + EmitOffset + EmitLead + 1) begin
            expect_word = 2 * i + 1;
          end
        end
        if (tvalid != (expect_word >= 0)) begin
          fail($sformatf("valid %0d in cycle %0d, expected %0d", tvalid, cycle, expect_word >= 0));
        end
        if (tvalid && expect_word >= 0) begin
          logic [TrackW-1:0] expected;
          expected = expect_word[0] ? word_of(expect_word / 2) : header_of(expect_word / 2);
          if (tdata != expected || tlast != expect_word[0]) begin
            fail($sformatf(
                 "word %h last %0d in cycle %0d, expected %h for lane %0d slot %0d",
                 tdata,
                 tlast,
                 cycle,
                 expected,
                 lane_of(
                     expect_word / 2
                 ),
                 slot_of(
                     expect_word / 2
                 )
                 ));
          end
          words++;
        end
      end

      if (rpt_valid) begin
        reports++;
        if (rpt_count != 7'd1 || rpt_overflow != '0 || rpt_page_drop) begin
          fail($sformatf(
               "report of event %0d: count %0d overflow %0d page drop %0d",
               rpt_event,
               rpt_count,
               rpt_overflow,
               rpt_page_drop
               ));
        end
        for (int r = 0; r < n_lanes; r++) begin
          if (rpt_region_drop[r] != '0) begin
            fail($sformatf("lane %0d reports cap drops", r));
          end
        end
      end

      // windows
      win_format = '0;
      win_emit   = '0;
      keep_valid = 1'b0;
      for (int i = 0; i < n_events; i++) begin
        if (cycle == window_of(i) - KeepLead) begin
          keep_valid = 1'b1;
          keep_event = EvtW'(i);
          for (int r = 0; r < n_lanes; r++) begin
            keep[r] = '0;
          end
          keep[lane_of(i)][slot_of(i)] = 1'b1;
        end
        if (cycle == window_of(i)) begin
          win_format.start = 1'b1;
          win_format.desc.valid = 1'b1;
          win_format.desc.number = EvtW'(i);
          win_format.desc.tag = TagW'(i + 7);
        end
        if (cycle == window_of(i) + EmitOffset) begin
          win_emit.start = 1'b1;
          win_emit.desc.number = EvtW'(i);
        end
      end
    end

    if (reports != NumEvents || words != 2 * NumEvents) begin
      fail($sformatf("%0d reports and %0d words for %0d events", reports, words, NumEvents));
    end
    if (errors == 0) begin
      $display("PASS format pulse: %0d lanes, %0d track pulses", Lanes, NumEvents);
    end
    $finish;
  end

endmodule
