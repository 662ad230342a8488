module tb_kf5_pulse #(
    parameter int Lanes = 1
);

  import gct_pkg::*;
  import gct_const_pkg::*;
  import tb_kf5_model_pkg::*;
  import tb_kf5_stim_pkg::*;
  import tb_kf_stim_pkg::*;

  localparam int Slots = ThreadsPerLane;
  localparam int PulsesPerLane = 2;
  localparam int NumEvents = Lanes * PulsesPerLane;
  localparam int FirstWindow = 200;
  localparam int AdmitLead = 40;
  localparam int DupOffset = WinDup - WinFit;
  localparam int FormatOffset = DupOffset + SlotCycles + 6;
  localparam int RingEnd = 2 + gct_kf_pkg::FrontStages + RingDepth * FitPasses;
  localparam int WatchdogCycles = FirstWindow + SlotCycles * NumEvents + 1000;

  logic        clk;
  logic        rst_n;
  win_t        win;
  const_bank_t cfg        [2];
  const_wr_t   const_wr;
  logic        const_idle;

  tb_const_bus u_const_bus (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .banks_i    (cfg),
      .win_start_i(win.start),
      .win_bank_i (win.desc.bank),
      .const_wr_o (const_wr),
      .idle_o     (const_idle),
      .bank_idle_o()
  );
  fit5_wr_t fit_wr[Lanes];
  fit_rd_t ft_rd[2][Lanes];
  fitted5_t ft_rd_data[2][Lanes];

  // records as vectors of their width, as the top level passes them
  gct_kf #(
      .NumLanes (Lanes),
      .NumPar   (NumParDisplaced),
      .fit_in_t (logic [$bits(fit5_wr_t)-1:0]),
      .fit_out_t(logic [$bits(fitted5_t)-1:0])
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .win_fit_i   (win),
      .const_wr_i  (const_wr),
      .fit_wr_i    (fit_wr),
      .ft_rd_i     (ft_rd),
      .ft_rd_data_o(ft_rd_data)
  );

  // fitted-track writes of every lane
  logic [Lanes-1:0] tap_we;
  logic [Lanes-1:0] tap_valid;

  for (genvar i = 0; i < Lanes; i++) begin : g_tap
    assign tap_we[i] = u_dut.g_lane[i].u_lane.ft_we;
    assign tap_valid[i] = u_dut.g_lane[i].u_lane.g_fitted.fitted.valid;
  end

  // one candidate per event, in lane ev_lane and slot ev_slot
  int ev_lane[NumEvents];
  int ev_slot[NumEvents];
  int window[NumEvents];
  cand5_t pulse[NumEvents];
  fitted5_t expected[NumEvents];
  logic chk_valid[2][4];
  int chk_event[2][4];
  int chk_slot[2][4];
  int responses;

  initial begin
    fit5_trace_t trace;
    for (int e = 0; e < NumEvents; e++) begin
      ev_lane[e] = e % Lanes;
      ev_slot[e] = (5 * e + 3) % Slots;
      window[e] = FirstWindow + SlotCycles * e;
      pulse[e] = make_cand5((e % 2 == 0) ? STIM5_DISPLACED : STIM5_TRIPLET, DefaultConsts,
                            ev_lane[e], ev_slot[e]);
      trace = fit(pulse[e], DefaultConsts, gct_kf_pkg::DefaultCovInitD0);
      expected[e] = trace.track;
    end
    cfg[0] = DefaultConsts;
    cfg[1] = DefaultConsts;
    win = '0;
    responses = 0;
    for (int l = 0; l < Lanes; l++) begin
      fit_wr[l]   = '0;
      ft_rd[0][l] = '0;
      ft_rd[1][l] = '0;
    end
    for (int p = 0; p < 2; p++) begin
      for (int k = 0; k < 4; k++) chk_valid[p][k] = 1'b0;
    end
  end

  // clock, reset and watchdog
  int cycle = 0;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  initial begin
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("FAIL watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  always @(negedge clk) begin
    win <= '0;
    for (int l = 0; l < Lanes; l++) begin
      fit_wr[l]   <= '0;
      ft_rd[0][l] <= '0;
      ft_rd[1][l] <= '0;
    end

    // a valid fitted track only from the pulsed lane, at the end of its sixth pass
    for (int l = 0; l < Lanes; l++) begin
      logic due;
      due = 1'b0;
      for (int e = 0; e < NumEvents; e++) begin
        if (ev_lane[e] == l && cycle == window[e] + RingEnd + 2 * ev_slot[e] + (e % 2)) due = 1'b1;
      end
      if ((tap_we[l] && tap_valid[l]) != due) begin
        $display("FAIL lane %0d at cycle %0d: write %0d valid %0d, expected %0d", l, cycle,
                 tap_we[l], tap_valid[l], due);
        $fatal(1);
      end
      if (due) responses++;
    end

    // read data of requests two cycles back
    for (int p = 0; p < 2; p++) begin
      if (chk_valid[p][cycle%4]) begin
        int e;
        int s;
        e = chk_event[p][cycle%4];
        s = chk_slot[p][cycle%4];
        for (int l = 0; l < Lanes; l++) begin
          fitted5_t exp;
          exp = (l == ev_lane[e] && s == ev_slot[e]) ? expected[e] : '0;
          if (ft_rd_data[p][l] !== exp) begin
            $display("FAIL event %0d port %0d lane %0d slot %0d read back", e, p, l, s);
            $fatal(1);
          end
        end
        chk_valid[p][cycle%4] = 1'b0;
      end
    end

    for (int e = 0; e < NumEvents; e++) begin
      int w;
      int s;
      w = window[e];

      if (cycle >= w - AdmitLead && cycle < w - AdmitLead + Slots) begin
        s = cycle - (w - AdmitLead);
        for (int l = 0; l < Lanes; l++) begin
          fit_wr[l] <= '{
              en: 1'b1,
              page: 2'(e),
              slot: ThreadW'(s),
              cand: (l == ev_lane[e] && s == ev_slot[e]) ? pulse[e] : '0
          };
        end
      end

      if (cycle == w) begin
        win.start <= 1'b1;
        win.desc <= '{
            valid: 1'b1,
            number: EvtW'(e),
            tag: TagW'(e),
            bank: 1'b0,
            spy: 1'b0,
            link_err: '0
        };
      end

      for (int p = 0; p < 2; p++) begin
        int offset;
        offset = (p == 0) ? DupOffset : FormatOffset;
        if (cycle >= w + offset && cycle < w + offset + Slots) begin
          s = cycle - (w + offset);
          for (int l = 0; l < Lanes; l++) begin
            ft_rd[p][l] <= '{valid: 1'b1, page: 2'(e), slot: ThreadW'(s)};
          end
          chk_valid[p][(cycle+ReadLatency)%4] = 1'b1;
          chk_event[p][(cycle+ReadLatency)%4] = e;
          chk_slot[p][(cycle+ReadLatency)%4]  = s;
        end
      end
    end

    if (cycle == window[NumEvents-1] + FormatOffset + Slots + ReadLatency + 2) begin
      if (responses != NumEvents) begin
        $display("FAIL %0d fitted tracks for %0d pulses", responses, NumEvents);
        $fatal(1);
      end
      $display("PASS kf5 pulse, %0d lanes, %0d pulses", Lanes, NumEvents);
      $finish;
    end
  end

endmodule
