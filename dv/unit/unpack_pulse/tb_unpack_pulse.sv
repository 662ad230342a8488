module tb_unpack_pulse #(
    parameter int NumLinks = gct_pkg::NumLinks
);
  import gct_pkg::*;

  localparam int PulsesPerLink = (NumLinks <= 2) ? 6 : 3;
  localparam int NumSlots = NumLinks * PulsesPerLink;
  localparam int FirstT0 = 8;
  localparam int LastCycle = FirstT0 + NumSlots * SlotCycles + WinRoute + SlotCycles + 8;
  localparam int unsigned RandomSeed = 32'h7F4A_7C15;

  `include "unit/unpack/unpack_bench.svh"

  assign link_enable = '1;
  assign align_threshold = LinkW'(1);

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
    run(3);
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
