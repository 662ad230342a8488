module tb_dupr_pulse #(
    parameter int unsigned Regions = 8
);
  import gct_pkg::*;
  import gct_const_pkg::*;

  localparam int unsigned Types = NumSeedTypes;
  localparam int unsigned NumPos = Types * SeedsPerEngine;
  localparam int unsigned NumSlots = ThreadsPerLane;
  localparam int unsigned NumPositions = 3;
  localparam int unsigned NumAdmit = Regions * NumPositions;
  localparam int unsigned NumDup = Regions * NumSlots;
  // the bench loads the fit quotas of both banks over the table write bus first
  localparam int unsigned FirstStart = 240;
  localparam int unsigned Deadline = 80;
  localparam int unsigned RunEnd = FirstStart + SlotCycles * (NumAdmit + NumDup + 2);
  localparam int unsigned Watchdog = RunEnd + 100;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // dut
  win_t                             win_admit;
  win_t                             win_dup;
  const_bank_t                      cfg        [      2];
  const_wr_t const_wr;
  logic      const_idle;

  tb_const_bus u_const_bus (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .banks_i   (cfg),
      .win_start_i(win_admit.start),
      .win_bank_i (win_admit.desc.bank),
      .const_wr_o(const_wr),
      .idle_o    (const_idle),
      .bank_idle_o()
  );

  cand_rd_t                         cb_rd      [Regions];
  cand_row_t                        cb_rd_data [Regions];
  fit_wr_t                          fit_wr     [Regions];
  fit_rd_t                          ft_rd      [Regions];
  fitted_t                          ft_rd_data [Regions];
  logic                             keep_valid;
  logic        [          EvtW-1:0] keep_event;
  logic        [ThreadsPerLane-1:0] keep       [Regions];
  logic                             adm_valid;
  logic        [          EvtW-1:0] adm_event;
  logic        [   AdmitCountW-1:0] adm_guest  [Regions];
  logic        [   AdmitCountW-1:0] adm_merge  [Regions];
  logic        [        SeedIdxW:0] adm_trunc  [Regions] [Types];
  logic                             dup_valid;
  logic        [          EvtW-1:0] dup_event;
  logic        [               6:0] dup_removed[Regions];

  gct_dupr #(
      .NumRegions(Regions),
      .NumTypes  (Types)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .win_admit_i    (win_admit),
      .win_dup_i      (win_dup),
      .const_wr_i     (const_wr),
      .cb_rd_o        (cb_rd),
      .cb_rd_data_i   (cb_rd_data),
      .fit_wr_o       (fit_wr),
      .ft_rd_o        (ft_rd),
      .ft_rd_data_i   (ft_rd_data),
      .keep_valid_o   (keep_valid),
      .keep_event_o   (keep_event),
      .keep_o         (keep),
      .adm_rpt_valid_o(adm_valid),
      .adm_rpt_event_o(adm_event),
      .adm_guest_o    (adm_guest),
      .adm_merge_o    (adm_merge),
      .adm_fit_trunc_o(adm_trunc),
      .dup_rpt_valid_o(dup_valid),
      .dup_rpt_event_o(dup_event),
      .dup_removed_o  (dup_removed)
  );

  int n_regions = Regions;
  int n_slots = NumSlots;
  int n_types = Types;
  int errors = 0;

  task automatic fail(input string what);
    $display("FAIL %s", what);
    errors++;
    $fatal(1, "FAIL %s", what);
  endtask

  int positions[NumPositions] = '{0, SeedsPerEngine + 1, NumPos - 1};

  // every type has a slot, so each pulse is admitted into the first slot of its type
  function automatic int first_slot(int region, int pos);
    int slot;
    slot = 0;
    for (int s = 0; s < pos / SeedsPerEngine; s++) begin
      slot += int'(cfg[0].fit_quota[region][s]);
    end
    return slot;
  endfunction

  // one candidate at (region, position), or one track at (lane, slot)
  int cycle = 0;
  int pulse_region = -1;
  int pulse_pos = -1;
  int pulse_start = -1;
  int wr_count[Regions][NumSlots];
  int hits = 0;
  int lane_pulse = -1;
  int slot_pulse = -1;
  int dup_start = -1;
  int keep_pulses = 0;
  cand_t pulse_cand;
  fitted_t pulse_track;
  bit own_copy = 1'b0;
  int copy_chi2 = 0;
  cand_rd_t rd_pipe[ReadLatency][Regions];
  fit_rd_t ft_pipe[ReadLatency][Regions];

  always @(negedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      fail("watchdog");
    end
  end

  // The pulse track has a copy in the next lane with a smaller, larger or equal chi-square by
  // turns, and on every other pulse a copy in its own lane that shares two stubs and has a
  // smaller chi-square but fewer layers.
  function automatic int next_lane();
    return (lane_pulse + 1) % n_regions;
  endfunction

  function automatic int own_slot();
    return (slot_pulse + 1) % n_slots;
  endfunction

  function automatic fitted_t dup_track(input int lane, input int slot);
    fitted_t track;
    track = '0;
    if (lane == lane_pulse && slot == slot_pulse) begin
      track = pulse_track;
      track.chi2 = 16'd100;
    end else if (lane == next_lane() && lane != lane_pulse && slot == slot_pulse) begin
      track = pulse_track;
      track.chi2 = 16'(copy_chi2);
    end else if (own_copy && lane == lane_pulse && slot == own_slot()) begin
      track = pulse_track;
      track.chi2 = 16'd60;
      track.hit = 6'b110000;
    end
    track.cid.region = RegionW'(lane);
    track.cid.index  = SeedIdxW'(slot);
    return track;
  endfunction

  // removal rule in closed form
  function automatic bit better(input fitted_t b, input fitted_t a);
    int b_layers;
    int a_layers;
    b_layers = $countones(b.hit);
    a_layers = $countones(a.hit);
    return b_layers > a_layers || (b_layers == a_layers && b.chi2 < a.chi2)
        || (b_layers == a_layers && b.chi2 == a.chi2 && b.cid < a.cid);
  endfunction

  function automatic bit compared(input int ra, input int rb);
    return ra == rb || (ra + 1) % n_regions == rb || (rb + 1) % n_regions == ra;
  endfunction

  function automatic bit removed_by_rule(input int lane, input int slot);
    fitted_t a;
    a = dup_track(lane, slot);
    for (int r = 0; r < n_regions; r++) begin
      for (int k = 0; k < n_slots; k++) begin
        fitted_t b;
        int shared;
        b = dup_track(r, k);
        shared = 0;
        for (int l = 0; l < NumLayers; l++) begin
          shared += int'(a.hit[l] && b.hit[l] && a.origin[l] == b.origin[l]);
        end
        if ((r != lane || k != slot) && compared(lane, r) && a.valid && b.valid && shared >= 2
            && better(b, a)) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  task automatic check_admit_event();
    for (int r = 0; r < n_regions; r++) begin
      for (int k = 0; k < n_slots; k++) begin
        if (wr_count[r][k] != 1) begin
          fail($sformatf("lane %0d slot %0d written %0d times", r, k, wr_count[r][k]));
        end
      end
    end
    if (pulse_region >= 0 && hits != 1) begin
      fail($sformatf(
           "candidate of region %0d position %0d written %0d times", pulse_region, pulse_pos, hits
           ));
    end
  endtask

  initial begin
    int slot_now;
    cfg[0] = DefaultConsts;
    for (int r = 0; r < n_regions; r++) begin
      for (int s = 0; s < n_types; s++) begin
        cfg[0].fit_quota[r][s] = FitQuotaW'((s < 4) ? 2 : 1);
      end
    end
    cfg[1] = cfg[0];
    win_admit = '0;
    win_dup = '0;
    pulse_cand = '0;
    pulse_cand.valid = 1'b1;
    pulse_cand.par.rinv = 18'd1234;
    pulse_cand.hit = 6'b001111;
    for (int l = 0; l < 4; l++) begin
      pulse_cand.stub[l].origin  = origin_t'(12'(l + 5));
      pulse_cand.stub[l].primary = 1'b1;
    end
    pulse_track = '0;
    pulse_track.valid = 1'b1;
    pulse_track.hit = 6'b111111;
    for (int r = 0; r < n_regions; r++) begin
      cb_rd_data[r] = '0;
      ft_rd_data[r] = '0;
      for (int i = 0; i < ReadLatency; i++) begin
        rd_pipe[i][r] = '0;
        ft_pipe[i][r] = '0;
      end
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    while (cycle < RunEnd) begin
      @(negedge clk);

      // candidate buffer holds one candidate, the fitted-track buffer one track
      for (int r = 0; r < n_regions; r++) begin
        cand_rd_t rd;
        fit_rd_t  fr;
        rd = rd_pipe[ReadLatency-1][r];
        fr = ft_pipe[ReadLatency-1][r];
        cb_rd_data[r] = '0;
        if (rd.valid && r == pulse_region && int'(rd.row) == pulse_pos / SeedsPerPass) begin
          cb_rd_data[r][pulse_pos%SeedsPerPass] = pulse_cand;
          cb_rd_data[r][pulse_pos%SeedsPerPass].cid.region = RegionW'(r);
          cb_rd_data[r][pulse_pos%SeedsPerPass].cid.stype = TypeW'(pulse_pos / SeedsPerEngine);
          cb_rd_data[r][pulse_pos%SeedsPerPass].cid.index = SeedIdxW'(pulse_pos % SeedsPerEngine);
        end
        ft_rd_data[r] = '0;
        if (fr.valid && lane_pulse >= 0) begin
          ft_rd_data[r] = dup_track(r, int'(fr.slot));
        end
        for (int i = ReadLatency - 1; i > 0; i--) begin
          rd_pipe[i][r] = rd_pipe[i-1][r];
          ft_pipe[i][r] = ft_pipe[i-1][r];
        end
        rd_pipe[0][r] = cb_rd[r];
        ft_pipe[0][r] = ft_rd[r];
        if (cb_rd[r] != cb_rd[0] || ft_rd[r] != ft_rd[0]) begin
          fail($sformatf("lane %0d reads differ from lane 0 in cycle %0d", r, cycle));
        end
      end

      // fit input writes: the candidate only in its own lane and slot, before the deadline
      for (int r = 0; r < n_regions; r++) begin
        if (fit_wr[r].en) begin
          wr_count[r][fit_wr[r].slot]++;
          if (cycle >= pulse_start + Deadline) begin
            fail($sformatf("fit input write in lane %0d cycle W+%0d", r, cycle - pulse_start));
          end
          if (fit_wr[r].cand.valid) begin
            int slot;
            slot = first_slot(pulse_region, pulse_pos);
            if (r != pulse_region || int'(fit_wr[r].slot) != slot
                || fit_wr[r].cand.par != pulse_cand.par) begin
              fail($sformatf(
                   "candidate write in lane %0d slot %0d cycle W+%0d for region %0d position %0d",
                   r,
                   fit_wr[r].slot,
                   cycle - pulse_start,
                   pulse_region,
                   pulse_pos
                   ));
            end
            hits++;
          end
        end
      end
      if (adm_valid) begin
        for (int r = 0; r < n_regions; r++) begin
          if (adm_guest[r] != '0 || adm_merge[r] != '0) begin
            fail($sformatf("region %0d reports guests or merges", r));
          end
          for (int s = 0; s < n_types; s++) begin
            if (adm_trunc[r][s] != '0) begin
              fail($sformatf("region %0d reports fit truncation", r));
            end
          end
        end
      end

      // keep mask: the tracks only in their own keep bits, removal within a lane and between
      // neighbouring lanes
      if (keep_valid != dup_valid) begin
        fail("keep pulse and report differ");
      end
      if (keep_valid) begin
        keep_pulses++;
        if (cycle >= dup_start + Deadline) begin
          fail($sformatf("keep pulse in cycle W+%0d", cycle - dup_start));
        end

        // the pulse outcome written out by hand, as a check of the closed form
        if (removed_by_rule(lane_pulse, slot_pulse) != (next_lane() != lane_pulse && (copy_chi2 < 100
            || (copy_chi2 == 100 && next_lane() < lane_pulse)))
            || (own_copy && !removed_by_rule(lane_pulse, own_slot()))) begin
          fail($sformatf("closed form for lane %0d slot %0d", lane_pulse, slot_pulse));
        end
        for (int r = 0; r < n_regions; r++) begin
          logic [ThreadsPerLane-1:0] expected;
          int removed;
          expected = '0;
          removed  = 0;
          for (int k = 0; k < n_slots; k++) begin
            if (dup_track(r, k).valid) begin
              expected[k] = !removed_by_rule(r, k);
              removed += int'(!expected[k]);
            end
          end
          if (keep[r] != expected || int'(dup_removed[r]) != removed) begin
            fail($sformatf(
                 "lane %0d keep %b removed %0d for a track in lane %0d slot %0d, copy chi2 %0d, own copy %0d",
                 r,
                 keep[r],
                 dup_removed[r],
                 lane_pulse,
                 slot_pulse,
                 copy_chi2,
                 own_copy
                 ));
          end
        end
      end

      // window starts
      win_admit = '0;
      win_dup   = '0;
      slot_now  = (cycle - FirstStart) / SlotCycles;
      if (cycle >= FirstStart && (cycle - FirstStart) % SlotCycles == 0) begin
        if (pulse_start >= 0) begin
          check_admit_event();
        end
        if (dup_start >= 0 && keep_pulses != 1) begin
          fail($sformatf(
               "%0d keep pulses for lane %0d slot %0d", keep_pulses, lane_pulse, slot_pulse));
        end
        pulse_start = -1;
        pulse_region = -1;
        dup_start = -1;
        lane_pulse = -1;
        if (slot_now < NumAdmit) begin
          pulse_region = slot_now / NumPositions;
          pulse_pos = positions[slot_now%NumPositions];
          pulse_start = cycle;
          hits = 0;
          for (int r = 0; r < n_regions; r++) begin
            for (int k = 0; k < n_slots; k++) begin
              wr_count[r][k] = 0;
            end
          end
          win_admit.start = 1'b1;
          win_admit.desc.number = EvtW'(slot_now);
        end else if (slot_now < NumAdmit + NumDup) begin
          lane_pulse = (slot_now - NumAdmit) / NumSlots;
          slot_pulse = (slot_now - NumAdmit) % NumSlots;
          own_copy = slot_now % 2 == 1;
          copy_chi2 = slot_now % 3 == 0 ? 50 : slot_now % 3 == 1 ? 150 : 100;
          dup_start = cycle;
          keep_pulses = 0;
          win_dup.start = 1'b1;
          win_dup.desc.number = EvtW'(slot_now);
        end
      end
    end

    if (errors == 0) begin
      $display("PASS dupr pulse: %0d regions, %0d candidate and %0d track pulses", Regions,
               NumAdmit, NumDup);
    end
    $finish;
  end

endmodule
