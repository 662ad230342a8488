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
  localparam int unsigned FirstStart = 20;
  localparam int unsigned Deadline = 80;
  // read in W+1+p, data in W+3+p, then three register stages to the write port
  localparam int unsigned WriteLatency = 1 + ReadLatency + 3;
  localparam int unsigned RunEnd = FirstStart + SlotCycles * (NumAdmit + NumDup + 2);
  localparam int unsigned Watchdog = RunEnd + 100;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // dut
  win_t                             win_admit;
  win_t                             win_dup;
  const_bank_t                      cfg        [      2];
  cand_rd_t                         cb_rd      [Regions];
  cand_t                            cb_rd_data [Regions];
  fit_wr_t                          fit_wr     [Regions];
  fit_rd_t                          ft_rd      [Regions];
  fitted_t                          ft_rd_data [Regions];
  logic                             keep_valid;
  logic        [          EvtW-1:0] keep_event;
  logic        [ThreadsPerLane-1:0] keep       [Regions];
  logic                             adm_valid;
  logic        [          EvtW-1:0] adm_event;
  logic        [        CountW-1:0] adm_guest  [Regions];
  logic        [        CountW-1:0] adm_merge  [Regions];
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
      .cfg_i          (cfg),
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
  cand_rd_t rd_pipe[ReadLatency][Regions];
  fit_rd_t ft_pipe[ReadLatency][Regions];

  always @(negedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      fail("watchdog");
    end
  end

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
    cfg[1] = DefaultConsts;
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
        if (rd.valid && r == pulse_region && int'(rd.pos) == pulse_pos) begin
          cb_rd_data[r] = pulse_cand;
          cb_rd_data[r].cid.region = RegionW'(r);
          cb_rd_data[r].cid.stype = TypeW'(pulse_pos / SeedsPerEngine);
          cb_rd_data[r].cid.index = SeedIdxW'(pulse_pos % SeedsPerEngine);
        end
        ft_rd_data[r] = '0;
        if (fr.valid && r == lane_pulse && int'(fr.slot) == slot_pulse) begin
          ft_rd_data[r] = pulse_track;
          ft_rd_data[r].cid.region = RegionW'(r);
          ft_rd_data[r].cid.index = SeedIdxW'(slot_pulse);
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

      // fit input writes: the candidate only in its own lane, at the expected cycle
      for (int r = 0; r < n_regions; r++) begin
        if (fit_wr[r].en) begin
          wr_count[r][fit_wr[r].slot]++;
          if (fit_wr[r].cand.valid) begin
            int slot;
            slot = (pulse_pos / SeedsPerEngine) * int'(cfg[0].fit_quota[pulse_region][0]);
            if (r != pulse_region || cycle != pulse_start + WriteLatency + pulse_pos
                || int'(fit_wr[r].slot) != slot) begin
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

      // keep mask: the track only in its own keep bit
      if (keep_valid != dup_valid) begin
        fail("keep pulse and report differ");
      end
      if (keep_valid) begin
        keep_pulses++;
        if (cycle >= dup_start + Deadline) begin
          fail($sformatf("keep pulse in cycle W+%0d", cycle - dup_start));
        end
        for (int r = 0; r < n_regions; r++) begin
          logic [ThreadsPerLane-1:0] expected;
          expected = '0;
          if (r == lane_pulse) begin
            expected[slot_pulse] = 1'b1;
          end
          if (keep[r] != expected || dup_removed[r] != '0) begin
            fail($sformatf(
                 "lane %0d keep %b removed %0d for a track in lane %0d slot %0d",
                 r,
                 keep[r],
                 dup_removed[r],
                 lane_pulse,
                 slot_pulse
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
