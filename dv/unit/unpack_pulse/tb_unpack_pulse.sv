module tb_unpack_pulse #(
    parameter int NumLinks = gct_pkg::NumLinks
);
  import gct_pkg::*;

  localparam int FrameW = 32;
  localparam int PulsesPerLink = (NumLinks <= 2) ? 6 : 3;
  localparam int NumSlots = NumLinks * PulsesPerLink;
  localparam int FirstT0 = 8;
  localparam int LastCycle = FirstT0 + NumSlots * SlotCycles + WinRoute + SlotCycles + 8;
  localparam logic [FrameW-1:0] Poly = 32'h04C1_1DB7;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // dut
  stub_word_t [NumLinks-1:0]             link_stub;
  logic       [NumLinks-1:0]             link_stub_valid;
  logic       [NumLinks-1:0][FrameW-1:0] link_frame;
  logic       [NumLinks-1:0]             link_frame_valid;
  logic       [NumLinks-1:0]             link_frame_kind;
  win_t                                  win_unpack;
  win_t                                  win_route;
  vote_t                                 vote;
  logic                                  rpt_valid;
  logic       [    EvtW-1:0]             rpt_event;
  link_err_t                             rpt_err          [NumLinks];
  logic       [NumLinks-1:0]             replay_valid;
  stub_word_t                            replay_stub      [NumLinks];
  logic       [  CycleW-1:0]             replay_cycle;

  gct_unpack #(
      .NumLinks(NumLinks)
  ) u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .link_stub_i       (link_stub),
      .link_stub_valid_i (link_stub_valid),
      .link_frame_i      (link_frame),
      .link_frame_valid_i(link_frame_valid),
      .link_frame_kind_i (link_frame_kind),
      .link_enable_i     ('1),
      .align_threshold_i (LinkW'(1)),
      .win_unpack_i      (win_unpack),
      .win_route_i       (win_route),
      .vote_o            (vote),
      .rpt_valid_o       (rpt_valid),
      .rpt_event_o       (rpt_event),
      .rpt_err_o         (rpt_err),
      .replay_valid_o    (replay_valid),
      .replay_stub_o     (replay_stub),
      .replay_cycle_o    (replay_cycle)
  );

  int unsigned rng_state = 32'h7F4A_7C15;

  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic logic [31:0] crc_word(logic [31:0] crc, logic [63:0] word, int bits);
    for (int i = bits - 1; i >= 0; i--) begin
      logic msb;
      msb = crc[31];
      crc = crc << 1;
      if (msb ^ word[i]) crc ^= Poly;
    end
    return crc;
  endfunction

  // one stub per slot, on link s mod NumLinks
  int                    pulse_link [NumSlots];
  int                    pulse_cycle[NumSlots];
  stub_word_t            pulse_stub [NumSlots];
  logic       [TagW-1:0] slot_tag   [NumSlots];
  logic       [    31:0] header_crc [NumSlots];
  logic       [    31:0] pulse_crc  [NumSlots];

  int                    errors = 0;

  function automatic void fail(string what);
    $display("FAIL %s", what);
    errors++;
    if (errors > 20) $fatal(1, "FAIL too many mismatches");
  endfunction

  function automatic int t0_of(int s);
    return FirstT0 + s * SlotCycles;
  endfunction

  task automatic drive(int k);
    int s;
    int c;
    link_stub        = '0;
    link_stub_valid  = '0;
    link_frame       = '0;
    link_frame_valid = '0;
    link_frame_kind  = '0;
    win_unpack       = '0;
    win_route        = '0;
    s                = (k < FirstT0) ? -1 : (k - FirstT0) / SlotCycles;
    c                = (k - FirstT0) % SlotCycles;
    if (s >= 0 && s < NumSlots) begin
      for (int l = 0; l < NumLinks; l++) begin
        if (c == 0) begin
          link_frame_valid[l] = 1'b1;
          link_frame_kind[l]  = FRAME_HEADER;
          link_frame[l]       = {20'h0, slot_tag[s]};
        end
        if (l == pulse_link[s] && c == pulse_cycle[s]) begin
          link_stub[l]       = pulse_stub[s];
          link_stub_valid[l] = 1'b1;
        end
        if (c == SlotCycles - 1) begin
          link_frame_valid[l] = 1'b1;
          link_frame_kind[l]  = FRAME_TRAILER;
          link_frame[l]       = (l == pulse_link[s]) ? pulse_crc[s] : header_crc[s];
        end
      end
    end
    for (int e = 0; e < NumSlots; e++) begin
      if (k == t0_of(e) + WinUnpack) begin
        win_unpack.start       = 1'b1;
        win_unpack.desc.valid  = 1'b1;
        win_unpack.desc.number = EvtW'(e);
        win_unpack.desc.tag    = slot_tag[e];
      end
      if (k == t0_of(e) + WinRoute) begin
        win_route.start       = 1'b1;
        win_route.desc.valid  = 1'b1;
        win_route.desc.number = EvtW'(e);
      end
    end
  endtask

  int hits = 0;

  task automatic check(int k);
    logic [NumLinks-1:0] want;
    int s;
    want = '0;
    s = -1;
    for (int e = 0; e < NumSlots; e++) begin
      if (k == t0_of(e) + WinRoute + ReplayLatency + pulse_cycle[e]) begin
        want[pulse_link[e]] = 1'b1;
        s = e;
      end
    end
    if (replay_valid !== want) begin
      fail($sformatf("cycle %0d: replay valid %b, want %b", k, replay_valid, want));
    end else if (s >= 0) begin
      hits++;
      if (replay_stub[pulse_link[s]] !== pulse_stub[s]) begin
        fail($sformatf(
             "slot %0d link %0d: replay stub %h, want %h",
             s,
             pulse_link[s],
             replay_stub[pulse_link[s]],
             pulse_stub[s]
             ));
      end
      if (int'(replay_cycle) != pulse_cycle[s]) begin
        fail($sformatf("slot %0d: replay cycle %0d, want %0d", s, replay_cycle, pulse_cycle[s]));
      end
    end
    if (rpt_valid) begin
      for (int l = 0; l < NumLinks; l++) begin
        if (rpt_err[l] != '0) fail($sformatf("event %0d link %0d failed", rpt_event, l));
      end
    end
  endtask

  initial begin
    for (int s = 0; s < NumSlots; s++) begin
      pulse_link[s] = s % NumLinks;
      pulse_cycle[s] = (s / NumLinks == 0) ? 0 : (s / NumLinks == 1) ? SlotCycles - 1 :
          int'(rnd() % SlotCycles);
      pulse_stub[s] = {rnd(), rnd()};
      slot_tag[s] = TagW'(rnd());
      header_crc[s] = crc_word(32'hFFFF_FFFF, {44'h0, slot_tag[s]}, 32);
      pulse_crc[s] = crc_word(header_crc[s], pulse_stub[s], 64);
    end
    drive(-1);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int k = 0; k <= LastCycle; k++) begin
      @(negedge clk);
      check(k);
      drive(k);
    end
    if (hits != NumSlots) fail($sformatf("%0d of %0d pulses replayed", hits, NumSlots));
    if (errors != 0) $fatal(1, "FAIL %0d mismatches", errors);
    $display("PASS unpack pulses at %0d links: %0d pulses", NumLinks, hits);
    $finish;
  end

  initial begin
    repeat (LastCycle + 1000) @(posedge clk);
    $fatal(1, "FAIL watchdog");
  end

endmodule
